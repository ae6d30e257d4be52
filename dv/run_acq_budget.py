#!/usr/bin/env python3
"""Acquisition budget of the double-precision timing recovery"""

import argparse
import math
import os
import sys
import time

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, ROOT)

from dv.model.float_path import FloatTimingRecovery  # noqa: E402
from dv.model.itr import ITR_LOOKAHEAD, TimingRecovery  # noqa: E402

PHASES = 16
PULSE_CLOCK = 40
PREAMBLE_AFTER = 144
LEAD_BITS = 40
ROLL_OFF = 0.3
PULSE_SPAN = 10
ADC_SCALE = 4.0
ADC_MIN = -32
ADC_MAX = 31
NOMINAL = (16, 32, 16)
NOISE = 0.4
JITTER = 0.02
THRESHOLD = 0.05
LAST_BIT = 100
RMS_FROM = 400
RUN_BITS = 1100
RMS_LIMIT = 0.02
FIRST_CORRECTION_BLOCKS = 8
WINDOW_CENTRES = (13.5, 77.5)
WINDOW_SPACING = 64
PRESET_STEPS = (0.08, 0.10, 0.12)

# Loop shifts of the unit test as (kp, ki, kp_pre, ki_pre)
GAINS = {0.5: (4, 4, 3, 2), 0.94: (5, 5, 5, 4)}
OFFSETS = (-0.005, 0.005)


def log(message):
    print(f"run_acq_budget: {message}", flush=True)


def nyquist(t):
    t = np.asarray(t, dtype=float)
    out = np.ones_like(t)
    nonzero = t != 0.0
    x = t[nonzero]
    sinc = np.sin(np.pi * x) / (np.pi * x)
    denominator = 1.0 - (2.0 * ROLL_OFF * x) ** 2
    singular = np.abs(denominator) < 1e-9
    out[nonzero] = np.where(singular, sinc * np.pi / 4.0,
                            sinc * np.cos(np.pi * ROLL_OFF * x) / np.where(singular, 1.0, denominator))
    return out


def pulse(t):
    # The target-shaped pulse, cut off where the unit test's table ends
    h0, h1, h2 = NOMINAL
    value = h0 * nyquist(t) + h1 * nyquist(t - 1.0) + h2 * nyquist(t - 2.0)
    return np.where((t >= -PULSE_SPAN) & (t < PULSE_SPAN), value, 0.0)


def preamble(m):
    return np.where(np.mod(m, 4) < 2, 1.0, -1.0)


def stimulus(ratio, offset, phase_step, clocks, rng, noise, jitter, analog):
    """Front-end output of one unit-test run: a 2T preamble, then random data, with jitter and ADC noise."""
    period = (1.0 / ratio) * (1.0 + offset)
    first_centre = phase_step * period / PHASES - LEAD_BITS * period
    data_from = int((4.0 * PULSE_CLOCK - first_centre) / period) + PREAMBLE_AFTER
    times = np.arange(4 * clocks, dtype=float)
    count = int((times[-1] - first_centre) / period) + 2 * PULSE_SPAN + 2
    m = np.arange(count)
    symbols = np.where(m < data_from, preamble(m), 2.0 * rng.integers(0, 2, count) - 1.0)
    shifts = jitter * rng.standard_normal(count)

    # Sum the pulses of the symbols around every sample time, with the preamble before symbol 0
    bit_time = (times - first_centre) / period
    centre = np.floor(bit_time).astype(np.int64)
    value = np.zeros_like(times)
    for k in range(-PULSE_SPAN + 1, PULSE_SPAN + 1):
        index = centre + k
        inside = index >= 0
        a = np.where(inside, symbols[np.clip(index, 0, count - 1)], preamble(index))
        shift = np.where(inside, shifts[np.clip(index, 0, count - 1)], 0.0)
        value += a * pulse(bit_time - index - shift)

    # Quantize as the ADC does and scale as the front end does at unity gain
    if analog:
        return value + ADC_SCALE * noise * rng.standard_normal(len(value)), period, first_centre
    codes = np.clip(np.floor(value / ADC_SCALE + noise * rng.standard_normal(len(value)) + 0.5), ADC_MIN, ADC_MAX)
    return ADC_SCALE * codes, period, first_centre


def run(ratio, offset, phase_step, seed, bits, noise, jitter, analog, fixed=False):
    """Phase error of every bit from the acquisition's bit 0, and the bits of blocks J and J + 8."""
    rng = np.random.default_rng([seed, int(ratio * 100), int(offset * 1000) + 10, phase_step])
    clocks = PULSE_CLOCK + ITR_LOOKAHEAD + int(bits / ratio / 4.0) + 16
    x, period, first_centre = stimulus(ratio, offset, phase_step, clocks + 2, rng, noise, jitter, analog)
    kp, ki, kp_pre, ki_pre = GAINS[ratio]
    idle = dict(step=int(round(65536.0 / ratio)), nominal=list(NOMINAL), kp_shift=kp, ki_shift=ki,
                kp_pre_shift=kp_pre, ki_pre_shift=ki_pre, loop_freeze=1, acq_enable=0, source=[0])
    sector = dict(idle, loop_freeze=0, acq_enable=1)
    flat = np.concatenate([[0.0], x])

    # Run the bit-exact model instead where asked, on the same front-end samples
    if fixed:
        flat = np.round(flat).astype(np.int64)
    timer = TimingRecovery() if fixed else FloatTimingRecovery()
    instants = []
    for c in range(clocks):
        settings = sector if c >= PULSE_CLOCK else idle
        out, _ = timer.block(c, flat[4 * c:4 * c + 7].tolist(), [False] * 7, c == PULSE_CLOCK, False, settings)
        instants += [(bit["instant"], bit["start"]) for bit in out]
    begin = next(k for k, (_, start) in enumerate(instants) if start)
    times = np.array([instant for instant, _ in instants[begin:]]) / 65536.0
    position = (times - first_centre) / period
    error = position - np.round(position)

    # Find the first bits of block J and of block J + 8, whose instants follow from their blocks
    estimate = timer.ahead.last
    first_j = estimate["first_j"]
    correction_start = 4.0 * (estimate["c0"] + estimate["J"] + FIRST_CORRECTION_BLOCKS - ITR_LOOKAHEAD)
    first_correction = int(np.argmax(times >= correction_start))
    errors = estimate_errors(estimate, idle["step"] / 65536.0, period, first_centre, fixed)
    return error, first_j, first_correction, bool(estimate["dropped"]), errors


def wrap_bit(value):
    return value - math.floor(value + 0.5)


def estimate_errors(estimate, step, period, first_centre, fixed):
    """Errors of the window phases and the drift in bits, and of the frequency preset relative to the offset."""
    # Look-ahead bit n lies at 4 * PULSE_CLOCK + n * step, and a window's angle reads its centre half a bit on
    def true_phase(n):
        return wrap_bit((4.0 * PULSE_CLOCK + n * step - first_centre) / period - 0.5)

    scale = 1024.0 if fixed else 1.0
    m2 = estimate["m2"] / scale
    dm = estimate["dm"] / scale
    drift = WINDOW_SPACING * (step / period - 1.0)
    freq = estimate["F"] / 2.0 ** 24 if fixed else estimate["F"]
    return dict(window1=wrap_bit(wrap_bit(m2 - dm) - true_phase(WINDOW_CENTRES[0])),
                window2=wrap_bit(m2 - true_phase(WINDOW_CENTRES[1])), drift=dm - drift,
                preset=freq / (period - step) - 1.0)


def report(ratio, results):
    """Worst, 99th percentile and RMS of the phase error at every fourth bit from block J to bit 100."""
    first = min(min(r[1] for r in results[offset]) for offset in OFFSETS)
    rows = list(range(first, LAST_BIT, 4)) + [LAST_BIT]
    log(f"ratio {ratio}: phase error in bits at bit n, over {len(results[OFFSETS[0]])} runs per offset")
    print("   bit" + "".join(f"     offset {offset * 100:+.1f} %     " for offset in OFFSETS), flush=True)
    print("      " + "   worst    p99    rms" * len(OFFSETS), flush=True)
    for n in rows:
        line = f"{n:6d}"
        for offset in OFFSETS:
            values = np.array([error[n] for error, first_j, *_ in results[offset] if first_j <= n])
            magnitude = np.abs(values)
            line += f"  {magnitude.max():.4f} {np.percentile(magnitude, 99):.4f} {np.sqrt(np.mean(values ** 2)):.4f}"
        print(line, flush=True)
    for offset in OFFSETS:
        entries = results[offset]
        inside = sum(1 for error, first_j, *_ in entries if np.abs(error[first_j:LAST_BIT + 1]).max() <= THRESHOLD)
        worst = max(np.abs(error[first_j:LAST_BIT + 1]).max() for error, first_j, *_ in entries)
        first_j = sorted({e[1] for e in entries})
        corrections = sorted({e[2] for e in entries})
        line = (f"ratio {ratio} offset {offset * 100:+.1f} %: block J at bit {first_j}, first correction at bit "
                f"{corrections}, {inside} of {len(entries)} runs within {THRESHOLD} bit from block J to bit "
                f"{LAST_BIT}, worst {worst:.4f} bit")
        if len(entries[0][0]) >= RUN_BITS:
            rms = [np.sqrt(np.mean(error[RMS_FROM:RUN_BITS] ** 2)) for error, *_ in entries]
            line += (f", worst RMS of bits {RMS_FROM} to {RUN_BITS - 1} {max(rms):.4f} bit "
                     f"({sum(1 for value in rms if value >= RMS_LIMIT)} runs at {RMS_LIMIT} bit or more)")
        dropped = sum(1 for e in entries if e[3])
        if dropped:
            line += f", {dropped} runs without an estimate"
        log(line)


def report_estimates(ratio, results):
    """Spread of the window phases, the drift and the preset, their Gaussian tail and the runs acquired late."""
    entries = [e for offset in OFFSETS for e in results[offset]]
    count = len(entries)
    errors = {key: np.array([e[4][key] for e in entries]) for key in ("window1", "window2", "drift", "preset")}
    sigma = errors["preset"].std()
    log(f"ratio {ratio}: {count} estimates, phase error sd {errors['window1'].std() * 1024:.2f}/1024 bit in window 1 "
        f"and {errors['window2'].std() * 1024:.2f}/1024 bit in window 2, drift error sd "
        f"{errors['drift'].std() * 1024:.2f}/1024 bit, preset error sd {sigma * 100:.2f} % of the offset "
        f"(mean {errors['preset'].mean() * 100:+.2f} %)")

    # Mean preset error of each offset and start phase, over the seeds
    cells = {}
    for offset in OFFSETS:
        for k, e in enumerate(results[offset]):
            cells.setdefault((offset, k % PHASES), []).append(e[4]["preset"])
    means = np.array([np.mean(v) for v in cells.values()])
    log(f"ratio {ratio}: mean preset error of each offset and start phase from {means.min() * 100:+.2f} to "
        f"{means.max() * 100:+.2f} %, RMS {np.sqrt(np.mean(means ** 2)) * 100:.2f} %")
    for limit in PRESET_STEPS:
        seen = int(np.sum(np.abs(errors["preset"]) >= limit))
        expected = count * math.erfc(limit / sigma / math.sqrt(2.0))
        log(f"ratio {ratio}: preset {limit * 100:.0f} % or more off in {seen} runs, {expected:.1f} for a Gaussian "
            f"of that sd")
    if len(entries[0][0]) > LAST_BIT + 1:
        late = [e for e in entries if np.nonzero(np.abs(e[0]) > THRESHOLD)[0].max(initial=-1) + 1 > LAST_BIT]
        log(f"ratio {ratio}: {len(late)} of {count} runs leave {THRESHOLD} bit after bit {LAST_BIT} within "
            f"{len(entries[0][0])} bits, with presets " + ", ".join(f"{1 + e[4]['preset']:.3f}" for e in late))


def main():
    parser = argparse.ArgumentParser(description="Phase error of the double-precision acquisition up to bit 100")
    parser.add_argument("--seeds", type=int, default=8, help="stimulus seeds, 16 start phases each")
    parser.add_argument("--bits", type=int, default=RUN_BITS, help="bits after the start marker in every run")
    parser.add_argument("--noise", type=float, default=NOISE, help="ADC noise in LSB RMS")
    parser.add_argument("--jitter", type=float, default=JITTER, help="symbol jitter in bits RMS")
    parser.add_argument("--analog", action="store_true", help="leave out the ADC quantization")
    parser.add_argument("--ratio", type=float, action="append", choices=sorted(GAINS))
    parser.add_argument("--fixed", action="store_true", help="run the bit-exact model instead, for comparison")
    parser.add_argument("--estimates", action="store_true",
                        help="also give the spread of the window phases, the drift and the frequency preset")
    args = parser.parse_args()
    if args.fixed and args.analog:
        parser.error("the bit-exact model takes the quantized samples only")
    log(f"{'bit-exact' if args.fixed else 'double-precision'} model, ADC noise {args.noise} LSB, jitter "
        f"{args.jitter} bit, {'no quantization' if args.analog else '6-bit ADC'}, "
        f"{args.seeds} seeds of {PHASES} start phases, {args.bits} bits a run")

    started = time.time()
    for ratio in args.ratio or sorted(GAINS):
        results = {}
        for offset in OFFSETS:
            results[offset] = []
            for seed in range(args.seeds):
                for phase_step in range(PHASES):
                    results[offset].append(run(ratio, offset, phase_step, seed, args.bits, args.noise, args.jitter,
                                               args.analog, args.fixed))
                done = results[offset][-PHASES:]
                worst = max(np.abs(e[0][e[1]:LAST_BIT + 1]).max() for e in done)
                log(f"ratio {ratio} offset {offset * 100:+.1f} % seed {seed}: worst phase error from block J to bit "
                    f"{LAST_BIT} {worst:.4f} bit, {time.time() - started:.0f} s")
        report(ratio, results)
        if args.estimates:
            report_estimates(ratio, results)


if __name__ == "__main__":
    main()
