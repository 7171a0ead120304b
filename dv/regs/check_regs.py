#!/usr/bin/env python3
"""Compare the register tables of doc/interface.rst with sw/include/ith_regs.h,
the archive variant's queue registers and job status codes included."""

import argparse
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]


def sections(lines):
    """Map each section title to its body lines (underlined RST headings)."""
    out = {}
    title, body = None, []
    for i, line in enumerate(lines):
        nxt = lines[i + 1] if i + 1 < len(lines) else ""
        if line.strip() and re.fullmatch(r"([-~=^])\1+", nxt.strip() or "x") and \
                len(nxt.strip()) >= len(line.strip()):
            if title is not None:
                out[title] = body
            title, body = line.strip(), []
            continue
        body.append(line)
    if title is not None:
        out[title] = body
    return out


def simple_tables(body):
    """Parse RST simple tables into lists of rows (lists of cell strings)."""
    tables = []
    i = 0
    border = re.compile(r"^=+( +=+)*\s*$")
    while i < len(body):
        if not border.match(body[i]):
            i += 1
            continue
        starts = [m.start() for m in re.finditer(r"=+", body[i])]
        j = i + 1
        while j < len(body) and not border.match(body[j]):
            j += 1
        k = j + 1
        while k < len(body) and not border.match(body[k]):
            k += 1
        rows = []
        for line in body[j + 1:k]:
            if not line.strip():
                continue
            cells = []
            for n, s in enumerate(starts):
                e = starts[n + 1] if n + 1 < len(starts) else len(line)
                cells.append(line[s:e].strip())
            if cells[0] or not rows:
                rows.append(cells)
            else:
                rows[-1] = [(a + " " + b).strip() for a, b in zip(rows[-1], cells)]
        tables.append(rows)
        i = k + 1
    return tables


def doc_fields(text):
    """Bit fields named as [hi:lo] or [bit] in a description, with their text."""
    fields = []
    matches = list(re.finditer(r"\[(\d+)(?::(\d+))?\]", text))
    for n, m in enumerate(matches):
        hi = int(m.group(1))
        lo = int(m.group(2)) if m.group(2) else hi
        end = matches[n + 1].start() if n + 1 < len(matches) else len(text)
        fields.append((lo, hi - lo + 1, text[m.end():end].strip(" ,;")))
    return fields


def parse_doc(path):
    lines = path.read_text().splitlines()
    secs = sections(lines)
    regs = {"global": {}, "context": {}, "queue": {}}
    for key, title in (("global", "Global registers"), ("context", "Context registers"),
                       ("queue", "Queue registers")):
        for row in simple_tables(secs[title])[0]:
            offset, name, kind, text = row
            regs[key][name] = {"offset": int(offset, 16), "type": kind, "text": text,
                               "fields": doc_fields(text)}
    for reg in regs["global"].values():
        m = re.search(r"same bit positions as (\w+)", reg["text"])
        if m:
            reg["fields"] = regs["global"][m.group(1)]["fields"]
    log_tables = simple_tables(secs["Error log"])
    words, codes = log_tables[0], log_tables[-1]
    for word, text in words:
        regs["global"]["ERRLOG_" + word]["fields"] = doc_fields(text)
    errors = {name: int(code) for code, name, _ in codes}
    bases = {}
    for key, title in (("context", "Context registers"), ("queue", "Queue registers")):
        m = re.search(r"registers at\s+``([^`]+)``", "\n".join(secs[title]))
        bases[key] = m.group(1) if m else None
    status = {}
    for table in simple_tables(secs["Job queues"]):
        if table and len(table[0]) == 3 and table[0][1] == "DONE":
            status = {name: int(code) for code, name, _ in table}
    return regs, errors, bases, status


def parse_header(path):
    defines = {}
    macros = {}
    for line in path.read_text().splitlines():
        m = re.match(r"#define\s+(ITH_\w+)\(([^)]*)\)\s+(.*?)\s*(/\*.*)?$", line)
        if m:
            macros[m.group(1)] = (m.group(2), m.group(3))
            continue
        m = re.match(r"#define\s+(ITH_\w+)\s+(0x[0-9A-Fa-f]+|\d+)[uU]?\s*(/\*.*)?$", line)
        if m:
            defines[m.group(1)] = int(m.group(2), 0)
    return defines, macros


def header_fields(defines, prefix):
    """Fields PREFIX_<F>_SHIFT / PREFIX_<F>_MASK of one register."""
    fields = {}
    for name, value in defines.items():
        m = re.fullmatch(re.escape(prefix) + r"_(\w+)_(SHIFT|MASK)", name)
        if m:
            fields.setdefault(m.group(1), {})[m.group(2)] = value
    return fields


def main():
    ap = argparse.ArgumentParser(description=__doc__)
    ap.add_argument("--doc", default=ROOT / "doc" / "interface.rst", type=Path)
    ap.add_argument("--header", default=ROOT / "sw" / "include" / "ith_regs.h", type=Path)
    args = ap.parse_args()

    regs, errors, bases, status = parse_doc(args.doc)
    defines, macros = parse_header(args.header)
    diffs = []

    scopes = (("global", "ITH_REG_", "ITH_"), ("context", "ITH_CTX_REG_", "ITH_CTX_"),
              ("queue", "ITH_QUEUE_REG_", "ITH_QUEUE_"))
    all_prefixes = []
    for key, reg_prefix, field_prefix in scopes:
        all_prefixes += [field_prefix + name for name in regs[key]]
        for name, reg in regs[key].items():
            macro = reg_prefix + name
            if macro not in defines:
                diffs.append(f"{name}: {macro} missing from the header")
            elif defines[macro] != reg["offset"]:
                diffs.append(f"{name}: offset 0x{reg['offset']:03X} in the doc, "
                             f"0x{defines[macro]:03X} in the header")
        for macro in defines:
            if macro.startswith(reg_prefix) and macro[len(reg_prefix):] not in regs[key]:
                diffs.append(f"{macro}: no register {macro[len(reg_prefix):]} in the doc")

    # fields, matched by position; upper-case names in the doc must match too
    for key, _, field_prefix in scopes:
        for name, reg in regs[key].items():
            prefix = field_prefix + name
            got = header_fields(defines, prefix)
            longer = [p for p in all_prefixes if p != prefix and p.startswith(prefix + "_")]
            got = {f: v for f, v in got.items()
                   if not any((prefix + "_" + f).startswith(p + "_") for p in longer)}
            seen = {}
            for field, parts in got.items():
                if set(parts) != {"SHIFT", "MASK"}:
                    diffs.append(f"{name}.{field}: needs both _SHIFT and _MASK")
                    continue
                mask, shift = parts["MASK"], parts["SHIFT"]
                width = bin(mask).count("1")
                if mask != ((1 << width) - 1) << shift:
                    diffs.append(f"{name}.{field}: mask 0x{mask:08X} does not start at bit "
                                 f"{shift} or is not contiguous")
                seen[(shift, width)] = field
            want = {(lo, width): text for lo, width, text in reg["fields"]}
            for (lo, width), text in sorted(want.items()):
                bits = f"[{lo + width - 1}:{lo}]" if width > 1 else f"[{lo}]"
                if (lo, width) not in seen:
                    diffs.append(f"{name}{bits}: missing from the header")
                    continue
                m = re.match(r"([A-Z][A-Z_]{2,})(\s*\(|$)", text)
                if m and seen[(lo, width)] != m.group(1):
                    diffs.append(f"{name}{bits}: named {m.group(1)} in the doc, "
                                 f"{seen[(lo, width)]} in the header")
            for (shift, width), field in sorted(seen.items()):
                if (shift, width) not in want:
                    diffs.append(f"{name}.{field}: bits {shift}+{width} not in the doc")

            # constant and reset values given in the doc
            m = re.fullmatch(r"(0x[0-9A-Fa-f_]+)", reg["text"])
            if m and defines.get(prefix + "_VALUE") != int(m.group(1), 16):
                diffs.append(f"{name}: value {m.group(1)} in the doc, "
                             f"{defines.get(prefix + '_VALUE')} in the header")
            m = re.search(r"reset (0x[0-9A-Fa-f_]+)", reg["text"])
            if m and defines.get(prefix + "_RESET") != int(m.group(1), 16):
                diffs.append(f"{name}: reset {m.group(1)} in the doc, "
                             f"{defines.get(prefix + '_RESET')} in the header")

    for name, code in errors.items():
        macro = "ITH_ERR_" + name
        if defines.get(macro) != code:
            diffs.append(f"error {name}: code {code} in the doc, {defines.get(macro)} "
                         f"in the header")
    for macro, value in defines.items():
        if macro.startswith("ITH_ERR_") and macro[8:] not in errors:
            diffs.append(f"{macro}: no error code {macro[8:]} in the doc")

    if not status:
        diffs.append("job status table missing from the doc")
    for name, code in status.items():
        if defines.get("ITH_JOB_" + name) != code:
            diffs.append(f"job status {name}: code {code} in the doc, "
                         f"{defines.get('ITH_JOB_' + name)} in the header")

    # context and queue bases, both formulas evaluated for every index
    for key, macro in (("context", "ITH_CTX_BASE"), ("queue", "ITH_QUEUE_BASE")):
        if macro not in macros or bases[key] is None:
            diffs.append(f"{key} base: {macro}(i) or the doc formula is missing")
            continue
        arg, body = macros[macro]
        expr = re.sub(r"(0x[0-9A-Fa-f]+|\d+)[uU]", r"\1", body)
        for i in range(8):
            doc_value = eval(bases[key], {}, {"i": i})  # noqa: S307, formula from the doc
            hdr_value = eval(expr, {}, {arg.strip(): i})  # noqa: S307
            if doc_value != hdr_value:
                diffs.append(f"{key} {i}: base 0x{doc_value:X} in the doc, "
                             f"0x{hdr_value:X} in the header")
                break

    count = len(regs["global"]) + len(regs["context"]) + len(regs["queue"])
    if diffs:
        for line in diffs:
            print("regs: " + line)
        print(f"regs: {len(diffs)} differences")
        return 1
    print(f"regs: {count} registers match")
    return 0


if __name__ == "__main__":
    sys.exit(main())
