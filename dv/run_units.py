#!/usr/bin/env python3
"""Unit testbench runner"""

import argparse
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
KNOWN_ISSUES = os.path.join(ROOT, "dv", "known_issues.txt")
RESULT = re.compile(r"^(\d+) passed, (\d+) failed", re.MULTILINE)


def log(message):
    print(f"run_units: {message}", flush=True)


def known_issues():
    issues = {}
    if os.path.exists(KNOWN_ISSUES):
        with open(KNOWN_ISSUES) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    name, _, reason = line.partition(":")
                    issues[name.strip()] = reason.strip()
    return issues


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
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()
    issues = known_issues()
    passed = failed = known = 0
    for unit in args.units:
        for target in (f"unit-{unit}", f"vunit-{unit}"):
            ok, detail = run(target, args.build)
            if ok:
                passed += 1
                log(f"{target}: pass ({detail})")
            elif target in issues or f"unit-{unit}" in issues:
                known += 1
                log(f"{target}: known issue ({detail}); {issues.get(target) or issues.get(f'unit-{unit}')}")
            else:
                failed += 1
                log(f"{target}: FAIL ({detail})")
    if known:
        log(f"{known} known issues ran and failed as listed in dv/known_issues.txt")
    print(f"{passed} passed, {failed} failed", flush=True)
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
