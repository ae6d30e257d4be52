"""Self-tests of the detection and message models"""

import itertools
import os
import sys

import numpy as np

if __package__ in (None, ""):
    sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    __package__ = "model"

from model import detect, float_detect, messages, selftest  # noqa: E402

CFG = dict(READERS=3, TRACKS=3, ISI_MEM=4, WINDOWS=8, LLR_W=6, MAX_SECTOR_BITS=36864)


def config(**fields):
    cfg = dict(CFG)
    cfg.update(fields)
    return cfg


def channel(bits, target):
    """Noiseless samples of a monic target in row-detector units."""
    a = 2 * bits - 1
    z = detect.TARGET_ONE * a.astype(np.int64)
    for i, g in enumerate(target, 1):
        z[..., i:] += g * a[..., :-i]
    return np.clip(z, -128, 127)


# Table and index rules
def test_soft_table_matches_listed_entries():
    listed = [0, 2, 4, 6, 7, 9, 10, 11, 12, 13, 14, 14, 14, 15, 15, 15, 15]
    assert detect.SOFT_TABLE[:17].tolist() == listed
    assert set(detect.SOFT_TABLE[17:].tolist()) == {16}


def test_soft_symbol_index():
    for llr_w, lam, expected in [(5, 3, 10), (5, 40, 16), (6, 5, 9), (6, -4, -7), (7, 3, 4), (7, -1, -2),
                                 (7, 127, 16)]:
        assert int(detect.soft_symbol(lam, llr_w)) == expected, (llr_w, lam)


# Segments and lane streams
def check_segments_cover_sector_once(windows, n):
    cfg = config(WINDOWS=windows)
    pos, void, part = detect.lane_positions(cfg, n)
    seg = detect.segment_size(cfg, n)
    covered = np.sort(pos[(part == 1) & ~void])
    assert covered.tolist() == list(range(n))
    assert pos.shape == (windows, 32 * (seg + 2))
    assert void[0, :32].all()
    assert void[-1, -32:].all()
    assert not void[1:, :32].any()


def test_segments_cover_sector_once():
    for windows, n in [(2, 64), (2, 2048), (7, 1184), (7, 2048), (8, 1600), (8, 36864)]:
        check_segments_cover_sector_once(windows, n)


def test_minimum_sector_length():
    assert detect.min_sector_bits(config(WINDOWS=8)) == 1600
    assert detect.min_sector_bits(config(WINDOWS=2)) == 64


# Row detector against a plain implementation of the same equations
def plain_row(cfg, z, erase, apriori, void, target, scale, init_state):
    mem = cfg["ISI_MEM"]
    llr_w = cfg["LLR_W"]
    states = 1 << mem
    entries = len(z)
    seg = entries // 32 - 2
    ch_max = (1 << (llr_w + 2)) - 1
    bm_max = ch_max + (1 << llr_w)
    g = [int(x) - 256 if x >= 128 else int(x) for x in target]

    def lam(j, p, b):
        if void[j]:
            return 0
        y = 32 * (2 * b - 1) + sum(g[i - 1] * (2 * ((p >> (i - 1)) & 1) - 1) for i in range(1, mem + 1))
        ch = 0 if erase[j] else min(((z[j] - y) ** 2 * scale + 2048) >> 12, ch_max)
        a = apriori[j]
        ap = (a if a > 0 else 0) if b == 0 else (-a if a < 0 else 0)
        return ch + ap

    fwd = [[0] * states]
    for j in range(entries):
        row = []
        for s in range(states):
            b = s & 1
            q0 = s >> 1
            q1 = q0 | (1 << (mem - 1))
            row.append(min(fwd[-1][q0] + lam(j, q0, b), fwd[-1][q1] + lam(j, q1, b)))
        if j == 31 and init_state is not None:
            row = [0 if s == init_state else mem * bm_max for s in range(states)]
        fwd.append(row)
    out = [0] * entries
    for k in range(0, seg + 1):
        w = [0] * states
        for j in range(32 * k + 63, 32 * k + 31, -1):
            w = [min(lam(j, p, b) + w[((p << 1) | b) % states] for b in (0, 1)) for p in range(states)]
        back = {32 * k + 31: w}
        for j in range(32 * k + 31, 32 * k, -1):
            back[j - 1] = [min(lam(j, p, b) + back[j][((p << 1) | b) % states] for b in (0, 1))
                           for p in range(states)]
        for j in range(32 * k, 32 * k + 32):
            if void[j]:
                continue
            best = [min(fwd[j][p] + lam(j, p, b) + back[j][((p << 1) | b) % states] for p in range(states))
                    for b in (0, 1)]
            value = best[0] - best[1] - apriori[j]
            limit = (1 << (llr_w - 1)) - 1
            out[j] = max(-limit, min(limit, value))
    return out


def test_row_matches_plain_implementation():
    for mem, llr_w in [(2, 5), (3, 6), (4, 7)]:
        check_row_matches_plain_implementation(mem, llr_w)


def check_row_matches_plain_implementation(mem, llr_w):
    cfg = config(TRACKS=1, ISI_MEM=mem, LLR_W=llr_w, WINDOWS=2)
    rng = np.random.default_rng(mem)
    n = 64
    pos, void, part = detect.lane_positions(cfg, n)
    entries = pos.shape[1]
    z = np.where(void, 0, rng.integers(-100, 100, size=pos.shape))[None]
    erase = (rng.random(pos.shape) < 0.05)[None] & ~void[None]
    limit = 1 << llr_w
    apriori = np.where(void, 0, rng.integers(-limit, limit, size=pos.shape))[None]
    target = np.array([[32, 16, 250, 3][:mem]]) & 0xFF
    scale = 40
    le_row, _, _ = detect.row_detect(cfg, z, erase, apriori, void, target, scale, 5 % (1 << mem))
    for w in range(2):
        plain = plain_row(cfg, z[0, w].tolist(), erase[0, w].tolist(), apriori[0, w].tolist(), void[w].tolist(),
                          target[0].tolist(), scale, (5 % (1 << mem)) if w == 0 else None)
        assert le_row[0, w].tolist() == plain, f"lane {w}"
    assert entries == 96


def test_row_decides_noiseless_sector():
    cfg = config(TRACKS=1)
    rng = np.random.default_rng(3)
    n = 1600
    bits = rng.integers(0, 2, size=(1, n))
    target = [32, 16, 0, 0]
    z = channel(bits, target)
    pos, void, part = detect.lane_positions(cfg, n)
    lanes_z = detect.gather(z, pos, void)
    zeros = np.zeros_like(lanes_z)
    le_row, _, _ = detect.row_detect(cfg, lanes_z, zeros.astype(bool), zeros, void, np.array([target]), 64, 0)
    decided = np.zeros(n, dtype=np.int64)
    mask = (part == 1) & ~void
    decided[pos[mask]] = (le_row[0][mask] > 0)
    assert (decided != bits[0]).sum() == 0


def test_path_metric_spread_within_modulo_bound():
    for mem, llr_w in [(2, 5), (4, 7)]:
        check_path_metric_spread(mem, llr_w)


def check_path_metric_spread(mem, llr_w):
    cfg = config(TRACKS=1, ISI_MEM=mem, LLR_W=llr_w, WINDOWS=4)
    rng = np.random.default_rng(7)
    n = 32 * 10
    pos, void, part = detect.lane_positions(cfg, n)
    z = np.where(void, 0, rng.choice([-128, 127], size=pos.shape))[None]
    limit = 1 << llr_w
    apriori = np.where(void, 0, rng.choice([-limit, limit - 1], size=pos.shape))[None]
    erase = np.zeros_like(z, dtype=bool)
    _, fwd, bwd = detect.row_detect(cfg, z, erase, apriori, void, np.array([[127, 129, 0, 5][:mem]]), 255, 0)
    bm_max = (1 << (llr_w + 2)) - 1 + (1 << llr_w)
    spread_fwd = (fwd - fwd[..., :1]).__abs__().max()
    assert spread_fwd <= (2 * mem - 1) * bm_max
    seg = detect.segment_size(cfg, n)
    backward = bwd[:, :, :32 * (seg + 1)]
    assert (backward - backward[..., :1]).__abs__().max() <= mem * bm_max


# Column stage against a plain evaluation of one entry
def test_column_matches_plain_evaluation():
    for mem, init_state in [(2, 2), (3, 5), (4, 0b1001)]:
        check_column_matches_plain_evaluation(mem, init_state)


def signed8(x):
    return int(x) - 256 if x >= 128 else int(x)


def mark_symbol(init_state, w, q):
    """Symbol of lane-0 entry q taken from the start state, or None outside the mark's last bits."""
    position = q - detect.HEAD
    if w != 0 or position >= 0:
        return None
    return 16 if (init_state >> (-position - 1)) & 1 else -16


def check_column_matches_plain_evaluation(mem, init_state):
    cfg = config(WINDOWS=2, ISI_MEM=mem)
    rng = np.random.default_rng(11 + mem)
    n = 64
    pos, void, part = detect.lane_positions(cfg, n)
    shape = (3,) + pos.shape
    z = np.where(void, 0, rng.integers(-120, 120, size=shape))
    erase = (rng.random(shape) < 0.1) & ~void
    le_row = np.where((part < 2) & ~void, rng.integers(-31, 32, size=shape), 0)
    l_out_prev = np.where(void, 0, rng.integers(-31, 32, size=shape))
    le_col_prev = np.where(void, 0, rng.integers(-31, 32, size=shape))
    le_dec = np.where(void, 0, rng.integers(-31, 32, size=shape))
    target = np.array([[32, 16, 5, 251], [30, 10, 250, 3], [33, 250, 7, 2]])[:, :mem]
    taps = rng.integers(-20, 20, size=(3, 2, 5)) & 0xFF
    scale = 100
    le_col, l_out, _ = detect.column_stage(cfg, z, erase, void, le_row, l_out_prev, le_col_prev, le_dec,
                                           target, taps, scale, init_state)

    def soft(t, w, q):
        if 32 - mem <= q < 32 and mark_symbol(init_state, w, q) is not None:
            return mark_symbol(init_state, w, q)
        if void[w, q]:
            return 0
        if part[w, q] < 2:
            lam = le_row[t, w, q] + le_col_prev[t, w, q] + le_dec[t, w, q]
        else:
            lam = l_out_prev[t, w, q] + le_dec[t, w, q]
        lam = max(-64, min(63, int(lam)))
        return int(detect.soft_symbol(lam, 6))

    # Check every lane-0 position whose history reaches into the mark, and a few others
    points = [(0, 32 + k) for k in range(mem)] + [(0, 50), (1, 33), (1, 63)]
    for w, p in points:
        y = []
        for t in range(3):
            f = 64 * int(z[t, w, p])
            f -= 4 * sum(signed8(target[t][k - 1]) * soft(t, w, p - k) for k in range(1, mem + 1))
            for n_index, other in ((0, t - 1), (1, t + 1)):
                if 0 <= other < 3:
                    f -= sum(signed8(taps[t][n_index][k]) * soft(other, w, p + k - 2) for k in (0, 1, 3, 4))
            y.append(max(-1024, min(1023, (f + 8) >> 4)))
        best = {}
        for h in itertools.product((0, 1), repeat=3):
            m = 0
            for t in range(3):
                yhat = 128 * (2 * h[t] - 1)
                for n_index, other in ((0, t - 1), (1, t + 1)):
                    if 0 <= other < 3:
                        yhat += signed8(taps[t][n_index][2]) * (2 * h[other] - 1)
                if not erase[t, w, p]:
                    m -= scale * (y[t] - yhat) ** 2
                a = max(-64, min(63, int(le_row[t, w, p] + le_dec[t, w, p])))
                m += (1 << 16) * h[t] * a
            best[h] = m
        for t in range(3):
            a = max(-64, min(63, int(le_row[t, w, p] + le_dec[t, w, p])))
            one = max(v for h, v in best.items() if h[t] == 1)
            zero = max(v for h, v in best.items() if h[t] == 0)
            want = max(-31, min(31, (one - zero - (1 << 16) * a + (1 << 15)) >> 16))
            assert le_col[t, w, p] == want, (mem, w, p, t)
            assert l_out[t, w, p] == max(-31, min(31, int(le_row[t, w, p]) + want)), (mem, w, p, t)


# Canceller against a plain evaluation at the first data bits
def test_canceller_takes_mark_bits():
    for mem, pattern in [(2, 0x069E), (4, 0x069D)]:
        check_canceller_takes_mark_bits(mem, pattern)


def check_canceller_takes_mark_bits(mem, pattern):
    cfg = config(WINDOWS=2, ISI_MEM=mem)
    rng = np.random.default_rng(21 + mem)
    n = 64
    init_state = pattern & ((1 << mem) - 1)
    z = rng.integers(-100, 100, size=(3, n))
    prev = dict(l_out=rng.integers(-31, 32, size=(3, n)), le_col=rng.integers(-31, 32, size=(3, n)),
                le_dec=rng.integers(-31, 32, size=(3, n)))
    target = np.array([[32, 16, 0, 0][:mem]] * 3)
    sector = dict(n=n, z=z, erase=np.zeros((3, n), dtype=bool), target=target, det=dict(llr_scale=64, otf_passes=2),
                  iti=[np.zeros((2, 5))] * 3, sync_pattern=pattern)
    taps = rng.integers(-40, 40, size=(3, 2, 5))
    fixed = detect.run_pass(cfg, sector, prev, first_pass=False, taps=taps)
    pos, void, _ = detect.lane_positions(cfg, n)

    # Evaluate the estimate with the table symbols and with the double-precision tanh symbols
    def soft(t, w, q, exact):
        if q < 0 or q >= void.shape[1]:
            return 0
        if 30 <= q < 32 and mark_symbol(init_state, w, q) is not None:
            return mark_symbol(init_state, w, q)
        if void[w, q]:
            return 0
        lam = int(prev["l_out"][t, pos[w, q]] + prev["le_dec"][t, pos[w, q]])
        if exact:
            return float(float_detect.soft_symbol(lam, 6))
        return int(detect.soft_symbol(max(-64, min(63, lam)), 6))

    def estimate(t, w, q, exact):
        total = 0
        for n_index, other in ((0, t - 1), (1, t + 1)):
            if 0 <= other < 3:
                total += sum(int(taps[t][n_index][k]) * soft(other, w, q + k - 2, exact) for k in range(5))
        return total

    residual = float_detect.run_pass(cfg, sector, prev, first_pass=False, taps=taps.astype(float))
    for w, q in [(0, 32), (0, 33), (0, 40), (1, 32)]:
        for t in range(3):
            want = max(-128, min(127, int(z[t, pos[w, q]]) - ((estimate(t, w, q, False) + 32) >> 6)))
            assert fixed["row_in"]["z"][t, w, q] == want, (mem, w, q, t)
            want = z[t, pos[w, q]] - estimate(t, w, q, True) / 64.0
            assert abs(residual["row_in"]["z"][t, w, q] - want) < 1e-9, (mem, w, q, t)


# Noise-free sectors that start on the mark's last bits
def clean_sector(cfg, pattern, target, rng, first_bits, n):
    tracks, mem = cfg["TRACKS"], cfg["ISI_MEM"]
    bits = rng.integers(0, 2, size=(tracks, n))
    bits[:, :len(first_bits)] = first_bits
    mark = np.array([(pattern >> (15 - i)) & 1 for i in range(16)])
    written = np.concatenate([np.tile(mark, (tracks, 1)), bits], axis=1)
    z = channel(written, target[:mem])[:, 16:]
    return bits, dict(n=n, z=z, erase=np.zeros((tracks, n), dtype=bool), target=np.array([target[:mem]] * tracks),
                      det=dict(llr_scale=8, otf_passes=1), iti=[np.zeros((2, 5))] * tracks, sync_pattern=pattern)


def test_clean_start_decides_first_bits():
    """Bit 0 of a noise-free PR(1,2,1) sector must be about as confident as a typical bit after it.

    Zero symbols before bit 0 leave it 24 LLR units short, which is 0 at LLR_W 5 and 15 at LLR_W 6. The
    margin of 2 covers the double-precision model, whose tanh symbols fall just short of 16.
    """
    rng = np.random.default_rng(17)
    for tracks, mem, llr_w, windows in itertools.product((2, 3), (2, 3, 4), (5, 6, 7), (2, 8)):
        cfg = config(TRACKS=tracks, ISI_MEM=mem, LLR_W=llr_w, WINDOWS=windows)
        n = max(detect.min_sector_bits(cfg), 256)
        bits, sector = clean_sector(cfg, 0x069C, [64, 32, 0, 0], rng, [1], n)
        for model in (detect, float_detect):
            l_out = model.detect_sector(cfg, sector)["l_out"]
            label = f"{model.__name__} TRACKS {tracks} ISI_MEM {mem} LLR_W {llr_w} WINDOWS {windows}"
            assert ((l_out[:, :-1] > 0) == bits[:, :-1]).all(), f"{label}: wrong decisions"
            typical = np.median(np.abs(l_out[:, 1:-1]))
            first = np.abs(l_out[:, 0])
            assert first.min() >= typical - 2, f"{label}: bit 0 LLRs {l_out[:, 0].tolist()}, typical {typical}"


def test_first_pass_subtracts_nothing():
    cfg = config()
    z = np.arange(24).reshape(3, 2, 4)
    void = np.zeros((2, 4), dtype=bool)
    taps = np.full((3, 2, 5), 20)
    out = detect.iti_cancel(cfg, z, void, np.full_like(z, 16), taps, first_pass=True)
    assert (out == z).all()


def test_early_stop_and_budget():
    cfg = config(TRACKS=1)
    rng = np.random.default_rng(5)
    n = 1600
    bits = rng.integers(0, 2, size=(1, n))
    z = channel(bits, [32, 16, 0, 0])
    sector = dict(n=n, z=z, erase=np.zeros_like(z, dtype=bool), target=np.array([[32, 16, 0, 0]]),
                  det=dict(llr_scale=64, otf_passes=5), iti=[np.zeros((2, 5))], sync_pattern=0x069D)
    result = detect.detect_sector(cfg, sector)
    assert result["passes"] == 2
    sector["det"]["otf_passes"] = 0
    assert detect.detect_sector(cfg, sector)["passes"] == 1


# Messages
def test_user_layout():
    message = messages.Message(tag=0xA5, round=3, cut=1, missing=1, count=1)
    word = message.user()
    assert word & 0xFF == 0xA5
    assert (word >> 8) & 7 == 3
    assert (word >> 11) & 1 == 1
    assert (word >> 15) & 1 == 1
    assert (word >> 16) & 0xFF == 1
    assert messages.unpack_fields(messages.USER_FIELDS, word)["tag"] == 0xA5


def test_beats_round_trip():
    for llr_w in (5, 6, 7):
        check_beats_round_trip(llr_w)


def check_beats_round_trip(llr_w):
    limit = (1 << (llr_w - 1)) - 1
    values = np.random.default_rng(llr_w).integers(-limit, limit + 1, size=64)
    beats = messages.pack_beats(values, llr_w)
    assert len(beats) == 8
    assert (beats[0] & ((1 << llr_w) - 1)) == (int(values[0]) & ((1 << llr_w) - 1))
    assert messages.unpack_beats(beats, llr_w).tolist() == values.tolist()


def test_merge_accounts_every_tag_once():
    sectors = [dict(tag=0, kind="ok", missing=[False], l_out=np.zeros((1, 64)))]
    sectors += [dict(tag=t, kind="sync_fail" if t % 2 else "abort", missing=[False]) for t in range(1, 9)]
    sectors += [dict(tag=9, kind="ok", missing=[True], l_out=np.zeros((1, 64)))]
    per_track = messages.sector_messages(dict(TRACKS=1, LLR_W=6), sectors)[0]
    merged = messages.merge_one_beat(per_track, {5: 4})
    assert merged[5].count == 4
    assert merged[5].aborted == 1 and merged[5].sync_fail == 1
    assert merged[-1].missing == 1
    assert messages.check_accounting(merged) == list(range(10))
    try:
        messages.merge_one_beat(per_track, {8: 3})
    except ValueError:
        pass
    else:
        raise AssertionError("a merge past the one-beat run was accepted")


if __name__ == "__main__":
    sys.exit(1 if selftest.run_all(dict(globals()), "test_detect") else 0)
