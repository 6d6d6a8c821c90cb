#!/usr/bin/env python3
"""Table of the layout results of the units named on the command line."""

import sys
from pathlib import Path

COLUMNS = ["unit", "synthesis", "cells", "slow setup", "slow hold", "fast setup", "fast hold", "DRC", "routed",
           "equivalence", "result"]


def read_result(folder):
    path = Path(folder) / "result.txt"
    row = dict.fromkeys(COLUMNS, "not run")
    row["unit"] = Path(folder).name
    if not path.exists():
        return row, False
    synthesis = Path(folder) / "synth" / "summary.txt"
    if synthesis.exists():
        for line in synthesis.read_text().splitlines():
            if line.startswith("worst setup slack "):
                row["synthesis"] = line.split()[3]
    lines = path.read_text().splitlines()
    row["equivalence"] = "failed"
    row["result"] = "FAIL"
    for line in lines:
        words = line.split()
        if line.startswith("logic cells "):
            row["cells"] = words[2]
        elif line.startswith("router drc violations "):
            row["DRC"] = words[3]
        elif line.startswith("all nets routed "):
            row["routed"] = words[3]
        elif len(words) == 6 and words[1] in ("setup", "hold") and words[2:4] == ["worst", "slack"]:
            row[f"{words[0]} {words[1]}"] = words[4]
        elif line == "equivalence proved":
            row["equivalence"] = "proved"
        elif line == "PASS":
            row["result"] = "pass"
    return row, row["result"] == "pass"


def main():
    rows = []
    passed = True
    for folder in sys.argv[1:]:
        row, ok = read_result(folder)
        rows.append(row)
        passed = passed and ok
    widths = [max(len(column), *(len(row[column]) for row in rows)) for column in COLUMNS]
    print("  ".join(column.ljust(width) for column, width in zip(COLUMNS, widths)))
    for row in rows:
        print("  ".join(row[column].ljust(width) for column, width in zip(COLUMNS, widths)))
    print("synthesis: worst setup slack of synthesis at the slow corner")
    print("slack in ns at the slow (1.08 V, 125 C) and fast (1.32 V, -40 C) corners")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
