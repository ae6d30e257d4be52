#!/usr/bin/env python3
# Mutant runs

import argparse
import concurrent.futures
import re
import os
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVED = ROOT / "dv" / "mutants" / "waived.txt"
ENABLED = ROOT / "dv" / "mutants" / "enabled_units.txt"
EQUIV = ROOT / "dv" / "mutants" / "equiv"
sys.path.insert(0, str(ROOT))

from dv.model.known import known_issues  # noqa: E402

# Top-level tests that the mutants of units without a testbench of their own run against
TOP_TESTS = ("single", "back_to_back", "gate_mid", "sync_fail", "merge_stall", "tracks_1", "two_pass_w8")
RESULT = re.compile(r"^\d+ passed, \d+ failed", re.MULTILINE)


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
    if index < len(text) and row["old"] in text[index]:
        text[index] = text[index].replace(row["old"], row["new"], 1)
        target.write_text("".join(text))
        return True

    # Follow a line that edits above it have moved or the formatter has realigned, as long as it is unique
    def squeeze(line):
        return " ".join(line.split("//")[0].split())

    places = [i for i, line in enumerate(text) if squeeze(line) == squeeze(row["old"])]
    if len(places) != 1:
        return False
    index = places[0]
    indent = text[index][:len(text[index]) - len(text[index].lstrip())]
    text[index] = indent + row["new"] + "\n"
    target.write_text("".join(text))
    return True


def run_test(row, copy, build):
    test = row["test"]
    if test.startswith("unit-"):
        command = ["make", "--no-print-directory", test, f"BUILD={build}"]
    else:
        # A row that names its own top-level tests runs those instead of the common set. Tests that
        # fail without the mutant are left out, because their failure would count as a kill.
        names = TOP_TESTS if test == "top" else test.split(",")
        names = [name for name in names if name not in known_issues()]
        if not names:
            return 1, "every top-level test of the row is a known issue, so none ran"
        command = ["make", "--no-print-directory", "test-top", f"BUILD={build}",
                   "TOP_ARGS=" + " ".join(f"--only {name}" for name in names)]
    result = subprocess.run(command, cwd=copy, capture_output=True, text=True, timeout=1800)
    return result.returncode, result.stdout + result.stderr


def judge(row, build, waived):
    copy = build / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git"))
    if not apply(row, copy):
        return "gone", "its line no longer holds the old text (the row leaves the table)"
    code, log = run_test(row, copy, copy / "build")
    (build / f"{row['id']}.log").write_text(log)
    shutil.rmtree(copy, ignore_errors=True)
    ran = RESULT.search(log) or re.search(r"watchdog|assert", log, re.IGNORECASE)
    if not ran:
        return "unbuilt", "no verdict, the mutant did not build or run (the row leaves the table)"
    if code != 0:
        return "killed", "killed"
    if any((EQUIV / f"{row['id']}{suffix}").exists() for suffix in (".eqy", ".sby")):
        proof = subprocess.run([sys.executable, str(EQUIV / "run_equiv.py"), "--build",
                                str(build / "equiv" / row["id"]), row["id"]],
                               cwd=ROOT, capture_output=True, text=True)
        (build / f"{row['id']}.equiv.log").write_text(proof.stdout + proof.stderr)
        if proof.returncode == 0:
            return "proved", "survived, proved equivalent"
    if row["id"] in waived:
        return "waived", "survived, waived"
    return "survived", "survived"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--only", nargs="*")
    args = parser.parse_args()
    build = (ROOT / args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    enabled = listed(ENABLED)
    waived = listed(WAIVED)
    rows = [r for r in read_rows() if not args.only or r["id"] in args.only]
    counts = {"killed": 0, "proved": 0, "survived": 0, "unbuilt": 0, "gone": 0, "waived": 0}
    active = []
    for row in rows:
        if row["unit"] in enabled:
            active.append(row)
        else:
            print(f"mutant {row['id']} ({row['unit']}): not enabled, see dv/mutants/enabled_units.txt", flush=True)
    print(f"mutants: running {len(active)} of {len(rows)} with {args.jobs} jobs", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(judge, row, build, waived): row for row in active}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            status, text = future.result()
            counts[status] += 1
            print(f"mutant {row['id']} ({row['unit']}, {row['test']}): {text}", flush=True)
    print("mutants: {killed} killed, {proved} proved equivalent, {survived} survived, {waived} waived, "
          "{unbuilt} without a verdict, "
          "{gone} with their line gone".format(**counts) + f", {len(rows) - len(active)} not enabled")
    failed = counts["survived"] + counts["unbuilt"] + counts["gone"]
    print(f"{counts['killed'] + counts['proved'] + counts['waived']} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
