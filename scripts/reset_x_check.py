#!/usr/bin/env python3
"""Check a three-valued simulation that starts with every flip-flop and RAM word unknown, holds rst_n low for one
clock edge and then keeps every input idle. Fails when an output or a flip-flop reset by rst_n holds an unknown bit
in any cycle after the reset edge, unless the flip-flop is named in the allowed list."""

import argparse
import fnmatch
import json
import re
import sys

FLOPS = {"$sdff", "$sdffe", "$sdffce"}


def reset_flops(design, top):
    """Named bits of the flip-flops whose synchronous reset is rst_n, as {net: set(bit)}."""
    module = design["modules"][top]
    rst_bits = set(module["netnames"]["rst_n"]["bits"])
    named = {}
    for name, net in module["netnames"].items():
        if net.get("hide_name", 0):
            continue
        for index, bit in enumerate(net["bits"]):
            if isinstance(bit, int):
                named.setdefault(bit, (name, index))
    wanted = {}
    for cell in module["cells"].values():
        if cell["type"] not in FLOPS or cell["connections"]["SRST"][0] not in rst_bits:
            continue
        for bit in cell["connections"]["Q"]:
            if bit in named:
                name, index = named[bit]
                wanted.setdefault(name, set()).add(index)
    outputs = {name: set(range(len(port["bits"]))) for name, port in module["ports"].items()
               if port["direction"] == "output"}
    return wanted, outputs


def scan_vcd(path, wanted, outputs):
    """Cycles after the reset edge in which a wanted bit is unknown, as {net: set(cycle)}."""
    codes = {}
    scope = []
    widths = {}
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if not words:
                continue
            if words[0] == "$scope":
                scope.append(words[2])
            elif words[0] == "$upscope":
                scope.pop()
            elif words[0] == "$var":
                name = ".".join(scope[1:] + [words[4]])
                code = words[3]
                if name in wanted or name in outputs or name == "clk":
                    codes.setdefault(code, []).append(name)
                    widths[name] = int(words[2])
            elif words[0] == "$enddefinitions":
                break
        values = {}
        bad = {}
        edge = 0
        clk_code = next(code for code, names in codes.items() if "clk" in names)
        pending = False

        def check():
            for name, value in values.items():
                indices = wanted.get(name) or outputs.get(name)
                if indices is None or "x" not in value and "z" not in value:
                    continue
                padded = value.rjust(widths[name], value[0] if value[0] in "xz" else "0")
                if any(padded[widths[name] - 1 - i] in "xz" for i in indices if i < widths[name]):
                    bad.setdefault(name, set()).add(edge)

        for line in handle:
            if line.startswith("#"):
                if pending:
                    check()
                    pending = False
                continue
            if line[0] == "b":
                value, code = line[1:].split()
            else:
                value, code = line[0], line[1:].strip()
            if code not in codes:
                continue
            for name in codes[code]:
                if name == "clk":
                    if value == "1":
                        edge += 1
                        pending = edge >= 1
                else:
                    values[name] = value
        if pending:
            check()
    return bad, edge


def literal_brackets(pattern):
    """Make the brackets of a generate index such as [0] match themselves, and keep [iq] as a set."""
    return re.sub(r"\[(\d+)\]", r"[[]\1[]]", pattern)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("design", help="JSON of the simulated design, written before sim")
    parser.add_argument("vcd", help="VCD written by sim")
    parser.add_argument("--top", default="itz_reset_tie")
    parser.add_argument("--allow", action="append", default=[], help="glob of flip-flops that may hold X")
    args = parser.parse_args()
    with open(args.design) as handle:
        design = json.load(handle)
    wanted, outputs = reset_flops(design, args.top)
    bits = sum(len(indices) for indices in wanted.values())
    print(f"reset_x: {len(wanted)} named registers ({bits} bits) reset by rst_n, {len(outputs)} outputs")
    bad, edges = scan_vcd(args.vcd, wanted, outputs)
    print(f"reset_x: {edges} clock edges, the first with rst_n low")
    fail = 0
    for name in sorted(bad):
        cycles = sorted(bad[name])
        allowed = any(fnmatch.fnmatchcase(name, literal_brackets(pattern)) for pattern in args.allow)
        kind = "allowed" if allowed else ("OUTPUT" if name in outputs else "REGISTER")
        print(f"reset_x: {kind} {name} unknown after edges {cycles[0]} to {cycles[-1]} ({len(cycles)} edges)")
        if not allowed:
            fail = 1
    print("reset_x: FAIL" if fail else "reset_x: PASS")
    return fail


if __name__ == "__main__":
    sys.exit(main())
