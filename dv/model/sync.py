"""Sync mark search and deskew model"""

SYNC_W = 16
SKEW_W = 8
# Readers lie up to 64 bits apart, and positions stay one bit uncertain after the count offsets
SKEW_LIMIT = 64 + 1
RING_BITS = 160
LEAD = 8
QUIET = 18
RESOLVE_DELAY = 2
FIRST_POP_DELAY = 4
FOUND_WORD = 4
LANES = 4
PHASE_BITS = 8


def sat_int(value, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    return low if value < low else high if value > high else value


def clamp(value, low, high):
    return low if value < low else high if value > high else value


def preamble_phase(decisions):
    """Phase P in 0..3 of a 2T pattern, where decision q is 1 exactly when (q + P) mod 4 < 2, or None."""
    if len(decisions) < PHASE_BITS:
        return None
    for phase in range(4):
        if all(bit == ((q + phase) % 4 < 2) for q, bit in enumerate(decisions)):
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
        self.mark = [None] * readers
        self.counts = None
        self.early = [[] for _ in range(readers)]
        self.bits = [dict() for _ in range(readers)]
        self.state = "search"
        self.start = None
        self.missing = [False] * readers
        self.skew = [0] * readers
        self.resolved_at = None
        self.condition_at = None
        self.pending = None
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
        self.sectors = []
        self.history = []
        self.newest = [None] * readers
        self.registered = None
        self.last_end = None
        self.events = []
        self.out = []
        self.count = 0
        self.killed = []

    def clock(self, t, bits, banks, sector_bits):
        """Advance one clock.

        bits holds, per reader, the bits presented in this clock as a list of
        dicts (y, dec, erase, start, fall) and the block's bank.
        """
        self._resolve(t)
        self.killed = []
        popped = self._pop(t)
        if self.registered is not None:
            self._write(t, *self.registered)
        if popped is not None and popped["sector"] in self.killed:
            self._take_back(t, popped)
        self.registered = (bits, banks, sector_bits)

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
        for sector in self.sectors:
            if sector.state != "search" or not all(sector.seen):
                continue
            marks = [m for m in sector.mark if m is not None]
            m_min = min(marks) if marks else None
            if m_min is None:
                limits = [sector.window] * self.readers
            else:
                # Shift each limit by the reader's count offset, so every limit falls at the same bit time
                e = sector.mark.index(m_min)
                offsets = self._count_offsets(sector)
                limits = [clamp(m_min + SKEW_LIMIT + offsets[r] - offsets[e], 0, sector.window)
                          for r in range(self.readers)]
            ready = all(sector.mark[r] is not None or sector.written[r] >= limits[r]
                        for r in range(self.readers))
            if not ready:
                continue

            # Work the outcome out now and let it take effect two clocks later
            sector.condition_at = t
            sector.resolved_at = t + RESOLVE_DELAY
            sector.state = "resolving"
            if m_min is None:
                sector.pending = None
                continue
            start = []
            missing = []
            for r in range(self.readers):
                m = sector.mark[r]
                if m is not None and m <= limits[r]:
                    start.append(m)
                    missing.append(False)
                else:
                    predicted = (m_min + offsets[r] - offsets[e]
                                 + clamp(self.stored[r] - self.stored[e], -SKEW_LIMIT, SKEW_LIMIT))
                    predicted += self._phase_correction(sector, r, e, predicted, m_min)
                    start.append(max(LEAD, min(predicted, limits[r])))
                    missing.append(True)
            sector.pending = (start, missing)

    def _count_offsets(self, sector):
        """Bits each reader had received at the end of the first mark's clock, relative to reader 0."""
        return [sat_int(sector.counts[r] - sector.counts[0], SKEW_W) for r in range(self.readers)]

    def _phase_correction(self, sector, r, e, predicted, m_min):
        """Move a predicted start by at most one bit onto the preamble phase of the reference reader."""
        phase_r = preamble_phase(sector.early[r])
        phase_e = preamble_phase(sector.early[e])
        if phase_r is None or phase_e is None:
            return 0
        for step in (-1, 0, 1):
            if (predicted + step + phase_r - m_min - phase_e) % 4 == 0:
                return step
        return 0

    def _settle(self, sector, t):
        if sector.pending is None:
            sector.state = "done"
            self._finish(sector, "sync_fail", sector.resolved_at + 1)
            return
        start, missing = sector.pending
        sector.start = start
        sector.missing = missing
        sector.skew = [sat_int(start[r] - start[0], SKEW_W) for r in range(self.readers)]
        offsets = self._count_offsets(sector)
        for r in range(self.readers):
            if not missing[r]:
                self.stored[r] = sat_int(start[r] - start[0] - offsets[r], SKEW_W)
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
        for r, (lanes, bank) in enumerate(per_reader):
            for bit in lanes:
                if bit["fall"]:
                    self._fall(t, r)
                if bit["start"]:
                    self._start(t, r, bank, banks, sector_bits)
                self._store(t, r, bit)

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
        if position < PHASE_BITS:
            sector.early[r].append(bit["dec"])
        sector.written[r] = position + 1
        self._check_wait(sector, t)

        # Search for the mark
        sector.shift[r] = ((sector.shift[r] << 1) | bit["dec"]) & 0xFFFF
        m = position + 1
        if sector.state == "search" and sector.mark[r] is None and SYNC_W <= m <= sector.window:
            distance = bin(sector.shift[r] ^ sector.pattern).count("1")
            if distance <= sector.threshold:
                sector.mark[r] = m

    def _abort(self, sector, t):
        if sector.state == "done":
            return
        self.killed.append(sector)
        sector.state = "done"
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
