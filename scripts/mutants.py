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
FIELDS = ["id", "unit", "file", "line", "kind", "test", "seed", "args", "old", "new", "waiver"]
TIMES = ROOT / "build" / "mutants" / "times"
# how far a row's line may have moved when its text occurs more than once
DRIFT = 200
FAILURE = re.compile(r"^TEST FAILED|%Error|Assertion failed|assertion .* failed", re.M)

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
        lines = TABLE.read_text().splitlines()
        header = lines[0].split("\t")
        for line in lines[1:]:
            if line.strip():
                row = dict.fromkeys(FIELDS, "")
                row.update(zip(header, line.split("\t")))
                rows.append(row)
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
                         "kind": kind, "test": name, "seed": seed, "args": "", "old": text.strip(),
                         "new": new.strip(), "waiver": ""})
            next_id += 1
    write_table(rows)
    print(f"table: {len(rows)} rows")


def same_text(a, b):
    return a.split() == b.split()


def find_line(row, lines):
    """Index of the row's old text in lines, or None if it is gone."""
    index = int(row["line"]) - 1
    if index < len(lines) and same_text(lines[index], row["old"]):
        return index

    # The file moved under the row. A text found once is followed anywhere.
    # Lines such as "if (!rst_ni) begin" occur more than once, so then the
    # copy nearest the recorded line is taken, within DRIFT lines of it.
    found = [i for i, text in enumerate(lines) if same_text(text, row["old"])]
    if len(found) == 1:
        return found[0]
    found = [i for i in found if abs(i - index) <= DRIFT]
    if not found:
        return None
    nearest = min(abs(i - index) for i in found)
    closest = [i for i in found if abs(i - index) == nearest]
    return closest[0] if len(closest) == 1 else None


def apply_row(row, lines):
    """The file's lines with the row's fault in place, or None if its line is gone."""
    index = find_line(row, lines)
    if index is None:
        return None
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


def label(row):
    """The row's run as scripts/run_tests.sh names it, e.g. pack.1.archive."""
    text = " ".join(x for x in (row["test"], row["seed"], row["args"]) if x)
    return re.sub(r"[ +=]", ".", text.replace("+test=", "").strip())


def known_failures():
    path = ROOT / "dv/known_failures.list"
    if not path.exists():
        return set()
    return {x.split()[0] for x in path.read_text().splitlines() if x.strip() and not x.startswith("#")}


def run_one(row, vectors):
    start = time.monotonic()
    row, status, run_seconds, reason = run_mutant(row, vectors)
    return row, status, time.monotonic() - start, run_seconds, reason


def run_mutant(row, vectors):
    """Status, seconds of the run alone, and the first failure line of the row's run."""
    work = ROOT / "build" / "mutants" / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    target = work / row["file"]
    lines = apply_row(row, target.read_text().splitlines())
    if lines is None:
        return row, "line gone", 0.0, ""
    target.write_text("\n".join(lines) + "\n")
    env = dict(os.environ, RTL_DIR=str(work / "rtl"), BUILD_DIR=str(work / "build"),
               RUN_DIR=str(work / "run"), SIM_ARGS=row["args"])
    command = [str(ROOT / "scripts/run_unit.sh"), row["test"], row["seed"]]
    build = subprocess.run(command, cwd=ROOT, env=dict(env, BUILD_ONLY="1"),
                           capture_output=True, text=True)
    if build.returncode != 0 or "BUILD FAILED" in build.stdout:
        return row, "no build", 0.0, ""

    # a bench whose vectors could not be written shared writes its own
    if vectors is not None and vectors.exception() is None:
        env["VECTORS"] = str(vectors.result())
    start = time.monotonic()
    result = subprocess.run(command, cwd=ROOT, env=env, capture_output=True, text=True)
    seconds = time.monotonic() - start
    log = work / "run" / "run.log"
    text = log.read_text(errors="replace") if log.exists() else result.stdout
    failure = FAILURE.search(text)
    reason = text[failure.start():].splitlines()[0] if failure else ""
    if result.returncode != 0 and not reason:
        reason = (result.stdout.strip().splitlines() or ["no output"])[-1]
    return row, "killed" if result.returncode != 0 else "survived", seconds, reason.strip()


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


def recorded_times():
    """Seconds each row took in the last run here."""
    times = {}
    if TIMES.exists():
        for line in TIMES.read_text().splitlines():
            fields = line.split()
            if len(fields) == 2:
                times[fields[0]] = float(fields[1])
    return times


def run(args):
    enabled = set()
    if UNITS.exists():
        enabled = {x.split()[0] for x in UNITS.read_text().splitlines() if x.strip() and not x.startswith("#")}
    rows = [r for r in read_table() if r["unit"] in enabled]
    if args.rows:
        rows = [r for r in read_table() if r["id"] in args.rows]
        missing = set(args.rows) - {r["id"] for r in rows}
        if missing:
            print(f"mutants: no row {' '.join(sorted(missing))}")
            return 1

    # One row of each bench goes first, the bench whose rows took longest in
    # the last run here ahead (table order without times), then the second row
    # of each, and so on. The later rows of a bench then build mostly from the
    # objects that ccache kept of the first.
    times = recorded_times()
    benches = {}
    for row in rows:
        benches.setdefault(row["test"], []).append(row)
    groups = sorted(benches.values(), key=lambda g: -max(times.get(r["id"], float("inf")) for r in g))
    rows = [g[i] for i in range(max(map(len, groups), default=0)) for g in groups if i < len(g)]
    counts = {"killed": 0, "survived": 0, "proved": 0, "waived": 0, "known issue": 0,
              "no build": 0, "line gone": 0, "failing test": 0}

    # a run that fails on the RTL as it is kills nothing
    failing = known_failures()
    for row in [r for r in rows if label(r) in failing]:
        counts["failing test"] += 1
        print(f"{row['id']} {row['unit']:9} {label(row)} is listed in dv/known_failures.list")
    rows = [r for r in rows if label(r) not in failing]

    # Every row of a bench with gen.py runs the same stimulus, so it is written
    # once, on a thread beside the rows, while their first builds run.
    keys = list(dict.fromkeys((r["test"], r["seed"]) for r in rows
                              if (ROOT / "dv/unit" / r["test"] / "gen.py").exists()))
    writer = concurrent.futures.ThreadPoolExecutor(1)
    vectors = {k: writer.submit(write_vectors, *k) for k in keys}
    with concurrent.futures.ThreadPoolExecutor(args.j) as pool:
        results = pool.map(lambda r: run_one(r, vectors.get((r["test"], r["seed"]))), rows)
        for row, status, seconds, run_seconds, reason in results:
            times[row["id"]] = seconds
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
            test = " ".join(x for x in (row["test"], row["seed"], row["args"]) if x)
            detail = f" ({row['waiver']})" if status in ("proved", "waived", "known issue") else ""
            if status == "killed":
                detail = f": {reason[:120]}"
            print(f"{row['id']} {row['unit']:9} {test:32} {status} in {seconds:.0f} s"
                  f" (run {run_seconds:.0f} s){detail}", flush=True)
    TIMES.parent.mkdir(parents=True, exist_ok=True)
    TIMES.write_text("".join(f"{k} {v:.0f}\n" for k, v in sorted(times.items())))
    bad = counts["survived"] + counts["no build"] + counts["line gone"] + counts["failing test"]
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
    r.add_argument("rows", nargs="*", help="row ids, every row of units.list if none")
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
