#!/usr/bin/env python3
"""Copy a unit netlist with an X watcher"""
import re
import sys

FLOP = re.compile(r"\n\s+(DFF\w+)\s+(\\\S+ |\S+)\s*\((.*?)\);", re.S)
MACRO = re.compile(r"\n\s+(fake\w+)\s+(\\\S+ |\S+)\s*\((.*?)\);", re.S)
INPUT = re.compile(r"\n\s+input (\[\d+:\d+\] )?(\S+);")
TOP = re.compile(r"\(\* top =\s+1\s+\*\)\s*(?:\(\*[^)]*\*\)\s*)*module (\S+)\(")


def main():
    if len(sys.argv) not in (3, 4):
        print("usage: watch_x.py <netlist> <copy> [line limit]", file=sys.stderr)
        return 1
    source, copy = sys.argv[1], sys.argv[2]
    limit = int(sys.argv[3]) if len(sys.argv) == 4 else 5000
    text = open(source).read()

    # Find the top module
    top = TOP.search(text)
    if top is None:
        print(f"watch_x: no top module in {source}", file=sys.stderr)
        return 1
    end = text.index("\nendmodule", top.start())
    body = text[top.start():end]

    # Collect flop outputs, macro read data and inputs
    nets = []
    for match in FLOP.finditer(body):
        pin = re.search(r"\.QN?\(([^()]*)\)", match.group(3))
        if pin:
            nets.append((pin.group(1).strip(), "FF " + match.group(2).strip().lstrip("\\")))
    for match in MACRO.finditer(body):
        pin = re.search(r"\.(rd_out|rdata_out)\(([^()]*)\)", match.group(3))
        if pin:
            nets.append((pin.group(2).strip(), "RAM " + match.group(2).strip().lstrip("\\")))
    for match in INPUT.finditer(body):
        if match.group(2) != "clk":
            nets.append((match.group(2), "IN " + match.group(2)))
    if not nets:
        print(f"watch_x: nothing to watch in {top.group(1)}", file=sys.stderr)
        return 1

    # Write one watcher per net
    lines = [
        "",
        "  // Report known-to-X changes",
        "  integer watch_x_count = 0;",
        "  reg watch_x_on = 1'b0;",
        "  always @(posedge clk) if (rst_n === 1'b1) watch_x_on <= 1'b1;",
    ]
    for index, (net, label) in enumerate(nets):
        label = label.replace('"', "'").replace("\\", "")
        lines.append(f"  reg watch_x_known_{index} = 1'b0;")
        lines.append(
            f"  always @({net} ) if ((^{net} ) === 1'bx) begin"
            f" if (watch_x_known_{index} && watch_x_on && watch_x_count < {limit}) begin"
            f" $display(\"WATCH_X %0t {label} %b\", $time, {net} ); watch_x_count = watch_x_count + 1; end"
            f" watch_x_known_{index} = 1'b0; end else watch_x_known_{index} = 1'b1;")
    with open(copy, "w") as handle:
        handle.write(text[:end] + "\n".join(lines) + text[end:])
    print(f"watch_x: {top.group(1)}, {len(nets)} nets watched")
    return 0


if __name__ == "__main__":
    sys.exit(main())
