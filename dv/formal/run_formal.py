#!/usr/bin/env python3
"""Run the handoff proofs and fail on any failed or undecided result."""

import argparse
import concurrent.futures
import pathlib
import re
import subprocess
import sys
import time

# Proof file, task and the bound below which a pass of that task says nothing
PROOFS = [
    ("dv/formal/sol_handoff_sched.sby", "order", 0),
    ("dv/formal/sol_handoff_sched.sby", "owner", 0),
    ("dv/formal/sol_handoff_sched.sby", "budget", 0),
    ("dv/formal/sol_handoff_sched.sby", "progress", 120),
    ("dv/formal/sol_handoff_sbuf.sby", "owner", 0),
]


def depth_of(sby_file, task):
    for line in pathlib.Path(sby_file).read_text().splitlines():
        match = re.match(r"(?:(\w+):\s*)?depth\s+(\d+)", line.strip())
        if match and match.group(1) in (None, task):
            return int(match.group(2))
    return 0


def run(build, sby_file, task, bound):
    name = f"{pathlib.Path(sby_file).stem}_{task}"
    workdir = pathlib.Path(build) / name
    start = time.time()
    result = subprocess.run(["sby", "-f", "-d", str(workdir), sby_file, task],
                            capture_output=True, text=True)
    seconds = time.time() - start
    status = "ERROR"
    for line in result.stdout.splitlines():
        match = re.search(r"DONE \((\w+)", line)
        if match:
            status = match.group(1)
    depth = depth_of(sby_file, task)
    if status == "PASS" and depth <= bound:
        status = "UNDECIDED"
    return name, status, depth, seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    pathlib.Path(args.build).mkdir(parents=True, exist_ok=True)

    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(run, args.build, *proof) for proof in PROOFS]
        for job in concurrent.futures.as_completed(jobs):
            name, status, depth, seconds = job.result()
            print(f"formal: {name} depth {depth}: {status} in {seconds:.0f} s", flush=True)
            if status == "PASS":
                passed += 1
            else:
                failed += 1

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
