#!/usr/bin/env python3
"""Merge the Verilator coverage of a test run and report it per unit of rtl/."""

import argparse
import json
import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path


def parse_args():
    root = Path(__file__).resolve().parent.parent
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", type=Path, default=root)
    parser.add_argument("--sim-summary", type=Path, required=True,
                        help="summary.json of the run in the simulator")
    parser.add_argument("--verilator-summary", type=Path, required=True,
                        help="summary.json of the run in Verilator")
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--exclusions", type=Path, default=None)
    parser.add_argument("--known", type=Path, default=None,
                        help="tests known to fail in Verilator alone")
    parser.add_argument("--target", type=float, default=90.0,
                        help="line and branch coverage that the total must reach, in percent")
    return parser.parse_args()


def read_known(path):
    known = {}
    if path is None or not path.exists():
        return known
    for line in path.read_text().splitlines():
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        match = re.match(r"^([\w.\-]+)\s*:\s*(\S.*)$", text)
        if not match:
            raise SystemExit(f"ERROR {path}: cannot read '{text}'")
        known[match.group(1)] = match.group(2)
    return known


def construct_end(lines, first):
    """Last line of the construct that opens on line FIRST (1-based).

    A function, task or case runs to its end keyword and a begin to its
    matching end. Any other line stands alone.
    """
    text = re.sub(r"//.*", "", lines[first - 1])
    for opener, closer in (("function", "endfunction"), ("task", "endtask")):
        if re.search(rf"\b{opener}\b", text):
            for number in range(first, len(lines)):
                if re.match(rf"\s*{closer}\b", lines[number]):
                    return number + 1
            return None
    for opener, closer in ((r"\bbegin\b", r"\bend\b"), (r"\bcase[xz]?\b", r"\bendcase\b")):
        start = re.search(opener, text)
        if start:
            depth = 0
            for number in range(first - 1, len(lines)):
                code = re.sub(r"//.*", "", lines[number])
                if number == first - 1:
                    code = code[start.start():]
                depth += len(re.findall(opener, code)) - len(re.findall(closer, code))
                if depth <= 0:
                    return number + 1
            return None
    return first


def read_exclusions(path, root):
    """Each line: FILE "TEXT" reason.

    TEXT must occur on exactly one line of FILE, and the exclusion covers the
    construct that opens there, so it follows the code through edits around it.
    """
    rules = []
    problems = []
    if path is None:
        return rules, problems
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        where = f"{path.name}:{number}"
        match = re.match(r'^(\S+)\s+"([^"]+)"\s+(\S.*)$', text)
        if not match:
            problems.append(f"{where}: expected 'FILE \"TEXT\" reason'")
            continue
        name, fragment, reason = match.groups()
        source = root / name
        if not source.is_file():
            problems.append(f"{where}: {name} does not exist")
            continue
        lines = source.read_text(errors="replace").splitlines()
        found = [index + 1 for index, code in enumerate(lines) if fragment in code]
        if len(found) != 1:
            problems.append(f"{where}: '{fragment}' is on {len(found)} lines of {name}, "
                            f"not on exactly one")
            continue
        last = construct_end(lines, found[0])
        if last is None:
            problems.append(f"{where}: the construct at {name}:{found[0]} has no end")
            continue
        rules.append({"file": name, "first": found[0], "last": last, "reason": reason,
                      "where": where, "points": 0})
    return rules, problems


def compare_runs(sim, verilator, known):
    """Return the regressions, the notes, and any errors in the two summaries."""
    sim_status = {result["name"]: result for result in sim["results"]}
    ver_status = {result["name"]: result for result in verilator["results"]}
    errors = [f"simulator run: {error}" for error in sim.get("errors", [])]
    errors += [f"Verilator run: {error}" for error in verilator.get("errors", [])]
    regressions = []
    notes = []
    for name in sorted(set(sim_status) | set(ver_status)):
        if name not in sim_status or name not in ver_status:
            errors.append(f"{name} ran in only one of the two simulators")
            continue
        sim_pass = sim_status[name]["status"] == "pass"
        ver_pass = ver_status[name]["status"] == "pass"
        reason = ver_status[name].get("reason", "")
        if sim_pass and not ver_pass:
            if name in known:
                notes.append(f"known issue: {name} fails in Verilator ({reason}): {known[name]}")
            else:
                regressions.append(f"{name} passes in the simulator and fails in Verilator "
                                   f"({reason}, {ver_status[name]['log']})")
        elif not sim_pass and not ver_pass:
            notes.append(f"{name} fails in both ({reason} in Verilator)")
        elif not sim_pass and ver_pass:
            notes.append(f"{name} fails in the simulator and passes in Verilator")
        elif name in known:
            notes.append(f"{name} passes in both but is listed as a Verilator issue")
    return regressions, notes, errors


def unescape(key):
    """Split one coverage.dat key into its fields."""
    fields = {}
    for part in key.split("\x01"):
        if "\x02" in part:
            name, value = part.split("\x02", 1)
            fields[name] = value
    return fields


def span_lines(text, first):
    lines = set()
    for part in (text or str(first)).split(","):
        if "-" in part:
            low, high = part.split("-")
            lines.update(range(int(low), int(high) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_points(path, root):
    """Read merged coverage points, summed over instances and parameter sets."""
    line_points = defaultdict(lambda: [0, set()])
    user_points = defaultdict(int)
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if line.startswith("#") or not line.strip():
            continue
        match = pattern.match(line)
        if not match:
            raise SystemExit(f"ERROR {path}:{number}: cannot read the coverage point")
        fields = unescape(match.group(1))
        count = int(match.group(2))
        name = os.path.relpath(os.path.normpath(fields.get("f", "")), root)
        kind = fields.get("t", "")
        first = int(fields.get("l", "0"))
        if kind == "user":
            user_points[(name, first, fields.get("o", ""))] += count
            continue
        if kind not in ("line", "branch"):
            raise SystemExit(f"ERROR {path}:{number}: unexpected coverage type '{kind}'")
        # Statement blocks count for lines, and each arm of an if, case or
        # conditional operator is a branch as well
        key = (name, first, fields.get("n", ""), fields.get("o", ""), kind)
        entry = line_points[key]
        entry[0] += count
        entry[1] |= span_lines(fields.get("S"), first)
    return line_points, user_points


def excluded(rules, name, line):
    for rule in rules:
        if rule["file"] == name and rule["first"] <= line <= rule["last"]:
            return rule
    return None


def unit_of(name):
    parts = Path(name).parts
    return "/".join(parts[:2]) if len(parts) > 2 else parts[0]


def tally(line_points, rules):
    """Count lines and branches per RTL file, leaving out the excluded ones."""
    files = defaultdict(lambda: {"lines": {}, "branches": []})
    for (name, first, column, comment, kind), (count, lines) in line_points.items():
        if not name.startswith("rtl/"):
            continue
        rule = excluded(rules, name, first)
        if rule:
            rule["points"] += 1
        record = files[name]
        for line in lines:
            if excluded(rules, name, line):
                continue
            record["lines"][line] = max(record["lines"].get(line, 0), count)
        if kind == "branch" and not rule:
            record["branches"].append((first, comment, count))
    return files


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def regions(files):
    """Runs of uncovered lines per file, largest first."""
    found = []
    for name, record in files.items():
        missed = sorted(line for line, count in record["lines"].items() if count == 0)
        run = []
        for line in missed:
            # Lines without points between two misses do not break a run
            if run and any(other in record["lines"] and record["lines"][other] > 0
                           for other in range(run[-1] + 1, line)):
                found.append((name, run))
                run = []
            run.append(line)
        if run:
            found.append((name, run))
    found.sort(key=lambda item: (-len(item[1]), item[0], item[1][0]))
    return found


def declared_cover_points(root):
    """Every labelled cover property of the bound checkers, as (file, label)."""
    points = []
    pattern = re.compile(r"\b(\w+)\s*:\s*cover\s+property\b")
    for path in sorted((root / "dv" / "sva").glob("*.sv")):
        text = re.sub(r"//.*", "", path.read_text(errors="replace"))
        for match in pattern.finditer(text):
            points.append((os.path.relpath(path, root), match.group(1)))
    return points


def filelist_sources(root):
    """Every RTL source of the shipped file list."""
    sources = set()

    def walk(filelist):
        for word_line in filelist.read_text().splitlines():
            words = word_line.split("//")[0].split()
            index = 0
            while index < len(words):
                word = words[index]
                if word in ("-F", "-f"):
                    index += 1
                    walk((filelist.parent / words[index]).resolve())
                elif not word.startswith(("-", "+")):
                    path = (filelist.parent / word).resolve()
                    sources.add(os.path.relpath(path, root))
                index += 1

    walk(root / "rtl" / "tk_dpc.f")
    return sources


def main():
    args = parse_args()
    root = args.root.resolve()
    args.out.mkdir(parents=True, exist_ok=True)
    failures = []

    sim = json.loads(args.sim_summary.read_text())
    verilator = json.loads(args.verilator_summary.read_text())
    known = read_known(args.known)
    regressions, notes, errors = compare_runs(sim, verilator, known)
    failures += errors + regressions

    # Merge the passing runs
    inputs = []
    for result in verilator["results"]:
        data = Path(result["log"]).parent / "coverage.dat"
        if result["status"] != "pass":
            continue
        if not data.is_file():
            failures.append(f"{result['name']} passed but wrote no coverage.dat")
            continue
        inputs.append(str(data))
    if not inputs:
        failures.append("no passing test wrote coverage")
        for failure in failures:
            print(f"ERROR {failure}")
        return 1
    merged = args.out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + inputs, check=True)
    annotated = args.out / "annotated"
    subprocess.run(["verilator_coverage", "--annotate", str(annotated), "--annotate-min", "1",
                    str(merged)], check=True, stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--write-info", str(args.out / "merged.info"),
                    str(merged)], check=True)

    rules, problems = read_exclusions(args.exclusions, root)
    failures += [f"exclusion {problem}" for problem in problems]
    line_points, user_points = read_points(merged, root)
    files = tally(line_points, rules)
    for rule in rules:
        if rule["points"] == 0:
            failures.append(f"exclusion {rule['where']} ({rule['file']}:{rule['first']}-"
                            f"{rule['last']}) matches no coverage point")

    # Per unit
    units = defaultdict(lambda: [0, 0, 0, 0])
    for name, record in files.items():
        unit = units[unit_of(name)]
        unit[0] += sum(1 for count in record["lines"].values() if count > 0)
        unit[1] += len(record["lines"])
        unit[2] += sum(1 for _, _, count in record["branches"] if count > 0)
        unit[3] += len(record["branches"])
    total = [sum(unit[index] for unit in units.values()) for index in range(4)]

    report = []
    report.append(f"Coverage of {len(inputs)} passing tests in Verilator, "
                  f"{len(rules)} exclusions")
    report.append("")
    report.append(f"{'Unit':<16}{'Lines':>16}{'%':>8}{'Branches':>16}{'%':>8}")
    for name in sorted(units):
        unit = units[name]
        report.append(f"{name:<16}{unit[0]:>7} / {unit[1]:<6}{percent(unit[0], unit[1]):>8.1f}"
                      f"{unit[2]:>7} / {unit[3]:<6}{percent(unit[2], unit[3]):>8.1f}")
    report.append(f"{'total':<16}{total[0]:>7} / {total[1]:<6}{percent(total[0], total[1]):>8.1f}"
                  f"{total[2]:>7} / {total[3]:<6}{percent(total[2], total[3]):>8.1f}")

    missing = sorted(name for name in filelist_sources(root)
                     if name not in files and name.endswith(".sv"))
    if missing:
        report.append("")
        report.append("Files of rtl/tk_dpc.f with no line coverage point in any passing test "
                      "(packages of types and modules of continuous assignments alone have none):")
        report += [f"  {name}" for name in missing]

    report.append("")
    report.append("Cover points of the checkers in dv/sva")
    declared = declared_cover_points(root)
    if not declared:
        failures.append("no cover property was found in dv/sva")
    hits = defaultdict(int)
    found = set()
    for (name, line, label), count in user_points.items():
        hits[(name, label)] += count
        found.add((name, label))
    for name, label in declared:
        if (name, label) not in found:
            report.append(f"  {'missing':>9}  {name} {label}")
            failures.append(f"cover point {label} ({name}) is not in the coverage data")
        else:
            count = hits[(name, label)]
            report.append(f"  {count:>9}  {name} {label} {'hit' if count else 'MISSED'}")
            if count == 0:
                failures.append(f"cover point {label} ({name}) was never hit")
    for name, label in sorted(found - set(declared)):
        count = hits[(name, label)]
        report.append(f"  {count:>9}  {name} {label} (no labelled cover property of dv/sva)"
                      f" {'hit' if count else 'MISSED'}")
        if count == 0:
            failures.append(f"cover point {label} ({name}) was never hit")

    report.append("")
    report.append("Largest uncovered regions")
    for name, lines in regions(files)[:40]:
        span = f"{lines[0]}-{lines[-1]}" if len(lines) > 1 else f"{lines[0]}"
        report.append(f"  {len(lines):>4} lines  {name}:{span}")

    report.append("")
    report.append("Uncovered branches")
    for name in sorted(files):
        for line, kind, count in sorted(files[name]["branches"]):
            if count == 0:
                report.append(f"  {name}:{line} {kind}")

    if notes:
        report.append("")
        report += notes

    for label, hit, count in (("line", total[0], total[1]), ("branch", total[2], total[3])):
        if percent(hit, count) < args.target:
            failures.append(f"{label} coverage {percent(hit, count):.1f} % is below the "
                            f"target of {args.target:g} %")
    if failures:
        report.append("")
        report += [f"ERROR {failure}" for failure in failures]

    text = "\n".join(report) + "\n"
    (args.out / "report.txt").write_text(text)
    (args.out / "units.json").write_text(json.dumps(
        {"units": {name: dict(zip(("lines_hit", "lines", "branches_hit", "branches"), unit))
                   for name, unit in units.items()},
         "total": dict(zip(("lines_hit", "lines", "branches_hit", "branches"), total)),
         "tests": len(inputs), "failures": failures}, indent=2))
    # The per-unit table, the cover points and the verdict go to the terminal
    print("\n".join(report[:report.index("Largest uncovered regions") - 1]))
    print(f"Full report in {args.out / 'report.txt'}, annotated sources in {annotated}")
    for note in notes:
        print(note)
    for failure in failures:
        print(f"ERROR {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
