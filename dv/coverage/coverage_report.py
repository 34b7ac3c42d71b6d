#!/usr/bin/env python3
# =============================================================================
# coverage_report.py : RTL line, branch and cover-point figures
# =============================================================================
import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

POINT = re.compile(r"^C '(.*)' (\d+)$")
KEYS = ("f", "l", "n", "t", "page", "o", "S", "h")


def fields(text):
    """Split a Verilator coverage key into its fields."""
    out = {}
    parts = text.split("\x01")
    for part in parts:
        if "\x02" in part:
            key, value = part.split("\x02", 1)
            out[key] = value
    return out


def assertion_lines(path):
    """Lines inside `ifndef SYNTHESIS blocks, which hold only checks."""
    lines = set()
    depth = []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        word = text.strip()
        if word.startswith("`ifndef") or word.startswith("`ifdef"):
            depth.append(word == "`ifndef SYNTHESIS")
        elif word.startswith("`else") and depth:
            depth[-1] = False
        elif word.startswith("`endif") and depth:
            depth.pop()
            if any(depth):
                lines.add(number)
            continue
        if any(depth):
            lines.add(number)
    return lines


def read_exclusions(path):
    excluded = defaultdict(dict)
    for raw in Path(path).read_text().splitlines():
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 2)
        if len(parts) < 3:
            sys.exit(f"exclusion without a reason: {raw}")
        first, _, last = parts[1].partition("-")
        for number in range(int(first), int(last or first) + 1):
            excluded[parts[0]][number] = parts[2]
    return excluded


def read_info(path):
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    source = None
    for raw in Path(path).read_text().splitlines():
        if raw.startswith("SF:"):
            source = raw[3:]
        elif raw.startswith("DA:"):
            number, count = raw[3:].split(",")[:2]
            old = lines[source].get(int(number), 0)
            lines[source][int(number)] = old + int(count)
        elif raw.startswith("BRDA:"):
            number, block, branch, count = raw[5:].split(",")
            key = (int(number), block, branch)
            hits = 0 if count == "-" else int(count)
            branches[source][key] = branches[source].get(key, 0) + hits
        elif raw.startswith("end_of_record") or raw.startswith("TN:"):
            continue
        elif raw.strip() and not raw.startswith(("LF:", "LH:", "BRF:", "BRH:", "FN")):
            sys.exit(f"unparsed line in {path}: {raw}")
    return lines, branches


def read_covers(path):
    covers = defaultdict(int)
    for raw in Path(path).read_text().splitlines():
        if raw.startswith("#") or not raw.strip():
            continue
        match = POINT.match(raw)
        if not match:
            sys.exit(f"unparsed line in {path}: {raw}")
        point = fields(match.group(1))
        if point.get("page", "").startswith("v_user"):
            covers[(Path(point["f"]).name, point["o"])] += int(match.group(2))
    return covers


def percent(hit, found):
    return 100.0 * hit / found if found else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--info", required=True)
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-points", required=True)
    parser.add_argument("--limit", type=float, required=True)
    args = parser.parse_args()

    excluded = read_exclusions(args.exclusions)
    lines, branches = read_info(args.info)
    rtl = sorted(name for name in lines if name.startswith("rtl/"))
    if not rtl:
        sys.exit("no RTL file in the coverage data")

    # Per-file figures
    print(f"{'File':32s} {'Lines':>13s} {'Line %':>7s} {'Branches':>13s} {'Branch %':>8s}")
    total = [0, 0, 0, 0]
    dropped = defaultdict(int)
    for name in rtl:
        checks = assertion_lines(name)
        own = excluded.get(name, {})
        found_lines = hit_lines = found_branches = hit_branches = 0
        for number, count in lines[name].items():
            if number in checks:
                dropped[(name, "assertion block")] += 1
                continue
            if number in own:
                dropped[(name, own[number])] += 1
                continue
            found_lines += 1
            hit_lines += count > 0
        for (number, _, _), count in branches[name].items():
            if number in checks or number in own:
                continue
            found_branches += 1
            hit_branches += count > 0
        total = [a + b for a, b in zip(total, (found_lines, hit_lines, found_branches,
                                               hit_branches))]
        print(f"{Path(name).name:32s} {hit_lines:6d}/{found_lines:<6d} "
              f"{percent(hit_lines, found_lines):7.2f} {hit_branches:6d}/{found_branches:<6d} "
              f"{percent(hit_branches, found_branches):8.2f}")
    line_figure = percent(total[1], total[0])
    branch_figure = percent(total[3], total[2])
    print(f"{'All RTL':32s} {total[1]:6d}/{total[0]:<6d} {line_figure:7.2f} "
          f"{total[3]:6d}/{total[2]:<6d} {branch_figure:8.2f}")

    # Exclusions
    print("\nExcluded lines")
    for (name, reason), count in sorted(dropped.items()):
        print(f"  {Path(name).name:30s} {count:5d}  {reason}")
    for name, own in excluded.items():
        if name not in lines:
            sys.exit(f"exclusion names a file without coverage data: {name}")

    # Cover points of the verification plan
    covers = read_covers(args.data)
    missed = []
    print("\nCover points")
    for raw in Path(args.cover_points).read_text().splitlines():
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        source, label = text.split()[:2]
        key = (source, label)
        if key not in covers:
            print(f"  {source:30s} {label:32s} not in the data")
            missed.append(key)
            continue
        print(f"  {source:30s} {label:32s} {covers[key]}")
        if covers[key] == 0:
            missed.append(key)

    planned = {tuple(line.split()[:2]) for line in Path(args.cover_points).read_text().splitlines()
               if line.strip() and not line.strip().startswith("#")}
    others = sorted(key for key in covers if key not in planned)
    if others:
        print("\nOther cover points, not in the verification plan")
        for source, label in others:
            print(f"  {source:30s} {label:32s} {covers[(source, label)]}")

    failed = False
    if line_figure < args.limit or branch_figure < args.limit:
        print(f"\nFAIL: line {line_figure:.2f}% and branch {branch_figure:.2f}%, "
              f"limit {args.limit:.0f}%")
        failed = True
    if missed:
        print(f"FAIL: {len(missed)} cover points never hit")
        failed = True
    if not failed:
        print(f"\nPASS: line {line_figure:.2f}%, branch {branch_figure:.2f}%, "
              "every cover point hit")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
