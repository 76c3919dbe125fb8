#!/usr/bin/env python3
"""Write the list of reset flops and clock gates of a netlist for gl_reset_check."""

import re
import sys

CELL = re.compile(r"^\s*(DFFASRHQNx1|ICGx1)_ASAP7_75t_R\s+(\S+)\s*\(")


def main():
    netlist, out = sys.argv[1], sys.argv[2]
    cells = []
    with open(netlist) as f:
        for line in f:
            match = CELL.match(line)
            if match:
                pin = "QN" if match.group(1).startswith("DFF") else "ENA"
                cells.append((match.group(2), pin))
    if not cells:
        sys.exit(f"{netlist}: no flop with reset found")

    # An escaped name needs a space before the pin
    with open(out, "w") as f:
        f.write(f"localparam int RESET_CELLS = {len(cells)};\n\n")
        f.write("task automatic check_reset_cells(output int unknown);\n")
        f.write("  unknown = 0;\n")
        for name, pin in cells:
            ref = name + " " if name.startswith("\\") else name
            label = name.lstrip("\\")
            f.write(f"  if (u_dut.{ref}.{pin} === 1'bx) begin\n")
            f.write("    unknown++;\n")
            f.write(f"    if (unknown <= 20) $display(\"unknown after reset: {label} {pin}\");\n")
            f.write("  end\n")
        f.write("endtask\n")


if __name__ == "__main__":
    main()
