"""Two-dimensional equalizer model"""

from collections import deque

import numpy as np

from . import rnd, sat, signed

EQ_TAPS = 10
CENTRE = 4
EQ_COEF_W = 10
GPR_COEF_W = 8
TAP_ACC_W = 35
TARGET_ACC_W = 33
ACC_FRACTION = 25
UPDATE_SHIFT = 15
EQ_W = 8
ENERGY_MAX = (1 << 32) - 1
TAP_DELAY = 8
TARGET_DELAY = 6
LEAD = 8
ERASE_BEFORE = 5
ERASE_AFTER = 4
HALF = 1 << (ACC_FRACTION - 1)


def track_erasures(erase, received, total_words, settings, tracks, readers):
    """Flag of every track and position: a carrying reader's flag anywhere under the FIR's taps."""
    flags = np.zeros((readers, ERASE_BEFORE + 4 * total_words + ERASE_AFTER), dtype=bool)
    flat = np.asarray(erase, dtype=bool)[:received].transpose(1, 0, 2).reshape(readers, -1)
    flags[:, ERASE_BEFORE:ERASE_BEFORE + flat.shape[1]] = flat
    positions = 4 * total_words
    spread = np.zeros((readers, positions), dtype=bool)
    for offset in range(ERASE_BEFORE + ERASE_AFTER + 1):
        spread |= flags[:, offset:offset + positions]
    erased = np.zeros((tracks, positions), dtype=bool)
    for t in range(tracks):
        carrying = int(settings[t]["readers"])
        for r in range(readers):
            if carrying >> r & 1:
                erased[t] |= spread[r]
    return erased


class Equalizer:
    """Every track's equalizer, stepped one sector at a time."""

    def __init__(self, tracks, readers, mem):
        self.tracks = tracks
        self.readers = readers
        self.mem = mem
        self.loaded = False
        self.bank = 0
        self.taps = np.zeros((tracks, readers, EQ_TAPS), dtype=np.int64)
        self.target = np.zeros((tracks, mem), dtype=np.int64)
        self.slicer_table = self._table_index()

    def _table_index(self):
        # Symbols of the previous ISI_MEM decisions for every history code c
        codes = np.arange(1 << self.mem)
        bits = (codes[:, None] >> np.arange(self.mem)[None, :]) & 1
        return 2 * bits - 1

    def load(self, bank, settings):
        self.bank = bank
        self.loaded = True
        for t in range(self.tracks):
            taps = np.asarray(settings[t]["taps"], dtype=np.int64).reshape(self.readers, EQ_TAPS)
            target = np.asarray(settings[t]["target"], dtype=np.int64).reshape(self.mem)
            # Start the fractions at one half, so that the truncated taps in use round the accumulators
            self.taps[t] = (signed(taps, EQ_COEF_W) << ACC_FRACTION) + HALF
            self.target[t] = (signed(target, GPR_COEF_W) << ACC_FRACTION) + HALF

    def sector(self, y, erase, n_bits, bank, settings, words_seen=None):
        """Equalize one sector from its aligned words.

        y and erase are [words][READERS][4]. words_seen is the number of
        words received before an abort, or None for a complete sector.
        """
        if not self.loaded or bank != self.bank:
            self.load(bank, settings)
        tracks, readers, mem = self.tracks, self.readers, self.mem
        total_words = (n_bits + 16) // 4
        received = total_words if words_seen is None else words_seen
        launched = max(0, received - 2)

        # Lay out the positions from -13 so the FIR never indexes below the stream
        pad = LEAD + CENTRE + 1
        x = np.zeros((readers, pad - LEAD + 4 * total_words + CENTRE), dtype=np.int64)
        flat = np.asarray(y, dtype=np.int64)[:received].transpose(1, 0, 2).reshape(readers, -1)
        x[:, pad - LEAD:pad - LEAD + flat.shape[1]] = flat
        erased = track_erasures(erase, received, total_words, settings, tracks, readers)

        tap_shift = [int(settings[t]["tap_shift"]) for t in range(tracks)]
        target_shift = [int(settings[t]["target_shift"]) for t in range(tracks)]
        tap_freeze = np.array([bool(settings[t]["tap_freeze"]) for t in range(tracks)])
        target_freeze = np.array([bool(settings[t]["target_freeze"]) for t in range(tracks)])
        tap_shift = np.array(tap_shift, dtype=np.int64)[:, None, None]
        target_shift = np.array(target_shift, dtype=np.int64)[:, None]
        tap_scale = 1 << (UPDATE_SHIFT - tap_shift)
        target_scale = 1 << (UPDATE_SHIFT - target_shift)

        z_out = np.zeros((tracks, n_bits), dtype=np.int64)
        decisions = np.zeros((tracks, 4 * total_words), dtype=np.int64)
        err_energy = [0] * tracks
        sig_energy = [0] * tracks

        # Gather every position's FIR window once, tap k holding x[n + 4 - k]
        positions = 4 * total_words
        index = pad - LEAD + np.arange(positions)[:, None] + CENTRE - np.arange(EQ_TAPS)[None, :]
        windows = x[:, index].transpose(1, 0, 2)
        signs = np.where(windows >= 0, 1, -1)
        data = np.zeros(positions, dtype=bool)
        data[LEAD:LEAD + n_bits] = True
        mask = (data[None, :] & ~erased).tolist()

        # Accumulator states after each word, kept as long as the pipeline needs them
        tap_history = deque([self.taps.copy()], maxlen=TAP_DELAY)
        target_history = deque([self.target.copy()], maxlen=TARGET_DELAY)
        symbols = self.slicer_table
        history = [0] * tracks
        code_mask = (1 << mem) - 1

        for v in range(launched):
            taps = tap_history[0] >> ACC_FRACTION
            target = target_history[0] >> ACC_FRACTION
            isi_table = (target @ symbols.T).tolist()
            lanes = slice(4 * v, 4 * v + 4)
            acc = np.einsum("trk,lrk->tl", taps, windows[lanes])
            z_word = sat(rnd(acc, 8), EQ_W).tolist()

            # Slice the four positions in order
            errors = np.zeros((tracks, 4), dtype=np.int64)
            past = np.zeros((tracks, 4, mem), dtype=np.int64)
            for t in range(tracks):
                code = history[t]
                for lane in range(4):
                    z = z_word[t][lane]
                    isi = isi_table[t][code]
                    bit = 1 if z >= isi else 0
                    level = 32 * (2 * bit - 1) + isi
                    error = z - level
                    n = 4 * v + lane
                    decisions[t, n] = bit
                    if mask[t][n]:
                        errors[t, lane] = error
                        past[t, lane] = symbols[code]
                        err_energy[t] = min(err_energy[t] + error * error, ENERGY_MAX)
                        sig_energy[t] = min(sig_energy[t] + level * level, ENERGY_MAX)
                    code = ((code << 1) | bit) & code_mask
                history[t] = code
            first = 4 * v - LEAD
            inside = slice(max(first, 0), min(first + 4, n_bits))
            if inside.start < inside.stop:
                z_out[:, inside] = np.asarray(z_word)[:, inside.start - first:inside.stop - first]

            # Hold the update of a word whose decisions repeat the word before it
            word = decisions[:, 4 * v:4 * v + 4]
            before = decisions[:, 4 * v - 4:4 * v] if v else np.zeros_like(word)
            fresh = (word != before).any(axis=1)
            errors = errors * fresh[:, None]

            # Apply the word's exact updates unless frozen
            grad_taps = np.einsum("tl,lrk->trk", errors, signs[lanes])
            grad_target = np.einsum("tl,tli->ti", errors, past)
            new_taps = sat(self.taps - grad_taps * tap_scale, TAP_ACC_W)
            new_target = sat(self.target + grad_target * target_scale, TARGET_ACC_W)
            self.taps = np.where(tap_freeze[:, None, None], self.taps, new_taps)
            self.target = np.where(target_freeze[:, None], self.target, new_target)
            tap_history.append(self.taps)
            target_history.append(self.target)

        erase_out = erased[:, LEAD:LEAD + n_bits].copy()
        return dict(
            z=z_out,
            erase=erase_out,
            target=self.target >> ACC_FRACTION,
            err_energy=np.array(err_energy, dtype=np.int64),
            sig_energy=np.array(sig_energy, dtype=np.int64),
            erasures=erase_out.sum(axis=1),
            decisions=decisions[:, LEAD:LEAD + n_bits].copy(),
            launched=launched,
        )
