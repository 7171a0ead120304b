#!/usr/bin/env python3
"""Random-input bench that prints every output of one netlist on every clock."""
import argparse

from xcheck import ports

RESET_CYCLES = 8
CYCLES = 400
SEED = 7


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("top")
    parser.add_argument("-o", "--out", required=True)
    args = parser.parse_args()

    port_list = ports(args.netlist, args.top)
    lines = ["`timescale 1ns / 1ps", "", "module tb;"]
    for direction, width, name in port_list:
        kind = "reg" if direction == "input" else "wire"
        lines.append(f"  {kind} [{width - 1}:0] {name};")
    lines += ["", "  integer cycle;", "  integer bit_index;", "  integer seed;", ""]

    lines.append(f"  {args.top} dut (")
    lines.append(",\n".join(f"      .{name}({name})" for _, _, name in port_list))
    lines += ["  );", "", "  always #1 clk_i = !clk_i;", ""]

    # reset from X, then new random inputs at every falling edge
    lines += [
        "  initial begin",
        f"    seed = {SEED};",
        "    clk_i = 0;",
        "    rst_ni = 0;",
        f"    for (cycle = 0; cycle < {CYCLES}; cycle = cycle + 1) begin",
        "      @(negedge clk_i);",
        f"      if (cycle == {RESET_CYCLES}) rst_ni = 1;",
    ]
    for direction, width, name in port_list:
        if direction == "input" and name not in ("clk_i", "rst_ni"):
            lines.append(f"      for (bit_index = 0; bit_index < {width}; bit_index = bit_index + 1)")
            lines.append(f"        {name}[bit_index] = $random(seed);")
    lines.append("      #0.1;")
    for direction, _, name in port_list:
        if direction == "output":
            lines.append(f"      $display(\"%0d {name} %b\", cycle, {name});")
    lines += ["    end", "    $finish;", "  end", "endmodule", ""]
    with open(args.out, "w") as out:
        out.write("\n".join(lines))


if __name__ == "__main__":
    main()
