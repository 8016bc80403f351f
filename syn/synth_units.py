#!/usr/bin/env python3
"""Sums the cells and flops of a hierarchical Yosys statistics report per unit of cpf_top."""

import re
import sys

CELL = re.compile(r"^\s+(\d+)\s+\S+\s+(\S+_ASAP7_75t_\w+)\s*$", re.M)
FLOP_PREFIXES = ("DFF", "SDF", "DHL", "DLL")


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: synth_units.py SYNTH_STAT")
    text = open(sys.argv[1]).read()
    parts = re.split(r"^=== (.*) ===$", text, flags=re.M)
    modules = {}
    for name, body in zip(parts[1::2], parts[2::2]):
        if name == "design hierarchy":
            continue
        cells = 0
        flops = 0
        for match in CELL.finditer(body):
            count = int(match.group(1))
            cells += count
            if match.group(2).startswith(FLOP_PREFIXES):
                flops += count
        path = "" if name == "cpf_top" else name.split("$cpf_top.", 1)[-1]
        modules[path] = (cells, flops)
    if "" not in modules:
        sys.exit("synth_units: the report has no cpf_top section")

    # a unit that the flow dissolved into the top level counts by its kept submodules
    units = {}
    for path, (cells, flops) in modules.items():
        names = path.split(".") if path else []
        unit = "cpf_top"
        for depth in range(1, len(names) + 1):
            unit = ".".join(names[:depth])
            if unit in modules:
                break
        totals = units.setdefault(unit, [0, 0])
        totals[0] += cells
        totals[1] += flops

    for unit in sorted(units, key=lambda name: (name == "cpf_top", name)):
        cells, flops = units[unit]
        print(f"unit {unit}: {cells} cells, {flops} flops")
    print(f"total: {sum(c for c, _ in units.values())} cells, "
          f"{sum(f for _, f in units.values())} flops")


if __name__ == "__main__":
    main()
