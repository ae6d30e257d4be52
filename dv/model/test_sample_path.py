"""Sample path model self-tests"""

import os
import sys

import numpy as np

if __package__ in (None, ""):
    sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    __package__ = "model"

from model import chan, float_path, lifecycle, sample_path, selftest  # noqa: E402
from model.eq2d import ACC_FRACTION, HALF, Equalizer  # noqa: E402
from model.fe import FE_W, REBASE_SPAN, REBASE_W, FrontEnd  # noqa: E402
from model.itr import ITR_LOOKAHEAD, RESET_CORR, LookAhead, TimingRecovery, angle, interpolate, wrap  # noqa: E402
from model.itr_trellis import Trellis, level_table  # noqa: E402
from model.sync import Sync, near_phase  # noqa: E402

FE_SET = dict(asym=0, preamble_level=0, gain=1024, gain_shift=8, gain_freeze=0, baseline=0, baseline_shift=8,
              baseline_freeze=0, ta_threshold=200, ta_hangover=3, ta_enable=0)
PATTERN = 0x069D


# Angle function
def test_angle_axes_and_diagonals():
    assert angle(100, 0) == (0, 0)
    assert angle(0, 100) == (0, 1)
    assert angle(-100, 0) == (0, 2)
    assert angle(0, -100) == (0, 3)
    assert angle(100, 100) == (512, 0)
    assert angle(100, -100) == (-512, 0)
    assert angle(0, 0) == (0, 0)


def test_angle_hand_computed():
    # a = 100 shifts by 6 to 6400, idx 72, RECIP 1311, t 512, w 256
    assert angle(100, 50) == (301, 0)
    assert angle(100, -50) == (-301, 0)
    # A quarter turn maps onto itself
    assert angle(-50, 100) == (301, 1)


def test_angle_close_to_atan():
    for re, im in [(2047, 300), (700, 650), (1200, -5), (33, 31), (-900, 400)]:
        exact = np.degrees(np.arctan2(im, re)) % 90.0
        exact = exact - 90.0 if exact > 45.0 else exact
        assert abs(angle(re, im)[0] - exact / 90.0 * 1024) <= 4


def test_wrap():
    assert wrap(511) == 511
    assert wrap(512) == -512
    assert wrap(768) == -256
    assert wrap(-513) == 511


# Farrow interpolator
def test_interpolator_hand_computed():
    assert interpolate([0, 10, 20, 30], 0) == 10
    assert interpolate([0, 10, 20, 30], 128) == 15
    assert interpolate([-1, 0, 1, 8], 128) == 0
    assert interpolate([100, 120, 127, 127], 255) == 127


def test_interpolator_saturates():
    assert interpolate([-128, 127, 127, -128], 128) == 127


# NCO
ITR_SET = dict(step=0x18000, nominal=[20, 40, 20], kp_shift=4, ki_shift=8, kp_pre_shift=4, ki_pre_shift=8,
               loop_freeze=0, acq_enable=0)


def slicer_timer(delay=0):
    # Take the decisions from the one-bit slicer, so that a block's bits leave with the block, and leave out
    # the delay line unless asked, so that block c is resampled in clock c
    timer = TimingRecovery(delay)
    timer.decisions = "slicer"
    return timer


def nco_run(settings, blocks, ted=None, aided=None):
    # A zero input keeps every timing error at zero unless one is planted
    timer = slicer_timer()
    result = []
    for c in range(blocks):
        bits, _ = timer.block(c, [0] * 7, [False] * 7, False, False, settings)
        if ted and c in ted:
            timer.ted_sums[c] = (ted[c], False)
        if aided and c in aided:
            timer.aided_sums[c] = (aided[c], True)
        result.append(([b["nco_instant"] - (c << 18) for b in bits], timer.phase, [b["slipped"] for b in bits]))
    return result


def test_nco_step_and_count():
    # Step 1.5 samples: three bits, then three, then two
    result = nco_run(ITR_SET, 3)
    assert result[0][0] == [0, 0x18000, 0x30000] and result[0][1] == 0x8000
    assert result[1][0] == [0x8000, 0x20000, 0x38000] and result[1][1] == 0x10000
    assert result[2][0] == [0x10000, 0x28000] and result[2][1] == 0


def test_nco_interpolates_ramp():
    # The window holds 0 .. 6, so a bit at time p reads p + 1, and each lane carries the bit before
    timer = slicer_timer()
    bits, _ = timer.block(0, list(range(7)), [False] * 7, False, False, dict(ITR_SET, step=0x10000))
    assert [b["y"] for b in bits] == [0, 1, 2, 3]
    assert timer.pending_y == 4


def test_nco_tracking_kick_clamps_at_zero():
    # An aided Z = 20000 from block 1 gives K = -20000 at block 9, which would cross the block start
    result = nco_run(dict(ITR_SET, step=0x14000), 10, aided={1: 20000})
    before = result[8][1]
    assert before - 20000 < 0
    assert result[9][0][0] == 0
    assert not any(result[9][2])


def test_nco_acquisition_kick_slips_and_aids():
    timer = slicer_timer()
    settings = dict(ITR_SET, step=0x14000)
    for c in range(8):
        timer.block(c, [0] * 7, [False] * 7, False, False, settings)

    # Make block 9 the acquisition block and give it a kick 100 past the block start
    timer.tracking = False
    timer.number = 30
    timer.acq = dict(c0=0, I=[0, 0], Q=[0, 0], step=0x14000, J=9, F=0, C=0, k=1, dropped=False)
    previous, _ = timer.block(8, [0] * 7, [False] * 7, False, False, settings)
    assert not any(b["valid"] for b in previous)
    timer.acq["C"] = timer.phase + 100
    bits, _ = timer.block(9, [0] * 7, [False] * 7, False, False, settings)
    assert bits[0]["slipped"]
    assert bits[0]["nco_instant"] - (9 << 18) == 0x14000 - 100
    assert timer.tracking and timer.acq is None
    assert timer.offset == 2 and timer.aiding

    # Every pending bit takes its preamble symbol, whatever the zero samples say
    first = 30 + len(previous)
    for i, bit in enumerate(bits):
        a, s1, s2 = (1 if (first + i + d + 2) % 4 < 2 else -1 for d in (-1, -2, -3))
        assert bit["dec"] == (a > 0)
        assert bit["level"] == 20 * a + 40 * s1 + 20 * s2
        assert bit["valid"]

    # Aiding ends at bit 128
    timer.number = 127
    bits, _ = timer.block(10, [0] * 7, [False] * 7, False, False, settings)
    assert bits[0]["dec"] == (1 if (127 - 1 + 2) % 4 < 2 else 0)
    # The slicer then decides alone, and zero samples leave v = -(h1 + 2 h2) * s1 - h2 * s2
    s1 = 2 * bits[0]["dec"] - 1
    s2 = 1 if (127 - 2 + 2) % 4 < 2 else -1
    for bit in bits[1:]:
        assert bit["dec"] == (-(40 + 2 * 20) * s1 - 20 * s2 >= 0)
        s2, s1 = s1, 2 * bit["dec"] - 1


def test_delay_line_holds_blocks_back():
    # The unit sends in every clock exactly what a unit without the delay line sends when it is given D zero
    # blocks of the bank at reset and then the same blocks, with their flags, markers and banks
    rng = np.random.default_rng(21)
    clocks = 80
    samples = rng.integers(-60, 60, 4 * (clocks + 2)).tolist()
    erase = [bool(v) for v in rng.random(4 * (clocks + 2)) < 0.05]
    plain = dict(ITR_SET, step=0x12345, nominal=[16, 32, 16])
    other = dict(plain, step=0x11111, nominal=[8, 32, 24])
    banks = [plain] * 30 + [other] * (clocks - 30)
    blocks = [(samples[4 * c:4 * c + 7], erase[4 * c:4 * c + 7], c in (12, 30), c == 45, banks[c])
              for c in range(clocks)]
    zero = ([0] * 7, [False] * 7, False, False, plain)
    delayed = TimingRecovery()
    direct = TimingRecovery(0)
    for c in range(clocks):
        got, _ = delayed.block(c, *blocks[c])
        want, _ = direct.block(c, *(blocks[c - ITR_LOOKAHEAD] if c >= ITR_LOOKAHEAD else zero))
        for bit in want:
            for key in ("instant", "nco_instant"):
                if bit[key] is not None:
                    bit[key] -= ITR_LOOKAHEAD << 18
        assert got == want, c
        assert delayed.phase == direct.phase
    assert sum(bit["start"] for bit in got) <= 1


def rebased_window(blocks, rebases, k, saturate=True, delay=ITR_LOOKAHEAD):
    """Window of block k as it leaves the delay line: every unflagged sample of block b less the rebase of block
    b + delay - 1, saturated, and the zero blocks of the reset in place of the blocks before block 0."""
    window, erase = (list(blocks[k][0]), list(blocks[k][1])) if k >= 0 else ([0] * 7, [False] * 7)
    for i in range(7):
        late = (4 * k - 1 + i) // 4 + delay - 1
        rebase = rebases[late] if 0 <= late < len(rebases) else 0
        if not erase[i]:
            window[i] -= rebase
            if saturate:
                window[i] = max(-(1 << (FE_W - 1)), min((1 << (FE_W - 1)) - 1, window[i]))
    return window, erase


def test_delay_line_rebases_the_block_entering_its_last_stage():
    # Each block leaves with the baseline of the block D - 1 behind it, its flagged samples untouched, and
    # the look-ahead still sees the samples as they arrived
    rng = np.random.default_rng(22)
    clocks = 90
    samples = rng.integers(-120, 120, 4 * (clocks + 2)).tolist()
    erase = [bool(v) for v in rng.random(4 * (clocks + 2)) < 0.1]
    rebases = rng.integers(-(1 << (REBASE_W - 1)), 1 << (REBASE_W - 1), clocks).tolist()
    settings = dict(ITR_SET, step=0x12345, nominal=[16, 32, 16])
    blocks = [(samples[4 * c:4 * c + 7], erase[4 * c:4 * c + 7], False, False, settings) for c in range(clocks)]
    delayed = TimingRecovery()
    direct = TimingRecovery(0)
    looked = []
    delayed.ahead.block = lambda clock, window, *rest: looked.append(list(window))
    saturated = 0
    for c in range(clocks):
        got, _ = delayed.block(c, *blocks[c], rebase=rebases[c])
        window, flags = rebased_window(blocks, rebases, c - ITR_LOOKAHEAD)
        saturated += sum(abs(v) in (127, 128) for v in window)
        want, _ = direct.block(c, window, flags, False, False, settings)
        for bit in want:
            for key in ("instant", "nco_instant"):
                if bit[key] is not None:
                    bit[key] -= ITR_LOOKAHEAD << 18
        assert got == want, c
        assert delayed.phase == direct.phase
        assert looked[c] == blocks[c][0]
    assert saturated > 20


def test_delay_line_starts_the_nco_at_the_marker():
    # The look-ahead and then, D clocks later, the NCO take p = 0 in the block whose marker starts
    # acquisition, so that the first bit of either lies at the start of the block
    timer = slicer_timer(ITR_LOOKAHEAD)
    settings = dict(ITR_SET, step=0x18000, acq_enable=1)
    for c in range(40):
        bits, _ = timer.block(c, [0] * 7, [False] * 7, c == 7, False, settings)
        if c == 7:
            assert timer.ahead.number == 3 and timer.ahead.phase == 0x8000
        if c == 7 + ITR_LOOKAHEAD:
            assert not timer.tracking and timer.acq["c0"] == c
            assert [b["nco_instant"] - (7 << 18) for b in bits] == [0, 0x18000, 0x30000]


def test_trellis_decisions_leave_fourteen_bits_late():
    # One sample per bit at mu 0 gives y = window[i + 1], so the sent y show which bit each lane holds,
    # and a start marker on block 3 rides with the first bit of that block
    timer = TimingRecovery(0)
    settings = dict(ITR_SET, step=0x10000)
    sent = []
    for c in range(10):
        window = [0] + [4 * c + i + 1 for i in range(4)] + [0, 0]
        bits, marks = timer.block(c, window, [False] * 7, c == 3, False, settings)
        assert marks == (False, False) and len(bits) == 4
        sent += bits
    assert [bit["y"] for bit in sent[14:]] == list(range(1, 27))
    assert [n for n, bit in enumerate(sent) if bit["start"]] == [12 + 14]


def test_trellis_tables_loaded_before_the_first_bits():
    # Block 0's bits reach the trellis six clocks after reset, when the level tables hold the nominal target,
    # so zero samples are decided as the alternating pattern whose levels are 0 from bit 1 on
    timer = TimingRecovery()
    sent = []
    for c in range(8):
        bits, _ = timer.block(c, [0] * 7, [False] * 7, False, False, dict(ITR_SET, step=0x10000, nominal=[16, 32, 16]))
        sent += bits
    assert [bit["level"] for bit in sent[14:20]] == [-64, -32, 0, 0, 0, 0]
    assert [bit["dec"] for bit in sent[14:20]] == [0, 1, 0, 1, 0, 1]


def test_trellis_detector_skips_aided_lanes():
    # The same bits give a timing error unless they were aided, whose pairs the aided detector took
    rng = np.random.default_rng(16)
    samples = rng.integers(-60, 60, 64).tolist()
    totals = []
    for aided in (False, True):
        timer = TimingRecovery()
        total = 0
        for c in range(16):
            entered = [dict(y=samples[4 * c + i], erase=False, aided=aided, known=1,
                            side=dict(start=False, fall=False, aided=aided, instant=0, nco_instant=0, slipped=False))
                       for i in range(4)]
            total += abs(timer._decide([], entered, True, [16, 32, 16]))
        totals.append(total)
    assert totals[0] > 0 and totals[1] == 0


def test_slicer_decides_from_two_samples():
    # The samples of bits n - 1 and n together carry the sign of bit n - 1
    timer = slicer_timer()
    settings = dict(ITR_SET, step=0x10000, nominal=[16, 32, 16])
    rng = np.random.default_rng(4)
    symbols = [-1, -1] + list(2 * rng.integers(0, 2, 40) - 1)
    ideal = [16 * symbols[n] + 32 * symbols[n - 1] + 16 * symbols[n - 2] for n in range(2, len(symbols))]

    # Pull down the samples of bits n with a[n] = -1 after a[n - 1] = +1, which a one-sample slicer gets wrong
    for j in range(2, len(ideal)):
        if symbols[j + 2] < 0 < symbols[j + 1]:
            ideal[j] -= 20
    samples = [0] + ideal + [0, 0]
    decided = []
    for c in range(len(ideal) // 4):
        bits, _ = timer.block(c, samples[4 * c:4 * c + 7], [False] * 7, False, False, settings)
        decided += [2 * b["dec"] - 1 for b in bits]
    assert decided[2:] == symbols[3:3 + len(decided) - 2]


def test_nco_kick_clamp():
    # The aided preamble's kick stops at half a sample and the output stream's at 1/64 sample
    result = nco_run(dict(ITR_SET, step=0x14000), 10, aided={1: -100000})
    assert result[9][0][0] == result[8][1] + (1 << 15)
    result = nco_run(dict(ITR_SET, step=0x14000), 10, ted={0: -100000})
    assert result[9][0][0] == result[8][1] + (1 << 10)
    result = nco_run(dict(ITR_SET, step=0x14000), 10, ted={0: 100000})
    assert result[9][0][0] == result[8][1] - (1 << 10)


def test_nco_parks_below_one_sample():
    result = nco_run(dict(ITR_SET, step=0x8000), 1)
    assert len(result[0][0]) == 4 and result[0][1] == 0


def resolve_acquisition(I, Q, prefix):
    # Resolve the windows of two tones with bit 89 in look-ahead block 30, whose first bits are 3c + 1
    ahead = LookAhead()
    ahead.acq = dict(c0=0, I=I, Q=Q, step=0x11111, nominal=[20, 40, 20], prefix=prefix, groups=7,
                     erased=[False, False], first={c: 3 * c + 1 for c in range(40)})
    ahead._resolve(30)
    return ahead.estimate


def test_acquisition_hand_computed():
    # Window tones at angle 0 against the target's -90 degrees, an exact half-bit error
    acq = resolve_acquisition([100, 100], [0, 0], (100, 0))
    assert (acq["th1"], acq["th2"], acq["th_ref"]) == (0, 0, 0)
    assert acq["m2"] == -512 and acq["dm"] == 0
    assert acq["J"] == 30 + 12 - ITR_LOOKAHEAD and acq["first_j"] == 67 and acq["F"] == 0
    assert acq["c0"] == ITR_LOOKAHEAD and acq["due"] == 42
    assert acq["C"] == -34952 and acq["shift"] == 0
    assert acq["k"] == 2


def test_acquisition_drift_and_wrap():
    acq = resolve_acquisition([1000, 1000], [0, 60], (1000, 0))
    dm = acq["dm"]
    assert dm == acq["th2"] > 0
    assert acq["F"] == -((dm * 0x11111 + 128) >> 8)
    raw = ((acq["m2"] * 0x11111 + 512) >> 10) + ((dm * 0x11111 * (2 * 67 - 155) + (1 << 16)) >> 17)
    assert acq["C"] == (raw - 0x11111 if raw > 0x11111 >> 1 else raw + 0x11111 if raw < -(0x11111 >> 1) else raw)


def test_acquisition_drift_limit():
    # Window 2 at 446 and 449/1024 bit past window 1, on either side of the limit of 448
    for sign in (1, -1):
        kept = resolve_acquisition([1000, 1000], [0, sign * 820], (1000, 0))
        assert kept["dm"] == sign * 446 and not kept["dropped"] and kept["F"] != 0, sign
        lost = resolve_acquisition([1000, 1000], [0, sign * 830], (1000, 0))
        assert lost["dm"] == sign * 449 and lost["dropped"] and lost["first_only"], sign
        assert lost["F"] == 0 and lost["C"] == 0 and lost["erased"] == [False, False], sign


def test_float_acquisition_drift_limit():
    for q, dropped in ((820, False), (830, True), (-830, True)):
        ahead = float_path.FloatLookAhead()
        ahead.acq = dict(c0=0, I=[1000.0, 1000.0], Q=[0.0, float(q)], step=0x11111 / 65536.0, erased=False,
                         nominal=(20, 40, 20), first={c: 3 * c + 1 for c in range(40)})
        ahead._resolve(30)
        assert ahead.estimate["dropped"] == dropped, q
        assert (ahead.estimate["F"] == 0.0) == dropped, q


def test_acquisition_kick_places_block_j():
    # A clean tone 0.4 % off the step puts the bit centres an eighth of its period after each peak, and the
    # kick and the preset of block J must place the NCO's bits there
    step = 0x11111
    for scale in (0.996, 1.004):
        for peak in (10.3, 11.6):
            period = 4.0 * step / 65536.0 * scale
            timer = slicer_timer(ITR_LOOKAHEAD)
            errors = []
            for c in range(90):
                times = np.arange(4 * c - 1, 4 * c + 6)
                window = [int(v) for v in np.round(40.0 * np.cos(2.0 * np.pi * (times - peak) / period))]
                bits, _ = timer.block(c, window, [False] * 7, c == 2, False, dict(ACQ_SET, step=step))
                acq = timer.ahead.last
                if acq is not None and c >= acq["due"]:
                    assert timer.aiding
                    for bit in bits:
                        x = (bit["nco_instant"] / 65536.0 - peak - period / 8.0) / (period / 4.0)
                        errors.append(x - round(x))
            assert len(errors) > 100 and max(abs(e) for e in errors) < 0.02, (scale, peak)


def preamble_timer():
    return slicer_timer(ITR_LOOKAHEAD)


def preamble_run(banks, starts, blocks=72, step=0x11111, erased=(), amplitude=40.0, timer=None, jump=0.0):
    """Drive one timer with a clean 2T tone, block c taking banks[c] and a start marker where starts says."""
    period = 4.0 * step / 65536.0
    timer = preamble_timer() if timer is None else timer
    trace = []
    for c in range(blocks):
        times = np.arange(4 * c - 1, 4 * c + 6)

        # Move the tone by jump bits from block 14 on, between the two windows
        phase = 2.0 * np.pi * times / period + 0.4 - np.where(times >= 56, jump * np.pi / 2.0, 0.0)
        window = [int(v) for v in np.round(amplitude * np.cos(phase))]
        settings = banks[c] if isinstance(banks, list) else banks
        erase = [bool(t // 4 in erased) for t in times]
        bits, _ = timer.block(c, window, erase, c in starts, False, dict(settings, step=step))
        acq = dict(timer.acq) if timer.acq is not None else None
        trace.append(dict(bits=bits, acq=acq, freq=timer.freq, tracking=timer.tracking, aiding=timer.aiding,
                          estimate=timer.ahead.last))
    return trace


ACQ_SET = dict(ITR_SET, nominal=[16, 32, 16], kp_shift=5, ki_shift=4, kp_pre_shift=5, ki_pre_shift=4, acq_enable=1)

# Look-ahead blocks of window 1 and window 2 for a start marker on block 2 at 3.75 bits a block
WINDOW_1_BLOCK = 5
WINDOW_2_BLOCK = 22


def block_j(trace):
    """Clock of block J of the last resolved acquisition, and its estimate."""
    acq = next(entry["estimate"] for entry in reversed(trace) if entry["estimate"] is not None)
    return acq["c0"] + acq["J"], acq


def test_acquisition_skips_an_erased_window():
    # An erased block inside window 1 leaves block J with no kick, no preset and no aided bit
    plain = preamble_run(ACQ_SET, {2})
    j, acq = block_j(plain)
    assert not any(acq["erased"]) and acq["groups"] == 7 and plain[j]["aiding"]
    trace = preamble_run(ACQ_SET, {2}, erased={WINDOW_1_BLOCK})
    j_erased, acq = block_j(trace)
    assert j_erased == j and acq["erased"] == [True, False] and acq["groups"] < 4
    assert acq["dropped"] and not acq["first_only"] and acq["F"] == 0 and acq["C"] == 0
    entry = trace[j]
    assert entry["tracking"] and not entry["aiding"] and entry["freq"] == 0
    assert not any(b["slipped"] for b in entry["bits"])
    assert not any(later["aiding"] for later in trace[j:])
    instants = [b["nco_instant"] for b in entry["bits"]]
    assert all(later - earlier == 0x11111 for earlier, later in zip(instants, instants[1:]))


def test_acquisition_erasure_between_the_windows_is_ignored():
    plain = preamble_run(ACQ_SET, {2})
    trace = preamble_run(ACQ_SET, {2}, erased={14})
    assert block_j(trace)[1]["C"] == block_j(plain)[1]["C"] and not block_j(trace)[1]["dropped"]


def test_acquisition_keeps_window_1_when_window_2_is_erased():
    # With window 2 erased, block J + 4 takes the kick from window 1 and lands where both windows put block J
    plain = preamble_run(ACQ_SET, {2})
    j, _ = block_j(plain)
    timer = preamble_timer()
    timer.peers = [RESET_CORR, dict(kick=0, freq=0, tracking=True, estimate=True)]
    trace = preamble_run(ACQ_SET, {2}, erased={WINDOW_2_BLOCK}, timer=timer)
    j_erased, acq = block_j(trace)
    assert j_erased == j and acq["erased"] == [False, True] and acq["groups"] == 7 and acq["first_only"]
    assert trace[j]["freq"] == 0 and not trace[j]["aiding"] and timer.no_estimate_block == j
    assert not any(entry["aiding"] for entry in trace[j:j + 4]) and trace[j + 4]["aiding"]
    assert not timer.corr(j + 4)["estimate"] and timer.corr(j + 4)["kick"] == 0

    # Compare the instants of block J + 4 with the two-window run's
    ours = [b["nco_instant"] for b in trace[j + 8]["bits"] + trace[j + 9]["bits"]]
    theirs = [b["nco_instant"] for b in plain[j + 8]["bits"] + plain[j + 9]["bits"]]
    assert len(ours) == len(theirs) and all(abs(a - b) < 0.02 * 0x11111 for a, b in zip(ours, theirs))


def test_acquisition_drift_past_the_limit_loses_window_2():
    # A tone that jumps 0.45 bit between the windows gives a drift past the limit, so only window 1 is used
    plain = preamble_run(ACQ_SET, {2})
    j, _ = block_j(plain)
    near = preamble_run(ACQ_SET, {2}, jump=0.4)
    j_near, acq = block_j(near)
    assert j_near == j and abs(acq["dm"]) < 448 and not acq["dropped"] and near[j]["aiding"]
    timer = preamble_timer()
    timer.peers = [RESET_CORR, dict(kick=0, freq=0, tracking=True, estimate=True)]
    trace = preamble_run(ACQ_SET, {2}, jump=0.45, timer=timer)
    j_far, acq = block_j(trace)
    assert j_far == j and abs(acq["dm"]) > 448 and not any(acq["erased"]) and acq["dropped"] and acq["first_only"]
    assert trace[j]["freq"] == 0 and not trace[j]["aiding"] and timer.no_estimate_block == j
    assert not any(entry["aiding"] for entry in trace[j:j + 4]) and trace[j + 4]["aiding"]
    assert not timer.corr(j + 4)["estimate"]


def test_acquisition_window_1_extrapolates_with_the_peer_frequency():
    # Block J + 2 takes the peer frequency, and the kick of J + 4 carries window 1's phase over the bits to J + 2
    timer = preamble_timer()
    timer.peers = [RESET_CORR, dict(kick=0, freq=20000, tracking=True, estimate=True)]
    seen = {}
    original = timer._filter

    def snoop(block, *args):
        late = dict(timer.late) if timer.late else None
        seen[block] = (late, original(block, *args))
        return seen[block][1]

    timer._filter = snoop
    trace = preamble_run(ACQ_SET, {2}, erased={WINDOW_2_BLOCK}, timer=timer)
    j, acq = block_j(trace)
    assert trace[j + 1]["freq"] == 0 and all(entry["freq"] == 20000 for entry in trace[j + 2:j + 5])
    late, (kick, turn) = seen[j + 4]
    span = 2 * late["number"] - (4 * acq["groups"] - 1)
    raw = acq["phase1"] - ((span * 20000 + 256) >> 9)
    shift = 1 if raw > 0x11111 >> 1 else -1 if raw < -(0x11111 >> 1) else 0
    assert kick == -(raw - shift * 0x11111) and turn == (acq["turn1"] + shift) % 4


def test_acquisition_restart_in_the_clock_of_block_j():
    # A start marker that reaches the look-ahead in the clock of block J drops the estimate, and the NCO
    # runs on at step alone until the marker leaves the delay line and restarts it
    first = preamble_run(ACQ_SET, {2})
    j, acq = block_j(first)
    assert first[j]["tracking"] and any(b["valid"] for b in first[j]["bits"])

    # The same holds for a marker after bit 89, while the estimate is still in the pipeline
    for marker in (j, j - 5):
        assert marker > acq["c0"] - ITR_LOOKAHEAD + acq["b89"]
        trace = preamble_run(ACQ_SET, {2, marker})
        for entry in trace[j:marker + ITR_LOOKAHEAD + 1]:
            assert not entry["tracking"] and not entry["aiding"] and entry["freq"] == 0
            assert not any(b["valid"] or b["slipped"] for b in entry["bits"])
        assert trace[marker + ITR_LOOKAHEAD]["acq"]["c0"] == marker + ITR_LOOKAHEAD
        instants = [b["nco_instant"] for entry in trace[j - 2:marker + ITR_LOOKAHEAD] for b in entry["bits"]]
        assert all(later - earlier == 0x11111 for earlier, later in zip(instants, instants[1:]))

    # A marker one clock after the estimate acted leaves it in place
    trace = preamble_run(ACQ_SET, {2, j + 1})
    assert trace[j]["tracking"] and trace[j]["aiding"] and trace[j]["freq"] == first[j]["freq"]


def test_acquisition_restart_in_block_j():
    # A start marker that leaves the delay line in block J restarts the NCO there, with no kick and no preset
    first = preamble_run(ACQ_SET, {2})
    j, _ = block_j(first)
    trace = preamble_run(ACQ_SET, {2, j - ITR_LOOKAHEAD})
    entry = trace[j]
    assert entry["acq"] is not None and entry["acq"]["c0"] == j
    assert not entry["tracking"] and not entry["aiding"] and entry["freq"] == 0
    assert not any(b["valid"] or b["slipped"] for b in entry["bits"])
    assert entry["bits"][0]["nco_instant"] == (j - ITR_LOOKAHEAD) << 18
    instants = [b["nco_instant"] for b in entry["bits"]]
    assert all(later - earlier == 0x11111 for earlier, later in zip(instants, instants[1:]))


def test_acquisition_keeps_its_bank_across_a_plain_marker():
    # A marker with acquisition disabled switches the bank, but the target angle stays that of block c0
    other = dict(ACQ_SET, nominal=[8, 32, 24], acq_enable=0)
    banks = [ACQ_SET] * 6 + [other] * 66
    trace = preamble_run(banks, {2, 6})
    j, acq = block_j(trace)
    assert acq["c0"] == 2 + ITR_LOOKAHEAD
    assert acq["th_ref"] == angle(16 - 16, -32)[0] != angle(8 - 24, -32)[0]
    assert trace[j]["tracking"] and trace[j]["aiding"]
    plain = preamble_run(ACQ_SET, {2})
    assert block_j(plain)[1]["F"] == acq["F"] and block_j(plain)[1]["C"] == acq["C"]


def test_acquisition_preset_replaces_the_loop_update():
    # The preset lands in clock c0 + J even with the loop frozen, and the update of J + 1 leaves it
    frozen = dict(ACQ_SET, loop_freeze=1)
    first = preamble_run(ACQ_SET, {2})
    j, acq = block_j(first)
    assert acq["F"] != 0
    banks = [ACQ_SET] * (j - ITR_LOOKAHEAD) + [frozen] + [ACQ_SET] * (72 - j + ITR_LOOKAHEAD - 1)
    trace = preamble_run(banks, {2})
    assert trace[j]["freq"] == acq["F"]
    assert all(entry["freq"] == acq["F"] for entry in trace[j + 1:j + 8])


def test_acquisition_without_signal_borrows_a_frequency_at_j_plus_2():
    # A tone of amplitude 2 leaves both windows under the floor of 32, so block J takes no kick, F = 0 and
    # no aided bit, and block J + 2 borrows a frequency, which it keeps when a peer offers one later
    plain = preamble_run(ACQ_SET, {2})
    j, _ = block_j(plain)
    leader = dict(kick=0, freq=900, tracking=True, estimate=True)
    other = dict(kick=0, freq=-700, tracking=True, estimate=True)
    none = dict(kick=0, freq=5, tracking=True, estimate=False)
    for peers, source, want in (([none, other, leader], 2, 900), ([none, other, leader], 0, -700),
                                ([none, none, none], 0, 555)):
        timer = preamble_timer()
        timer.freq = 555
        timer.peers = peers
        trace = preamble_run(dict(ACQ_SET, source=[source, 1, 2]), {2}, amplitude=2.0, timer=timer, blocks=j + 3)
        j_weak, acq = block_j(trace)
        assert j_weak == j and acq["dropped"] and not any(acq["erased"]) and not acq["first_only"]
        assert trace[j]["freq"] == 0 and trace[j + 1]["freq"] == 0 and trace[j + 2]["freq"] == want, (source, want)
        assert timer.no_estimate_block == j and not timer.corr(j)["estimate"]
        assert not any(entry["aiding"] for entry in trace)
        timer.peers = [dict(leader, freq=1234)] * 3
        for c in range(j + 3, j + 5):
            timer.block(c, [0] * 7, [False] * 7, False, False, dict(ACQ_SET, source=[source, 1, 2], step=0x11111))
            assert timer.freq == want and not timer.aiding and not timer.corr(c)["estimate"], (source, c)


def test_follower_applies_its_leaders_corrections():
    # Reader 1 follows reader 0 from reset on and loads the peer's kick and frequency every clock
    timer = slicer_timer()
    timer.reader = 1
    follower = dict(ITR_SET, source=[0, 0])
    for c in range(12):
        timer.peers = [dict(kick=100 * c, freq=10 * c, tracking=True, estimate=True), RESET_CORR]
        timer.block(c, [0] * 7, [False] * 7, False, False, follower)
        assert timer.freq == 10 * c and timer.corr(c)["kick"] == 100 * c

    # A frozen loop loads no kick and holds the frequency
    timer.block(12, [0] * 7, [False] * 7, False, False, dict(follower, loop_freeze=1))
    assert timer.freq == 110 and timer.corr(12)["kick"] == 0

    # A leader without an estimate leaves the follower on its own loop, which takes its own detector's sum
    timer.peers = [dict(kick=700, freq=70, tracking=True, estimate=False), RESET_CORR]
    timer.ted_sums[4] = (100, False)
    timer.block(13, [0] * 7, [False] * 7, False, False, follower)
    assert timer.freq == 110 - (1600 >> 8) and timer.corr(13)["kick"] == -(1600 >> 4)

    # A leader that acquires does the same, and a bank that names the reader as its own source makes it lead
    timer.peers = [dict(kick=700, freq=70, tracking=False, estimate=True), RESET_CORR]
    timer.block(14, [0] * 7, [False] * 7, False, False, follower)
    assert timer.freq == 104
    timer.peers = [dict(kick=700, freq=70, tracking=True, estimate=True), RESET_CORR]
    timer.block(15, [0] * 7, [False] * 7, False, False, dict(ITR_SET, source=[0, 1]))
    assert timer.freq == 104


def test_path_follower_lags_its_leader_by_two_clocks():
    # In the layout of three readers over two tracks reader 1 follows reader 0
    c = chan.Channel(skew=[0, 0, 0], snr_db=30, rate=0.9375, phase=0.3)
    stimulus = chan.generate(c, [chan.Sector(n=1024)], seed=7)
    cfg = sample_path.make_cfg(tracks=2)
    settings = dict(det=dict(sector_bits=1024))
    assert sample_path.default_settings(cfg)["itr"]["source"] == [0, 0, 2]
    seen = {}
    original = TimingRecovery.block

    def block(self, c, *args):
        out = original(self, c, *args)
        seen[(self.reader, c)] = (self.freq, self.followed)
        return out

    TimingRecovery.block = block
    try:
        sample_path.run_sample_path(cfg, stimulus["adc"], stimulus["gate"], stimulus["pulse"], [settings])
    finally:
        TimingRecovery.block = original
    followed = [c for (r, c), (_, following) in seen.items() if r == 1 and following]
    assert len(followed) > 100
    assert all(seen[(1, c)][0] == seen[(0, c - 2)][0] for c in followed[2:])


def filter_run(settings, blocks, aided=None, slicer=None):
    # Plant detector sums on a zero input and follow the loop filter
    timer = slicer_timer()
    result = []
    for c in range(blocks):
        timer.block(c, [0] * 7, [False] * 7, False, False, settings)
        if aided and c in aided:
            timer.aided_sums[c] = aided[c]
        if slicer and c in slicer:
            timer.ted_sums[c] = slicer[c]
        result.append(timer.freq)
    return result


def test_aided_detector_reaches_the_filter_a_clock_early():
    # Za of block 3 updates F in clock 11 with the preamble gains, the slicer's sum of block 3 in clock 12
    settings = dict(ITR_SET, kp_pre_shift=2, ki_pre_shift=6)
    freq = filter_run(settings, 14, aided={3: (100, True)})
    assert freq[10] == 0 and freq[11] == -(1600 >> 6) and freq[13] == freq[11]
    freq = filter_run(settings, 14, slicer={3: (100, False)})
    assert freq[11] == 0 and freq[12] == -(1600 >> 8)

    # The slicer's sum of a block that holds an aided bit does not count
    assert filter_run(settings, 14, slicer={3: (100, True)})[12] == 0


def test_aided_detector_sums_hand_computed():
    # One sample per bit at mu 0 gives y = window[i + 1]; bits 10 to 13 have the preamble levels
    # 40, -40, -40 and 40 with (20, 40, 20), and the pairs give 800 + 600 + 400
    timer = slicer_timer()
    timer.aiding = True
    timer.number = 10
    timer.offset = 0
    timer.block(0, [0, 30, -50, -35, 45, 0, 0], [False] * 7, False, False, dict(ITR_SET, step=0x10000))
    assert timer.aided_sums[0] == (1800, True)

    # Bits 11 and 12 take the erasure from their interpolator samples, and their pairs drop out
    timer = slicer_timer()
    timer.aiding = True
    timer.number = 10
    timer.block(0, [0, 30, -50, -35, 45, 0, 0], [False, False, False, True, False, False, False], False, False,
                dict(ITR_SET, step=0x10000))
    assert timer.aided_sums[0] == (0, True)


# Tentative decision trellis
RECOVER_FROM = 96
RECOVER_FORCED = 8


def trellis_run(y, counts, delay=14, nominal=(16, 32, 16), erase=None, aided=None, known=None, tracked=True):
    """Feed a bit stream through the trellis with the given bits per clock, and collect every sent lane."""
    trellis = Trellis(delay)
    sent = []
    position = 0
    for count in list(counts) + [0, 0]:
        lanes = range(position, position + count)
        pick = (lambda values, default: [values[n] if values is not None else default for n in lanes]
                + [default] * (4 - count))
        out = trellis.clock(count, pick(y, 0), pick(erase, False), pick(aided, False), pick(known, 0),
                            [n for n in lanes] + [0] * (4 - count), tracked, nominal)
        sent += [dict((key, out[key][k]) for key in ("y", "dec", "erase", "side", "valid_err", "err", "level"))
                 for k in range(out["count"])]
        position += count
    return sent


def trellis_stream(bits, nominal=(16, 32, 16), noise=None):
    a = 2 * np.asarray(bits) - 1
    h0, h1, h2 = nominal
    y = h0 * a + h1 * np.r_[-1, a[:-1]] + h2 * np.r_[-1, -1, a[:-2]]
    if noise is not None:
        y = y + noise
    return np.clip(y, -128, 127).astype(int).tolist()


def test_trellis_levels():
    assert level_table((16, 32, 16)) == [-64, -32, 0, 32, -32, 0, 32, 64]
    assert level_table((100, 100, 0))[7] == 127 and level_table((0xF0, 0, 0))[1] == -16


def test_trellis_clean_data_after_the_delay():
    # Each sent bit is the one that entered DELAY bits before, with its own inputs, level and error
    rng = np.random.default_rng(12)
    bits = rng.integers(0, 2, 400)
    counts = rng.integers(0, 5, 400)
    counts = counts[np.cumsum(counts) <= 400]
    total = int(np.sum(counts))
    sent = trellis_run(trellis_stream(bits), counts)
    assert len(sent) == total
    assert all(lane["dec"] == 0 and lane["side"] == 0 for lane in sent[:14])
    numbered = sent[14:]
    assert [lane["side"] for lane in numbered] == list(range(len(numbered)))
    assert [lane["dec"] for lane in numbered[2:]] == bits[2:len(numbered)].tolist()
    assert all(lane["err"] == 0 for lane in numbered[4:])


def traceback_reference(y, counts, delay, nominal=(16, 32, 16)):
    """The same trellis decided by traceback from the best state instead of a register exchange."""
    metrics = [0] * 4
    history = []
    decisions = []
    entered = 0
    pending = []
    previous = 0
    for clock, count in enumerate(counts):
        # The level table reads as zeros in the first two clocks after reset
        levels = level_table(nominal) if clock >= 2 else [0] * 8
        best = min(range(4), key=lambda s: ((metrics[s] - metrics[0]) % 32768 ^ 16384, s))
        for k in range(count):
            depth = delay - 1 - k - previous
            number = entered - delay + k
            if number < 0 or depth >= len(history):
                # The register exchange starts from zeros after reset
                decisions.append(0)
                continue
            state = best
            for step in range(depth):
                state = history[-1 - step][state]
            decisions.append(state & 1)
        for branch in pending:
            chosen = []
            new = []
            for s in range(4):
                c = [((metrics[(s >> 1) + 2 * x] + branch[s + 4 * x]) % 32768) for x in (0, 1)]
                x = 1 if 1 <= (c[0] - c[1]) % 32768 < 16384 else 0
                new.append(c[x])
                chosen.append((s >> 1) + 2 * x)
            metrics = new
            history.append(chosen)
        pending = [[(levels[b] ** 2 - 2 * y[n] * levels[b] + 16384) >> 6 for b in range(8)]
                   for n in range(entered, entered + count)]
        entered += count
        previous = count
    return decisions


def test_trellis_matches_traceback():
    # Noisy data, where the register exchange and a traceback from the best state must agree bit for bit
    rng = np.random.default_rng(13)
    bits = rng.integers(0, 2, 3000)
    y = trellis_stream(bits, noise=np.round(rng.normal(0, 9.3, 3000)).astype(int))
    counts = [3 if c % 4 == 0 else 4 for c in range(800)]
    counts = counts[:int(np.searchsorted(np.cumsum(counts), 3000, side="right"))]
    sent = trellis_run(y, counts)
    reference = traceback_reference(y, counts, 14)
    assert [lane["dec"] for lane in sent[:len(reference)]] == reference
    wrong = sum(lane["dec"] != bits[n - 14] for n, lane in enumerate(sent) if n >= 16)
    assert wrong < 0.01 * len(sent)


def test_trellis_aided_bits_force_the_survivors():
    # Aided bits whose known symbols disagree with the samples decide the bits all the same
    rng = np.random.default_rng(14)
    bits = rng.integers(0, 2, 200)
    forced = bits.copy()
    forced[20:60] ^= 1
    aided = [20 <= n < 60 for n in range(200)]
    sent = trellis_run(trellis_stream(bits), [4] * 50, aided=aided, known=forced.tolist())
    decided = [lane["dec"] for lane in sent[14:]]
    assert decided[20:60] == forced[20:60].tolist()
    assert decided[64:186] == bits[64:186].tolist()


def test_trellis_recovers_on_110_data():
    # Survivors forced one bit late on noisy 110-periodic data must cost no more than eight decisions
    # after the forced stretch, where a slicer with a wrong second history symbol stayed a bit late
    length = 600
    forced = range(RECOVER_FROM - RECOVER_FORCED, RECOVER_FROM)
    bits = np.resize([1, 1, 0], length)
    aided = [n in forced for n in range(length)]
    known = [int(bits[n - 1]) if n in forced else 0 for n in range(length)]
    wrong = []
    for seed in range(20):
        rng = np.random.default_rng(seed)
        noise = np.round(rng.normal(0.0, 0.5, length)).astype(int)
        sent = trellis_run(trellis_stream(bits, noise=noise), [4] * (length // 4), aided=aided, known=known)
        decided = [lane["dec"] for lane in sent[14:]]
        # Check that the stretch upset the decisions
        assert any(decided[n] != bits[n] for n in forced), f"seed {seed}: the forced stretch was decided right"
        wrong.append(int(sum(decided[n] != bits[n] for n in range(RECOVER_FROM, len(decided)))))
    print(f"wrong decisions per run after the forced stretch: {wrong}")
    assert max(wrong) <= 8, f"wrong decisions per run after the forced stretch: {wrong}"


def test_trellis_erased_bits_carry_no_metric():
    # An erased stretch of wild samples leaves the decisions outside it right, and its loop error invalid.
    # The first bits meet the level table of zeros that follows reset.
    rng = np.random.default_rng(15)
    bits = rng.integers(0, 2, 300)
    y = trellis_stream(bits)
    erase = [100 <= n < 120 for n in range(300)]
    for n in range(100, 120):
        y[n] = 127
    sent = trellis_run(y, [4] * 75, erase=erase)
    decided = [lane["dec"] for lane in sent[14:]]
    outside = [n for n in range(8, 286) if not 100 <= n < 120]
    assert all(decided[n] == bits[n] for n in outside)
    assert [lane["valid_err"] for lane in sent[14 + 100:14 + 120]] == [False] * 20
    assert sent[14 + 99]["valid_err"] and sent[14 + 120]["valid_err"]


# Front end
def test_fe_unity_gain():
    front = FrontEnd()
    x, erase = front.block([1, -2, 31, -32], True, FE_SET, 0, 0)
    assert x == [4, -8, 124, -128]
    assert erase == [False] * 4


def test_fe_asymmetry_and_saturation():
    front = FrontEnd()
    settings = dict(FE_SET, asym=64)
    x, _ = front.block([16, -16, 0, 1], True, settings, 0, 0)
    # 4a + rnd(64 a^2, 10)
    assert x == [80, -48, 0, 4]
    settings = dict(FE_SET, gain=4095)
    x, _ = FrontEnd().block([31, -32, 2, -2], True, settings, 0, 0)
    assert x == [127, -128, 32, -32]


def test_fe_gain_loop_step():
    front = FrontEnd()
    front.block([0] * 4, False, FE_SET, 40, 0)
    assert front.gain_acc == 1024 * 256 - 40
    front = FrontEnd()
    front.block([0] * 4, False, dict(FE_SET, gain_freeze=1), 40, 0)
    assert front.gain_acc == 1024 * 256


def test_fe_gain_loop_drops_errors_from_before_a_restart():
    # The errors of the 38 blocks after a start marker were measured before it, so the 39th is the first used
    front = FrontEnd()
    front.block([0] * 4, True, FE_SET, 40, 0)
    for _ in range(38):
        front.block([0] * 4, False, FE_SET, 40, 0)
        assert front.gain_acc == 1024 * 256
    front.block([0] * 4, False, FE_SET, 40, 0)
    assert front.gain_acc == 1024 * 256 - 40

    # A used preamble preset restarts the loop once more with the block after it, whose errors are dropped too
    settings = dict(FE_SET, preamble_level=29)
    front = FrontEnd()
    for n in range(32):
        front.block([12, 12, -8, -8], n == 0, settings, 40, 0)
    preset = front.gain_acc
    for _ in range(39):
        front.block([12, 12, -8, -8], False, settings, 40, 0)
        assert front.gain_acc == preset
    front.block([12, 12, -8, -8], False, settings, 40, 0)
    assert front.gain_acc == preset - 40


def test_fe_baseline_loop_step():
    # The baseline update of a block uses the errors of the block 38 before it
    front = FrontEnd()
    front.block([0] * 4, True, dict(FE_SET, baseline=-3), 0, 0)
    assert front.base_acc == -3 * 256
    for _ in range(37):
        x, _ = front.block([0] * 4, False, FE_SET, 0, 512)
        assert front.base_acc == -3 * 256
    x, _ = front.block([0] * 4, False, FE_SET, 0, 512)
    assert x == [3] * 4
    assert front.base_acc == -3 * 256 + 512
    x, _ = front.block([0] * 4, False, FE_SET, 0, 0)
    assert x == [1] * 4


def test_fe_rebase_spans_the_delay_line():
    # The rebase of block n is bl(n) - bl(n - 19), with bl 0 before reset and the bank's start baseline on a
    # block with a start marker, and flagged samples do not change it
    assert REBASE_SPAN == ITR_LOOKAHEAD - 1
    front = FrontEnd()
    baselines = []
    for n in range(60):
        front.block([0] * 4, n == 45, dict(FE_SET, baseline=-100), 0, 256)
        baselines.append(front.baseline)
        earlier = baselines[n - REBASE_SPAN] if n >= REBASE_SPAN else 0
        assert front.rebase == baselines[n] - earlier, n
    assert baselines[:45] == list(range(45)) and baselines[45] == -100
    assert front.rebase == -100 - 40

    # The pipeline's nine fill blocks after reset take the baseline of their clock
    front = FrontEnd()
    for _ in range(9):
        front.idle(FE_SET, 0, 256)
    rebases = []
    for n in range(30):
        front.block([0] * 4, False, FE_SET, 0, 256)
        rebases.append(front.rebase)
    assert rebases == [n + 9 for n in range(10)] + [REBASE_SPAN] * 20

    # The full swing of bl needs all nine bits
    front = FrontEnd()
    front.block([0] * 4, True, dict(FE_SET, baseline=127), 0, 0)
    for _ in range(REBASE_SPAN - 1):
        front.block([0] * 4, False, dict(FE_SET, baseline_freeze=1), 0, 0)
    front.block([0] * 4, True, dict(FE_SET, baseline=-128), 0, 0)
    assert front.rebase == -255 and -(1 << (REBASE_W - 1)) <= front.rebase


def fe_run(blocks, settings, starts=(), gain_sums=0, base_sums=0):
    # Let the detector see every block first, as it runs two blocks ahead of the samples
    front = FrontEnd()
    for block in blocks:
        front.detect(block, settings)
    out = [front.block(block, n in starts, settings, gain_sums, base_sums) for n, block in enumerate(blocks)]
    return front, [x for x, _ in out], [flag for _, erase in out for flag in erase]


def test_fe_thermal_asperity_flags():
    settings = dict(FE_SET, ta_enable=1, ta_threshold=200, ta_hangover=3)
    _, x, flags = fe_run([[30] * 4, [30] * 4] + [[0] * 4] * 6, settings)
    # Window sums pass 200 from the seventh to the ninth sample and reach 0 at the sixteenth, so
    # the tail is held to the 22nd, eight samples later, and the hangover covers three more. The
    # first window over the threshold flags the six samples before it.
    assert flags == [True] * 25 + [False] * 7
    assert all(v == 0 for block in x[:6] for v in block) and x[6] == [0, 0, 0, 0]


def test_fe_flag_covers_the_rising_edge():
    # A burst of 12 samples at +31 from sample 40 on zero input, threshold 100 and hangover 4, has its
    # first raw flag at 43 and is held to 65, so samples 28 to 69 are flagged and leave as zero
    samples = np.zeros(96, dtype=np.int64)
    samples[40:52] = 31
    settings = dict(FE_SET, ta_enable=1, ta_threshold=100, ta_hangover=4, baseline=-5)
    _, x, flags = fe_run(samples.reshape(-1, 4).tolist(), settings, starts=(0,))
    assert np.flatnonzero(flags).tolist() == list(range(28, 70))
    values = [v for block in x for v in block]
    assert all(values[p] == 0 for p in range(28, 70))
    assert values[27] == 5 and values[70] == 5


def test_fe_flag_reaches_into_the_block_before():
    # A raw flag on the last sample of block 1 flags the fifteen samples before it, all of block 0
    settings = dict(FE_SET, ta_enable=1, ta_threshold=100, ta_hangover=0)
    blocks = [[4, -4, 4, -4], [4, -4, 4, 127]] + [[4, -4, 4, -4]] * 6
    _, x, flags = fe_run(blocks, settings)
    assert flags[:8] == [True] * 8 and x[0] == [0] * 4 and x[1] == [0] * 4

    # The sums are 0 from sample 15, and the hold ends eight samples later
    assert flags[8:22] == [True] * 14 and not any(flags[22:])
    assert x[6] == [16, -16, 16, -16]


def test_fe_thermal_asperity_tail_hold():
    settings = dict(FE_SET, ta_enable=1, ta_threshold=200, ta_hangover=3)

    # A negative burst holds until the sums have not been negative for eight samples in a row
    blocks = [[-32] * 4, [-32] * 4, [-2] * 4, [-2] * 4, [8] * 4, [0] * 4, [0] * 4, [0] * 4, [0] * 4]
    _, _, flags = fe_run(blocks, settings)
    sums = np.convolve(np.r_[[-32] * 8, [-2] * 8, [8] * 4, [0] * 16], np.ones(8))[:36]
    release = next(i for i in range(16, 36) if (sums[i - 7:i + 1] >= 0).all())
    assert flags == [i < release + 3 for i in range(36)]

    # One sample of the other polarity does not end the hold
    samples = np.r_[[-32] * 8, [-2] * 7, [16, -2, -16], [-2] * 6, [0] * 4]
    _, _, flags = fe_run(samples.reshape(-1, 4).tolist(), settings)
    sums = np.convolve(samples, np.ones(8))[:28]
    assert (sums[15:17] >= 0).all() and (sums[17:24] < 0).all()
    assert all(flags[:24])

    # An offset of the same polarity whose window sum stays over a quarter of the threshold is held
    # through the 64 blocks after the last raw flag in block 2, and the hangover ends in block 67
    _, _, flags = fe_run([[31] * 4 if n < 2 else [8] * 4 for n in range(80)], settings)
    flags = [flags[4 * n:4 * n + 4] for n in range(80)]
    assert flags[67] == [True, True, True, False]
    assert all(all(f) for f in flags[:67]) and not any(any(f) for f in flags[68:])


def test_fe_preamble_acquisition():
    # A 2T tone of +-10 ADC steps on a +2 offset: S = 64 * 8, M = 32 * 48 + 32 * 32
    settings = dict(FE_SET, preamble_level=29)
    front = FrontEnd()
    block = [12, 12, -8, -8]
    for n in range(32):
        front.block(block, n == 0, settings, 0, 0)
        if n < 31:
            assert front.gain_acc == 1024 * 256 and front.base_acc == 0
    q = (29 << 16) // (32 * 48 + 32 * 32)
    assert front.gain_acc == q * 256
    assert front.base_acc == ((64 * 8 * q + (1 << 15)) >> 16) * 256
    x, _ = front.block(block, False, settings, 0, 0)
    assert x[0] == ((48 * q + 512) >> 10) - (front.base_acc >> 8)

    # A second start marker inside the window cancels the estimate, and level 0 never sets one
    front = FrontEnd()
    for n in range(40):
        front.block(block, n in (0, 20), settings, 0, 0)
    assert front.gain_acc == 1024 * 256
    front = FrontEnd()
    for n in range(40):
        front.block(block, n == 0, FE_SET, 0, 0)
    assert front.gain_acc == 1024 * 256


def test_fe_preamble_baseline_at_frozen_gain():
    # With the gain frozen, the baseline estimate is the window's mean at the start gain
    settings = dict(FE_SET, preamble_level=29, gain=1536, gain_freeze=1)
    front = FrontEnd()
    block = [12, 12, -8, -8]
    for n in range(32):
        front.block(block, n == 0, settings, 0, 0)
    assert front.gain_acc == 1536 * 256
    assert front.base_acc == ((64 * 8 * 1536 + (1 << 15)) >> 16) * 256
    x, _ = front.block(block, False, settings, 0, 0)
    assert x[0] == ((48 * 1536 + 512) >> 10) - 12


def test_fe_erasure_drops_the_errors_of_its_blocks():
    # A raw flag at sample 11 flags samples 0 to 28, so the errors that belong to blocks 0 to 7 are dropped.
    # The frozen baseline takes no estimate after the span, so no restart hides the dropped errors of the gain.
    settings = dict(FE_SET, ta_enable=1, ta_threshold=10, baseline_freeze=1)
    blocks = [[0] * 4, [0] * 4, [0, 0, 0, 31]] + [[0] * 4] * 47
    front, _, flags = fe_run(blocks[:9], settings)
    assert np.flatnonzero(flags).tolist() == list(range(0, 29))
    front = FrontEnd()
    for block in blocks:
        front.detect(block, settings)
    gains = []
    bases = []
    for block in blocks:
        front.block(block, False, settings, 1, 1)
        gains.append(front.gain_acc)
        bases.append(front.base_acc)
    assert np.diff([1024 * 256] + gains).tolist() == [-1] * 39 + [0] * 8 + [-1] * 3
    assert bases == [0] * 50


def test_fe_baseline_after_a_flagged_span():
    # A burst flags the first blocks, and the first unflagged block f begins the measurement over blocks f to
    # f + 15. Their samples of 10 and -2 ADC steps, whose window sums of 32 stay below the threshold, give r of
    # 40 and -8 at gain 1.0. With outer levels of 24 the range of 48 holds both, so the baseline becomes their
    # middle of 16 at the update of block f + 17, and the restart at block f drops the errors that follow.
    settings = dict(FE_SET, ta_enable=1, ta_threshold=40)
    blocks = [[0] * 4, [0] * 4, [0, 0, 31, 31]] + [[0] * 4] * 5 + [[10, -2, 10, -2]] * 62
    front = FrontEnd()
    for block in blocks:
        front.detect(block, settings)
    gains, bases, used, rebases, flagged = [], [], [], [], []
    for block in blocks:
        _, erase = front.block(block, False, settings, 1, 1, 24)
        gains.append(front.gain_acc)
        bases.append(front.base_acc)
        used.append(front.baseline)
        rebases.append(front.rebase)
        flagged.append(any(erase))
    f = flagged.index(False)
    assert f > 3 and not any(flagged[f:])
    rest = len(blocks) - f - 39
    assert np.diff([1024 * 256] + gains).tolist() == [-1] * (f + 18) + [0] * 21 + [-1] * rest
    assert np.diff([0] + bases).tolist() == [1] * (f + 17) + [16 * 256 - f - 17] + [0] * 20 + [1] * (rest + 1)
    # Block f + 18 is the first to use it, and its rebase reaches block f - 1, the last flagged one
    assert used[f + 17] == 0 and used[f + 18] == 16
    assert rebases[f + 18] == 16 - used[f - 1]

    # With outer levels of 30 the range lacks one of them, and the samples allow baselines from 40 - 30 to
    # -8 + 30, so the held baseline of 0 moves only as far as the bound of 10. Outer levels of 40 and 44 allow
    # it. No level, a frozen baseline and a flagged block within the 18 blocks each drop the estimate.
    late = [list(b) for b in blocks]
    late[f + 12] = [0, 0, 31, 31]
    for level, freeze, stimulus, estimate in ((30, 0, blocks, 10), (40, 0, blocks, 0), (44, 0, blocks, 0),
                                              (0, 0, blocks, None),
                                              (24, 1, blocks, None), (24, 0, late, None)):
        front = FrontEnd()
        bank = dict(settings, baseline_freeze=freeze)
        for block in stimulus:
            front.detect(block, bank)
        for n, block in enumerate(stimulus):
            front.block(block, False, bank, 0, 0, level)
            if n == f + 17:
                assert front.base_acc == (estimate or 0) * 256, (level, freeze, n)
                assert (f in front.restarts) == (estimate is not None), (level, freeze)


# Sync
def sync_stream(length, mark_end, errors=()):
    """Decisions of a preamble, the pattern ending at mark_end, then random data."""
    rng = np.random.default_rng(mark_end)
    bits = list(((np.arange(length) % 4) < 2).astype(int))
    pattern = [(PATTERN >> (15 - i)) & 1 for i in range(16)]
    bits[mark_end - 16:mark_end] = pattern
    bits[mark_end:] = list(rng.integers(0, 2, length - mark_end))
    for e in errors:
        bits[mark_end - 16 + e] ^= 1
    return bits


def slip(stream, at, bits):
    """Drop (bits > 0) or repeat (bits < 0) stream bits at index at, keeping every other bit's time."""
    times = list(range(len(stream)))
    if bits > 0:
        return stream[:at] + stream[at + bits:], times[:at] + times[at + bits:]
    return stream[:at] + [stream[at]] * -bits + stream[at:], times[:at] + [times[at]] * -bits + times[at:]


def run_sync(streams, n_bits=64, open_bits=4, window=120, fall_at=None, stored=None, start_clock=0, times=None,
             valid=None, clears=(), no_estimate=(), pattern=PATTERN, erased=(), loads=None):
    readers = len(streams)
    sync = Sync(readers)
    if stored is not None:
        sync.stored = list(stored)
    if valid is not None:
        sync.valid = list(valid)
    settings = dict(open=open_bits, window=window, pattern=pattern, threshold=2)
    longest = max(len(s) for s in streams)
    clocks = (longest + 3) // 4 + 80
    for t in range(clocks):
        per_reader = []
        for r, stream in enumerate(streams):
            # Deliver each bit in the clock of its time, four bit times a clock
            at = times[r] if times is not None and times[r] is not None else range(len(stream))
            lanes = []
            for j, time in enumerate(at):
                if t < start_clock or time // 4 != t - start_clock:
                    continue
                lanes.append(dict(y=j, dec=stream[j], erase=(r, j) in erased, start=j == 0,
                                  fall=fall_at is not None and j == fall_at))
            per_reader.append((lanes, 0, (r, t) in no_estimate))
        sync.clock(t, per_reader, [settings, settings], [n_bits, n_bits], t in clears, (loads or {}).get(t))
    return sync


def test_sync_marks_and_skew():
    # Stream bit j carries y = j, so delivered positions are easy to check
    a = sync_stream(200, 40)
    b = sync_stream(200, 57)
    sync = run_sync([a, b])
    sector = sync.history[0]
    assert sector.outcome == "ok"
    assert sector.mark == [36, 53]
    assert sector.skew == [0, 17]
    assert sync.stored == [0, 17]
    first = sector.words[0]
    assert [bit[0] for bit in first[0]] == [4 + 36 - 8 + i for i in range(4)]
    assert [bit[0] for bit in first[1]] == [4 + 53 - 8 + i for i in range(4)]
    assert len(sector.words) == (64 + 16) // 4
    flags = [w for w in sync.out if w["sector"] == 0 and w["word"] is not None]
    assert flags[0]["first"] and not flags[0]["data"]
    assert flags[2]["data"] and flags[64 // 4 + 1]["last"] and not flags[-1]["data"]


def test_sync_threshold():
    two = sync_stream(200, 40, errors=(3, 9))
    assert run_sync([two, two], window=60).history[0].outcome == "ok"
    three = sync_stream(200, 40, errors=(3, 9, 12))
    assert run_sync([three, three], window=60).history[0].outcome == "sync_fail"


def test_sync_missing_reader_uses_stored_skew():
    a = sync_stream(200, 40)
    lost = sync_stream(200, 60, errors=(0, 1, 2, 5))
    sync = run_sync([a, lost], stored=[0, 12])
    sector = sync.history[0]
    assert sector.outcome == "ok"
    assert sector.missing == [False, True]
    assert sector.start == [36, 48]
    assert sector.skew == [0, 12]
    assert sync.stored == [0, 12]


def test_sync_preamble_phase():
    assert near_phase([1, 1, 0, 0, 1, 1, 0, 0], 0) == 0
    assert near_phase([1, 0, 0, 1, 1, 0, 0, 1], 0) == 1
    assert near_phase([0, 1, 1, 0, 0, 1, 1, 0], 0) == 3
    assert near_phase([1, 1, 0, 0, 1, 0, 0, 0], 0) == 0
    assert near_phase([1, 1, 0, 0, 1, 0, 0, 1], 0) is None
    assert near_phase([1, 0, 0, 1, 1, 0, 0, 1], 4) == 1


# Stream bits before bit 128 are aided and never give a missing reader's phase, so these tests open the search
# there and keep the positions of the streams above
AIDED = 128
LEAD_IN = AIDED - 4


def aided_stream(length, mark_end, errors=(), lead=LEAD_IN):
    return sync_stream(length + lead, mark_end + lead, errors)


def test_sync_missing_reader_phase_before_its_start():
    # Reader 1 repeats a bit 16 positions after the search opens, so only a window after the slip places it right
    a = aided_stream(200, 40)
    lost, times = slip(aided_stream(200, 60, errors=(0, 1, 2, 5)), LEAD_IN + 20, -1)
    for stored in (19, 20, 21):
        sector = run_sync([a, lost], stored=[0, stored], times=[None, times], open_bits=AIDED).history[0]
        assert sector.missing == [False, True]
        assert sector.start == [36, 57]

    # Without 24 positions before the predicted start it has no phase and stays at its prediction
    sector = run_sync([a, lost], stored=[0, -14], times=[None, times], open_bits=AIDED).history[0]
    assert sector.missing == [False, True]
    assert sector.start == [36, 23]


def test_sync_missing_reader_phase_leaves_out_one_flagged_bit():
    # With its mark flagged and its count one bit late, the window takes in the first mark bit and still gives
    # the phase after the repeated preamble bit
    a = aided_stream(200, 40)
    lost, times = slip(aided_stream(200, 60), LEAD_IN + 20, -1)
    flagged = {(1, j) for j in range(LEAD_IN + 45, LEAD_IN + 61)}
    for stored in (19, 20, 21):
        sector = run_sync([a, lost], stored=[0, stored], times=[None, times], erased=flagged,
                          open_bits=AIDED).history[0]
        assert sector.missing == [False, True]
        assert sector.start == [36, 57]


def test_sync_missing_reader_phase_steps_back_past_flags():
    # Reader 1 repeats a bit 10 positions after the search opens, and flags cover its mark and the 15 bits before
    # it, so windows 0 to 3 hold two flags or more and window 4 gives the phase after the slip
    a = aided_stream(200, 40)
    lost, times = slip(aided_stream(200, 60), LEAD_IN + 14, -1)
    flagged = {(1, j) for j in range(LEAD_IN + 30, LEAD_IN + 62)}
    for stored in (19, 20, 21):
        sector = run_sync([a, lost], stored=[0, stored], times=[None, times], erased=flagged,
                          open_bits=AIDED).history[0]
        assert sector.missing == [False, True]
        assert sector.start == [36, 57]

    # With every window flagged, or the clean one before bit 128 of the stream, it has no phase and stays at its
    # prediction rather than take the phase of its first decisions, from before the slip
    flagged = {(1, j) for j in range(LEAD_IN + 4, LEAD_IN + 62)}
    early = {(1, j) for j in range(LEAD_IN - 20 + 30, LEAD_IN - 20 + 62)}
    cut, cut_times = slip(aided_stream(200, 60, lead=LEAD_IN - 20), LEAD_IN - 20 + 14, -1)
    short = aided_stream(200, 40, lead=LEAD_IN - 20)
    for stored in (19, 20, 21):
        sector = run_sync([a, lost], stored=[0, stored], times=[None, times], erased=flagged,
                          open_bits=AIDED).history[0]
        assert sector.missing == [False, True]
        assert sector.start == [36, 37 + stored]
        sector = run_sync([short, cut], stored=[0, stored], times=[None, cut_times], erased=early,
                          open_bits=AIDED - 20).history[0]
        assert sector.missing == [False, True]
        assert sector.start == [36, 37 + stored]


def test_sync_missing_reader_phase_passes_over_a_window_that_fits_no_phase():
    # Flags cover the mark and the 15 bits before it, and wrong decisions at positions 18 and 23, just before the
    # flags, spoil window 4, so the phase comes from window 5, which holds one of them
    a = aided_stream(200, 40)
    stream = aided_stream(200, 60)
    for j in (LEAD_IN + 21, LEAD_IN + 26):
        stream[j] ^= 1
    lost, times = slip(stream, LEAD_IN + 14, -1)
    flagged = {(1, j) for j in range(LEAD_IN + 30, LEAD_IN + 62)}
    for stored in (19, 20, 21):
        sector = run_sync([a, lost], stored=[0, stored], times=[None, times], erased=flagged,
                          open_bits=AIDED).history[0]
        assert sector.missing == [False, True]
        assert sector.start == [36, 57]


def test_sync_missing_reader_corrected_to_preamble_phase():
    # A stored skew one bit off is pulled back onto the preamble phase of the reference reader
    a = aided_stream(200, 40)
    lost = aided_stream(200, 60, errors=(0, 1, 2, 5))
    sector = run_sync([a, lost], stored=[0, 19], open_bits=AIDED).history[0]
    assert sector.missing == [False, True]
    assert sector.start == [36, 56]
    sector = run_sync([a, lost], stored=[0, 21], open_bits=AIDED).history[0]
    assert sector.start == [36, 56]


def test_sync_distant_reader_phase_before_its_start():
    # Reader 0 misses its mark and takes a false one 23 bits into its data at distance 2, so the cleaner reader 1
    # is the reference and reader 0 is corrected for distance; with a stored skew a bit off either way it is still
    # placed on its preamble phase, which its own window, in the data, does not give
    pattern = [(PATTERN >> (15 - i)) & 1 for i in range(16)]
    hidden = aided_stream(200, 40, errors=(0, 1, 2, 5))
    end = LEAD_IN + 63
    hidden[end - 16:end] = pattern
    for e in (3, 9):
        hidden[end - 16 + e] ^= 1
    reference = aided_stream(200, 60)
    for stored in (19, 20, 21):
        sync = run_sync([hidden, reference], stored=[0, stored], valid=[True, True], open_bits=AIDED)
        sector = sync.history[0]
        assert sector.mark == [59, 56] and sector.distance == [2, 0]
        assert sync._phase(sector, 0) is None
        assert sector.skew_fix == [True, False] and sector.missing == [False, False]
        assert sector.start == [36, 56]
        assert sync.valid == [False, True]


def test_sync_distant_reader_phase_from_written_windows_only():
    # Reader 0 takes a false mark early in its preamble and repeats a bit at position 67, before its hidden mark.
    # The marks are judged before it writes windows 0 and 1 of its predicted start, so window 2, from before the
    # repeated bit, sets its start, one bit before its mark.
    pattern = [(PATTERN >> (15 - i)) & 1 for i in range(16)]
    hidden = aided_stream(200, 96, errors=(0, 1, 2, 5))
    end = LEAD_IN + 34
    hidden[end - 16:end] = pattern
    for e in (3, 9):
        hidden[end - 16 + e] ^= 1
    hidden, times = slip(hidden, LEAD_IN + 4 + 67, -1)
    reference = aided_stream(200, 60)
    for stored in (-35, -36, -37):
        sync = run_sync([hidden, reference], stored=[0, stored], valid=[True, True], times=[times, None],
                        open_bits=AIDED, window=160)
        sector = sync.history[0]
        assert sector.mark == [30, 56] and sector.skew_fix == [True, False]
        assert 68 <= sector.judge_written[0] <= 71
        assert sector.start == [92, 56]


def test_sync_stored_skew_net_of_count_offset():
    # Reader 1 drops two preamble bits, so its mark is two positions early and it counts two bits fewer
    a = sync_stream(200, 40)
    dropped, times = slip(sync_stream(200, 60), 10, 2)
    sync = run_sync([a, dropped], times=[None, times])
    sector = sync.history[0]
    assert sector.missing == [False, False]
    assert sector.skew == [0, 18]
    assert sync.stored == [0, 20]

    # In the next sector it repeats two bits and misses its mark, and is placed on it all the same
    repeated, times = slip(sync_stream(200, 60, errors=(0, 1, 2, 5)), 10, -2)
    sector = run_sync([a, repeated], stored=sync.stored, times=[None, times]).history[0]
    assert sector.missing == [False, True]
    assert sector.start == [36, 58]
    assert sector.skew == [0, 22]


def test_sync_limit_follows_count_offset():
    # A reader 64 bits late that repeats two bits lies 66 positions late and is still found
    a = sync_stream(260, 30)
    late, times = slip(sync_stream(260, 30 + 64), 10, -2)
    sector = run_sync([a, late], window=200, times=[None, times]).history[0]
    assert sector.missing == [False, False]
    assert sector.skew == [0, 66]


def sync_late_reader(late_by):
    # Run reader 1 the given number of bits behind reader 0
    a = sync_stream(260, 30)
    late = sync_stream(260, 30 + late_by)
    return run_sync([a, late], window=200).history[0]


def test_sync_late_mark_is_missing():
    sector = sync_late_reader(66)
    assert sector.missing == [False, True]
    assert sector.skew == [0, 0]


def test_sync_mark_at_limit_is_found():
    # Allow the one bit of slack beyond a 64-bit spread
    sector = sync_late_reader(65)
    assert sector.missing == [False, False]
    assert sector.skew == [0, 65]


def test_sync_best_match_takes_the_best_position():
    # With a pattern that repeats at a shift of two, the candidate two bits early is acceptable at
    # distance 1, and the mark is the exact match after it
    pattern = 0xAAAB
    rng = np.random.default_rng(0)
    stream = list(rng.integers(0, 2, 22)) + [1, 0] + [(pattern >> (15 - i)) & 1 for i in range(16)]
    stream += list(rng.integers(0, 2, 160))
    sector = run_sync([stream, stream], pattern=pattern).history[0]
    assert sector.first_match == [34, 34]
    assert sector.mark == [36, 36] and sector.distance == [0, 0]
    assert sector.outcome == "ok"


def test_sync_median_corrects_the_late_reader_only():
    # Reader 2's mark comes two bits after where readers 0 and 1 and its stored skew put it
    streams = [sync_stream(200, 40), sync_stream(200, 56), sync_stream(200, 74)]
    sync = run_sync(streams, window=120, stored=[0, 16, 32], valid=[True] * 3)
    sector = sync.history[0]
    assert sector.outcome == "ok"
    assert sector.skew_fix == [False, False, True] and sector.missing == [False] * 3
    assert sector.start == [36, 52, 68] and sector.skew == [0, 16, 32]
    assert sync.stored == [0, 16, 32] and sync.valid == [True] * 3

    # One bit late is corrected too, because both readers have a preamble phase
    streams[2] = sync_stream(200, 73)
    sector = run_sync(streams, window=120, stored=[0, 16, 32], valid=[True] * 3).history[0]
    assert sector.skew_fix == [False, False, True] and sector.start == [36, 52, 68]

    # Without valid skews every reader is read from its own mark and stores its skew
    streams[2] = sync_stream(200, 74)
    sync = run_sync(streams, window=120, stored=[0, 16, 32])
    sector = sync.history[0]
    assert sector.skew_fix == [False] * 3 and sector.start == [36, 52, 70]
    assert sync.stored == [0, 16, 34] and sync.valid == [True] * 3


def test_sync_count_prediction_allows_two_bits_in_phase():
    # Reader 2's mark is in phase with the reference and 2 bits from its count prediction, so it stays;
    # 4 bits off, it is corrected
    streams = [sync_stream(200, 40), sync_stream(200, 56), sync_stream(200, 76)]
    sector = run_sync(streams, window=120, stored=[0, 16, 34], valid=[True] * 3).history[0]
    assert sector.skew_fix == [False] * 3 and sector.start == [36, 52, 72]
    sector = run_sync(streams, window=120, stored=[0, 16, 32], valid=[True] * 3).history[0]
    assert sector.skew_fix == [False, False, True] and sector.start == [36, 52, 68]


def test_sync_cleaner_of_two_is_the_reference():
    # Reader 0's mark, one bit late at distance 1, is corrected from reader 1's exact mark
    streams = [sync_stream(200, 41, errors=(5,)), sync_stream(200, 56)]
    sync = run_sync(streams, stored=[0, 16], valid=[True, True])
    sector = sync.history[0]
    assert sector.distance == [1, 0]
    assert sector.skew_fix == [True, False] and sector.start == [36, 52]
    assert sync.stored == [0, 16] and sync.valid == [True, True]

    # A reader without a valid skew is not judged and keeps its own mark
    sector = run_sync(streams, stored=[0, 16], valid=[True, False]).history[0]
    assert sector.skew_fix == [False, False] and sector.start == [37, 52]


def test_sync_one_judged_reader_corrects_nothing():
    # Reader 1 alone has a valid skew, so it is the reference and reader 0 keeps its own late mark
    streams = [sync_stream(200, 41, errors=(5,)), sync_stream(200, 56)]
    sector = run_sync(streams, stored=[0, 16], valid=[False, True]).history[0]
    assert sector.skew_fix == [False, False] and sector.start == [37, 52]


def test_sync_stored_skews_move_into_place():
    # After reset reader 0 misses its mark, so the others store their skews against a guessed reader 0
    lost = sync_stream(200, 40, errors=(0, 1, 2, 5))
    streams = [lost, sync_stream(200, 56), sync_stream(200, 72)]
    sync = run_sync(streams)
    assert sync.history[0].missing == [True, False, False]
    assert sync.stored == [0, 0, 16] and sync.valid == [False, True, True]

    # When reader 0 is found again it measures against the reference, and reader 0 returns to zero
    streams[0] = sync_stream(200, 40)
    again = run_sync(streams, stored=sync.stored, valid=sync.valid)
    assert again.history[0].skew_fix == [False] * 3
    assert again.stored == [0, 16, 32] and again.valid == [True] * 3


def test_sync_reference_among_readers_that_agree_in_phase():
    # Reader 0's mark is one bit late with its preamble in place, and reader 2's stored skew is one bit short, so
    # the implied marks put reader 0 in the middle; only readers 1 and 2 agree in phase, and reader 1 is taken
    streams = [sync_stream(200, 41), sync_stream(200, 52), sync_stream(200, 64)]
    sync = run_sync(streams, window=120, stored=[0, 12, 23], valid=[True] * 3)
    sector = sync.history[0]
    assert sector.skew_fix == [True, False, False] and sector.missing == [False] * 3
    assert sector.start == [36, 48, 60]
    assert sync.stored == [0, 12, 24]


def test_sync_phase_of_a_found_reader_tolerates_one_error():
    # One wrong decision among the eight read for the phase still gives it, and a second leaves none
    stream = sync_stream(200, 40)
    for position in (10, 13):
        stream[position + 4] ^= 1
    sync = run_sync([stream, stream])
    sector = sync.history[0]
    assert [sync._phase(sector, r) for r in range(2)] == [0, 0]
    stream[15 + 4] ^= 1
    sector = run_sync([stream, stream]).history[0]
    assert sync._phase(sector, 0) is None


def test_sync_skew_clear():
    streams = [sync_stream(200, 40), sync_stream(200, 56), sync_stream(200, 74)]
    reference = run_sync(streams, stored=[0, 16, 32], valid=[True] * 3).history[0]
    stored_at = reference.resolved_at

    # A clear before the clock of the resolution condition leaves every reader at its own mark, and one
    # in that clock does not
    sector = run_sync(streams, stored=[0, 16, 32], valid=[True] * 3, clears={stored_at - 4}).history[0]
    assert sector.skew_fix == [False] * 3 and sector.start == [36, 52, 70]
    sector = run_sync(streams, stored=[0, 16, 32], valid=[True] * 3, clears={stored_at - 3}).history[0]
    assert sector.skew_fix == [False, False, True]

    # A clear in the clock that stores the skews wins, and after one a clock earlier the corrected
    # reader alone keeps its cleared bit
    sync = run_sync(streams, stored=[0, 16, 32], valid=[True] * 3, clears={stored_at})
    assert sync.history[0].skew_fix == [False, False, True] and sync.valid == [False] * 3
    sync = run_sync(streams, stored=[0, 16, 32], valid=[True] * 3, clears={stored_at - 1})
    assert sync.valid == [True, True, False]


def test_sync_skew_load_places_a_missing_reader_after_reset():
    # Reader 2 misses its mark in the first sector after reset, and only loaded skews place it on its own
    streams = [sync_stream(200, 40), sync_stream(200, 56), sync_stream(200, 72, errors=(0, 1, 2, 5))]
    unloaded = run_sync(streams, window=120)
    assert unloaded.history[0].missing == [False, False, True]
    assert unloaded.history[0].start == [36, 52, 36]
    loaded = run_sync(streams, window=120, loads={0: [0, 16, 32]})
    sector = loaded.history[0]
    assert sector.missing == [False, False, True] and sector.skew_fix == [False] * 3
    assert sector.start == [36, 52, 68] and sector.skew == [0, 16, 32]
    assert loaded.stored == [0, 16, 32] and loaded.valid == [True, True, True]


def test_sync_skew_load_judges_the_first_sector():
    # Loaded skews are valid at once, so a late mark in the first sector is corrected from the others
    streams = [sync_stream(200, 40), sync_stream(200, 56), sync_stream(200, 74)]
    sector = run_sync(streams, window=120, loads={3: [0, 16, 32]}).history[0]
    assert sector.skew_fix == [False, False, True] and sector.start == [36, 52, 68]
    sector = run_sync(streams, window=120).history[0]
    assert sector.skew_fix == [False] * 3 and sector.start == [36, 52, 70]


def test_sync_skew_load_keeps_reader_0_at_zero():
    sync = run_sync([sync_stream(200, 40, errors=(0, 1, 2, 5))] * 3, loads={2: [5, 0x7F, -128]})
    assert sync.history[0].outcome == "sync_fail"
    assert sync.stored == [0, 127, -128] and sync.valid == [True] * 3
    assert sync.stored_at(2) == ([0, 0, 0], [False] * 3)
    assert sync.stored_at(3) == ([0, 127, -128], [True] * 3)


def test_sync_skew_load_wins_over_a_store():
    streams = [sync_stream(200, 40), sync_stream(200, 56), sync_stream(200, 74)]
    stored_at = run_sync(streams, window=120).history[0].resolved_at
    sync = run_sync(streams, window=120, loads={stored_at: [0, 10, 20]})
    assert sync.history[0].start == [36, 52, 70]
    assert sync.stored == [0, 10, 20] and sync.valid == [True] * 3
    assert sync.stored_at(stored_at) == ([0, 0, 0], [False] * 3)
    assert sync.stored_at(stored_at + 1) == ([0, 10, 20], [True] * 3)

    # A load in the next clock replaces the stored skews too, and one before the resolution is overwritten
    sync = run_sync(streams, window=120, loads={stored_at + 1: [0, 10, 20]})
    assert sync.stored_at(stored_at + 1) == ([0, 16, 34], [True] * 3)
    assert sync.stored == [0, 10, 20]
    streams[2] = sync_stream(200, 76)
    sync = run_sync(streams, window=120, loads={3: [0, 16, 35]})
    assert sync.history[0].skew_fix == [False] * 3 and sync.stored == [0, 16, 36]


def test_sync_skew_load_during_resolution_reaches_the_update_only():
    # A load after the clock of the resolution condition leaves the prediction on the old skews, and the missing
    # reader keeps the loaded skew in the update three clocks later
    streams = [sync_stream(200, 40), sync_stream(200, 56), sync_stream(200, 72, errors=(0, 1, 2, 5))]
    condition = run_sync(streams, window=120, stored=[0, 16, 32], valid=[True] * 3).history[0].condition_at
    for clock in (condition, condition + 1, condition + 2):
        sync = run_sync(streams, window=120, stored=[0, 16, 32], valid=[True] * 3, loads={clock: [0, 10, 40]})
        assert sync.history[0].start == [36, 52, 68] and sync.history[0].missing == [False, False, True]
        assert sync.stored == [0, 16, 40] and sync.valid == [True] * 3

    # A load one clock earlier reaches the prediction, and reader 1 is corrected onto its loaded skew
    sync = run_sync(streams, window=120, stored=[0, 16, 32], valid=[True] * 3, loads={condition - 1: [0, 10, 40]})
    assert sync.history[0].start == [36, 46, 76] and sync.history[0].skew_fix == [False, True, False]


def test_sync_no_estimate_marks_the_newest_sector():
    streams = [sync_stream(200, 40), sync_stream(200, 56)]
    sector = run_sync(streams, no_estimate={(1, 5)}).history[0]
    assert sector.no_estimate == [False, True]
    assert sector.outcome == "ok"

    # A flag counts up to the clock before the first pop, and not in that clock
    first_pop = run_sync(streams).history[0].word_clocks[0] - 1
    assert run_sync(streams, no_estimate={(0, first_pop - 1)}).history[0].no_estimate == [True, False]
    assert run_sync(streams, no_estimate={(0, first_pop)}).history[0].no_estimate == [False, False]


def test_sync_gate_fall():
    a = sync_stream(200, 40)
    # Needed positions end at m + N + 8 = 36 + 64 + 8, stream index + 4
    aborted = run_sync([a, a], fall_at=4 + 36 + 64 + 7).history[0]
    assert aborted.outcome == "abort"
    kept = run_sync([a, a], fall_at=4 + 36 + 64 + 8).history[0]
    assert kept.outcome == "ok"


def test_sync_no_pop_in_abort_clock():
    # Whatever lane the fall rides on, the words popped before the kill clock are the sector's last
    a = sync_stream(200, 40)
    seen_pop_clock = False
    for fall_at in range(60, 104):
        sync = run_sync([a, a], fall_at=fall_at)
        sector = sync.history[0]
        assert sector.outcome == "abort", fall_at
        kill = sector.end_clock - 1
        assert all(clock <= kill for clock in sector.word_clocks), fall_at
        marker = [e for e in sync.out if e["aborted"]]
        if not sector.popped:
            # A sector aborted before its first word shows nothing on out
            assert not marker, fall_at
            continue
        assert len(marker) == 1 and marker[0]["clock"] == kill + 1
        seen_pop_clock |= sector.word_clocks[-1] == kill
    assert seen_pop_clock


# Equalizer
def eq_settings(readers, mem, gain=256, freeze=0, target=None, shift=8, carrying=None):
    taps = np.zeros((readers, 10), dtype=np.int64)
    taps[0, 4] = gain
    return [dict(taps=taps, target=np.zeros(mem, dtype=np.int64) if target is None else np.asarray(target),
                 tap_shift=shift, target_shift=shift, tap_freeze=freeze, target_freeze=freeze,
                 readers=(1 << readers) - 1 if carrying is None else carrying)]


def eq_words(symbols, scale, readers=2):
    n_bits = len(symbols) - 16
    y = np.zeros((len(symbols) // 4, readers, 4), dtype=np.int64)
    y[:, 0, :] = (scale * symbols).reshape(-1, 4)
    return y, np.zeros_like(y, dtype=bool), n_bits


def test_eq_identity():
    rng = np.random.default_rng(5)
    bits = rng.integers(0, 2, 64 + 16)
    y, erase, n_bits = eq_words(2 * bits - 1, 32)
    equalizer = Equalizer(1, 2, 2)
    result = equalizer.sector(y, erase, n_bits, 0, eq_settings(2, 2))
    assert np.array_equal(result["z"][0], 32 * (2 * bits[8:8 + n_bits] - 1))
    assert np.array_equal(result["decisions"][0], bits[8:8 + n_bits])
    assert result["err_energy"][0] == 0
    assert result["sig_energy"][0] == 1024 * n_bits
    assert result["erasures"][0] == 0
    assert np.array_equal(result["target"][0], [0, 0])


def test_eq_gain_adapts_and_freeze_holds():
    rng = np.random.default_rng(6)
    bits = rng.integers(0, 2, 1024 + 16)
    y, erase, n_bits = eq_words(2 * bits - 1, 24)
    adapting = Equalizer(1, 2, 2)
    first = adapting.sector(y, erase, n_bits, 0, eq_settings(2, 2, shift=0))
    second = adapting.sector(y, erase, n_bits, 0, eq_settings(2, 2, shift=0))
    assert second["err_energy"][0] < first["err_energy"][0]
    assert (adapting.taps[0, 0, 4] >> ACC_FRACTION) > 256
    frozen = Equalizer(1, 2, 2)
    frozen.sector(y, erase, n_bits, 0, eq_settings(2, 2, freeze=1, shift=0))
    assert (frozen.taps[0, 0, 4] >> ACC_FRACTION) == 256


def test_eq_slicer_uses_target():
    rng = np.random.default_rng(7)
    bits = rng.integers(0, 2, 256 + 16)
    a = 2 * bits - 1
    response = 32 * a + 16 * np.r_[-1, a[:-1]]
    y, erase, n_bits = eq_words(response, 1)
    equalizer = Equalizer(1, 2, 2)
    result = equalizer.sector(y, erase, n_bits, 0, eq_settings(2, 2, freeze=1, target=[16, 0]))
    assert np.array_equal(result["decisions"][0], bits[8:8 + n_bits])
    assert result["err_energy"][0] == 0


def reference_equalizer(x, n_bits, taps, target, tap_shift, target_shift):
    """Straight per-position equalizer for one track and one reader."""
    mem = len(target)
    acc_taps = [(t << 25) + (1 << 24) for t in taps]
    acc_target = [(g << 25) + (1 << 24) for g in target]
    states = [(list(acc_taps), list(acc_target))]
    bits = []
    z_out = []
    words = (n_bits + 16) // 4
    for v in range(words - 2):
        use_taps = [a >> 25 for a in states[max(0, v - 7)][0]]
        use_target = [b >> 25 for b in states[max(0, v - 5)][1]]
        grad_taps = [0] * 10
        grad_target = [0] * mem
        for lane in range(4):
            n = 4 * v - 8 + lane
            window = [x[n + 4 - k] if n + 4 - k >= -8 else 0 for k in range(10)]
            acc = sum(c * w for c, w in zip(use_taps, window))
            z = max(-128, min(127, (acc + 128) >> 8))
            past = [2 * (bits[-i] if len(bits) >= i else 0) - 1 for i in range(1, mem + 1)]
            isi = sum(g * a for g, a in zip(use_target, past))
            bit = 1 if z >= isi else 0
            bits.append(bit)
            error = z - (32 * (2 * bit - 1) + isi)
            if 0 <= n < n_bits:
                z_out.append(z)
                for k in range(10):
                    grad_taps[k] += error * (1 if window[k] >= 0 else -1)
                for i in range(mem):
                    grad_target[i] += error * past[i]
        # A word whose decisions repeat the word before it does not adapt
        if bits[-4:] == (bits[-8:-4] if len(bits) >= 8 else [0] * 4):
            grad_taps = [0] * 10
            grad_target = [0] * mem
        acc_taps = [max(-(1 << 34), min((1 << 34) - 1, a - g * (1 << (15 - tap_shift))))
                    for a, g in zip(acc_taps, grad_taps)]
        acc_target = [max(-(1 << 32), min((1 << 32) - 1, b + g * (1 << (15 - target_shift))))
                      for b, g in zip(acc_target, grad_target)]
        states.append((list(acc_taps), list(acc_target)))
    return z_out, [b >> 25 for b in acc_target]


def test_eq_matches_reference_with_fast_adaptation():
    rng = np.random.default_rng(8)
    n_bits = 256
    bits = rng.integers(0, 2, n_bits + 16)
    a = 2 * bits - 1
    signal = 30 * a + 14 * np.r_[-1, a[:-1]] + rng.integers(-3, 4, len(a))
    x = {n - 8: int(v) for n, v in enumerate(signal)}
    taps = [0, 0, 0, 3, 200, -6, 0, 0, 0, 0]
    expected_z, expected_target = reference_equalizer(x, n_bits, taps, [10, 0], 1, 2)
    y, erase, _ = eq_words(signal, 1)
    settings = eq_settings(2, 2, target=[10, 0], shift=1)
    settings[0]["taps"][0] = taps
    settings[0]["target_shift"] = 2
    result = Equalizer(1, 2, 2).sector(y, erase, n_bits, 0, settings)
    assert list(result["z"][0]) == expected_z
    assert list(result["target"][0]) == expected_target


def test_eq_repeated_words_do_not_adapt():
    # On 2T data every word repeats the one before, so nothing adapts, and one changed word adapts once
    bits = ((np.arange(256 + 16) % 4) < 2).astype(np.int64)
    y, erase, n_bits = eq_words(2 * bits - 1, 24)
    settings = eq_settings(2, 2, target=[8, 0], shift=0)
    periodic = Equalizer(1, 2, 2)
    periodic.sector(y, erase, n_bits, 0, settings)
    assert (periodic.taps[0] == (np.asarray(settings[0]["taps"]) << ACC_FRACTION) + HALF).all()
    assert (periodic.target[0] == (np.array([8, 0]) << ACC_FRACTION) + HALF).all()
    bits[100:104] = [1, 0, 1, 0]
    y, erase, n_bits = eq_words(2 * bits - 1, 24)
    changed = Equalizer(1, 2, 2)
    changed.sector(y, erase, n_bits, 0, settings)
    assert (changed.target[0] != (np.array([8, 0]) << ACC_FRACTION) + HALF).any()


def test_eq_noise_does_not_drift():
    # Zero-mean noise with slow steps must leave the taps and target in use where they were loaded
    rng = np.random.default_rng(9)
    bits = rng.integers(0, 2, 4096 + 16)
    a = 2 * bits - 1
    signal = 32 * a + 16 * np.r_[-1, a[:-1]] + rng.integers(-6, 7, len(a))
    y, erase, n_bits = eq_words(signal, 1)
    settings = eq_settings(2, 2, target=[16, 0])
    equalizer = Equalizer(1, 2, 2)
    result = equalizer.sector(y, erase, n_bits, 0, settings)
    assert list(result["target"][0]) == [16, 0]
    assert ((equalizer.taps[0] >> ACC_FRACTION) == np.asarray(settings[0]["taps"])).all()


def test_eq_erasure_spans_the_taps():
    # A flag at position 14 of reader 1 marks positions 10 to 19, the taps that reach it
    bits = np.ones(64 + 16, dtype=np.int64)
    y, erase, n_bits = eq_words(2 * bits - 1, 20)
    erase[5, 1, 2] = True
    equalizer = Equalizer(1, 2, 2)
    result = equalizer.sector(y, erase, n_bits, 0, eq_settings(2, 2, freeze=1))
    assert result["erasures"][0] == 10
    assert np.flatnonzero(result["erase"][0]).tolist() == list(range(10, 20))


def test_eq_erasure_follows_carrying_readers():
    # Only the tracks whose readers setting names the flagged reader are marked
    bits = np.ones(64 + 16, dtype=np.int64)
    y, erase, n_bits = eq_words(2 * bits - 1, 20)
    erase[5, 1, 2] = True
    erase[0, 0, 0] = True
    settings = eq_settings(2, 2, freeze=1, carrying=0x1) + eq_settings(2, 2, freeze=1, carrying=0x2)
    result = Equalizer(2, 2, 2).sector(y, erase, n_bits, 0, settings)
    assert not result["erase"][0].any() and result["erasures"][0] == 0
    assert np.flatnonzero(result["erase"][1]).tolist() == list(range(10, 20))

    # A flag at position -8 reaches data positions up to -3 only, and one at N + 7 back to N + 3
    erase[:] = False
    erase[0, 0, 0] = True
    erase[-1, 0, 3] = True
    result = Equalizer(1, 2, 2).sector(y, erase, n_bits, 0, eq_settings(2, 2, freeze=1))
    assert not result["erase"][0].any()


def test_eq_erased_positions_do_not_adapt():
    # A flag that covers every data position leaves the taps and target as loaded
    rng = np.random.default_rng(10)
    bits = rng.integers(0, 2, 256 + 16)
    y, erase, n_bits = eq_words(2 * bits - 1, 24)
    erase[:, 1, :] = True
    settings = eq_settings(2, 2, target=[8, 0], shift=0)
    equalizer = Equalizer(1, 2, 2)
    result = equalizer.sector(y, erase, n_bits, 0, settings)
    assert result["erasures"][0] == n_bits and result["err_energy"][0] == 0
    assert (equalizer.target[0] == (np.array([8, 0]) << ACC_FRACTION) + HALF).all()
    settings[0]["readers"] = 0x1
    result = Equalizer(1, 2, 2).sector(y, erase, n_bits, 0, settings)
    assert result["erasures"][0] == 0 and result["err_energy"][0] > 0


def test_eq_small_gradient_adds_up():
    # A target one LSB under the channel gives G[1] = 4 per fresh word, below half a step of the
    # rounded update at target shift 4, and the exact update reaches 48 after 2,048 fresh words
    rng = np.random.default_rng(11)
    equalizer = Equalizer(1, 2, 2)
    reported = []
    for _ in range(12):
        bits = rng.integers(0, 2, 1024 + 16)
        a = 2 * bits - 1
        y, erase, n_bits = eq_words(32 * a + 48 * np.r_[-1, a[:-1]] + 24 * np.r_[-1, -1, a[:-2]], 1)
        settings = eq_settings(2, 2, target=[47, 24], freeze=0, shift=4)
        settings[0]["tap_freeze"] = 1
        reported.append(int(equalizer.sector(y, erase, n_bits, 0, settings)["target"][0][0]))
    assert reported[0] == 47 and reported[-1] == 48
    assert reported == sorted(reported)


# Channel generator
def test_chan_deterministic_and_in_range():
    c = chan.Channel(skew=[0, 12, 40], snr_db=20)
    first = chan.generate(c, [chan.Sector(n=1024)], seed=11)
    second = chan.generate(c, [chan.Sector(n=1024)], seed=11)
    assert np.array_equal(first["adc"], second["adc"])
    assert first["adc"].min() >= -32 and first["adc"].max() <= 31
    assert first["adc"].shape[1:] == (3, 4)


def test_chan_formatter_timing():
    c = chan.Channel(skew=[0, 30, 64], rate=0.75)
    sectors = [chan.Sector(n=1024), chan.Sector(n=1024, gate_gap=True), chan.Sector(n=1024)]
    result = chan.generate(c, sectors, seed=2)
    pulses = np.nonzero(result["pulse"])[0]
    assert len(pulses) == 3
    bps = result["bits_per_sample"]
    for truth, clock in zip(result["sectors"], pulses):
        sync_start = truth["data_start"] - 16
        latest = c.phase + (4 * clock + 3) * bps - 64
        assert sync_start - latest >= c.pulse_lead
        assert sync_start - latest >= 208
        assert c.phase + 4 * clock * bps - 64 >= sync_start - truth["preamble"]
        assert result["gate"][clock]
    fall = result["sectors"][1]["fall_clock"]
    last_bit = result["sectors"][1]["data_start"] + 1023
    assert c.phase + 4 * fall * bps - 64 >= last_bit + 16
    assert not result["gate"][fall]
    assert result["gate"][pulses[2] - 1]


def test_chan_refuses_preamble_without_pulse_clock():
    c = chan.Channel(skew=[0, 30, 64], rate=0.9375, phase=0.4)
    try:
        chan.generate(c, [chan.Sector(n=1024, preamble=208)], seed=2)
    except ValueError as error:
        assert "leaves no clock" in str(error)
    else:
        assert False, "a 208-bit preamble was accepted"

    # Check that the shortest drawn preamble leaves a clock at every write phase
    for phase in np.linspace(0.0, 1.0, 9):
        c = chan.Channel(rate=0.94, offset=0.0025, phase=phase)
        result = chan.generate(c, [chan.Sector(n=1024, preamble=216)], seed=2)
        assert result["pulse"].sum() == 1


def test_chan_bit_times():
    c = chan.Channel(readers=2, tracks=1, skew=[0, 10], rate=0.6, offset=0.004, phase=0.25)
    result = chan.generate(c, [chan.Sector(n=512)], seed=4)
    times = result["sectors"][0]["bit_time"]
    assert times.shape == (2, 512)
    assert np.allclose(np.diff(times[0]), 1.0 / result["bits_per_sample"])
    assert np.allclose(times[1] - times[0], 10.0 / result["bits_per_sample"])


def test_chan_baseline_gain_and_slip():
    c = chan.Channel(readers=2, tracks=1, snr_db=None, rate=0.75)
    sectors = [chan.Sector(n=512), chan.Sector(n=512)]
    plain = chan.generate(c, sectors, seed=5, keep_analog=True)
    c.baseline = 2.0
    offset = chan.generate(c, sectors, seed=5, keep_analog=True)
    assert np.allclose(offset["analog"] - plain["analog"], 2.0)

    # A 6.02 dB gain error doubles the second sector from its preamble on
    c.baseline = 0.0
    louder = chan.generate(c, [chan.Sector(n=512), chan.Sector(n=512, gain_db=20 * np.log10(2.0))], seed=5,
                           keep_analog=True)
    start = int(np.ceil((plain["sectors"][1]["data_start"] - 16 - 256 + 2) / plain["bits_per_sample"]))
    assert np.allclose(louder["analog"][:, start:start + 400], 2 * plain["analog"][:, start:start + 400])
    assert np.allclose(louder["analog"][:, :100], plain["analog"][:, :100])

    # A write splice moves the sector's bits and its formatter timing by the slip
    slipped = chan.generate(c, [chan.Sector(n=512), chan.Sector(n=512, slip=0.5)], seed=5)
    shift = slipped["sectors"][1]["bit_time"] - plain["sectors"][1]["bit_time"]
    assert np.allclose(shift, 0.5 / plain["bits_per_sample"])
    assert np.array_equal(slipped["sectors"][0]["bit_time"], plain["sectors"][0]["bit_time"])


def test_chan_asperity_decay_and_wander_crossing():
    c = chan.Channel(readers=2, tracks=1, snr_db=None, rate=0.75)
    sectors = [chan.Sector(n=512)]
    plain = chan.generate(c, sectors, seed=5, keep_analog=True)
    start = plain["sectors"][0]["data_start"]
    u = np.arange(plain["analog"].shape[1]) * plain["bits_per_sample"]

    # Decay exponentially over the given samples and end abruptly after the length
    c.asperities = [(0, 1, 100, 60, 40.0, 200)]
    hit = chan.generate(c, sectors, seed=5, keep_analog=True)
    added = hit["analog"] - plain["analog"]
    x = u - (start + 100)
    inside = (x >= 0) & (x < 60)
    want = 40.0 * (1.0 - np.exp(-x[inside] / 2.0)) * np.exp(-x[inside] / (200 * 0.75))
    assert np.allclose(added[1, inside], want) and not added[1, ~inside].any() and not added[0].any()
    assert added[1, inside][-1] > 40.0 * np.exp(-60 / 150) - 0.1

    # Place the zero crossing of the wander, and draw the same noise as with a drawn phase
    c.asperities = []
    c.snr_db = 30.0
    c.wander = [(2.0, 400)]
    drawn = chan.generate(c, sectors, seed=5, keep_analog=True)
    c.wander = [(-2.0, 400, 0, 100)]
    placed = chan.generate(c, sectors, seed=5, keep_analog=True)
    added = placed["analog"] - plain["analog"]
    assert np.allclose(added, -2.0 * np.sin(2.0 * np.pi * (u - start - 100) / 400))
    assert np.allclose(placed["analog_noisy"] - placed["analog"], drawn["analog_noisy"] - drawn["analog"])


# Whole sample path
def path_stimulus(rate=0.9375, offset=0.0, phase=0.3, skew=(0, 20, 40), n_bits=1024, snr=30.0, seed=3,
                  data=None, **channel):
    # Draw one sector and the settings matched to its channel
    c = chan.Channel(readers=len(skew), tracks=3, skew=list(skew), snr_db=snr, rate=rate,
                     offset=offset, phase=phase, **channel)
    stimulus = chan.generate(c, [chan.Sector(n=n_bits, data=data)], seed=seed)
    cfg = sample_path.make_cfg(READERS=len(skew))
    settings = chan.matched_settings(c, mem=cfg["ISI_MEM"])
    settings["det"] = dict(sector_bits=n_bits)
    return stimulus, cfg, settings


def path_case(**options):
    stimulus, cfg, settings = path_stimulus(**options)
    records = sample_path.run_sample_path(cfg, stimulus["adc"], stimulus["gate"], stimulus["pulse"], [settings])
    return stimulus, records


def test_path_record_contract():
    _, records = path_case()
    assert len(records) == 1
    record = records[0]
    for key in ("kind", "missing", "skew", "n", "z", "erase", "target", "err_energy", "sig_energy",
                "erasures", "det", "iti", "sync_pattern", "bank"):
        assert key in record
    assert record["kind"] == "ok"
    assert record["bank"] == 1
    assert record["z"].shape == (3, 1024)
    assert record["erase"].shape == (3, 1024)
    assert record["target"].shape == (3, 4)
    assert record["z"].min() >= -128 and record["z"].max() <= 127


def test_path_repeatable():
    _, first = path_case(seed=9)
    _, second = path_case(seed=9)
    assert np.array_equal(first[0]["z"], second[0]["z"])


def test_path_skew_measured():
    _, records = path_case(skew=(0, 20, 40))
    record = records[0]
    assert record["missing"] == [False, False, False]
    assert all(abs(s - e) <= 1 for s, e in zip(record["skew"], (0, 20, 40)))


def test_path_tentative_decisions_follow_data():
    stimulus, records = path_case(n_bits=2048)
    record = records[0]
    truth = stimulus["sectors"][0]["data"]
    for t in range(3):
        errors = np.mean(record["decisions"][t][8:-8] != truth[t][8:-8])
        assert errors < 0.01, f"track {t} tentative error rate {errors:.3f}"


def test_path_periodic_data_keeps_lock():
    # Data of period six gives the timing detector 2.3 times the gain of random data
    data = np.resize(np.array([1, 1, 1, 0, 0, 0], dtype=np.int8), (3, 2048))
    _, records = path_case(n_bits=2048, data=data)
    record = records[0]
    assert record["kind"] == "ok"
    for t in range(3):
        errors = int(np.sum(record["decisions"][t][8:-8] != data[t][8:-8]))
        assert errors == 0, f"track {t}: {errors} wrong tentative decisions on 111000 data"


def test_path_front_end_loop_delays():
    # Rebuild the front end from the traced loop errors with the stated delays
    stimulus, cfg, settings = path_stimulus(seed=5)
    settings["fe"].update(gain_shift=4, baseline_shift=5)
    _, trace = sample_path.run_sample_path(cfg, stimulus["adc"], stimulus["gate"], stimulus["pulse"], [settings],
                                           trace=True)
    adc = stimulus["adc"].astype(np.int64)
    clocks = adc.shape[0]
    pulse = stimulus["pulse"]
    fill = sample_path.FILL_BLOCKS

    # Use the errors of block a only if it is unflagged and no start marker follows it up to the block at the stage
    def used(a, until, r):
        flagged = a >= 0 and bool(trace["fe_erase"][a, r].any())
        return not flagged and not pulse[max(a + 1, 0):until + 1].any()

    for r in range(3):
        sg = np.zeros(clocks, dtype=np.int64)
        sb = np.zeros(clocks, dtype=np.int64)
        for n in range(clocks - 1):
            for bit in trace["itr"][n][r]["bits"]:
                if bit["valid"]:
                    sg[n] += int(np.sign(bit["level"])) * bit["err"]
                    sb[n] += bit["err"]
        fs = [sum(int(np.sign(b["level"])) * b["err"] for b in blk[r]["bits"] if b["valid"]) for blk in trace["fill"]]
        fb = [sum(b["err"] for b in blk[r]["bits"] if b["valid"]) for blk in trace["fill"]]
        gain_acc, base_acc = 1 << 18, 0

        # Start with the clocks before ADC block 0, whose stages hold no block or the input register's
        for n in range(1 - fill, clocks):
            bank = settings if n >= np.argmax(pulse) else sample_path.default_settings(cfg)
            fe = bank["fe"]
            if n >= 0 and pulse[n]:
                g, bl = fe["gain"], 0
            else:
                g, bl = gain_acc >> 8, base_acc >> 8
            if n >= 0:
                u = 4 * adc[n, r]
                expected = np.clip(((u * g + 512) >> 10) - bl, -128, 127)
                assert np.array_equal(trace["fe_x"][n, r], expected), (r, n)
            if n >= 0 and pulse[n]:
                gain_acc, base_acc = fe["gain"] * 256, 0
            else:
                if used(n - 39, n, r) and n - 10 < 0 and n - 10 >= -fill:
                    gain_acc = min(max(gain_acc - ((fs[n - 10 + fill] * 256) >> fe["gain_shift"]), 0), (1 << 20) - 1)
                if used(n - 39, n, r) and n >= 10:
                    gain_acc = min(max(gain_acc - ((sg[n - 10] * 256) >> fe["gain_shift"]), 0), (1 << 20) - 1)
                if used(n - 38, n + 1, r) and n - 9 < 0 and n - 9 >= -fill:
                    base_acc = min(max(base_acc + ((fb[n - 9 + fill] * 256) >> fe["baseline_shift"]), -32768), 32767)
                if used(n - 38, n + 1, r) and n >= 9:
                    base_acc = min(max(base_acc + ((sb[n - 9] * 256) >> fe["baseline_shift"]), -32768), 32767)


class UnrebasedFrontEnd(FrontEnd):
    def block(self, *args):
        out = super().block(*args)
        self.rebase = 0
        return out


def test_path_rebase_reaches_the_delay_line_output():
    # Under baseline wander at baseline_shift 6 every sample leaves the delay line with the baseline of the
    # block 19 behind it, and the tentative decisions are right only with the rebase
    stimulus, cfg, settings = path_stimulus(n_bits=2048, baseline=-2.0, wander=[[2.0, 1500]], seed=11)
    settings["fe"].update(gain_shift=4, baseline_shift=6)
    seen = {}
    original = TimingRecovery._resample

    def resample(self, block, window, erase_window, *rest):
        seen[self.reader, block - self.delay] = list(window)
        return original(self, block, window, erase_window, *rest)

    TimingRecovery._resample = resample
    try:
        records, trace = sample_path.run_sample_path(cfg, stimulus["adc"], stimulus["gate"], stimulus["pulse"],
                                                     [settings], trace=True)
    finally:
        TimingRecovery._resample = original
    rebase, baseline, x, flags = trace["rebase"], trace["fe_baseline"], trace["fe_x"], trace["fe_erase"]
    clocks = x.shape[0]
    assert np.array_equal(rebase[REBASE_SPAN:], baseline[REBASE_SPAN:] - baseline[:-REBASE_SPAN])
    assert np.count_nonzero(rebase) > clocks // 4

    def leaving(k, r):
        late = rebase[k + REBASE_SPAN, r]
        return [v if flag else min(max(v - late, -128), 127) for v, flag in zip(x[k, r], flags[k, r])]

    for r in range(3):
        for k in range(1, clocks - ITR_LOOKAHEAD - 1):
            window = leaving(k - 1, r)[3:] + leaving(k, r) + leaving(k + 1, r)[:2]
            assert seen[r, k] == window, (r, k)

    truth = stimulus["sectors"][0]["data"]
    wrong = [int(np.sum(records[0]["decisions"][t][8:-8] != truth[t][8:-8])) for t in range(3)]
    assert wrong == [0, 0, 0], wrong
    units = dict(sample_path.FIXED_UNITS, front_end=UnrebasedFrontEnd)
    records = sample_path.run_sample_path(cfg, stimulus["adc"], stimulus["gate"], stimulus["pulse"], [settings],
                                          units=units)
    wrong = [int(np.sum(records[0]["decisions"][t][8:-8] != truth[t][8:-8])) for t in range(3)]
    print(f"test_path_rebase_reaches_the_delay_line_output: {wrong} wrong tentative decisions without the rebase")
    assert sum(wrong) > 0


def test_path_timing_targets():
    # Acquisition within 100 bits of the start marker and RMS phase error under 0.02 bit from bit 400
    misses = []
    worst_acquired = 0
    worst_rms = 0.0
    worst_preamble = 0.0
    for rate in (0.5, 0.94):
        for offset in (-0.005, 0.005):
            for phase in (0.0, 0.25, 0.5, 0.75):
                stimulus, cfg, settings = path_stimulus(rate=rate, offset=offset, phase=phase)
                _, trace = sample_path.run_sample_path(cfg, stimulus["adc"], stimulus["gate"], stimulus["pulse"],
                                                       [settings], trace=True)
                first = stimulus["sectors"][0]["pulse_clock"]
                last = stimulus["sectors"][0]["fall_clock"] + ITR_LOOKAHEAD
                for r in range(3):
                    # Count bits from the acquisition's bit 0, which carries the start marker
                    bits = [bit for block in trace["itr"][first:last] for bit in block[r]["bits"]]
                    begin = next(k for k, bit in enumerate(bits) if bit["start"])
                    instants = np.array([bit["instant"] for bit in bits[begin:]]) / 65536.0
                    position = phase + instants * stimulus["bits_per_sample"] - stimulus["skew"][r]
                    error = position - np.round(position)
                    late = np.nonzero(np.abs(error) > 0.05)[0]
                    acquired = late.max() + 1 if len(late) else 0
                    rms = np.sqrt(np.mean(error[400:] ** 2))
                    preamble = np.abs(error[100:128]).max()
                    worst_acquired = max(worst_acquired, acquired)
                    worst_rms = max(worst_rms, rms)
                    worst_preamble = max(worst_preamble, preamble)
                    if acquired > 100 or rms >= 0.02:
                        print(f"test_sample_path: ratio {rate} offset {offset} phase {phase} reader {r}: "
                              f"first bit within 0.05 bit for good {acquired}, worst error of bits 100 to 127 "
                              f"{preamble:.3f} bit, rms from bit 400 {rms:.4f} bit", flush=True)
                        misses.append(f"ratio {rate} offset {offset} phase {phase} reader {r}")
    print(f"test_sample_path: timing targets met in {48 - len(misses)} of 48 runs, worst acquisition "
          f"{worst_acquired} bits, worst rms {worst_rms:.4f} bit, worst error of bits 100 to 127 "
          f"{worst_preamble:.3f} bit", flush=True)
    assert not misses, f"{len(misses)} of 48 runs miss: " + "; ".join(misses[:4])


def multi_sector_case(sectors, sequence, snr=40.0, asperities=(), seed=3):
    c = chan.Channel(skew=[0, 20, 40], snr_db=snr, rate=0.9375, phase=0.3, asperities=list(asperities))
    stimulus = chan.generate(c, sectors, seed=seed)
    cfg = sample_path.make_cfg()
    settings = chan.matched_settings(c, mem=cfg["ISI_MEM"])
    sequence = [None if entry is None else dict(entry) for entry in sequence]
    sequence[0] = sample_path.merge(settings, sequence[0])
    return stimulus, sample_path.run_sample_path(cfg, stimulus["adc"], stimulus["gate"], stimulus["pulse"], sequence)


def test_path_back_to_back_banks():
    sectors = [chan.Sector(n=1024), chan.Sector(n=2048), chan.Sector(n=1024), chan.Sector(n=1024)]
    sequence = [dict(det=dict(sector_bits=1024)), dict(det=dict(sector_bits=2048)),
                dict(det=dict(sector_bits=1024)), None]
    _, records = multi_sector_case(sectors, sequence)
    assert [r["kind"] for r in records] == ["ok"] * 4
    assert [r["bank"] for r in records] == [1, 0, 1, 1]
    assert [r["n"] for r in records] == [1024, 2048, 1024, 1024]
    assert [r["z"].shape[1] for r in records] == [1024, 2048, 1024, 1024]


def test_path_gate_fall_mid_sector_aborts():
    sectors = [chan.Sector(n=1024, gate_fall=512), chan.Sector(n=1024)]
    sequence = [dict(det=dict(sector_bits=1024)), None]
    _, records = multi_sector_case(sectors, sequence)
    assert [r["kind"] for r in records] == ["abort", "ok"]
    assert records[0]["z"] is None


def test_path_gate_fall_after_last_bit_completes():
    # The formatter rule lets the gate fall once the latest reader is 16 bits past the last data bit
    sectors = [chan.Sector(n=1024, gate_fall=1024 - 1 + 16), chan.Sector(n=1024)]
    sequence = [dict(det=dict(sector_bits=1024)), None]
    _, records = multi_sector_case(sectors, sequence)
    assert [r["kind"] for r in records] == ["ok", "ok"]


def test_path_thermal_asperity_erases():
    sectors = [chan.Sector(n=2048)]
    sequence = [dict(det=dict(sector_bits=2048), fe=dict(ta_enable=1))]
    _, records = multi_sector_case(sectors, sequence, asperities=[(0, 1, 900, 200, 40.0)])
    record = records[0]
    assert record["kind"] == "ok"

    # Only track 1, which reader 1 carries alone, is flagged
    erased = np.nonzero(record["erase"][1])[0]
    assert 100 <= len(erased) <= 240
    assert erased.min() >= 880 and erased.max() <= 1120
    assert not record["erase"][0].any() and not record["erase"][2].any()
    assert record["erasures"].tolist() == record["erase"].sum(axis=1).tolist()


def test_path_missing_reader_realigned():
    # Erase reader 2's mark in the second sector, which then reads from the first sector's skew
    sectors = [chan.Sector(n=1024), chan.Sector(n=1024)]
    sequence = [dict(det=dict(sector_bits=1024), fe=dict(ta_enable=1)), None]
    stimulus, records = multi_sector_case(sectors, sequence, snr=30.0, asperities=[(1, 2, -24, 40, 45.0)])
    assert records[0]["missing"] == [False, False, False]
    assert records[1]["missing"] == [False, False, True]
    # Only the missing reader keeps its stored skew, and the found readers measure theirs again
    assert records[1]["skew"][2] == records[0]["skew"][2]
    # The flagged samples leave as zero, so the equalizer's slicer errs only inside the flagged span and in
    # the few bits after it that its decision feedback carries the span's errors into
    truth = stimulus["sectors"][1]["data"][2][:1024]
    wrong = np.flatnonzero(records[1]["decisions"][2] != truth)
    flagged = np.flatnonzero(records[1]["erase"][2])
    assert len(flagged) and wrong.max() <= flagged.max() + 8
    assert np.isin(wrong[wrong < flagged.min()], flagged).all()


def test_path_no_estimate_reaches_the_record():
    # An asperity over reader 2's preamble windows in the second sector leaves that reader without an estimate
    sectors = [chan.Sector(n=1024), chan.Sector(n=1024)]
    sequence = [dict(det=dict(sector_bits=1024), fe=dict(ta_enable=1)), None]
    _, records = multi_sector_case(sectors, sequence, snr=30.0, asperities=[(1, 2, -220, 30, 45.0)])
    assert records[0]["no_estimate"] == [False] * 3
    assert records[1]["no_estimate"] == [False, False, True]
    assert lifecycle.sync_flags(records[1]) & (1 << 14) and not lifecycle.sync_flags(records[0])


# Double-precision model
def test_float_equalizer_identity():
    rng = np.random.default_rng(5)
    bits = rng.integers(0, 2, 64 + 16)
    y, erase, n_bits = eq_words(2 * bits - 1, 32)
    equalizer = float_path.FloatEqualizer(1, 2, 2)
    result = equalizer.sector(y.astype(float), erase, n_bits, 0, eq_settings(2, 2))
    assert np.allclose(result["z"][0], 32 * (2 * bits[8:8 + n_bits] - 1))
    assert result["err_energy"][0] == 0


def test_float_angle_and_interpolator():
    assert abs(float_path.float_angle(100, 50)[0] * 1024 - 302.2) < 0.1
    assert float_path.float_angle(-50, 100)[1] == 1
    assert abs(float_path.lagrange([-1.0, 0.0, 1.0, 8.0], 0.5) - 0.125) < 1e-12


def test_float_acquisition_places_block_j():
    # The double-precision look-ahead must place block J on a clean tone as the bit-exact one does
    step = 0x11111
    for scale in (0.996, 1.004):
        period = 4.0 * step / 65536.0 * scale
        timer = float_path.FloatTimingRecovery()
        timer.decisions = "slicer"
        errors = []
        for c in range(90):
            times = np.arange(4 * c - 1, 4 * c + 6)
            window = list(40.0 * np.cos(2.0 * np.pi * (times - 10.3) / period))
            bits, _ = timer.block(c, window, [False] * 7, c == 2, False, dict(ACQ_SET, step=step))
            acq = timer.ahead.last
            if acq is not None and c >= acq["due"]:
                assert acq["J"] == acq["b89"] + 12 - ITR_LOOKAHEAD and timer.aiding
                for bit in bits:
                    x = (bit["nco_instant"] / 65536.0 - 10.3 - period / 8.0) / (period / 4.0)
                    errors.append(x - round(x))
        assert len(errors) > 100 and max(abs(e) for e in errors) < 0.01, scale


def test_float_delay_line_rebases_without_saturation():
    rng = np.random.default_rng(23)
    clocks = 90
    samples = (rng.random(4 * (clocks + 2)) * 240.0 - 120.0).tolist()
    erase = [bool(v) for v in rng.random(4 * (clocks + 2)) < 0.1]
    rebases = (rng.random(clocks) * 500.0 - 250.0).tolist()
    settings = dict(ITR_SET, step=0x12345, nominal=[16, 32, 16])
    blocks = [(samples[4 * c:4 * c + 7], erase[4 * c:4 * c + 7], False, False, settings) for c in range(clocks)]
    delayed = float_path.FloatTimingRecovery()
    direct = float_path.FloatTimingRecovery(0)
    for c in range(clocks):
        got, _ = delayed.block(c, *blocks[c], rebase=rebases[c])
        window, flags = rebased_window(blocks, rebases, c - ITR_LOOKAHEAD, saturate=False)
        want, _ = direct.block(c, window, flags, False, False, settings)
        # Compare the instants to a millionth of a sample, because their origins differ by D blocks
        for bits, origin in ((got, ITR_LOOKAHEAD * 4), (want, 0)):
            for bit in bits:
                for key in ("instant", "nco_instant"):
                    if bit[key] is not None:
                        bit[key] = round(bit[key] / 65536.0 + origin, 6)
        assert got == want, c


def test_float_fe_loops_follow_the_fixed_point_rules():
    # At shifts of 8 and below every update is exact in both models, so the accumulators agree block by block
    # only if the double-precision front end drops the same errors and reads the same settings: errors of
    # blocks before a restart or with a flag are dropped, and shifts and freezes come from the error's block
    rng = np.random.default_rng(24)
    settings = [dict(FE_SET, gain_shift=6, baseline_shift=7, ta_enable=1, ta_threshold=100, ta_hangover=2)]
    for n in range(1, 400):
        settings.append(settings[-1])
        if n in (60, 140, 230):
            settings[-1] = dict(settings[-1], gain_shift=int(rng.integers(5, 9)), baseline_shift=int(rng.integers(5, 9)),
                                gain_freeze=int(n == 140), baseline_freeze=int(n == 230), gain=900, baseline=-7)
    starts = (60, 140, 230)
    blocks = [[int(v) for v in rng.integers(-6, 7, 4)] for _ in range(400)]
    blocks[100] = [60, 60, 60, 60]
    blocks[300] = [-60, -60, -60, -60]
    fixed, double = FrontEnd(), float_path.FloatFrontEnd()
    for front in (fixed, double):
        for block, bank in zip(blocks, settings):
            front.detect(block, bank)
    # The baseline after a flagged span is the middle of the samples' range in both, which the fixed-point unit
    # takes at its rounded gain and rounds down, so from there on the two differ by what the estimate rounded
    baselines = []
    offset = 0.0
    estimates = []
    for n, (block, bank) in enumerate(zip(blocks, settings)):
        sums = int(rng.integers(-60, 61)), int(rng.integers(-60, 61)), 10
        _, erase = fixed.block(block, n in starts, bank, *sums)
        double.block(block, n in starts, bank, *sums)
        assert fixed.gain_acc == double.gain * (1 << 18), n
        if double.span_applied:
            offset = fixed.base_acc / 256 - double.base
            estimates.append(n)
            assert abs(offset) <= 1.0, (n, offset)
        assert fixed.base_acc == (double.base + offset) * 256, n
        baselines.append(double.baseline)
        assert double.rebase == baselines[n] - (baselines[n - REBASE_SPAN] if n >= REBASE_SPAN else 0.0)
    assert fixed.history[100][1] and fixed.history[300][1]
    # The second span ends in the sector whose baseline is frozen, which keeps its baseline
    assert len(estimates) == 1 and 100 < estimates[0] < 140, estimates


def first_sector_of_case(name, load):
    """Sample path of the first sector of a top-level case, with its skews loaded halfway through the idle
    time before it or not, and each track's wrong slicer decisions at shifts of -3 to 3 bits."""
    import yaml
    from model import run_case
    with open(os.path.join(os.path.dirname(os.path.dirname(os.path.abspath(__file__))), "tests", "cases",
                           name)) as handle:
        case = yaml.safe_load(handle)
    cfg = sample_path.make_cfg()
    channel = run_case.channel_from_case(cfg, case)
    sectors = run_case.sectors_from_case(case)[:1]
    stimulus = chan.generate(channel, sectors, seed=case["seed"])
    idle = run_case.IDLE_LINES
    adc = np.concatenate([np.zeros((idle,) + stimulus["adc"].shape[1:], dtype=np.int64), stimulus["adc"]])
    gate = np.concatenate([np.zeros(idle, dtype=bool), stimulus["gate"]])
    pulse = np.concatenate([np.zeros(idle, dtype=bool), stimulus["pulse"]])
    settings = run_case.sector_settings(cfg, case, channel, sectors)
    loads = {idle // 2: case["sectors"][0]["skew_load"]} if load else None
    record = sample_path.run_sample_path(cfg, adc, gate, pulse, settings, skew_loads=loads)[0]
    data = np.asarray(stimulus["sectors"][0]["data"])
    decided = np.asarray(record["decisions"])
    n = data.shape[1]
    errors = [[int((decided[t, max(0, -k):min(n, n - k)] != data[t, max(0, k):min(n, n + k)]).sum())
               for k in range(-3, 4)] for t in range(cfg["TRACKS"])]
    return record, errors


def test_path_skew_load_places_a_hidden_mark_after_reset():
    # An asperity hides reader 2's mark in the first sector after reset: the loaded skews keep track 2 on its
    # bits, and without them it is placed 32 bits early and lost
    record, errors = first_sector_of_case("skew_load_reset.yaml", load=True)
    assert record["kind"] == "ok" and record["missing"] == [False, False, True]
    assert record["skew"][2] - record["skew"][1] == -32
    assert all(track[3] == min(track) and track[3] < 100 for track in errors), errors
    record, errors = first_sector_of_case("skew_load_reset.yaml", load=False)
    assert record["kind"] == "ok" and record["missing"] == [False, False, True]
    assert errors[0][3] < 100 and errors[1][3] < 100
    assert min(errors[2]) > 0.3 * 2048, errors


def test_float_path_records():
    stimulus, cfg, settings = path_stimulus(snr=40.0)
    records = float_path.run_float_sample_path(cfg, stimulus["adc"], stimulus["gate"], stimulus["pulse"],
                                               [settings])
    assert records[0]["kind"] == "ok"
    assert records[0]["z"].dtype == np.float64
    assert records[0]["z"].shape == (3, 1024)


if __name__ == "__main__":
    sys.exit(1 if selftest.run_all(dict(globals()), "test_sample_path") else 0)
