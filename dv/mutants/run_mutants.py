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
PROOFS = (".eqy", ".sby")
sys.path.insert(0, str(ROOT))

from dv.model.known import known_issues  # noqa: E402

# Top-level tests that the mutants of units without a testbench of their own run against
TOP_TESTS = ("single", "back_to_back", "gate_mid", "sync_fail", "merge_stall", "tracks_1", "two_pass_w8")
RESULT = re.compile(r"^\d+ passed, \d+ failed", re.MULTILINE)
REACH = 200
TIMEOUT = 1800


def read_rows():
    lines = [l for l in TABLE.read_text().splitlines() if l and not l.startswith("#")]
    header = lines[0].split("\t")
    return [dict(zip(header, l.split("\t"))) for l in lines[1:]]


def listed(path):
    if not path.exists():
        return set()
    return {l.split()[0] for l in path.read_text().splitlines() if l.strip() and not l.startswith("#")}


def pattern(old):
    # Let whitespace vary between any two characters, so that a reformatted line still matches
    return re.compile(r"\s*".join(re.escape(c) for c in old if not c.isspace()))


def locate(row, text):
    """Index of the line that holds the row's old text, or a reason why there is none."""
    index = int(row["line"]) - 1
    if index < len(text) and row["old"] in text[index]:
        return index, None

    # Take the nearest line within reach that holds the old text, since edits above it move it
    found = pattern(row["old"])
    places = [i for i, line in enumerate(text) if abs(i - index) <= REACH and found.search(line)]
    if not places:
        return None, f"old text not found within {REACH} lines of line {row['line']}"
    places.sort(key=lambda i: abs(i - index))
    if len(places) > 1 and abs(places[0] - index) == abs(places[1] - index):
        return None, f"old text found at lines {places[0] + 1} and {places[1] + 1}, equally far from line {row['line']}"
    return places[0], None


def apply(row, copy):
    """Apply the row to its file in the copy and return None, or a reason why it could not be applied."""
    target = copy / row["file"]
    if not target.exists():
        return f"{row['file']} does not exist"
    text = target.read_text().splitlines(keepends=True)
    index, reason = locate(row, text)
    if index is None:
        return reason
    if row["old"] in text[index]:
        text[index] = text[index].replace(row["old"], row["new"], 1)
    else:
        text[index] = pattern(row["old"]).sub(lambda match: row["new"], text[index], count=1)
    target.write_text("".join(text))
    if index != int(row["line"]) - 1:
        print(f"mutant {row['id']}: old text found at line {index + 1} of {row['file']}, "
              f"the table gives {row['line']}", flush=True)
    return None


def run_test(test, copy, build):
    """Run a row's test in a copy of the tree and return its exit code and log, or None on a time-out."""
    if test.startswith("unit-"):
        # Words after the target are plusargs of the unit testbench
        target, *plusargs = test.split()
        command = ["make", "--no-print-directory", target, f"BUILD={build}", "UNIT_ARGS=" + " ".join(plusargs)]
    else:
        # A row that names its own top-level tests runs those instead of the common set. Tests that
        # fail without the mutant are left out, because their failure would count as a kill.
        names = TOP_TESTS if test == "top" else test.split(",")
        names = [name for name in names if name not in known_issues()]
        if not names:
            return 1, "every top-level test of the row is a known issue, so none ran"
        command = ["make", "--no-print-directory", "test-top", f"BUILD={build}",
                   "TOP_ARGS=" + " ".join(f"--only {name}" for name in names)]
    try:
        result = subprocess.run(command, cwd=copy, capture_output=True, text=True, timeout=TIMEOUT)
    except subprocess.TimeoutExpired as expired:
        output = expired.stdout or ""
        return None, (output.decode() if isinstance(output, bytes) else output) + f"\ntimed out after {TIMEOUT} s\n"
    return result.returncode, result.stdout + result.stderr


def fresh_copy(name, build):
    copy = build / name
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git"))
    return copy


def baseline(test, name, build):
    """Whether the test passes on the product, which it must for a failure under a mutant to count."""
    copy = fresh_copy(name, build)
    code, log = run_test(test, copy, copy / "build")
    (build / f"{name}.log").write_text(log)
    shutil.rmtree(copy, ignore_errors=True)
    return code == 0 and bool(RESULT.search(log))


def judge(row, build, waived):
    copy = fresh_copy(row["id"], build)
    reason = apply(row, copy)
    if reason:
        shutil.rmtree(copy, ignore_errors=True)
        return "gone", f"not applied, {reason} (redraw the row)"
    code, log = run_test(row["test"], copy, copy / "build")
    (build / f"{row['id']}.log").write_text(log)
    shutil.rmtree(copy, ignore_errors=True)
    if code is None:
        return "unbuilt", f"no verdict, the test timed out after {TIMEOUT} s"
    ran = RESULT.search(log) or re.search(r"watchdog|assert", log, re.IGNORECASE)
    if not ran:
        return "unbuilt", "no verdict, the mutant did not build or run"
    if code != 0:
        return "killed", "killed"
    if any((EQUIV / f"{row['id']}{suffix}").exists() for suffix in PROOFS):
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
    tests = sorted({row["test"] for row in active})
    print(f"mutants: running {len(active)} of {len(rows)} and {len(tests)} product baselines "
          f"with {args.jobs} jobs", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # Start the baselines first, because every verdict waits for its own
        bases = {test: pool.submit(baseline, test, f"baseline{n}", build) for n, test in enumerate(tests)}
        futures = {pool.submit(judge, row, build, waived): row for row in active}
        for test, future in bases.items():
            passed = future.result()
            print(f"baseline {test}: {'passes' if passed else 'FAILS'} on the product", flush=True)
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            status, text = future.result()
            if status in ("killed", "proved", "waived", "survived") and not bases[row["test"]].result():
                status, text = "unbuilt", "no verdict, its test fails on the product"
            counts[status] += 1
            print(f"mutant {row['id']} ({row['unit']}, {row['test']}): {text}", flush=True)
    print("mutants: {killed} killed, {proved} proved equivalent, {survived} survived, {waived} waived, "
          "{unbuilt} without a verdict, "
          "{gone} not applied".format(**counts) + f", {len(rows) - len(active)} not enabled")
    failed = counts["survived"] + counts["unbuilt"] + counts["gone"]
    print(f"{counts['killed'] + counts['proved'] + counts['waived']} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
