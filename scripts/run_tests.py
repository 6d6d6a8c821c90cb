#!/usr/bin/env python3
"""Run every test listed in dv/**/tests.txt in parallel and report the result."""

import argparse
import concurrent.futures
import json
import os
import re
import shlex
import signal
import subprocess
import sys
import time
from pathlib import Path

PASS_LINE = "TEST PASSED"
FAIL_LINE = "TEST FAILED"
FAILED_RUN_STATUS = 1
BUILD_ERROR_STATUS = 3

# Lines of the scoreboard (dv/env/tk_scoreboard.svh) and of the simulator
# wrappers, which print the run's count of error and fatal messages last
NUMBER = r"-?\d+(?:\.\d+)?"
CHECK_LINE = re.compile(r"^(?:\[\d+\] )?CHECK FAILED (\S+) ?(.*)$")
SUMMARY_LINE = re.compile(r"^SUMMARY (.+): (\d+) checks, (\d+) failed$")
SUMMARY_FAILED_LINE = re.compile(r"^  failed: ")
ERROR_COUNT_LINE = re.compile(r"^SIM ERRORS (\d+)$")
ONE_SIDED = re.compile(rf"^(?P<value>{NUMBER}) (?P<unit>.+) (?P<side>above|below) (?P<limit>{NUMBER})$")
BAND = re.compile(rf"^(?P<value>{NUMBER}) (?P<unit>.+) outside \[(?P<low>{NUMBER}), (?P<high>{NUMBER})\]$")

KNOWN_ISSUES = Path("dv") / "known_issues.txt"
KNOWN_LINE = re.compile(
    r"^(?P<test>[\w.\-]+)\s+(?P<check>\S+)\s+"
    r"(?:\"(?P<message>[^\"]*)\""
    rf"|(?P<limit><=\s*{NUMBER}|>=\s*{NUMBER}|\[\s*{NUMBER}\s*,\s*{NUMBER}\s*\])"
    rf"\s+(?P<unit>[^,:]+?),\s+(?P<direction>up|down) to (?P<worst>{NUMBER}))"
    r"\s*:\s*(?P<reason>\S.*)$")
MUTANT_LINE = re.compile(r"^M\d+\s*:\s*\S")


def parse_args():
    root = Path(__file__).resolve().parent.parent
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", required=True,
                        help="simulator wrapper: SIM TOP FILELIST [ARGS...]")
    parser.add_argument("--root", type=Path, default=root,
                        help="repository root that holds dv/")
    parser.add_argument("--build", type=Path, default=None,
                        help="build folder (default ROOT/build/tests)")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=300.0,
                        help="wall-clock limit of one test in seconds")
    parser.add_argument("--only", nargs="*", default=None,
                        help="run only the named tests")
    parser.add_argument("--summary", type=Path, default=None,
                        help="write the results as JSON here")
    return parser.parse_args()


def find_tests(root):
    """Return the tests and any errors found in the tests.txt files."""
    tests = []
    errors = []
    names = set()
    for listing in sorted((root / "dv").glob("**/tests.txt")):
        for number, line in enumerate(listing.read_text().splitlines(), 1):
            words = shlex.split(line, comments=True)
            if not words:
                continue
            where = f"{listing.relative_to(root)}:{number}"
            if len(words) < 3:
                errors.append(f"{where}: expected 'name top filelist [args...]'")
                continue
            name, top, filelist, *sim_args = words
            if name in names:
                errors.append(f"{where}: test {name} is listed twice")
                continue
            names.add(name)
            tests.append({
                "name": name,
                "top": top,
                "filelist": (listing.parent / filelist).resolve(),
                "args": sim_args,
                "where": where,
            })
    return tests, errors


def read_known_issues(root, test_names):
    """Return the listed checks by test name, and any errors in the file."""
    known = {}
    errors = []
    path = root / KNOWN_ISSUES
    if not path.exists():
        return known, errors
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#") or MUTANT_LINE.match(text):
            continue
        where = f"{KNOWN_ISSUES}:{number}"
        match = KNOWN_LINE.match(text)
        if not match:
            errors.append(f"{where}: cannot read '{text[:80]}'")
            continue
        entry = match.groupdict()
        entry["where"] = where
        if entry["test"] not in test_names:
            errors.append(f"{where}: test {entry['test']} is not in any tests.txt")
            continue
        if any(other["check"] == entry["check"] for other in known.get(entry["test"], [])):
            errors.append(f"{where}: check {entry['check']} of {entry['test']} is listed twice")
            continue
        known.setdefault(entry["test"], []).append(entry)
    return known, errors


def listed_bound(entry):
    if entry["message"] is not None:
        return f"\"{entry['message']}\""
    return f"{entry['limit']} {entry['unit']}, {entry['direction']} to {entry['worst']}"


def same_number(text, number):
    return abs(float(text) - float(number)) < 5e-5


def judge_check(entry, message):
    """Return None when the listed entry excuses a failed check with this
    message, or why it does not."""
    if entry["message"] is not None:
        if message == entry["message"]:
            return None
        return f"listed as \"{entry['message']}\""

    listed = f"listed {listed_bound(entry)}"
    limits = re.findall(NUMBER, entry["limit"])
    worst = float(entry["worst"])
    one_sided = ONE_SIDED.match(message)
    band = BAND.match(message)
    if one_sided:
        fields = one_sided.groupdict()
        operator = "<=" if fields["side"] == "above" else ">="
        if not entry["limit"].startswith(operator) or not same_number(fields["limit"], limits[0]):
            return f"the limit differs from the one {listed}"
        direction = "up" if operator == "<=" else "down"
    elif band:
        fields = band.groupdict()
        if (not entry["limit"].startswith("[") or not same_number(fields["low"], limits[0])
                or not same_number(fields["high"], limits[1])):
            return f"the limit differs from the one {listed}"
        direction = "up" if float(fields["value"]) > float(fields["high"]) else "down"
    else:
        return f"no figure could be read from the check, {listed}"
    if fields["unit"] != entry["unit"]:
        return f"the unit differs from the one {listed}"
    value = float(fields["value"])
    if direction != entry["direction"]:
        return f"it fails on the other side, {listed}"
    if (direction == "up" and value > worst) or (direction == "down" and value < worst):
        return f"beyond the {listed}"
    return None


def read_log(output):
    """The scoreboard's and the wrapper's lines of one test log."""
    log = {"checks": [], "summary": None, "summary_failed": 0, "errors": None,
           "pass_line": False, "fail_after_summary": False}
    for line in output.splitlines():
        match = CHECK_LINE.match(line.strip())
        if match:
            log["checks"].append((match.group(1), match.group(2).strip()))
            continue
        match = SUMMARY_LINE.match(line)
        if match:
            log["summary"] = (match.group(1), int(match.group(2)), int(match.group(3)))
            continue
        if SUMMARY_FAILED_LINE.match(line):
            log["summary_failed"] += 1
            continue
        match = ERROR_COUNT_LINE.match(line.strip())
        if match:
            log["errors"] = int(match.group(1))
            continue
        if line.strip().startswith(PASS_LINE):
            log["pass_line"] = True
        elif line.strip() == FAIL_LINE and log["summary"] is not None:
            log["fail_after_summary"] = True
    return log


def judge_listed(result, entries):
    """Excuse a failed listed test when every failure in its log is a listed
    check within its bound.

    The scoreboard's final report raises exactly one error when any check
    failed, so a count other than one means that an assertion, a watchdog or
    another $error or $fatal fired too.
    """
    problems = []
    notes = []
    excused = []
    if result["kind"] in ("build", "timeout", "missing"):
        result.update(excused=False, problems=[result["reason"]], excused_checks=[], notes=[])
        return
    log = read_log(Path(result["log"]).read_text(errors="replace"))
    if result.get("exit_status") != FAILED_RUN_STATUS:
        problems.append(f"exit status {result.get('exit_status')}")
    if log["summary"] is None:
        problems.append("no SUMMARY line from the scoreboard")
    else:
        failed = log["summary"][2]
        if failed == 0:
            problems.append("the scoreboard reports no failed check")
        if failed != len(log["checks"]) or failed != log["summary_failed"]:
            problems.append(f"SUMMARY gives {failed} failed checks, the log has "
                            f"{len(log['checks'])} CHECK FAILED and "
                            f"{log['summary_failed']} 'failed:' lines")
    if not log["fail_after_summary"] or log["pass_line"]:
        problems.append(f"no '{FAIL_LINE}' line after the SUMMARY alone")
    if log["errors"] is None:
        problems.append("the simulator wrapper gave no 'SIM ERRORS' count")
    elif log["errors"] != 1:
        problems.append(f"{log['errors']} error or fatal messages, where the scoreboard's "
                        f"report gives 1")

    by_check = {entry["check"]: entry for entry in entries}
    failed_names = set()
    for name, message in log["checks"]:
        failed_names.add(name)
        entry = by_check.get(name)
        if entry is None:
            problems.append(f"CHECK FAILED {name} {message}")
            continue
        why = judge_check(entry, message)
        if why:
            problems.append(f"CHECK FAILED {name} {message}: {why}")
        else:
            excused.append(f"{name} {message} ({listed_bound(entry)})")
    if log["summary"] is not None:
        for entry in entries:
            if entry["check"] not in failed_names:
                notes.append(f"listed check {entry['check']} of {result['name']} did not fail")
    result.update(excused=not problems, problems=problems, excused_checks=excused, notes=notes)
    if problems:
        result["reason"] = f"{len(problems)} failures besides its listed checks"


def run_one(test, sim, build, timeout):
    folder = build / test["name"]
    folder.mkdir(parents=True, exist_ok=True)
    log_path = folder / "log.txt"
    result = {"name": test["name"], "log": str(log_path)}
    if not test["filelist"].is_file():
        result.update(status="fail", kind="missing",
                      reason=f"file list {test['filelist']} not found")
        log_path.write_text(result["reason"] + "\n")
        return result

    command = [sim, test["top"], str(test["filelist"])] + test["args"]
    start = time.monotonic()
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(shlex.quote(word) for word in command) + "\n")
        log.flush()
        try:
            process = subprocess.Popen(command, cwd=folder, stdout=log,
                                       stderr=subprocess.STDOUT,
                                       start_new_session=True)
        except OSError as error:
            result.update(status="fail", kind="missing", reason=str(error))
            return result
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            result.update(status="fail", kind="timeout",
                          reason=f"wall-clock limit of {timeout:g} s")
            result["seconds"] = time.monotonic() - start
            return result
    result["seconds"] = time.monotonic() - start
    result["exit_status"] = code

    output = log_path.read_text(errors="replace")
    passed_line = any(line.strip().startswith(PASS_LINE) for line in output.splitlines())
    failed_line = FAIL_LINE in output
    if code == BUILD_ERROR_STATUS:
        result.update(status="fail", kind="build", reason="did not build")
    elif code != 0:
        result.update(status="fail", kind="run", reason=f"exit status {code}")
    elif failed_line or not passed_line:
        result.update(status="fail", kind="run",
                      reason=f"no '{PASS_LINE}' line" if not failed_line
                      else f"'{FAIL_LINE}' printed")
    else:
        result.update(status="pass", kind="pass", reason="")
    return result


def main():
    args = parse_args()
    root = args.root.resolve()
    build = (args.build or root / "build" / "tests").resolve()
    sim = str(Path(args.sim).resolve())

    tests, errors = find_tests(root)
    for error in errors:
        print(f"ERROR {error}")
    known, known_errors = read_known_issues(root, {test["name"] for test in tests})
    for error in known_errors:
        print(f"ERROR {error}")
    errors += known_errors
    if args.only is not None:
        wanted = set(args.only)
        missing = wanted - {test["name"] for test in tests}
        for name in sorted(missing):
            errors.append(f"test {name} is not listed")
            print(f"ERROR test {name} is not listed")
        tests = [test for test in tests if test["name"] in wanted]

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_one, test, sim, build, args.timeout) for test in tests]
        for future in concurrent.futures.as_completed(futures):
            result = future.result()
            result["listed"] = result["name"] in known
            if result["listed"] and result["status"] != "pass":
                judge_listed(result, known[result["name"]])
            results.append(result)
            seconds = result.get("seconds", 0.0)
            if result["status"] == "pass":
                print(f"PASS  {result['name']} ({seconds:.1f} s)", flush=True)
            elif result.get("excused"):
                print(f"KNOWN {result['name']}: listed checks only ({seconds:.1f} s)",
                      flush=True)
            else:
                print(f"FAIL  {result['name']}: {result['reason']} ({result['log']})",
                      flush=True)

    passed = [result for result in results if result["status"] == "pass"]
    excused = [result for result in results if result.get("excused")]
    failed = [result for result in results
              if result["status"] != "pass" and not result.get("excused")]

    print()
    for result in sorted(excused, key=lambda item: item["name"]):
        for check in result["excused_checks"]:
            print(f"known issue: {result['name']}: {check}")
    for result in sorted(failed, key=lambda item: item["name"]):
        if result["listed"]:
            print(f"listed test {result['name']} fails on more than its listed checks:")
            for problem in result["problems"]:
                print(f"  {problem}")
    for result in sorted(results, key=lambda item: item["name"]):
        for note in result.get("notes", []):
            print(f"note: {note}")
        if result["listed"] and result["status"] == "pass":
            print(f"note: {result['name']} passes but is listed in {KNOWN_ISSUES}")
    if not tests:
        errors.append("no test was found")
        print("ERROR no test was found")

    if args.summary:
        args.summary.parent.mkdir(parents=True, exist_ok=True)
        args.summary.write_text(json.dumps({"results": results, "errors": errors}, indent=2))

    print(f"{len(excused)} known issues, {len(errors)} listing errors")
    print(f"{len(passed)} passed, {len(failed) + len(errors)} failed")
    return 1 if failed or errors else 0


if __name__ == "__main__":
    sys.exit(main())
