"""Interpolated timing recovery model"""

from collections import deque

from . import rnd
from .fe import FE_W

Y_W = 8
ERR_W = 8
FRAC = 16
BLOCK = 4 << FRAC
ITR_LAT = 7
ITR_LOOKAHEAD = 20
KICK_DELAY = 9
AIDED_KICK_DELAY = 8
F_LIMIT = 1 << 20
PHASE_W = 10
TARGET_OFFSET = 512
KICK_LIMIT = 1 << 15
DATA_KICK_LIMIT = 1 << 10
ACQ_KICK_LIMIT = 1 << 16
WINDOW_1 = (0, 27)
WINDOW_2 = (66, 89)
WINDOW_2_CENTRE_TWICE = WINDOW_2[0] + WINDOW_2[1]
F_SHIFT = 8
DRIFT_SHIFT = 17
ACQ_BLOCKS = 12
LATE_FREQ_BLOCKS = 2
LATE_KICK_BLOCKS = 4
PREFIX_GROUPS_MIN = 4
BIT_COUNT_MAX = 255
AIDED_BITS = 128
ESTIMATE_FLOOR = 32
DRIFT_LIMIT = 448
PEER_DELAY = 2
LANES = 4
DECISION_DELAY = 14
TRELLIS_INPUT_DELAY = 6

def trellis_unit(delay):
    # Import here because the trellis model takes its widths from this module
    from .itr_trellis import Trellis
    return Trellis(delay)


RESET_CORR = dict(kick=0, freq=0, tracking=True, estimate=False)

RECIP = [((1 << 18) + (128 + i) // 2) // (128 + i) for i in range(128)]


def sat_int(value, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    return low if value < low else high if value > high else value


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def wrap(value):
    return to_signed(value, PHASE_W)


def angle(re, im):
    """Angle of re + j*im in 1/1024 bit folded to a quarter turn, and the
    quarter turn that the fold removed."""
    if abs(re) >= abs(im):
        a, b, turn = (re, im, 0) if re >= 0 else (-re, -im, 2)
    else:
        a, b, turn = (im, -re, 1) if im > 0 else (-im, re, 3)
    if a == 0:
        return 0, turn
    shift = 0
    while (a << shift) < 4096:
        shift += 1
    index = ((a << shift) >> 5) - 128
    scaled = (abs(b) << shift) >> 5
    t = min(rnd(scaled * RECIP[index], 8), 1024)
    w = rnd(t * (1024 - t), 10)
    th = rnd(512 * t + 178 * w, 10)
    return (-th if b < 0 else th), turn


def rebase_line(line, rebase, subtract):
    """Rebase the unflagged samples of the block second from the delay line's output, in every window that
    holds them: the last two of the window before, the middle four of its own and the first of the next."""
    if not rebase or len(line) < 2:
        return
    for index, lanes in ((0, (5, 6)), (1, (1, 2, 3, 4)), (2, (0,))):
        if index < len(line):
            window, erase_window = line[index][0], line[index][1]
            for lane in lanes:
                if not erase_window[lane]:
                    window[lane] = subtract(window[lane], rebase)


def preamble_symbol(x):
    return 1 if x % 4 < 2 else -1


def interpolate(x, mu):
    xm, x0, x1, x2 = x
    v3 = -xm + 3 * x0 - 3 * x1 + x2
    v2 = 3 * xm - 6 * x0 + 3 * x1
    v1 = -2 * xm - 3 * x0 + 6 * x1 - x2
    mu6 = rnd(mu * 2731, 6)
    t1 = v2 + rnd(v3 * mu, 8)
    t2 = v1 + rnd(t1 * mu, 8)
    return sat_int(x0 + rnd(t2 * mu6, 16), Y_W)


def fold(correction, step):
    """Bring a phase kick within half a bit, counting the bit it moves, and clamp it."""
    shift = 0
    if correction > step >> 1:
        correction -= step
        shift = 1
    elif correction < -(step >> 1):
        correction += step
        shift = -1
    return min(max(correction, -ACQ_KICK_LIMIT), ACQ_KICK_LIMIT), shift


def advance(phase, kick, step, slip):
    """Instants of one block from the phase, the kick and the step, the count of bits and the next phase."""
    q = phase + kick
    slipped = q < 0 and slip
    if slipped:
        q += step
    elif q < 0:
        q = 0
    instants = [q + i * step for i in range(5)]
    count = sum(1 for i in range(4) if instants[i] < BLOCK)
    beyond = [p for p in instants if p >= BLOCK]
    return instants, count, beyond[0] - BLOCK if beyond else 0, slipped


class LookAhead:
    """The acquisition's own NCO and interpolators on the undelayed blocks, and its two windows."""

    def __init__(self, delay=ITR_LOOKAHEAD):
        self.delay = delay
        self.phase = 0
        self.number = None
        self.acq = None
        self.estimate = None
        self.last = None

    def block(self, clock, window, erase_window, start_acq, settings):
        step = int(settings["step"])

        # Restart on the marker, dropping an estimate still on its way to the main NCO
        if start_acq:
            self.phase = 0
            self.number = 0
            self.estimate = None
            nominal = [to_signed(int(h), 8) for h in settings["nominal"]]
            self.acq = dict(c0=clock, I=[0, 0], Q=[0, 0], step=step, nominal=nominal, erased=[False, False],
                            prefix=(0, 0), groups=0, first={})

        instants, count, self.phase, _ = advance(self.phase, 0, step, False)
        acq = self.acq
        if acq is None or self.number is None:
            return
        acq["first"][clock - acq["c0"]] = self.number
        for i in range(count):
            number = self.number
            if number > WINDOW_2[1]:
                break
            position = instants[i]
            base = position >> FRAC
            mu = (position >> 8) & 255
            y = interpolate([int(v) for v in window[base:base + 4]], mu)
            erased = bool(any(erase_window[base:base + 4]))
            self._measure(acq, number, y, erased)
            if number == WINDOW_2[1]:
                self._resolve(clock - acq["c0"])
            self.number = number + 1

    @staticmethod
    def _measure(acq, number, y, erased):
        if WINDOW_1[0] <= number <= WINDOW_1[1]:
            half = 0
        elif WINDOW_2[0] <= number <= WINDOW_2[1]:
            half = 1
        else:
            return
        acq["erased"][half] |= erased
        r = number % 4
        if r == 0:
            acq["I"][half] += y
        elif r == 2:
            acq["I"][half] -= y
        elif r == 3:
            acq["Q"][half] += y
        else:
            acq["Q"][half] -= y

        # Keep window 1's sums over its whole groups of four bits before the first erased bit
        if half == 0 and not acq["erased"][0] and r == 3:
            acq["prefix"] = (acq["I"][0], acq["Q"][0])
            acq["groups"] += 1

    def _resolve(self, b89):
        acq = self.acq
        step = acq["step"]
        h0, h1, h2 = acq["nominal"]
        th1, turn1 = angle(*acq["prefix"])
        th2, turn2 = angle(acq["I"][1], acq["Q"][1])
        th_ref, turn_ref = angle(h0 - h2, -h1)
        m2 = wrap(th2 - th_ref + TARGET_OFFSET)
        dm = wrap(th2 - th1)

        # Block J counts from the main NCO's start block, which the delay line holds back
        j = b89 + ACQ_BLOCKS - self.delay
        first_j = acq["first"][j]
        freq = min(max(-rnd(dm * step, F_SHIFT), -F_LIMIT), F_LIMIT)
        correction = rnd(m2 * step, 10) + rnd(dm * step * (2 * first_j - WINDOW_2_CENTRE_TWICE), DRIFT_SHIFT)
        kick, shift = fold(correction, step)
        upper = 1 if th2 - th_ref + TARGET_OFFSET >= TARGET_OFFSET else 0
        estimate = dict(c0=acq["c0"] + self.delay, J=j, due=acq["c0"] + b89 + ACQ_BLOCKS, b89=b89, first_j=first_j,
                        step=step, F=freq, C=kick, k=(turn2 - turn_ref + upper + shift) % 4, th1=th1, th2=th2,
                        th_ref=th_ref, m2=m2, dm=dm, shift=shift, groups=acq["groups"], erased=list(acq["erased"]))

        # Keep the phase of window 1 for a sector whose window 2 alone is lost
        upper1 = 1 if th1 - th_ref + TARGET_OFFSET >= TARGET_OFFSET else 0
        estimate["phase1"] = rnd(wrap(th1 - th_ref + TARGET_OFFSET) * step, 10)
        estimate["turn1"] = (turn1 - turn_ref + upper1) % 4

        # Drop the estimate of a window that holds an erased bit or too little signal
        weak = [max(abs(acq["prefix"][0]), abs(acq["prefix"][1])) < ESTIMATE_FLOOR,
                max(abs(acq["I"][1]), abs(acq["Q"][1])) < ESTIMATE_FLOOR]
        lost = [acq["erased"][half] or weak[half] for half in (0, 1)]

        # Count window 2 as lost when its drift may have wrapped past half a bit
        lost[1] = lost[1] or abs(dm) > DRIFT_LIMIT
        estimate["dropped"] = any(lost)
        estimate["first_only"] = lost[1] and not weak[0] and acq["groups"] >= PREFIX_GROUPS_MIN
        if estimate["dropped"]:
            estimate.update(F=0, C=0)
        self.estimate = self.last = estimate
        self.acq = None

    def take(self, clock, c0):
        """The estimate that acts on the main NCO's block in this clock, if any."""
        estimate = self.estimate
        if estimate is None or estimate["due"] != clock:
            return None
        self.estimate = None
        return estimate if estimate["c0"] == c0 else None


class TimingRecovery:
    """One reader's timing recovery, one block per call."""

    # Tentative decisions from the trellis, or from the one-bit slicer that it replaced
    decisions = "trellis"

    def __init__(self, delay=ITR_LOOKAHEAD):
        self.delay = delay
        self.line = None
        self.ahead = LookAhead(delay)
        self.phase = 0
        self.freq = 0
        self.s1 = -1
        self.s2 = -1
        self.pending_y = 0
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
        self.start_freq = 0
        self.no_estimate_block = None
        self.late = None
        self.corr_history = {}
        self.trellis = trellis_unit(DECISION_DELAY)
        self.trellis_started = False

    def corr(self, block):
        """Loop corrections that this unit offers on corr in the clock after block."""
        return self.corr_history.get(block, RESET_CORR)

    def _peer(self, reader):
        return self.peers[reader] if self.peers is not None else RESET_CORR

    def _borrowed_freq(self, source):
        """Frequency of a reader without an estimate: the leader's, another reader's, or the last sector's."""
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
        """Kick for this block, the quarter turn k if it is the acquisition's block J, and the next frequency."""
        # Take the aided detector's sum of a block with an aided bit one clock ahead of the slicer's
        aided_sum, aided_block = self.aided_sums.pop(block - AIDED_KICK_DELAY, (0, False))
        slicer_sum, slicer_aided = self.ted_sums.pop(block - KICK_DELAY, (0, False))
        if aided_block:
            ted, kp, ki = aided_sum, settings["kp_pre_shift"], settings["ki_pre_shift"]
        else:
            ted = 0 if slicer_aided else slicer_sum
            kp, ki = settings["kp_shift"], settings["ki_shift"]
        if start_acq:
            self.start_freq = self.freq
            self.freq = 0
            self.estimate = False
            self.late = None
            return 0, None
        acq = self.acq
        if acq is not None:
            if self._at_j(block):
                self.acq = None
                self.tracking = True
                self.freq = acq["F"]
                self.estimate = not acq["dropped"]
                if acq["dropped"]:
                    # Borrow the frequency two blocks on, when the peers offer theirs, and kick from window 1 if kept
                    self.no_estimate_block = block
                    self.late = dict(J=block, kept=acq["first_only"], groups=acq["groups"], phase=acq["phase1"],
                                     turn=acq["turn1"], step=acq["step"])
                    return 0, None
                return -acq["C"], acq["k"]
            return 0, None

        # Hold the loop until block J + 4, loading the frequency of block J + 2 on the way
        late = self.late
        if late is not None:
            if block - late["J"] == LATE_FREQ_BLOCKS:
                self.freq = late["F"]
                late["number"] = self.number
            if block - late["J"] < LATE_KICK_BLOCKS:
                return 0, None
            self.late = None
            if not late["kept"]:
                return 0, None

            # Extrapolate from the prefix centre to block J + 2, from which the frequency holds the phase
            span = 2 * late["number"] - (4 * late["groups"] - 1)
            correction, shift = fold(late["phase"] - rnd(span * late["F"], 9), late["step"])
            return -correction, (late["turn"] + shift) % 4

        # Follow the leader's loop corrections while the leader tracks with an estimate of its own
        leader = self._peer(source)
        self.followed = self.tracking and source != self.reader and leader["tracking"] and leader["estimate"]
        if self.followed:
            if settings["loop_freeze"]:
                return 0, None
            self.freq = leader["freq"]
            return leader["kick"], None
        if not self.tracking or settings["loop_freeze"]:
            return 0, None
        limit = KICK_LIMIT if aided_block else DATA_KICK_LIMIT
        kick = min(max(-((ted * 16) >> int(kp)), -limit), limit)
        self.freq = min(max(self.freq - ((ted * 16) >> int(ki)), -F_LIMIT), F_LIMIT)
        return kick, None

    def _slice(self, out, y, erased, aided, number, nominal, tracked, instant, slipped):
        """Decide the pending bit from the sample of bit n, send it, and return its timing error."""
        h0, h1, h2 = nominal
        if aided:
            self.s1 = preamble_symbol(number - 2 + self.offset)
            self.s2 = preamble_symbol(number - 3 + self.offset)
            a = preamble_symbol(number - 1 + self.offset)
        else:
            a = 1 if (y - h2 * self.s1) + (self.pending_y - h1 * self.s1 - h2 * self.s2) >= 0 else -1
        level = sat_int(h0 * a + h1 * self.s1 + h2 * self.s2, Y_W)
        err = sat_int(self.pending_y - level, ERR_W)
        usable = tracked and not self.pending_erase
        out.append(dict(y=self.pending_y, dec=1 if a > 0 else 0, erase=self.pending_erase, level=level,
                        err=err, valid=usable, instant=self.pending_instant, nco_instant=instant, slipped=slipped))

        # Mueller-Muller timing error on the output stream
        ted = 0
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
        """Send the bits that leave the trellis in this clock and return their timing error."""
        # Step the trellis through the clocks before block 0's bits reach it, which load its level tables
        if not self.trellis_started:
            self.trellis_started = True
            for _ in range(TRELLIS_INPUT_DELAY):
                self.trellis.clock(0, [0] * LANES, [False] * LANES, [False] * LANES, [0] * LANES, [None] * LANES,
                                   tracked, nominal)

        lanes = len(entered)
        pad = [dict(y=0, erase=False, aided=False, known=0, side=None)] * (LANES - lanes)
        bits = entered + pad
        sent = self.trellis.clock(lanes, [b["y"] for b in bits], [b["erase"] for b in bits],
                                  [b["aided"] for b in bits], [b["known"] for b in bits], [b["side"] for b in bits],
                                  tracked, nominal)
        ted = 0
        for k in range(sent["count"]):
            side = sent["side"][k] or dict(start=False, fall=False, aided=False, instant=None, nco_instant=None,
                                          slipped=False)
            usable = sent["valid_err"][k]
            y, level = sent["y"][k], sent["level"][k]
            out.append(dict(y=y, dec=sent["dec"][k], erase=sent["erase"][k], level=level, err=sent["err"][k],
                            valid=usable, instant=side["instant"], nco_instant=side["nco_instant"],
                            slipped=side["slipped"], start=side["start"], fall=side["fall"]))

            # Mueller-Muller timing error on the output stream, leaving out bits that the aided detector took
            if usable and not side["aided"] and self.previous is not None and self.previous[2]:
                py, plevel, _ = self.previous
                ted += py * level - y * plevel
            self.previous = (y, level, usable)
        return ted

    def block(self, block, window, erase_window, start, fall, settings, rebase=0):
        """Take the block on in, and resample the block that leaves the delay line in this clock.

        block counts clocks, window holds the seven samples at times
        4*block-1 .. 4*block+5 and erase_window their erasure flags. The
        bits sent and their instants belong to block - delay. rebase is the
        front end's rebase of the block on in, which the unflagged samples of
        the block delay - 1 clocks older take on their way to the last stage.
        """
        # Measure the undelayed block, and start the delay line with zero blocks of the bank at reset
        self.ahead.block(block, window, erase_window, bool(start and settings["acq_enable"]), settings)
        if self.line is None:
            self.line = deque(([0] * 7, [False] * 7, False, False, settings) for _ in range(self.delay))
        self.line.append((list(window), list(erase_window), start, fall, settings))
        rebase_line(self.line, rebase, lambda x, r: sat_int(x - r, FE_W))
        window, erase_window, start, fall, settings = self.line.popleft()
        return self._resample(block, window, erase_window, start, fall, settings)

    def _resample(self, block, window, erase_window, start, fall, settings):
        step = int(settings["step"])
        start_acq = bool(start and settings["acq_enable"])
        nominal = [to_signed(int(h), 8) for h in settings["nominal"]]
        h0, h1, h2 = nominal

        # Take the estimate that the look-ahead's pipeline delivers in this clock
        if self.acq is not None and not start_acq:
            estimate = self.ahead.take(block, self.acq["c0"])
            if estimate is not None:
                self.acq.update(estimate)

        # Pick the step before this clock's loop update, block J taking the preset frequency
        source = int(settings["source"][self.reader]) if "source" in settings else self.reader
        acq = self.acq
        if start_acq:
            s = step
        elif self._at_j(block):
            s = step + (acq["F"] >> 8)
        elif self.late is not None and block - self.late["J"] == LATE_FREQ_BLOCKS:
            # Borrow the frequency from the peers of this clock and keep it
            self.late["F"] = self._borrowed_freq(source)
            s = step + (self.late["F"] >> 8)
        else:
            s = step + (self.freq >> 8)
        kick, turn = self._filter(block, start_acq, settings, source)
        at_j = turn is not None
        if start_acq:
            self.tracking = False
            self.aiding = False
            self.number = 0
            self.acq = dict(c0=block, step=step)

        # Advance the NCO from 0 at the start block, letting only the acquisition kick skip a bit
        phase = 0 if start_acq else self.phase
        instants, count, self.phase, slipped = advance(phase, kick, s, at_j)

        # Aid the slicer with the preamble symbols from block J on
        if at_j:
            self.offset = (turn + slipped) % 4
            self.aiding = True

        # Carry markers to the first block that has a bit
        self.pending_start |= bool(start)
        self.pending_fall |= bool(fall)
        marks = (False, False)
        if count:
            marks = (self.pending_start, self.pending_fall)
            self.pending_start = self.pending_fall = False

        tracked = self.tracking
        out = []
        ted = 0
        aided_ted = 0
        any_aided = False
        entered = []
        origin = ((block - self.delay) << FRAC) * 4
        for i in range(count):
            position = instants[i]
            base = position >> FRAC
            mu = (position >> 8) & 255
            x = [int(v) for v in window[base:base + 4]]
            y = interpolate(x, mu)
            erased = bool(any(erase_window[base:base + 4]))
            number = self.number

            # Detect the timing error of aided bits from the preamble symbols, ahead of the decisions
            aided = self.aiding and number is not None and number < AIDED_BITS
            any_aided |= aided
            aided_level = 0
            if aided:
                aided_level = sat_int(h0 * preamble_symbol(number + self.offset)
                                      + h1 * preamble_symbol(number - 1 + self.offset)
                                      + h2 * preamble_symbol(number - 2 + self.offset), Y_W)
                if self.previous_aided is not None and not erased:
                    py, plevel = self.previous_aided
                    aided_ted += py * aided_level - y * plevel
            self.previous_aided = (y, aided_level) if aided and not erased else None

            # Hand the bit to the trellis, or decide the pending bit with the slicer
            instant = origin + position
            if self.decisions == "trellis":
                known = preamble_symbol((number or 0) + self.offset) > 0
                entered.append(dict(y=y, erase=erased, aided=aided, known=int(known),
                                    side=dict(start=marks[0] and i == 0, fall=marks[1] and i == 0, aided=aided,
                                              instant=instant, nco_instant=instant, slipped=slipped)))
            else:
                ted += self._slice(out, y, erased, aided, number, nominal, tracked, instant, slipped)
            if number is not None:
                self.number = min(number + 1, BIT_COUNT_MAX)
        if self.decisions == "trellis":
            ted = self._decide(out, entered, tracked, nominal)
        self.ted_sums[block] = (ted, any_aided)
        self.aided_sums[block] = (aided_ted, any_aided)

        # Offer the loop on corr, with the acquisition kick of block J shown as 0
        self.corr_history[block] = dict(kick=0 if at_j or self.no_estimate_block == block else kick, freq=self.freq,
                                        tracking=self.tracking, estimate=self.estimate)
        self.corr_history.pop(block - 2 * PEER_DELAY, None)

        return out, (False, False) if self.decisions == "trellis" else marks
