#!/usr/bin/env python3
"""Run every task of every proof in dv/formal and report the result."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

# Tools the proofs call, through SymbiYosys
TOOLS = ("sby", "yosys", "yosys-smtbmc", "yosys-abc", "yices-smt2", "bitwuzla", "btormc")

# A known failure whose reason starts with "undecided" excuses only these, so
# a counterexample found by that task still fails the run
UNDECIDED = ("TIMEOUT", "UNKNOWN")


def parse_args():
    root = Path(__file__).resolve().parent.parent
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", type=Path, default=root)
    parser.add_argument("--build", type=Path, default=root / "build" / "formal")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=3600.0,
                        help="wall-clock limit of one task in seconds")
    parser.add_argument("--only", nargs="*", default=None,
                        help="run only these proofs (names of the .sby files)")
    parser.add_argument("--long", action="store_true",
                        help="run the long proofs of dv/formal/long instead")
    return parser.parse_args()


def read_known(path):
    """Tasks expected to fail, one a line as 'proof_task: reason'."""
    known = {}
    if not path.exists():
        return known
    for line in path.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        match = re.match(r"(\S+):\s*(.+)", line)
        if not match:
            sys.exit(f"formal: cannot parse '{line}' in {path.name}")
        known[match.group(1)] = match.group(2)
    return known


def list_tasks(folder, sby):
    result = subprocess.run(["sby", "--dumptasks", sby.name], cwd=folder,
                            capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"formal: cannot list the tasks of {sby.name}: {result.stderr.strip()}")
    return result.stdout.split() or [None]


def run_task(folder, build, timeout, sby, task):
    name = sby.stem if task is None else f"{sby.stem}_{task}"
    workdir = build / name
    command = ["sby", "-f", "-d", str(workdir), sby.name]
    if task is not None:
        command.append(task)
    with open(build / f"{name}.log", "w") as log:
        try:
            subprocess.run(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                           timeout=timeout)
        except subprocess.TimeoutExpired:
            return name, "TIMEOUT", ""
    status_file = workdir / "status"
    if not status_file.exists():
        return name, "ERROR", "no status written"
    words = status_file.read_text().split()
    status = words[0] if words else "ERROR"
    detail = ""
    logfile = workdir / "logfile.txt"
    if logfile.exists():
        failed = re.findall(r"(?:failed assertion|unreached cover statement) (\S+)",
                            logfile.read_text())
        detail = ", ".join(sorted(set(failed)))
    return name, status, detail


def main():
    args = parse_args()
    missing = [tool for tool in TOOLS if shutil.which(tool) is None]
    if missing:
        sys.exit(f"formal: not installed: {', '.join(missing)}")

    folder = args.root / "dv" / "formal"
    if args.long:
        folder = folder / "long"
    proofs = sorted(folder.glob("*.sby"))
    if args.only:
        proofs = [sby for sby in proofs if sby.stem in args.only]
    if not proofs:
        sys.exit("formal: no proof found")
    known = read_known(folder / "known_failures.txt")

    build = args.build.resolve()
    if build.exists():
        shutil.rmtree(build)
    build.mkdir(parents=True)

    jobs = [(sby, task) for sby in proofs for task in list_tasks(folder, sby)]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_task, folder, build, args.timeout, sby, task)
                   for sby, task in jobs]
        results = [future.result() for future in futures]

    failed = []
    for name, status, detail in results:
        note = f" ({detail})" if detail else ""
        if status == "PASS":
            if name in known:
                print(f"PASS  {name}, listed as a known failure: {known[name]}")
                failed.append(name)
            else:
                print(f"PASS  {name}")
        elif name in known and (status in UNDECIDED or not known[name].startswith("undecided")):
            print(f"{status:5} {name}{note}, known failure: {known[name]}")
        else:
            print(f"{status:5} {name}{note}")
            failed.append(name)
    stale = sorted(set(known) - {name for name, _, _ in results})
    if stale and not args.only:
        print(f"formal: known failures that name no task: {', '.join(stale)}")
        failed.extend(stale)

    print(f"formal: {len(results)} tasks, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
