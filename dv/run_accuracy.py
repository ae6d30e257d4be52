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
SNR_POINTS = (19.0, 20.0, 21.0)
SECTOR_BITS = 36864
SEED_BASE = 1000
LOCK_LOST = 0.1
JITTER = 0.05
MAX_SKEW = 64
MAX_OFFSET = 0.005
MAX_SHIFT = 3
LEAD_IN_BITS = 2048
LEAD_IN_GAP = 2000


def log(message):
    print(f"run_accuracy: {message}", flush=True)


def sector_case(snr, index):
    """One full sector as a top-level case, so that the simulator can replay exactly the same stimulus.

    Every sector draws its own reader skews over the whole deskew range, rate offset within the timing
    target's range and write phase, and the transitions carry position jitter. A short sector on the same
    track comes first and is not counted, so that the measured sector finds valid stored skews, as it
    does in a drive that reads a track's sectors in a row.
    """
    seed = SEED_BASE + 100 * int(round(10 * snr)) + index
    rng = np.random.default_rng(seed)
    skew = [int(x) for x in rng.integers(0, MAX_SKEW + 1, size=3)]
    offset = round(float(rng.uniform(-MAX_OFFSET, MAX_OFFSET)), 5)
    phase = round(float(rng.uniform(0.0, 1.0)), 3)
    return dict(
        seed=seed,
        channel=dict(rate=0.9375, offset=offset, phase=phase, snr_db=snr, jitter=JITTER, skew=skew),
        sector=dict(n=SECTOR_BITS),
        sectors=[dict(n=LEAD_IN_BITS, gap=LEAD_IN_GAP), {}],
        settings=dict(det=dict(otf_passes=2, llr_scale=8)),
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
    return cfg, adc, gate, pulse, settings, generated["sectors"][-1]["data"]


def detector_input(cfg, record):
    return dict(n=record["n"], z=np.asarray(record["z"]), erase=np.asarray(record["erase"]),
                target=np.asarray(record["target"]).reshape(cfg["TRACKS"], cfg["ISI_MEM"]),
                det=record["det"], iti=[np.asarray(x["taps"]).reshape(2, 5) for x in record["iti"]],
                iti_set=record["iti"], sync_pattern=record["sync_pattern"])


def run_sector(job):
    """Both models on one measured sector: bit errors per track, or None where it was not delivered."""
    snr, index = job
    case = sector_case(snr, index)
    cfg, adc, gate, pulse, settings, data = stimulus(case)
    result = dict(snr=snr, index=index, seed=case["seed"])
    started = time.time()
    for name, path, detector in (("fixed", sample_path.run_sample_path, detect.detect_sector),
                                 ("float", float_path.run_float_sample_path, float_detect.detect_sector)):
        records = path(cfg, adc, gate, pulse, settings)
        result[name + "_lead_in"] = records[0]["kind"] if records else "none"
        if len(records) != 2 or records[-1]["kind"] != "ok":
            result[name] = None
            result[name + "_kind"] = records[-1]["kind"] if len(records) == 2 else "none"
            continue

        # Detect the lead-in first, because its canceller taps carry over into the measured sector
        running = None
        if records[0]["kind"] == "ok":
            running = detector(cfg, detector_input(cfg, records[0]))["running"]
        out = detector(cfg, detector_input(cfg, records[-1]), running=running)
        decided = (np.asarray(out["l_out"]) > 0).astype(np.int64)
        result[name] = [int(x) for x in (decided != data).sum(axis=1)]
        result[name + "_kind"] = "ok"
        result[name + "_misaligned"] = [t for t in range(len(data)) if not aligned(decided[t], data[t])]
    result["seconds"] = time.time() - started
    return result


def aligned(decided, data):
    """Whether a track has fewer wrong bits at its own position than moved by up to three bits."""
    n = len(data)
    counts = {}
    for shift in range(-MAX_SHIFT, MAX_SHIFT + 1):
        first, last = max(0, -shift), min(n, n - shift)
        counts[shift] = int((decided[first:last] != data[first + shift:last + shift]).sum())
    return all(counts[0] < value for shift, value in counts.items() if shift)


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


def case_errors(job):
    """Bit errors per sector and track of the double-precision chain on one seed of a case, at an SNR
    moved by delta, with None for a sector that was not delivered."""
    case_path, build, seed, delta = job
    with open(case_path) as handle:
        case = yaml.safe_load(handle) or {}
    cfg = dict(run_case.CFG_DEFAULT)
    cfg.update(case.get("build", {}))
    cfg.update(build)
    chan = run_case.channel_from_case(cfg, case)
    chan.snr_db = chan.snr_db + delta
    sectors = run_case.sectors_from_case(case, cfg["TRACKS"])

    # Keep every mark in place, because the limit is that of a correct alignment
    for sector in sectors:
        sector.mark_shift = None
    generated = channel.generate(chan, sectors, seed=seed)
    settings = run_case.sector_settings(cfg, case, chan, sectors)
    pulsed = [truth for truth in generated["sectors"] if truth["pulse_clock"] is not None]
    records = float_path.run_float_sample_path(cfg, generated["adc"], generated["gate"], generated["pulse"],
                                               settings)
    counts = []
    running = None
    for index, truth in enumerate(pulsed):
        record = records[index] if index < len(records) else None
        if record is None or record["kind"] != "ok":
            counts.append(None)
            continue
        out = float_detect.detect_sector(cfg, detector_input(cfg, record), running=running)
        running = out["running"]
        decided = (np.asarray(out["l_out"]) > 0).astype(np.int64)
        counts.append([int(x) for x in (decided != np.asarray(truth["data"])).sum(axis=1)])
    return seed, [truth["n"] for truth in pulsed], counts


def derive_limit(case_path, build, seeds, jobs):
    """Bit-error limit of a case from the double-precision chain 0.3 dB below the case's SNR.

    The chain runs the case's channel on other seeds. Tracks that lose lock (over 10% of their bits
    wrong) and lost sectors are reported and left out, the worst track's BER over the rest gives the mean
    count over the case's bits, and the limit is that mean plus three standard deviations of a Poisson
    count.
    """
    jobs_list = [(case_path, build, SEED_BASE + seed, -TARGET_GAP_DB) for seed in range(seeds)]
    with multiprocessing.Pool(jobs) as pool:
        results = pool.map(case_errors, jobs_list)
    tracks = len(next(c for _, _, counts in results for c in counts if c is not None))
    errors = np.zeros(tracks, dtype=np.int64)
    bits = np.zeros(tracks, dtype=np.int64)
    case_bits = sum(results[0][1])
    for seed, lengths, counts in results:
        for index, (n, count) in enumerate(zip(lengths, counts)):
            if count is None:
                log(f"seed {seed} sector {index}: not delivered")
                continue
            for t, value in enumerate(count):
                if value > LOCK_LOST * n:
                    log(f"seed {seed} sector {index} track {t}: {value} of {n} bits wrong, left out as lost lock")
                    continue
                errors[t] += value
                bits[t] += n
    if not bits.all():
        log(f"FAIL {os.path.basename(case_path)}: a track keeps lock in no sector, so no limit can be derived")
        return None
    ber = max(e / b for e, b in zip(errors, bits))
    mean = ber * case_bits
    limit = int(math.ceil(mean + 3.0 * math.sqrt(mean)))
    log(f"{os.path.basename(case_path)}: double-precision chain {TARGET_GAP_DB} dB below the case's SNR over "
        f"{seeds} seeds, errors per track {[int(x) for x in errors]} in {[int(x) for x in bits]} bits")
    log(f"worst track BER {ber:.3e}, mean {mean:.1f} over the case's {case_bits} bits per track, limit {limit}")
    return limit


def ideal_layout_errors(readers, tracks, snr, seed, n=2048, mem=4, target=(1.5, 0.75), passes=1):
    """Bit errors per track of one layout at ideal timing.

    The samples are taken at the bit centres, and a least-squares 10-tap FIR over every reader, trained on
    the first sector, equalizes each track toward the monic target for the double-precision detector, which
    decodes the second sector in up to the given number of passes, with the canceller adapting from zero
    taps at its reset step.
    """
    chan = channel.Channel(readers=readers, tracks=tracks, rate=1.0, phase=0.0, snr_db=snr)
    generated = channel.generate(chan, [channel.Sector(n=n), channel.Sector(n=n)], seed=seed, keep_analog=True)
    samples = generated["analog_noisy"]
    symbols = 2.0 * generated["track_bits"][1:1 + tracks] - 1.0
    coefs = np.zeros(mem)
    coefs[:len(target)] = target
    cfg = sample_path.make_cfg(readers=readers, tracks=tracks, isi_mem=mem)
    settings = sample_path.default_settings(cfg)
    taps = []
    for index, truth in enumerate(generated["sectors"]):
        where = truth["data_start"] + np.arange(n)
        columns = np.stack([samples[r, where + k] for r in range(readers) for k in range(-4, 6)], axis=1)
        z = np.zeros((tracks, n))
        for t in range(tracks):
            if index == 0:
                wanted = 32.0 * (symbols[t, where] + sum(coefs[i] * symbols[t, where - 1 - i] for i in range(mem)))
                taps.append(np.linalg.lstsq(columns, wanted, rcond=None)[0])
            z[t] = columns @ taps[t]
        if index == 0:
            continue
        sector = dict(n=n, z=z, erase=np.zeros((tracks, n), dtype=np.int64),
                      target=np.tile(np.round(32 * coefs).astype(np.int64), (tracks, 1)),
                      det=dict(settings["det"], sector_bits=n, llr_scale=8, otf_passes=passes),
                      iti=[entry["taps"] for entry in settings["iti"]], iti_set=settings["iti"],
                      sync_pattern=channel.DEFAULT_SYNC)
        out = float_detect.detect_sector(cfg, sector)
        return ((np.asarray(out["l_out"]) > 0).astype(np.int64) != truth["data"]).sum(axis=1)


def layout_check(snr, sectors, passes=1):
    """Whether every layout decodes each track without error at ideal timing."""
    failed = 0
    for readers, tracks in sorted(channel.READER_LAYOUTS, key=lambda key: (key[1], key[0])):
        counts = np.array([ideal_layout_errors(readers, tracks, snr, SEED_BASE + seed, passes=passes)
                           for seed in range(sectors)])
        ok = not counts.any()

        # Compare the carried tracks and timing sources with the register defaults of the model
        chan = channel.Channel(readers=readers, tracks=tracks)
        carried = channel.carried_tracks(chan)
        masks = [sum(1 << r for r in range(readers) if t in carried[r]) for t in range(tracks)]
        defaults = [sample_path.track_readers(readers, tracks, t) for t in range(tracks)]
        sources = [r if source is None else source for r, source in enumerate(channel.reader_layout(readers, tracks)["sources"])]
        model_sources = [sample_path.reader_source(readers, tracks, r) for r in range(readers)]
        if masks != defaults or sources != model_sources:
            log(f"FAIL {readers} readers over {tracks} tracks: carried reader masks {masks} and sources {sources}, "
                f"register defaults {defaults} and {model_sources}")
            ok = False
        failed += 0 if ok else 1
        log(f"{'PASS' if ok else 'FAIL'} {readers} readers over {tracks} tracks at {snr:g} dB: bit errors per track "
            f"{[int(x) for x in counts.sum(axis=0)]} in {sectors * 2048} bits, worst sector {[int(x) for x in counts.max(axis=0)]}, "
            f"up to {passes} pass{'es' if passes > 1 else ''}")

        # Repeat a failing layout without noise, to tell a structural loss from a noise one
        if not ok:
            quiet = np.array([ideal_layout_errors(readers, tracks, None, SEED_BASE + seed, passes=passes)
                              for seed in range(sectors)])
            log(f"     without noise: bit errors per track {[int(x) for x in quiet.sum(axis=0)]} in {sectors * 2048} bits")
    print(f"{len(channel.READER_LAYOUTS) - failed} passed, {failed} failed", flush=True)
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description="Measure the SNR gap at BER 1e-3 between the two models")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "accuracy"))
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--snr", type=float, action="append", help="SNR points in dB")
    parser.add_argument("--sectors", type=int, default=-(-MIN_BITS // (3 * SECTOR_BITS)))
    parser.add_argument("--reuse", action="store_true", help="take the model results of the last run")
    parser.add_argument("--rtl-sectors", type=int, default=1, help="sectors of each point replayed in the simulator")
    parser.add_argument("--limit", metavar="CASE", help="derive the bit-error limit of a case file and stop")
    parser.add_argument("--limit-build", action="append", default=[], metavar="KEY=VALUE",
                        help="build parameter of the case for --limit")
    parser.add_argument("--limit-seeds", type=int, default=8)
    parser.add_argument("--layouts", action="store_true",
                        help="check every reader layout at ideal timing at the default test SNR and stop")
    parser.add_argument("--passes", type=int, default=1, help="on-the-fly passes of the layout check, 1 to 8")
    args = parser.parse_args()
    if args.layouts:
        return layout_check(30.0, 5, args.passes)
    if args.limit:
        build = {key: int(value) for key, _, value in (item.partition("=") for item in args.limit_build)}
        limit = derive_limit(os.path.abspath(args.limit), build, args.limit_seeds, args.jobs)
        return 1 if limit is None else 0
    args.build = os.path.abspath(args.build)
    os.makedirs(args.build, exist_ok=True)
    points = args.snr or list(SNR_POINTS)
    bits_per_sector = 3 * SECTOR_BITS
    log(f"{len(points)} SNR points, {args.sectors} sectors of {bits_per_sector} bits each, {args.jobs} jobs")
    failed = 0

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
                    f"misaligned tracks {result.get('fixed_misaligned', [])} and "
                    f"{result.get('float_misaligned', [])}, lead-in {result.get('fixed_lead_in')} and "
                    f"{result.get('float_lead_in')}, {result['seconds']:.0f} s")
        with open(saved, "w") as handle:
            json.dump(results, handle, indent=1)
    model_seconds = time.time() - started

    # Count each point's bit error rate over its delivered sectors, its lost sectors and misaligned tracks
    table = []
    curves = dict(fixed=[], float=[])
    for snr in points:
        row = dict(snr=snr)
        for name in ("fixed", "float"):
            done = [r for r in results if r["snr"] == snr and r[name] is not None]
            errors = sum(sum(r[name]) for r in done)
            bits = len(done) * bits_per_sector
            misaligned = [(r["index"], t) for r in done for t in r.get(name + "_misaligned", [])]
            unchecked = sum(1 for r in done if name + "_misaligned" not in r)
            row[name] = dict(errors=errors, bits=bits, lost=args.sectors - len(done), misaligned=misaligned,
                             unchecked=unchecked, ber=errors / bits if bits else float("nan"))
            if bits >= MIN_BITS:
                curves[name].append((snr, row[name]["ber"]))
        table.append(row)
    log("SNR dB   fixed BER (errors/bits, lost sectors, misaligned tracks)   "
        "float BER (errors/bits, lost sectors, misaligned tracks)")
    for row in table:
        cells = [f"{row[n]['ber']:.3e} ({row[n]['errors']}/{row[n]['bits']}, {row[n]['lost']}, "
                 f"{len(row[n]['misaligned'])})" for n in ("fixed", "float")]
        log(f"{row['snr']:6.1f}   {cells[0]:56s} {cells[1]}")

    # Report lead-in sectors that were not delivered, which the measure leaves out
    for name in ("fixed", "float"):
        lost = [(r["snr"], r["index"], r.get(name + "_lead_in")) for r in results if r.get(name + "_lead_in") != "ok"]
        if lost:
            log(f"{name} model lead-in sectors not delivered (not counted): {lost}")

    # Fail on every lost sector and every track that is not delivered at its own position
    for row in table:
        for name in ("fixed", "float"):
            cell = row[name]
            if cell["bits"] < MIN_BITS:
                log(f"FAIL {name} model at {row['snr']} dB delivered {cell['bits']} bits, fewer than {MIN_BITS}")
                failed += 1
            if cell["lost"]:
                log(f"FAIL {name} model at {row['snr']} dB lost {cell['lost']} sectors (aborted or failed sync)")
                failed += 1
            if cell["misaligned"]:
                where = ", ".join(f"sector {index} track {t}" for index, t in cell["misaligned"])
                log(f"FAIL {name} model at {row['snr']} dB delivered misaligned tracks: {where}")
                failed += 1
            if cell["unchecked"]:
                log(f"FAIL {name} model at {row['snr']} dB has {cell['unchecked']} sectors without an alignment check")
                failed += 1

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
            if ok and ours["fixed"] is not None and (not errors or errors[-1] != sum(ours["fixed"])):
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
