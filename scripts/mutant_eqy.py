#!/usr/bin/env python3
"""Prove mutants equivalent with eqy, each on a copy of rtl/ under build/."""

import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import mutants  # noqa: E402

ROOT = Path(__file__).resolve().parent.parent
FOLDER = mutants.FOLDER


def prove(root, build, row, config, timeout, jobs=1):
    """Run one proof and return its outcome: proved, not proved or the reason."""
    work = build / row["id"]
    if work.exists():
        shutil.rmtree(work)
    (work / "gold").mkdir(parents=True)
    (work / "gate").mkdir(parents=True)
    shutil.copytree(root / "rtl", work / "gold" / "rtl")
    shutil.copytree(root / "rtl", work / "gate" / "rtl")
    problem = mutants.apply_mutant(work / "gate", row)
    if problem:
        return problem
    shutil.copy(config, work / config.name)
    for source in (root / FOLDER).glob("*.sv"):
        shutil.copy(source, work / source.name)
    log = work / "eqy.log"
    try:
        with open(log, "w") as out:
            code = subprocess.run(["eqy", "-f", "-j", str(jobs), "-d", "proof", config.name],
                                  cwd=work, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=timeout, check=False).returncode
    except subprocess.TimeoutExpired:
        return "time-out"
    text = log.read_text(errors="replace")
    if code == 0 and re.search(r"DONE \(PASS", text):
        return "proved"
    return f"not proved (exit {code}, see {log})"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "mutants_eqy")
    parser.add_argument("--timeout", type=float, default=3600.0)
    parser.add_argument("--jobs", type=int, default=1,
                        help="partitions that eqy proves at once")
    parser.add_argument("ids", nargs="*", help="rows to prove, every .eqy file without")
    args = parser.parse_args()

    rows = {row["id"]: row for row in mutants.read_table(ROOT)}
    configs = sorted((ROOT / FOLDER).glob("M*.eqy"))
    if args.ids:
        configs = [config for config in configs if config.stem in set(args.ids)]
        missing = set(args.ids) - {config.stem for config in configs}
        for name in sorted(missing):
            print(f"{name}: no {FOLDER}/{name}.eqy")
    else:
        missing = set()
    if not configs:
        print("no proof to run")
        return 1

    failed = len(missing)
    for config in configs:
        row = rows.get(config.stem)
        outcome = prove(ROOT, args.build.resolve(), row, config, args.timeout, args.jobs) \
            if row else "no such row"
        print(f"{config.stem} {outcome}", flush=True)
        failed += outcome != "proved"
    print(f"{len(configs) - failed + len(missing)} proved, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
