#!/usr/bin/env python3
"""Gate-level wrapper of the synthesized bth_top."""

import argparse
import re
import sys

PORT = re.compile(r"^\s*(input|output)\s+(\\\S+|\w+)\s*;")
BIT = re.compile(r"^\\(\w+)\[(\d+)\]$")


def fail(message):
    print(f"gl: {message}", file=sys.stderr)
    sys.exit(1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--gates", required=True, help="netlist with its top module renamed")
    parser.add_argument("--wrapper", required=True)
    args = parser.parse_args()
    inner = f"{args.top}_gates"

    # Rename the top module and collect its ports
    header = re.compile(rf"^module\s+{re.escape(args.top)}\s*\(")
    renamed = False
    ports = {}
    order = []
    with open(args.netlist) as source, open(args.gates, "w") as gates:
        for line in source:
            if not renamed and header.match(line):
                line = header.sub(f"module {inner}(", line, count=1)
                renamed = True
            elif renamed:
                match = PORT.match(line)
                if match:
                    direction, name = match.groups()
                    bit = BIT.match(name)
                    base, index = (bit.group(1), int(bit.group(2))) if bit else (name.lstrip("\\"), None)
                    if base not in ports:
                        ports[base] = {"direction": direction, "bus": index is not None, "bits": set()}
                        order.append(base)
                    port = ports[base]
                    if port["direction"] != direction:
                        fail(f"port {base} has bits of both directions")
                    if port["bus"] != (index is not None):
                        fail(f"port {base} is both a bus and a single bit")
                    if index is not None:
                        port["bits"].add(index)
            gates.write(line)
    if not renamed:
        fail(f"module {args.top} not found in {args.netlist}")
    if not ports:
        fail(f"no ports found on {args.top} in {args.netlist}")

    # Join the split bits of each bus again
    lines = [f"// Gate-level {args.top}, written by dv/gl/gl_wrapper.py from {args.netlist}", ""]
    lines.append(f"module {args.top} (")
    lines.append(",\n".join(f"    {name}" for name in order))
    lines.append(");")
    lines.append("")
    for name in order:
        port = ports[name]
        bits = sorted(port["bits"])
        if bits and bits != list(range(len(bits))):
            fail(f"bus {name} does not have bits 0 to {len(bits) - 1}")
        width = f"[{len(bits) - 1}:0] " if bits else ""
        lines.append(f"  {port['direction']} {width}{name};")
    lines.append("")
    lines.append(f"  {inner} u_gates (")
    connections = []
    for name in order:
        bits = sorted(ports[name]["bits"])
        if bits:
            connections += [f"      .\\{name}[{bit}] ({name}[{bit}])" for bit in bits]
        else:
            connections.append(f"      .{name}({name})")
    lines.append(",\n".join(connections))
    lines.append("  );")
    lines.append("")
    lines.append("endmodule")
    with open(args.wrapper, "w") as wrapper:
        wrapper.write("\n".join(lines) + "\n")
    total = sum(max(1, len(ports[name]["bits"])) for name in order)
    print(f"gl: wrapper for {len(order)} ports ({total} bits) written to {args.wrapper}")


if __name__ == "__main__":
    main()
