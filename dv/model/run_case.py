"""Stimulus and expected messages for one top-level test case"""

import argparse
import copy
import json
import math
import os
import sys
import time

import numpy as np
import yaml

if __package__ in (None, ""):
    sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
    __package__ = "dv.model"

from . import chan as channel  # noqa: E402
from . import detect, lifecycle, messages  # noqa: E402
from . import sample_path  # noqa: E402

RESET_LINES = 8
IDLE_LINES = 600
APB_SPACING = 3
APB_MARGIN = 12
ARM_SETTLE = 4
DRAIN_CLOCKS = 3000
TIMEOUT_FACTOR = 3

CFG_DEFAULT = dict(READERS=3, TRACKS=3, ISI_MEM=4, WINDOWS=8, LLR_W=6, MAX_SECTOR_BITS=36864)

ARM = 0x010
SYNC_SKEW_CLEAR = 0x14C
SYNC_SKEW = 0x150
SYNC_SKEW_VALID = 0x154
SKEW_W = 8
# Clocks that a stored skew read keeps away from any change, because the line to clock count may be one off
SKEW_READ_MARGIN = 16
ID = 0x000
ID_VALUE = 0x534F0100
IRQ_STATUS = 0x020
IRQ_ENABLE = 0x024
SECTORS = 0x030
OVERRUNS = 0x034
VERDICTS = 0x038
STAT_DROPS = 0x03C
STAT_LEVEL = 0x040
RESET_CLEARED = (ARM, IRQ_STATUS, SECTORS, OVERRUNS, STAT_DROPS, STAT_LEVEL)
RESET_SHADOW_CHECKS = 6
MISMATCH = 1 << 6
IRQ_BEFORE_RESET = 0x7F
IRQ_AROUND_RESET = 0x55
RESET_VERDICT_TAG = 0xFF
TRACK_BASE = 0x400
TRACK_STRIDE = 0x200

SLOTS = 3

OP_WRITE = 0
OP_CHECK = 1
OP_POLL = 2


def log(message):
    print(f"run_case: {message}", flush=True)


# Shadow set at reset, as the register map gives it
def reset_settings(cfg):
    return sample_path.default_settings(cfg)


def u(value, width):
    return int(value) & ((1 << width) - 1)


def register_image(cfg, settings):
    """Every shadow register as address -> value."""
    fe, itr, sync, det = settings["fe"], settings["itr"], settings["sync"], settings["det"]
    regs = {
        0x100: u(fe["gain"], 12) | u(fe["gain_shift"], 4) << 16 | u(fe["gain_freeze"], 1) << 24,
        0x104: u(fe["baseline"], 8) | u(fe["baseline_shift"], 4) << 16 | u(fe["baseline_freeze"], 1) << 24,
        0x108: u(fe["asym"], 8) | u(fe["preamble_level"], 8) << 16,
        0x10C: u(fe["ta_threshold"], 10) | u(fe["ta_hangover"], 10) << 16 | u(fe["ta_enable"], 1) << 31,
        0x120: u(itr["step"], 18),
        0x124: u(itr["nominal"][0], 8) | u(itr["nominal"][1], 8) << 8 | u(itr["nominal"][2], 8) << 16,
        0x128: (u(itr["kp_shift"], 4) | u(itr["ki_shift"], 4) << 8 | u(itr["loop_freeze"], 1) << 16
                | u(itr["acq_enable"], 1) << 24),
        0x12C: u(itr["kp_pre_shift"], 4) | u(itr["ki_pre_shift"], 4) << 8,
        0x130: sum(u(source, 2) << (2 * r) for r, source in enumerate(itr["source"])),
        0x140: u(sync["pattern"], 16),
        0x144: u(sync["threshold"], 2),
        0x148: u(sync["open"], 10) | u(sync["window"], 10) << 16,
        0x160: u(det["sector_bits"], 16),
        0x164: u(det["llr_scale"], 8),
        0x168: (u(det["otf_passes"], 4) | u(det["retry_passes"], 4) << 8 | u(det["retry_round"], 4) << 16
                | u(det["retry_enable"], 1) << 24),
    }
    for t in range(cfg["TRACKS"]):
        base = TRACK_BASE + TRACK_STRIDE * t
        eq, iti = settings["eq"][t], settings["iti"][t]
        taps = np.asarray(eq["taps"]).reshape(cfg["READERS"], 10)
        for r in range(cfg["READERS"]):
            for k in range(10):
                regs[base + 0x40 * r + 4 * k] = u(taps[r][k], 10)
        for m in range(cfg["ISI_MEM"]):
            regs[base + 0x100 + 4 * m] = u(eq["target"][m], 8)
        regs[base + 0x120] = (u(eq["tap_shift"], 4) | u(eq["target_shift"], 4) << 8 | u(eq["tap_freeze"], 1) << 16
                              | u(eq["target_freeze"], 1) << 17)
        regs[base + 0x124] = u(eq["readers"], cfg["READERS"])
        iti_taps = np.asarray(iti["taps"]).reshape(2, 5)
        for n in range(2):
            for k in range(5):
                regs[base + 0x140 + 0x20 * n + 4 * k] = u(iti_taps[n][k], 8)
        regs[base + 0x180] = u(iti["shift"], 4) | u(iti["freeze"], 1) << 16 | u(iti["load"], 1) << 24
    return regs


class ApbScript:
    def __init__(self):
        self.lines = []
        self.next_free = 0

    def access(self, cycle, op, addr, data=0, mask=0xFFFFFFFF):
        cycle = max(cycle, self.next_free)
        self.lines.append(f"{cycle} {op} {addr:03x} {data & 0xFFFFFFFF:08x} {mask:08x}")
        self.next_free = cycle + APB_SPACING
        return cycle

    def write(self, path):
        with open(path, "w") as handle:
            handle.write("\n".join(self.lines) + ("\n" if self.lines else ""))


def skew_word(skews):
    """SYNC_SKEW as written or read, reader r's skew in bits 8r + 7 to 8r."""
    return sum(u(value, SKEW_W) << (SKEW_W * r) for r, value in enumerate(skews))


def program_sector(script, cfg, shadow_regs, settings, earliest, pulse_line, label, skew_clear=False,
                   skew_load=None, skew_read=False, byte_lanes=False):
    """Write the registers that differ from the shadow set, then arm, all before the pulse.

    With byte_lanes, a write strobes only the byte lanes that differ, so the other fields keep the values
    that the design holds, its reset values included.

    Returns the number of shadow writes and the lines of the stored skew accesses: clear and load (a line or
    None) and read, a list of (script line index, line, address) whose data is filled in from the model.
    """
    wanted = register_image(cfg, settings)
    changed = [(addr, value) for addr, value in sorted(wanted.items()) if shadow_regs.get(addr) != value]
    extra = int(skew_clear) + int(skew_load is not None) + 2 * int(skew_read)
    start = max(earliest, script.next_free)
    finish = start + APB_SPACING * (len(changed) + 1 + extra) + 2
    if finish + APB_MARGIN > pulse_line:
        raise ValueError(f"{label}: {len(changed)} register writes do not fit before the pulse at line {pulse_line}")
    cycle = start
    for addr, value in changed:
        lanes = 0xFFFFFFFF
        if byte_lanes:
            differ = value ^ shadow_regs[addr]
            lanes = sum(0xFF << (8 * b) for b in range(4) if (differ >> (8 * b)) & 0xFF)
        cycle = script.access(cycle, OP_WRITE, addr, value, lanes)
        shadow_regs[addr] = value

    # Clear, load and read the stored skews just before the pulse, after the sector before has stored its own
    lines = dict(clear=None, load=None, read=[])
    cycle = max(cycle, pulse_line - APB_MARGIN - (extra + 1) * APB_SPACING - 2)
    if skew_clear:
        cycle = lines["clear"] = script.access(cycle, OP_WRITE, SYNC_SKEW_CLEAR, 1)
    if skew_load is not None:
        if len(skew_load) != cfg["READERS"]:
            raise ValueError(f"{label}: skew_load needs {cfg['READERS']} skews")
        cycle = lines["load"] = script.access(cycle, OP_WRITE, SYNC_SKEW, skew_word(skew_load))
    if skew_read:
        for addr in (SYNC_SKEW, SYNC_SKEW_VALID):
            cycle = script.access(cycle, OP_CHECK, addr, 0)
            lines["read"].append((len(script.lines) - 1, cycle, addr))
    script.access(cycle, OP_WRITE, ARM, 1)
    return len(changed), lines


def fill_skew_reads(script, reads, skew_log, first, readers, writes=()):
    """Put the model's stored skews and valid bits into the script's reads of SYNC_SKEW and SYNC_SKEW_VALID.

    A read is refused when a sector changes the stored skews within SKEW_READ_MARGIN clocks of it, because
    its data would then hang on the exact clock of the access. The case's own clears and loads (writes) end
    before the read starts on the bus.
    """
    for index, line, addr in reads:
        clock = line - RESET_LINES - first - 1
        near = [entry for entry in skew_log if abs(entry[0] - clock) < SKEW_READ_MARGIN and entry[0] not in writes]
        if near:
            raise ValueError(f"the stored skew read at line {line} lies within {SKEW_READ_MARGIN} clocks of a change")
        stored, valid = [0] * readers, [False] * readers
        for logged, logged_stored, logged_valid in skew_log:
            if logged < clock:
                stored, valid = logged_stored, logged_valid
        data = skew_word(stored) if addr == SYNC_SKEW else sum(int(bit) << r for r, bit in enumerate(valid))
        at, op, address, _, mask = script.lines[index].split()
        script.lines[index] = f"{at} {op} {address} {data:08x} {mask}"
        log(f"stored skew read at line {line}: {addr:03x} = {data:08x} (skews {stored}, valid {valid})")


def reset_accesses(script, cfg, kind, assert_line, release_line, rewritten):
    """Place the register access that is in its access phase at the first clock edge after reset, and the
    checks that follow it.

    The access is held through reset and completes one clock later, and a held write is read back by the
    register master. No sector can finish in the clocks that follow, so the counters, the statistics queue,
    ARM and the interrupt status read 0, and the shadow registers written before reset read their reset
    values. The verdict offered after reset must be counted and must not raise MISMATCH, because
    RETRY_ENABLE is clear after reset.
    """
    starts = dict(write_in_progress=assert_line - 1, write_in_reset=assert_line + 2,
                  write_at_release=release_line - 1, read_at_release=release_line - 1)
    if kind not in starts:
        raise ValueError(f"unknown register access around reset: {kind}")
    if kind == "read_at_release":
        placed = script.access(starts[kind], OP_CHECK, IRQ_ENABLE, 0)
    else:
        placed = script.access(starts[kind], OP_WRITE, IRQ_ENABLE, IRQ_AROUND_RESET)
    if placed != starts[kind]:
        raise ValueError(f"the {kind} access cannot start at line {starts[kind]}, the bus is busy until {placed}")
    script.next_free = release_line + 8
    for addr in RESET_CLEARED:
        script.access(release_line + 8, OP_CHECK, addr, 0)
    for addr, value in rewritten[:RESET_SHADOW_CHECKS]:
        script.access(release_line + 8, OP_CHECK, addr, value)
    script.access(release_line + 8, OP_POLL, VERDICTS, cfg["TRACKS"])
    script.access(release_line + 8, OP_CHECK, IRQ_STATUS, 0, MISMATCH)


def channel_from_case(cfg, case):
    fields = dict(case.get("channel", {}))
    fields.setdefault("readers", cfg["READERS"])
    fields.setdefault("tracks", cfg["TRACKS"])
    asperities = [tuple(item) for item in fields.pop("asperities", [])]
    chan = channel.Channel(**fields)
    chan.asperities = asperities
    return chan


def sectors_from_case(case, tracks=3):
    defaults = dict(case.get("sector", {}))
    sectors = []
    for entry in case.get("sectors", [{}]):
        fields = dict(defaults)
        fields.update(entry or {})
        fields.pop("settings", None)
        fields.pop("verdict", None)
        fields.pop("skew_clear", None)
        fields.pop("skew_load", None)
        fields.pop("skew_read", None)
        pattern = fields.pop("pattern", None)
        if pattern is not None:
            # Repeat a written bit pattern on every track
            n = int(fields.get("n", channel.Sector.n))
            fields["data"] = np.resize(np.asarray(pattern, dtype=np.int8), (tracks, n))
        sectors.append(channel.Sector(**fields))
    return sectors


def sector_settings(cfg, case, chan, sectors):
    """Full shadow set for every sector, or None where the case leaves the pulse unarmed."""
    base = reset_settings(cfg)
    matched = case.get("matched", True)
    if matched:
        options = matched if isinstance(matched, dict) else {}
        base = sample_path.merge(base, channel.matched_settings(chan, mem=cfg["ISI_MEM"], **options))
    start = case.get("eq_start")
    if start:
        # Load a lone centre tap per track, which suits any build's reader layout
        lone = channel.lone_tap_settings(chan, int(start["tap"]), start["target"], mem=cfg["ISI_MEM"])
        freeze = int(start.get("freeze", 0))
        for entry in lone["eq"]:
            entry.update(tap_freeze=freeze, target_freeze=freeze)
        base = sample_path.merge(base, lone)
    base = sample_path.merge(base, case.get("settings", {}))
    result = []
    current = base
    entries = case.get("sectors", [{}])
    for index, sector in enumerate(sectors):
        entry = (entries[index] or {}) if index < len(entries) else {}
        update = entry.get("settings", {})
        if update == "unarmed":
            result.append(None)
            continue
        current = sample_path.merge(current, update)
        current["det"]["sector_bits"] = sector.n
        result.append(copy.deepcopy(current))
    return result


def detect_records(cfg, records, tag_start, gates):
    """Run the detection model on every sector record and give the round-0 outcomes in tag order."""
    outcomes = []
    tag = tag_start
    running = np.zeros((cfg["TRACKS"], 2, detect.ITI_TAPS), dtype=np.int64)
    for index, (record, gate) in enumerate(zip(records, gates)):
        if not gate:
            continue
        kind = record["kind"]
        outcome = dict(tag=tag, kind=kind, missing=record.get("missing", []), record=record, index=index)
        if kind == "ok":
            sector = dict(n=record["n"], z=np.asarray(record["z"]), erase=np.asarray(record["erase"]),
                          target=np.asarray(record["target"]).reshape(cfg["TRACKS"], cfg["ISI_MEM"]),
                          det=record["det"], iti=[np.asarray(x["taps"]).reshape(2, 5) for x in record["iti"]],
                          iti_set=record["iti"], sync_pattern=record["sync_pattern"])
            started = time.time()
            result = detect.detect_sector(cfg, sector, running=running)
            running = result["running"]
            outcome["l_out"] = result["l_out"]
            outcome["trace"] = result["trace"]
            outcome["passes"] = result["passes"]
            outcome["running"] = result["running"]
            log(f"tag {tag}: {record['n']} bits, {result['passes']} passes, "
                f"{time.time() - started:.1f} s")
        else:
            log(f"tag {tag}: {kind}")
        outcomes.append(outcome)
        tag += 1
    return outcomes


def write_traces(cfg, outcomes, out_dir):
    """Row outputs and column write-backs of every pass, per lane in segment order."""
    mask = (1 << cfg["LLR_W"]) - 1
    for t in range(cfg["TRACKS"]):
        with open(os.path.join(out_dir, f"row_t{t}.txt"), "w") as row_file, \
                open(os.path.join(out_dir, f"wb_t{t}.txt"), "w") as wb_file, \
                open(os.path.join(out_dir, f"row_in_t{t}.txt"), "w") as in_file:
            for outcome in outcomes:
                if outcome["kind"] != "ok":
                    continue
                n = outcome["record"]["n"]
                seg = detect.SUB_BLOCK * detect.segment_size(cfg, n)
                apri_mask = (1 << (cfg["LLR_W"] + 1)) - 1
                for result in outcome["trace"]:
                    row_in = result["row_in"]
                    for e in range(row_in["z"].shape[2]):
                        for w in range(cfg["WINDOWS"]):
                            word = (int(row_in["erase"][t, w, e]) << (detect.EQ_W + cfg["LLR_W"] + 1)
                                    | (int(row_in["z"][t, w, e]) & 0xFF) << (cfg["LLR_W"] + 1)
                                    | (int(row_in["apriori"][t, w, e]) & apri_mask))
                            in_file.write(f"{w} {word:x}\n")
                    for w in range(cfg["WINDOWS"]):
                        for e in np.flatnonzero(result["row_given"][w]):
                            row_file.write(f"{w} {int(result['le_row_lanes'][t, w, e]) & mask:x}\n")
                        for p in range(seg * w, min(seg * (w + 1), n)):
                            wb = (int(result["le_col"][t, p]) & mask) << cfg["LLR_W"] | (int(result["l_out"][t, p]) & mask)
                            wb_file.write(f"{w} {wb:x}\n")


def bit_errors(outcomes, truth):
    report = []
    for outcome, sector_truth in zip(outcomes, truth):
        if outcome["kind"] != "ok":
            continue
        decided = (outcome["l_out"] > 0).astype(np.int64)
        data = np.asarray(sector_truth["data"])[:, :decided.shape[1]]
        report.append(int((decided != data).sum()))
    return report


def write_last_samples(path, generated, idle):
    """Stimulus line of the last sample of every sector that gets a tag, the one that holds its last data
    bit at the latest reader. Sectors the model aborts are listed too, so that the testbench fails them."""
    tag = 0
    with open(path, "w") as handle:
        for truth in generated["sectors"]:
            pulse_clock = truth["pulse_clock"]
            if pulse_clock is None or not generated["gate"][pulse_clock]:
                continue
            sample = int(np.ceil(np.asarray(truth["bit_time"])[:, -1].max()))
            handle.write(f"{tag} {RESET_LINES + idle + sample // channel.LANES}\n")
            tag += 1


def due_sectors(case, truth, settings):
    """Whether the case means each pulsed sector to deliver decisions, from the case alone.

    A sector is not due when the gate falls before its last bit, when its mark differs from the
    programmed pattern, or when the stalled sink leaves it no slot or the case says it overruns.
    """
    due = []
    pattern = None
    slots_left = SLOTS if case.get("sink", {}).get("holds_every_slot") else None
    overruns = set((case.get("lifecycle") or {}).get("overrun", []))
    for index, (sector, entry) in enumerate(zip([s for s in truth if s["pulse_clock"] is not None], settings)):
        if entry is not None:
            pattern = int(entry["sync"]["pattern"])
        ok = sector["gate_fall"] is None or sector["gate_fall"] >= sector["n"]
        ok = ok and pattern is not None and sector["sync"] == pattern
        if ok and slots_left is not None:
            ok = slots_left > 0
            slots_left -= 1
        due.append(ok and index not in overruns)
    return due


def write_written_bits(cfg, out_dir, truth, segments, gate, pulse_clocks, due):
    """Data bits of every sector that takes a tag, per track, keyed by reset epoch and tag.

    A sector is marked due when it must deliver decisions. Sectors before a reset never are,
    because the reset may cut their messages.
    """
    pulsed = [sector for sector in truth if sector["pulse_clock"] is not None]
    if len(pulsed) != len(pulse_clocks):
        raise ValueError(f"{len(pulse_clocks)} sector pulses for {len(pulsed)} pulsed sectors")
    for t in range(cfg["TRACKS"]):
        with open(os.path.join(out_dir, f"bits_t{t}.txt"), "w") as handle:
            for epoch, (_, _, indices) in enumerate(segments):
                tag = 0
                last = epoch == len(segments) - 1
                for index in indices:
                    if not gate[pulse_clocks[index]]:
                        continue
                    data = np.asarray(pulsed[index]["data"][t], dtype=np.int64).reshape(-1, messages.BEAT_LLRS)
                    handle.write(f"S {epoch} {tag % 256} {len(data)} {int(last and due[index])}\n")
                    for row in data:
                        handle.write(f"{int(sum(int(b) << i for i, b in enumerate(row))):02x}\n")
                    tag += 1


def build(case_path, out_dir, overrides=None, seed=None):
    with open(case_path) as handle:
        case = yaml.safe_load(handle) or {}
    cfg = dict(CFG_DEFAULT)
    cfg.update(case.get("build", {}))
    cfg.update(overrides or {})
    out_dir = os.path.abspath(out_dir)
    os.makedirs(out_dir, exist_ok=True)
    seed = int(case.get("seed", 1) if seed is None else seed)
    log(f"{os.path.basename(case_path)} with {json.dumps(cfg)} seed {seed}")

    # Channel stimulus
    chan = channel_from_case(cfg, case)
    sectors = sectors_from_case(case, cfg["TRACKS"])
    for sector in sectors:
        if sector.n < detect.min_sector_bits(cfg):
            raise ValueError(f"sector of {sector.n} bits is below the minimum for WINDOWS {cfg['WINDOWS']}")
    generated = channel.generate(chan, sectors, seed=seed)
    adc = np.asarray(generated["adc"], dtype=np.int64)
    gate = np.asarray(generated["gate"], dtype=bool)
    pulse = np.asarray(generated["pulse"], dtype=bool)
    idle = int(case.get("idle", IDLE_LINES))
    adc = np.concatenate([np.zeros((idle,) + adc.shape[1:], dtype=np.int64), adc])
    gate = np.concatenate([np.zeros(idle, dtype=bool), gate])
    pulse = np.concatenate([np.zeros(idle, dtype=bool), pulse])
    clocks = adc.shape[0]
    log(f"{len(sectors)} sectors over {clocks} clocks")

    settings = sector_settings(cfg, case, chan, sectors)
    pulse_clocks = [int(c) for c in np.flatnonzero(pulse)]

    # Reset in mid-traffic, released right before a chosen pulse or asserted a number of clocks after one
    reset = case.get("reset")
    rst_n = np.ones(clocks, dtype=bool)
    release = None
    if reset:
        if "release_at_sector" in reset:
            release = pulse_clocks[int(reset["release_at_sector"])]
            asserted = release - int(reset["length"])
        else:
            asserted = pulse_clocks[int(reset["assert_at_sector"])] + int(reset["offset"])
            release = asserted + int(reset["length"])
        if not 0 < asserted < release < clocks:
            raise ValueError(f"reset from clock {asserted} to {release} does not fit the {clocks} clocks")
        rst_n[asserted:release] = False

    # Sample path, before and after a reset
    script = ApbScript()
    script.access(RESET_LINES + 1, OP_CHECK, ID, ID_VALUE)
    spec = case.get("lifecycle")
    if spec and spec.get("irq"):
        script.access(RESET_LINES + 1, OP_WRITE, IRQ_ENABLE, 0x7F)
        script.access(RESET_LINES + 1, lifecycle.OP_IRQ, 0, 0)
    if reset:
        script.access(RESET_LINES + 1, OP_WRITE, IRQ_ENABLE, IRQ_BEFORE_RESET)
    shadow_regs = register_image(cfg, reset_settings(cfg))
    segments = []
    if release is None:
        segments.append((0, clocks, list(range(len(pulse_clocks)))))
    else:
        # A pulse sampled in reset is not taken
        segments.append((0, asserted, [i for i, c in enumerate(pulse_clocks) if c < asserted]))
        segments.append((release, clocks, [i for i, c in enumerate(pulse_clocks) if c >= release]))
        dropped = len(pulse_clocks) - len(segments[0][2]) - len(segments[1][2])
        log(f"reset from clock {asserted} to {release}, {dropped} sector pulses in reset")

    entries = case.get("sectors", [{}])
    expected = [[] for _ in range(cfg["TRACKS"])]
    all_outcomes = []
    traced_outcomes = []
    for number, (first, last, indices) in enumerate(segments):
        after_reset = number > 0
        if after_reset:
            reset_regs = register_image(cfg, reset_settings(cfg))
            rewritten = [(addr, reset_regs[addr]) for addr in sorted(reset_regs)
                         if shadow_regs[addr] != reset_regs[addr]]
            shadow_regs = reset_regs
            reset_accesses(script, cfg, reset.get("apb", "write_in_reset"), RESET_LINES + asserted,
                           RESET_LINES + release, rewritten)
        sequence = []
        clears = []
        loads = {}
        reads = []
        for position, index in enumerate(indices):
            line = RESET_LINES + pulse_clocks[index]
            entry = settings[index]
            if after_reset and position == 0 and pulse_clocks[index] == release:
                # Leave a pulse in the first clock after reset unarmed, which runs its sector from bank 0
                sequence.append(None)
                continue
            if entry is None:
                if any(key in (entries[index] or {}) for key in ("skew_clear", "skew_load", "skew_read")):
                    raise ValueError(f"sector {index}: the stored skews are written and read only before an armed pulse")
                sequence.append(None)
                continue
            previous = RESET_LINES + (pulse_clocks[index - 1] if position > 0 else first) + ARM_SETTLE
            options = (entries[index] or {}) if index < len(entries) else {}
            count, lines = program_sector(script, cfg, shadow_regs, entry, previous, line, f"sector {index}",
                                          bool(options.get("skew_clear")), options.get("skew_load"),
                                          bool(options.get("skew_read")), bool(case.get("byte_writes")))
            log(f"sector {index}: {count} register writes before line {line}")
            sequence.append(entry)

            # Count the clear and load pulses from the clock in which the front end takes the segment's first
            # block, one line after the input register has taken it. The load acts at the end of the access and
            # the registered clear one clock later. Both are written hundreds of clocks away from any mark
            # resolution, so a clock more or less on this count cannot change an outcome.
            if lines["clear"] is not None:
                clears.append(lines["clear"] + 2 - RESET_LINES - first - 1)
                log(f"sector {index}: stored skews cleared at line {lines['clear']}")
            if lines["load"] is not None:
                loads[lines["load"] + 1 - RESET_LINES - first - 1] = list(options["skew_load"])
                log(f"sector {index}: stored skews {options['skew_load']} loaded at line {lines['load']}")
            reads += lines["read"]
        started = time.time()
        # Start every segment from a cleared ADC input register, which reset clears
        extra = dict(skew_clears=clears) if clears else {}
        skew_log = []
        records = sample_path.run_sample_path(cfg, adc[first:last], gate[first:last], pulse[first:last], sequence,
                                              skew_loads=loads, skew_log=skew_log, **extra)
        log(f"sample path: {len(records)} records in {time.time() - started:.1f} s")
        fill_skew_reads(script, reads, skew_log, first, cfg["READERS"], set(clears) | set(loads))
        final_skews = (first, last, skew_log)
        gates = [bool(gate[pulse_clocks[index]]) for index in indices]
        outcomes = detect_records(cfg, records, 0, gates)
        if case.get("sink", {}).get("holds_every_slot"):
            # The sink stalls past the last sector, so the first SLOTS data sectors keep their slots and
            # every later one overruns.
            held = 0
            for outcome in outcomes:
                if outcome["kind"] == "ok":
                    held += 1
                    if held > SLOTS:
                        outcome["kind"] = "overrun"
                        log(f"tag {outcome['tag']}: overrun while the sink stalls")
        all_outcomes.extend(outcomes)
        traced_outcomes = outcomes if after_reset else traced_outcomes + outcomes
        per_track = messages.sector_messages(cfg, outcomes)
        for t in range(cfg["TRACKS"]):
            if after_reset:
                expected[t].append("reset")
            expected[t].extend(per_track[t])


    # Retry rounds, verdicts, cuts, overruns and statistics
    if spec:
        if reset:
            raise ValueError("a lifecycle case cannot have a reset")
        lines = [RESET_LINES + c for c in pulse_clocks]
        planned = lifecycle.plan(cfg, case, all_outcomes, generated["sectors"], lines, settings)
        expected = planned["expected"]
        lifecycle.apb_checks(script, spec, planned, script.next_free)
        messages.write_stats(os.path.join(out_dir, "stats.txt"), planned["stats"])

    # Read the stored skews once more after the other checks, at the earliest at the end of the stimulus
    if case.get("skew_read_at_end"):
        first, last, skew_log = final_skews
        reads = []
        for addr in (SYNC_SKEW, SYNC_SKEW_VALID):
            line = script.access(RESET_LINES + last - 1, OP_CHECK, addr, 0)
            reads.append((len(script.lines) - 1, line, addr))
        fill_skew_reads(script, reads, skew_log, first, cfg["READERS"])

    # Stimulus file
    with open(os.path.join(out_dir, "stim.txt"), "w") as handle:
        word_bits = 6
        lanes = adc.shape[2]
        for _ in range(RESET_LINES):
            handle.write("0 0 0 0\n")
        for c in range(clocks):
            word = 0
            for r in range(adc.shape[1]):
                for lane in range(lanes):
                    word |= (int(adc[c, r, lane]) & 0x3F) << (word_bits * (r * lanes + lane))
            handle.write(f"{int(rst_n[c]):x} {int(gate[c]):x} {int(pulse[c]):x} {word:x}\n")

    # Expected messages and verdicts
    for t in range(cfg["TRACKS"]):
        messages.write_expected(os.path.join(out_dir, f"exp_t{t}.txt"), expected[t])
        verdicts = planned["verdicts"][t] if spec else []
        if case.get("verdicts") == "pass":
            verdicts = [dict(tag=m.tag, round=0, **{"pass": 1}) for m in expected[t]
                        if m != "reset" and not m.one_beat]
        if reset:
            # Offer a pass verdict that answers no message in the first clock after reset
            verdicts.insert(0, dict(tag=RESET_VERDICT_TAG, round=0, after_reset=True, **{"pass": 1}))
        messages.write_verdicts(os.path.join(out_dir, f"verdict_t{t}.txt"), verdicts)
    script.write(os.path.join(out_dir, "apb.txt"))
    due = due_sectors(case, generated["sectors"], settings)
    write_written_bits(cfg, out_dir, generated["sectors"], segments, gate, pulse_clocks, due)

    # Trace only the sectors after the last reset, which the testbench compares from that reset on
    write_traces(cfg, traced_outcomes, out_dir)

    # Plusargs for the testbench
    sink = case.get("sink", {})
    plusargs = [f"+stim={out_dir}/stim.txt", f"+apb={out_dir}/apb.txt", f"+expected={out_dir}",
                f"+verdicts={out_dir}", f"+traces={out_dir}", f"+ready_pct={int(sink.get('ready_pct', 100))}",
                f"+timeout={TIMEOUT_FACTOR * (clocks + RESET_LINES) + 20000}", f"+drain={DRAIN_CLOCKS}"]
    if reset:
        plusargs.append("+ready_in_reset")
        if "during" in reset:
            plusargs.append(f"+reset_during={reset['during']}")
    if "bit_errors" in case:
        plusargs.append(f"+bit_errors={int(case['bit_errors'])}")
    if "least_confidence" in case:
        # Hold every decision to a fraction of the largest LLR, rounded up
        largest = (1 << (cfg["LLR_W"] - 1)) - 1
        plusargs.append(f"+llr_floor={math.ceil(float(case['least_confidence']) * largest)}")
    if spec:
        plusargs.append(f"+stats={out_dir}/stats.txt")
        plusargs.append(f"+verdict_gap_pct={int(spec.get('verdict_gap_pct', 20))}")
        if spec.get("scenarios"):
            plusargs.append("+expect_scenarios=" + ",".join(spec["scenarios"]))
    if "stall_until_sector" in sink:
        # Release the sink early enough that the held slots drain before the chosen sector's first bit
        until = pulse_clocks[int(sink["stall_until_sector"])] - int(sink.get("release_lead", 1200))
        sink = dict(sink, stall_from=0, stall_cycles=until)
        log(f"sink stalls until clock {until}")
    if "stall_from" in sink:
        plusargs.append(f"+stall_from={RESET_LINES + int(sink['stall_from'])}")
        plusargs.append(f"+stall_cycles={int(sink['stall_cycles'])}")
        if "stall_every" in sink:
            plusargs.append(f"+stall_every={int(sink['stall_every'])}")
    latency = case.get("latency")
    if latency and not reset:
        write_last_samples(os.path.join(out_dir, "last_sample.txt"), generated, idle)
        plusargs += [f"+last_sample={out_dir}/last_sample.txt", f"+latency_limit={int(latency['limit'])}",
                     f"+sector_clocks={int(latency['sector_clocks'])}"]
    with open(os.path.join(out_dir, "plusargs.txt"), "w") as handle:
        handle.write(" ".join(plusargs) + "\n")

    # Bit errors against the written data, which the sectors after a reset no longer line up with
    errors = [] if reset else bit_errors(all_outcomes, generated["sectors"])
    summary = dict(cfg=cfg, clocks=clocks, sectors=[dict(tag=o["tag"], kind=o["kind"], passes=o.get("passes", 0))
                                                    for o in all_outcomes], bit_errors=errors)
    with open(os.path.join(out_dir, "summary.json"), "w") as handle:
        json.dump(summary, handle, indent=1)
    log(f"expected messages written to {out_dir}, bit errors per sector {errors}")
    return summary


def main():
    parser = argparse.ArgumentParser(description="Make stimulus and expected files for one case")
    parser.add_argument("case")
    parser.add_argument("out_dir")
    parser.add_argument("--set", action="append", default=[], help="build field override, e.g. WINDOWS=2")
    args = parser.parse_args()
    overrides = {}
    for item in args.set:
        key, value = item.split("=")
        overrides[key.upper()] = int(value)
    build(args.case, args.out_dir, overrides)


if __name__ == "__main__":
    main()
