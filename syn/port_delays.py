#!/usr/bin/env python3
# =============================================================================
# port_delays.py : input and output delays of every unit from its neighbours
# =============================================================================
"""Write delays.sdc for every unit of syn/units.txt.

An input driven only by registered outputs of other units, by a chip input
or by a constant starts at REGISTERED_PS. An input driven by any unregistered
output starts at HALF_PS, and every output must arrive HALF_PS before the
edge, so a path through two units fits the cycle.
"""

import json
import re
import sys
from collections import defaultdict
from pathlib import Path

PERIOD_PS = 1876
HALF_PS = PERIOD_PS // 2
REGISTERED_PS = 150
NO_DELAY_PORTS = {"clk", "rst_n"}


def read_units(path):
    units = []
    for line in Path(path).read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        name, instance, count = line.split()
        units.append((name, instance, int(count)))
    return units


def read_outputs(path):
    """Kind of every output bit, by port name and bit index."""
    kinds = {}
    for line in Path(path).read_text().splitlines():
        fields = line.split()
        if len(fields) != 2:
            raise SystemExit(f"{path}: unparsed line: {line}")
        match = re.fullmatch(r"(.+?)(?:\[(\d+)\])?", fields[0])
        port, index = match.group(1), int(match.group(2) or 0)
        kinds[(port, index)] = fields[1]
    return kinds


def main():
    build = Path(sys.argv[1])
    units = read_units(sys.argv[2])
    top = json.loads((build / "top.json").read_text())["modules"]["dtm_top"]

    # Unit type of every instance, named by its module prefix
    unit_of_type = {}
    for name, instance, _ in units:
        leaf = instance.split(".")[-1]
        unit_of_type["dtm_" + leaf[2:]] = name
    kinds = {
        name: read_outputs(build / name / "outputs.txt") for name, _, _ in units
    }

    # Driver of every top-level bit
    driver = {}
    buffers = {}
    for port in top["ports"].values():
        if port["direction"] == "input":
            for bit in port["bits"]:
                driver[bit] = ("chip", None, None)
    for cell_name, cell in top["cells"].items():
        kind = cell["type"].split("$dtm_top")[0]
        for pin, bits in cell["connections"].items():
            if cell["port_directions"][pin] != "output":
                continue
            for index, bit in enumerate(bits):
                if kind == "$buf":
                    buffers[bit] = cell["connections"]["A"][index]
                else:
                    driver[bit] = (kind, pin, index)

    def source_kind(bit):
        while bit in buffers:
            bit = buffers[bit]
        if isinstance(bit, str):
            return "constant"
        if bit not in driver:
            raise SystemExit(f"undriven top-level bit {bit}")
        kind, pin, index = driver[bit]
        if kind == "chip":
            return "registered"
        if kind == "dtm_reset_sync":
            return "registered"
        if kind not in unit_of_type:
            raise SystemExit(f"no unit for driver {kind}")
        found = kinds[unit_of_type[kind]].get((pin, index))
        if found is None:
            raise SystemExit(f"no timing kind for {kind}.{pin}[{index}]")
        return found

    for name, instance, _ in units:
        cell = top["cells"][instance]
        lines = []
        for pin, bits in sorted(cell["connections"].items()):
            direction = cell["port_directions"][pin]
            if pin in NO_DELAY_PORTS:
                continue
            if direction == "output":
                target = f"[get_ports {{{pin}}}]" if len(bits) == 1 else \
                    f"[get_ports {{{pin}[*]}}]"
                lines.append(f"set_output_delay {HALF_PS} -clock clk {target}")
                continue
            delays = defaultdict(list)
            for index, bit in enumerate(bits):
                late = source_kind(bit) == "logic"
                delays[HALF_PS if late else REGISTERED_PS].append(index)
            for delay, indices in sorted(delays.items()):
                if len(bits) == 1:
                    targets = [f"{{{pin}}}"]
                elif len(indices) == len(bits):
                    targets = [f"{{{pin}[*]}}"]
                else:
                    targets = [f"{{{pin}[{index}]}}" for index in indices]
                for start in range(0, len(targets), 16):
                    group = " ".join(targets[start:start + 16])
                    lines.append(
                        f"set_input_delay {delay} -clock clk [get_ports {{{group}}}]"
                    )
        (build / name / "delays.sdc").write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
