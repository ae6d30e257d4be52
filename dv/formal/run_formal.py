#!/usr/bin/env python3
"""Run the handoff proofs and the harness simulation, and fail on any failed or undecided result."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shlex
import signal
import subprocess
import sys
import time

# Proof file, task, and the depth that a bounded pass must exceed to count, longest first
PROOFS = [
    ("dv/formal/sol_handoff_sched.sby", "order", 0),
    ("dv/formal/sol_handoff_sched.sby", "watch_after", 0),
    ("dv/formal/sol_handoff_sched.sby", "watch_slots", 0),
    ("dv/formal/sol_handoff_sched.sby", "watch_queue", 0),
    ("dv/formal/sol_handoff_sched.sby", "watch_gap", 0),
    ("dv/formal/sol_handoff_sched.sby", "watch_entry_order", 0),
    ("dv/formal/sol_handoff_sched.sby", "watch_full", 0),
    ("dv/formal/sol_handoff_sched.sby", "progress", 40),
    ("dv/formal/sol_handoff_sched.sby", "step_one_apart", 0),
    ("dv/formal/sol_handoff_sched.sby", "bound", 0),
    ("dv/formal/sol_handoff_sched.sby", "step_ring_span", 0),
    ("dv/formal/sol_handoff_sched.sby", "owner", 0),
    ("dv/formal/sol_handoff_sbuf.sby", "owner", 0),
    ("dv/formal/sol_handoff_sched.sby", "step_props", 0),
    ("dv/formal/sol_handoff_sched.sby", "watch_single", 0),
    ("dv/formal/sol_handoff_sched.sby", "watch_base", 0),
    ("dv/formal/sol_handoff_sched.sby", "watch_none", 0),
    ("dv/formal/sol_handoff_sched.sby", "watch_some", 0),
    ("dv/formal/sol_handoff_sched.sby", "watch_window", 0),
    ("dv/formal/sol_handoff_sched.sby", "watch_props", 0),
    ("dv/formal/sol_handoff_sched.sby", "step_chain", 0),
    ("dv/formal/sol_handoff_sched.sby", "step_issued", 0),
    ("dv/formal/sol_handoff_sched.sby", "reach", 0),
    ("dv/formal/sol_handoff_sched.sby", "watch_reach", 0),
    ("dv/formal/sol_handoff_sched.sby", "step_rounds", 0),
    ("dv/formal/sol_handoff_sched.sby", "step_young", 0),
    ("dv/formal/sol_handoff_sched.sby", "step_acq", 0),
    ("dv/formal/sol_handoff_sched.sby", "step_tracked", 0),
    ("dv/formal/sol_handoff_sched.sby", "step_backlog", 0),
    ("dv/formal/sol_handoff_sched.sby", "step_one_ptr", 0),
]

# A proof that runs longer than this counts as failed
PROOF_TIMEOUT = 1800

BUILD_DEFINES = ["SOL_TRACKS=1", "SOL_WINDOWS=2", "SOL_MAX_SECTOR_BITS=256"]
SIM_SEEDS = [1, 2, 3]


def options_of(sby_file, task):
    """Return the mode and depth that the sby file gives the task."""
    mode, depth = "", 0
    for line in pathlib.Path(sby_file).read_text().splitlines():
        match = re.match(r"(?:(\w+):\s*)?(mode|depth)\s+(\w+)", line.strip())
        if match and match.group(1) in (None, task):
            if match.group(2) == "mode":
                mode = match.group(3)
            else:
                depth = int(match.group(3))
    return mode, depth


def run_proof(build, sby_file, task, bound):
    name = f"{pathlib.Path(sby_file).stem}_{task}"
    workdir = pathlib.Path(build) / name
    start = time.time()
    # Run sby in its own process group, so that a time-out also stops its solvers
    process = subprocess.Popen(["sby", "-f", "-d", str(workdir), sby_file, task],
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               start_new_session=True)
    try:
        output, _ = process.communicate(timeout=PROOF_TIMEOUT)
        status = "ERROR"
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGTERM)
        output, _ = process.communicate()
        output += f"\nstopped after {PROOF_TIMEOUT} s\n"
        status = "TIMEOUT"
    seconds = time.time() - start
    (pathlib.Path(build) / f"{name}.log").write_text(output)
    for line in output.splitlines():
        match = re.search(r"DONE \((\w+)", line)
        if match and status != "TIMEOUT":
            status = match.group(1)
    mode, depth = options_of(sby_file, task)
    if status == "PASS" and mode == "bmc" and depth <= bound:
        status = "UNDECIDED"
    scope = "unbounded" if mode == "prove" else f"depth {depth}"
    return f"{name} ({mode}, {scope})", status, seconds


def make_variable(name, default):
    """Take a tool command from the environment, else from the make include."""
    if name in os.environ:
        return shlex.split(os.environ[name])
    include = pathlib.Path("tools/tools.mk")
    if include.exists():
        for line in include.read_text().splitlines():
            match = re.match(rf"{name}\s*:?=\s*(.+)", line)
            if match:
                return shlex.split(match.group(1))
    return shlex.split(default) if default else []


def sources(file_list):
    """Return the files of a file list, with the lists that it names expanded in place."""
    files = []
    for line in pathlib.Path(file_list).read_text().split("\n"):
        words = line.split()
        if words[:1] == ["-f"]:
            files += sources(words[1])
        elif words:
            files.append(words[0])
    return files


def run_simulation(build):
    """Run the harness with random stimulus in the simulator and in Verilator."""
    build = pathlib.Path(build) / "sim"
    build.mkdir(parents=True, exist_ok=True)
    file_list = sources("dv/formal/sol_handoff_sim.f")
    results = []

    simulator = make_variable("SIM", "")
    sim_flags = make_variable("SIM_FLAGS", "")
    if not simulator:
        results.append(("simulator", "ERROR", 0.0))
    for seed in SIM_SEEDS if simulator else []:
        start = time.time()
        command = simulator + sim_flags + file_list + ["--top", "sol_handoff_sim", "--seed", str(seed)]
        command += [f"+define+{define}" for define in BUILD_DEFINES]
        result = subprocess.run(command, capture_output=True, text=True)
        (build / f"sim_{seed}.log").write_text(result.stdout + result.stderr)
        passed = result.returncode == 0 and re.search(r"^\d+ passed, 0 failed", result.stdout, re.M)
        results.append((f"simulator seed {seed}", "PASS" if passed else "FAIL", time.time() - start))

    verilator = make_variable("VERILATOR", "verilator")
    start = time.time()
    command = verilator + ["--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                           "--top-module", "sol_handoff_sim", "-Mdir", str(build / "verilator"),
                           "-o", "sim", "-j", "2"] + file_list
    command += [f"-D{define}" for define in BUILD_DEFINES]
    result = subprocess.run(command, capture_output=True, text=True)
    (build / "verilator_build.log").write_text(result.stdout + result.stderr)
    if result.returncode != 0:
        results.append(("verilator build", "FAIL", time.time() - start))
        return results
    for seed in SIM_SEEDS:
        start = time.time()
        result = subprocess.run([str(build / "verilator" / "sim"), f"+verilator+seed+{seed}"],
                                capture_output=True, text=True)
        (build / f"verilator_{seed}.log").write_text(result.stdout + result.stderr)
        passed = result.returncode == 0 and re.search(r"^\d+ passed, 0 failed", result.stdout, re.M)
        results.append((f"verilator seed {seed}", "PASS" if passed else "FAIL", time.time() - start))
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--sim", action="store_true", help="run the harness in simulation only")
    parser.add_argument("--task", action="append", help="run only this proof, e.g. sched_order")
    args = parser.parse_args()
    pathlib.Path(args.build).mkdir(parents=True, exist_ok=True)

    passed = failed = 0

    def report(name, status, seconds):
        nonlocal passed, failed
        print(f"formal: {name}: {status} in {seconds:.0f} s", flush=True)
        if status == "PASS":
            passed += 1
        else:
            failed += 1

    if args.sim:
        for result in run_simulation(args.build):
            report(*result)
    else:
        proofs = PROOFS
        if args.task:
            proofs = [proof for proof in PROOFS
                      if f"{pathlib.Path(proof[0]).stem.replace('sol_handoff_', '')}_{proof[1]}"
                      in args.task]
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            jobs = [pool.submit(run_proof, args.build, *proof) for proof in proofs]
            for job in concurrent.futures.as_completed(jobs):
                report(*job.result())

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
