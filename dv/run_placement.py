#!/usr/bin/env python3
"""Track placement over many sweeps of the rate-0.94 channel"""

import argparse
import json
import multiprocessing
import os
import sys
import time

import numpy as np
import yaml

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, ROOT)

from dv import run_accuracy  # noqa: E402
from dv.model import chan as channel  # noqa: E402
from dv.model import itr, run_case, sample_path  # noqa: E402

CASES = os.path.join(ROOT, "dv", "tests", "cases")
SWEEPS = ("acq_094_sweep_low_plus.yaml", "acq_094_sweep_low_minus.yaml")
SEED_BASE = 5000
LOCK_LOST = 0.1


class RecordedTiming(itr.TimingRecovery):
    """Timing recovery that keeps every estimate of its look-ahead with the clock in which it was made."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.estimates = []

    def block(self, block, *args, **kwargs):
        out = super().block(block, *args, **kwargs)
        last = self.ahead.last
        if last is not None and (not self.estimates or self.estimates[-1][1] is not last):
            self.estimates.append((block, last))
        return out


def log(message):
    print(f"run_placement: {message}", flush=True)


def sweep_case(snr, sweep, seed):
    """A sixteen-phase sweep case at another SNR and seed."""
    with open(os.path.join(CASES, sweep)) as handle:
        case = yaml.safe_load(handle)
    case["seed"] = seed
    case["channel"] = dict(case["channel"], snr_db=snr)
    return case


def shifted(decided, data):
    """The shift of up to three bits at which a track has the fewest wrong bits, 0 on a tie with 0."""
    n = len(data)
    counts = {}
    for shift in range(-run_accuracy.MAX_SHIFT, run_accuracy.MAX_SHIFT + 1):
        first, last = max(0, -shift), min(n, n - shift)
        counts[shift] = int((decided[first:last] != data[first + shift:last + shift]).sum())
    best = min(counts, key=lambda shift: (counts[shift], shift != 0))
    return best, counts[0], counts[best]


def known_skews(case):
    """The head's skews in whole bits, net of reader 0, as firmware would load them after reset."""
    skew = case["channel"]["skew"]
    return [int(round(value - skew[0])) for value in skew]


def run(job):
    snr, sweep, seed, load = job
    case = sweep_case(snr, sweep, seed)
    cfg = dict(run_case.CFG_DEFAULT)
    chan = run_case.channel_from_case(cfg, case)
    sectors = run_case.sectors_from_case(case)
    generated = channel.generate(chan, sectors, seed=seed)
    idle = run_case.IDLE_LINES
    adc = np.concatenate([np.zeros((idle,) + generated["adc"].shape[1:], dtype=np.int64), generated["adc"]])
    gate = np.concatenate([np.zeros(idle, dtype=bool), generated["gate"]])
    pulse = np.concatenate([np.zeros(idle, dtype=bool), generated["pulse"]])
    settings = run_case.sector_settings(cfg, case, chan, sectors)
    started = time.time()

    # Load the known skews halfway through the idle time before the first sector
    loads = {idle // 2: known_skews(case)} if load else None
    timers = []

    def timing():
        timers.append(RecordedTiming())
        return timers[-1]

    units = dict(sample_path.FIXED_UNITS, timing=timing)
    records = sample_path.run_sample_path(cfg, adc, gate, pulse, settings, skew_loads=loads, units=units)

    # Judge every track by the equalizer's slicer decisions
    result = dict(snr=snr, offset=case["channel"]["offset"], seed=seed, load=loads is not None, sectors=[])
    pulses = [record["pulse_clock"] for record in records] + [None]
    for index, (record, truth) in enumerate(zip(records, generated["sectors"])):
        entry = dict(index=index, kind=record["kind"], missing=record["missing"], skew_fix=record["skew_fix"],
                     skew=record["skew"], off=[], drift=[], preset=[])

        # Keep each reader's drift and frequency preset from the acquisition of this sector
        for timer in timers:
            made = [estimate for block, estimate in timer.estimates
                    if block >= pulses[index] and (pulses[index + 1] is None or block < pulses[index + 1])]
            entry["drift"].append(made[0]["dm"] if made else None)
            entry["preset"].append(made[0]["F"] if made else None)
        if record["kind"] == "ok":
            decided = np.asarray(record["decisions"])
            for t in range(cfg["TRACKS"]):
                shift, at_zero, at_best = shifted(decided[t], np.asarray(truth["data"][t]))
                if shift or at_zero >= LOCK_LOST * len(truth["data"][t]):
                    lost = at_best >= LOCK_LOST * len(truth["data"][t])
                    entry["off"].append(dict(track=t, shift=shift, errors=at_zero, shifted_errors=at_best,
                                             lost=lost))
        result["sectors"].append(entry)
    result["seconds"] = round(time.time() - started, 1)
    return result


def main():
    parser = argparse.ArgumentParser(description="Count the tracks placed off their written bits in rate-0.94 sweeps")
    parser.add_argument("--snr", type=float, action="append", required=True)
    parser.add_argument("--sweeps", type=int, default=16, help="sweeps of sixteen phases per offset")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--load", action="store_true", help="load the head's known skews before the first sector")
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "placement.json"))
    args = parser.parse_args()
    jobs = [(snr, sweep, SEED_BASE + 2 * k + number, args.load) for snr in args.snr
            for number, sweep in enumerate(SWEEPS) for k in range(args.sweeps)]
    log(f"{len(jobs)} sweeps of 16 sectors, {args.jobs} jobs, "
        f"{'known skews loaded' if args.load else 'no skews loaded'} after reset")

    # Run every sweep and report each track off its bits
    results = []
    with multiprocessing.Pool(args.jobs) as pool:
        for number, result in enumerate(pool.imap_unordered(run, jobs), 1):
            results.append(result)
            lost = sum(1 for s in result["sectors"] if s["kind"] != "ok")
            off = [s for s in result["sectors"] if s["off"]]
            log(f"[{number}/{len(jobs)}] {result['snr']} dB offset {result['offset']:+.3f} seed {result['seed']}: "
                f"{lost} sectors not delivered, {len(off)} with a track off or lost, {result['seconds']} s")
            for s in off:
                log(f"  sector {s['index']}: missing {s['missing']}, skew_fix {s['skew_fix']}, skew {s['skew']}, "
                    f"drift {s['drift']}, preset {s['preset']}, off {s['off']}")
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    with open(args.out, "w") as handle:
        json.dump(results, handle, indent=1)

    # Count per SNR, telling a track placed off its bits from one that lost lock
    for snr in args.snr:
        group = [r for r in results if r["snr"] == snr]
        sectors = [s for r in group for s in r["sectors"]]
        placed = [(s, o) for s in sectors for o in s["off"] if not o["lost"]]
        lost = [(s, o) for s in sectors for o in s["off"] if o["lost"]]
        missing = [(s, o) for s, o in placed if s["missing"][o["track"]]]
        log(f"{snr} dB: {len(sectors)} sectors, {sum(1 for s in sectors if s['kind'] != 'ok')} not delivered, "
            f"{sum(1 for s in sectors if any(s['missing']))} with a missing reader, {len(placed)} tracks placed "
            f"off ({len(missing)} of a missing reader, {sum(1 for _, o in placed if abs(o['shift']) == 1)} "
            f"one bit off), {len(lost)} tracks without lock")

        # Tell the drifts that wrapped past half a bit from the rest, by the sign that the offset gives
        for offset in sorted({r["offset"] for r in group}):
            sign = 1 if offset > 0 else -1
            drifts = [(s, reader, value) for r in group if r["offset"] == offset for s in r["sectors"]
                      for reader, value in enumerate(s["drift"]) if value is not None]
            kept = np.array([sign * value for _, _, value in drifts if sign * value > 0])
            wrapped = [(s, reader) for s, reader, value in drifts if sign * value < 0]
            on_lost = sum(1 for s, reader in wrapped for o in s["off"] if o["lost"] and o["track"] == reader)
            over = int(np.sum(kept > itr.DRIFT_LIMIT))
            log(f"{snr} dB offset {offset:+.3f}: {len(drifts)} estimates, drift {sign * kept.mean():+.1f}/1024 bit "
                f"with a standard deviation of {kept.std():.1f}, largest {sign * kept.max():+d}, "
                f"{len(wrapped)} wrapped past half a bit ({on_lost} on a track without lock), "
                f"{over} more beyond the drift limit of {itr.DRIFT_LIMIT} without a wrap")
    return 0


if __name__ == "__main__":
    sys.exit(main())
