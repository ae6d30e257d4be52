"""Double-precision sample path model"""

import math
from collections import deque

import numpy as np

from . import signed
from .eq2d import CENTRE, EQ_COEF_W, EQ_TAPS, GPR_COEF_W, LEAD, TAP_DELAY, TARGET_DELAY, track_erasures
from .fe import (ERROR_AGE, GAIN_START, LANES, PREAMBLE_APPLY, PREAMBLE_BLOCKS, REBASE_SPAN, SPAN_APPLY, SPAN_BLOCKS,
                 AsperityDetector)
from .itr import (ACQ_BLOCKS, AIDED_BITS, AIDED_KICK_DELAY, BIT_COUNT_MAX, DECISION_DELAY, DRIFT_LIMIT,
                  ESTIMATE_FLOOR, ITR_LOOKAHEAD, KICK_DELAY, LATE_FREQ_BLOCKS, LATE_KICK_BLOCKS, PEER_DELAY,
                  WINDOW_1, WINDOW_2, preamble_symbol, rebase_line, to_signed)
from .sample_path import run_sample_path

Q16 = float(1 << 16)
Q24 = float(1 << 24)
GAIN_MAX = 4.0
BASE_LIMIT = 128.0
KICK_LIMIT = 0.5
DATA_KICK_LIMIT = 1.0 / 64
ACQ_KICK_LIMIT = 1.0
F_LIMIT = 1.0 / 16.0
TAP_LIMIT = 2.0
TARGET_LIMIT = 4.0
WINDOW_SPACING = float(WINDOW_2[0] + WINDOW_2[1] - WINDOW_1[0] - WINDOW_1[1]) / 2.0
WINDOW_2_CENTRE = (WINDOW_2[0] + WINDOW_2[1]) / 2.0
AIDED_PENALTY = 1.0e6
FLOAT_RESET_CORR = dict(kick=0.0, freq=0.0, tracking=True, estimate=False)
PREAMBLE_SAMPLES = PREAMBLE_BLOCKS * LANES


class FloatFrontEnd:
    def __init__(self):
        self.gain = GAIN_START / float(1 << 18)
        self.base = 0.0
        self.detector = AsperityDetector()
        self.blocks = 0
        self.preamble = None
        self.history = []
        self.restarts = []
        self.baselines = deque([0.0] * REBASE_SPAN, maxlen=REBASE_SPAN)
        self.baseline = 0.0
        self.rebase = 0.0
        self.after_span = None
        self.in_span = False
        self.span_applied = False
        self.level_peak = 0.0

    def _source(self, index):
        if index < 0:
            return self.history[0][0], False
        return self.history[index]

    def _restarted(self, after, until):
        return any(after < block <= until for block in self.restarts[-3:])

    def detect(self, samples, settings):
        self.detector.block([float(a) for a in samples], settings)

    def idle(self, settings, gain_sums, base_sums, level_max=0):
        self.baselines.append(self.base)
        self.level_peak = max(self.level_peak, float(level_max))
        if not settings["gain_freeze"]:
            step = gain_sums * 2.0 ** (8 - int(settings["gain_shift"])) / float(1 << 18)
            self.gain = min(max(self.gain - step, 0.0), GAIN_MAX)
        if not settings["baseline_freeze"]:
            self.base = min(max(self.base + base_sums / 2.0 ** int(settings["baseline_shift"]), -BASE_LIMIT),
                            BASE_LIMIT)

    def block(self, samples, start, settings, gain_sums, base_sums, level_max=0):
        asym = to_signed(int(settings["asym"]), 8)
        corrected = [4.0 * a + asym * a * a / 1024.0 for a in (float(v) for v in samples)]

        # Flag thermal asperities as the fixed-point unit does
        index = self.blocks
        erase = self.detector.flags(index)
        self.blocks += 1
        erased = any(erase)
        self.history.append((settings, erased))
        if start:
            self.restarts.append(index)

        # Measure the preamble as the fixed-point unit does
        if start:
            self.preamble = dict(blocks=0, total=0.0, magnitude=0.0, erased=False,
                                 level=float(int(settings["preamble_level"])))
        preamble = self.preamble
        apply = False
        if preamble is not None:
            if preamble["blocks"] < PREAMBLE_BLOCKS:
                preamble["total"] += sum(corrected)
                preamble["magnitude"] += sum(abs(u) for u in corrected)
                preamble["erased"] |= erased
            apply = preamble["blocks"] == PREAMBLE_APPLY
            if apply:
                self.preamble = None
                apply = preamble["level"] != 0 and not preamble["erased"]
                estimate = GAIN_MAX
                if apply and preamble["magnitude"] > 0:
                    estimate = min(PREAMBLE_SAMPLES * preamble["level"] / preamble["magnitude"], GAIN_MAX)
                if apply:
                    self.restarts.append(index + 1)
            else:
                preamble["blocks"] += 1

        # Gain, from errors of blocks since the latest restart, at the settings of their own block
        gain = int(settings["gain"]) / 1024.0 if start else self.gain
        products = [u * gain for u in corrected]
        if start:
            self.gain = int(settings["gain"]) / 1024.0
        elif apply:
            if not settings["gain_freeze"]:
                self.gain = estimate
        else:
            source, flagged = self._source(index - ERROR_AGE)
            used = not flagged and not self._restarted(index - ERROR_AGE, index)
            if used and not source["gain_freeze"]:
                step = gain_sums * 2.0 ** (8 - int(source["gain_shift"])) / float(1 << 18)
                self.gain = min(max(self.gain - step, 0.0), GAIN_MAX)

        # Bound the baseline after a flagged span as the fixed-point unit does
        span_apply = False
        if start or erased:
            self.after_span = None
            self.in_span = erased
        elif self.in_span:
            self.in_span = False
            self.after_span = dict(blocks=0, hi=-math.inf, lo=math.inf)
        after = self.after_span
        if after is not None:
            count = after["blocks"]
            if count < SPAN_BLOCKS:
                after["hi"] = max([after["hi"]] + products)
                after["lo"] = min([after["lo"]] + products)
            elif count == SPAN_BLOCKS:
                level = self.level_peak
                after["level"] = level
                if after["hi"] - after["lo"] >= 2 * level:
                    after["low"] = after["high"] = (after["hi"] + after["lo"]) / 2.0
                else:
                    after["low"], after["high"] = after["hi"] - level, after["lo"] + level
            else:
                self.after_span = None
                span_apply = after["level"] != 0 and not settings["baseline_freeze"]
                span_base = min(max(self.base, after["low"]), after["high"])
                if span_apply:
                    self.restarts.append(index - SPAN_APPLY)
            after["blocks"] = count + 1
        self.span_applied = span_apply

        # Baseline, by the same rule one block later
        start_base = float(to_signed(int(settings["baseline"]), 8))
        base = start_base if start else self.base
        x = [0.0 if flag else p - base for p, flag in zip(products, erase)]
        source, flagged = self._source(index + 1 - ERROR_AGE)
        used = not flagged and not self._restarted(index + 1 - ERROR_AGE, index + 1)
        if start:
            self.base = start_base
        elif apply:
            if not settings["baseline_freeze"]:
                self.base = preamble["total"] * self.gain / PREAMBLE_SAMPLES
        elif span_apply:
            self.base = min(max(span_base, -BASE_LIMIT), BASE_LIMIT)
        elif used and not source["baseline_freeze"]:
            self.base = min(max(self.base + base_sums / 2.0 ** int(source["baseline_shift"]), -BASE_LIMIT),
                            BASE_LIMIT)

        # Keep the change of baseline since the block that the delay line rebases with it
        self.baseline = base
        self.rebase = base - self.baselines[0]
        self.baselines.append(base)
        if start:
            self.level_peak = 0.0
        elif used:
            self.level_peak = max(self.level_peak, float(level_max))
        return x, erase


def lagrange(x, mu):
    xm, x0, x1, x2 = x
    return (x0 + mu * ((-2 * xm - 3 * x0 + 6 * x1 - x2) / 6.0
                       + mu * ((3 * xm - 6 * x0 + 3 * x1) / 6.0
                               + mu * (-xm + 3 * x0 - 3 * x1 + x2) / 6.0)))


def float_angle(re, im):
    """Angle in bits folded to [-0.5, 0.5], and the quarter turn the fold removed."""
    if abs(re) >= abs(im):
        a, b, turn = (re, im, 0) if re >= 0 else (-re, -im, 2)
    else:
        a, b, turn = (im, -re, 1) if im > 0 else (-im, re, 3)
    if a == 0:
        return 0.0, turn
    return math.atan2(b, a) / (math.pi / 2.0), turn


def wrap_bit(value):
    return value - math.floor(value + 0.5)


class FloatTrellis:
    """The trellis of the tentative decisions with exact squared distances and unbounded path metrics."""

    def __init__(self, delay=DECISION_DELAY):
        self.delay = delay
        self.mask = (1 << delay) - 1
        self.metrics = [0.0] * 4
        self.paths = [0] * 4
        self.registered = []
        self.previous_count = 0
        self.entered = []
        self.sent = (0, 0)

    def clock(self, count, y, erase, aided, known, side, tracked, nominal):
        h0, h1, h2 = (to_signed(int(h), 8) for h in nominal)
        levels = [float(h0 * (2 * (b & 1) - 1) + h1 * (2 * (b >> 1 & 1) - 1) + h2 * (2 * (b >> 2 & 1) - 1))
                  for b in range(8)]

        # Send the bits DELAY behind the input from the best state
        total = len(self.entered)
        best = self.paths[min(range(4), key=lambda s: (self.metrics[s], s))]
        out = dict(count=count, y=[0.0] * 4, dec=[0] * 4, erase=[False] * 4, side=[None] * 4,
                   valid_err=[False] * 4, err=[0.0] * 4, level=[0.0] * 4)
        d1, d2 = self.sent
        for k in range(count):
            number = total - self.delay + k
            dec = 0
            if number >= 0:
                dec = (best >> (self.delay - 1 - k - self.previous_count)) & 1
                bit = self.entered[number]
                level = levels[dec + 2 * d1 + 4 * d2]
                out["y"][k] = bit["y"]
                out["dec"][k] = dec
                out["erase"][k] = bit["erase"]
                out["side"][k] = bit["side"]
                out["valid_err"][k] = bit["tracked"] and not bit["erase"]
                out["level"][k] = level
                out["err"][k] = bit["y"] - level
            d1, d2 = dec, d1
        self.sent = (d1, d2)

        # Add, compare and select the bits of the clock before
        for branch in self.registered:
            metrics = [0.0] * 4
            paths = [0] * 4
            for s in range(4):
                candidates = [(self.metrics[(s >> 1) + 2 * x] + branch[s + 4 * x], (s >> 1) + 2 * x) for x in (0, 1)]
                choice = 1 if candidates[1][0] < candidates[0][0] else 0
                metrics[s] = candidates[choice][0]
                paths[s] = ((self.paths[candidates[choice][1]] << 1) | (s & 1)) & self.mask
            low = min(metrics)
            self.metrics = [m - low for m in metrics]
            self.paths = paths

        # Branch metrics of this clock's bits, with the aided bits forced to their known symbols
        self.registered = []
        for k in range(count):
            value = float(y[k])
            branch = []
            for b in range(8):
                metric = 0.0 if erase[k] else (value - levels[b]) ** 2
                if aided[k] and (b & 1) != int(known[k]):
                    metric += AIDED_PENALTY
                branch.append(metric)
            self.registered.append(branch)
            self.entered.append(dict(y=value, erase=bool(erase[k]), side=side[k], tracked=bool(tracked)))
        self.previous_count = count
        return out


class FloatLookAhead:
    """The acquisition's own NCO and interpolators on the undelayed blocks, and its two windows."""

    def __init__(self, delay=ITR_LOOKAHEAD):
        self.delay = delay
        self.phase = 0.0
        self.number = None
        self.acq = None
        self.estimate = None
        self.last = None

    def block(self, clock, window, erase_window, start_acq, settings):
        step = int(settings["step"]) / Q16

        # Restart on the marker, dropping an estimate still on its way to the main NCO
        if start_acq:
            self.phase = 0.0
            self.number = 0
            self.estimate = None
            self.acq = dict(c0=clock, I=[0.0, 0.0], Q=[0.0, 0.0], step=step, erased=False, first={},
                            nominal=tuple(to_signed(int(h), 8) for h in settings["nominal"]))

        instants, count, self.phase, _ = float_advance(self.phase, 0.0, step, False)
        acq = self.acq
        if acq is None or self.number is None:
            return
        acq["first"][clock - acq["c0"]] = self.number
        for i in range(count):
            number = self.number
            if number > WINDOW_2[1]:
                break
            position = instants[i]
            base = int(math.floor(position))
            y = lagrange([float(v) for v in window[base:base + 4]], position - base)
            half = 0 if WINDOW_1[0] <= number <= WINDOW_1[1] else 1 if WINDOW_2[0] <= number <= WINDOW_2[1] else None
            if half is not None:
                acq["erased"] |= bool(any(erase_window[base:base + 4]))
                r = number % 4
                if r == 0:
                    acq["I"][half] += y
                elif r == 2:
                    acq["I"][half] -= y
                elif r == 3:
                    acq["Q"][half] += y
                else:
                    acq["Q"][half] -= y
            if number == WINDOW_2[1]:
                self._resolve(clock - acq["c0"])
            self.number = number + 1

    def _resolve(self, b89):
        acq = self.acq
        step = acq["step"]
        h0, h1, h2 = acq["nominal"]
        th1, _ = float_angle(acq["I"][0], acq["Q"][0])
        th2, turn2 = float_angle(acq["I"][1], acq["Q"][1])
        th_ref, turn_ref = float_angle(h0 - h2, -h1)
        m2 = wrap_bit(th2 - th_ref + 0.5)
        dm = wrap_bit(th2 - th1)

        # Carry the phase of window 2's centre to the first bit of block J, which the main NCO places at n * step
        j = b89 + ACQ_BLOCKS - self.delay
        first_j = acq["first"][j]
        correction = m2 * step + dm * step * (first_j - WINDOW_2_CENTRE) / WINDOW_SPACING
        shift = 0
        if correction > step / 2.0:
            correction -= step
            shift = 1
        elif correction < -step / 2.0:
            correction += step
            shift = -1
        upper = 1 if th2 - th_ref >= 0 else 0
        estimate = dict(c0=acq["c0"] + self.delay, J=j, due=acq["c0"] + b89 + ACQ_BLOCKS, b89=b89, first_j=first_j,
                        F=min(max(-dm * step / WINDOW_SPACING, -F_LIMIT), F_LIMIT),
                        C=min(max(correction, -ACQ_KICK_LIMIT), ACQ_KICK_LIMIT),
                        k=(turn2 - turn_ref + upper + shift) % 4, m2=m2, dm=dm, shift=shift)

        # Drop the estimate of a window that holds an erased bit or too little signal
        weak = any(max(abs(acq["I"][half]), abs(acq["Q"][half])) < ESTIMATE_FLOOR for half in (0, 1))
        wrapped = abs(dm) > DRIFT_LIMIT / 1024.0
        estimate["dropped"] = acq["erased"] or weak or wrapped
        if estimate["dropped"]:
            estimate.update(F=0.0, C=0.0)
        self.estimate = self.last = estimate
        self.acq = None

    def take(self, clock, c0):
        estimate = self.estimate
        if estimate is None or estimate["due"] != clock:
            return None
        self.estimate = None
        return estimate if estimate["c0"] == c0 else None


def float_advance(phase, kick, step, slip):
    q = phase + kick
    slipped = q < 0 and slip
    if slipped:
        q += step
    elif q < 0:
        q = 0.0
    instants = [q + i * step for i in range(5)]
    count = sum(1 for i in range(4) if instants[i] < 4.0)
    beyond = [p for p in instants if p >= 4.0]
    return instants, count, beyond[0] - 4.0 if beyond else 0.0, slipped


class FloatTimingRecovery:
    decisions = "trellis"

    def __init__(self, delay=ITR_LOOKAHEAD):
        self.delay = delay
        self.line = None
        self.ahead = FloatLookAhead(delay)
        self.phase = 0.0
        self.freq = 0.0
        self.s1 = -1
        self.s2 = -1
        self.pending_y = 0.0
        self.pending_erase = False
        self.pending_instant = None
        self.tracking = True
        self.ted_sums = {}
        self.aided_sums = {}
        self.previous = None
        self.previous_aided = None
        self.pending_start = False
        self.pending_fall = False
        self.acq = None
        self.number = None
        self.aiding = False
        self.offset = 0
        self.reader = 0
        self.peers = None
        self.estimate = False
        self.followed = False
        self.start_freq = 0.0
        self.no_estimate_block = None
        self.late = None
        self.corr_history = {}
        self.trellis = FloatTrellis()

    def corr(self, block):
        return self.corr_history.get(block, FLOAT_RESET_CORR)

    def _peer(self, reader):
        return self.peers[reader] if self.peers is not None else FLOAT_RESET_CORR

    def _borrowed_freq(self, source):
        readers = len(self.peers) if self.peers is not None else 0
        if source != self.reader and source < readers and self._peer(source)["estimate"]:
            return self._peer(source)["freq"]
        for other in range(readers):
            if other != self.reader and self._peer(other)["estimate"]:
                return self._peer(other)["freq"]
        return self.start_freq

    def _at_j(self, block):
        acq = self.acq
        return acq is not None and acq.get("J") is not None and block - acq["c0"] == acq["J"]

    def _filter(self, block, start_acq, settings, source):
        aided_sum, aided_block = self.aided_sums.pop(block - AIDED_KICK_DELAY, (0.0, False))
        slicer_sum, slicer_aided = self.ted_sums.pop(block - KICK_DELAY, (0.0, False))
        if aided_block:
            ted, kp, ki = aided_sum, settings["kp_pre_shift"], settings["ki_pre_shift"]
        else:
            ted = 0.0 if slicer_aided else slicer_sum
            kp, ki = settings["kp_shift"], settings["ki_shift"]
        if start_acq:
            self.start_freq = self.freq
            self.freq = 0.0
            self.estimate = False
            self.late = None
            return 0.0, None
        acq = self.acq
        if acq is not None:
            if self._at_j(block):
                self.acq = None
                self.tracking = True
                self.freq = acq["F"]
                self.estimate = not acq["dropped"]
                if acq["dropped"]:
                    self.no_estimate_block = block
                    self.late = dict(J=block)
                    return 0.0, None
                return -acq["C"], acq["k"]
            return 0.0, None

        # Hold the loop until block J + 4, loading the borrowed frequency at block J + 2
        late = self.late
        if late is not None:
            if block - late["J"] == LATE_FREQ_BLOCKS:
                self.freq = late["F"]
            if block - late["J"] <= LATE_KICK_BLOCKS:
                return 0.0, None
            self.late = None
        leader = self._peer(source)
        self.followed = self.tracking and source != self.reader and leader["tracking"] and leader["estimate"]
        if self.followed:
            if settings["loop_freeze"]:
                return 0.0, None
            self.freq = leader["freq"]
            return leader["kick"], None
        if not self.tracking or settings["loop_freeze"]:
            return 0.0, None
        limit = KICK_LIMIT if aided_block else DATA_KICK_LIMIT
        kick = min(max(-ted * 16.0 / 2.0 ** int(kp) / Q16, -limit), limit)
        self.freq = min(max(self.freq - ted * 16.0 / 2.0 ** int(ki) / Q24, -F_LIMIT), F_LIMIT)
        return kick, None

    def block(self, block, window, erase_window, start, fall, settings, rebase=0.0):
        # Measure the undelayed block, rebase the one entering the last stage and resample the one that leaves
        self.ahead.block(block, window, erase_window, bool(start and settings["acq_enable"]), settings)
        if self.line is None:
            self.line = deque(([0.0] * 7, [False] * 7, False, False, settings) for _ in range(self.delay))
        self.line.append((list(window), list(erase_window), start, fall, settings))
        rebase_line(self.line, rebase, lambda x, r: x - r)
        window, erase_window, start, fall, settings = self.line.popleft()

        step = int(settings["step"]) / Q16
        start_acq = bool(start and settings["acq_enable"])
        h0, h1, h2 = [to_signed(int(h), 8) for h in settings["nominal"]]
        if self.acq is not None and not start_acq:
            estimate = self.ahead.take(block, self.acq["c0"])
            if estimate is not None:
                self.acq.update(estimate)

        source = int(settings["source"][self.reader]) if "source" in settings else self.reader
        acq = self.acq
        if start_acq:
            s = step
        elif self._at_j(block):
            s = step + acq["F"]
        elif self.late is not None and block - self.late["J"] == LATE_FREQ_BLOCKS:
            self.late["F"] = self._borrowed_freq(source)
            s = step + self.late["F"]
        else:
            s = step + self.freq
        kick, turn = self._filter(block, start_acq, settings, source)
        at_j = turn is not None
        if start_acq:
            self.tracking = False
            self.aiding = False
            self.number = 0
            self.acq = dict(c0=block, step=step)

        # Advance the NCO from 0 at the start block
        instants, count, self.phase, slipped = float_advance(0.0 if start_acq else self.phase, kick, s, at_j)
        if at_j:
            self.offset = (turn + slipped) % 4
            self.aiding = True

        self.pending_start |= bool(start)
        self.pending_fall |= bool(fall)
        marks = (False, False)
        if count:
            marks = (self.pending_start, self.pending_fall)
            self.pending_start = self.pending_fall = False

        tracked = self.tracking
        out = []
        ted = 0.0
        aided_ted = 0.0
        any_aided = False
        entered = []
        for i in range(count):
            position = instants[i]
            base = int(math.floor(position))
            mu = position - base
            y = lagrange([float(v) for v in window[base:base + 4]], mu)
            erased = bool(any(erase_window[base:base + 4]))
            number = self.number

            # Detect the timing error of aided bits from the preamble symbols
            aided = self.aiding and number is not None and number < AIDED_BITS
            any_aided |= aided
            aided_level = 0.0
            if aided:
                aided_level = float(h0 * preamble_symbol(number + self.offset)
                                    + h1 * preamble_symbol(number - 1 + self.offset)
                                    + h2 * preamble_symbol(number - 2 + self.offset))
                if self.previous_aided is not None and not erased:
                    py, plevel = self.previous_aided
                    aided_ted += py * aided_level - y * plevel
            self.previous_aided = (y, aided_level) if aided and not erased else None

            instant = (4 * (block - self.delay) + position) * Q16
            if self.decisions == "trellis":
                known = preamble_symbol((number or 0) + self.offset) > 0
                entered.append(dict(y=y, erase=erased, aided=aided, known=int(known),
                                    side=dict(start=marks[0] and i == 0, fall=marks[1] and i == 0, aided=aided,
                                              instant=instant, slipped=slipped)))
            else:
                ted += self._slice(out, y, erased, aided, number, (h0, h1, h2), tracked, instant, slipped)
            if number is not None:
                self.number = min(number + 1, BIT_COUNT_MAX)
        if self.decisions == "trellis":
            ted = self._decide(out, entered, tracked, settings["nominal"])
        self.ted_sums[block] = (ted, any_aided)
        self.aided_sums[block] = (aided_ted, any_aided)
        self.corr_history[block] = dict(kick=0.0 if at_j or self.no_estimate_block == block else kick, freq=self.freq,
                                        tracking=self.tracking, estimate=self.estimate)
        self.corr_history.pop(block - 2 * PEER_DELAY, None)

        return out, (False, False) if self.decisions == "trellis" else marks

    def _slice(self, out, y, erased, aided, number, nominal, tracked, instant, slipped):
        h0, h1, h2 = nominal
        if aided:
            self.s1 = preamble_symbol(number - 2 + self.offset)
            self.s2 = preamble_symbol(number - 3 + self.offset)
            a = preamble_symbol(number - 1 + self.offset)
        else:
            a = 1 if (y - h2 * self.s1) + (self.pending_y - h1 * self.s1 - h2 * self.s2) >= 0 else -1
        level = float(h0 * a + h1 * self.s1 + h2 * self.s2)
        usable = tracked and not self.pending_erase
        out.append(dict(y=self.pending_y, dec=1 if a > 0 else 0, erase=self.pending_erase, level=level,
                        err=self.pending_y - level, valid=usable, instant=self.pending_instant,
                        nco_instant=instant, slipped=slipped))
        ted = 0.0
        if usable and self.previous is not None and self.previous[2]:
            py, plevel, _ = self.previous
            ted = py * level - self.pending_y * plevel
        self.previous = (self.pending_y, level, usable)
        self.s2, self.s1 = self.s1, a
        self.pending_y = y
        self.pending_erase = erased
        self.pending_instant = instant
        return ted

    def _decide(self, out, entered, tracked, nominal):
        lanes = len(entered)
        bits = entered + [dict(y=0.0, erase=False, aided=False, known=0, side=None)] * (4 - lanes)
        sent = self.trellis.clock(lanes, [b["y"] for b in bits], [b["erase"] for b in bits],
                                  [b["aided"] for b in bits], [b["known"] for b in bits], [b["side"] for b in bits],
                                  tracked, nominal)
        ted = 0.0
        for k in range(sent["count"]):
            side = sent["side"][k] or dict(start=False, fall=False, aided=False, instant=None, slipped=False)
            usable = sent["valid_err"][k]
            y, level = sent["y"][k], sent["level"][k]
            out.append(dict(y=y, dec=sent["dec"][k], erase=sent["erase"][k], level=level, err=sent["err"][k],
                            valid=usable, instant=side["instant"], nco_instant=side["instant"],
                            slipped=side["slipped"], start=side["start"], fall=side["fall"]))
            if usable and not side["aided"] and self.previous is not None and self.previous[2]:
                py, plevel, _ = self.previous
                ted += py * level - y * plevel
            self.previous = (y, level, usable)
        return ted


class FloatEqualizer:
    def __init__(self, tracks, readers, mem):
        self.tracks = tracks
        self.readers = readers
        self.mem = mem
        self.loaded = False
        self.bank = 0
        self.taps = np.zeros((tracks, readers, EQ_TAPS))
        self.target = np.zeros((tracks, mem))
        codes = np.arange(1 << mem)
        self.symbols = 2 * ((codes[:, None] >> np.arange(mem)[None, :]) & 1) - 1

    def load(self, bank, settings):
        self.bank = bank
        self.loaded = True
        for t in range(self.tracks):
            taps = np.asarray(settings[t]["taps"], dtype=np.int64).reshape(self.readers, EQ_TAPS)
            self.taps[t] = signed(taps, EQ_COEF_W) / 256.0
            self.target[t] = signed(np.asarray(settings[t]["target"], dtype=np.int64), GPR_COEF_W) / 32.0

    def sector(self, y, erase, n_bits, bank, settings, words_seen=None):
        if not self.loaded or bank != self.bank:
            self.load(bank, settings)
        tracks, readers, mem = self.tracks, self.readers, self.mem
        total_words = (n_bits + 16) // 4
        received = total_words if words_seen is None else words_seen
        launched = max(0, received - 2)

        pad = LEAD + CENTRE + 1
        x = np.zeros((readers, pad - LEAD + 4 * total_words + CENTRE))
        flat = np.asarray(y, dtype=float)[:received].transpose(1, 0, 2).reshape(readers, -1)
        x[:, pad - LEAD:pad - LEAD + flat.shape[1]] = flat
        erased = track_erasures(erase, received, total_words, settings, tracks, readers)
        positions = 4 * total_words
        index = pad - LEAD + np.arange(positions)[:, None] + CENTRE - np.arange(EQ_TAPS)[None, :]
        windows = x[:, index].transpose(1, 0, 2)
        signs = np.where(windows >= 0, 1.0, -1.0)
        data = np.zeros(positions, dtype=bool)
        data[LEAD:LEAD + n_bits] = True
        mask = data[None, :] & ~erased

        tap_step = np.array([2.0 ** -int(settings[t]["tap_shift"]) for t in range(tracks)])[:, None, None] / 2.0 ** 18
        target_step = np.array([2.0 ** -int(settings[t]["target_shift"]) for t in range(tracks)])[:, None] / 2.0 ** 15
        tap_freeze = np.array([bool(settings[t]["tap_freeze"]) for t in range(tracks)])
        target_freeze = np.array([bool(settings[t]["target_freeze"]) for t in range(tracks)])

        z_out = np.zeros((tracks, n_bits))
        decisions = np.zeros((tracks, positions), dtype=np.int64)
        err_energy = np.zeros(tracks)
        sig_energy = np.zeros(tracks)
        tap_history = deque([self.taps.copy()], maxlen=TAP_DELAY)
        target_history = deque([self.target.copy()], maxlen=TARGET_DELAY)
        history = [0] * tracks
        code_mask = (1 << mem) - 1

        for v in range(launched):
            taps = tap_history[0]
            isi_table = 32.0 * (target_history[0] @ self.symbols.T)
            lanes = slice(4 * v, 4 * v + 4)
            z_word = np.einsum("trk,lrk->tl", taps, windows[lanes])
            errors = np.zeros((tracks, 4))
            past = np.zeros((tracks, 4, mem))
            for t in range(tracks):
                code = history[t]
                for lane in range(4):
                    z = z_word[t, lane]
                    isi = isi_table[t, code]
                    bit = 1 if z >= isi else 0
                    level = 32.0 * (2 * bit - 1) + isi
                    n = 4 * v + lane
                    decisions[t, n] = bit
                    if mask[t, n]:
                        errors[t, lane] = z - level
                        past[t, lane] = self.symbols[code]
                        err_energy[t] += (z - level) ** 2
                        sig_energy[t] += level ** 2
                    code = ((code << 1) | bit) & code_mask
                history[t] = code
            first = 4 * v - LEAD
            low, high = max(first, 0), min(first + 4, n_bits)
            if low < high:
                z_out[:, low:high] = z_word[:, low - first:high - first]

            word = decisions[:, 4 * v:4 * v + 4]
            before = decisions[:, 4 * v - 4:4 * v] if v else np.zeros_like(word)
            errors = errors * (word != before).any(axis=1)[:, None]
            grad_taps = np.einsum("tl,lrk->trk", errors, signs[lanes])
            grad_target = np.einsum("tl,tli->ti", errors, past)
            new_taps = np.clip(self.taps - grad_taps * tap_step, -TAP_LIMIT, TAP_LIMIT)
            new_target = np.clip(self.target + grad_target * target_step, -TARGET_LIMIT, TARGET_LIMIT)
            self.taps = np.where(tap_freeze[:, None, None], self.taps, new_taps)
            self.target = np.where(target_freeze[:, None], self.target, new_target)
            tap_history.append(self.taps)
            target_history.append(self.target)

        erase_out = erased[:, LEAD:LEAD + n_bits].copy()
        return dict(
            z=z_out,
            erase=erase_out,
            target=self.target * 32.0,
            err_energy=err_energy,
            sig_energy=sig_energy,
            erasures=erase_out.sum(axis=1),
            decisions=decisions[:, LEAD:LEAD + n_bits].copy(),
            launched=launched,
        )


FLOAT_UNITS = dict(front_end=FloatFrontEnd, timing=FloatTimingRecovery, equalizer=FloatEqualizer,
                   dtype=np.float64)


def run_float_sample_path(cfg, adc, gate, pulse, settings_sequence=(), trace=False):
    """Same interface and records as run_sample_path, in double precision
    (z, target and energies are floats in the units of the fixed-point model).
    adc may also hold unquantized samples, see analog_blocks."""
    return run_sample_path(cfg, adc, gate, pulse, settings_sequence, trace=trace, units=FLOAT_UNITS)


def analog_blocks(stimulus):
    """Noisy samples before the ADC, laid out like stimulus["adc"]."""
    analog = stimulus["analog_noisy"]
    readers, samples = analog.shape
    return analog.reshape(readers, samples // LANES, LANES).transpose(1, 0, 2).copy()
