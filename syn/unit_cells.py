#!/usr/bin/env python3
"""Cells by unit from the flow's synth_stat report."""

import re
import sys

MODULE = re.compile(r"^=== (.+) ===$")
CELLS = re.compile(r"^\s*(\d+)\s+(?:\S+\s+)?cells$")
CELL_TYPE = re.compile(r"^\s*(\d+)\s+(?:[-0-9.Ee+]+\s+)?(\S+)$")
AREA = re.compile(r"^\s*Chip area for module '\\?(\S+)': ([0-9.Ee+]+)")


def read_modules(path):
    """Return the local cells, macros and area of every module in the report."""
    modules = {}
    name = None
    in_cells = False
    with open(path, encoding="utf-8") as report:
        for line in report:
            line = line.rstrip("\n")
            match = MODULE.match(line)
            if match:
                name = match.group(1).lstrip("\\")
                in_cells = False
                if name == "design hierarchy":
                    break
                modules[name] = {"cells": 0, "macros": 0, "area": 0.0, "counted": False}
                continue
            if name is None:
                continue
            match = CELLS.match(line)
            if match:
                in_cells = True
                modules[name]["counted"] = True
                continue
            match = AREA.match(line)
            if match:
                modules[match.group(1)]["area"] = float(match.group(2))
                in_cells = False
                continue
            if in_cells:
                match = CELL_TYPE.match(line)
                if not match or match.group(2) == "submodules":
                    in_cells = False
                    continue
                count = int(match.group(1))
                modules[name]["cells"] += count
                if match.group(2).startswith("fake"):
                    modules[name]["macros"] += count
    return modules


def unit_of(name, top):
    """Name the unit a module belongs to, from its instance path."""
    if "$" not in name:
        return top
    path = name.split("$", 1)[1].split(".")
    if len(path) < 2:
        return top
    return path[1]


def main():
    if len(sys.argv) != 2:
        print("usage: unit_cells.py SYNTH_STAT")
        return 1
    try:
        modules = read_modules(sys.argv[1])
    except OSError as error:
        print(f"unit cells: cannot read {sys.argv[1]}: {error}")
        return 1
    if not modules or not all(module["counted"] for module in modules.values()):
        print(f"unit cells: no cell count for every module in {sys.argv[1]}")
        return 1

    # Find the top, the one module without an instance path
    tops = [name for name in modules if "$" not in name]
    if len(tops) != 1:
        print(f"unit cells: expected one top module, found {len(tops)}")
        return 1
    top = tops[0]

    # Name each unit by the module type of its instance below the top
    unit_names = {top: top + " (top level)"}
    for name in modules:
        if "$" in name and len(name.split("$", 1)[1].split(".")) == 2:
            unit_names[unit_of(name, top)] = name.split("$", 1)[0]

    # Sum modules by unit
    # A unit whose own module was merged into the top is named by its instance, and its glue
    # logic is counted with the top level.
    units = {}
    for name, module in modules.items():
        instance = unit_of(name, top)
        unit = unit_names.get(instance, f"{top}.{instance}")
        total = units.setdefault(unit, {"cells": 0, "macros": 0, "area": 0.0})
        for key in total:
            total[key] += module[key]

    # Print the table, largest first
    width = max(len(unit) for unit in units)
    print(f"cells by unit: {'unit':<{width}} {'cells':>9} {'macros':>7} {'area um2':>10}")
    for unit, total in sorted(units.items(), key=lambda item: -item[1]["cells"]):
        print(f"cells by unit: {unit:<{width}} {total['cells']:>9,} {total['macros']:>7,} "
              f"{total['area']:>10,.0f}")
    cells = sum(total["cells"] for total in units.values())
    macros = sum(total["macros"] for total in units.values())
    area = sum(total["area"] for total in units.values())
    print(f"cells by unit: {'total':<{width}} {cells:>9,} {macros:>7,} {area:>10,.0f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
