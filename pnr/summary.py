#!/usr/bin/env python3
"""Print the layout figures of each unit as one table.

usage: pnr/summary.py RESULTS_DIR UNIT...

Each unit's figures come from RESULTS_DIR/UNIT/result.txt. The exit status
is 1 when a unit has no results, lacks a figure or did not pass.
"""

import pathlib
import sys

COLUMNS = [
    ("unit", "unit"),
    ("result", "result"),
    ("cells", "cells"),
    ("area", "area um2"),
    ("setup_wc", "setup WC ps"),
    ("setup_bc", "setup BC ps"),
    ("hold_wc", "hold WC ps"),
    ("hold_bc", "hold BC ps"),
    ("recovery_wc", "recovery WC ps"),
    ("recovery_bc", "recovery BC ps"),
    ("removal_wc", "removal WC ps"),
    ("removal_bc", "removal BC ps"),
    ("drc_violations", "DRC"),
    ("unrouted_nets", "unrouted"),
    ("wiring_faults", "wiring"),
    ("untimed_endpoints", "untimed"),
    ("equivalence_exit", "equivalence exit"),
    ("wall_s", "wall min"),
]


def read_figures(path):
    figures = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) != 2:
            raise ValueError(f"{path}: cannot read line {line!r}")
        figures[fields[0]] = fields[1]
    return figures


def main(argv):
    if len(argv) < 3:
        print(__doc__.strip().splitlines()[2], file=sys.stderr)
        return 2
    results = pathlib.Path(argv[1])
    status = 0
    rows = []
    for unit in argv[2:]:
        path = results / unit / "result.txt"
        try:
            figures = read_figures(path)
        except (OSError, ValueError) as error:
            print(error, file=sys.stderr)
            rows.append([unit, "no results"] + [""] * (len(COLUMNS) - 2))
            status = 1
            continue
        figures["unit"] = unit
        figures.setdefault("result", "FAIL")
        if "wall_s" in figures:
            figures["wall_s"] = str(round(int(figures["wall_s"]) / 60))
        row = [figures.get(key, "missing") for key, _ in COLUMNS]
        if figures["result"] != "PASS" or "missing" in row:
            status = 1
        rows.append(row)

    header = [title for _, title in COLUMNS]
    widths = [max(len(str(row[i])) for row in rows + [header]) for i in range(len(COLUMNS))]
    for row in [header] + rows:
        cells = [str(cell).ljust(width) if i < 2 else str(cell).rjust(width)
                 for i, (cell, width) in enumerate(zip(row, widths))]
        print("  ".join(cells).rstrip())
    return status


if __name__ == "__main__":
    sys.exit(main(sys.argv))
