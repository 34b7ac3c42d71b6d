#!/usr/bin/env python3
# =============================================================================
# registered_outputs.py : outputs of a flattened unit that come from flops
# =============================================================================
"""Print every output bit of a flattened unit netlist as registered, logic or
constant. An output is registered when only buffers and inverters lie between
it and a flop. The netlist may be mapped to ASAP7 cells or be the coarse
netlist of Yosys proc and flatten."""

import json
import sys

PASS_CELLS = ("BUF", "INV", "HB", "$pos", "$not", "$buf")
FLOP_CELLS = ("DFF", "ASYNC_DFF", "$dff", "$adff", "$sdff", "$aldff", "$dffsr")
MEMORY_READS = ("$memrd",)


def main():
    design = json.load(open(sys.argv[1]))
    top = [m for m in design["modules"].values()
           if m.get("attributes", {}).get("top")]
    if len(top) != 1:
        raise SystemExit("no single top module in the netlist")
    module = top[0]

    driver = {}
    for cell in module["cells"].values():
        for pin, bits in cell["connections"].items():
            if cell.get("port_directions", {}).get(pin) == "output":
                for bit in bits:
                    driver[bit] = cell
    inputs = set()
    for port in module["ports"].values():
        if port["direction"] == "input":
            inputs.update(port["bits"])

    def kind(bit):
        while True:
            if isinstance(bit, str):
                return "constant"
            if bit in inputs:
                return "logic"
            cell = driver.get(bit)
            if cell is None:
                raise SystemExit(f"undriven output bit {bit}")
            name = cell["type"]
            if name.startswith(FLOP_CELLS):
                return "registered"
            if name.startswith(MEMORY_READS):
                clocked = cell.get("parameters", {}).get("CLK_ENABLE", "0")
                return "registered" if int(str(clocked), 2) else "logic"
            if name.startswith(("TIEHI", "TIELO")):
                return "constant"
            if not name.startswith(PASS_CELLS):
                return "logic"
            ins = [pin for pin, direction in cell["port_directions"].items()
                   if direction == "input"]
            outs = [pin for pin, direction in cell["port_directions"].items()
                    if direction == "output"]
            if len(ins) != 1 or len(outs) != 1:
                return "logic"
            index = cell["connections"][outs[0]].index(bit)
            bit = cell["connections"][ins[0]][index]

    for name, port in sorted(module["ports"].items()):
        if port["direction"] != "output":
            continue
        for index, bit in enumerate(port["bits"]):
            label = name if len(port["bits"]) == 1 else f"{name}[{index}]"
            print(label, kind(bit))


if __name__ == "__main__":
    main()
