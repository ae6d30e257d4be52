#!/usr/bin/env python3
"""Sample path stages swapped between the bit-exact and double-precision models"""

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
from dv.model import detect, eq2d, fe, float_detect, float_path, itr, sample_path  # noqa: E402

STAGES = ("front_end", "timing", "equalizer", "detector")
LOCK_LOST = 0.1


def log(message):
    print(f"run_stages: {message}", flush=True)


def to_sample(value, width=8):
    value = int(np.floor(float(value) + 0.5))
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, value))


# Round the input of every fixed-point unit that follows a double-precision one

class FixedFrontEnd(fe.FrontEnd):
    def idle(self, settings, gain_sums, base_sums):
        return super().idle(settings, to_sample(gain_sums, 40), to_sample(base_sums, 40))

    def block(self, samples, start, settings, gain_sums, base_sums):
        return super().block(samples, start, settings, to_sample(gain_sums, 40), to_sample(base_sums, 40))


class FixedTiming(itr.TimingRecovery):
    def block(self, block, window, erase_window, start, fall, settings, rebase=0):
        return super().block(block, [to_sample(v) for v in window], erase_window, start, fall, settings,
                             to_sample(rebase, fe.REBASE_W))


class FixedEqualizer(eq2d.Equalizer):
    def sector(self, y, erase, n_bits, bank, settings, words_seen=None):
        y = np.clip(np.floor(np.asarray(y, dtype=float) + 0.5), -128, 127).astype(np.int64)
        return super().sector(y, erase, n_bits, bank, settings, words_seen)


def exact_interpolate(x, mu):
    return to_sample(float_path.lagrange([float(v) for v in x], mu / 256.0))


FIXED_INTERPOLATE = itr.interpolate
CHOICES = dict(
    front_end=dict(fixed=FixedFrontEnd, float=float_path.FloatFrontEnd),
    timing=dict(fixed=FixedTiming, lagrange=FixedTiming, float=float_path.FloatTimingRecovery),
    equalizer=dict(fixed=FixedEqualizer, float=float_path.FloatEqualizer),
    detector=dict(fixed=None, float=None),
)


def bit_offset(decided, data, window=1024, reach=6):
    """Bit offset of a lost track's decisions over its second half, and the first window already at it."""
    def best(low, high):
        rates = [np.mean(decided[low:high] != data[low + shift:high + shift]) for shift in range(-reach, reach + 1)]
        return int(np.argmin(rates)) - reach, float(min(rates))

    half = len(data) // 2
    offset, rate = best(half, len(data) - reach)
    first = next((low for low in range(reach, len(data) - window - reach, window)
                  if best(low, low + window)[0] == offset), None)
    return dict(offset=offset, rate=round(rate, 4), from_bit=first)


def run(job):
    snr, index, stages, gains = job
    chosen = dict(zip(STAGES, stages.split("-")))

    # Pick the interpolator of the fixed-point loop
    itr.interpolate = exact_interpolate if chosen["timing"] == "lagrange" else FIXED_INTERPOLATE

    case = run_accuracy.sector_case(snr, index)
    if gains:
        case["settings"]["itr"] = dict(kp_shift=gains[0], ki_shift=gains[1])
    cfg, adc, gate, pulse, settings, data = run_accuracy.stimulus(case)
    started = time.time()

    units = dict(dtype=np.float64, front_end=CHOICES["front_end"][chosen["front_end"]],
                 timing=CHOICES["timing"][chosen["timing"]], equalizer=CHOICES["equalizer"][chosen["equalizer"]])
    records = sample_path.run_sample_path(cfg, adc, gate, pulse, settings, units=units)

    # Measure the second sector, after the uncounted lead-in on the same track
    result = dict(snr=snr, index=index, stages=stages, gains=gains,
                  kind=records[-1]["kind"] if len(records) == 2 else "none")
    if result["kind"] != "ok":
        return result

    # Detect with either model, rounding float samples into the fixed-point detector, and carry the lead-in's
    # canceller taps into the measured sector as the accuracy run does
    def detected(record, running):
        if chosen["detector"] == "fixed":
            record = dict(record, z=np.clip(np.floor(np.asarray(record["z"]) + 0.5), -128, 127).astype(np.int64),
                          target=np.round(np.asarray(record["target"])).astype(np.int64))
            return detect.detect_sector(cfg, run_accuracy.detector_input(cfg, record), running=running)
        return float_detect.detect_sector(cfg, run_accuracy.detector_input(cfg, record), running=running)

    running = detected(records[0], None)["running"] if records[0]["kind"] == "ok" else None
    record = records[-1]
    out = detected(record, running)
    decided = (np.asarray(out["l_out"]) > 0).astype(np.int64)
    result["errors"] = [int(x) for x in (decided != data).sum(axis=1)]
    result["offsets"] = [bit_offset(decided[t], data[t]) if result["errors"][t] >= LOCK_LOST * len(data[t]) else None
                         for t in range(len(data))]
    result["target"] = np.asarray(record["target"]).tolist()
    result["seconds"] = round(time.time() - started, 1)
    return result


def summary(results):
    """Bit error rate of every stage choice and SNR over the tracks that kept lock."""
    rows = {}
    for r in results:
        rows.setdefault((r["stages"], r["snr"]), []).append(r)
    lines = []
    for (stages, snr), group in sorted(rows.items()):
        tracks = [e for r in group if r["kind"] == "ok" for e in r["errors"]]
        kept = [e for e in tracks if e < LOCK_LOST * run_accuracy.SECTOR_BITS]
        bits = len(kept) * run_accuracy.SECTOR_BITS
        ber = sum(kept) / bits if bits else float("nan")
        lost = sum(1 for r in group if r["kind"] != "ok")
        lines.append(f"{stages:30s} {snr:5.1f} dB  BER {ber:.2e} ({sum(kept)}/{bits})  "
                     f"lost tracks {len(tracks) - len(kept)}  lost sectors {lost}")
    return lines


def main():
    parser = argparse.ArgumentParser(description="Swap sample path stages between the two models")
    parser.add_argument("--snr", type=float, action="append", required=True)
    parser.add_argument("--sectors", type=int, default=4)
    parser.add_argument("--first", type=int, default=0, help="index of the first sector")
    parser.add_argument("--stages", action="append", required=True,
                        help="front end, timing, equalizer and detector joined by '-', each fixed or float "
                             "(timing also lagrange), for example fixed-fixed-float-fixed")
    parser.add_argument("--gains", help="kp_shift,ki_shift of the timing loop instead of the accuracy run's")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "stages.json"))
    args = parser.parse_args()
    gains = tuple(int(x) for x in args.gains.split(",")) if args.gains else None
    jobs = [(snr, index, stages, gains) for stages in args.stages for snr in args.snr
            for index in range(args.first, args.first + args.sectors)]
    log(f"{len(jobs)} sectors, {args.jobs} jobs")

    # Run every sector with every stage choice
    results = []
    with multiprocessing.Pool(args.jobs) as pool:
        for number, result in enumerate(pool.imap_unordered(run, jobs), 1):
            results.append(result)
            lost = [(t, o) for t, o in enumerate(result.get("offsets", [])) if o]
            log(f"[{number}/{len(jobs)}] {result['stages']} {result['snr']} dB sector {result['index']}: "
                f"{result.get('errors', result['kind'])}" + (f", lost {lost}" if lost else ""))
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    with open(args.out, "w") as handle:
        json.dump(results, handle, indent=1)

    # Report the tracks that kept lock
    for line in summary(results):
        log(line)
    return 0


if __name__ == "__main__":
    sys.exit(main())
