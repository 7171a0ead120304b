#!/usr/bin/env python3
"""Draw and run one-line RTL faults (dv/mutants/table.tsv)."""

import argparse
import concurrent.futures
import os
import random
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = Path(os.environ.get("MUTANT_TABLE", ROOT / "dv/mutants/table.tsv"))
UNITS = Path(os.environ.get("MUTANT_UNITS", ROOT / "dv/mutants/units.list"))
FIELDS = ["id", "unit", "file", "line", "kind", "test", "seed", "old", "new", "waiver"]

# fixed operator list: (pattern, replacement); <= is left alone because it is
# mostly the nonblocking assignment
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"(?<![<])<(?![<=])", "<="),
    (r"(?<![>-])>=", ">"),
    (r"(?<![>-])>(?![>=])", ">="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![+])\+(?![+:])", "-"),
    (r"(?<![-:])-(?![-:>])", "+"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r"<<", ">>"),
    (r"'0\b", "'1"),
]
CONTROL = re.compile(r"\b(if|case|else)\b|valid|ready|state|done|busy|last|full|empty|count|ptr")
SKIP = re.compile(r"^\s*(//|`|localparam|parameter|typedef|import|input|output|logic|module|end|function|for\s*\()"
                  r"|ITH_ASSERT|ITH_COVER|\$error|\$fatal|\$display|\|->|\|=>"
                  # clears to zero are mostly reset values of payload registers
                  r"|<=\s*'0;\s*$")


def outside_brackets(text, pattern):
    """Matches of pattern that are not inside a bit or array select."""
    depth = [0] * (len(text) + 1)
    level = 0
    for i, ch in enumerate(text):
        if ch == "[":
            level += 1
        depth[i] = level
        if ch == "]":
            level -= 1
    return [m for m in re.finditer(pattern, text) if depth[m.start()] == 0]


def mutate(text, pattern, repl):
    match = outside_brackets(text, pattern)[0]
    return text[:match.start()] + repl + text[match.end():]


def read_table():
    rows = []
    if TABLE.exists():
        for line in TABLE.read_text().splitlines()[1:]:
            if line.strip():
                rows.append(dict(zip(FIELDS, line.split("\t"))))
    return rows


def write_table(rows):
    lines = ["\t".join(FIELDS)] + ["\t".join(r.get(f, "") for f in FIELDS) for r in rows]
    TABLE.write_text("\n".join(lines) + "\n")


def candidates(unit):
    files = sorted((ROOT / "rtl").glob(f"ith_{unit}*.sv"))
    out = []
    for path in files:
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if SKIP.search(text) or "=" not in text and "if" not in text:
                continue
            if any(outside_brackets(text, p) for p, _ in OPERATORS):
                kind = "control" if CONTROL.search(text) else "data"
                out.append(f"{path.relative_to(ROOT)}:{number}:{kind}")
    return out


def shuf(lines, count, seed):
    # shuf draws the lines; its random source is a fixed stream from the seed
    source = ROOT / "build" / "mutants" / f"random.{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes(random.Random(seed).randbytes(1 << 16))
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return [x for x in result.stdout.splitlines() if x]


def draw(args):
    rows = read_table()
    next_id = max([int(r["id"][1:]) for r in rows] + [0]) + 1
    chooser = random.Random(args.seed)
    for unit, test in zip(args.units, args.tests):
        pool = candidates(unit)
        taken = {(r["file"], r["line"]) for r in rows}
        pool = [p for p in pool if tuple(p.split(":")[:2]) not in taken]
        control = [p for p in pool if p.endswith(":control")]
        data = [p for p in pool if p.endswith(":data")]
        half = (args.count + 1) // 2 if args.control_first else args.count // 2
        picked = shuf(control, half, args.seed) + shuf(data, args.count - half, args.seed + 1)
        for pick in picked:
            file, number, kind = pick.split(":")
            text = (ROOT / file).read_text().splitlines()[int(number) - 1]
            options = [(p, r) for p, r in OPERATORS if outside_brackets(text, p)]
            pattern, repl = chooser.choice(options)
            new = mutate(text, pattern, repl)
            name, seed = test.split(":")
            rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": file, "line": number,
                         "kind": kind, "test": name, "seed": seed, "old": text.strip(),
                         "new": new.strip(), "waiver": ""})
            next_id += 1
    write_table(rows)
    print(f"table: {len(rows)} rows")


def apply_row(row, lines):
    """The file's lines with the row's fault in place, or None if its line is gone."""
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # the file moved under the row: follow the line if it is still there once
        found = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(found) != 1:
            return None
        index = found[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    return lines[:index] + [indent + row["new"]] + lines[index + 1:]


def write_vectors(test, seed):
    """The stimulus of one bench and seed, written once for all its rows."""
    out = ROOT / "build" / "mutants" / "vectors" / f"{test}.{seed}"
    shutil.rmtree(out, ignore_errors=True)
    out.mkdir(parents=True)
    subprocess.run([sys.executable, str(ROOT / "dv/unit" / test / "gen.py"), "--out", str(out),
                    "--seed", seed], cwd=ROOT, check=True, capture_output=True)
    return out


def run_one(row, vectors):
    start = time.monotonic()
    row, status = run_mutant(row, vectors)
    return row, status, time.monotonic() - start


def run_mutant(row, vectors):
    work = ROOT / "build" / "mutants" / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    target = work / row["file"]
    lines = apply_row(row, target.read_text().splitlines())
    if lines is None:
        return row, "line gone"
    target.write_text("\n".join(lines) + "\n")
    env = dict(os.environ, RTL_DIR=str(work / "rtl"), BUILD_DIR=str(work / "build"))
    command = [str(ROOT / "scripts/run_unit.sh"), row["test"], row["seed"]]
    build = subprocess.run(command, cwd=ROOT, env=dict(env, BUILD_ONLY="1"),
                           capture_output=True, text=True)
    if "BUILD FAILED" in build.stdout:
        return row, "no build"

    # a bench whose vectors could not be written shared writes its own
    if vectors is not None and vectors.exception() is None:
        env["VECTORS"] = str(vectors.result())
    result = subprocess.run(command, cwd=ROOT, env=env, capture_output=True, text=True)
    return row, "killed" if result.returncode != 0 else "survived"


def proof_in_formal(row):
    """The waiver's proof folder, if make formal runs it as an unbounded proof of this row."""
    match = re.match(r"proved equivalent: (dv/formal/[\w-]+) \(", row["waiver"])
    if not match:
        return None
    folder = ROOT / match.group(1)
    jobs = sorted(folder.glob("*.sby"))
    makefile = (ROOT / "Makefile").read_text()
    formal = (ROOT / "scripts/formal.sh").read_text()
    if len(jobs) != 1 or not re.search(r"^formal:\s*\n\tscripts/formal\.sh", makefile, re.M) \
            or "dv/formal/*/*.sby" not in formal:
        return None
    text = jobs[0].read_text()
    if not re.search(r"^mode prove\s*$", text, re.M) or f"mutants.py apply {row['id']} " not in text:
        return None
    return match.group(1)


def bench_order():
    """Position of each plain "bench seed" run in dv/tests.list, which lists the longest first."""
    order = {}
    lines = (ROOT / "dv/tests.list").read_text().splitlines()
    for fields in (x.split() for x in lines if x.strip() and not x.lstrip().startswith("#")):
        if len(fields) == 2:
            order.setdefault(tuple(fields), len(order))
    return order


def run(args):
    enabled = set()
    if UNITS.exists():
        enabled = {x.split()[0] for x in UNITS.read_text().splitlines() if x.strip() and not x.startswith("#")}
    rows = [r for r in read_table() if r["unit"] in enabled]
    # the rows of the longest benches start first
    order = bench_order()
    rows.sort(key=lambda r: order.get((r["test"], r["seed"]), len(order)))
    counts = {"killed": 0, "survived": 0, "proved": 0, "waived": 0, "known issue": 0,
              "no build": 0, "line gone": 0}
    # Every row of a bench with gen.py runs the same stimulus, so it is written
    # once, on a thread beside the rows, while their first builds run.
    keys = sorted({(r["test"], r["seed"]) for r in rows if (ROOT / "dv/unit" / r["test"] / "gen.py").exists()},
                  key=lambda k: order.get(k, len(order)))
    writer = concurrent.futures.ThreadPoolExecutor(1)
    vectors = {k: writer.submit(write_vectors, *k) for k in keys}
    with concurrent.futures.ThreadPoolExecutor(args.j) as pool:
        results = pool.map(lambda r: run_one(r, vectors.get((r["test"], r["seed"]))), rows)
        for row, status, seconds in results:
            # a waiver says why a survivor is accepted: "proved equivalent: ..."
            # for a fault whose equivalence proof runs in make formal,
            # "equivalent: ..." for a fault shown to change nothing by other
            # means (two at most), "known issue: ..." for one that still needs a
            # test and is listed in the README
            if status == "survived" and row["waiver"].startswith("proved equivalent"):
                status = "proved" if proof_in_formal(row) else "survived"
            elif status == "survived" and row["waiver"].startswith("equivalent"):
                status = "waived"
            elif status == "survived" and row["waiver"].startswith("known issue"):
                status = "known issue"
            counts[status] += 1
            print(f"{row['id']} {row['unit']:9} {row['test']:10} {status} in {seconds:.0f} s"
                  + (f" ({row['waiver']})" if status in ("proved", "waived", "known issue") else ""))
    bad = counts["survived"] + counts["no build"] + counts["line gone"]
    if counts["waived"] > 2:
        print("mutants: more than two rows waived as equivalent")
        bad += counts["waived"] - 2
    writer.shutdown()
    print("mutants: " + ", ".join(f"{v} {k}" for k, v in counts.items()))
    print(f"mutants: {counts['killed'] + counts['proved'] + counts['waived']} passed, {bad} failed")
    return 1 if bad else 0


def apply(args):
    # a copy of one row's file with the fault in place and the module renamed,
    # so that a proof can read both versions side by side
    rows = [r for r in read_table() if r["id"] == args.id]
    if len(rows) != 1:
        print(f"mutants: no row {args.id}")
        return 1
    row = rows[0]
    source = Path(args.source)
    lines = apply_row(row, source.read_text().splitlines())
    if lines is None:
        print(f"mutants: {row['id']}: line gone from {source}")
        return 1
    module = Path(row["file"]).stem
    header = re.compile(rf"^module\s+{module}\b")
    renamed = [i for i, text in enumerate(lines) if header.match(text)]
    if len(renamed) != 1:
        print(f"mutants: {row['id']}: module {module} not found in {source}")
        return 1
    lines[renamed[0]] = header.sub(f"module {module}{args.suffix}", lines[renamed[0]])
    Path(args.out).write_text("\n".join(lines) + "\n")
    print(f"{row['id']}: {row['old']} -> {row['new']}")
    return 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--seed", type=int, required=True)
    d.add_argument("--count", type=int, required=True, help="rows per unit")
    d.add_argument("--units", nargs="+", required=True)
    d.add_argument("--tests", nargs="+", required=True, help="bench:seed per unit")
    d.add_argument("--control-first", action="store_true", help="an odd row goes to control logic")
    r = sub.add_parser("run")
    r.add_argument("-j", type=int, default=4)
    a = sub.add_parser("apply")
    a.add_argument("id")
    a.add_argument("source")
    a.add_argument("out")
    a.add_argument("--suffix", default="_mutant", help="appended to the module name")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "apply":
        return apply(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
