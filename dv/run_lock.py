#!/usr/bin/env python3
"""Timing lock of both sample path models over full sectors"""

import argparse
import json
import multiprocessing
import os
import sys
import time

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, ROOT)

from dv import run_accuracy  # noqa: E402
from dv.model import float_path, sample_path  # noqa: E402

WINDOW = 1024
REACH = 6
LOCK_LOST = 0.1


def log(message):
    print(f"run_lock: {message}", flush=True)


def offsets(decided, data):
    """Bit offset of the decisions against the written data in every window, and its error rate there."""
    found = []
    for low in range(REACH, len(data) - WINDOW - REACH, WINDOW):
        rates = [float(np.mean(decided[low:low + WINDOW] != data[low + shift:low + WINDOW + shift]))
                 for shift in range(-REACH, REACH + 1)]
        best = int(np.argmin(rates))
        found.append((low, best - REACH, round(rates[best], 4)))
    return found


def run(job):
    snr, index, gains, model = job
    case = run_accuracy.sector_case(snr, index)
    case["settings"]["itr"] = dict(kp_shift=gains[0], ki_shift=gains[1])
    cfg, adc, gate, pulse, settings, data = run_accuracy.stimulus(case)
    path = sample_path.run_sample_path if model == "fixed" else float_path.run_float_sample_path
    started = time.time()
    record = path(cfg, adc, gate, pulse, settings)[0]
    result = dict(snr=snr, index=index, gains=gains, model=model, kind=record["kind"],
                  start=record.get("start"), skew=record.get("skew"))

    # Judge each track by the equalizer's slicer decisions
    if record["kind"] == "ok":
        decided = np.asarray(record["decisions"])
        result["slicer"] = [int(x) for x in (decided != data).sum(axis=1)]
        result["lost"] = {}
        for t in range(len(data)):
            if result["slicer"][t] >= LOCK_LOST * len(data[t]):
                track = offsets(decided[t], data[t])
                changes = [(low, shift) for number, (low, shift, _) in enumerate(track)
                           if number == 0 or shift != track[number - 1][1]]
                result["lost"][t] = dict(offset_changes=changes, final=track[-1])
    result["seconds"] = round(time.time() - started, 1)
    return result


def main():
    parser = argparse.ArgumentParser(description="Find the tracks that lose timing lock or bit alignment")
    parser.add_argument("--snr", type=float, action="append", required=True)
    parser.add_argument("--sectors", type=int, default=4)
    parser.add_argument("--index", type=int, action="append", help="sector indices instead of the first sectors")
    parser.add_argument("--gains", action="append", required=True, help="kp_shift,ki_shift of the timing loop")
    parser.add_argument("--model", action="append", choices=("fixed", "float"))
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "lock.json"))
    args = parser.parse_args()
    models = args.model or ["fixed", "float"]
    jobs = [(snr, index, tuple(int(x) for x in gains.split(",")), model) for gains in args.gains
            for model in models for snr in args.snr for index in (args.index or range(args.sectors))]
    log(f"{len(jobs)} sectors, {args.jobs} jobs")

    # Run the sample path of every sector
    results = []
    with multiprocessing.Pool(args.jobs) as pool:
        for number, result in enumerate(pool.imap_unordered(run, jobs), 1):
            results.append(result)
            log(f"[{number}/{len(jobs)}] gains {result['gains']} {result['model']} {result['snr']} dB "
                f"sector {result['index']}: {result['kind']}, skew {result['skew']}, "
                f"slicer errors {result.get('slicer')}, lost {result.get('lost') or 'none'}")
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    with open(args.out, "w") as handle:
        json.dump(results, handle, indent=1)

    # Sum the slicer errors over the tracks that kept lock
    groups = {}
    for r in results:
        groups.setdefault((r["gains"], r["model"], r["snr"]), []).append(r)
    for (gains, model, snr), group in sorted(groups.items()):
        kept = [e for r in group if r["kind"] == "ok" for e in r["slicer"] if e < LOCK_LOST * run_accuracy.SECTOR_BITS]
        lost = sum(len(r["lost"]) for r in group if r["kind"] == "ok")
        aborted = sum(1 for r in group if r["kind"] != "ok")
        rate = sum(kept) / (len(kept) * run_accuracy.SECTOR_BITS) if kept else float("nan")
        log(f"gains {gains} {model} {snr} dB: slicer error rate {rate:.2e} over {len(kept)} tracks, "
            f"{lost} tracks lost, {aborted} sectors not delivered")
    return 0


if __name__ == "__main__":
    sys.exit(main())
