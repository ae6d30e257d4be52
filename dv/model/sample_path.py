"""Sample path model from the ADC ports to the sector buffer writer"""

import copy

import numpy as np

from .eq2d import EQ_TAPS, Equalizer
from .fe import FE_LAT, FrontEnd
from .itr import ITR_LAT, ITR_LOOKAHEAD, PEER_DELAY, TimingRecovery
from .sync import LANES, Sync

GAIN_SUM_DELAY = 10
BASE_SUM_DELAY = 9
# Zero blocks ahead of the first ADC block: the ADC input register and the front end's latency
FILL_BLOCKS = 1 + FE_LAT

CFG_DEFAULT = dict(READERS=3, TRACKS=3, ISI_MEM=4, WINDOWS=8, LLR_W=6, MAX_SECTOR_BITS=36864)


def make_cfg(**fields):
    cfg = dict(CFG_DEFAULT)
    cfg.update({key.upper(): value for key, value in fields.items()})
    return cfg


def centre_reader(readers, tracks, t):
    """The reader nearest the centre of track t in the build's reader layout."""
    if tracks == 1:
        return (readers - 1) // 2
    if readers == tracks:
        return t
    return 0 if t == 0 else (readers - 1 if t == tracks - 1 else 1)


def track_readers(readers, tracks, t):
    """Mask of the readers whose erasure flags mark track t in the build's reader layout."""
    if tracks == 1:
        return (1 << readers) - 1
    if readers == tracks:
        return 1 << t
    table = {(3, 2): (0x3, 0x6), (4, 2): (0x7, 0xE), (4, 3): (0x3, 0x6, 0xC)}
    return table[(readers, tracks)][t]


def reader_source(readers, tracks, r):
    """Timing source of reader r: itself, or the outer reader that it follows."""
    if tracks > 1 and readers > tracks and 0 < r < readers - 1:
        return 0 if 2 * r < readers else readers - 1
    return r


def default_settings(cfg):
    """Reset values of the shadow set, in sol_set_t field names."""
    readers, tracks, mem = cfg["READERS"], cfg["TRACKS"], cfg["ISI_MEM"]
    eq = []
    for t in range(tracks):
        taps = np.zeros((readers, EQ_TAPS), dtype=np.int64)
        taps[centre_reader(readers, tracks, t), 4] = 0x100
        target = np.zeros(mem, dtype=np.int64)
        target[:2] = (0x20, 0x10)
        eq.append(dict(taps=taps, target=target, tap_shift=8, target_shift=8, tap_freeze=0,
                       target_freeze=0, readers=track_readers(readers, tracks, t)))
    iti = [dict(taps=np.zeros((2, 5), dtype=np.int64), load=0, shift=10, freeze=0) for _ in range(tracks)]
    return dict(
        fe=dict(asym=0, preamble_level=0, gain=0x400, gain_shift=8, gain_freeze=0, baseline=0, baseline_shift=8,
                baseline_freeze=0, ta_threshold=200, ta_hangover=16, ta_enable=0),
        itr=dict(step=0x11111, nominal=[0x10, 0x20, 0x10], kp_shift=5, ki_shift=5,
                 loop_freeze=0, acq_enable=1, kp_pre_shift=5, ki_pre_shift=4,
                 source=[reader_source(readers, tracks, r) for r in range(readers)]),
        sync=dict(pattern=0x069D, threshold=2, open=128, window=256),
        eq=eq,
        iti=iti,
        det=dict(sector_bits=2048, llr_scale=16, otf_passes=2, retry_passes=8, retry_round=2,
                 retry_enable=0),
    )


def merge(base, update):
    """Apply the registers written since the last arm to the shadow set."""
    result = copy.deepcopy(base)
    for key, value in update.items():
        if key in ("eq", "iti") and key in result:
            for t, entry in enumerate(value):
                if entry:
                    result[key][t].update(copy.deepcopy(entry))
        elif isinstance(value, dict) and key in result:
            result[key].update(copy.deepcopy(value))
        else:
            result[key] = copy.deepcopy(value)
    return result


def step_for_rate(rate):
    """NCO step (samples per bit, Q2.16) for a bit rate in units of the sample rate."""
    return int(round(65536.0 / rate))


FIXED_UNITS = dict(front_end=FrontEnd, timing=TimingRecovery, equalizer=Equalizer, dtype=np.int64)


def run_sample_path(cfg, adc, gate, pulse, settings_sequence=(), trace=False, units=None, held=None, skew_clears=(),
                    skew_loads=None, skew_log=None):
    """Run the sample path over a whole stimulus.

    settings_sequence holds one entry per sector pulse: None leaves the
    shadow set disarmed, and a dict (possibly empty) writes those fields into
    the shadow set and arms it. units swaps in other unit models, such as the
    double-precision ones. held is the ADC block that the unreset input
    register holds when reset ends (zeros if None). skew_clears are the clocks
    of the skew_clear pulses at sol_sync, counted like the trace clocks from
    the clock in which sol_fe takes block 0. skew_loads maps such a clock to
    the skews of a SYNC_SKEW write that ends in it, and skew_log, if a list,
    receives every change of the stored skews as (clock, skews, valid bits),
    counted the same way.
    """
    units = FIXED_UNITS if units is None else units
    value = units["dtype"]
    adc = np.asarray(adc, dtype=value)
    gate = np.asarray(gate, dtype=bool)
    pulse = np.asarray(pulse, dtype=bool)
    clocks, readers, _ = adc.shape
    tracks = cfg["TRACKS"]
    if readers != cfg["READERS"]:
        raise ValueError("adc reader count does not match the build")

    # Banks as the registers hold them
    shadow = default_settings(cfg)
    banks = [copy.deepcopy(shadow), copy.deepcopy(shadow)]
    banks_at_reset = banks[0]
    active = 0
    pulse_index = 0
    block_bank = np.zeros(clocks, dtype=np.int64)
    block_settings = [None] * clocks
    bank_pairs = [None] * clocks
    starts = []

    raised = []
    fronts = [units["front_end"]() for _ in range(readers)]
    timers = [units["timing"]() for _ in range(readers)]
    for r, timer in enumerate(timers):
        timer.reader = r
    fe_x = np.zeros((clocks, readers, LANES), dtype=value)
    fe_erase = np.zeros((clocks, readers, LANES), dtype=bool)
    gain_sums = np.zeros((FILL_BLOCKS + clocks, readers), dtype=value)
    base_sums = np.zeros((FILL_BLOCKS + clocks, readers), dtype=value)
    level_maxes = np.zeros((FILL_BLOCKS + clocks, readers), dtype=value)
    rebases = np.zeros((FILL_BLOCKS + clocks, readers), dtype=value)
    fe_baseline = np.zeros((clocks, readers), dtype=value)
    itr_blocks = [[None] * readers for _ in range(clocks)]
    flat_x = [[0] * (1 + LANES * FILL_BLOCKS) for _ in range(readers)]
    flat_e = [[False] * (1 + LANES * FILL_BLOCKS) for _ in range(readers)]
    fall = np.zeros(clocks, dtype=bool)
    previous_gate = False

    # Form every block's markers and bank
    for n in range(clocks):
        fall[n] = previous_gate and not gate[n]
        previous_gate = bool(gate[n])
        if pulse[n]:
            entry = settings_sequence[pulse_index] if pulse_index < len(settings_sequence) else None
            if entry is not None:
                shadow = merge(shadow, entry)
                active = 1 - active
                banks[active] = copy.deepcopy(shadow)
            starts.append(dict(clock=n, bank=active, settings=banks[active]))
            pulse_index += 1
        block_bank[n] = active
        block_settings[n] = banks[active]
        bank_pairs[n] = (banks[0], banks[1])

    def delayed_bank(c):
        # Bank of the block that leaves the timing recovery's delay line in clock c, 0 for its reset blocks
        return int(block_bank[c - ITR_LOOKAHEAD]) if c >= ITR_LOOKAHEAD else 0

    # Run the asperity detectors over the input register's block and every ADC block
    fill_settings = banks_at_reset
    held = np.zeros((readers, LANES), dtype=value) if held is None else np.asarray(held, dtype=value)
    for r in range(readers):
        fronts[r].detect(held[r], fill_settings["fe"])
        for n in range(clocks):
            fronts[r].detect(adc[n, r], block_settings[n]["fe"])

    def loop_sums(n, r):
        # Registered loop-error sums that the updates of front-end block n use, zero before the first fill block
        g_index = n - GAIN_SUM_DELAY
        b_index = n - BASE_SUM_DELAY
        sg = gain_sums[g_index + FILL_BLOCKS, r].item() if g_index >= -FILL_BLOCKS else 0
        sb = base_sums[b_index + FILL_BLOCKS, r].item() if b_index >= -FILL_BLOCKS else 0
        lm = level_maxes[b_index + FILL_BLOCKS, r].item() if b_index >= -FILL_BLOCKS else 0
        return sg, sb, lm

    # Resample the fill blocks whose windows hold only the pipeline's zeros
    fill_blocks = [[None] * readers for _ in range(FILL_BLOCKS)]
    for c in range(-FILL_BLOCKS, -2):
        _itr_block(c, readers, timers, flat_x, flat_e, False, False, fill_settings,
                   fill_blocks[c + FILL_BLOCKS], gain_sums, base_sums, level_maxes, rebases, 0)

    # Update the loops in the clocks whose stages hold no block yet, because the first loop errors can
    # reach the front end before the input register's block does
    for n in range(-FILL_BLOCKS + 1, -1):
        for r in range(readers):
            fronts[r].idle(fill_settings["fe"], *loop_sums(n, r))

    # Pass the input register's block through the front end as the last fill block
    for r in range(readers):
        x, erase = fronts[r].block(held[r], False, fill_settings["fe"], *loop_sums(-1, r))
        flat_x[r][-LANES:] = x
        flat_e[r][-LANES:] = erase
        rebases[FILL_BLOCKS - 1, r] = fronts[r].rebase
    _itr_block(-2, readers, timers, flat_x, flat_e, False, False, fill_settings,
               fill_blocks[-2 + FILL_BLOCKS], gain_sums, base_sums, level_maxes, rebases, 0)

    for n in range(clocks):
        settings = block_settings[n]

        # Front end of block n
        for r in range(readers):
            x, erase = fronts[r].block(adc[n, r], bool(pulse[n]), settings["fe"], *loop_sums(n, r))
            fe_x[n, r] = x
            fe_erase[n, r] = erase
            fe_baseline[n, r] = fronts[r].baseline
            rebases[n + FILL_BLOCKS, r] = fronts[r].rebase
            flat_x[r] += x
            flat_e[r] += erase

        # Timing recovery of block n - 1, whose window reaches into block n
        c = n - 1
        if c >= 0:
            _itr_block(c, readers, timers, flat_x, flat_e, bool(pulse[c]), bool(fall[c]),
                       block_settings[c], itr_blocks[c], gain_sums, base_sums, level_maxes, rebases, delayed_bank(c), raised)
        else:
            _itr_block(c, readers, timers, flat_x, flat_e, False, False, fill_settings,
                       fill_blocks[c + FILL_BLOCKS], gain_sums, base_sums, level_maxes, rebases, 0)

    # Raise no_estimate on the output clock after each block J without an estimate
    for index, r in raised:
        if 0 <= index < clocks and itr_blocks[index][r] is not None:
            itr_blocks[index][r]["no_estimate"] = True

    # Align the readers
    sync = Sync(readers)
    offset = FE_LAT + ITR_LAT
    clears = {int(clock) - offset for clock in skew_clears}
    loads = {int(clock) - offset: list(values) for clock, values in (skew_loads or {}).items()}
    for c in range(clocks + 64):
        if c < clocks - 1:
            per_reader = [(itr_blocks[c][r]["bits"], delayed_bank(c), itr_blocks[c][r].get("no_estimate", False))
                          for r in range(readers)]
            pair = bank_pairs[c]
        else:
            per_reader = [([], 0, False) for _ in range(readers)]
        sync_banks = [pair[0]["sync"], pair[1]["sync"]]
        sector_bits = [pair[0]["det"]["sector_bits"], pair[1]["det"]["sector_bits"]]
        sync.clock(c, per_reader, sync_banks, sector_bits, c in clears, loads.get(c))
    if skew_log is not None:
        skew_log.extend((clock + offset, stored, valid) for clock, stored, valid in sync.log)

    # Equalize every sector that reached the equalizer
    equalizer = units["equalizer"](tracks, readers, cfg["ISI_MEM"])
    records = []
    for index, start in enumerate(starts):
        sector = sync.history[index] if index < len(sync.history) else None
        records.append(_record(cfg, start, sector, equalizer, value))

    if not trace:
        return records

    # Count every trace clock from the clock in which sol_fe takes the block
    aligned = [dict(entry, clock=entry["clock"] + offset) for entry in sync.out]
    events = [(clock + offset, index, outcome) for clock, index, outcome in sync.events]
    return records, dict(
        fe_x=fe_x, fe_erase=fe_erase, fe_baseline=fe_baseline, rebase=rebases[FILL_BLOCKS:].copy(),
        fall=fall, bank=block_bank,
        itr=itr_blocks, fill=fill_blocks, aligned=aligned, events=events,
        latency=dict(fe=FE_LAT, itr=offset),
    )


def _itr_block(c, readers, timers, flat_x, flat_e, pulse, fall, block_settings, block_out,
               gain_sums, base_sums, level_maxes, rebases, bank, raised=None):
    settings = block_settings["itr"]
    first = LANES * (c + FILL_BLOCKS)
    row = c + FILL_BLOCKS

    # Give every reader the peers' loop corrections as the top-level register holds them
    peers = [timer.corr(c - PEER_DELAY) for timer in timers]
    for r in range(readers):
        timers[r].peers = peers
    for r in range(readers):
        # Take the window from the last sample of block c - 1 to the second of block c + 1
        window = flat_x[r][first:first + 7]
        erase_window = flat_e[r][first:first + 7]
        bits, (start, fall_mark) = timers[r].block(c, window, erase_window, pulse, fall, settings,
                                                   rebases[row, r].item())
        for i, bit in enumerate(bits):
            bit.setdefault("start", start and i == 0)
            bit.setdefault("fall", fall_mark and i == 0)
        block_out[r] = dict(bits=bits, bank=bank, no_estimate=False)
        if timers[r].no_estimate_block == c and raised is not None:
            raised.append((c + 1 - ITR_LAT, r))
        sg = 0
        sb = 0
        lm = 0
        for bit in bits:
            if bit["valid"]:
                sign = (bit["level"] > 0) - (bit["level"] < 0)
                sg += sign * bit["err"]
                sb += bit["err"]
                lm = max(lm, abs(bit["level"]))
        gain_sums[row, r] = sg
        base_sums[row, r] = sb
        level_maxes[row, r] = lm


def _record(cfg, start, sector, equalizer, value):
    settings = start["settings"]
    tracks = cfg["TRACKS"]
    readers = cfg["READERS"]
    n_bits = int(settings["det"]["sector_bits"])
    record = dict(
        kind="sync_fail",
        missing=[False] * readers,
        skew_fix=[False] * readers,
        no_estimate=[False] * readers,
        skew=[0] * readers,
        n=n_bits,
        z=None,
        erase=None,
        target=None,
        err_energy=None,
        sig_energy=None,
        erasures=None,
        det=copy.deepcopy(settings["det"]),
        iti=copy.deepcopy(settings["iti"]),
        sync_pattern=int(settings["sync"]["pattern"]),
        bank=start["bank"],
        pulse_clock=start["clock"],
    )
    if sector is None:
        record["kind"] = "abort"
        return record
    record["no_estimate"] = list(sector.no_estimate)
    if sector.start is not None:
        record["missing"] = list(sector.missing)
        record["skew_fix"] = list(sector.skew_fix)
        record["skew"] = list(sector.skew)
        record["start"] = list(sector.start)
    record["words_delivered"] = sector.popped
    record["found_reported"] = sector.found_reported
    if sector.outcome == "sync_fail":
        return record
    if sector.popped:
        y = np.array([[[w[r][i][0] for i in range(LANES)] for r in range(readers)] for w in sector.words],
                     dtype=value)
        erase = np.array([[[w[r][i][1] for i in range(LANES)] for r in range(readers)] for w in sector.words],
                         dtype=bool)
        words_seen = None if sector.outcome == "ok" else sector.popped
        result = equalizer.sector(y, erase, sector.n, sector.bank, settings["eq"], words_seen)
        if sector.outcome == "ok":
            record.update(result)
    record["kind"] = "ok" if sector.outcome == "ok" else "abort"
    return record
