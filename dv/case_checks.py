"""Erasure, adapted-target, pass and canceller tap checks of top-level cases"""

import contextlib
import math
import os
import re
import sys

import numpy as np
import yaml

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
if ROOT not in sys.path:
    sys.path.insert(0, ROOT)

from dv.model import chan as channel  # noqa: E402
from dv.model import detect, lifecycle, messages, run_case  # noqa: E402

ERASURE_OPTION = "erasure_check"
TARGET_OPTION = "target_check"
PASSES_OPTION = "passes_check"
TAPS_OPTION = "taps_check"

# Span of the own-track fit around the target, positions left out at each sector edge, and a tap's value
# of one sample LSB per unit symbol
FIT_LEAD = 2
FIT_LAG = 1
FIT_EDGE = 8
TAP_ONE = 4
REPORT = "erasures.txt"

SECTORS = 0x030
TARGET_LAST = 0x110

STAT_MATCHED = re.compile(r"^apb: statistics record of tag (\d+) matched \(info ([0-9a-fA-F]+)\)", re.MULTILINE)
TAPS_UPDATE = re.compile(r"^taps: track (\d+) update (\d+) at cycle \d+:((?: n\d+(?: -?\d+)+)+)\s*$", re.MULTILINE)
SIM_LOGS = ("sim.log", "verilator.log")

# Cross-track weight from which a reader carries a track
CARRY_WEIGHT = 0.1

# Samples that the front end flags around an asperity. Raw flags reach 15 samples back, so the flag
# starts up to 15 samples before the asperity, and a burst is held up to 14 samples after its last
# sample. Data can keep the window sum's polarity a little longer, so a run is bounded by its start
# and its length, not by its end.
FLAG_LEAD = 15
HOLD_TRAIL = 14

# Positions that a flagged sample reaches in a track's flags: two bits from the interpolator, which
# flags a bit from any of its four samples, and the equalizer's support of 10 positions, 4 before
# the centre tap and 5 after.
INTERPOLATOR_SPAN = 2
TAPS_BEFORE = 4
TAPS_AFTER = 5


def log(message):
    print(f"case_checks: {message}", flush=True)


class Capture:
    """Round-0 outcomes of the detection model, kept while the case is built."""

    def __init__(self, case_path):
        with open(case_path) as handle:
            self.case = yaml.safe_load(handle) or {}
        self.erasures = bool(self.case.get(ERASURE_OPTION))
        self.target = self.case.get(TARGET_OPTION)
        self.passes = self.case.get(PASSES_OPTION)
        self.taps = self.case.get(TAPS_OPTION)
        self.active = self.erasures or bool(self.target) or bool(self.passes) or bool(self.taps)
        self.outcomes = []
        self.cfg = None

    def record(self, cfg, outcomes):
        self.cfg = cfg
        self.outcomes.extend(outcomes)


@contextlib.contextmanager
def capture(case_path):
    """Keep the detection model's outcomes of a case that asks for a check."""
    seen = Capture(case_path)
    if not seen.active:
        yield seen
        return
    if seen.case.get("reset"):
        raise ValueError("the case checks do not support a case with a reset")
    original = run_case.detect_records

    # Wrap the model's detection step, which holds every record's per-track flags
    def recording(cfg, records, tag_start, gates):
        outcomes = original(cfg, records, tag_start, gates)
        seen.record(cfg, outcomes)
        return outcomes

    run_case.detect_records = recording
    try:
        yield seen
    finally:
        run_case.detect_records = original


def read_bits(out_dir, tracks):
    """Written data bits per track and tag, from the files the model gives the testbench."""
    bits = [dict() for _ in range(tracks)]
    for t in range(tracks):
        with open(os.path.join(out_dir, f"bits_t{t}.txt")) as handle:
            lines = handle.read().split()
        position = 0
        while position < len(lines):
            if lines[position] != "S":
                raise ValueError(f"bits_t{t}.txt: expected a sector header at word {position}")
            tag, beats = int(lines[position + 2]), int(lines[position + 3])
            words = [int(word, 16) for word in lines[position + 5:position + 5 + beats]]
            bits[t][tag] = np.array([(word >> i) & 1 for word in words for i in range(messages.BEAT_LLRS)],
                                    dtype=np.int64)
            position += 5 + beats
    return bits


def carried_tracks(case, cfg):
    chan = run_case.channel_from_case(cfg, case)
    weights, _ = channel.cross_track_weights(chan)
    return weights[:, 1:1 + cfg["TRACKS"]] >= CARRY_WEIGHT, chan


def span_bounds(chan, settings_fe, first, length):
    """Earliest start, latest start and longest length of the flagged run of an asperity on a track
    that it erases, in data positions."""
    hangover = int(settings_fe["ta_hangover"])
    earliest = first - math.ceil(FLAG_LEAD * chan.rate) - INTERPOLATOR_SPAN - TAPS_BEFORE
    latest = first + length - 1 + math.ceil((HOLD_TRAIL + hangover) * chan.rate) + INTERPOLATOR_SPAN + TAPS_AFTER
    longest = (length + math.ceil((FLAG_LEAD + 1 + HOLD_TRAIL + hangover) * chan.rate) + 2 * INTERPOLATOR_SPAN
               + TAPS_BEFORE + TAPS_AFTER)
    return earliest, latest, longest


def runs(flags):
    """Contiguous runs of set flags as (first, last)."""
    edges = np.flatnonzero(np.diff(np.concatenate([[0], flags.astype(np.int8), [0]])))
    return [(int(a), int(b) - 1) for a, b in zip(edges[::2], edges[1::2])]


def append_accesses(out_dir, accesses):
    """Append (op, address, data, mask) accesses after the last access of the case's script."""
    apb_path = os.path.join(out_dir, "apb.txt")
    with open(apb_path) as handle:
        lines = [line for line in handle.read().splitlines() if line.strip()]
    cycle = (int(lines[-1].split()[0]) if lines else run_case.RESET_LINES) + run_case.APB_SPACING
    with open(apb_path, "a") as handle:
        for op, address, data, mask in accesses:
            handle.write(f"{cycle} {op} {address:03x} {data & 0xFFFFFFFF:08x} {mask:08x}\n")
            cycle += run_case.APB_SPACING


def read_statistics(seen, out_dir):
    """Read every statistics record of a case without the lifecycle key, so that STAT_ERASURES is checked."""
    cfg = seen.cfg
    groups = []
    for outcome in seen.outcomes:
        if outcome["kind"] == "ok":
            groups.append([lifecycle.data_stat(cfg, outcome, outcome["passes"], 0)])
        else:
            groups.append([messages.stat_words(cfg, outcome["tag"], [lifecycle.KIND_FLAG[outcome["kind"]]])])
    messages.write_stats(os.path.join(out_dir, "stats.txt"), groups)
    append_accesses(out_dir, [(lifecycle.OP_STAT, run_case.STAT_LEVEL, 0, 0xFFFFFFFF)] * len(groups))
    add_plusarg(out_dir, f"+stats={out_dir}/stats.txt")
    log(f"{len(groups)} statistics records read after the script")


def last_target(seen):
    """The adapted target of the last sector that left the equalizer, per track."""
    delivered = [outcome for outcome in seen.outcomes if outcome["kind"] == "ok"]
    if not delivered:
        raise ValueError("no sector left the equalizer")
    record = delivered[-1]["record"]
    return np.asarray(record["target"]).reshape(seen.cfg["TRACKS"], seen.cfg["ISI_MEM"])


def read_targets(seen, out_dir):
    """Wait until every sector is done, then read EQ_TARGET_LAST of every track against the model."""
    cfg = seen.cfg
    target = last_target(seen)
    accesses = [(run_case.OP_POLL, SECTORS, len(seen.outcomes), 0xFFFFFFFF)]
    for t in range(cfg["TRACKS"]):
        for m in range(cfg["ISI_MEM"]):
            address = run_case.TRACK_BASE + run_case.TRACK_STRIDE * t + TARGET_LAST + 4 * m
            accesses.append((run_case.OP_CHECK, address, int(target[t, m]), 0xFF))
    append_accesses(out_dir, accesses)
    log(f"EQ_TARGET_LAST read after {len(seen.outcomes)} sectors, expecting {target.tolist()}")


def add_plusarg(out_dir, plusarg):
    with open(os.path.join(out_dir, "plusargs.txt")) as handle:
        plusargs = handle.read().strip()
    with open(os.path.join(out_dir, "plusargs.txt"), "w") as handle:
        handle.write(f"{plusargs} {plusarg}\n")


def model_taps(seen):
    """The canceller taps that the model writes back after every pass, per track in tag order."""
    updates = [[] for _ in range(seen.cfg["TRACKS"])]
    for outcome in seen.outcomes:
        if outcome["kind"] != "ok":
            continue
        for result in outcome["trace"]:
            taps = detect.signed_coef(np.asarray(result["taps_next"]), detect.ITI_COEF_W)
            for t in range(seen.cfg["TRACKS"]):
                updates[t].append(taps[t])
    return updates


def write_taps(seen, out_dir):
    """Give the testbench every tap write-back of the model, one packed word per update."""
    if seen.case.get("lifecycle"):
        raise ValueError("the tap check follows tag order and does not support a case with retries or cuts")
    if seen.cfg["TRACKS"] < 2:
        raise ValueError("the tap check needs a build with the canceller (TRACKS 2 or 3)")
    mask = (1 << detect.ITI_COEF_W) - 1
    for t, updates in enumerate(model_taps(seen)):
        with open(os.path.join(out_dir, f"taps_t{t}.txt"), "w") as handle:
            for taps in updates:
                word = sum((int(taps[n, k]) & mask) << (detect.ITI_COEF_W * (detect.ITI_TAPS * n + k))
                           for n in range(2) for k in range(detect.ITI_TAPS))
                handle.write(f"{word:x}\n")
    add_plusarg(out_dir, f"+taps={out_dir}")
    log(f"{len(model_taps(seen)[0])} tap write-backs per track given to the testbench")


def prepare(seen, out_dir):
    """Add the register reads and model files that the case's checks need."""
    if not seen.active:
        return
    if seen.erasures and not seen.case.get("lifecycle"):
        read_statistics(seen, out_dir)
    elif seen.passes and not seen.case.get("lifecycle"):
        read_statistics(seen, out_dir)
    if seen.target:
        read_targets(seen, out_dir)
    if seen.taps:
        write_taps(seen, out_dir)


def check_target(seen):
    """Return the failures of the adapted target's move toward the channel's, empty when it moved enough."""
    cfg, option = seen.cfg, seen.target
    tracks, mem = cfg["TRACKS"], cfg["ISI_MEM"]
    chan = run_case.channel_from_case(cfg, seen.case)
    settings = run_case.sector_settings(cfg, seen.case, chan, run_case.sectors_from_case(seen.case, tracks))
    armed = [entry for entry in settings if entry is not None]
    loaded = np.array([np.asarray(armed[-1]["eq"][t]["target"])[:mem] for t in range(tracks)], dtype=np.int64)
    toward = np.asarray(option["toward"], dtype=np.int64).reshape(tracks, mem)
    ended = last_target(seen)
    least = int(option["least_move"])
    failures = []
    for t in range(tracks):
        gap = toward[t] - loaded[t]
        moved = ended[t] - loaded[t]
        log(f"track {t}: target loaded {loaded[t].tolist()}, ended {ended[t].tolist()}, channel "
            f"{toward[t].tolist()}")

        # Close the largest gap by the stated amount, without moving any coefficient away
        m = int(np.argmax(np.abs(gap)))
        if int(moved[m] * np.sign(gap[m])) < least:
            failures.append(f"track {t}: target[{m}] moved {int(moved[m])} from {int(loaded[t, m])} toward "
                            f"{int(toward[t, m])}, less than {least}")
        away = np.flatnonzero(np.abs(toward[t] - ended[t]) > np.abs(gap) + 1)
        if len(away):
            failures.append(f"track {t}: target{away.tolist()} moved away from the channel's "
                            f"({ended[t].tolist()} against {toward[t].tolist()})")
    return failures


def check(seen, out_dir):
    """Return the failures of the case's checks, empty when they hold."""
    if not seen.active:
        return []
    if seen.cfg is None:
        return ["the model gave no sector to check"]
    failures = check_erasures(seen, out_dir) if seen.erasures else []
    if seen.target:
        failures += check_target(seen)
    if seen.passes:
        failures += check_passes(seen, out_dir)
    if seen.taps:
        failures += check_taps(seen, out_dir)
    for failure in failures:
        log(f"FAIL {failure}")
    return failures


def check_erasures(seen, out_dir):
    """Return the failures of the erasure rules for the captured sectors, empty when they hold."""
    case, cfg = seen.case, seen.cfg
    tracks = cfg["TRACKS"]
    carried, chan = carried_tracks(case, cfg)
    bits = read_bits(out_dir, tracks)
    default_masks = [sum(1 << r for r in range(cfg["READERS"]) if carried[r, t]) for t in range(tracks)]
    settings = run_case.sector_settings(cfg, case, chan, run_case.sectors_from_case(case, tracks))
    failures = []
    lines = []
    for outcome in seen.outcomes:
        if outcome["kind"] != "ok":
            continue
        tag, index, record = outcome["tag"], outcome["index"], outcome["record"]
        n = record["n"]
        erase = np.asarray(record["erase"], dtype=bool).reshape(tracks, n)
        decided = (np.asarray(outcome["l_out"]) > 0).astype(np.int64)
        hits = [a for a in case.get("channel", {}).get("asperities", []) if int(a[0]) == index]
        armed = [entry for entry in settings[:index + 1] if entry is not None]
        fe = armed[-1]["fe"] if armed else run_case.reset_settings(cfg)["fe"]
        masks = [int(armed[-1]["eq"][t].get("readers", default_masks[t])) if armed else default_masks[t]
                 for t in range(tracks)]

        # Compare the statistic with the final flags
        counted = int(np.sum(record["erasures"]))
        if counted != int(erase.sum()):
            failures.append(f"tag {tag}: STAT_ERASURES {counted} against {int(erase.sum())} flagged positions")

        for t in range(tracks):
            wrong = decided[t] != bits[t][tag % 256][:n]
            outside = np.flatnonzero(wrong & ~erase[t])
            inside = int((wrong & erase[t]).sum())
            spans = runs(erase[t])
            lines.append(f"tag {tag} track {t}: {int(erase[t].sum())} flagged in {spans}, {inside} wrong inside, "
                         f"{len(outside)} wrong outside")

            # Allow no wrong decision outside the flags
            if len(outside):
                failures.append(f"tag {tag} track {t}: {len(outside)} wrong decisions outside the flagged span "
                                f"(first at {outside[:4].tolist()})")

            # Expect no wrong decision on a track that no hit reader carries
            if hits and not any(carried[int(a[1]), t] for a in hits) and wrong.any():
                failures.append(f"tag {tag} track {t}: no hit reader carries it, but {int(wrong.sum())} "
                                "decisions are wrong")

            # Expect no flag in a sector without an asperity
            if not hits and erase[t].any():
                failures.append(f"tag {tag} track {t}: {int(erase[t].sum())} positions flagged in a sector "
                                "without an asperity")

            # Expect flags only from the readers that EQ_READERS gives the track
            own = [(int(r), int(first), int(length)) for _, r, first, length, *_ in hits if masks[t] >> int(r) & 1]
            if hits and not own and erase[t].any():
                failures.append(f"tag {tag} track {t}: {int(erase[t].sum())} positions flagged by a reader that "
                                "does not mark the track")

            # Start every flagged run at an asperity and keep it within the asperity, hangover and tap span
            for start, end in (spans if own else []):
                bounds = [span_bounds(chan, fe, first, length) for _, first, length in own]
                fitting = [(earliest, longest) for earliest, latest, longest in bounds
                           if earliest <= start <= latest]
                if not fitting:
                    failures.append(f"tag {tag} track {t}: flagged run {start} to {end} starts at no asperity of "
                                    f"{own} (reader, first bit, length)")
                elif end - start + 1 > max(longest for _, longest in fitting):
                    failures.append(f"tag {tag} track {t}: flagged run {start} to {end} is longer than the "
                                    f"{max(longest for _, longest in fitting)} positions allowed for {own}")

    with open(os.path.join(out_dir, REPORT), "w") as handle:
        handle.write("\n".join(lines + failures) + "\n")
    log(f"erasures of {len(lines)} delivered tracks checked, {len(failures)} failures, see {REPORT}")
    return failures


def latest_log(out_dir):
    """Text of the newest simulation log of the case."""
    paths = [os.path.join(out_dir, name) for name in SIM_LOGS if os.path.exists(os.path.join(out_dir, name))]
    if not paths:
        raise ValueError("no simulation log to read the statistics records from")
    with open(max(paths, key=os.path.getmtime)) as handle:
        return handle.read()


def check_passes(seen, out_dir):
    """Return the failures of the passes that every delivered sector must use, empty when each used them."""
    wanted = int(seen.passes)
    delivered = [outcome for outcome in seen.outcomes if outcome["kind"] == "ok"]
    failures = []
    if not delivered:
        failures.append("no sector was delivered")

    # Check the model's round 0 of every sector
    for outcome in delivered:
        if outcome["passes"] != wanted:
            failures.append(f"tag {outcome['tag']}: the model ran {outcome['passes']} passes, not {wanted}")

    # Take the design's passes from the statistics records that the testbench matched
    records = {int(tag): (int(info, 16) >> 16) & 0xF for tag, info in STAT_MATCHED.findall(latest_log(out_dir))}
    for outcome in delivered:
        tag = outcome["tag"] % 256
        if tag not in records:
            failures.append(f"tag {tag}: no statistics record was read")
        elif records[tag] != wanted:
            failures.append(f"tag {tag}: STAT_INFO gives {records[tag]} passes, not {wanted}")
    log(f"passes in the statistics records by tag: {records}, {wanted} wanted in each")
    return failures


def channel_taps(seen, out_dir):
    """Canceller taps of the channel per track and present neighbour, fitted by least squares to the
    model's equalized samples of every delivered sector against the written bits, in tap units."""
    cfg = seen.cfg
    tracks = cfg["TRACKS"]
    bits = read_bits(out_dir, tracks)
    fitted = []
    for t in range(tracks):
        present = detect.neighbours(cfg, t)
        rows, values = [], []
        for outcome in seen.outcomes:
            if outcome["kind"] != "ok":
                continue
            n = outcome["record"]["n"]
            z = np.asarray(outcome["record"]["z"], dtype=float).reshape(tracks, n)
            symbols = [2.0 * bits[u][outcome["tag"] % 256][:n] - 1.0 for u in range(tracks)]

            # Fit the track's own response over a span wider than the target, and each neighbour over the taps
            columns = [np.roll(symbols[t], k) for k in range(-FIT_LEAD, cfg["ISI_MEM"] + FIT_LAG + 1)]
            for _, other in present:
                columns += [np.roll(symbols[other], 2 - k) for k in range(detect.ITI_TAPS)]
            rows.append(np.stack(columns, axis=1)[FIT_EDGE:n - FIT_EDGE])
            values.append(z[t, FIT_EDGE:n - FIT_EDGE])
        solution, *_ = np.linalg.lstsq(np.concatenate(rows), np.concatenate(values), rcond=None)
        own = FIT_LEAD + cfg["ISI_MEM"] + FIT_LAG + 1
        taps = {}
        for index, (n, _) in enumerate(present):
            first = own + detect.ITI_TAPS * index
            taps[n] = TAP_ONE * solution[first:first + detect.ITI_TAPS]
        fitted.append(taps)
    return fitted


def check_taps(seen, out_dir):
    """Return the failures of the design's tap write-backs, empty when every present neighbour's taps
    converge on the channel's.

    The largest tap error of a neighbour may not grow from one write-back to the next unless it stays
    within the allowed error, and it must end within that error.
    """
    cfg = seen.cfg
    within = float(seen.taps["within"])
    designed = [[] for _ in range(cfg["TRACKS"])]
    for track, _, values in TAPS_UPDATE.findall(latest_log(out_dir)):
        numbers = [int(value) for value in values.split() if not value.startswith("n")]
        designed[int(track)].append(np.array(numbers, dtype=np.int64).reshape(2, detect.ITI_TAPS))
    wanted = model_taps(seen)
    fitted = channel_taps(seen, out_dir)
    failures = []
    for t in range(cfg["TRACKS"]):
        if len(designed[t]) != len(wanted[t]):
            failures.append(f"track {t}: {len(designed[t])} tap write-backs, the model has {len(wanted[t])}")
        if not designed[t]:
            continue
        for n, channel_taps_n in fitted[t].items():
            errors = [float(np.abs(taps[n] - channel_taps_n).max()) for taps in designed[t]]
            log(f"track {t} neighbour {n}: channel taps {np.round(channel_taps_n, 1).tolist()}, written back "
                f"{[taps[n].tolist() for taps in designed[t]]}, largest error {[round(e, 1) for e in errors]}")
            for index in range(1, len(errors)):
                if errors[index] > max(errors[index - 1], within):
                    failures.append(f"track {t} neighbour {n}: tap error grew from {errors[index - 1]:.1f} to "
                                    f"{errors[index]:.1f} at write-back {index}")
                    break
            if errors[-1] > within:
                failures.append(f"track {t} neighbour {n}: last taps {designed[t][-1][n].tolist()} are "
                                f"{errors[-1]:.1f} from the channel's {np.round(channel_taps_n, 1).tolist()}, "
                                f"more than {within:g}")
    return failures
