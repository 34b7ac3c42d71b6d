#!/usr/bin/env python3
# =============================================================================
# port_delays.py : input and output delays of every unit from its neighbours
# =============================================================================
"""Write delays.sdc for every unit of syn/units.txt.

An input starts at the latest arrival, measured at the previous timing pass,
of the unit outputs that drive it, plus WIRE_PS. Chip inputs start at
CHIP_INPUT_PS and constants at zero. rst_n starts at RESET_TREE_PS, the
budget of the top-level reset tree. A chip output must arrive CHIP_OUTPUT_PS
before the edge. An output to another unit has no delay of its own, because
its path is timed to the flop in the receiver.

The script exits with 0 when the delays are new or changed and writes
settled when they match the previous pass to within SETTLE_PS.
"""

import json
import re
import sys
from pathlib import Path

WIRE_PS = 50
CHIP_INPUT_PS = 150
CHIP_OUTPUT_PS = 938
SETTLE_PS = 1.0
RESET_TREE_PS = 469
NO_DELAY_PORTS = {"clk"}


def read_units(path):
    units = []
    for line in Path(path).read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        name, instance, count = line.split()
        units.append((name, instance, int(count)))
    return units


def read_arrivals(path):
    """Arrival of every output bit, by port name and bit index."""
    arrivals = {}
    if not path.is_file():
        return None
    for line in path.read_text().splitlines():
        fields = line.split()
        match = re.fullmatch(r"(.+?)(?:\[(\d+)\])?", fields[0]) if fields else None
        if len(fields) != 2 or not match:
            raise SystemExit(f"{path}: unparsed line: {line}")
        arrivals[(match.group(1), int(match.group(2) or 0))] = float(fields[1])
    return arrivals


def read_delays(path):
    delays = {}
    if not path.is_file():
        return delays
    for line in path.read_text().splitlines():
        match = re.fullmatch(r"set_(input|output)_delay (\S+) -clock clk "
                             r"\[get_ports \{(.+)\}\]", line)
        if not match:
            raise SystemExit(f"{path}: unparsed line: {line}")
        delays[(match.group(1), match.group(3))] = float(match.group(2))
    return delays


def main():
    build = Path(sys.argv[1])
    units = read_units(sys.argv[2])
    top = json.loads((build / "top.json").read_text())["modules"]["dtm_top"]

    unit_of_type = {}
    for name, instance, _ in units:
        leaf = instance.split(".")[-1]
        unit_of_type["dtm_" + leaf[2:]] = name
    arrivals = {name: read_arrivals(build / name / "arrivals.txt")
                for name, _, _ in units}

    # Driver of every top-level bit, through the wires of dtm_top
    driver = {}
    buffers = {}
    chip_outputs = set()
    for port in top["ports"].values():
        bits = port["bits"]
        if port["direction"] == "input":
            for bit in bits:
                driver[bit] = ("chip", None, None)
        else:
            chip_outputs.update(bits)
    for cell in top["cells"].values():
        kind = cell["type"].split("$dtm_top")[0]
        for pin, bits in cell["connections"].items():
            if cell["port_directions"][pin] != "output":
                continue
            for index, bit in enumerate(bits):
                if kind == "$buf":
                    buffers[bit] = cell["connections"]["A"][index]
                else:
                    driver[bit] = (kind, pin, index)
    readers = {}
    for cell in top["cells"].values():
        if cell["type"] == "$buf":
            for index, bit in enumerate(cell["connections"]["A"]):
                readers.setdefault(bit, []).append(cell["connections"]["Y"][index])

    def arrival(bit):
        while bit in buffers:
            bit = buffers[bit]
        if isinstance(bit, str):
            return 0.0
        if bit not in driver:
            raise SystemExit(f"undriven top-level bit {bit}")
        kind, pin, index = driver[bit]
        if kind == "chip":
            return CHIP_INPUT_PS
        if kind == "dtm_reset_sync":
            return CHIP_INPUT_PS
        if kind not in unit_of_type:
            raise SystemExit(f"no unit for driver {kind}")
        table = arrivals[unit_of_type[kind]]
        if table is None:
            return WIRE_PS
        if (pin, index) not in table:
            raise SystemExit(f"no arrival for {kind}.{pin}[{index}]")
        return table[(pin, index)] + WIRE_PS

    def reaches_chip(bit):
        pending = [bit]
        while pending:
            bit = pending.pop()
            if bit in chip_outputs:
                return True
            pending.extend(readers.get(bit, []))
        return False

    settled = True
    for name, instance, _ in units:
        cell = top["cells"][instance]
        lines = []
        for pin, bits in sorted(cell["connections"].items()):
            if pin in NO_DELAY_PORTS:
                continue
            for index, bit in enumerate(bits):
                target = pin if len(bits) == 1 else f"{pin}[{index}]"
                if cell["port_directions"][pin] == "output":
                    if reaches_chip(bit):
                        lines.append(f"set_output_delay {CHIP_OUTPUT_PS} -clock clk "
                                     f"[get_ports {{{target}}}]")
                    continue
                delay = RESET_TREE_PS if pin == "rst_n" else arrival(bit)
                lines.append(f"set_input_delay {delay:.1f} -clock clk "
                             f"[get_ports {{{target}}}]")
        path = build / name / "delays.sdc"
        before = read_delays(path)
        text = "\n".join(lines) + "\n"
        path.write_text(text)
        after = read_delays(path)
        if before.keys() != after.keys() or any(
                abs(before[key] - after[key]) > SETTLE_PS for key in after):
            settled = False
    marker = build / "settled"
    if settled:
        marker.write_text("port delays settled\n")
    elif marker.exists():
        marker.unlink()


if __name__ == "__main__":
    main()
