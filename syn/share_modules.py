#!/usr/bin/env python3
# =============================================================================
# share_modules.py : one RTLIL module for every set of identical instances
# =============================================================================
"""The slang frontend writes one module per instance. Modules whose bodies are
equal up to their internal names are replaced by the one with the smallest
name, from the leaves up, so a unit synthesizes each distinct submodule once.

Usage: share_modules.py IN.il OUT.il"""

import hashlib
import re
import sys

INTERNAL = re.compile(r"\$[^\s]+")


def split_modules(lines):
    """Header lines, then (name, lines) per module with its attributes."""
    header, modules, pending = [], [], []
    current = None
    for line in lines:
        if current is None:
            if line.startswith("attribute "):
                pending.append(line)
            elif line.startswith("module "):
                current = (line.split()[1], pending + [line])
                pending = []
            elif modules or pending:
                raise SystemExit(f"unexpected line between modules: {line}")
            else:
                header.append(line)
        else:
            current[1].append(line)
            if line == "end":
                modules.append(current)
                current = None
    if current is not None or pending:
        raise SystemExit("unterminated module")
    return header, modules


def signature(body, mapping):
    """Hash of a module body with internal names numbered by appearance and
    submodule types replaced by their shared names."""
    digest = hashlib.sha1()
    names = {}
    for line in body:
        if line.startswith("module "):
            continue
        stripped = line.lstrip()
        if stripped.startswith("cell "):
            indent = line[:len(line) - len(stripped)]
            parts = stripped.split(" ")
            kind = mapping.get(parts[1], parts[1])
            rest = " ".join(parts[2:])
            head = indent + "cell " + kind + " "
            line = head + INTERNAL.sub(
                lambda m: names.setdefault(m.group(0), f"$n{len(names)}"), rest)
        else:
            line = INTERNAL.sub(
                lambda m: names.setdefault(m.group(0), f"$n{len(names)}"), line)
        digest.update(line.encode())
        digest.update(b"\n")
    return digest.hexdigest()


def main():
    lines = open(sys.argv[1]).read().split("\n")
    if lines and lines[-1] == "":
        lines.pop()
    header, modules = split_modules(lines)

    mapping = {}
    while True:
        groups = {}
        for name, body in modules:
            if name in mapping:
                continue
            groups.setdefault(signature(body, mapping), []).append(name)
        added = 0
        for names in groups.values():
            keep = min(names)
            for name in names:
                if name != keep:
                    mapping[name] = keep
                    added += 1
        if added == 0:
            break

    cell_line = re.compile(r"^(\s*cell )(\S+)( .*)$")
    with open(sys.argv[2], "w") as out:
        for line in header:
            out.write(line + "\n")
        for name, body in modules:
            if name in mapping:
                continue
            for line in body:
                match = cell_line.match(line)
                if match and match.group(2) in mapping:
                    line = match.group(1) + mapping[match.group(2)] + match.group(3)
                out.write(line + "\n")
    print(f"{len(modules)} modules, {len(modules) - len(mapping)} kept")


if __name__ == "__main__":
    main()
