"""Detection path model from the sector buffer to the working plane"""

import math

import numpy as np

from . import rnd, sat, satl

SUB_BLOCK = 32
HEAD = 32
EQ_W = 8
APRI_W_EXTRA = 1
GPR_COEF_W = 8
ITI_COEF_W = 8
ITI_TAPS = 5
ITI_ERR_W = 10
ITI_SHIFT_BASE = 8
TARGET_ONE = 32
CH_SHIFT = 12
COL_SHIFT = 16
Y_W = 11
SOFT_ONE = 16
SOFT_INDEX_MAX = 63

SOFT_TABLE = np.array([math.floor(SOFT_ONE * math.tanh(i / 8) + 0.5) for i in range(SOFT_INDEX_MAX + 1)],
                      dtype=np.int64)


def apri_w(cfg):
    return cfg["LLR_W"] + APRI_W_EXTRA


def segment_size(cfg, n):
    """Segment length S in sub-blocks."""
    if n % SUB_BLOCK:
        raise ValueError(f"sector length {n} is not a multiple of {SUB_BLOCK}")
    return -(-(n // SUB_BLOCK) // cfg["WINDOWS"])


def min_sector_bits(cfg):
    return SUB_BLOCK * ((cfg["WINDOWS"] - 1) ** 2 + 1)


def lane_positions(cfg, n):
    """Sector position and void flag of every lane stream entry, shape [WINDOWS][32 (S + 2)]."""
    windows = cfg["WINDOWS"]
    seg = segment_size(cfg, n)
    entries = SUB_BLOCK * (seg + 2)
    lane = np.arange(windows)[:, None]
    entry = np.arange(entries)[None, :]
    pos = SUB_BLOCK * seg * lane + entry - HEAD
    part = np.where(entry < HEAD, 0, np.where(entry < HEAD + SUB_BLOCK * seg, 1, 2))
    part = np.broadcast_to(part, pos.shape)
    void = (pos < 0) | (pos >= n) | ((lane == windows - 1) & (part == 2))
    if np.any((pos >= n) & (part == 2) & (lane < windows - 1)):
        raise ValueError("a tail entry of an inner lane lies past the sector")
    return pos, void, part


def gather(plane, pos, void):
    """Read a per-position plane [TRACKS][N] into lane streams [TRACKS][WINDOWS][E], zero where void."""
    index = np.where(void, 0, pos)
    values = plane[:, index]
    return np.where(void[None], 0, values)


def soft_symbol(lam, llr_w):
    """Soft symbol in 1/16 of a symbol from an LLR of APRI_W bits."""
    lam = np.asarray(lam, dtype=np.int64)
    mag = np.abs(lam)
    if llr_w == 5:
        index = 2 * mag
    elif llr_w == 6:
        index = mag
    elif llr_w == 7:
        index = rnd(mag, 1)
    else:
        raise ValueError(f"LLR_W {llr_w} out of range")
    value = SOFT_TABLE[np.minimum(index, SOFT_INDEX_MAX)]
    return np.where(lam < 0, -value, value)


def start_symbols(init_state, count):
    """Full-strength symbols of the mark bits at lane-0 positions -count to -1, bit 0 of init_state at -1."""
    bits = [(int(init_state) >> (count - 1 - j)) & 1 for j in range(count)]
    return np.array([SOFT_ONE if bit else -SOFT_ONE for bit in bits], dtype=np.int64)


def signed_coef(value, width):
    value = np.asarray(value, dtype=np.int64) & ((1 << width) - 1)
    return np.where(value >= (1 << (width - 1)), value - (1 << width), value)


def neighbours(cfg, track):
    """Neighbour index 0 is track t - 1 and index 1 is track t + 1."""
    result = []
    for n, other in enumerate((track - 1, track + 1)):
        if 0 <= other < cfg["TRACKS"]:
            result.append((n, other))
    return result


def iti_residual(cfg, z, soft_prev, taps):
    """Unsaturated residual r = z - est per lane stream, shape [TRACKS][WINDOWS][E]."""
    entries = z.shape[2]
    padded = np.pad(soft_prev, ((0, 0), (0, 0), (2, 2)))
    residual = np.empty_like(z)
    for t in range(cfg["TRACKS"]):
        total = np.zeros(z.shape[1:], dtype=np.int64)
        for n, other in neighbours(cfg, t):
            for k in range(ITI_TAPS):
                coef = int(signed_coef(taps[t][n][k], ITI_COEF_W))
                total += coef * padded[other, :, k:k + entries]
        residual[t] = z[t] - rnd(total, 6)
    return residual


def iti_cancel(cfg, z, void, soft_prev, taps, first_pass):
    """Canceller output z' per lane stream, shape [TRACKS][WINDOWS][E]."""
    if first_pass or cfg["TRACKS"] == 1:
        return z.copy()
    out = sat(iti_residual(cfg, z, soft_prev, taps), EQ_W)
    return np.where(void[None], 0, out)


def iti_adapt(cfg, z, erase, void, part, soft_prev, l_out_prev, taps, target, setting, first_pass):
    """Taps c' after a pass, shape [TRACKS][2][5], from the LMS sums over the segment entries."""
    taps = signed_coef(np.asarray(taps, dtype=np.int64), ITI_COEF_W)
    if first_pass or cfg["TRACKS"] == 1:
        return taps.copy()
    mem = cfg["ISI_MEM"]
    entries = z.shape[2]
    residual = iti_residual(cfg, z, soft_prev, taps)
    decision = np.where(l_out_prev > 0, 1, -1)
    g = signed_coef(np.asarray(target, dtype=np.int64), GPR_COEF_W)

    # Entries that take part
    history_ok = np.ones(void.shape, dtype=bool)
    for k in range(1, mem + 1):
        history_ok[:, k:] &= ~void[:, :-k]
        history_ok[:, :k] = False
    base_use = (part == 1) & ~void & history_ok

    padded = np.pad(soft_prev, ((0, 0), (0, 0), (2, 2)))
    updated = taps.copy()
    for t in range(cfg["TRACKS"]):
        if int(setting[t]["freeze"]):
            continue

        # Error against the previous-pass decisions
        ref = TARGET_ONE * decision[t]
        for k in range(1, mem + 1):
            shifted = np.zeros_like(decision[t])
            shifted[:, k:] = decision[t][:, :-k]
            ref = ref + int(g[t, k - 1]) * shifted
        use = base_use & ~erase[t]
        error = np.where(use, sat(residual[t] - ref, ITI_ERR_W), 0)

        # Accumulate and step
        shift = ITI_SHIFT_BASE + int(setting[t]["shift"])
        for n, other in neighbours(cfg, t):
            for k in range(ITI_TAPS):
                total = int((error * padded[other, :, k:k + entries]).sum())
                updated[t, n, k] = sat(int(taps[t, n, k]) + rnd(total, shift), ITI_COEF_W)
    return updated


def branch_table(cfg, target):
    """Ideal sample y(p, b) for every state p and bit b, per track: [TRACKS][STATES][2]."""
    mem = cfg["ISI_MEM"]
    states = 1 << mem
    g = signed_coef(np.asarray(target, dtype=np.int64), GPR_COEF_W)
    p = np.arange(states)[:, None]
    b = np.arange(2)[None, :]
    y = TARGET_ONE * (2 * b - 1) + np.zeros((states, 1), dtype=np.int64)
    y = np.broadcast_to(y, (g.shape[0], states, 2)).copy()
    for i in range(1, mem + 1):
        a_i = 2 * ((p >> (i - 1)) & 1) - 1
        y += g[:, i - 1][:, None, None] * a_i[None]
    return y


def branch_metrics(cfg, z, erase, apriori, void, target, llr_scale):
    """Branch metrics lambda [TRACKS][WINDOWS][E][STATES][2]."""
    llr_w = cfg["LLR_W"]
    ch_max = (1 << (llr_w + 2)) - 1
    y = branch_table(cfg, target)
    d = z[..., None, None] - y[:, None, None]
    ch = np.minimum((d * d * llr_scale + (1 << (CH_SHIFT - 1))) >> CH_SHIFT, ch_max)
    ch = np.where(erase[..., None, None], 0, ch)
    ap0 = np.where(apriori > 0, apriori, 0)
    ap1 = np.where(apriori < 0, -apriori, 0)
    ap = np.stack([ap0, ap1], axis=-1)[..., None, :]
    metric = ch + ap
    return np.where(void[None, :, :, None, None], 0, metric)


def row_detect(cfg, z, erase, apriori, void, target, llr_scale, init_state):
    """Max-log-MAP over every lane stream, returns Le_row [TRACKS][WINDOWS][E] (zero in the tails)."""
    mem = cfg["ISI_MEM"]
    llr_w = cfg["LLR_W"]
    states = 1 << mem
    tracks, windows, entries = z.shape
    seg = entries // SUB_BLOCK - 2
    bm_max = (1 << (llr_w + 2)) - 1 + (1 << llr_w)
    penalty = mem * bm_max
    lam = branch_metrics(cfg, z, erase, apriori, void, target, llr_scale)

    # Predecessors of each state
    s = np.arange(states)
    bit = s & 1
    pred = np.stack([(s >> 1), (s >> 1) | (1 << (mem - 1))], axis=1)
    nxt = np.stack([((s << 1) | 0) % states, ((s << 1) | 1) % states], axis=1)

    # Forward recursion over the whole stream
    fwd = np.zeros((tracks, windows, entries, states), dtype=np.int64)
    a_prev = np.zeros((tracks, windows, states), dtype=np.int64)
    for j in range(entries):
        step = lam[:, :, j]
        cand0 = a_prev[:, :, pred[:, 0]] + step[:, :, pred[:, 0], bit]
        cand1 = a_prev[:, :, pred[:, 1]] + step[:, :, pred[:, 1], bit]
        a_prev = np.minimum(cand0, cand1)
        if j == HEAD - 1:
            start = np.full(states, penalty, dtype=np.int64)
            start[init_state] = 0
            a_prev[:, 0] = start
        fwd[:, :, j] = a_prev

    # Warm-up and backward recursions for the head and every segment sub-block at once
    bwd = np.zeros((tracks, windows, entries, states), dtype=np.int64)
    blocks = np.arange(0, seg + 1)
    w_metric = np.zeros((tracks, windows, seg + 1, states), dtype=np.int64)
    for i in range(2 * SUB_BLOCK):
        j = SUB_BLOCK * blocks + 2 * SUB_BLOCK - 1 - i
        if i >= SUB_BLOCK:
            bwd[:, :, j] = w_metric
        step = lam[:, :, j]
        cand0 = step[..., 0] + w_metric[..., nxt[:, 0]]
        cand1 = step[..., 1] + w_metric[..., nxt[:, 1]]
        w_metric = np.minimum(cand0, cand1)

    # Combine in state form
    total = fwd + bwd
    zero_min = total[..., bit == 0].min(axis=-1)
    one_min = total[..., bit == 1].min(axis=-1)
    le_row = satl(zero_min - one_min - apriori, llr_w)
    given = np.zeros(entries, dtype=bool)
    given[:HEAD + SUB_BLOCK * seg] = True
    keep = given[None, None, :] & ~void[None]
    return np.where(keep, le_row, 0), fwd, bwd


def column_stage(cfg, z, erase, void, le_row, l_out_prev, le_col_prev, le_dec, target, taps, llr_scale,
                 init_state):
    """Column trellis over the tracks, returns Le_col, L_out and changed flags per lane stream."""
    tracks, windows, entries = z.shape
    llr_w = cfg["LLR_W"]
    aw = apri_w(cfg)
    mem = cfg["ISI_MEM"]
    seg = entries // SUB_BLOCK - 2
    in_segment = np.zeros(entries, dtype=bool)
    in_segment[HEAD:HEAD + SUB_BLOCK * seg] = True
    work = in_segment[None, None, :] & ~void[None]

    if tracks == 1:
        le_col = np.zeros_like(le_row)
        l_out = np.where(work, le_row, 0)
        changed = work & ((l_out > 0) != (l_out_prev > 0))
        return le_col, l_out, changed

    # Soft symbols of the current pass up to the segment end and of the previous pass in the tail
    current = np.zeros(entries, dtype=bool)
    current[:HEAD + SUB_BLOCK * seg] = True
    lam_in = sat(le_row + le_col_prev + le_dec, aw)
    lam_out = sat(l_out_prev + le_dec, aw)
    lam = np.where(current[None, None, :], lam_in, lam_out)
    soft = np.where(void[None], 0, soft_symbol(lam, llr_w))

    # Take the mark's last bits in the lane-0 head as known symbols
    soft[:, 0, HEAD - mem:HEAD] = start_symbols(init_state, mem)

    # Observation per track
    g = signed_coef(np.asarray(target, dtype=np.int64), GPR_COEF_W)
    c = signed_coef(np.asarray(taps, dtype=np.int64), ITI_COEF_W)
    padded = np.pad(soft, ((0, 0), (0, 0), (4, 2)))
    base = 4
    obs = np.zeros((tracks, windows, entries), dtype=np.int64)
    for t in range(tracks):
        f = 64 * z[t]
        for k in range(1, mem + 1):
            f = f - 4 * int(g[t, k - 1]) * padded[t, :, base - k:base - k + entries]
        for n, other in neighbours(cfg, t):
            for k in (0, 1, 3, 4):
                off = k - 2
                f = f - int(c[t, n, k]) * padded[other, :, base + off:base + off + entries]
        obs[t] = sat(rnd(f, 4), Y_W)

    # Path metrics for every hypothesis
    paths = 1 << tracks
    apri = sat(le_row + le_dec, aw)
    metric = np.zeros((paths, windows, entries), dtype=np.int64)
    for h in range(paths):
        bits = [(h >> t) & 1 for t in range(tracks)]
        for t in range(tracks):
            yhat = 4 * TARGET_ONE * (2 * bits[t] - 1)
            for n, other in neighbours(cfg, t):
                yhat += int(c[t, n, 2]) * (2 * bits[other] - 1)
            dist = obs[t] - yhat
            metric[h] -= np.where(erase[t], 0, llr_scale * dist * dist)
            metric[h] += (1 << COL_SHIFT) * bits[t] * apri[t]

    # Column extrinsic and detector output
    le_col = np.zeros_like(le_row)
    for t in range(tracks):
        one = [h for h in range(paths) if (h >> t) & 1]
        zero = [h for h in range(paths) if not (h >> t) & 1]
        lam_t = metric[one].max(axis=0) - metric[zero].max(axis=0)
        le_col[t] = satl(rnd(lam_t - (1 << COL_SHIFT) * apri[t], COL_SHIFT), llr_w)
    l_out = satl(le_row + le_col, llr_w)
    le_col = np.where(work, le_col, 0)
    l_out = np.where(work, l_out, 0)
    changed = work & ((l_out > 0) != (l_out_prev > 0))
    return le_col, l_out, changed


def run_pass(cfg, sector, prev, first_pass, taps):
    """One row-column pass over a whole sector with pass taps c. prev holds the working and decoder planes."""
    n = sector["n"]
    llr_w = cfg["LLR_W"]
    aw = apri_w(cfg)
    pos, void, part = lane_positions(cfg, n)
    z = gather(np.asarray(sector["z"], dtype=np.int64), pos, void)
    erase = gather(np.asarray(sector["erase"], dtype=np.int64), pos, void).astype(bool)
    if first_pass:
        zeros = np.zeros_like(z)
        l_out_prev, le_col_prev, le_dec = zeros, zeros, zeros
    else:
        l_out_prev = gather(prev["l_out"], pos, void)
        le_col_prev = gather(prev["le_col"], pos, void)
        le_dec = gather(prev["le_dec"], pos, void)

    # Canceller, with the mark's last two bits as the neighbours' symbols before data bit 0
    mem = cfg["ISI_MEM"]
    init_state = int(sector["sync_pattern"]) & ((1 << mem) - 1)
    soft_prev = np.where(void[None], 0, soft_symbol(sat(l_out_prev + le_dec, aw), llr_w))
    soft_prev[:, 0, HEAD - 2:HEAD] = start_symbols(init_state, 2)
    z_cancel = iti_cancel(cfg, z, void, soft_prev, taps, first_pass)
    apriori = np.where(void[None], 0, sat(le_col_prev + le_dec, aw))

    # Row lanes
    llr_scale = int(sector["det"]["llr_scale"])
    le_row, _, _ = row_detect(cfg, z_cancel, erase, apriori, void, sector["target"], llr_scale, init_state)

    # Column stage
    le_col, l_out, changed = column_stage(cfg, z, erase, void, le_row, l_out_prev, le_col_prev, le_dec,
                                          sector["target"], taps, llr_scale, init_state)

    # Scatter the segment entries back to positions
    seg_mask = (part == 1) & ~void
    result = {}
    for name, lanes in (("le_row", le_row), ("le_col", le_col), ("l_out", l_out)):
        plane = np.zeros((cfg["TRACKS"], n), dtype=np.int64)
        plane[:, pos[seg_mask]] = lanes[:, seg_mask]
        result[name] = plane
    result["le_row_lanes"] = np.where((part < 2) & ~void, le_row, 0)
    result["row_given"] = (part < 2) & ~void
    result["le_dec"] = prev["le_dec"] if prev is not None else np.zeros((cfg["TRACKS"], n), dtype=np.int64)
    result["changed"] = bool(changed.any())
    result["changed_count"] = int(changed.sum())
    result["row_in"] = dict(z=z_cancel, erase=erase, apriori=apriori, void=void)
    result["taps"] = np.asarray(taps, dtype=np.int64)
    result["taps_next"] = iti_adapt(cfg, z, erase, void, part, soft_prev, l_out_prev, taps, sector["target"],
                                    iti_settings(cfg, sector), first_pass)
    return result


def round_budget(det):
    """Round-0 budget, with 0 taken as 1 and values above 8 as 8."""
    return min(max(int(det["otf_passes"]), 1), 8)


def iti_settings(cfg, sector):
    """Canceller settings per track. A sector given bare taps loads them and never adapts."""
    if "iti_set" in sector:
        return sector["iti_set"]
    return [dict(taps=taps, load=1, shift=0, freeze=1) for taps in sector["iti"]][:cfg["TRACKS"]]


def first_pass_taps(cfg, sector, running):
    """Pass taps of a first pass: the sector's own taps where load is set, else the running taps."""
    taps = np.zeros((cfg["TRACKS"], 2, ITI_TAPS), dtype=np.int64)
    for t, setting in enumerate(iti_settings(cfg, sector)):
        source = setting["taps"] if int(setting["load"]) else running[t]
        taps[t] = signed_coef(np.asarray(source, dtype=np.int64).reshape(2, ITI_TAPS), ITI_COEF_W)
    return taps


def detect_sector(cfg, sector, le_dec=None, running=None):
    """Round 0 of one sector with early stop. Returns the final planes, the pass records and the running taps.

    running holds the canceller's running taps per track before the sector and is zero after reset.
    Passes after the first resume from the taps that the sector's previous pass wrote back.
    """
    n = sector["n"]
    if running is None:
        running = np.zeros((cfg["TRACKS"], 2, ITI_TAPS), dtype=np.int64)
    budget = round_budget(sector["det"])
    prev = dict(l_out=np.zeros((cfg["TRACKS"], n), dtype=np.int64),
                le_col=np.zeros((cfg["TRACKS"], n), dtype=np.int64),
                le_dec=np.zeros((cfg["TRACKS"], n), dtype=np.int64) if le_dec is None else le_dec)
    passes = []
    taps = first_pass_taps(cfg, sector, running)
    for index in range(budget):
        result = run_pass(cfg, sector, prev, first_pass=(index == 0), taps=taps)
        taps = result["taps_next"]
        passes.append(result)
        prev = result
        if index >= 1 and not result["changed"]:
            break
    return dict(l_out=prev["l_out"], le_col=prev["le_col"], passes=len(passes), trace=passes, running=taps)


def retry_budget(det, used):
    """Budget of the next retry round after used passes, 0 when the retry budget is spent."""
    total = min(int(det["retry_passes"]), 8)
    size = int(det["retry_round"]) or 1
    return max(0, min(size, total - used))


def retry_round(cfg, sector, last, le_dec, taps, budget):
    """One retry round from the planes of the sector's last pass, with the decoder plane as a-priori.

    taps are the taps that the sector's last pass wrote back, which the slot holds for its next pass.
    The round stops early like round 0, from its own second pass on.
    """
    prev = dict(l_out=last["l_out"], le_col=last["le_col"], le_dec=np.asarray(le_dec, dtype=np.int64))
    passes = []
    for index in range(budget):
        result = run_pass(cfg, sector, prev, first_pass=False, taps=taps)
        taps = result["taps_next"]
        passes.append(result)
        prev = result
        if index >= 1 and not result["changed"]:
            break
    return dict(l_out=prev["l_out"], le_col=prev["le_col"], passes=len(passes), trace=passes, running=taps)

