#!/usr/bin/env python3
"""Vectors of the coder lane bench for a build with MaxBands 16."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "bpc"))
import gen  # noqa: E402

if __name__ == "__main__":
    sys.argv += ["--max-bands", "16"]
    gen.main()
