#!/usr/bin/env python3
"""Unit layout table."""

import math
import sys
from pathlib import Path

COLUMNS = ["cells", "macros", "area_um2", "utilization", "setup_WC_ps", "hold_WC_ps",
           "setup_BC_ps", "hold_BC_ps", "drc", "unrouted", "runtime_s", "peak_memory_mb"]


def read_summary(path):
    figures = {}
    for line in path.read_text().splitlines():
        name, value = line.split()
        try:
            figures[name] = float(value)
        except ValueError as error:
            raise ValueError(f"{path}: {name} is {value}") from error
    missing = [name for name in COLUMNS if name not in figures]
    if missing:
        raise ValueError(f"{path}: no {', '.join(missing)}")
    return figures


def misses(figures):
    found = []
    # Count a slack rounded to -0.0 as a miss, because the report keeps one decimal
    for name in ("setup_WC_ps", "hold_WC_ps", "setup_BC_ps", "hold_BC_ps"):
        if math.copysign(1.0, figures[name]) < 0:
            found.append(f"{name} {figures[name]:.1f}")
    for name in ("drc", "unrouted"):
        if figures[name] > 0:
            found.append(f"{name} {figures[name]:.0f}")
    return found


def main():
    build = Path(sys.argv[1])
    failed = 0
    print("unit " + " ".join(COLUMNS) + " result")
    for unit in sys.argv[2:]:
        path = build / unit / "summary.txt"
        if not path.exists():
            print(f"{unit} not run or failed, no {path}")
            failed += 1
            continue
        figures = read_summary(path)
        found = misses(figures)
        failed += bool(found)
        row = " ".join(f"{figures[name]:g}" for name in COLUMNS)
        print(f"{unit} {row} {'missed: ' + ', '.join(found) if found else 'met'}")
    print(f"pnr: {len(sys.argv) - 2 - failed} of {len(sys.argv) - 2} units met")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
