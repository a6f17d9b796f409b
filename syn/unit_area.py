#!/usr/bin/env python3
# =============================================================================
# unit_area.py : cell count and area per unit from synthesis
# =============================================================================

import re
import sys
from collections import defaultdict

SECTION = re.compile(r"^=== (\S+) ===$")
COUNT = re.compile(r"^\s+(\d+)\s+(\S+)\s+(\S+)$")
FLOP = re.compile(r"DFF|DHL|DLL")
MACRO = re.compile(r"^fake")


def read_modules(path):
    modules = {}
    name = None
    with open(path) as stat:
        for line in stat:
            line = line.rstrip("\n")
            if line.startswith("=== design hierarchy"):
                break
            match = SECTION.match(line)
            if match:
                name = match.group(1)
                modules[name] = {"cells": 0, "area": 0.0, "flops": 0, "macros": 0}
                continue
            match = COUNT.match(line)
            if name is None or not match:
                continue
            count, area, kind = match.groups()
            entry = modules[name]
            if kind == "cells":
                entry["cells"] = int(count)
                entry["area"] = float(area)
            elif area == "-":
                # Submodule instances are listed as cells of their parent
                entry["cells"] -= int(count)
            elif FLOP.search(kind):
                entry["flops"] += int(count)
            elif MACRO.match(kind):
                entry["macros"] += int(count)
    return modules


def unit_of(module, top):
    # Names from the slang front end carry the instance path after a dollar
    if "$" not in module:
        return top
    path = module.split("$", 1)[1].split(".")
    return path[1] if len(path) > 1 else top


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: unit_area.py SYNTH_STAT TOP")
    stat_path, top = sys.argv[1:]
    modules = read_modules(stat_path)
    if top not in modules:
        sys.exit(f"unit_area.py: no section for {top} in {stat_path}")

    units = defaultdict(lambda: {"cells": 0, "area": 0.0, "flops": 0, "macros": 0})
    for name, entry in modules.items():
        unit = units[unit_of(name, top)]
        for key in entry:
            unit[key] += entry[key]

    total = {key: sum(unit[key] for unit in units.values()) for key in ("cells", "area", "flops", "macros")}
    print(f"{'unit':<12} {'cells':>9} {'flops':>8} {'macros':>7} {'area_um2':>10}")
    for name, unit in sorted(units.items(), key=lambda item: -item[1]["cells"]):
        print(f"{name:<12} {unit['cells']:>9} {unit['flops']:>8} {unit['macros']:>7} {unit['area']:>10.1f}")
    print(f"{'total':<12} {total['cells']:>9} {total['flops']:>8} {total['macros']:>7} {total['area']:>10.1f}")


if __name__ == "__main__":
    main()
