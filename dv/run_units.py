#!/usr/bin/env python3
"""Unit testbench runner"""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, ROOT)

from dv.model.known import known_issues  # noqa: E402

RESULT = re.compile(r"^(\d+) passed, (\d+) failed", re.MULTILINE)


def log(message):
    print(f"run_units: {message}", flush=True)


def run(target, build):
    command = ["make", "--no-print-directory", target, f"BUILD={build}"]
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    output = result.stdout + result.stderr
    counts = RESULT.findall(output)
    if result.returncode == 0 and counts and int(counts[-1][1]) == 0 and int(counts[-1][0]) > 0:
        return True, f"{counts[-1][0]} checks passed"
    if counts:
        return False, f"{counts[-1][0]} passed, {counts[-1][1]} failed, exit {result.returncode}"
    tail = " | ".join(output.strip().splitlines()[-3:])
    return False, f"no result line, exit {result.returncode}: {tail}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/units")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()
    issues = known_issues()
    passed = failed = known = 0
    targets = [f"{prefix}unit-{unit}" for unit in args.units for prefix in ("", "v")]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = dict(zip(targets, pool.map(lambda target: run(target, args.build), targets)))
    for target in targets:
        ok, detail = results[target]
        unit_name = target.lstrip("v")
        if ok:
            passed += 1
            log(f"{target}: pass ({detail})")
        elif target in issues or unit_name in issues:
            known += 1
            log(f"{target}: known issue ({detail}); {issues.get(target) or issues.get(unit_name)}")
        else:
            failed += 1
            log(f"{target}: FAIL ({detail})")
    if known:
        log(f"{known} known issues ran and failed as listed in dv/known_issues.txt")
    print(f"{passed} passed, {failed} failed", flush=True)
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
