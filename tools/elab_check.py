#!/usr/bin/env python3
"""Run gatesyn lint and fail on any warning that the waiver file does not name."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

# Line forms that gatesyn lint prints; anything else is an unparsed line
FINDING = re.compile(r"^(Warning|Error|ERROR):")
KNOWN = re.compile(r"^(generated-by:|Note:)")


def read_waivers(path):
    """One waiver a line as 'pattern | reason', with * matching any text."""
    waivers = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        pattern, bar, reason = line.partition(" | ")
        if not bar or not pattern.strip() or not reason.strip():
            sys.exit(f"elab: {path.name}:{number}: a waiver needs a pattern, ' | ' and a reason")
        regex = ".*".join(re.escape(part) for part in pattern.strip().split("*"))
        waivers.append({"line": number, "pattern": pattern.strip(),
                        "regex": re.compile(regex), "hits": 0})
    return waivers


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--waivers", type=Path, required=True)
    parser.add_argument("command", nargs=argparse.REMAINDER)
    args = parser.parse_args()
    command = args.command[1:] if args.command[:1] == ["--"] else args.command
    if not command:
        sys.exit("elab: no command given")
    if not args.waivers.exists():
        sys.exit(f"elab: waiver file {args.waivers} is missing")
    waivers = read_waivers(args.waivers)

    print(" ".join(command), flush=True)
    result = subprocess.run(command, capture_output=True, text=True)
    output = (result.stdout + result.stderr).splitlines()

    failed = []
    waived = 0
    for line in output:
        print(line)
        if FINDING.match(line):
            match = next((w for w in waivers if w["regex"].fullmatch(line)), None)
            if match is None or not line.startswith("Warning:"):
                failed.append(line)
            else:
                match["hits"] += 1
                waived += 1
        elif line.strip() and not KNOWN.match(line):
            failed.append(f"unparsed line: {line}")

    for waiver in waivers:
        if waiver["hits"] == 0:
            print(f"elab: waiver on line {waiver['line']} matched nothing: {waiver['pattern']}")
    print(f"elab: {waived} warnings waived, {len(failed)} not waived, exit {result.returncode}")
    for line in failed:
        print(f"elab: not waived: {line}")
    if result.returncode != 0 or failed:
        sys.exit(1)


if __name__ == "__main__":
    main()
