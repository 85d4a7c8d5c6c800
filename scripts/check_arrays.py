#!/usr/bin/env python3
"""Array size check on the elaborated design"""

import argparse
import re
import sys
from collections import defaultdict

WRAPPERS = ("itz_ram_1rw", "itz_ram_1r1w")


def module_base(name):
    return name.lstrip("\\").split("$", 1)[0]


def signal_bits(text, widths):
    """Bits per wire in an RTLIL signal expression"""
    bits = defaultdict(int)
    text = text.strip().strip("{}").strip()
    for match in re.finditer(r"(\\\S+|\$\S+)(?: \[(\d+)(?::(\d+))?\])?|(\d+)'[01xz]+", text):
        name, high, low, constant = match.groups()
        if constant:
            continue
        if high is None:
            bits[name] += widths.get(name, 1)
        elif low is None:
            bits[name] += 1
        else:
            bits[name] += abs(int(high) - int(low)) + 1
    return bits


def array_name(wire):
    """Name of the array that a register belongs to (element indices removed)"""
    return re.sub(r"(\[\d+\])+$", "", wire)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("rtlil")
    parser.add_argument("--max-bits", type=int, default=4096)
    args = parser.parse_args()

    memories = []
    flops = defaultdict(int)
    widths = {}
    module = None
    cell_type = None
    modules = 0
    with open(args.rtlil) as file:
        for line in file:
            words = line.split()
            if not words:
                continue
            if words[0] == "module":
                module = words[1]
                widths = {}
                modules += 1
            elif words[0] == "wire":
                width = int(words[words.index("width") + 1]) if "width" in words else 1
                widths[words[-1]] = width
            elif words[0] == "memory":
                width = int(words[words.index("width") + 1]) if "width" in words else 1
                size = int(words[words.index("size") + 1])
                memories.append((width * size, module, words[-1], width, size))
            elif words[0] == "cell":
                cell_type = words[1]
            elif words[0] == "end":
                cell_type = None
            elif words[:2] == ["connect", "\\Q"] and cell_type and "dff" in cell_type:
                for wire, count in signal_bits(line.split("\\Q", 1)[1], widths).items():
                    flops[(module, array_name(wire))] += count
    if modules == 0:
        print(f"FAIL arrays: no module read from {args.rtlil}")
        return 1

    # Report the largest arrays outside the RAM wrappers
    fail = 0
    print(f"== arrays: {modules} modules in {args.rtlil}, limit {args.max_bits} bits outside {', '.join(WRAPPERS)}")
    outside = [m for m in memories if module_base(m[1]) not in WRAPPERS]
    registers = sorted(((bits, mod, wire) for (mod, wire), bits in flops.items()
                        if module_base(mod) not in WRAPPERS), reverse=True)
    for bits, mod, wire, width, size in sorted(outside, reverse=True)[:5]:
        print(f"   memory {bits:6d} bits ({size} x {width}) {mod.lstrip(chr(92))} {wire}")
    for bits, mod, wire in registers[:5]:
        print(f"   flops  {bits:6d} bits {mod.lstrip(chr(92))} {wire}")
    for bits, mod, wire, width, size in outside:
        if bits > args.max_bits:
            print(f"FAIL arrays: memory {wire} of {mod} has {bits} bits outside a RAM wrapper")
            fail = 1
    for bits, mod, wire in registers:
        if bits > args.max_bits:
            print(f"FAIL arrays: register {wire} of {mod} has {bits} bits in flip-flops")
            fail = 1
    print(f"MEASURE arrays_largest_memory_bits {max((m[0] for m in outside), default=0)}")
    print(f"MEASURE arrays_largest_register_bits {registers[0][0] if registers else 0}")
    if not fail:
        print("PASS arrays")
    return fail


if __name__ == "__main__":
    sys.exit(main())
