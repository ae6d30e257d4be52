"""Asperity erasure check"""

import contextlib
import math
import os
import sys

import numpy as np
import yaml

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
if ROOT not in sys.path:
    sys.path.insert(0, ROOT)

from dv.model import chan as channel  # noqa: E402
from dv.model import lifecycle, messages, run_case  # noqa: E402

OPTION = "erasure_check"
REPORT = "erasures.txt"

# Cross-track weight from which a reader carries a track
CARRY_WEIGHT = 0.1

# Samples that the front end flags around the held part of an asperity. The flag starts with the
# first sample of the first window over the threshold (7 samples before the window's last one) and
# the hold lasts until the window has passed the last sample over it.
WINDOW_LEAD = 7
WINDOW_TRAIL = 7

# Positions that a flagged sample reaches in a track's flags: one bit from the interpolator, which
# flags a bit from either of its two middle samples, and the equalizer's support of 10 positions, 4
# before the centre tap and 5 after.
INTERPOLATOR_SPAN = 1
TAPS_BEFORE = 4
TAPS_AFTER = 5


def log(message):
    print(f"check_erasures: {message}", flush=True)


def wanted(case):
    return bool(case.get(OPTION))


class Capture:
    """Round-0 outcomes of the detection model, kept while the case is built."""

    def __init__(self, case_path):
        with open(case_path) as handle:
            self.case = yaml.safe_load(handle) or {}
        self.active = wanted(self.case)
        self.outcomes = []
        self.cfg = None

    def record(self, cfg, outcomes):
        self.cfg = cfg
        self.outcomes.extend(outcomes)


@contextlib.contextmanager
def capture(case_path):
    """Keep the detection model's outcomes of a case that asks for the check."""
    seen = Capture(case_path)
    if not seen.active:
        yield seen
        return
    if seen.case.get("reset"):
        raise ValueError(f"{OPTION} does not support a case with a reset")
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
    """First and last data position that an asperity's flags may reach on a track that it erases."""
    hangover = int(settings_fe.get("ta_hangover", 16))
    lead = math.ceil(WINDOW_LEAD * chan.rate) + INTERPOLATOR_SPAN + TAPS_BEFORE
    trail = math.ceil((WINDOW_TRAIL + hangover) * chan.rate) + INTERPOLATOR_SPAN + TAPS_AFTER
    return first - lead, first + length - 1 + trail


def runs(flags):
    """Contiguous runs of set flags as (first, last)."""
    edges = np.flatnonzero(np.diff(np.concatenate([[0], flags.astype(np.int8), [0]])))
    return [(int(a), int(b) - 1) for a, b in zip(edges[::2], edges[1::2])]


def prepare(seen, out_dir):
    """Read the statistics records of a case without the lifecycle key, so that STAT_ERASURES is checked."""
    if not seen.active or seen.case.get("lifecycle"):
        return
    cfg = seen.cfg
    groups = []
    for outcome in seen.outcomes:
        if outcome["kind"] == "ok":
            groups.append([lifecycle.data_stat(cfg, outcome, outcome["passes"], 0)])
        else:
            groups.append([messages.stat_words(cfg, outcome["tag"], [lifecycle.KIND_FLAG[outcome["kind"]]])])
    messages.write_stats(os.path.join(out_dir, "stats.txt"), groups)

    # Append one record read per sector after the script's last access
    apb_path = os.path.join(out_dir, "apb.txt")
    with open(apb_path) as handle:
        lines = [line for line in handle.read().splitlines() if line.strip()]
    cycle = (int(lines[-1].split()[0]) if lines else run_case.RESET_LINES) + run_case.APB_SPACING
    with open(apb_path, "a") as handle:
        for _ in groups:
            handle.write(f"{cycle} {lifecycle.OP_STAT} {run_case.STAT_LEVEL:03x} 00000000 ffffffff\n")
            cycle += run_case.APB_SPACING
    with open(os.path.join(out_dir, "plusargs.txt")) as handle:
        plusargs = handle.read().strip()
    with open(os.path.join(out_dir, "plusargs.txt"), "w") as handle:
        handle.write(f"{plusargs} +stats={out_dir}/stats.txt\n")
    log(f"{len(groups)} statistics records read after the script")


def check(seen, out_dir):
    """Return the failures of the erasure rules for the captured sectors, empty when they hold."""
    if not seen.active:
        return []
    if seen.cfg is None:
        return ["the model gave no sector to check"]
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
        fe = armed[-1]["fe"] if armed else {}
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

            # Expect flags only from the readers that EQ_READERS gives the track
            own = [(int(r), int(first), int(length)) for _, r, first, length, _ in hits if masks[t] >> int(r) & 1]
            if hits and not own and erase[t].any():
                failures.append(f"tag {tag} track {t}: {int(erase[t].sum())} positions flagged by a reader that "
                                "does not mark the track")

            # Keep the flags within the asperities, their hangover and the tap span
            allowed = np.zeros(n, dtype=bool)
            for reader, first, length in own:
                low, high = span_bounds(chan, fe, first, length)
                allowed[max(low, 0):max(high + 1, 0)] = True
            stray = np.flatnonzero(erase[t] & ~allowed)
            if own and len(stray):
                failures.append(f"tag {tag} track {t}: {len(stray)} flagged positions outside the span allowed "
                                f"for {own} (reader, first bit, length), first at {stray[:4].tolist()}")

    with open(os.path.join(out_dir, REPORT), "w") as handle:
        handle.write("\n".join(lines + failures) + "\n")
    log(f"{len(lines)} tracks of delivered sectors checked, {len(failures)} failures, see {REPORT}")
    for failure in failures:
        log(f"FAIL {failure}")
    return failures
