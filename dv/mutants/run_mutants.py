#!/usr/bin/env python3
# Mutant runs

import argparse
import os
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVED = ROOT / "dv" / "mutants" / "waived.txt"
ENABLED = ROOT / "dv" / "mutants" / "enabled_units.txt"


def read_rows():
    lines = [l for l in TABLE.read_text().splitlines() if l and not l.startswith("#")]
    header = lines[0].split("\t")
    return [dict(zip(header, l.split("\t"))) for l in lines[1:]]


def listed(path):
    if not path.exists():
        return set()
    return {l.split()[0] for l in path.read_text().splitlines() if l.strip() and not l.startswith("#")}


def apply(row, copy):
    target = copy / row["file"]
    text = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if row["old"] not in text[index]:
        return False
    text[index] = text[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(text))
    return True


def run_test(row, copy, build):
    test = row["test"]
    if test.startswith("unit-"):
        command = ["make", "--no-print-directory", test, f"BUILD={build}"]
    else:
        command = ["make", "--no-print-directory", "test-top", f"BUILD={build}", "TOP_ARGS=--quick"]
    result = subprocess.run(command, cwd=copy, capture_output=True, text=True, timeout=1800)
    return result.returncode, result.stdout + result.stderr


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--only", nargs="*")
    args = parser.parse_args()
    build = (ROOT / args.build).resolve()
    rows = read_rows()
    enabled = listed(ENABLED)
    waived = listed(WAIVED)
    killed = survived = skipped = 0
    survivors = []
    for row in rows:
        if args.only and row["id"] not in args.only:
            continue
        if row["unit"] not in enabled:
            print(f"mutant {row['id']} ({row['unit']}): not enabled, its unit's tests do not pass yet")
            skipped += 1
            continue
        copy = build / row["id"]
        shutil.rmtree(copy, ignore_errors=True)
        shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git"))
        if not apply(row, copy):
            print(f"mutant {row['id']}: FAIL, line {row['file']}:{row['line']} no longer holds its old text")
            survived += 1
            survivors.append(row["id"])
            continue
        code, log = run_test(row, copy, copy / "build")
        (build / f"{row['id']}.log").write_text(log)
        if code != 0 and "watchdog" not in log.lower() and "error" not in log.lower():
            verdict = "no verdict (the test did not run)"
        elif code != 0:
            verdict = "killed"
        else:
            verdict = "survived"
        if verdict == "killed":
            killed += 1
        elif row["id"] in waived:
            verdict += ", waived"
        else:
            survived += 1
            survivors.append(row["id"])
        print(f"mutant {row['id']} ({row['unit']}, {row['test']}): {verdict}")
    print(f"mutants: {killed} killed, {survived} not killed, {skipped} not enabled")
    print(f"{killed} passed, {survived} failed")
    sys.exit(1 if survived else 0)


if __name__ == "__main__":
    main()
