#!/usr/bin/env python3
"""Accuracy of the fixed-point detector against the double-precision model"""

import argparse
import json
import math
import multiprocessing
import os
import re
import sys
import time

import numpy as np
import yaml

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, ROOT)

from dv import run_tests  # noqa: E402
from dv.model import chan as channel  # noqa: E402
from dv.model import detect, float_detect, float_path, run_case, sample_path  # noqa: E402

TARGET_BER = 1e-3
TARGET_GAP_DB = 0.3
MIN_BITS = 2_000_000
SNR_POINTS = (18.0, 19.0, 20.0)
SECTOR_BITS = 36864
SEED_BASE = 1000
LOCK_LOST = 0.1


def log(message):
    print(f"run_accuracy: {message}", flush=True)


def sector_case(snr, index):
    """One full sector as a top-level case, so that the simulator can replay exactly the same stimulus."""
    return dict(
        seed=SEED_BASE + 100 * int(round(10 * snr)) + index,
        channel=dict(rate=0.9375, snr_db=snr),
        sector=dict(n=SECTOR_BITS),
        sectors=[{}],
        settings=dict(itr=dict(kp_shift=5, ki_shift=4), det=dict(otf_passes=2, llr_scale=8)),
    )


def stimulus(case):
    """The samples, gate and pulse that the case builder makes for the case."""
    cfg = dict(run_case.CFG_DEFAULT)
    chan = run_case.channel_from_case(cfg, case)
    sectors = run_case.sectors_from_case(case)
    generated = channel.generate(chan, sectors, seed=case["seed"])
    idle = run_case.IDLE_LINES
    adc = np.concatenate([np.zeros((idle,) + generated["adc"].shape[1:], dtype=np.int64), generated["adc"]])
    gate = np.concatenate([np.zeros(idle, dtype=bool), generated["gate"]])
    pulse = np.concatenate([np.zeros(idle, dtype=bool), generated["pulse"]])
    settings = run_case.sector_settings(cfg, case, chan, sectors)
    return cfg, adc, gate, pulse, settings, generated["sectors"][0]["data"]


def detector_input(cfg, record):
    return dict(n=record["n"], z=np.asarray(record["z"]), erase=np.asarray(record["erase"]),
                target=np.asarray(record["target"]).reshape(cfg["TRACKS"], cfg["ISI_MEM"]),
                det=record["det"], iti=[np.asarray(x["taps"]).reshape(2, 5) for x in record["iti"]],
                iti_set=record["iti"], sync_pattern=record["sync_pattern"])


def run_sector(job):
    """Both models on one sector: bit errors per track, or None where the sector was not delivered."""
    snr, index = job
    case = sector_case(snr, index)
    cfg, adc, gate, pulse, settings, data = stimulus(case)
    result = dict(snr=snr, index=index, seed=case["seed"])
    started = time.time()
    for name, path, detector in (("fixed", sample_path.run_sample_path, detect.detect_sector),
                                 ("float", float_path.run_float_sample_path, float_detect.detect_sector)):
        records = path(cfg, adc, gate, pulse, settings)
        if len(records) != 1 or records[0]["kind"] != "ok":
            result[name] = None
            result[name + "_kind"] = records[0]["kind"] if records else "none"
            continue
        out = detector(cfg, detector_input(cfg, records[0]))
        decided = (np.asarray(out["l_out"]) > 0).astype(np.int64)
        result[name] = [int(x) for x in (decided != data).sum(axis=1)]
        result[name + "_kind"] = "ok"
    result["seconds"] = time.time() - started
    return result


def snr_at(points, ber):
    """SNR at which log10 BER crosses the target, interpolated between the two points around it."""
    points = sorted(points)
    for (s0, b0), (s1, b1) in zip(points, points[1:]):
        if b0 >= ber >= b1 and b0 > 0 and b1 > 0 and b0 != b1:
            return s0 + (math.log10(b0) - math.log10(ber)) * (s1 - s0) / (math.log10(b0) - math.log10(b1))
        if b0 >= ber >= b1 and b1 == 0:
            return None
    return None


def rtl_check(job):
    """Replay one sector in the simulator and match every LLR with the bit-exact model."""
    snr, index, build_root = job
    case = sector_case(snr, index)
    name = f"accuracy_snr{int(round(10 * snr))}_{index}"
    path = os.path.join(build_root, f"{name}.yaml")
    with open(path, "w") as handle:
        yaml.safe_dump(case, handle)
    entry = run_tests.test(name, path, seed=case["seed"])
    try:
        _, detail = run_tests.run_one(entry, build_root, False)
        with open(os.path.join(build_root, "tests", name, "summary.json")) as handle:
            errors = json.load(handle)["bit_errors"]
        with open(os.path.join(build_root, "tests", name, "sim.log")) as handle:
            text = handle.read()
    except Exception as error:  # a replay that cannot run fails
        return snr, index, False, f"could not run: {error}", None

    # Judge the replay by the message match alone, because a sector that loses lock fails the bit check
    # in the model and the RTL alike.
    ok = bool(run_tests.RESULT.search(text)) and not re.search(r"^scoreboard \d+: .*FAIL", text, re.MULTILINE)
    return snr, index, ok, detail, errors


def main():
    parser = argparse.ArgumentParser(description="Measure the SNR gap at BER 1e-3 between the two models")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "accuracy"))
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--snr", type=float, action="append", help="SNR points in dB")
    parser.add_argument("--sectors", type=int, default=-(-MIN_BITS // (3 * SECTOR_BITS)))
    parser.add_argument("--reuse", action="store_true", help="take the model results of the last run")
    parser.add_argument("--rtl-sectors", type=int, default=1, help="sectors of each point replayed in the simulator")
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)
    os.makedirs(args.build, exist_ok=True)
    points = args.snr or list(SNR_POINTS)
    bits_per_sector = 3 * SECTOR_BITS
    log(f"{len(points)} SNR points, {args.sectors} sectors of {bits_per_sector} bits each, {args.jobs} jobs")
    failed = 0
    if args.sectors * bits_per_sector < MIN_BITS:
        log(f"FAIL fewer than {MIN_BITS} bits per point")
        failed += 1

    # Run both models on every sector, or take the results of an earlier run
    started = time.time()
    jobs = [(snr, index) for snr in points for index in range(args.sectors)]
    saved = os.path.join(args.build, "sectors.json")
    results = []
    if args.reuse:
        with open(saved) as handle:
            results = [r for r in json.load(handle) if (r["snr"], r["index"]) in jobs]
        if len(results) != len(jobs):
            log(f"FAIL {saved} holds {len(results)} of the {len(jobs)} sectors")
            print("0 passed, 1 failed", flush=True)
            return 1
        log(f"model results of {len(results)} sectors taken from {saved}")
    else:
        with multiprocessing.Pool(args.jobs) as pool:
            for number, result in enumerate(pool.imap_unordered(run_sector, jobs), 1):
                results.append(result)
                log(f"[{number}/{len(jobs)}] {result['snr']} dB sector {result['index']}: "
                    f"fixed {result['fixed'] if result['fixed'] is not None else result['fixed_kind']}, "
                    f"float {result['float'] if result['float'] is not None else result['float_kind']}, "
                    f"{result['seconds']:.0f} s")
        with open(saved, "w") as handle:
            json.dump(results, handle, indent=1)
    model_seconds = time.time() - started

    # Count each point's bit error rate over its delivered sectors
    table = []
    curves = dict(fixed=[], float=[])
    for snr in points:
        row = dict(snr=snr)
        for name in ("fixed", "float"):
            done = [r for r in results if r["snr"] == snr and r[name] is not None]
            errors = sum(sum(r[name]) for r in done)
            bits = len(done) * bits_per_sector
            row[name] = dict(errors=errors, bits=bits, lost=args.sectors - len(done),
                             ber=errors / bits if bits else float("nan"))
            if bits >= MIN_BITS:
                curves[name].append((snr, row[name]["ber"]))
        table.append(row)
    log("SNR dB   fixed BER (errors/bits, lost sectors)      float BER (errors/bits, lost sectors)")
    for row in table:
        cells = [f"{row[n]['ber']:.3e} ({row[n]['errors']}/{row[n]['bits']}, {row[n]['lost']})"
                 for n in ("fixed", "float")]
        log(f"{row['snr']:6.1f}   {cells[0]:40s} {cells[1]}")

    # Count again without the tracks that lost timing lock, for information only
    log("without tracks that lost lock (over 10% of their bits wrong), not the target's measure:")
    locked = dict(fixed=[], float=[])
    for snr in points:
        cells = []
        for name in ("fixed", "float"):
            tracks = [e for r in results if r["snr"] == snr and r[name] is not None for e in r[name]
                      if e < LOCK_LOST * SECTOR_BITS]
            bits = len(tracks) * SECTOR_BITS
            ber = sum(tracks) / bits if bits else float("nan")
            if bits:
                locked[name].append((snr, ber))
            cells.append(f"{ber:.3e} ({sum(tracks)}/{bits})")
        log(f"{snr:6.1f}   {cells[0]:40s} {cells[1]}")
    crossing_locked = {name: snr_at(locked[name], TARGET_BER) for name in locked}
    if None not in crossing_locked.values():
        log(f"without those tracks the fixed model reaches BER {TARGET_BER:g} at {crossing_locked['fixed']:.2f} dB "
            f"and the float model at {crossing_locked['float']:.2f} dB, "
            f"gap {crossing_locked['fixed'] - crossing_locked['float']:.2f} dB")
    else:
        log("without those tracks a curve does not cross the target BER between the points")

    # Interpolate the gap at the target BER
    crossing = {name: snr_at(curves[name], TARGET_BER) for name in curves}
    for name, value in crossing.items():
        if value is None:
            log(f"FAIL the {name} curve does not cross BER {TARGET_BER:g} between points of at least {MIN_BITS} bits")
            failed += 1
        else:
            log(f"{name} model reaches BER {TARGET_BER:g} at {value:.2f} dB")
    if None not in crossing.values():
        gap = crossing["fixed"] - crossing["float"]
        log(f"gap {gap:.2f} dB, target at most {TARGET_GAP_DB} dB")
        if gap > TARGET_GAP_DB:
            log("FAIL the gap exceeds the target")
            failed += 1
    log(f"models took {model_seconds / 60:.1f} minutes")

    # Replay the first sectors of every point in the simulator
    # Use processes, not threads, because the case builder redirects the standard output of its process.
    passed = 0 if failed else 1
    replays = [(snr, index, args.build) for snr in points for index in range(min(args.rtl_sectors, args.sectors))]
    if not replays:
        log("the simulator replay was skipped")
    started = time.time()
    with multiprocessing.Pool(args.jobs) as pool:
        for snr, index, ok, detail, errors in pool.imap_unordered(rtl_check, replays):
            # Check that the simulator's case is the sector that the models ran
            ours = [r for r in results if r["snr"] == snr and r["index"] == index][0]
            if ok and ours["fixed"] is not None and errors != [sum(ours["fixed"])]:
                ok, detail = False, f"{detail}, but the case's model errors {errors} differ from {ours['fixed']}"
            log(f"{'PASS' if ok else 'FAIL'} simulator replay of sector {index} at {snr} dB: {detail}")
            passed += 1 if ok else 0
            failed += 0 if ok else 1
    if replays:
        log(f"{len(replays)} simulator replays took {(time.time() - started) / 60:.1f} minutes")
    print(f"{passed} passed, {failed} failed", flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
