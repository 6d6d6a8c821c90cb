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
BUILD_ERROR_STATUS = 3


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


def read_known_issues(root):
    known = {}
    path = root / "dv" / "known_issues.txt"
    if not path.exists():
        return known
    for line in path.read_text().splitlines():
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        match = re.match(r"^([\w.\-]+)\s*:\s*(\S.*)$", text)
        if match:
            known[match.group(1)] = match.group(2)
    return known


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
    if args.only is not None:
        wanted = set(args.only)
        missing = wanted - {test["name"] for test in tests}
        for name in sorted(missing):
            errors.append(f"test {name} is not listed")
            print(f"ERROR test {name} is not listed")
        tests = [test for test in tests if test["name"] in wanted]
    known = read_known_issues(root)

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_one, test, sim, build, args.timeout) for test in tests]
        for future in concurrent.futures.as_completed(futures):
            result = future.result()
            results.append(result)
            seconds = result.get("seconds", 0.0)
            if result["status"] == "pass":
                print(f"PASS  {result['name']} ({seconds:.1f} s)", flush=True)
            else:
                print(f"FAIL  {result['name']}: {result['reason']} ({result['log']})",
                      flush=True)

    passed = [result for result in results if result["status"] == "pass"]
    failed = [result for result in results if result["status"] != "pass"]
    listed = [result for result in failed if result["name"] in known]
    unlisted = [result for result in failed if result["name"] not in known]

    print()
    for result in sorted(listed, key=lambda item: item["name"]):
        print(f"known issue: {result['name']} ({result['reason']}): {known[result['name']]}")
    for result in sorted(passed, key=lambda item: item["name"]):
        if result["name"] in known:
            print(f"note: {result['name']} passes but is listed in dv/known_issues.txt")
    if not tests:
        errors.append("no test was found")
        print("ERROR no test was found")

    if args.summary:
        args.summary.parent.mkdir(parents=True, exist_ok=True)
        args.summary.write_text(json.dumps({"results": results, "errors": errors}, indent=2))

    print(f"{len(listed)} known issues, {len(errors)} listing errors")
    print(f"{len(passed)} passed, {len(unlisted) + len(errors)} failed")
    return 1 if unlisted or errors else 0


if __name__ == "__main__":
    sys.exit(main())
