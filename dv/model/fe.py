"""Reader front end model"""

from collections import deque

from . import rnd

FE_W = 8
FE_LAT = 10
FLAG_AHEAD = 15
GAIN_ACC_MAX = (1 << 20) - 1
BASE_ACC_W = 16
GAIN_START = 1 << 18
TA_WINDOW = 8
TA_HOLD_BLOCKS = 64
TA_RELEASE = 8
TA_QUIET = 24
TA_QUIET_SHIFT = 2
LANES = 4
PREAMBLE_BLOCKS = 16
PREAMBLE_APPLY = 31
PREAMBLE_GAIN_MAX = 4095
# Loop errors of the update in which a block has its p computed belong to the block this many earlier
# (20 blocks of delay line in the timing recovery, its output pipeline and the 14-bit decision delay)
ERROR_AGE = 39
# A block's rebase acts on the block this many earlier, one less than the timing recovery's delay line
REBASE_SPAN = 19
REBASE_W = FE_W + 1
# Blocks after a flagged span whose samples give the baseline estimate
SPAN_BLOCKS = 16
SPAN_APPLY = SPAN_BLOCKS + 1


def sat_int(value, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    return low if value < low else high if value > high else value


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


class AsperityDetector:
    """Window sums, raw flags and held flags of one reader, run ahead of the samples."""

    def __init__(self):
        self.hangover = 0
        self.holding = False
        self.positive = False
        self.other = 0
        self.quiet = 0
        self.hold_blocks = 0
        self.previous = [0] * (2 * LANES)
        self.raw = []
        self.held = []

    def block(self, samples, settings):
        window = self.previous + list(samples)
        raw_flags = [False] * LANES
        held = [False] * LANES
        raw_seen = False
        if settings["ta_enable"]:
            threshold = int(settings["ta_threshold"])
            quiet_level = threshold >> TA_QUIET_SHIFT
            hangover = int(settings["ta_hangover"])
            count = self.hangover
            holding = self.holding
            for lane in range(LANES):
                total = sum(window[lane + 2 * LANES + 1 - TA_WINDOW:lane + 2 * LANES + 1])
                raw = abs(total) > threshold
                # Hold through the tail until the sum has lacked the polarity of the last raw flag for eight samples
                if raw:
                    self.positive = total > 0
                same = total > 0 if self.positive else total < 0
                self.other = 0 if raw or same else min(self.other + 1, TA_RELEASE)

                # End the hold also once the sum has stayed small for three windows, as on a 2T preamble
                # whose sum changes sign every few samples after the tail has decayed
                self.quiet = 0 if raw or abs(total) > quiet_level else min(self.quiet + 1, TA_QUIET)
                in_time = raw_seen or self.hold_blocks < TA_HOLD_BLOCKS
                released = self.other == TA_RELEASE or self.quiet == TA_QUIET
                holding = raw or (holding and not released and in_time)
                raw_seen = raw_seen or raw
                raw_flags[lane] = raw
                held[lane] = holding or count > 0
                count = hangover if holding else count - 1 if count > 0 else 0
            self.hangover = count
            self.holding = holding
        else:
            self.hangover = 0
            self.holding = False
            self.other = 0
            self.quiet = 0
        self.hold_blocks = 0 if raw_seen else min(self.hold_blocks + 1, TA_HOLD_BLOCKS)
        self.previous = window[LANES:]
        self.raw += raw_flags
        self.held += held

    def flags(self, index):
        """Erasure flags of block index: its held flags, or a raw flag in the fifteen samples after a sample.

        Blocks that the detector has not seen read as unflagged.
        """
        first = LANES * index
        return [bool(self.held[p] if p < len(self.held) else False)
                or any(self.raw[p + 1:p + 1 + FLAG_AHEAD]) for p in range(first, first + LANES)]


class FrontEnd:
    """One reader's front end, one block of four samples per call."""

    def __init__(self):
        self.gain_acc = GAIN_START
        self.base_acc = 0
        self.detector = AsperityDetector()
        self.blocks = 0
        self.preamble = None
        self.history = []
        self.restarts = []
        self.baselines = deque([0] * REBASE_SPAN, maxlen=REBASE_SPAN)
        self.baseline = 0
        self.rebase = 0
        self.after_span = None
        self.in_span = False
        self.level_peak = 0

    def _source(self, index):
        """Settings and erasure of the block that the errors of an update belong to, the first block's settings
        and no flag before it."""
        if index < 0:
            return self.history[0][0], False
        return self.history[index]

    def _restarted(self, after, until):
        """Whether a restart begins in blocks after + 1 to until."""
        return any(after < block <= until for block in self.restarts[-3:])

    def detect(self, samples, settings):
        """Run the asperity detector on the next raw block, which it sees four blocks ahead of the samples."""
        self.detector.block([int(a) for a in samples], settings)

    def idle(self, settings, gain_sums, base_sums, level_max=0):
        """Update the loops in a clock whose stages hold no block since reset, whose fill block takes the
        baseline in use into the rebase history."""
        self.baselines.append(self.base_acc >> 8)
        self.level_peak = max(self.level_peak, level_max)
        if not settings["gain_freeze"]:
            update = (gain_sums * 256) >> int(settings["gain_shift"])
            self.gain_acc = min(max(self.gain_acc - update, 0), GAIN_ACC_MAX)
        if not settings["baseline_freeze"]:
            update = (base_sums * 256) >> int(settings["baseline_shift"])
            self.base_acc = sat_int(self.base_acc + update, BASE_ACC_W)

    def block(self, samples, start, settings, gain_sums, base_sums, level_max=0):
        """Return the corrected samples and erasure flags of one block.

        gain_sums and base_sums are the registered loop-error sums that the
        gain and baseline updates of this block use (Sg, Sb), and level_max
        the largest level magnitude of the same errors (Lm). The detector
        must have seen this block and the two after it. The block's baseline
        and its rebase (bl of this block less bl of the block REBASE_SPAN
        before it, 0 before reset) are left in baseline and rebase.
        """
        asym = to_signed(int(settings["asym"]), 8)

        # Correct asymmetry
        corrected = []
        for a in samples:
            a = int(a)
            corrected.append(4 * a + rnd(asym * a * a, 10))

        # Take the flags, which reach back over the rest of every window over the threshold
        index = self.blocks
        erase = self.detector.flags(index)
        self.blocks += 1
        erased = any(erase)
        self.history.append((settings, erased))
        if start:
            self.restarts.append(index)

        # Measure the preamble over the 16 blocks from the start marker
        if start:
            self.preamble = dict(blocks=0, total=0, magnitude=0, erased=False, level=int(settings["preamble_level"]))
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
                level = preamble["level"]
                apply = level != 0 and not preamble["erased"]
                if apply:
                    magnitude = preamble["magnitude"]
                    q = PREAMBLE_GAIN_MAX if magnitude <= 16 * level else (level << 16) // magnitude
                    # Take the baseline at the gain that the next block uses
                    scale = int(settings["gain"]) if settings["gain_freeze"] else q
                    b = sat_int(rnd(preamble["total"] * scale, 16), FE_W)
                    self.restarts.append(index + 1)
            else:
                preamble["blocks"] += 1

        # Apply gain, then update the gain loop
        gain = int(settings["gain"]) if start else self.gain_acc >> 8
        products = [u * gain for u in corrected]
        if start:
            self.gain_acc = int(settings["gain"]) * 256
        elif apply:
            if not settings["gain_freeze"]:
                self.gain_acc = q * 256
        else:
            source, flagged = self._source(index - ERROR_AGE)
            used = not flagged and not self._restarted(index - ERROR_AGE, index)
            if used and not source["gain_freeze"]:
                update = (gain_sums * 256) >> int(source["gain_shift"])
                self.gain_acc = min(max(self.gain_acc - update, 0), GAIN_ACC_MAX)

        # Measure the range of the samples after a flagged span, bound the baseline a block later and take it
        # a block after that
        span_apply = False
        if start or erased:
            self.after_span = None
            self.in_span = erased
        elif self.in_span:
            self.in_span = False
            self.after_span = dict(blocks=0)
        after = self.after_span
        if after is not None:
            count = after["blocks"]
            if count < SPAN_BLOCKS:
                values = [rnd(p, 10) for p in products]
                after["hi"] = max(values + ([after["hi"]] if count else []))
                after["lo"] = min(values + ([after["lo"]] if count else []))
            elif count == SPAN_BLOCKS:
                # Take the middle if the range holds both outer levels, else the bounds that the samples set
                level = self.level_peak
                after["level"] = level
                if after["hi"] - after["lo"] >= 2 * level:
                    after["low"] = after["high"] = (after["hi"] + after["lo"]) >> 1
                else:
                    after["low"], after["high"] = after["hi"] - level, after["lo"] + level
            else:
                self.after_span = None
                span_apply = after["level"] != 0 and not settings["baseline_freeze"]
                span_b = min(max(self.base_acc >> 8, sat_int(after["low"], FE_W)), sat_int(after["high"], FE_W))
                if span_apply:
                    self.restarts.append(index - SPAN_APPLY)
            after["blocks"] = count + 1

        # Subtract baseline, then update the baseline loop
        base = to_signed(int(settings["baseline"]), 8) if start else self.base_acc >> 8
        x = [0 if flag else sat_int(rnd(p, 10) - base, FE_W) for p, flag in zip(products, erase)]

        # Keep the change of baseline since the block that the delay line rebases with it
        self.baseline = base
        self.rebase = base - self.baselines[0]
        self.baselines.append(base)
        # Count the next block as restarted too, because its p is computed in the clock of this update
        source, flagged = self._source(index + 1 - ERROR_AGE)
        used = not flagged and not self._restarted(index + 1 - ERROR_AGE, index + 1)
        if start:
            self.base_acc = to_signed(int(settings["baseline"]), 8) * 256
        elif apply:
            if not settings["baseline_freeze"]:
                self.base_acc = b * 256
        elif span_apply:
            self.base_acc = span_b * 256
        elif used and not source["baseline_freeze"]:
            update = (base_sums * 256) >> int(source["baseline_shift"])
            self.base_acc = sat_int(self.base_acc + update, BASE_ACC_W)

        # Keep the outer level of the errors that the loops use since the start marker
        if start:
            self.level_peak = 0
        elif used:
            self.level_peak = max(self.level_peak, level_max)

        return x, erase
