#!/usr/bin/env python3
"""Reset X check bench for one synthesized netlist."""
import argparse
import re
import sys

RESET_CYCLES = 8
CHECK_CYCLES = 32


def ports(netlist, top):
    text = open(netlist).read()
    start = re.search(r"^module\s+%s\b" % re.escape(top), text, re.M)
    if not start:
        sys.exit(f"{netlist}: no module {top}")
    body = text[start.end():text.index("endmodule", start.end())]
    found = []
    for direction, msb, lsb, name in re.findall(
            r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s*)?\\?([\w\[\]\.$]+)\s*;", body, re.M):
        width = int(msb) - int(lsb) + 1 if msb else 1
        found.append((direction, width, name))
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("top")
    parser.add_argument("outputs", nargs="+", help="control outputs that must be known")
    parser.add_argument("-o", "--out", required=True)
    args = parser.parse_args()

    port_list = ports(args.netlist, args.top)
    names = {name for _, _, name in port_list}
    missing = [name for name in args.outputs if name not in names]
    if missing:
        sys.exit(f"{args.top}: no output {' '.join(missing)}")

    lines = ["`timescale 1ns / 1ps", "", "module tb;"]
    for direction, width, name in port_list:
        kind = "reg" if direction == "input" else "wire"
        lines.append(f"  {kind} [{width - 1}:0] {name};")
    lines += ["", "  integer cycle;", "  integer unknown;", ""]

    lines.append(f"  {args.top} dut (")
    lines.append(",\n".join(f"      .{name}({name})" for _, _, name in port_list))
    lines += ["  );", ""]

    # idle inputs, clock and reset
    lines.append("  initial begin")
    for direction, width, name in port_list:
        if direction == "input" and name not in ("clk_i", "rst_ni"):
            lines.append(f"    {name} = 0;")
    lines += [
        "    clk_i = 0;",
        "    rst_ni = 0;",
        "    unknown = 0;",
        "  end",
        "",
        "  always #1 clk_i = !clk_i;",
        "",
        "  initial begin",
        f"    repeat ({RESET_CYCLES}) @(posedge clk_i);",
        "    @(negedge clk_i) rst_ni = 1;",
        f"    for (cycle = 0; cycle < {CHECK_CYCLES}; cycle = cycle + 1) begin",
        "      @(negedge clk_i);",
    ]
    for name in args.outputs:
        lines += [
            f"      if (^{name} === 1'bx) begin",
            f"        $display(\"X on {name} = %b, cycle %0d after reset\", {name}, cycle);",
            "        unknown = unknown + 1;",
            "      end",
        ]
    lines += [
        "    end",
        "    if (unknown == 0) $display(\"PASS %s\", \"" + args.top + "\");",
        "    else $display(\"FAIL %s, %0d unknown samples\", \"" + args.top + "\", unknown);",
        "    $finish;",
        "  end",
        "endmodule",
        "",
    ]
    with open(args.out, "w") as out:
        out.write("\n".join(lines))


if __name__ == "__main__":
    main()
