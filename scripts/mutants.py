#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants/mutants.tsv, or run them on copies."""

import argparse
import hashlib
import json
import os
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = Path("dv/mutants/mutants.tsv")
WAIVERS = Path("dv/mutants/waivers.txt")
MAX_WAIVERS = 2
SEED = Path("scripts/mutants.seed")
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test"]
PENDING = "pending"
KNOWN_ISSUES = Path("dv/known_issues.txt")
HEADER = (
    "# Deliberate test bugs. Each row is a one-line fault that scripts/mutants.py\n"
    "# applies to a copy of rtl/ under build/, never to the design itself, and the\n"
    "# test named in the row must fail on that copy. Rows are only ever added.\n"
)

SKIP_START = re.compile(
    r"^(//|/\*|\*|`|module\b|endmodule\b|import\b|input\b|output\b|inout\b|logic\b|"
    r"localparam\b|parameter\b|typedef\b|function\b|endfunction\b|package\b|"
    r"endpackage\b|begin\b|end\b|endcase\b|default\b|always|assign\s+\w+\s*=\s*\w+;$|"
    r"\(\*|\)|for\b|generate\b|endgenerate\b|return\b|genvar\b|int\b|\w+_t\s+\w+;|"
    r"tk_\w+\s|#\(|\.\w+\(\w+\),?$)"
)
CONTROL = re.compile(
    r"\bif\b|\bcase\b|==|!=|\?|\s[<>]=?\s|\ben\b|_en\b|enable|state|next|valid|"
    r"done|req|rsp|step|\bwrap"
)


def is_control_line(text):
    """Conditions, compares, enables and state; the left side of <= is no compare."""
    return bool(CONTROL.search(re.sub(r"^[\w.\[\]:]+\s*<=\s*", "", text)))


def op_eq_to_ne(text):
    if "==" in text:
        return text.replace("==", "!=", 1)
    return None


def op_lt_to_le(text):
    match = re.search(r"\s<\s(?!=)", text)
    if match:
        return text[:match.start()] + " <= " + text[match.end():]
    return None


def op_plus_to_minus(text):
    match = re.search(r"\s\+\s", text)
    if match:
        return text[:match.start()] + " - " + text[match.end():]
    return None


def op_and_to_or(text):
    match = re.search(r"&&|(?<![&(~|^])&(?![&=])", text)
    if match:
        token = "||" if match.group(0) == "&&" else "|"
        return text[:match.start()] + token + text[match.end():]
    return None


def op_const_off_by_one(text):
    match = re.search(r"(\d+)'d(\d+)", text)
    if match:
        value = int(match.group(2)) + 1
        if value < (1 << int(match.group(1))):
            return text[:match.start()] + f"{match.group(1)}'d{value}" + text[match.end():]
    match = re.search(r"(?<![\w'.\[:])(\d+)(?![\w'.])", text)
    if match and "[" not in text[max(0, match.start() - 1):match.start()]:
        value = int(match.group(1)) + 1
        return text[:match.start()] + str(value) + text[match.end():]
    return None


def op_drop_negation(text):
    match = re.search(r"!(?!=)\s*(?=[\w(])|~(?=[\w(])", text)
    if match:
        return text[:match.start()] + text[match.end():]
    return None


def op_swap_mux(text):
    match = re.search(r"\?\s*([^?:;]+?)\s*:\s*([^?:;]+?)\s*(;|\)\s*;|,)$", text)
    if match and match.group(1) != match.group(2):
        return (text[:match.start()] + f"? {match.group(2)} : {match.group(1)}"
                + match.group(3))
    return None


def op_stuck_enable(text):
    match = re.search(r"\bif\s*\((.+)\)\s*begin$", text)
    if match and match.group(1) not in ("!rst_n", "1'b1"):
        return text[:match.start(1)] + "1'b1" + text[match.end(1):]
    match = re.search(r"\.en\(([^)]+)\)", text)
    if match and match.group(1) != "1'b1":
        return text[:match.start(1)] + "1'b1" + text[match.end(1):]
    return None


OPERATORS = [
    op_eq_to_ne,
    op_lt_to_le,
    op_plus_to_minus,
    op_and_to_or,
    op_const_off_by_one,
    op_drop_negation,
    op_swap_mux,
    op_stuck_enable,
]


def read_table(root):
    path = root / TABLE
    rows = []
    if not path.exists():
        return rows
    for line in path.read_text().splitlines():
        if not line or line.startswith("#") or line.startswith("id\t"):
            continue
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            raise SystemExit(f"{TABLE}: malformed row: {line}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def candidates(root, unit):
    """Lines of a unit's RTL that take at least one operator, as (file, line, text).

    The unit "all" pools every file under rtl/, so that a draw lands in each
    file in proportion to its lines that take an operator.
    """
    found = []
    pattern = "*/*.sv" if unit == "all" else f"{unit}/*.sv"
    for path in sorted((root / "rtl").glob(pattern)):
        relative = path.relative_to(root).as_posix()
        for number, raw in enumerate(path.read_text().splitlines(), 1):
            text = raw.strip()
            if not text or SKIP_START.match(text) or "lint_" in text or "rst_n" in text:
                continue
            if any(operator(text) for operator in OPERATORS):
                found.append((relative, number, text))
    return found


def listed_tests(root):
    """Every test name registered in a tests.txt under dv/."""
    names = set()
    for listing in (root / "dv").glob("**/tests.txt"):
        for line in listing.read_text().splitlines():
            words = line.split("#", 1)[0].split()
            if words:
                names.add(words[0])
    return names


def test_for(tests, file, line):
    """The test of a line: FILE:LINE=TEST, then FILE=TEST, then a lone TEST."""
    name = Path(file).name
    by_key = dict(entry.split("=", 1) for entry in tests if "=" in entry)
    plain = [entry for entry in tests if "=" not in entry]
    for key in (f"{name}:{line}", f"{file}:{line}", name, file):
        if key in by_key:
            return by_key[key]
    return plain[0] if plain else None


def random_bytes(root, unit, size=1 << 16):
    """Bytes for shuf, hashed from the seed text and the unit name.

    shuf takes its random source byte by byte, and the seed file is hex text,
    so we never pass it directly. Its 17 distinct byte values would bias every
    pick, and one stream for all units would pick the same positions in each.
    """
    seed = (root / SEED).read_bytes()
    blocks = []
    for counter in range(size // 32):
        blocks.append(hashlib.sha256(seed + unit.encode() + counter.to_bytes(4, "big")).digest())
    return b"".join(blocks)


def draw(args):
    root = args.root
    rows = read_table(root)
    taken = {(row["file"], int(row["line"])) for row in rows}
    pool = candidates(root, args.unit)
    if not pool:
        raise SystemExit(f"no candidate lines in rtl/{args.unit}")

    # Permute with shuf and a committed random source, so a draw is repeatable
    listing = "\n".join(f"{file}:{line}" for file, line, _ in pool) + "\n"
    with tempfile.NamedTemporaryFile() as source:
        source.write(random_bytes(root, args.unit))
        source.flush()
        shuffled = subprocess.run(
            ["shuf", f"--random-source={source.name}"], input=listing, text=True,
            capture_output=True, check=True).stdout.split()
    by_key = {f"{file}:{line}": (file, line, text) for file, line, text in pool}

    # Half of the whole table is control logic, so balance this draw against the rows
    # already there rather than rounding up in every unit
    have_control = sum(1 for row in rows if is_control_line(row["old"]))
    want_control = min(args.count, max(0, (len(rows) + args.count + 1) // 2 - have_control))
    want_data = args.count - want_control
    chosen = []
    for key in shuffled:
        file, line, text = by_key[key]
        if (file, line) in taken:
            continue
        is_control = is_control_line(text)
        if is_control and want_control > 0:
            want_control -= 1
        elif not is_control and want_data > 0:
            want_data -= 1
        else:
            continue
        chosen.append((file, line, text))
        if want_control == 0 and want_data == 0:
            break
    if want_control or want_data:
        raise SystemExit(f"rtl/{args.unit} has too few candidate lines")

    next_id = 1 + max((int(row["id"].lstrip("M")) for row in rows), default=0)
    known = listed_tests(root)
    drawn = []
    for offset, (file, line, text) in enumerate(chosen):
        applicable = [operator for operator in OPERATORS if operator(text)]
        operator = applicable[(next_id + offset) % len(applicable)]
        test = test_for(args.test, file, line) if args.test else PENDING
        drawn.append([f"M{next_id + offset:03d}", Path(file).parent.name, file, str(line),
                      text, operator(text), test])

    # A row must name a registered test, or the placeholder that the hunt fills in,
    # before anything is written
    missing = [row for row in drawn
               if row[6] != PENDING and (row[6] is None or row[6] not in known)]
    if args.dry_run or missing:
        for row in drawn:
            print(("drawn " if row not in missing else "no test ") + " | ".join(map(str, row)))
        if missing:
            raise SystemExit("give a registered test for every drawn line "
                             "(TEST, FILE=TEST or FILE:LINE=TEST); nothing was written")
        return 0

    path = root / TABLE
    path.parent.mkdir(parents=True, exist_ok=True)
    new_file = not path.exists()
    with open(path, "a") as table:
        if new_file:
            table.write(HEADER)
            table.write("\t".join(COLUMNS) + "\n")
        for row in drawn:
            table.write("\t".join(row) + "\n")
            print("added " + " | ".join(row))
    return 0


def apply_mutant(copy_root, row):
    path = copy_root / row["file"]
    if not path.exists():
        return "line gone"
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if not (0 <= index < len(lines) and lines[index].strip() == row["old"]):
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return "line gone"
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return None


def fresh_copy(root, copy_root):
    if copy_root.exists():
        shutil.rmtree(copy_root)
    copy_root.mkdir(parents=True)
    shutil.copytree(root / "rtl", copy_root / "rtl")
    shutil.copytree(root / "dv", copy_root / "dv")


def run_tests(args, copy_root, tests, jobs=1):
    """Run tests on a copy and return the kind of each result by test name."""
    summary = copy_root / "summary.json"
    subprocess.run(
        [sys.executable, str(args.root / "scripts" / "run_tests.py"), "--sim", args.sim,
         "--root", str(copy_root), "--build", str(copy_root / "build"),
         "--only", *tests, "--jobs", str(jobs), "--timeout", str(args.timeout),
         "--summary", str(summary)],
        stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL, check=False)
    try:
        return {result["name"]: result["kind"]
                for result in json.loads(summary.read_text())["results"]}
    except (OSError, ValueError, KeyError, TypeError):
        return {}


def run(args):
    root = args.root
    rows = read_table(root)
    if args.ids:
        rows = [row for row in rows if row["id"] in set(args.ids)]
    if not rows:
        print("no mutant rows in dv/mutants/mutants.tsv")
        print("0 passed, 1 failed")
        return 1
    waivers = {}
    if (root / WAIVERS).exists():
        for line in (root / WAIVERS).read_text().splitlines():
            match = re.match(r"^(M\d+)\s*:\s*(\S.*)$", line.strip())
            if match:
                waivers[match.group(1)] = match.group(2)

    build = args.build.resolve()

    # Every named test must pass on the design itself, or its failure would count as a kill
    baseline = build / "baseline"
    fresh_copy(root, baseline)
    tests = sorted({row["test"] for row in rows})
    clean = run_tests(args, baseline, tests, jobs=os.cpu_count() or 1)
    for test in tests:
        if clean.get(test) != "pass":
            print(f"baseline {test}: {clean.get(test, 'no result')}", flush=True)

    outcomes = {}
    for row in rows:
        copy_root = build / row["id"]
        fresh_copy(root, copy_root)
        problem = apply_mutant(copy_root, row)
        if problem:
            outcomes[row["id"]] = problem
        elif clean.get(row["test"]) != "pass":
            outcomes[row["id"]] = "test fails unmutated"
        else:
            kind = run_tests(args, copy_root, [row["test"]]).get(row["test"], "no result")
            outcomes[row["id"]] = {
                "run": "killed",
                "pass": "survived",
                "build": "build error",
                "timeout": "time-out",
            }.get(kind, kind)
        note = f" (waived: {waivers[row['id']]})" if row["id"] in waivers else ""
        print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} "
              f"{outcomes[row['id']]}{note}", flush=True)

    killed = sum(1 for outcome in outcomes.values() if outcome == "killed")
    failed = sum(1 for mutant, outcome in outcomes.items()
                 if outcome != "killed" and mutant not in waivers)
    if len(waivers) > MAX_WAIVERS:
        print(f"ERROR {len(waivers)} waivers in {WAIVERS}, at most {MAX_WAIVERS} are allowed")
        failed += 1
    print(f"{killed} killed, {len(outcomes) - killed} not killed, "
          f"{len([m for m in outcomes if m in waivers])} waived")
    print(f"{killed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", type=Path, default=ROOT)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="add rows for one unit")
    draw_parser.add_argument("--unit", required=True,
                             help="folder under rtl/, or all for every file")
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--test", nargs="+",
                             help="test that must catch the rows: TEST, FILE=TEST or "
                             f"FILE:LINE=TEST, the most specific one applies; without it "
                             f"the rows name {PENDING} until the hunt finds their test")
    draw_parser.add_argument("--dry-run", action="store_true",
                             help="print the rows that the draw adds and write nothing")
    run_parser = commands.add_parser("run", help="apply each row to a copy and run its test")
    run_parser.add_argument("--sim", required=True, help="simulator wrapper")
    run_parser.add_argument("--build", type=Path, default=ROOT / "build" / "mutants")
    run_parser.add_argument("--timeout", type=float, default=300.0)
    run_parser.add_argument("--ids", nargs="*")
    args = parser.parse_args()
    args.root = args.root.resolve()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
