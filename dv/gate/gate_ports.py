#!/usr/bin/env python3
# =============================================================================
# gate_ports.py : port widths of a netlist for its reset testbench
# =============================================================================

import argparse
import re
import sys

NAME = r"(\\\S+|[A-Za-z_][\w$]*)"
MODULE_LINE = re.compile(r"^module\s+%s\s*[(;]" % NAME)
PORT_LINE = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?%s\s*;\s*$" % NAME)
CELL_LINE = re.compile(r"^\s+%s\s+(?:#|%s\s*\()" % (NAME, NAME))
KEYWORDS = {"input", "output", "inout", "wire", "reg", "assign", "supply0", "supply1"}
CONNECTION = re.compile(r"\.(\w+)\s*\(")


def fail(message):
    sys.exit("gate_ports.py: " + message)


def camel(name):
    return "".join(part.capitalize() for part in name.split("_"))


def read_netlist(path):
    ports = {}
    used = set()
    module = None
    try:
        handle = open(path)
    except OSError as error:
        fail("%s: %s" % (path, error.strerror))
    with handle:
        for number, line in enumerate(handle, 1):
            if module is None:
                match = MODULE_LINE.match(line)
                if match:
                    module = match.group(1)
                    ports[module] = []
                continue
            if line.startswith("endmodule"):
                module = None
                continue
            if re.match(r"^\s*(input|output|inout)\b", line):
                match = PORT_LINE.match(line)
                if not match:
                    fail("%s:%d: port line not understood: %s" % (path, number, line.strip()))
                direction, msb, lsb, name = match.groups()
                width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
                ports[module].append((name, direction, width))
                continue
            match = CELL_LINE.match(line)
            if match and match.group(1) not in KEYWORDS:
                used.add(match.group(1))
    if module is not None:
        fail("%s: module %s has no endmodule" % (path, module))
    return ports, used


def connections(path):
    try:
        text = open(path).read()
    except OSError as error:
        fail("%s: %s" % (path, error.strerror))
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    text = re.sub(r"//[^\n]*", " ", text)
    return set(CONNECTION.findall(text))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("testbench")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    ports, used = read_netlist(args.netlist)
    tops = sorted(module for module in ports if module not in used)
    if not tops:
        fail("%s: no top module found" % args.netlist)

    # Per-index netlists of one block must share their ports
    reference = ports[tops[0]]
    if not reference:
        fail("%s: module %s has no ports" % (args.netlist, tops[0]))
    for top in tops[1:]:
        if ports[top] != reference:
            fail("%s: ports of %s differ from those of %s" % (args.netlist, top, tops[0]))

    # A port left open floats at Z, which reads as X in every cell it reaches
    connected = connections(args.testbench)
    names = [name for name, _, _ in reference]
    missing = [name for name in names if name not in connected]
    unknown = sorted(name for name in connected if name not in names)
    if missing:
        fail("%s: ports of %s not connected: %s" % (args.testbench, tops[0], " ".join(missing)))
    if unknown:
        fail("%s: connections to no port of %s: %s" % (args.testbench, tops[0], " ".join(unknown)))

    lines = ["// Port widths of %s, taken from %s" % (" ".join(tops), args.netlist)]
    column = max(len(camel(name)) for name in names) + len("Width")
    for name, _, width in reference:
        lines.append("localparam integer %-*s = %d;" % (column, camel(name) + "Width", width))
    with open(args.output, "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
