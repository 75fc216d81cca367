#!/usr/bin/env python3
"""Group a Yosys netlist's flops into one always block per module and event list."""
import re
import sys
from collections import OrderedDict

EDGE_BLOCK = re.compile(r"^  always @\((posedge|negedge) ")


def group_flops(lines):
    grouped = []
    blocks = OrderedDict()
    body = None
    count = 0

    for line in lines:
        # A block's statement lines are indented past the block header
        if body is not None:
            if line.startswith("    "):
                body.append(line)
                continue
            body = None

        if EDGE_BLOCK.match(line):
            body = blocks.setdefault(line.rstrip("\n"), [])
            count += 1
            continue

        # Each flop's statement is a whole if-else, so they can follow one another
        if line.startswith("endmodule"):
            for header, statements in blocks.items():
                grouped.append(header + " begin\n")
                grouped.extend(statements)
                grouped.append("  end\n")
            blocks.clear()

        grouped.append(line)

    return grouped, count


def main():
    source, target = sys.argv[1], sys.argv[2]
    with open(source) as netlist:
        grouped, count = group_flops(netlist)
    if count == 0:
        sys.exit(f"{source}: no clocked always block found")
    with open(target, "w") as netlist:
        netlist.writelines(grouped)


if __name__ == "__main__":
    main()
