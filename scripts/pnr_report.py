#!/usr/bin/env python3
"""Layout report reader"""

import argparse
import re
import sys
from pathlib import Path

SECTIONS = {
    "route.rpt": ("route", ["signal_nets", "unrouted_nets", "cells", "macros", "core_area_um2", "ports",
                            "port_delays_missing"]),
    "time_WC.rpt": ("time WC", ["setup_wns", "hold_wns", "setup_tns", "hold_tns"]),
    "time_BC.rpt": ("time BC", ["setup_wns", "hold_wns", "setup_tns", "hold_tns"]),
}
NUMBER = r"-?\d+(\.\d+)?([eE][-+]?\d+)?"


def read_section(path, title, keys, errors):
    """Values of one report file, every line checked"""
    if not path.is_file():
        errors.append(f"missing report {path}")
        return {}
    lines = [line.rstrip("\n") for line in path.read_text().splitlines()]
    if not lines or lines[0] != f"section {title}":
        errors.append(f"{path}: no 'section {title}' line")
        return {}
    if lines[-1] != f"end {title.split()[0]}":
        errors.append(f"{path}: section {title} not closed")
    values = {}
    for number, line in enumerate(lines[1:-1], 2):
        match = re.fullmatch(rf"(\w+) ({NUMBER})", line)
        if not match or match.group(1) not in keys:
            errors.append(f"{path}:{number}: unparsed line '{line}'")
            continue
        values[match.group(1)] = float(match.group(2))
    for key in keys:
        if key not in values:
            errors.append(f"{path}: no {key}")
    return values


def router_violations(path, errors):
    """Violation count of the last detailed routing iteration"""
    if not path.is_file():
        errors.append(f"missing router log {path}")
        return None
    counts = re.findall(r"Number of violations = (\d+)", path.read_text(errors="replace"))
    if not counts:
        errors.append(f"{path}: no violation count")
        return None
    return int(counts[-1])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("work", type=Path, help="layout folder of one unit")
    parser.add_argument("design")
    args = parser.parse_args()

    # Read every report
    errors = []
    reports = {name: read_section(args.work / name, title, keys, errors)
               for name, (title, keys) in SECTIONS.items()}
    drc = router_violations(args.work / "logs/asap7" / args.design / "base/5_2_route.log", errors)
    route = reports["route.rpt"]

    # Print the figures and check them
    design = args.design
    failures = []

    def measure(name, value, ok):
        print(f"MEASURE {design}_{name} {value}")
        if not ok:
            failures.append(f"{name} {value}")

    if route.keys() >= set(SECTIONS["route.rpt"][1]):
        print(f"MEASURE {design}_cells {route['cells']:.0f} and {route['macros']:.0f} macros")
        print(f"MEASURE {design}_core_area_um2 {route['core_area_um2']:.0f}")
        measure("unrouted_nets", f"{route['unrouted_nets']:.0f} of {route['signal_nets']:.0f}",
                route["unrouted_nets"] == 0)
        measure("port_delays_missing", f"{route['port_delays_missing']:.0f} of {route['ports']:.0f} ports",
                route["port_delays_missing"] == 0)
    if drc is not None:
        measure("drc", drc, drc == 0)
    for corner in ("WC", "BC"):
        timing = reports[f"time_{corner}.rpt"]
        for check in ("setup", "hold"):
            if f"{check}_wns" in timing:
                slack = timing[f"{check}_wns"] * 1e12
                measure(f"{corner}_{check}_slack_ps", f"{slack:.1f}", slack >= 0)

    # List the timing exceptions of the routed SDC
    sdc = args.work / "5_route.spef.sdc"
    if sdc.is_file():
        text = sdc.read_text().replace("\\\n", " ")
        for line in text.splitlines():
            if re.match(r"set_(false_path|multicycle_path|max_delay|min_delay|disable_timing)", line):
                print(f"   exception: {' '.join(line.split())}")
    else:
        errors.append(f"missing {sdc}")

    for error in errors:
        print(f"FAIL pnr {design}: {error}")
    for failure in failures:
        print(f"FAIL pnr {design}: {failure}")
    if errors or failures:
        return 1
    print(f"PASS pnr {design}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
