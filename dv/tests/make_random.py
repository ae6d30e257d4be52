#!/usr/bin/env python3
"""Constrained-random top-level cases"""

import argparse
import math
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASES = os.path.join(ROOT, "dv", "tests", "cases")

WINDOWS = 8
SUB_BLOCK = 32
MIN_BITS = SUB_BLOCK * ((WINDOWS - 1) ** 2 + 1)
MAX_BITS = 4096
PRESSURE_BITS = (6144, 12288)
SYNC_W = 16
LEAD_BITS = 96
PULSE_LEAD = 208
GATE_TAIL = 16
PATTERNS = (0x069D, 0x0B3D, 0x1E2D)
FAIL_PATTERN = 0xF962
CONFIDENCE_MAX = 31
WRONG_CONFIDENCE_MAX = 6
WRONG_SCALE_MIN = 8

# Draw no preamble below 216 bits. The sector pulse needs a whole clock in which the latest reader is
# inside the preamble and 208 bits before its mark, which can take seven sample periods beyond 208 bits.
PREAMBLES = (216, 256, 256, 320)

# Margins of the slot schedule, in clocks
PASS_EXTRA = 200
PASS_BASE = 150
CUT_MARGIN = 80
PATH_LATENCY = 300
SLACK = 1.3
RELEASE_MARGIN = 400


def log(message):
    print(f"make_random: {message}", flush=True)


def flow(value):
    """One YAML flow value."""
    if isinstance(value, dict):
        return "{" + ", ".join(f"{key}: {flow(item)}" for key, item in value.items()) + "}"
    if isinstance(value, (list, tuple)):
        return "[" + ", ".join(flow(item) for item in value) + "]"
    if isinstance(value, bool):
        return "true" if value else "false"
    if isinstance(value, str):
        return value
    if isinstance(value, float):
        # Keep a decimal point, which YAML needs to read an exponent-free float
        text = f"{value:.6f}".rstrip("0")
        return text + "0" if text.endswith(".") else text
    return str(int(value))


class Draw:
    def __init__(self, seed):
        self.rng = np.random.default_rng(seed)

    def int(self, low, high):
        return int(self.rng.integers(low, high + 1))

    def chance(self, p):
        return bool(self.rng.random() < p)

    def pick(self, items):
        return items[int(self.rng.integers(len(items)))]

    def uniform(self, low, high):
        return float(self.rng.uniform(low, high))


def pass_clocks(n):
    segment = -(-(n // SUB_BLOCK) // WINDOWS)
    return SUB_BLOCK * (segment + 2) + PASS_EXTRA


def send_clocks(n, ready_pct, stall):
    clocks = (n / 8) / (ready_pct / 100.0)
    if stall:
        # Every stall window that a message overlaps adds its length
        clocks += stall["stall_cycles"] * (math.ceil(clocks / stall["stall_every"]) + 1)
    return clocks * SLACK + 40


def verdict_clocks(n, gap_pct):
    return (n / 8) / (1.0 - gap_pct / 100.0) * SLACK + 60


def round_budget(det):
    return min(max(det["otf_passes"], 1), 8)


def retry_rounds(det, fail_rounds, used):
    """Budgets of the retry rounds that a sector with these failing rounds runs at most."""
    budgets = []
    total = min(det["retry_passes"], 8)
    size = det["retry_round"] or 1
    round_ = 0
    while round_ in fail_rounds:
        budget = max(0, min(size, total - used))
        if budget == 0:
            break
        budgets.append(budget)
        used += budget
        round_ += 1
    return budgets


def draw_iti(draw):
    taps = []
    for _ in range(2):
        near = draw.int(0, 4)
        taps.append([draw.int(0, 1), near, draw.int(6, 16), draw.int(0, 4), draw.int(0, 1)])
    return dict(taps=taps, load=1, shift=draw.int(6, 10), freeze=int(draw.chance(0.25)))


def draw_det(draw, profile):
    det = dict(llr_scale=draw.int(6, 20))
    if profile == "pressure":
        # Give rounds that outlast a sector period, past the budget clamp now and then
        det["otf_passes"] = draw.pick([3, 4, 5, 6, 8, 12])
        det["retry_enable"] = 0
    else:
        det["otf_passes"] = draw.pick([0, 1, 1, 2, 2, 3, 4, 9])
        det["retry_enable"] = int(draw.chance(0.6))
        det["retry_passes"] = draw.pick([0, 3, 5, 8, 8, 11])
        det["retry_round"] = draw.pick([0, 1, 2, 3, 4])
    return det


def draw_settings(draw, profile, pattern):
    settings = dict(sync=dict(pattern=pattern), det=draw_det(draw, profile), iti=[draw_iti(draw) for _ in range(3)])
    if draw.chance(0.3):
        settings["eq"] = [dict(tap_shift=draw.int(7, 9), target_shift=draw.int(7, 9)) for _ in range(3)]
    return settings


def pressure_bits(draw, bits_per_clock, ready_pct, preamble, postamble):
    """A sector length at which a spacing that frees a cut slot in time still cuts a round of two passes."""
    for _ in range(40):
        n = SUB_BLOCK * draw.int(PRESSURE_BITS[0] // SUB_BLOCK, PRESSURE_BITS[1] // SUB_BLOCK)
        segment = -(-(n // SUB_BLOCK) // WINDOWS)
        one_pass = SUB_BLOCK * (segment + 2) + PASS_BASE
        natural = (preamble + SYNC_W + n + postamble) / bits_per_clock
        period = max(natural, one_pass + (n / 8) / (ready_pct / 100.0) + CUT_MARGIN)
        window = 2 * period - natural + (postamble + preamble + 8) / bits_per_clock
        if 2 * one_pass > window:
            break
    return n


def draw_case(seed):
    draw = Draw(seed)
    profile = "pressure" if draw.chance(0.35) else "relaxed"

    # Channel
    snr = draw.pick([26, 27, 28, 29, 30, 31, 32])

    # Keep the pass engine behind the sectors under pressure, which needs a high rate
    rate = round(draw.uniform(0.88 if profile == "pressure" else 0.5, 0.94), 4)
    offset = round(draw.uniform(-0.0025, 0.0025), 5)
    phase = round(draw.uniform(0.0, 1.0), 3)
    spread = draw.pick([0, 0, 16, 40, 64])
    skew = [0, draw.int(0, spread), spread]
    order = draw.rng.permutation(3)
    skew = [skew[i] for i in order]
    gate_lead = draw.pick([0, 4, 4, 16, 48])
    bits_per_clock = 4.0 * rate * (1.0 + offset)
    channel = dict(rate=rate, offset=offset, phase=phase, snr_db=snr, skew=skew, gate_lead=gate_lead)

    # Sink and decoder
    if profile == "pressure":
        ready_pct = draw.int(95, 100)
        stall = None
    else:
        ready_pct = draw.int(40, 100)
        stall = None
        if draw.chance(0.5):
            stall = dict(stall_from=draw.int(0, 3000), stall_cycles=draw.int(50, 1200))
            stall["stall_every"] = stall["stall_cycles"] + draw.int(800, 4000)
    gap_pct = draw.int(0, 40)

    # Sectors, each armed with new settings or run from the bank in force
    count = draw.int(3, 5)
    fail_allowed = snr >= 30 and profile == "relaxed"
    entries = []
    armed = None
    n = None
    pattern = draw.pick(PATTERNS)
    has_sync_fail = False
    preamble = draw.pick(PREAMBLES)
    postamble = max(GATE_TAIL + 64, draw.pick([80, 96, 96, 128]))
    for index in range(count):
        entry = dict(n=None, settings=None)
        if index == 0 or draw.chance(0.6):
            if profile == "relaxed":
                n = SUB_BLOCK * draw.int(MIN_BITS // SUB_BLOCK, MAX_BITS // SUB_BLOCK)
            elif index == 0:
                n = pressure_bits(draw, bits_per_clock, ready_pct, preamble, postamble)
            if draw.chance(0.4):
                pattern = draw.pick(PATTERNS)
            armed = draw_settings(draw, profile, pattern)
            entry["settings"] = armed
        entry["n"] = n
        entry["det"] = armed["det"]
        entry["sync"] = pattern
        if profile == "relaxed":
            preamble = draw.pick(PREAMBLES)
            postamble = max(GATE_TAIL + 64, draw.pick([80, 96, 96, 128]))
        entry["preamble"] = preamble
        entry["postamble"] = postamble

        # Gate after the sector: held high, dropped between sectors, dropped late, or an abort
        gate = "high"
        if index < count - 1:
            gate = draw.pick(["high", "high", "high", "gap", "after_last", "abort"])
        if gate == "abort" and draw.chance(0.25):
            gate = "abort_early"
        entry["gate"] = gate
        if gate == "after_last":
            entry["gate_fall"] = n + draw.int(GATE_TAIL, 64)
        elif gate == "abort":
            entry["gate_fall"] = draw.int(64, n - 64)
        elif gate == "abort_early":
            entry["gate_fall"] = -draw.int(40, 160)

        # A mark that no reader matches, with the exact-match threshold of the sync_fail case
        entry["sync_fail"] = (fail_allowed and index > 0 and gate == "high" and not has_sync_fail
                              and draw.chance(0.3))
        if entry["sync_fail"]:
            has_sync_fail = True
            entry["sync"] = FAIL_PATTERN

        # Verdicts of a sector with retry on: failing rounds, failing tracks and confidence
        entry["verdict"] = None
        if entry["det"]["retry_enable"] and not entry["sync_fail"] and gate in ("high", "gap", "after_last"):
            fail = sorted(r for r in range(3) if draw.chance(0.45 if r == 0 else 0.35))
            if fail:
                tracks = sorted(t for t in range(3) if draw.chance(0.6)) or [draw.int(0, 2)]
                confidence = draw.int(6, CONFIDENCE_MAX)
                verdict = dict(fail=fail)
                if tracks != [0, 1, 2]:
                    verdict["tracks"] = tracks
                if draw.chance(0.2):
                    wrong_every = draw.pick([7, 9, 13])

                    # Keep wrong decoder values weaker than the channel, which they outvote otherwise
                    if entry["det"]["llr_scale"] >= WRONG_SCALE_MIN:
                        confidence = min(confidence, WRONG_CONFIDENCE_MAX)
                        verdict["wrong_every"] = wrong_every
                verdict["confidence"] = confidence
                entry["verdict"] = verdict
        entries.append(entry)
    if has_sync_fail:
        for entry in entries:
            if entry["settings"] is not None:
                entry["settings"]["sync"]["threshold"] = 0

    # Place the sectors and stretch the gaps until the slot schedule holds
    place(entries, profile, bits_per_clock, ready_pct, stall, gap_pct, gate_lead, spread, draw)

    # Count the rounds of two passes that a fill two sectors on would cut
    cuts = 0
    if profile == "pressure":
        for older, newer in zip(entries, entries[2:]):
            segment = -(-(older["n"] // SUB_BLOCK) // WINDOWS)
            passes = 2 * (SUB_BLOCK * (segment + 2) + PASS_BASE)
            cuts += int(older["delivers"] and passes > newer["first_clock"] - older["last_clock"])

    # Bit-error limit from the channel
    decided = 0
    for entry in entries:
        if entry["delivers"]:
            rounds = 1 + len(entry.get("retry_budgets", []))
            decided += entry["n"] * rounds
    limit = 0 if snr >= 30 else max(2, math.ceil(decided / 4096))

    return dict(seed=seed, profile=profile, cuts=cuts, channel=channel, ready_pct=ready_pct, stall=stall,
                gap_pct=gap_pct, entries=entries, limit=limit, decided=decided, spread=spread)


def place(entries, profile, bits_per_clock, ready_pct, stall, gap_pct, gate_lead, spread, draw):
    """Choose every sector's gap so that no slot is cut or overruns unless the case allows cuts.

    Under the relaxed profile the sector two places on fills only after the older sector has left
    its slot, retry rounds included. Under the pressure profile a sector period must cover one pass
    and one message, so that a cut slot is free again before the next sector fills.
    """
    position = LEAD_BITS
    engine_free = 0.0
    sink_free = 0.0
    releases = []
    for index, entry in enumerate(entries):
        n = entry["n"]
        det = entry["det"]
        entry["gap"] = 0
        if index > 0:
            previous = entries[index - 1]
            gap = 0
            if profile == "relaxed" and draw.chance(0.4):
                gap = draw.int(0, 3000)

            # Leave the gate room to fall and rise between the sectors
            if previous["gate"] in ("gap", "after_last"):
                fall = previous.get("gate_fall", previous["n"] + GATE_TAIL) - previous["n"]
                room = previous["postamble"] + entry["preamble"] - PULSE_LEAD
                need = fall + gate_lead * bits_per_clock + 40
                gap = max(gap, int(math.ceil(need - room)))

            if profile == "pressure":
                period = (previous["preamble"] + SYNC_W + previous["n"] + previous["postamble"]) / bits_per_clock
                segment = -(-(n // SUB_BLOCK) // WINDOWS)
                wanted = SUB_BLOCK * (segment + 2) + PASS_BASE + (n / 8) / (ready_pct / 100.0) + CUT_MARGIN
                gap = max(gap, int(math.ceil((wanted - period) * bits_per_clock)))
            elif index >= 2:
                first = (position + gap + entry["preamble"] + SYNC_W) / bits_per_clock
                deficit = releases[index - 2] + RELEASE_MARGIN - first
                if deficit > 0:
                    gap += int(math.ceil(deficit * bits_per_clock))
            previous["gap"] = gap
            position += gap
        data = position + entry["preamble"] + SYNC_W
        end = data + n
        position = end + entry["postamble"]
        entry["first_clock"] = data / bits_per_clock
        entry["last_clock"] = end / bits_per_clock

        # Estimate when the sector leaves its slot
        fill_last = (end + spread) / bits_per_clock + PATH_LATENCY
        delivers = not entry["sync_fail"] and (entry.get("gate_fall") is None or entry["gate_fall"] >= n)
        entry["delivers"] = delivers
        if not delivers:
            releases.append(fill_last)
            continue
        passes = pass_clocks(n) * SLACK
        send = send_clocks(n, ready_pct, stall)
        start = max(fill_last, engine_free)
        engine_free = start + round_budget(det) * passes
        sink_free = max(engine_free, sink_free) + send
        release = sink_free
        budgets = []
        if det["retry_enable"]:
            fail = set((entry["verdict"] or {}).get("fail", []))
            budgets = retry_rounds(det, fail, round_budget(det))
            # Let the younger sector's round and message go ahead of every retry round
            younger = 0.0
            if index + 1 < len(entries):
                following = entries[index + 1]
                younger = (round_budget(following["det"]) * pass_clocks(following["n"]) * SLACK
                           + send_clocks(following["n"], ready_pct, stall))
            release += verdict_clocks(n, gap_pct)
            for budget in budgets:
                release += younger + budget * passes + send + verdict_clocks(n, gap_pct)
            engine_free += sum(budgets) * passes
            sink_free += len(budgets) * send
        entry["retry_budgets"] = budgets
        releases.append(release)


def case_text(case):
    lines = [
        f"# Generated by dv/tests/make_random.py from seed {case['seed']}, do not edit",
        f"# Profile {case['profile']}: " + (
            "sectors spaced so that a cut slot is free before the fill after next, cuts accepted"
            if case["profile"] == "pressure" else
            "gaps stretched so that no slot is cut, released or overrun, retry rounds allowed"),
    ]
    if case["profile"] == "pressure":
        lines.append(f"# By the estimate of the generator {case['cuts']} rounds of two passes are long enough to be cut")
    if case["limit"]:
        lines.append(f"# Below 30 dB the limit is one error per 4,096 decided bits of a track, at least 2 "
                     f"({case['decided']} bits at most)")
    else:
        lines.append("# At 30 dB and above no bit error is allowed")
    lines.append(f"seed: {case['seed']}")
    lines.append(f"channel: {flow(case['channel'])}")
    lines.append("sectors:")
    for entry in case["entries"]:
        fields = dict(n=entry["n"], preamble=entry["preamble"], postamble=entry["postamble"])
        if entry["gap"]:
            fields["gap"] = entry["gap"]
        if entry["sync"] != PATTERNS[0]:
            fields["sync"] = f"0x{entry['sync']:04X}"
        if entry["gate"] == "gap":
            fields["gate_gap"] = True
        if "gate_fall" in entry:
            fields["gate_fall"] = entry["gate_fall"]
        if entry["verdict"]:
            fields["verdict"] = entry["verdict"]
        settings = entry["settings"]
        head = "  - "
        for key, value in fields.items():
            lines.append(f"{head}{key}: {flow(value)}")
            head = "    "
        if settings is None:
            lines.append(f"{head}settings: unarmed")
            continue
        lines.append(f"{head}settings:")
        for key in ("sync", "eq", "det"):
            if key in settings:
                value = settings[key]
                if key == "sync":
                    value = {k: (f"0x{v:04X}" if k == "pattern" else v) for k, v in value.items()}
                lines.append(f"      {key}: {flow(value)}")
        lines.append("      iti:")
        for iti in settings["iti"]:
            lines.append(f"        - {flow(iti)}")
    sink = dict(ready_pct=case["ready_pct"])
    if case["stall"]:
        sink.update(case["stall"])
    lines.append(f"sink: {flow(sink)}")
    if case["profile"] == "pressure":
        lines.append(f"lifecycle: {flow(dict(pressure=True, irq=False, verdict_gap_pct=case['gap_pct']))}")
    else:
        lines.append(f"lifecycle: {flow(dict(irq=True, verdict_gap_pct=case['gap_pct']))}")
    if case["limit"]:
        lines.append(f"bit_errors: {case['limit']}")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description="Draw constrained-random top-level cases")
    parser.add_argument("--first", type=int, default=1, help="number of the first case")
    parser.add_argument("--count", type=int, default=6)
    parser.add_argument("--seed-base", type=int, default=100, help="seed of case k is seed-base + k")
    parser.add_argument("--out", default=CASES)
    args = parser.parse_args()

    for number in range(args.first, args.first + args.count):
        name = f"random_{number:02d}"
        case = draw_case(args.seed_base + number)
        path = os.path.join(args.out, f"{name}.yaml")
        with open(path, "w") as handle:
            handle.write(case_text(case))
        kinds = ",".join(e["gate"] + ("/sync_fail" if e["sync_fail"] else "")
                         + (f"/retry{e['retry_budgets']}" if e.get("retry_budgets") else "")
                         for e in case["entries"])
        log(f"{name}: seed {case['seed']}, {case['profile']}, {len(case['entries'])} sectors "
            f"({kinds}), {case['channel']['snr_db']} dB, rate {case['channel']['rate']}, "
            f"ready {case['ready_pct']}%{', stalled' if case['stall'] else ''}, limit {case['limit']}"
            + (f", {case['cuts']} rounds of two passes cut" if case["profile"] == "pressure" else ""))
    return 0


if __name__ == "__main__":
    sys.exit(main())
