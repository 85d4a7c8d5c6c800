#!/usr/bin/env python3
"""Wrap a unit netlist for its parameterized instance in the RTL top"""
import re
import sys

TOP = re.compile(r"\(\* top =\s+1\s+\*\)\s*(?:\(\*[^)]*\*\)\s*)*module (\S+)\(")
PORT = re.compile(r"\n\s+(input|output|inout) (\[\d+:\d+\] )?(\S+);")
HEADER = re.compile(r"\bmodule\s+(\w+)\s*#\s*\((.*?)\)\s*\(", re.S)
PARAMETER = re.compile(r"parameter\s+(?:integer\s+)?(\w+)\s*=\s*([^,\n]+?)\s*(?:,|$)", re.M)


def main():
    if len(sys.argv) < 4:
        print("usage: wrap_unit.py <netlist> <unit rtl> <copy> [NAME=VALUE]...", file=sys.stderr)
        return 1
    source, rtl, copy = sys.argv[1:4]
    overrides = dict(arg.split("=", 1) for arg in sys.argv[4:])
    text = open(source).read()

    # Find the top module and its ports
    top = TOP.search(text)
    if top is None:
        print(f"wrap_unit: no top module in {source}", file=sys.stderr)
        return 1
    name = top.group(1)
    end = text.index("\nendmodule", top.start())
    ports = PORT.findall(text[top.start():end])
    if not ports:
        print(f"wrap_unit: no ports in {name}", file=sys.stderr)
        return 1

    # Take the parameters of the RTL module with the values of synthesis, which, like the flow,
    # ignores a value given for a parameter the module does not have
    parameters = []
    for header in HEADER.finditer(open(rtl).read()):
        if header.group(1) == name:
            parameters = PARAMETER.findall(header.group(2))
    parameters = [(parameter, overrides.get(parameter, value)) for parameter, value in parameters]

    # Rename the netlist module
    gates = name + "_gates"
    renamed = text[:top.start()] + top.group(0).replace(f"module {name}(", f"module {gates}(") \
        + text[top.end():]

    # Write the wrapper under the RTL name
    lines = ["", f"// Parameter wrapper of the {name} netlist", ""]
    if parameters:
        lines.append(f"module {name} #(")
        lines.append(",\n".join(f"    parameter integer {parameter} = {value}" for parameter, value in parameters))
        lines.append(") (")
    else:
        lines.append(f"module {name} (")
    lines.append(",\n".join(f"    {direction} wire {width or ''}{port}" for direction, width, port in ports))
    lines.append(");")
    if parameters:
        lines.append("")
        lines.append("  // Stop on a value the netlist was not synthesized with")
        lines.append("  initial begin")
        for parameter, value in parameters:
            lines.append(f"    if ({parameter} != {value}) begin")
            lines.append(f"      $display(\"ERROR {name} netlist has {parameter} = {value}, the instance sets %0d\","
                         f" {parameter});")
            lines.append("      $finish;")
            lines.append("    end")
        lines.append("  end")
    lines.append("")
    lines.append(f"  {gates} u_gates (")
    lines.append(",\n".join(f"      .{port}({port})" for _, _, port in ports))
    lines.append("  );")
    lines.append("")
    lines.append("endmodule")
    with open(copy, "w") as handle:
        handle.write(renamed + "\n".join(lines) + "\n")
    settings = ", ".join(f"{parameter} = {value}" for parameter, value in parameters) or "no parameters"
    print(f"wrap_unit: {name} as {gates}, {len(ports)} ports, {settings}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
