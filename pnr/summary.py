#!/usr/bin/env python3
"""Table of the whole-top layout results of the builds named on the command line."""

import sys
from pathlib import Path

CHECKS = [(corner, check) for corner in ("slow", "fast") for check in ("setup", "hold")]
COLUMNS = (["build", "routed", "DRC", "antenna"]
           + [f"{corner} {check} {kind}" for corner, check in CHECKS for kind in ("WNS", "TNS")]
           + ["core um2", "util %", "cells", "flops", "macros", "equivalence", "result"])


def read_build(folder):
    folder = Path(folder)
    row = dict.fromkeys(COLUMNS, "missing")
    row["build"] = folder.name
    problems = []
    result = folder / "result.txt"
    summary = sorted(folder.glob("flow/reports/ihp-sg13g2/*/base/top_summary.txt"))
    if not summary:
        return row, ["no layout summary"]
    for line in summary[0].read_text().splitlines():
        words = line.split()
        if line.startswith("all nets routed "):
            row["routed"] = words[3]
        elif line.startswith("router drc violations "):
            row["DRC"] = words[3]
        elif line.startswith("antenna violating nets "):
            row["antenna"] = words[3]
        elif line.startswith("core area "):
            row["core um2"] = words[2]
        elif line.startswith("utilization "):
            row["util %"] = words[1]
        elif line.startswith("logic cells "):
            row["cells"] = words[2]
        elif line.startswith("flops "):
            row["flops"] = words[1]
        elif line.startswith("macros "):
            row["macros"] = words[1]
        elif len(words) == 8 and (words[0], words[1]) in CHECKS:
            row[f"{words[0]} {words[1]} WNS"] = words[3]
            row[f"{words[0]} {words[1]} TNS"] = words[6]
        elif line.strip() and not line.startswith(("design ", "die area ", "cell area ")):
            problems.append(f"unparsed line: {line}")
    notes = result.read_text().splitlines() if result.exists() else []
    row["equivalence"] = "proved" if "equivalence proved" in notes else "not proved"
    if row["routed"] != "yes":
        problems.append("unrouted nets")
    for column in ("DRC", "antenna"):
        if row[column] != "0":
            problems.append(f"{column} {row[column]}")
    for corner, check in CHECKS:
        value = row[f"{corner} {check} WNS"]
        try:
            if float(value) < 0:
                problems.append(f"{corner} {check} WNS {value}")
        except ValueError:
            problems.append(f"no {corner} {check} slack")
    if row["equivalence"] != "proved":
        problems.append("equivalence not proved")
    problems += [line for line in notes if line.startswith("FAIL")]
    return row, problems


def main():
    rows = []
    failed = False
    for folder in sys.argv[1:]:
        row, problems = read_build(folder)
        row["result"] = "pass" if not problems else "FAIL"
        failed = failed or bool(problems)
        rows.append((row, problems))
    widths = [max(len(column), *(len(row[column]) for row, _ in rows)) for column in COLUMNS]
    print("  ".join(column.ljust(width) for column, width in zip(COLUMNS, widths)))
    for row, _ in rows:
        print("  ".join(row[column].ljust(width) for column, width in zip(COLUMNS, widths)))
    print("slack in ns at the slow (1.08 V, 125 C) and fast (1.32 V, -40 C) corners, no derate")
    for row, problems in rows:
        for problem in problems:
            print(f"{row['build']}: {problem}")
        paths = sorted(Path(sys.argv[1 + rows.index((row, problems))]).glob(
            "flow/reports/ihp-sg13g2/*/base/top_paths.txt"))
        if paths:
            print(f"{row['build']}: worst paths in {paths[0]}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
