#!/usr/bin/env python3
# =============================================================================
# gate_shim.py : RTL-named wrapper around a unit netlist
# =============================================================================

import argparse
import re
import sys

PORT_LINE = re.compile(
    r"^\s*(input|output)\s+(.*?)\s*\b(\w+)\s*((?:\[[^\]]+\]\s*)*),?\s*(//.*)?$")
DIM = re.compile(r"\[((?:[^\]:]|::)+)\]")


def camel(name):
    return "".join(part.capitalize() for part in name.split("_"))


def module_text(path, module, closing, what):
    text = open(path).read()
    start = re.search(r"^module\s+%s\b" % re.escape(module), text, re.M)
    if not start:
        sys.exit("%s: module %s not found" % (path, module))
    end = text.find(closing, start.start())
    if end < 0:
        sys.exit("%s: end of %s %s not found" % (path, what, module))
    return text[start.start():end + len(closing)]


def read_header(path, module):
    return module_text(path, module, "\n);", "the port list of")


def read_ports(header):
    port_list = header[header.rfind(") (") + 3:]
    ports = []
    for line in port_list.splitlines():
        if not re.match(r"^\s*(input|output)\b", line):
            continue
        match = PORT_LINE.match(line)
        if not match:
            sys.exit("port line not understood: %s" % line.strip())
        direction, _, name, dims, _ = match.groups()
        sizes = DIM.findall(dims)
        if dims and len(sizes) != dims.count("["):
            sys.exit("port %s: only [size] unpacked dimensions are handled" % name)
        ports.append((direction, name, [size.strip() for size in sizes]))
    return ports


def flat_port(direction, name, sizes):
    width = camel(name) + "Width"
    element = name + "[0]" * len(sizes)
    total = " * ".join(["(%s)" % size for size in sizes] + [width])
    lines = [
        "  localparam int unsigned %s = $bits(%s);" % (width, element),
        "  logic [%s-1:0] gate_%s;" % (total, name),
        "",
    ]

    # Elements are assigned one at a time, because Verilator 5.052 emits
    # VL_PACK_W_UI for a stream over a 2-D array of wide elements, and the C++
    # compile fails. Element [i0][i1] takes the place it has in a packed array.
    indent = "  "
    offset = ""
    for level, size in enumerate(sizes):
        index = "i%d" % level
        lines.append("%sfor (genvar %s = 0; %s < %s; %s++) begin : g_%s_%d"
                     % (indent, index, index, size, index, name, level))
        offset = index if not offset else "(%s) * (%s) + %s" % (offset, size, index)
        indent += "  "
    select = "gate_%s[(%s) * %s +: %s]" % (name, offset, width, width)
    element = name + "".join("[i%d]" % level for level in range(len(sizes)))
    if direction == "input":
        lines.append("%sassign %s = %s;" % (indent, select, element))
    else:
        lines.append("%sassign %s = %s;" % (indent, element, select))
    for _ in sizes:
        indent = indent[:-2]
        lines.append("%send" % indent)
    lines.append("")
    return lines


def instance(netlist, connections, pad, indent):
    lines = ["%s%s u_gate (" % (indent, netlist)]
    lines.append(",\n".join("%s    .%s(%s)" % (indent, name.ljust(pad), signal)
                            for name, signal in connections))
    lines.append("%s);" % indent)
    return lines


def read_widths(path, module):
    widths = {}
    for match in re.finditer(r"^\s*(?:input|output)\s+(?:\[(\d+):(\d+)\]\s*)?(\w+);",
                             module_text(path, module, "\nendmodule", "module"), re.M):
        high, low, name = match.groups()
        widths[name] = int(high) - int(low) + 1 if high else 1
    return widths


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("rtl", help="source file of the RTL module")
    parser.add_argument("module", help="RTL module to stand in for")
    parser.add_argument("netlist", help="netlist module with flat vector ports")
    parser.add_argument("netlist_file", help="Verilog file of the netlist")
    parser.add_argument("--index", metavar="PARAM=COUNT",
                        help="one netlist per value of an index parameter, "
                             "named NETLIST_0 to NETLIST_<COUNT-1>")
    parser.add_argument("--param", metavar="NAME=VALUE", action="append", default=[],
                        help="parameter value the netlist was synthesized with")
    parser.add_argument("-o", "--output", default="-")
    args = parser.parse_args()

    header = read_header(args.rtl, args.module)
    ports = read_ports(header)
    if not ports:
        sys.exit("%s: no ports found" % args.module)
    if args.index:
        param, count = args.index.split("=")
        netlists = ["%s_%d" % (args.netlist, value) for value in range(int(count))]
    else:
        param = None
        netlists = [args.netlist]
    widths = read_widths(args.netlist_file, netlists[0])
    for netlist in netlists[1:]:
        if read_widths(args.netlist_file, netlist) != widths:
            sys.exit("ports of %s and %s differ" % (netlists[0], netlist))
    names = [name for _, name, _ in ports]
    if sorted(names) != sorted(widths):
        sys.exit("ports of %s and %s differ: %s" % (
            args.module, args.netlist, " ".join(sorted(set(names) ^ set(widths)))))

    out = [
        "// " + "=" * 77,
        "// %s.sv : %s netlist under the RTL module name" % (args.module, args.netlist),
        "// " + "=" * 77,
        "// Generated by dv/gate/gate_shim.py from %s. Do not edit." % args.rtl,
        "",
        header,
        "",
    ]

    body = []
    connections = []
    for direction, name, sizes in ports:
        if sizes:
            body += flat_port(direction, name, sizes)
            connections.append((name, "gate_" + name))
        else:
            connections.append((name, name))

    out.append("  // " + "-" * 75)
    out.append("  // Unpacked ports to flat vectors")
    out.append("  // " + "-" * 75)
    out.append("")
    out += body

    if args.param:
        out.append("  // " + "-" * 75)
        out.append("  // Parameters of the netlist")
        out.append("  // " + "-" * 75)
        out.append("")
        for setting in args.param:
            name, value = setting.split("=")
            if not re.search(r"\bparameter\b[^;,)]*\b%s\b" % re.escape(name), header):
                sys.exit("%s: no parameter %s" % (args.module, name))
            out.append("  if (%s != %s) begin : g_param_%s" % (name, value, name))
            out.append("    $error(\"%s is %%0d, the netlist was synthesized with %s\", %s);"
                       % (name, value, name))
            out.append("  end")
        out.append("")

    # Width mismatches are lint warnings, which the simulation builds turn off
    out.append("  // " + "-" * 75)
    out.append("  // Port widths against the netlist")
    out.append("  // " + "-" * 75)
    out.append("")
    for name, signal in connections:
        out.append("  if ($bits(%s) != %d) begin : g_width_%s" % (signal, widths[name], name))
        out.append("    $error(\"%s is %%0d bits, the netlist port %d\", $bits(%s));"
                   % (name, widths[name], signal))
        out.append("  end")
    out.append("")

    out.append("  // " + "-" * 75)
    out.append("  // Netlist")
    out.append("  // " + "-" * 75)
    out.append("")
    pad = max(len(name) for name, _ in connections)
    if param is None:
        out += instance(args.netlist, connections, pad, "  ")
    else:
        for value, netlist in enumerate(netlists):
            out.append("  %sif (%s == %d) begin : g_gate_%d"
                       % ("end else " if value else "", param, value, value))
            out += instance(netlist, connections, pad, "    ")
        out.append("  end else begin : g_no_netlist")
        out.append("    $error(\"no netlist for %s %%0d\", %s);" % (param, param))
        out.append("  end")
    out.append("")
    out.append("endmodule")

    text = "\n".join(out) + "\n"
    if args.output == "-":
        sys.stdout.write(text)
    else:
        with open(args.output, "w") as handle:
            handle.write(text)


if __name__ == "__main__":
    main()
