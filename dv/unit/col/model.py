#!/usr/bin/env python3
"""Canceller and column stage model"""

import math
import sys
from collections import defaultdict

ITI_LAT = 4
LATE_DELAY = 138
COL_LAT = 14
EQ_W = 8
COEF_W = 8
GPR_W = 8
MAIN = 32
NEIGHBORS = 2
TAPS = 5
CENTER = 2
MAIN_TAP = 32
ERR_W = 10
SHIFT_BASE = 8
ITI_START_DEPTH = 2
FULL_SYMBOL = 16


def sat(x, width):
    high = (1 << (width - 1)) - 1
    return max(-high - 1, min(high, x))


def satl(x, width):
    high = (1 << (width - 1)) - 1
    return max(-high, min(high, x))


def rnd(x, shift):
    return x if shift == 0 else (x + (1 << (shift - 1))) >> shift


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def table_entry(index):
    return math.floor(16 * math.tanh(index / 8) + 0.5)


def soft_symbol(llr, llr_w):
    magnitude = abs(llr)
    if llr_w <= 6:
        index = magnitude << (6 - llr_w)
    else:
        index = rnd(magnitude, llr_w - 6)
    level = table_entry(min(index, 63))
    return -level if llr < 0 else level


def print_table():
    last = next(i for i in range(64) if table_entry(i) == 16) - 1
    print(f"  // Entries 0 to {last}, every later entry is 16")
    for i in range(last, -1, -1):
        print(f"    6'd{table_entry(i)}{',' if i else ''}")


class Dump:
    def __init__(self, path):
        self.taps = defaultdict(int)
        self.target = defaultdict(int)
        self.scale = {}
        self.inputs = {}
        self.outputs = {}
        self.settings = {}
        self.set_taps = defaultdict(int)
        self.desc_taps = defaultdict(int)
        self.gpr = defaultdict(int)
        self.next = {}
        self.iti_start = {}
        self.col_start = {}
        self.head_left = {}
        with open(path) as handle:
            for line in handle:
                word = line.split()
                if not word:
                    continue
                if word[0] == "cfg":
                    self.tracks, self.lanes, self.mem, self.llr_w, self.run_clocks = map(int, word[1:])
                elif word[0] == "scale":
                    self.scale[int(word[1])] = int(word[2])
                elif word[0] == "tap":
                    run, track, neighbor, k, value = map(int, word[1:])
                    self.taps[run, track, neighbor, k] = signed(value, COEF_W)
                elif word[0] == "target":
                    run, track, k, value = map(int, word[1:])
                    self.target[run, track, k] = signed(value, GPR_W)
                elif word[0] == "set":
                    clock, track, load, shift, freeze, select = map(int, word[1:])
                    self.settings[clock, track] = dict(load=load, shift=shift, freeze=freeze, select=select)
                elif word[0] in ("stap", "dtap"):
                    clock, track, neighbor, k, value = map(int, word[1:])
                    store = self.set_taps if word[0] == "stap" else self.desc_taps
                    store[clock, track, neighbor, k] = signed(value, COEF_W)
                elif word[0] == "gpr":
                    clock, track, k, value = map(int, word[1:])
                    self.gpr[clock, track, k] = signed(value, GPR_W)
                elif word[0] == "istart":
                    clock, value = map(int, word[1:])
                    self.iti_start[clock] = value
                elif word[0] == "cstart":
                    clock, value = map(int, word[1:])
                    self.col_start[clock] = value
                elif word[0] == "next":
                    clock, track, neighbor, k, value = map(int, word[1:])
                    self.next[clock, track, neighbor, k] = signed(value, COEF_W)
                elif word[0] == "in":
                    clock, track, lane = map(int, word[1:4])
                    head, tail, void, first, z, erase, le_col, l_out, le_dec, le_row = map(int, word[4:])
                    w = self.llr_w
                    self.inputs[clock, track, lane] = dict(
                        head=head, tail=tail, void=void, first=first, z=signed(z, EQ_W), erase=erase,
                        le_col=signed(le_col, w), l_out=signed(l_out, w), le_dec=signed(le_dec, w),
                        le_row=le_row)
                elif word[0] == "out":
                    clock, track, lane = map(int, word[1:4])
                    self.outputs[clock, track, lane] = word[4:]

    def entry(self, clock, track, lane):
        return self.inputs.get((clock, track, lane))

    def head_position(self, clock):
        """Position of a head entry of lane 0, counted back from the segment."""
        if clock not in self.head_left:
            after = self.entry(clock + 1, 0, 0)
            self.head_left[clock] = -1 + (self.head_position(clock + 1) if after and after["head"] else 0)
        return self.head_left[clock]


def start_bit(dump, clock, lane, depth):
    entry = dump.entry(clock, 0, lane)
    if lane != 0 or entry is None or not entry["head"]:
        return None
    position = dump.head_position(clock)
    return -position - 1 if position >= -depth else None


def start_symbol(state, index):
    return FULL_SYMBOL if (state >> index) & 1 else -FULL_SYMBOL


def is_start(dump, clock, lane):
    entry = dump.entry(clock, 0, lane)
    before = dump.entry(clock - 1, 0, lane)
    return entry is not None and entry["head"] and not (before is not None and before["head"])


def same_stream(dump, clock, other, lane):
    low, high = min(clock, other), max(clock, other)
    return not any(is_start(dump, c, lane) for c in range(low + 1, high + 1))


def iti_symbol(dump, clock, track, lane, state):
    if not 0 <= track < dump.tracks:
        return 0
    entry = dump.entry(clock, track, lane)
    if entry is None:
        return 0
    index = start_bit(dump, clock, lane, ITI_START_DEPTH) if entry["void"] else None
    if index is not None:
        return start_symbol(state, index)
    if entry["void"]:
        return 0
    return soft_symbol(sat(entry["l_out"] + entry["le_dec"], dump.llr_w + 1), dump.llr_w)


def col_symbol(dump, clock, track, lane, state):
    index = start_bit(dump, clock, lane, dump.mem)
    if index is not None:
        return start_symbol(state, index)
    entry = dump.entry(clock, track, lane)
    if entry is None or entry["void"]:
        return 0
    if entry["tail"]:
        llr = entry["l_out"] + entry["le_dec"]
    else:
        llr = entry["le_row"] + entry["le_col"] + entry["le_dec"]
    return soft_symbol(sat(llr, dump.llr_w + 1), dump.llr_w)


def decision(dump, clock, track, lane):
    return 1 if dump.entry(clock, track, lane)["l_out"] > 0 else -1


def residual(dump, taps, clock, track, lane, state):
    total = 0
    for neighbor in range(NEIGHBORS):
        other = track - 1 if neighbor == 0 else track + 1
        for k in range(TAPS):
            position = clock + k - CENTER
            if same_stream(dump, clock, position, lane):
                total += taps[neighbor, k] * iti_symbol(dump, position, other, lane, state)
    return dump.entry(clock, track, lane)["z"] - rnd(total, 6)


def adapt(dump):
    """Pass taps of every stream start and the expected update of every pass."""
    starts = sorted({clock for clock, _ in dump.settings})
    latency = 9 + math.ceil(math.log2(dump.lanes))
    running = {t: defaultdict(int) for t in range(dump.tracks)}
    pass_taps, updates = {}, {}
    for start in starts:
        state = dump.iti_start[start]
        first = dump.entry(start, 0, 0)["first"]
        tail = next(c for c in range(start, start + 100000) if dump.entry(c, 0, 0)["tail"])
        for track in range(dump.tracks):
            setting = dump.settings[start, track]
            if first and setting["load"]:
                taps = {(n, k): dump.set_taps[start, track, n, k] for n in range(NEIGHBORS) for k in range(TAPS)}
            elif not first and setting["select"]:
                taps = {(n, k): dump.desc_taps[start, track, n, k] for n in range(NEIGHBORS) for k in range(TAPS)}
            else:
                taps = dict(running[track])
            taps = defaultdict(int, taps)
            pass_taps[start, track] = taps
            total = defaultdict(int)
            for lane in range(dump.lanes):
                for clock in range(start, tail):
                    entry = dump.entry(clock, track, lane)
                    if entry["head"] or entry["void"] or entry["erase"] or entry["first"]:
                        continue
                    history = [dump.entry(clock - k, track, lane) for k in range(1, dump.mem + 1)]
                    if any(h is None or h["void"] for h in history):
                        continue
                    reference = MAIN_TAP * decision(dump, clock, track, lane)
                    for k in range(1, dump.mem + 1):
                        reference += dump.gpr[start, track, k - 1] * decision(dump, clock - k, track, lane)
                    error = sat(residual(dump, taps, clock, track, lane, state) - reference, ERR_W)
                    for neighbor in range(NEIGHBORS):
                        other = track - 1 if neighbor == 0 else track + 1
                        for k in range(TAPS):
                            total[neighbor, k] += error * iti_symbol(dump, clock + k - CENTER, other, lane, state)
            updated = defaultdict(int)
            for key in taps.keys() | total.keys():
                if first or setting["freeze"]:
                    updated[key] = taps[key]
                else:
                    updated[key] = sat(taps[key] + rnd(total[key], SHIFT_BASE + setting["shift"]), COEF_W)
            running[track] = updated
            updates[tail + latency, track] = updated
    return starts, pass_taps, updates


def expect_row_in(dump, run, clock, track, lane, taps, state):
    entry = dump.entry(clock, track, lane)
    if entry["void"]:
        return [1, entry["head"], entry["tail"], 1, 0, entry["erase"], 0]
    total = 0
    for neighbor in range(NEIGHBORS):
        other = track - 1 if neighbor == 0 else track + 1
        for k in range(TAPS):
            position = clock + k - CENTER
            if same_stream(dump, clock, position, lane):
                total += taps[neighbor, k] * iti_symbol(dump, position, other, lane, state)
    z = entry["z"]
    if not entry["first"] and dump.tracks > 1:
        z = sat(z - rnd(total, 6), EQ_W)
    apriori = sat(entry["le_col"] + entry["le_dec"], dump.llr_w + 1)
    return [1, entry["head"], entry["tail"], 0, z, entry["erase"], apriori]


def column_start(dump, clock):
    """Start state on the column stage while the entry of this clock is on rd_late."""
    return dump.col_start[clock + LATE_DELAY]


def expect_column(dump, run, clock, lane):
    tracks, llr_w = dump.tracks, dump.llr_w
    entries = [dump.entry(clock, t, lane) for t in range(tracks)]
    if tracks == 1:
        le_row = entries[0]["le_row"]
        return [(0, le_row, int((le_row > 0) != (entries[0]["l_out"] > 0)))]
    observation, prior = [], []
    state = column_start(dump, clock)
    for t, entry in enumerate(entries):
        total = 64 * entry["z"]
        for k in range(1, dump.mem + 1):
            total -= 4 * dump.target[run, t, k - 1] * col_symbol(dump, clock - k, t, lane, state)
        for neighbor in range(NEIGHBORS):
            other = t - 1 if neighbor == 0 else t + 1
            if not 0 <= other < tracks:
                continue
            for k in (0, 1, 3, 4):
                total -= dump.taps[run, t, neighbor, k] * col_symbol(dump, clock + k - CENTER, other, lane, state)
        observation.append(sat(rnd(total, 4), 11))
        prior.append(sat(entry["le_row"] + entry["le_dec"], llr_w + 1))
    metric = []
    for path in range(1 << tracks):
        bits = [(path >> t) & 1 for t in range(tracks)]
        value = 0
        for t, entry in enumerate(entries):
            expected = 4 * MAIN * (2 * bits[t] - 1)
            for neighbor in range(NEIGHBORS):
                other = t - 1 if neighbor == 0 else t + 1
                if 0 <= other < tracks:
                    expected += dump.taps[run, t, neighbor, CENTER] * (2 * bits[other] - 1)
            if not entry["erase"]:
                value -= dump.scale[run] * (observation[t] - expected) ** 2
            value += bits[t] * (prior[t] << 16)
        metric.append(value)
    results = []
    for t, entry in enumerate(entries):
        best = [max(m for h, m in enumerate(metric) if (h >> t) & 1 == b) for b in (0, 1)]
        le_col = satl(rnd(best[1] - best[0] - (prior[t] << 16), 16), llr_w)
        l_out = satl(entry["le_row"] + le_col, llr_w)
        results.append((le_col, l_out, int((l_out > 0) != (entry["l_out"] > 0))))
    return results


def check(path):
    dump = Dump(path)
    passed = failed = 0
    write_delay = LATE_DELAY + (COL_LAT if dump.tracks > 1 else 1)
    expected = {}
    clocks = sorted({key[0] for key in dump.inputs})
    print(f"model: {dump.tracks} tracks, {dump.lanes} lanes, {len(clocks)} input clocks")
    starts, pass_taps, updates = adapt(dump) if dump.tracks > 1 else ([], {}, {})
    print(f"model: {len(starts)} passes, {len(updates)} tap updates")
    for clock in clocks:
        run = clock // dump.run_clocks
        start = max((c for c in starts if c <= clock), default=None)
        for lane in range(dump.lanes):
            for track in range(dump.tracks):
                if (clock, track, lane) in dump.inputs:
                    taps = pass_taps.get((start, track), defaultdict(int))
                    state = dump.iti_start.get(start, 0)
                    row_in = expect_row_in(dump, run, clock, track, lane, taps, state)
                    expected[clock + ITI_LAT, track, lane, "row_in"] = row_in
            entry = dump.entry(clock, 0, lane)
            if entry and not (entry["head"] or entry["tail"] or entry["void"]):
                for track, result in enumerate(expect_column(dump, run, clock, lane)):
                    expected[clock + write_delay, track, lane, "wb"] = [1, *result]
    for (clock, track, lane), word in sorted(dump.outputs.items()):
        w = dump.llr_w
        row_valid = int(word[0])
        if row_valid:
            got = [row_valid, int(word[1]), int(word[2]), int(word[3]), signed(int(word[4]), EQ_W),
                   int(word[5]), signed(int(word[6]), w + 1)]
            want = expected.pop((clock, track, lane, "row_in"), None)
            if got == want:
                passed += 1
            else:
                failed += 1
                print(f"model: clock {clock} track {track} lane {lane} row_in {got} expected {want}")
        if word[7] == "1":
            got = [1, signed(int(word[8]), w), signed(int(word[9]), w), int(word[10])]
            want = expected.pop((clock, track, lane, "wb"), None)
            if got == want:
                passed += 1
            else:
                failed += 1
                print(f"model: clock {clock} track {track} lane {lane} wb {got} expected {want}")
    seen = {(clock, track) for clock, track, _, _ in dump.next}
    for clock, track in sorted(seen | updates.keys()):
        got = {(n, k): dump.next.get((clock, track, n, k)) for n in range(NEIGHBORS) for k in range(TAPS)}
        want = updates.get((clock, track))
        if want is not None and all(got[key] == want[key] for key in got):
            passed += 1
        else:
            failed += 1
            print(f"model: clock {clock} track {track} taps_next {got} expected {want and dict(want)}")
    for key in sorted(expected):
        failed += 1
        print(f"model: no output for {key}")
    print(f"{passed} passed, {failed} failed")
    return failed == 0


def main():
    if len(sys.argv) == 2 and sys.argv[1] == "table":
        print_table()
        return 0
    if len(sys.argv) == 3 and sys.argv[1] == "check":
        return 0 if check(sys.argv[2]) else 1
    print("usage: model.py table | model.py check DUMP", file=sys.stderr)
    return 2


if __name__ == "__main__":
    sys.exit(main())
