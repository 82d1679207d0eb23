#!/usr/bin/env python3
"""Cells and area per unit from the module statistics that gatesyn prints (stat)."""

import re
import sys
from collections import defaultdict

SECTION = re.compile(r"^=== (\S+) ===$")
CELLS = re.compile(r"^\s+(\d+)\s+([\d.]+) cells$")
CELL = re.compile(r"^\s+(\d+)\s+([\d.]+)\s+(\S+)$")
SUBMODULE = re.compile(r"^\s+(\d+)\s+-\s+(\S+)$")
MACRO = re.compile(r"^fake(ram|regfile)")

# Units below the top and inside a sub-channel, by module name
UNIT_NAMES = {
    "mdc_axi_port": "AXI4 port front end",
    "mdc_addr_map": "Address mapper",
    "mdc_regs": "Registers",
    "mdc_reset_sync": "Reset synchronizer",
    "mdc_admit": "Admission arbiter",
    "mdc_txq": "Transaction queue",
    "mdc_sched": "Scheduler",
    "mdc_timing": "Timing engine",
    "mdc_refresh": "Refresh and row-hammer manager",
    "mdc_wdb": "Write data buffer",
    "mdc_dfi_subch": "DFI data path and ECC",
    "mdc_power": "Power-down and self-refresh",
    "mdc_perf": "Performance counters",
    "mdc_perf_probe": "Performance counter probes",
    "mdc_init_seq": "Initialization sequencer",
    "mdc_err_mgr": "Error manager",
    "mdc_scrub": "Patrol scrubber",
    "mdc_replay": "Command replay",
}


def base_name(module):
    return re.sub(r"(__[0-9a-f]+)?(\$\d+)?$", "", module)


def parse(path):
    modules = {}
    current = None
    in_children = False
    with open(path, encoding="utf-8") as log:
        for line in log:
            line = line.rstrip("\n")
            match = SECTION.match(line)
            if match:
                name = match.group(1)
                if name == "design":
                    current = None
                    continue
                current = {"cells": 0, "area": 0.0, "macro_area": 0.0, "macros": 0, "children": []}
                modules[name] = current
                in_children = False
                continue
            if line.startswith("=== design hierarchy"):
                current = None
                continue
            if current is None:
                continue
            match = CELLS.match(line)
            if match:
                current["cells"] = int(match.group(1))
                current["area"] = float(match.group(2))
                continue
            match = SUBMODULE.match(line)
            if match and match.group(2) == "submodules":
                in_children = True
                continue
            if match and in_children:
                current["children"].append((int(match.group(1)), match.group(2)))
                continue
            in_children = False
            match = CELL.match(line)
            if match and MACRO.match(match.group(3)):
                current["macros"] += int(match.group(1))
                current["macro_area"] += float(match.group(2))
    if not modules:
        sys.exit(f"area_table: no module statistics in {path}")
    return modules


def total(modules, name, memo):
    """Cells, area, macros and macro area of a module with everything below it."""
    if name in memo:
        return memo[name]
    if name not in modules:
        sys.exit(f"area_table: no statistics for module {name}")
    own = modules[name]
    # A submodule instance counts as a cell of its parent.
    child_instances = sum(count for count, _ in own["children"])
    figures = [own["cells"] - child_instances - own["macros"], own["area"] - own["macro_area"],
               own["macros"], own["macro_area"]]
    for count, child in own["children"]:
        below = total(modules, child, memo)
        for index in range(4):
            figures[index] += count * below[index]
    memo[name] = figures
    return figures


def rows_under(modules, parent, memo, multiplier, rows):
    """Add each unit below parent to rows, and the parent's own logic as glue."""
    own = modules[parent]
    child_instances = sum(count for count, _ in own["children"])
    glue = [own["cells"] - child_instances - own["macros"], own["area"] - own["macro_area"],
            own["macros"], own["macro_area"]]
    for count, child in own["children"]:
        unit = base_name(child)
        if unit == "mdc_subch":
            rows_under(modules, child, memo, multiplier * count, rows)
            continue
        figures = total(modules, child, memo)
        name = UNIT_NAMES.get(unit, unit)
        entry = rows[name]
        entry["instances"] += multiplier * count
        for index in range(4):
            entry["figures"][index] += multiplier * count * figures[index]
    label = "Top level" if parent == "mdc_top" else "Sub-channel wrapper"
    entry = rows[label]
    entry["instances"] += multiplier
    for index in range(4):
        entry["figures"][index] += multiplier * glue[index]


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: area_table.py SYNTH_LOG")
    modules = parse(sys.argv[1])
    if "mdc_top" not in modules:
        sys.exit("area_table: no statistics for mdc_top")
    memo = {}
    rows = defaultdict(lambda: {"instances": 0, "figures": [0, 0.0, 0, 0.0]})
    rows_under(modules, "mdc_top", memo, 1, rows)
    grand = total(modules, "mdc_top", memo)
    print(f"{'Unit':34} {'Inst':>4} {'Cells':>9} {'Area um2':>10} {'Macros':>6} {'Macro um2':>10}")
    for name, entry in sorted(rows.items(), key=lambda item: -(item[1]["figures"][1] + item[1]["figures"][3])):
        cells, area, macros, macro_area = entry["figures"]
        print(f"{name:34} {entry['instances']:>4} {cells:>9} {area:>10.0f} {macros:>6} {macro_area:>10.0f}")
    cells, area, macros, macro_area = grand
    print(f"{'Total':34} {'':>4} {cells:>9} {area:>10.0f} {macros:>6} {macro_area:>10.0f}")


if __name__ == "__main__":
    main()
