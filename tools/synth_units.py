#!/usr/bin/env python3
"""Cells and registers by unit from the cell statistics of a synthesis that
grouped the cells into their modules (make synth-units)."""

import re
import sys
from collections import defaultdict

REGISTER = re.compile(r"^sg13g2_(dfrbp|dfrbpq|sdfbbp|sdfrbp|sdfrbpq|dllr|dllrq|dlhq|dlhr|dlhrq)_")
MACRO = re.compile(r"^RM_IHPSG13_")


def base_name(module):
    """Module name without the parameter hash and the variant number."""
    return re.sub(r"(__[0-9a-f]{8})?(\$\d+)?$", "", module)


def read_stat(path):
    modules = {}
    current = None
    in_submodules = False
    with open(path) as stat:
        for line in stat:
            if line.startswith("=== design hierarchy ==="):
                break
            heading = re.match(r"^=== (\S+) ===$", line)
            if heading:
                current = {"cells": 0, "registers": 0, "macros": 0, "children": defaultdict(int)}
                modules[heading.group(1)] = current
                in_submodules = False
                continue
            if current is None:
                continue
            words = line.split()
            if len(words) >= 3 and words[1] == "-" and words[2] == "submodules":
                in_submodules = True
                continue
            if in_submodules and len(words) == 3 and words[1] == "-":
                current["children"][words[2]] += int(words[0])
                continue
            if len(words) == 3 and words[2] == "cells":
                current["cells"] = int(words[0])
                in_submodules = False
                continue
            if len(words) == 3 and words[2].startswith(("sg13g2_", "RM_IHPSG13_")):
                count = int(words[0])
                if REGISTER.match(words[2]):
                    current["registers"] += count
                if MACRO.match(words[2]):
                    current["macros"] += count
    return modules


def totals(modules, name, memo):
    if name in memo:
        return memo[name]
    if name not in modules:
        sys.exit(f"synth_units: module {name} has no statistics")
    entry = modules[name]
    cells, registers, macros = entry["cells"], entry["registers"], entry["macros"]
    for child, count in entry["children"].items():
        child_cells, child_registers, child_macros = totals(modules, child, memo)
        cells += count * child_cells
        registers += count * child_registers
        macros += count * child_macros
    memo[name] = (cells, registers, macros)
    return memo[name]


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: synth_units.py <stat file> <top>")
    modules = read_stat(sys.argv[1])
    top = sys.argv[2]
    memo = {}
    all_cells, all_registers, all_macros = totals(modules, top, memo)

    # Group the units below the top by their module, with each port slice
    # opened into its units and its own glue cells
    groups = defaultdict(lambda: [0, 0, 0, 0])
    units = []
    for child, count in modules[top]["children"].items():
        if base_name(child) == "gft_port_slice":
            slice_own = modules[child]
            glue = groups["gft_port_slice (own cells)"]
            glue[0] += count
            glue[1] += count * slice_own["cells"]
            glue[2] += count * slice_own["registers"]
            glue[3] += count * slice_own["macros"]
            units += [(unit, count * copies) for unit, copies in slice_own["children"].items()]
        else:
            units.append((child, count))
    for child, count in units:
        cells, registers, macros = totals(modules, child, memo)
        group = groups[base_name(child)]
        group[0] += count
        group[1] += count * cells
        group[2] += count * registers
        group[3] += count * macros
    own = modules[top]
    groups[f"{top} (own cells)"] = [1, own["cells"], own["registers"], own["macros"]]

    print(f"synth-units: {top}: {all_cells} cells, {all_registers} registers, {all_macros} macros")
    print(f"{'unit':34} {'copies':>6} {'cells':>10} {'registers':>10} {'macros':>6} {'share':>6}")
    for name, (copies, cells, registers, macros) in sorted(groups.items(),
                                                           key=lambda item: -item[1][1]):
        print(f"{name:34} {copies:6} {cells:10} {registers:10} {macros:6} "
              f"{100.0 * cells / all_cells:5.1f}%")

    # Every module with its cells, children included, one copy
    print("synth-units: one copy of each module, children included")
    seen = defaultdict(list)
    for name in modules:
        seen[base_name(name)].append(totals(modules, name, memo))
    for name in sorted(seen):
        copies = seen[name]
        cells = [entry[0] for entry in copies]
        registers = [entry[1] for entry in copies]
        print(f"{name:34} {len(copies):4} variants, cells {min(cells)} to {max(cells)}, "
              f"registers {min(registers)} to {max(registers)}")


if __name__ == "__main__":
    main()
