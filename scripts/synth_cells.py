#!/usr/bin/env python3
"""Print the cells of a synthesized top module and of each unit directly below it."""
import re
import sys
from pathlib import Path

HIERARCHY_LINE = re.compile(r"\s+(\d+)\s+\S+\s+(\S+)$")


def fail(message):
    print(f"FAIL synth cells: {message}")
    sys.exit(1)


def main():
    if len(sys.argv) != 3:
        fail("usage: synth_cells.py SYNTH_STAT TOP")
    stat_path, top = Path(sys.argv[1]), sys.argv[2]
    if not stat_path.is_file():
        fail(f"missing {stat_path}")
    lines = stat_path.read_text().splitlines()

    # The hierarchy section gives the total for the top and local counts below it, so a
    # unit's count is the sum over its own path. A flat top has no such section.
    units = []
    if "=== design hierarchy ===" in lines:
        start = lines.index("=== design hierarchy ===")
        for line in lines[start + 1:]:
            if re.match(r"\s+\d+\s+\S+\s+wires$", line):
                break
            match = HIERARCHY_LINE.match(line)
            if match:
                count, name = int(match[1]), match[2]
                path = name.split("$", 1)[1] if "$" in name else name
                units.append((path, name.split("$")[0], count))
            elif line.strip() and not line.strip().startswith(("+", "|")):
                fail(f"cannot parse '{line}'")
    elif f"=== {top} ===" in lines:
        start = lines.index(f"=== {top} ===")
        for line in lines[start + 1:]:
            match = re.match(r"\s+(\d+)\s+\S+\s+cells$", line)
            if match:
                units.append((top, top, int(match[1])))
                break
    if not units or units[0][0] != top:
        fail(f"no cell count of {top}")

    if sum(count for _, _, count in units[1:]) > units[0][2]:
        fail("submodule counts exceed the total")

    text = stat_path.read_text()
    area = (re.search(rf"Chip area for top module '\\{re.escape(top)}': ([\d.]+)", text)
            or re.search(rf"Chip area for module '\\{re.escape(top)}': ([\d.]+)", text))
    if not area:
        fail("no chip area of the top module")
    # A unit with no cells of its own is dissolved by synthesis and appears only through its
    # parts, so units are found by the first level of every path.
    modules = {path: module for path, module, _ in units}
    tops = sorted({".".join(path.split(".")[:2]) for path, _, _ in units[1:]})
    for path in tops:
        count = sum(c for p, _, c in units if p == path or p.startswith(path + "."))
        module = modules.get(path, path.split(".")[1] + " (parts only)")
        # A unit in a generate block (sav_tage in g_tage) is named by its one instance there.
        below = [p for p in modules if p.startswith(path + ".") and p.count(".") == 2]
        if path not in modules and path.split(".")[1].startswith("g_") and len(below) == 1:
            path, module = below[0], modules[below[0]]
        print(f"cells {module:24} {count:9,d}  ({path})")
    print(f"cells {top:24} {units[0][2]:9,d}  total, chip area {float(area[1]):,.1f} um2")


if __name__ == "__main__":
    main()
