#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants/mutants.tsv, or run them on copies."""

import argparse
import concurrent.futures
import hashlib
import json
import os
import re
import shutil
import subprocess
import sys
import tempfile
import threading
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
FOLDER = Path("dv/mutants")
TABLE = FOLDER / "mutants.tsv"
WAIVERS = Path("dv/mutants/waivers.txt")
MAX_WAIVERS = 2
SEED = Path("scripts/mutants.seed")
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test"]
PENDING = "pending"
PROVED = "eqy"
NO_KILL = "none"
KNOWN_ISSUES = Path("dv/known_issues.txt")
HEADER = (
    "# Deliberate test bugs. Each row is a one-line fault that scripts/mutants.py\n"
    "# applies to a copy of rtl/ under build/, never to the design itself, and the\n"
    "# test named in the row must fail on that copy. Rows are only ever added.\n"
)

# Tests of each unit under rtl/, by folder under dv/. The package rows go to the
# register block's tests, which read the reset words, and every row also gets
# the fixed top-level set below.
UNIT_TESTS = {
    "balance": ["unit/balance"],
    "cfg": ["unit/cfg"],
    "dpwm": ["unit/dpwm"],
    "lib": ["unit/lib"],
    "phase_mgr": ["unit/phase_mgr", "unit/pm_ref"],
    "pkg": ["unit/cfg"],
    "protect": ["unit/protect"],
    "redund": ["unit/xs_core", "unit/xs_link", "unit/xs_mirror"],
    "scrub": ["unit/scrub"],
    "seq": ["unit/seq"],
    "telemetry": ["unit/telemetry"],
    "top": [],
    "transient": ["unit/transient"],
    "vloop": ["unit/vloop", "unit/comp"],
}

# Fixed top-level set of the hunt, chosen before the first hunt run.
# top_xs_handover_12a is left out because it fails on the design itself
# (dv/known_issues.txt), so it could kill nothing.
TOP_SET = [
    "top_startup_large",
    "top_startup_small",
    "top_load_step",
    "top_spare_swap",
    "top_ov_ccm",
    "top_uv_short",
    "top_commit_atomic",
    "top_log_telem",
    "top_upset_voted",
    "top_upset_secded",
    "top_xs_death_12a",
]

# Second set of the hunt, for rows that the first one left alive: longer
# top-level runs, the twin-controller tests and the DPWM's cross-strap test
EXTRA_SET = [
    "dpwm_xs",
    "top_random_s1",
    "top_random_s2",
    "top_random_small_s4",
    "top_latency",
    "top_n_change_small",
    "top_prebias_high",
    "top_restart_prebias",
    "top_tracking",
    "top_margin",
    "top_light_load",
    "top_interleave_n8",
    "top_phase_fault_ready",
    "top_reset_regulate",
    "top_startup_random_init",
    "top_upset_voted_swap",
    "top_log_telem_small",
    "top_xs_random_1",
    "top_xs_random_small_1",
    "top_xs_handover_skip",
    "top_xs_handover_load_step",
    "top_xs_late_accept",
    "top_xs_upset_handover",
    "top_xs_handover_period_change",
    "top_xs_race_power_up",
    "top_xs_link_ber",
]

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


def mutate(operator, text):
    """Apply an operator to the code of a line and keep its trailing comment.

    Row M173 changed a number in a comment, which no test can see.
    """
    code, mark, comment = text.partition("//")
    changed = operator(code.rstrip()) if code.strip() else None
    if not changed:
        return None
    return changed + code[len(code.rstrip()):] + mark + comment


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
            if any(mutate(operator, text) for operator in OPERATORS):
                found.append((relative, number, text))
    return found


def listed_tests(root, folder="."):
    """Every test name registered in a tests.txt under dv/FOLDER, in listed order."""
    names = []
    for listing in sorted((root / "dv" / folder).glob("**/tests.txt")):
        for line in listing.read_text().splitlines():
            words = line.split("#", 1)[0].split()
            if words:
                names.append(words[0])
    return names


def read_names(root, path):
    """Ids or tests listed as 'NAME: reason' in a file, with their reasons."""
    names = {}
    if (root / path).exists():
        for line in (root / path).read_text().splitlines():
            match = re.match(r"^([\w.\-]+)\s*:\s*(\S.*)$", line.strip())
            if match:
                names[match.group(1)] = match.group(2)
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
    known = set(listed_tests(root))
    drawn = []
    for offset, (file, line, text) in enumerate(chosen):
        applicable = [operator for operator in OPERATORS if mutate(operator, text)]
        operator = applicable[(next_id + offset) % len(applicable)]
        test = test_for(args.test, file, line) if args.test else PENDING
        drawn.append([f"M{next_id + offset:03d}", Path(file).parent.name, file, str(line),
                      text, mutate(operator, text), test])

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


def run_tests(args, copy_root, tests, jobs=1, seconds=None, timeout=None):
    """Run tests on a copy and return the kind of each result by test name."""
    summary = copy_root / "summary.json"
    if summary.exists():
        summary.unlink()
    subprocess.run(
        [sys.executable, str(args.root / "scripts" / "run_tests.py"), "--sim", args.sim,
         "--root", str(copy_root), "--build", str(copy_root / "build"),
         "--only", *tests, "--jobs", str(jobs), "--timeout", str(timeout or args.timeout),
         "--summary", str(summary)],
        stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL, check=False)
    try:
        results = json.loads(summary.read_text())["results"]
    except (OSError, ValueError, KeyError, TypeError):
        return {}
    if seconds is not None:
        seconds.update({result["name"]: result.get("seconds", 0.0) for result in results})
    return {result["name"]: result["kind"] for result in results}


def run(args):
    root = args.root
    rows = read_table(root)
    if args.ids:
        rows = [row for row in rows if row["id"] in set(args.ids)]
    if not rows:
        print("no mutant rows in dv/mutants/mutants.tsv")
        print("0 passed, 1 failed")
        return 1
    waivers = {name: reason for name, reason in read_names(root, WAIVERS).items()
               if re.fullmatch(r"M\d+", name)}
    known = {name: reason for name, reason in read_names(root, KNOWN_ISSUES).items()
             if re.fullmatch(r"M\d+", name)}

    build = args.build.resolve()

    # Every named test must pass on the design itself, or its failure would count as a kill
    baseline = build / "baseline"
    fresh_copy(root, baseline)
    tests = sorted({row["test"] for row in rows
                    if row["test"] not in (PENDING, PROVED, NO_KILL)})
    clean = run_tests(args, baseline, tests, jobs=args.jobs) if tests else {}
    for test in tests:
        if clean.get(test) != "pass":
            print(f"baseline {test}: {clean.get(test, 'no result')}", flush=True)

    def one(row):
        copy_root = build / row["id"]
        fresh_copy(root, copy_root)
        problem = apply_mutant(copy_root, row)
        if problem:
            outcome = problem
        elif row["test"] == PENDING:
            outcome = "no test named"
        elif row["test"] == PROVED:
            outcome = ("proved equivalent" if (root / FOLDER / f"{row['id']}.eqy").exists()
                       else f"no {FOLDER}/{row['id']}.eqy")
        elif row["test"] == NO_KILL:
            outcome = "survived"
        elif clean.get(row["test"]) != "pass":
            outcome = "test fails unmutated"
        else:
            kind = run_tests(args, copy_root, [row["test"]]).get(row["test"], "no result")
            outcome = {
                "run": "killed",
                "pass": "survived",
                "build": "build error",
                "timeout": "time-out",
            }.get(kind, kind)
        if outcome == "killed" and not args.keep:
            shutil.rmtree(copy_root, ignore_errors=True)
        note = ""
        if row["id"] in waivers:
            note = f" (waived: {waivers[row['id']]})"
        elif row["id"] in known and outcome == "survived":
            note = f" (known issue: {known[row['id']]})"
        print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {outcome}{note}",
              flush=True)
        return row["id"], outcome

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        outcomes = dict(pool.map(one, rows))

    killed = sum(1 for outcome in outcomes.values() if outcome == "killed")
    excused = {mutant for mutant, outcome in outcomes.items()
               if outcome == "proved equivalent" or mutant in waivers
               or (mutant in known and outcome == "survived")}
    failed = sum(1 for mutant, outcome in outcomes.items()
                 if outcome != "killed" and mutant not in excused)
    if len(waivers) > MAX_WAIVERS:
        print(f"ERROR {len(waivers)} waivers in {WAIVERS}, at most {MAX_WAIVERS} are allowed")
        failed += 1
    proved = sum(1 for outcome in outcomes.values() if outcome == "proved equivalent")
    print(f"{killed} killed, {proved} proved equivalent (make mutants-eqy), "
          f"{len([m for m in outcomes if m in waivers])} waived, "
          f"{len([m for m in excused if m in known and m not in waivers])} "
          f"surviving as known issues")
    print(f"{killed} passed, {failed} failed")
    return 1 if failed else 0


def hunt_tests(root, unit):
    """The unit's tests and the fixed top-level set, as one list."""
    names = []
    for folder in UNIT_TESTS.get(unit, []):
        names += listed_tests(root, folder)
    return names + [name for name in TOP_SET if name not in names]


def hunt(args):
    """Run pending rows against their unit's tests and the top-level set, cheapest first.

    A row stops at the first test that fails on it. Results go to hunt.tsv in the
    build folder, one line a row, as each row ends.
    """
    root = args.root
    rows = read_table(root)
    if args.ids:
        rows = [row for row in rows if row["id"] in set(args.ids)]
    else:
        rows = [row for row in rows if row["test"] == PENDING]
    build = args.build.resolve()
    build.mkdir(parents=True, exist_ok=True)

    # Baseline of every test a row may use, with its time for the order
    cache_path = build / "hunt_baseline.json"
    cache = json.loads(cache_path.read_text()) if cache_path.exists() else {}
    # The unit lists are read once, so that tests added while a hunt runs, or
    # after the first hunt's baseline, stay out of the unit's set
    lists = {}
    for row in rows:
        if args.tests:
            lists[row["id"]] = list(args.tests)
        elif args.extra:
            lists[row["id"]] = list(EXTRA_SET)
        else:
            lists[row["id"]] = [name for name in hunt_tests(root, row["unit"])
                                if not cache or name in cache]

    def row_tests(row):
        return lists[row["id"]]

    wanted = sorted({name for row in rows for name in row_tests(row)})
    missing = [name for name in wanted if name not in cache]
    if missing:
        baseline = build / "baseline"
        fresh_copy(root, baseline)
        seconds = {}
        kinds = run_tests(args, baseline, missing, jobs=args.jobs, seconds=seconds)
        for name in missing:
            cache[name] = {"kind": kinds.get(name, "no result"),
                           "seconds": seconds.get(name, 0.0)}
        cache_path.write_text(json.dumps(cache, indent=1, sort_keys=True))
    for name in wanted:
        if cache[name]["kind"] != "pass":
            print(f"baseline {name}: {cache[name]['kind']}, left out", flush=True)

    results = build / "hunt.tsv"
    lock = threading.Lock()

    def one(row):
        order = sorted((name for name in row_tests(row)
                        if cache[name]["kind"] == "pass"),
                       key=lambda name: (cache[name]["seconds"], name))
        copy_root = build / row["id"]
        fresh_copy(root, copy_root)
        outcome, test, notes = "survived", "-", []
        problem = apply_mutant(copy_root, row)
        if problem:
            outcome = problem
        else:
            for name in order:
                limit = 60.0 + 4 * cache[name]["seconds"]
                kind = run_tests(args, copy_root, [name], timeout=limit).get(name, "no result")
                if kind == "run":
                    outcome, test = "killed", name
                    break
                if kind == "build":
                    outcome = "build error"
                    break
                if kind != "pass":
                    notes.append(f"{name}={kind}")
            if outcome == "survived":
                test = f"{len(order)} tests"
        if outcome == "killed":
            shutil.rmtree(copy_root, ignore_errors=True)
        line = "\t".join([row["id"], outcome, test, ",".join(notes) or "-"])
        with lock:
            with open(results, "a") as out:
                out.write(line + "\n")
            print(line, flush=True)

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        list(pool.map(one, rows))
    return 0


def record(args):
    """Write the killing test of each hunted row into the table's test column."""
    root = args.root
    found = {}
    for line in args.results.read_text().splitlines():
        fields = line.split("\t")
        if len(fields) == 4 and fields[1] == "killed":
            found[fields[0]] = fields[2]
    path = root / TABLE
    lines = path.read_text().splitlines(keepends=True)
    changed = 0
    for index, line in enumerate(lines):
        fields = line.rstrip("\n").split("\t")
        if len(fields) == len(COLUMNS) and fields[0] in found and fields[6] == PENDING:
            fields[6] = found[fields[0]]
            lines[index] = "\t".join(fields) + "\n"
            changed += 1
    path.write_text("".join(lines))
    print(f"{changed} rows took their test")
    return 0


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
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    run_parser.add_argument("--keep", action="store_true",
                            help="keep the copies of killed rows")
    hunt_parser = commands.add_parser(
        "hunt", help="find the cheapest killing test of pending rows")
    hunt_parser.add_argument("--sim", required=True, help="simulator wrapper")
    hunt_parser.add_argument("--build", type=Path, default=ROOT / "build" / "mutants_hunt")
    hunt_parser.add_argument("--ids", nargs="*")
    hunt_parser.add_argument("--jobs", type=int, default=4)
    hunt_parser.add_argument("--tests", nargs="*",
                             help="run these tests in place of the unit's and the top set")
    hunt_parser.add_argument("--extra", action="store_true",
                             help="run the second set in place of the unit's and the top set")
    hunt_parser.set_defaults(timeout=300.0)
    record_parser = commands.add_parser(
        "record", help="write the killing tests of a hunt into pending rows")
    record_parser.add_argument("--results", type=Path,
                               default=ROOT / "build" / "mutants_hunt" / "hunt.tsv")
    args = parser.parse_args()
    args.root = args.root.resolve()
    return {"draw": draw, "run": run, "hunt": hunt, "record": record}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
