#!/usr/bin/env python3
# =============================================================================
# summary.py : cells, flops, area and worst slack per unit and for the top
# =============================================================================
"""Read the synthesis and timing reports of every unit of syn/units.txt and
print one table. A missing report, a missing section or an unparsed line is
an error."""

import re
import sys
from pathlib import Path


def fail(message):
    raise SystemExit(f"summary: {message}")


def read_units(path):
    units = []
    for line in Path(path).read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split()
        if len(fields) != 3 or not fields[2].isdigit():
            fail(f"{path}: unparsed line: {line}")
        units.append((fields[0], int(fields[2])))
    return units


def read_area(path):
    """Cells, flops, macros and standard-cell area of the design hierarchy."""
    if not path.is_file():
        fail(f"missing {path}")
    text = path.read_text()
    # A unit without submodules has no hierarchy section, only its own
    start = text.find("=== design hierarchy ===")
    if start < 0:
        start = text.find("=== dtm_")
    if start < 0:
        fail(f"{path}: no unit section")
    cells = flops = macros = 0
    area = None
    cell_row = re.compile(r"^\s+(\d+)\s+(\S+)\s+(\S+)$")
    in_types = False
    for line in text[start:].splitlines():
        if re.match(r"^\s+\d+\s+\S+\s+cells$", line):
            cells = int(line.split()[0])
            in_types = True
            continue
        match = re.match(r"^\s+Chip area for (?:top )?module '.*': ([0-9.]+)$", line)
        if match:
            area = float(match.group(1))
            continue
        if not in_types:
            continue
        match = cell_row.match(line)
        if not match:
            continue
        count, kind = int(match.group(1)), match.group(3)
        if kind.startswith(("DFF", "ASYNC_DFF")):
            flops += count
        elif kind.startswith("dtm_macro_"):
            macros += count
    if area is None or cells == 0:
        fail(f"{path}: no cell count or chip area")
    return cells, flops, macros, area


def read_timing(path):
    if not path.is_file():
        fail(f"missing {path}")
    values = {}
    for line in path.read_text().splitlines():
        key, _, value = line.partition(" ")
        if key not in ("wns", "tns", "violations", "startpoint", "endpoint",
                       "reset_data_paths"):
            fail(f"{path}: unparsed line: {line}")
        values[key] = value.strip()
    for key in ("wns", "tns", "violations", "startpoint", "endpoint",
                "reset_data_paths"):
        if key not in values:
            fail(f"{path}: no {key}")
    return values


def main():
    build = Path(sys.argv[1])
    units = read_units(sys.argv[2])
    rows = []
    total = [0, 0, 0, 0.0]
    worst = None
    for name, count in units:
        cells, flops, macros, area = read_area(build / name / "area.rpt")
        timing = read_timing(build / name / "timing.rpt")
        slack = float(timing["wns"])
        rows.append((name, count, cells, flops, macros, area, slack,
                     int(timing["violations"]), timing["startpoint"],
                     timing["endpoint"]))
        total[0] += count * cells
        total[1] += count * flops
        total[2] += count * macros
        total[3] += count * area
        if worst is None or slack < worst[0]:
            worst = (slack, name, timing["startpoint"], timing["endpoint"])

    header = ("unit", "count", "cells", "flops", "macros", "area_um2",
              "wns_ps", "failing", "startpoint", "endpoint")
    print("%-13s %5s %9s %8s %6s %11s %9s %7s  %s -> %s" % header)
    for row in rows:
        print("%-13s %5d %9d %8d %6d %11.1f %9.1f %7d  %s -> %s" % row)
    print("%-13s %5s %9d %8d %6d %11.1f %9.1f %7s  %s: %s -> %s" % (
        "top", "", total[0], total[1], total[2], total[3], worst[0], "",
        worst[1], worst[2], worst[3]))


if __name__ == "__main__":
    main()
