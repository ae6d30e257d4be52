#!/usr/bin/env python3
"""Timing recovery unit test over many stimulus seeds"""

import argparse
import concurrent.futures
import itertools
import math
import os
import re
import subprocess
import sys
import time

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, ROOT)

from dv.model.float_path import FloatTimingRecovery  # noqa: E402
from dv.model.itr import TimingRecovery  # noqa: E402

RUN = re.compile(r"^ratio ([\d.]+) offset ([-\d.]+) phase\s+(\d+)/16: acquired at bit (\d+), "
                 r".*rms ([\d.]+) bit, (\d+) wrong")
RESTART = re.compile(r"^restart: acquired at bit (\d+), rms ([\d.]+) bit, (\d+) wrong", re.MULTILINE)
RESULT = re.compile(r"^(\d+) passed, (\d+) failed", re.MULTILINE)
PRESET = re.compile(r"preset ([\d.]+) of the offset")
RMS_LIMIT = 0.02
ACQ_LIMIT = 100
ACQ_THRESHOLD = 0.05
PRESET_OFF = 8
PHASES = 16
LEAD_BITS = 40
# The front end's output block of clock c holds the ADC samples of clock c - 11
FE_LATENCY = 11
NOMINAL = [16, 32, 16]
PRE_SHIFTS = {"0.50": (3, 2), "0.94": (5, 4)}


def log(message):
    print(f"run_itr_seeds: {message}", flush=True)


def gains(text):
    kp, ki = (int(value) for value in text.split(","))
    return kp, ki


def simulate(sim, seed, low, high, pre_low, pre_high, extra):
    """Every run of one seed as (ratio, kind, rms, acquired, wrong, line), and the failed checks of other kinds."""
    plusargs = [f"+stimulus_seed={seed}", f"+kp_low={low[0]}", f"+ki_low={low[1]}", f"+kp_high={high[0]}",
                f"+ki_high={high[1]}"] + extra
    if pre_low:
        plusargs += [f"+kp_pre_low={pre_low[0]}", f"+ki_pre_low={pre_low[1]}"]
    if pre_high:
        plusargs += [f"+kp_pre_high={pre_high[0]}", f"+ki_pre_high={pre_high[1]}"]
    output = subprocess.run([sim] + plusargs, capture_output=True, text=True).stdout
    runs = []
    for line in output.splitlines():
        found = RUN.match(line)
        if found:
            ratio, _, phase, acquired, rms, wrong = found.groups()
            runs.append((ratio, "upset" if phase == "0" else "plain", float(rms), int(acquired), int(wrong),
                         line))
    restart = RESTART.search(output)
    if restart:
        runs.append(("0.94", "restart", float(restart.group(2)), int(restart.group(1)), int(restart.group(3)),
                     restart.group(0)))
    counted = ("steady-state rms", "acquisition took", "wrong decision")
    others = [line for line in output.splitlines()
              if line.startswith("ERROR") and not any(text in line for text in counted)]
    if not RESULT.search(output):
        others.append("no result line")
    return runs, others


def missed_target(run):
    return run[2] >= RMS_LIMIT or run[3] > ACQ_LIMIT or run[4] > 0


def summary(runs, ratio, kind):
    chosen = sorted((r for r in runs if r[0] == ratio and r[1] == kind), key=lambda r: r[2])
    if not chosen:
        return None
    rms = [r[2] for r in chosen]
    count = len(rms)
    return (f"{kind:7s} {count:5d} runs, RMS worst {rms[-1]:.4f} p99 {rms[max(0, int(0.99 * count) - 1)]:.4f} "
            f"median {rms[count // 2]:.4f}, {sum(v >= RMS_LIMIT for v in rms)} at {RMS_LIMIT} or more, "
            f"{sum(r[3] > ACQ_LIMIT for r in chosen)} acquired after bit {ACQ_LIMIT} "
            f"(worst {max(r[3] for r in chosen)}), {sum(r[4] > 0 for r in chosen)} with wrong decisions"
            f"{preset_summary(chosen)}")


def preset_off(line):
    # Compare in hundredths, since 1 - 0.92 is just below 0.08 in floating point
    found = PRESET.search(line)
    return bool(found) and abs(round(float(found.group(1)) * 100) - 100) >= PRESET_OFF


def preset_summary(chosen):
    """Runs whose frequency preset is 8 % or more off the true offset, and how many of them are late."""
    off = [r for r in chosen if preset_off(r[5])]
    if not any(PRESET.search(r[5]) for r in chosen):
        return ""
    late = sum(r[3] > ACQ_LIMIT for r in off)

    # Compare with a Gaussian of the presets' own spread, whose values round to 8 % or more off from 7.5 % on
    errors = [float(found.group(1)) - 1.0 for r in chosen if (found := PRESET.search(r[5]))]
    sigma = (sum(e * e for e in errors) / len(errors) - (sum(errors) / len(errors)) ** 2) ** 0.5
    expected = len(errors) * math.erfc((PRESET_OFF - 0.5) / 100.0 / sigma / math.sqrt(2.0)) if sigma else 0.0
    return (f", {len(off)} with a preset 8 % or more off the offset ({late} of them acquired after bit {ACQ_LIMIT}), "
            f"preset error sd {sigma * 100:.2f} % ({expected:.0f} runs 8 % or more off for a Gaussian)")


def dumped_runs(path):
    """The front end's blocks of every dumped run, with the run's ratio, offset, phase, step, period and preset."""
    blocks = []
    with open(path) as dump:
        for line in dump:
            fields = line.split()
            if fields[0] == "fe":
                blocks.append(dict(clock=int(fields[1]), x=[int(v) for v in fields[2:6]],
                                   erase=[flag == "1" for flag in reversed(fields[6])], start=fields[7] == "1",
                                   fall=fields[8] == "1", bank=int(fields[9]), rebase=int(fields[10])))
            else:
                yield dict(ratio=fields[1], offset=float(fields[2]), phase=int(fields[3]), step=int(fields[5]),
                           period=float(fields[7]), preset=int(fields[9])), blocks
                blocks = []


def replay(run, blocks, model, shifts):
    """Phase error of every bit of one dumped run in a model, from the acquisition's bit 0, and its estimate."""
    kp, ki, kp_pre, ki_pre = shifts
    idle = dict(step=run["step"], nominal=NOMINAL, kp_shift=kp, ki_shift=ki, kp_pre_shift=kp_pre,
                ki_pre_shift=ki_pre, loop_freeze=1, acq_enable=0, source=[0])
    banks = [idle, dict(idle, loop_freeze=0, acq_enable=1)]
    timer = model()
    instants = []
    for k in range(1, len(blocks) - 1):
        block = blocks[k]
        window = [blocks[k - 1]["x"][3]] + block["x"] + blocks[k + 1]["x"][:2]
        erased = [blocks[k - 1]["erase"][3]] + block["erase"] + blocks[k + 1]["erase"][:2]
        out, _ = timer.block(block["clock"], window, erased, block["start"], block["fall"], banks[block["bank"]],
                             block["rebase"])
        instants += [(bit["instant"], bit.get("start", False)) for bit in out]
    begin = next(k for k, (_, start) in enumerate(instants) if start)
    times = np.array([instant for instant, _ in instants[begin:]]) / 65536.0 - 4.0 * FE_LATENCY
    first_centre = run["phase"] * run["period"] / PHASES - LEAD_BITS * run["period"]
    position = (times - first_centre) / run["period"]
    return position - np.round(position), timer.ahead.last


def acquired_at(error):
    outside = np.nonzero(np.abs(error) > ACQ_THRESHOLD)[0]
    return int(outside[-1]) + 1 if len(outside) else 0


def replay_late(args, seed, late, high, pre_high, extra, folder):
    """Replay the late runs without an upset of one seed in the bit-exact and the double-precision model."""
    path = os.path.join(folder, f"seed_{seed}.txt")
    plusargs = [f"+stimulus_seed={seed}", f"+kp_low={args.low[0]}", f"+ki_low={args.low[1]}",
                f"+kp_high={high[0]}", f"+ki_high={high[1]}", f"+dump_fe={path}"] + extra
    pre_low = args.pre_low or PRE_SHIFTS["0.50"]
    pre_high = pre_high or PRE_SHIFTS["0.94"]
    plusargs += [f"+kp_pre_low={pre_low[0]}", f"+ki_pre_low={pre_low[1]}", f"+kp_pre_high={pre_high[0]}",
                 f"+ki_pre_high={pre_high[1]}"]
    subprocess.run([args.sim] + plusargs, capture_output=True, text=True)
    results = []
    for run, blocks in dumped_runs(path):
        key = (run["ratio"], run["offset"], run["phase"])
        if key not in late:
            continue
        shifts = (args.low + pre_low) if run["ratio"] == "0.50" else (high + pre_high)
        true_freq = run["period"] - run["step"] / 65536.0
        fixed_error, fixed = replay(run, blocks, TimingRecovery, shifts)
        float_error, double = replay(run, blocks, FloatTimingRecovery, shifts)
        results.append(dict(seed=seed, key=key, design=(run["preset"] / 2 ** 24 / true_freq, late[key]),
                            fixed=(fixed["F"] / 2 ** 24 / true_freq, acquired_at(fixed_error), fixed["F"]),
                            double=(double["F"] / true_freq, acquired_at(float_error)), preset=run["preset"]))
    return results


def report_replays(results):
    for r in results:
        ratio, offset, phase = r["key"]
        log(f"replay seed {r['seed']} ratio {ratio} offset {offset:+.3f} phase {phase}: design preset "
            f"{r['design'][0]:.3f} acquired at bit {r['design'][1]}, bit-exact model {r['fixed'][0]:.3f} at bit "
            f"{r['fixed'][1]}, double-precision model {r['double'][0]:.3f} at bit {r['double'][1]}")
    same = sum(r["fixed"][2] == r["preset"] and r["fixed"][1] == r["design"][1] for r in results)
    late = [r for r in results if r["double"][1] > ACQ_LIMIT]
    log(f"replayed {len(results)} late runs without an upset: the bit-exact model matches the design's preset and "
        f"acquisition bit in {same}, and the double-precision model on the same front-end samples is late in "
        f"{len(late)}")
    return len(results) - same


def main():
    parser = argparse.ArgumentParser(description="RMS phase error and acquisition of unit-itr over stimulus seeds")
    parser.add_argument("--sim", required=True, help="Verilator build of the unit testbench")
    parser.add_argument("--first", type=int, default=1, help="first stimulus seed")
    parser.add_argument("--seeds", type=int, default=64, help="number of stimulus seeds, 64 runs and a restart each")
    parser.add_argument("--high", type=gains, action="append", help="kp_shift,ki_shift at 0.94 (repeatable)")
    parser.add_argument("--low", type=gains, default=(4, 4), help="kp_shift,ki_shift at 0.5")
    parser.add_argument("--pre-high", type=gains, action="append",
                        help="kp_pre_shift,ki_pre_shift at 0.94 (repeatable, the test's own if not given)")
    parser.add_argument("--pre-low", type=gains, help="kp_pre_shift,ki_pre_shift at 0.5 (the test's own if not given)")
    parser.add_argument("--period-six", action="store_true", help="send 111000 data after the preamble")
    parser.add_argument("--list", action="store_true", help="print the line of every run that misses a target")
    parser.add_argument("--replay", action="store_true",
                        help="dump the late runs without an upset next to the build and replay them in both models")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    extra = ["+period_six"] if args.period_six else []
    settings = args.high or [(5, 5)]
    seeds = range(args.first, args.first + args.seeds)
    started = time.time()
    missed = 0
    total = 0

    for high, pre_high in itertools.product(settings, args.pre_high or [None]):
        aided = "" if pre_high is None else f", aided {pre_high[0]}/{pre_high[1]} at 0.94"
        if args.pre_low:
            aided += f", aided {args.pre_low[0]}/{args.pre_low[1]} at 0.5"
        log(f"shifts {args.low[0]}/{args.low[1]} at 0.5 and {high[0]}/{high[1]} at 0.94{aided}, seeds {seeds.start} "
            f"to {seeds.stop - 1}{', 111000 data' if extra else ''}")
        runs = []
        runs_by_seed = []
        others = {}
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            jobs = {seed: pool.submit(simulate, args.sim, seed, args.low, high, args.pre_low, pre_high, extra) for seed in seeds}
            for done, seed in enumerate(seeds, 1):
                seed_runs, seed_others = jobs[seed].result()
                runs += seed_runs
                runs_by_seed += [(seed, run) for run in seed_runs]
                if args.list:
                    for run in seed_runs:
                        if missed_target(run):
                            log(f"seed {seed} missed: {run[5]}")
                for line in seed_others:
                    others.setdefault(line, []).append(seed)
                if done % 16 == 0 or done == len(seeds):
                    log(f"{done} of {len(seeds)} seeds, {time.time() - started:.0f} s")

        # Give the upset runs and the restart apart, since the upset adds to their RMS
        for ratio in ("0.50", "0.94"):
            for kind in ("plain", "upset", "restart"):
                line = summary(runs, ratio, kind)
                if line:
                    log(f"ratio {ratio} {line}")
        for line, failed in sorted(others.items()):
            log(f"other check failed with {len(failed)} seeds (first {failed[0]}): {line}")

        # Count a run as missed when it misses the RMS or acquisition target or decides a bit wrong
        total += len(runs) + len(others)
        missed += sum(missed_target(r) for r in runs) + len(others)

        # Replay the late runs without an upset, one seed at a time
        if args.replay:
            folder = os.path.join(os.path.dirname(os.path.abspath(args.sim)), "replay")
            os.makedirs(folder, exist_ok=True)
            late = {}
            for seed, run in runs_by_seed:
                if run[1] == "plain" and run[3] > ACQ_LIMIT:
                    found = RUN.match(run[5])
                    late.setdefault(seed, {})[(run[0], float(found.group(2)), int(found.group(3)))] = run[3]
            results = []
            for seed, chosen in sorted(late.items()):
                results += replay_late(args, seed, chosen, high, pre_high, extra, folder)
            missed += report_replays(results)

    print(f"{total - missed} passed, {missed} failed", flush=True)
    sys.exit(1 if missed else 0)


if __name__ == "__main__":
    main()
