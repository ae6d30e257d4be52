"""Sync mark search and deskew model"""

SYNC_W = 16
SKEW_W = 8
# Readers lie up to 64 bits apart, and positions stay one bit uncertain after the count offsets
SKEW_LIMIT = 64 + 1
RING_BITS = 204
LEAD = 8
QUIET = 18
RESOLVE_DELAY = 3
FIRST_POP_DELAY = 5
BEST_WINDOW = 3
FOUND_WORD = 4
LANES = 4
PHASE_SPAN = 8
PHASE_BEFORE = 25
# A missing reader reads its phase from the nearest of nine windows, one preamble period apart, that holds at most
# one flagged bit and fits a phase, the nearest ending 17 bits before its predicted start
MISSING_PHASE_BEFORE = 24
MISSING_PHASE_WINDOWS = 9
PREAMBLE_PERIOD = 4
# Bits of a stream before this one are aided by the timing acquisition and never give a missing reader's phase
AIDED_BITS = 128
PHASE_MISMATCH = 1
JUDGE_TOLERANCE = 2


def sat_int(value, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    return low if value < low else high if value > high else value


def clamp(value, low, high):
    return low if value < low else high if value > high else value


def near_phase(decisions, low, flagged=None):
    """Phase P in 0..3 whose 2T pattern disagrees with at most one of the decisions from position low, leaving out
    the flagged ones, or None."""
    flagged = flagged or [False] * len(decisions)
    for phase in range(4):
        misses = sum(bit != ((low + i + phase) % 4 < 2)
                     for i, (bit, skip) in enumerate(zip(decisions, flagged)) if not skip)
        if misses <= PHASE_MISMATCH:
            return phase
    return None


class Sector:
    def __init__(self, index, bank, settings, n_bits, readers):
        self.index = index
        self.bank = bank
        self.open = int(settings["open"])
        self.window = int(settings["window"])
        self.pattern = int(settings["pattern"]) & 0xFFFF
        self.threshold = min(int(settings["threshold"]), 2)
        self.n = int(n_bits)
        self.seen = [False] * readers
        self.j = [0] * readers
        self.written = [0] * readers
        self.shift = [0] * readers
        self.erased = [0] * readers
        self.mark = [None] * readers
        self.first_match = [None] * readers
        self.best = [None] * readers
        self.distance = [None] * readers
        self.judge_valid = None
        self.judge_stored = None
        self.judge_written = None
        self.counts = None
        self.decisions = [dict() for _ in range(readers)]
        self.bits = [dict() for _ in range(readers)]
        self.state = "search"
        self.start = None
        self.missing = [False] * readers
        self.skew_fix = [False] * readers
        self.no_estimate = [False] * readers
        self.skew = [0] * readers
        self.resolved_at = None
        self.condition_at = None
        self.limits = None
        self.ended_at = None
        self.found_reported = False
        self.words = []
        self.word_clocks = []
        self.popped = 0
        self.outcome = None
        self.end_clock = None

    @property
    def total_words(self):
        return (self.n + 2 * LEAD) // LANES

    def owes(self, reader, position):
        if self.start is None:
            return True
        return position < self.start[reader] + self.n + LEAD


class Sync:
    """Every reader's mark search and ring, stepped one clock per call."""

    def __init__(self, readers):
        self.readers = readers
        self.stored = [0] * readers
        self.valid = [False] * readers
        self.clears = set()
        self.loads = {}
        self.log = []
        self.sectors = []
        self.history = []
        self.newest = [None] * readers
        self.registered = None
        self.last_end = None
        self.events = []
        self.out = []
        self.count = 0
        self.killed = []

    def clock(self, t, bits, banks, sector_bits, skew_clear=False, skew_load=None):
        """Advance one clock.

        bits holds, per reader, the bits presented in this clock as a list of
        dicts (y, dec, erase, start, fall), the block's bank and the reader's
        no_estimate flag. skew_clear is the pulse of this clock, and skew_load
        the skews of a SYNC_SKEW write that ends in it, one per reader.
        """
        # Log the skews that a sector stored at the end of the previous clock
        before = (list(self.stored), list(self.valid))
        self._resolve(t)
        if (self.stored, self.valid) != before:
            self.log.append((t - 1, list(self.stored), list(self.valid)))
        before = (list(self.stored), list(self.valid))
        self.killed = []
        popped = self._pop(t)
        if self.registered is not None:
            self._write(t, *self.registered)
        if popped is not None and popped["sector"] in self.killed:
            self._take_back(t, popped)
        self.registered = (bits, banks, sector_bits)

        # Clear the valid bits at the end of the clock
        if skew_clear:
            self.clears.add(t)
            self.valid = [False] * self.readers

        # Load the stored skews at the end of the clock, with reader 0 held at zero
        if skew_load is not None:
            self.loads[t] = [0] + [sat_int(value, SKEW_W) for value in list(skew_load)[1:self.readers]]
            self.stored = list(self.loads[t])
            self.valid = [True] * self.readers

        # Log every change, as SYNC_SKEW and SYNC_SKEW_VALID read from the next clock on
        if (self.stored, self.valid) != before:
            self.log.append((t, list(self.stored), list(self.valid)))

    def stored_at(self, t):
        """Stored skews and valid bits as a register read sees them in clock t."""
        stored, valid = [0] * self.readers, [False] * self.readers
        for clock, logged_stored, logged_valid in self.log:
            if clock >= t:
                break
            stored, valid = logged_stored, logged_valid
        return list(stored), list(valid)

    def _take_back(self, t, popped):
        """Undo a pop of a sector that was aborted in the same clock, where the kill wins."""
        sector = popped["sector"]
        sector.words.pop()
        sector.word_clocks.pop()
        sector.popped -= 1
        self.out.remove(popped["entry"])
        for entry in [e for e in self.out if e["sector"] == sector.index and e["aborted"]]:
            if sector.popped == 0:
                self.out.remove(entry)
            else:
                entry["clock"] = max(t + 1, sector.word_clocks[-1] + 1)
        if popped["found"]:
            sector.found_reported = False
            self.events.remove(popped["found"])
            self.events.append((t + 1, sector.index, "abort"))

    # Resolution
    def _resolve(self, t):
        for sector in list(self.sectors):
            if sector.state == "resolving" and sector.resolved_at < t:
                self._settle(sector, t)

        # Note the bits written by the end of the clock before the marks are judged, the last that phase windows see
        for sector in self.sectors:
            if sector.state == "resolving" and sector.condition_at + 2 == t:
                sector.judge_written = list(sector.written)
        for sector in self.sectors:
            if sector.state != "search" or not all(sector.seen):
                continue
            limits, deadlines = self._limits(sector)
            ready = all(sector.mark[r] is not None or sector.written[r] >= deadlines[r]
                        for r in range(self.readers))
            if not ready:
                continue

            # Let the outcome take effect three clocks later, judged on the valid bits of this clock
            sector.judge_valid = list(self.valid)
            sector.judge_stored = list(self.stored)
            sector.condition_at = t
            sector.resolved_at = t + RESOLVE_DELAY
            sector.state = "resolving"
            sector.limits = limits

    def _limits(self, sector):
        """Limit and deadline of every reader, shifted by its count offset so every limit falls at the same bit time."""
        marks = [m for m in sector.mark if m is not None]
        if not marks:
            return [sector.window] * self.readers, [sector.window] * self.readers
        m_min = min(marks)
        e = sector.mark.index(m_min)
        offsets = self._count_offsets(sector)
        limits = [clamp(m_min + SKEW_LIMIT + offsets[r] - offsets[e], 0, sector.window) for r in range(self.readers)]
        return limits, [min(limit + BEST_WINDOW, sector.window) for limit in limits]

    def _reference(self, sector, found, valid):
        """Reader whose own mark anchors the predictions: the earliest, the cleaner of two, or the median."""
        marks = [m for m in sector.mark if m is not None]
        e = sector.mark.index(min(marks))
        offsets = self._count_offsets(sector)
        judged = [r for r in range(self.readers) if found[r] and valid[r]]
        if not judged:
            return e, judged
        if len(judged) == 1:
            return judged[0], judged
        if len(judged) == 2:
            return min(judged, key=lambda r: (sector.distance[r], r)), judged
        # Take the median among the readers that agree in preamble phase with more than half of those with one
        anchors = {r: (sector.mark[r] + phase) % 4 for r in judged
                   for phase in [self._phase(sector, r)] if phase is not None}
        votes = list(anchors.values())
        agreed = [value for value in set(votes) if votes.count(value) >= 2 and 2 * votes.count(value) > len(votes)]
        candidates = [r for r in judged if anchors.get(r) == agreed[0]] if agreed else judged
        stored = sector.judge_stored
        implied = {r: sector.mark[r] - offsets[r] - stored[r] for r in candidates}
        ordered = sorted(candidates, key=lambda r: (implied[r], sector.distance[r], r))
        return ordered[(len(candidates) - 1) // 2], judged

    def _outcome(self, sector):
        """Starts, missing readers, corrected readers and readers corrected for distance of a resolved sector, or None
        for a sync failure."""
        if all(m is None for m in sector.mark):
            return None
        limits = sector.limits
        found = [sector.mark[r] is not None and sector.mark[r] <= limits[r] for r in range(self.readers)]
        valid = sector.judge_valid if sector.judge_valid is not None else list(self.valid)
        k, judged = self._reference(sector, found, valid)
        offsets = self._count_offsets(sector)
        stored = sector.judge_stored
        m_k = sector.mark[k]
        start = []
        missing = []
        fixed = []
        far = []
        phase_k = self._phase(sector, k)
        for r in range(self.readers):
            predicted = m_k + offsets[r] - offsets[k] + clamp(stored[r] - stored[k], -SKEW_LIMIT, SKEW_LIMIT)
            distant = len(judged) >= 2 and r in judged and abs(sector.mark[r] - predicted) > JUDGE_TOLERANCE

            # Read a reader corrected for distance like a missing one, because its own window may lie in the data
            # after a false mark
            if found[r] and not distant:
                phase_r = self._phase(sector, r)
            else:
                phase_r = self._missing_phase(sector, r, predicted, sector.judge_written[r])
            step, phased = self._phase_correction(phase_r, phase_k, predicted, m_k)
            derived = max(LEAD, min(predicted + step, limits[r]))

            # Judge a mark against its count prediction within two bits and against the reference's phase exactly
            corrected = distant
            if len(judged) >= 2 and r in judged and not distant:
                corrected = phased and (sector.mark[r] + phase_r - m_k - phase_k) % 4 != 0
            if found[r] and not corrected:
                start.append(sector.mark[r])
            else:
                start.append(derived)
            missing.append(not found[r])
            fixed.append(corrected)
            far.append(distant)
        return start, missing, fixed, far, k

    def _count_offsets(self, sector):
        """Bits each reader had received at the end of the first mark's clock, relative to reader 0."""
        return [sat_int(sector.counts[r] - sector.counts[0], SKEW_W) for r in range(self.readers)]

    def _phase(self, sector, r):
        """Preamble phase of a found reader from the eight decisions shortly before its first candidate."""
        first = sector.first_match[r]
        if first is None or first < PHASE_BEFORE:
            return None
        low = first - PHASE_BEFORE
        return near_phase([sector.decisions[r].get(q, 0) for q in range(low, low + PHASE_SPAN)], low)

    def _missing_phase(self, sector, r, predicted, written):
        """Preamble phase of a missing or distant reader from the nearest window before its predicted start that
        lies within the written bits, holds at most one flagged bit and fits a phase, or None."""
        earliest = max(0, AIDED_BITS - sector.open)
        for i in range(MISSING_PHASE_WINDOWS):
            low = predicted - MISSING_PHASE_BEFORE - PREAMBLE_PERIOD * i
            if low < earliest:
                return None

            # Pass over a window not yet written when the marks are judged, because resolution does not wait for it
            if low + PHASE_SPAN > written:
                continue
            window = range(low, low + PHASE_SPAN)
            flagged = [bool(sector.bits[r].get(q, (0, False))[1]) for q in window]

            # Step back past an asperity that flags the bits before a hidden mark, and leave out one flagged bit,
            # because a prediction one bit late takes in the first bit of a flagged mark. Pass over a window that
            # fits no phase, because the decisions just before the flags look ahead into replaced samples.
            if sum(flagged) <= 1:
                phase = near_phase([sector.decisions[r].get(q, 0) for q in window], low, flagged)
                if phase is not None:
                    return phase
        return None

    def _phase_correction(self, phase_r, phase_k, predicted, m_k):
        """Step of at most one bit onto the reference reader's preamble phase, and whether both readers have one."""
        if phase_r is None or phase_k is None:
            return 0, False
        for step in (-1, 0, 1):
            if (predicted + step + phase_r - m_k - phase_k) % 4 == 0:
                return step, True
        return 0, True

    def _settle(self, sector, t):
        outcome = self._outcome(sector)
        if outcome is None:
            sector.ended_at = sector.resolved_at
            sector.state = "done"
            self._finish(sector, "sync_fail", sector.resolved_at + 1)
            return
        start, missing, fixed, far, k = outcome
        sector.start = start
        sector.missing = missing
        sector.skew_fix = fixed
        sector.skew = [sat_int(start[r] - start[0], SKEW_W) for r in range(self.readers)]

        # Measure the skews of the readers read from their own marks against the reference, then bring reader 0
        # back to zero, unless a clear comes in the same clock
        offsets = self._count_offsets(sector)
        implied = sector.mark[k] - offsets[k] - sector.judge_stored[k]
        own = [not missing[r] and not fixed[r] for r in range(self.readers)]
        measured = [start[r] - offsets[r] - implied if own[r] else self.stored[r] for r in range(self.readers)]
        self.stored = [sat_int(measured[r] - measured[0], SKEW_W) for r in range(self.readers)]
        for r in range(self.readers):
            if own[r]:
                self.valid[r] = True

        # Clear the valid bit of a reader corrected for distance, whose stored skew may come from a false mark
        for r in range(self.readers):
            if far[r]:
                self.valid[r] = False
        if sector.resolved_at in self.clears:
            self.valid = [False] * self.readers

        # Let a load that ends in the same clock win over the stored skews
        if sector.resolved_at in self.loads:
            self.stored = list(self.loads[sector.resolved_at])
            self.valid = [True] * self.readers
        sector.state = "resolved"
        self._check_wait(sector, sector.resolved_at)

    def _check_wait(self, sector, t):
        if sector.state == "resolved" and sector.popped == 0:
            for r in range(self.readers):
                if sector.written[r] - (sector.start[r] - LEAD) > RING_BITS:
                    self._abort(sector, t)
                    return

    # Delivery
    def _pop(self, t):
        for sector in self.sectors:
            if sector.state == "resolved":
                break
        else:
            return
        if t < sector.condition_at + FIRST_POP_DELAY:
            return
        if self.last_end is not None and t < self.last_end + QUIET:
            return
        w = sector.popped
        first = [sector.start[r] - LEAD + LANES * w for r in range(self.readers)]
        if any(sector.written[r] < first[r] + LANES for r in range(self.readers)):
            return

        # Begin delivery only once every reader has written the bit before its start
        if not w and any(sector.written[r] < sector.start[r] for r in range(self.readers)):
            return
        if sector.ended_at is None:
            sector.ended_at = t
        word = [[sector.bits[r][first[r] + i] for i in range(LANES)] for r in range(self.readers)]
        sector.words.append(word)
        sector.word_clocks.append(t + 1)
        sector.popped += 1
        entry = dict(clock=t + 1, sector=sector.index, word=w, bank=sector.bank,
                     first=w == 0, data=2 <= w <= sector.n // LANES + 1,
                     last=w == sector.n // LANES + 1, aborted=False,
                     y=[[bit[0] for bit in lanes] for lanes in word],
                     erase=[[bit[1] for bit in lanes] for lanes in word])
        self.out.append(entry)
        found = None
        if w == FOUND_WORD:
            sector.found_reported = True
            found = (t + 1, sector.index, "found")
            self.events.append(found)
        if sector.popped == sector.total_words:
            sector.state = "done"
            self._finish(sector, "ok", t + 1)
            self.last_end = t
        return dict(sector=sector, entry=entry, found=found)

    # Ring writes and markers
    def _write(self, t, per_reader, banks, sector_bits):
        for r, entry in enumerate(per_reader):
            lanes, bank = entry[0], entry[1]
            for bit in lanes:
                if bit["fall"]:
                    self._fall(t, r)
                if bit["start"]:
                    self._start(t, r, bank, banks, sector_bits)
                self._store(t, r, bit)

            # Count a missing frequency estimate of the previous clock for the reader's newest sector until
            # that sector begins delivery, fails or is aborted
            sector = self.newest[r]
            if len(entry) > 2 and entry[2] and sector is not None and (sector.ended_at is None
                                                                       or sector.ended_at > t - 1):
                sector.no_estimate[r] = True

        # Take every reader's bit count in the clock of a sector's first mark
        for sector in self.sectors:
            if sector.counts is None and any(m is not None for m in sector.mark):
                sector.counts = list(sector.j)

    def _fall(self, t, r):
        sector = self.newest[r]
        if sector is None or sector.state == "done":
            return
        position = sector.j[r] - sector.open
        if sector.state in ("search", "resolving") or sector.owes(r, position):
            self._abort(sector, t)

    def _start(self, t, r, bank, banks, sector_bits):
        # Abort a delivering sector that this reader still owes bits
        for old in list(self.sectors):
            if old.state == "resolved" and old.popped and old.owes(r, old.j[r] - old.open):
                self._abort(old, t)

        searching = [s for s in self.sectors if s.state == "search"]
        if searching and not searching[-1].seen[r]:
            sector = searching[-1]
        else:
            # Begin a new sector and drop any that is still searching or waiting
            for old in list(self.sectors):
                if old.state in ("search", "resolving") or old.state == "resolved" and old.popped == 0:
                    self._abort(old, t)
            sector = Sector(self.count, bank, banks[bank], sector_bits[bank], self.readers)
            self.count += 1
            self.sectors.append(sector)
            self.history.append(sector)
        sector.seen[r] = True
        self.newest[r] = sector

    def _store(self, t, r, bit):
        sector = self.newest[r]
        if sector is None:
            return
        j = sector.j[r]
        sector.j[r] = j + 1
        if sector.state == "done" or j < sector.open:
            return
        position = j - sector.open
        if sector.start is not None and position >= sector.start[r] + sector.n + LEAD:
            return
        if sector.start is not None and sector.popped:
            oldest = sector.start[r] - LEAD + LANES * sector.popped
            if position - RING_BITS >= oldest:
                self._abort(sector, t)
                return
        sector.bits[r][position] = (bit["y"], bit["erase"])
        sector.decisions[r][position] = bit["dec"]
        sector.written[r] = position + 1
        self._check_wait(sector, t)

        # Search for the mark, taking the best candidate of the few after the first acceptable one
        sector.shift[r] = ((sector.shift[r] << 1) | bit["dec"]) & 0xFFFF
        sector.erased[r] = ((sector.erased[r] << 1) | bool(bit["erase"])) & 0xFFFF
        m = position + 1
        if sector.state != "search" or sector.mark[r] is not None:
            return
        first = sector.first_match[r]

        # Pass over a candidate with an erased bit, whose decisions come from replaced samples
        if SYNC_W <= m <= sector.window and not sector.erased[r]:
            distance = bin(sector.shift[r] ^ sector.pattern).count("1")
            if first is None and distance <= sector.threshold:
                first = sector.first_match[r] = m
                sector.best[r] = (distance, m)
            elif first is not None and distance < sector.best[r][0]:
                sector.best[r] = (distance, m)
        if first is not None and m >= min(first + BEST_WINDOW, sector.window):
            sector.distance[r], sector.mark[r] = sector.best[r]

    def _abort(self, sector, t):
        if sector.state == "done":
            return
        self.killed.append(sector)
        sector.state = "done"
        if sector.ended_at is None:
            sector.ended_at = t
        if sector.popped:
            clock = max(t + 1, sector.word_clocks[-1] + 1)
            self.out.append(dict(clock=clock, sector=sector.index, word=None, bank=sector.bank,
                                 first=False, data=False, last=False, aborted=True))
        self.last_end = t
        self._finish(sector, "abort", t + 1)

    def _finish(self, sector, outcome, clock):
        sector.outcome = outcome
        sector.end_clock = clock
        if outcome == "sync_fail" or outcome == "abort" and not sector.found_reported:
            self.events.append((clock, sector.index, outcome))
        self.sectors = [s for s in self.sectors if s.state != "done"]
