#!/usr/bin/env python3
"""Coverage of the RTL over the benches of dv/tests.list (make coverage)."""

import argparse
import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TARGET = 90.0
EXCLUSIONS = ROOT / "dv/coverage/exclusions.list"
KNOWN = ROOT / "dv/known_failures.list"
PLAIN = ROOT / "dv/coverage/plain.list"


def units():
    """Unit names, from the file lists of rtl/, longest first."""
    names = [p.stem[len("ith_"):] for p in (ROOT / "rtl").glob("ith_*.f")]
    names = [n for n in names if n not in ("payload_top", "prims")]
    return sorted(names, key=len, reverse=True)


def unit_of(path, names):
    stem = Path(path).stem
    if stem in ("ith_core", "ith_payload_top"):
        return "top"
    for name in names:
        if stem == f"ith_{name}" or stem.startswith(f"ith_{name}_"):
            return name
    return "shared"


def read_exclusions():
    """(file, first, last, reason) rows; a row without a range takes the whole file."""
    rows = []
    errors = []
    if not EXCLUSIONS.exists():
        return rows, [f"{EXCLUSIONS.relative_to(ROOT)} missing"]
    for number, text in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        match = re.match(r"^([^\s:]+)(?::(\d+)(?:-(\d+))?)?\s+(\S.*)$", text)
        if not match:
            errors.append(f"exclusions line {number} not understood: {text}")
            continue
        if match.group(2) is None:
            first, last = 0, sys.maxsize
        else:
            first = int(match.group(2))
            last = int(match.group(3) or first)
        rows.append((match.group(1), first, last, match.group(4)))
    return rows, errors


def excluded(rows, path, line):
    """A point inside a range of lines; a whole-file row stands only for a file without points."""
    return any(path == f and first <= line <= last and last != sys.maxsize
               for f, first, last, _ in rows)


def parse_info(path):
    """Per source file: {line: count} for lines and {(line, block, name): count} for branches."""
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    source = None
    for text in Path(path).read_text().splitlines():
        if text.startswith("SF:"):
            source = text[3:]
        elif text.startswith("DA:"):
            line, count = text[3:].split(",")[:2]
            lines[source][int(line)] = lines[source].get(int(line), 0) + int(count)
        elif text.startswith("BRDA:"):
            line, block, name, count = text[5:].split(",", 3)
            count = 0 if count == "-" else int(count)
            key = (int(line), block, name)
            branches[source][key] = branches[source].get(key, 0) + count
    return lines, branches


def cover_points(dat):
    """User cover points of the merged data: {(file, line, name): count}."""
    points = {}
    for text in Path(dat).read_text(errors="replace").splitlines():
        if not text.startswith("C '"):
            continue
        body, count = text[3:].rsplit("' ", 1)
        fields = dict(item.split("\x02", 1) for item in body.split("\x01") if "\x02" in item)
        if not fields.get("page", "").startswith("v_user"):
            continue
        key = (fields.get("f", ""), int(fields.get("l", 0)), fields.get("o", ""))
        points[key] = points.get(key, 0) + int(count)
    return points


def plain_runs():
    """Labels of the runs that run_tests.sh runs without coverage."""
    if os.environ.get("COVERAGE_EVERY_RUN") or not PLAIN.exists():
        return set()
    return {x.split()[0] for x in PLAIN.read_text().splitlines()
            if x.strip() and not x.lstrip().startswith("#")}


def known_rows(label):
    """(pattern, reason) of the rows of dv/known_failures.list with this label."""
    rows = []
    if KNOWN.exists():
        for text in KNOWN.read_text().splitlines():
            match = re.match(r"^(\S+) +/([^/]+)/(?: +(.*))?$", text)
            if text.split(" ", 1)[0] == label and not text.startswith("#"):
                if not match:
                    raise SystemExit(f"FAIL coverage: known failure row not understood: {text}")
                rows.append((match.group(2), match.group(3) or ""))
    return rows


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("-j", type=int, default=4)
    ap.add_argument("--report-only", action="store_true",
                    help="merge and report the data of the last run without running the benches")
    args = ap.parse_args()
    build = Path(os.environ.get("BUILD_DIR", ROOT / "build"))
    out = build / "coverage"

    test_rc = 0
    if not args.report_only:
        env = dict(os.environ, COVERAGE="1")
        test_rc = subprocess.run([str(ROOT / "scripts/run_tests.sh"), "-j", str(args.j), "--coverage"],
                                 cwd=ROOT, env=env).returncode

    # merge every run's data
    data = sorted((build / "results/runs").glob("*/coverage.dat"))
    listed = [t for t in (build / "results/list").read_text().splitlines() if t.strip()] \
        if (build / "results/list").exists() else []
    plain = plain_runs()
    print(f"coverage: data of {len(data)} runs out of {len(listed)} listed, "
          f"{len(plain)} run without coverage ({PLAIN.relative_to(ROOT)})")
    if not data:
        print("FAIL coverage: no coverage data")
        return 1
    # a run that passed must have left its data
    errors = []
    for result in sorted((build / "results").glob("*.result")):
        run = build / "results/runs" / result.stem
        if result.stem in plain:
            continue
        if result.read_text().strip() == "pass" and not (run / "coverage.dat").exists():
            errors.append(f"run {result.stem} passed without coverage data")
    out.mkdir(parents=True, exist_ok=True)
    merged = out / "merged.dat"
    info = out / "merged.info"
    # the .info file is written from the merged data, which reads one file, not every run's
    for target, inputs in ((["--write", str(merged)], data), (["--write-info", str(info)], [merged])):
        result = subprocess.run(["verilator_coverage", *target, *map(str, inputs)],
                                capture_output=True, text=True)
        if result.returncode != 0:
            print("FAIL coverage: verilator_coverage failed")
            print(result.stdout + result.stderr)
            return 1

    rows, exclusion_errors = read_exclusions()
    errors += exclusion_errors
    names = units()
    lines, branches = parse_info(info)
    # cover points also come out as DA records; they are counted on their own
    points = cover_points(merged)
    point_lines = {(str(Path(f).resolve()), line) for f, line, _ in points}
    per_unit = defaultdict(lambda: [0, 0, 0, 0])
    used = set()
    missed = []
    for source in sorted(set(lines) | set(branches)):
        try:
            rel = str(Path(source).resolve().relative_to(ROOT))
        except ValueError:
            continue
        if not rel.startswith("rtl/"):
            continue
        unit = unit_of(rel, names)
        counts = per_unit[unit]
        for line, count in lines[source].items():
            if (str(Path(source).resolve()), line) in point_lines:
                continue
            if excluded(rows, rel, line):
                used.add((rel, line))
                continue
            counts[0] += 1
            counts[1] += count > 0
            if count == 0:
                missed.append(f"{rel}:{line} line")
        for (line, block, name), count in branches[source].items():
            if excluded(rows, rel, line):
                used.add((rel, line))
                continue
            counts[2] += 1
            counts[3] += count > 0
            if count == 0:
                missed.append(f"{rel}:{line} branch {name}")
    # files that no bench of the suite compiles have no points at all
    measured = set()
    for source in set(lines) | set(branches):
        try:
            measured.add(str(Path(source).resolve().relative_to(ROOT)))
        except ValueError:
            pass
    unmeasured = sorted(str(p.relative_to(ROOT)) for p in (ROOT / "rtl").glob("*.sv")
                        if str(p.relative_to(ROOT)) not in measured)
    for rel in unmeasured:
        if any(f == rel and first == 0 and last == sys.maxsize for f, first, last, _ in rows):
            used.add((rel, 0))
            print(f"coverage: {rel} has no points, excluded")
        else:
            errors.append(f"{rel} has no coverage points and no exclusion")
    for f, first, last, _ in rows:
        if last == sys.maxsize:
            if f in measured:
                errors.append(f"exclusion of {f} as a whole, which has coverage points now")
            elif (f, 0) not in used:
                errors.append(f"exclusion of {f}, which is not a file of rtl/")
        elif not any(u[0] == f and first <= u[1] <= last for u in used):
            errors.append(f"exclusion {f}:{first}-{last} matches no coverage point")

    (out / "missed.txt").write_text("\n".join(missed) + "\n")
    total = [sum(c[i] for c in per_unit.values()) for i in range(4)]
    def row(name, c):
        return (f"{name:10} {percent(c[1], c[0]):6.1f}% {c[1]:>6d} of {c[0]:<6d} "
                f"{percent(c[3], c[2]):6.1f}% {c[3]:>6d} of {c[2]:<6d}")

    print(f"{'unit':10} {'lines':<22} {'branches':<22}")
    for unit in sorted(per_unit):
        print(row(unit, per_unit[unit]))
    print(row("total", total))
    line_pct = percent(total[1], total[0])
    branch_pct = percent(total[3], total[2])
    print(f"coverage: {len(rows)} exclusions, uncovered points in {out / 'missed.txt'}")

    unhit = sorted(k for k, v in points.items() if v == 0)
    print(f"coverage: cover points hit {len(points) - len(unhit)} of {len(points)}")
    for path, line, name in unhit:
        print(f"  not hit: {Path(path).name}:{line} {name}")

    for error in errors:
        print(f"FAIL coverage: {error}")
    met = line_pct >= TARGET and branch_pct >= TARGET and not unhit
    summary = (f"lines {line_pct:.1f}%, branches {branch_pct:.1f}%, cover points "
               f"{len(points) - len(unhit)} of {len(points)}, target {TARGET:.0f}% and every cover point")
    # each miss must match a "coverage" row of the known failures and each row a miss
    misses = [f"not hit: {Path(path).name}:{line} {name}" for path, line, name in unhit]
    if line_pct < TARGET:
        misses.append(f"lines {line_pct:.1f}% below {TARGET:.0f}%")
    if branch_pct < TARGET:
        misses.append(f"branches {branch_pct:.1f}% below {TARGET:.0f}%")
    rows = known_rows("coverage")
    patterns = [pattern for pattern, _ in rows]
    unlisted = [m for m in misses if not any(re.search(p, m) for p in patterns)]
    stale = [p for p in patterns if not any(re.search(p, m) for m in misses)]
    listed = bool(rows) and not unlisted and not stale
    reason = " ".join(r for _, r in rows if r)
    if errors:
        print(f"FAIL coverage: {summary}; {len(errors)} errors above")
    elif met:
        print(f"PASS coverage: {summary}" + (" (listed as a known issue, now met)" if rows else ""))
    elif listed:
        print(f"KNOWN ISSUE coverage: {summary}; {reason}")
    else:
        print(f"FAIL coverage: {summary}")
        for miss in unlisted if rows else []:
            print(f"  not listed: {miss}")
        for pattern in stale:
            print(f"  the row /{pattern}/ matches no miss")
    cover_rc = 0 if (met or listed) and not errors else 1
    return 1 if test_rc or cover_rc else 0


if __name__ == "__main__":
    sys.exit(main())
