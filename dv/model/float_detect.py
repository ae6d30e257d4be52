"""Double-precision detection path model"""

import numpy as np

from .detect import (COL_SHIFT, CH_SHIFT, HEAD, ITI_SHIFT_BASE, ITI_TAPS, SOFT_ONE, SUB_BLOCK, TARGET_ONE,
                     first_pass_taps, gather, iti_settings, lane_positions, neighbours, round_budget,
                     start_symbols)

# LLR units per soft-table index step, for each LLR_W
SOFT_STEP = {5: 2.0, 6: 1.0, 7: 0.5}


def soft_symbol(lam, llr_w):
    """Soft symbol in 1/16 of a symbol, the tanh that the fixed-point table samples."""
    return SOFT_ONE * np.tanh(SOFT_STEP[llr_w] * np.asarray(lam, dtype=float) / 8.0)


def iti_residual(cfg, z, soft_prev, taps):
    entries = z.shape[2]
    padded = np.pad(soft_prev, ((0, 0), (0, 0), (2, 2)))
    residual = np.empty_like(z)
    for t in range(cfg["TRACKS"]):
        total = np.zeros(z.shape[1:])
        for n, other in neighbours(cfg, t):
            for k in range(ITI_TAPS):
                total += taps[t][n][k] * padded[other, :, k:k + entries]
        residual[t] = z[t] - total / 64.0
    return residual


def iti_cancel(cfg, z, void, soft_prev, taps, first_pass):
    if first_pass or cfg["TRACKS"] == 1:
        return z.copy()
    return np.where(void[None], 0.0, iti_residual(cfg, z, soft_prev, taps))


def iti_adapt(cfg, z, erase, void, part, soft_prev, l_out_prev, taps, target, setting, first_pass):
    taps = np.asarray(taps, dtype=float)
    if first_pass or cfg["TRACKS"] == 1:
        return taps.copy()
    mem = cfg["ISI_MEM"]
    entries = z.shape[2]
    residual = iti_residual(cfg, z, soft_prev, taps)
    decision = np.where(l_out_prev > 0, 1.0, -1.0)
    g = np.asarray(target, dtype=float)

    # Pick the entries that take part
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

        # Form the error against the previous-pass decisions
        ref = TARGET_ONE * decision[t]
        for k in range(1, mem + 1):
            shifted = np.zeros_like(decision[t])
            shifted[:, k:] = decision[t][:, :-k]
            ref = ref + g[t, k - 1] * shifted
        use = base_use & ~erase[t]
        error = np.where(use, residual[t] - ref, 0.0)

        # Accumulate and step
        step = 2.0 ** -(ITI_SHIFT_BASE + int(setting[t]["shift"]))
        for n, other in neighbours(cfg, t):
            for k in range(ITI_TAPS):
                updated[t, n, k] = taps[t, n, k] + step * float((error * padded[other, :, k:k + entries]).sum())
    return updated


def branch_table(cfg, target):
    mem = cfg["ISI_MEM"]
    states = 1 << mem
    g = np.asarray(target, dtype=float)
    p = np.arange(states)[:, None]
    b = np.arange(2)[None, :]
    y = np.broadcast_to(TARGET_ONE * (2.0 * b - 1) + np.zeros((states, 1)), (g.shape[0], states, 2)).copy()
    for i in range(1, mem + 1):
        a_i = 2 * ((p >> (i - 1)) & 1) - 1
        y += g[:, i - 1][:, None, None] * a_i[None]
    return y


def branch_metrics(cfg, z, erase, apriori, void, target, llr_scale):
    y = branch_table(cfg, target)
    d = z[..., None, None] - y[:, None, None]
    ch = d * d * llr_scale / float(1 << CH_SHIFT)
    ch = np.where(erase[..., None, None], 0.0, ch)
    ap0 = np.where(apriori > 0, apriori, 0.0)
    ap1 = np.where(apriori < 0, -apriori, 0.0)
    ap = np.stack([ap0, ap1], axis=-1)[..., None, :]
    return np.where(void[None, :, :, None, None], 0.0, ch + ap)


def row_detect(cfg, z, erase, apriori, void, target, llr_scale, init_state):
    """Max-log-MAP with the fixed-point model's windows, warm-ups and start penalty, in floating point."""
    mem = cfg["ISI_MEM"]
    llr_w = cfg["LLR_W"]
    states = 1 << mem
    tracks, windows, entries = z.shape
    seg = entries // SUB_BLOCK - 2
    penalty = float(mem * ((1 << (llr_w + 2)) - 1 + (1 << llr_w)))
    lam = branch_metrics(cfg, z, erase, apriori, void, target, llr_scale)

    s = np.arange(states)
    bit = s & 1
    pred = np.stack([(s >> 1), (s >> 1) | (1 << (mem - 1))], axis=1)
    nxt = np.stack([((s << 1) | 0) % states, ((s << 1) | 1) % states], axis=1)

    # Run the forward recursion over the whole stream
    fwd = np.zeros((tracks, windows, entries, states))
    a_prev = np.zeros((tracks, windows, states))
    for j in range(entries):
        step = lam[:, :, j]
        a_prev = np.minimum(a_prev[:, :, pred[:, 0]] + step[:, :, pred[:, 0], bit],
                            a_prev[:, :, pred[:, 1]] + step[:, :, pred[:, 1], bit])
        if j == HEAD - 1:
            start = np.full(states, penalty)
            start[init_state] = 0.0
            a_prev[:, 0] = start
        a_prev -= a_prev.min(axis=-1, keepdims=True)
        fwd[:, :, j] = a_prev

    # Run the warm-up and backward recursions of the head and every segment sub-block
    bwd = np.zeros((tracks, windows, entries, states))
    blocks = np.arange(0, seg + 1)
    w_metric = np.zeros((tracks, windows, seg + 1, states))
    for i in range(2 * SUB_BLOCK):
        j = SUB_BLOCK * blocks + 2 * SUB_BLOCK - 1 - i
        if i >= SUB_BLOCK:
            bwd[:, :, j] = w_metric
        step = lam[:, :, j]
        w_metric = np.minimum(step[..., 0] + w_metric[..., nxt[:, 0]], step[..., 1] + w_metric[..., nxt[:, 1]])
        w_metric -= w_metric.min(axis=-1, keepdims=True)

    total = fwd + bwd
    le_row = total[..., bit == 0].min(axis=-1) - total[..., bit == 1].min(axis=-1) - apriori
    given = np.zeros(entries, dtype=bool)
    given[:HEAD + SUB_BLOCK * seg] = True
    keep = given[None, None, :] & ~void[None]
    return np.where(keep, le_row, 0.0)


def column_stage(cfg, z, erase, void, le_row, l_out_prev, le_col_prev, le_dec, target, taps, llr_scale,
                 init_state):
    tracks, windows, entries = z.shape
    llr_w = cfg["LLR_W"]
    mem = cfg["ISI_MEM"]
    seg = entries // SUB_BLOCK - 2
    in_segment = np.zeros(entries, dtype=bool)
    in_segment[HEAD:HEAD + SUB_BLOCK * seg] = True
    work = in_segment[None, None, :] & ~void[None]

    if tracks == 1:
        l_out = np.where(work, le_row, 0.0)
        return np.zeros_like(le_row), l_out, work & ((l_out > 0) != (l_out_prev > 0))

    # Take soft symbols of the current pass up to the segment end and of the previous pass in the tail
    current = np.zeros(entries, dtype=bool)
    current[:HEAD + SUB_BLOCK * seg] = True
    lam = np.where(current[None, None, :], le_row + le_col_prev + le_dec, l_out_prev + le_dec)
    soft = np.where(void[None], 0.0, soft_symbol(lam, llr_w))
    soft[:, 0, HEAD - mem:HEAD] = start_symbols(init_state, mem)

    # Form the observation of each track
    g = np.asarray(target, dtype=float)
    c = np.asarray(taps, dtype=float)
    padded = np.pad(soft, ((0, 0), (0, 0), (4, 2)))
    base = 4
    obs = np.zeros((tracks, windows, entries))
    for t in range(tracks):
        f = 64.0 * z[t]
        for k in range(1, mem + 1):
            f = f - 4.0 * g[t, k - 1] * padded[t, :, base - k:base - k + entries]
        for n, other in neighbours(cfg, t):
            for k in (0, 1, 3, 4):
                off = k - 2
                f = f - c[t, n, k] * padded[other, :, base + off:base + off + entries]
        obs[t] = f / 16.0

    # Score every hypothesis in LLR units
    paths = 1 << tracks
    apri = le_row + le_dec
    unit = float(1 << COL_SHIFT)
    metric = np.zeros((paths, windows, entries))
    for h in range(paths):
        bits = [(h >> t) & 1 for t in range(tracks)]
        for t in range(tracks):
            yhat = 4.0 * TARGET_ONE * (2 * bits[t] - 1)
            for n, other in neighbours(cfg, t):
                yhat += c[t, n, 2] * (2 * bits[other] - 1)
            dist = obs[t] - yhat
            metric[h] -= np.where(erase[t], 0.0, llr_scale * dist * dist / unit)
            metric[h] += bits[t] * apri[t]

    le_col = np.zeros_like(le_row)
    for t in range(tracks):
        one = [h for h in range(paths) if (h >> t) & 1]
        zero = [h for h in range(paths) if not (h >> t) & 1]
        le_col[t] = metric[one].max(axis=0) - metric[zero].max(axis=0) - apri[t]
    l_out = le_row + le_col
    le_col = np.where(work, le_col, 0.0)
    l_out = np.where(work, l_out, 0.0)
    return le_col, l_out, work & ((l_out > 0) != (l_out_prev > 0))


def run_pass(cfg, sector, prev, first_pass, taps):
    n = sector["n"]
    llr_w = cfg["LLR_W"]
    pos, void, part = lane_positions(cfg, n)
    z = gather(np.asarray(sector["z"], dtype=float), pos, void)
    erase = gather(np.asarray(sector["erase"], dtype=np.int64), pos, void).astype(bool)
    if first_pass:
        zeros = np.zeros_like(z)
        l_out_prev, le_col_prev, le_dec = zeros, zeros, zeros
    else:
        l_out_prev = gather(prev["l_out"], pos, void)
        le_col_prev = gather(prev["le_col"], pos, void)
        le_dec = gather(prev["le_dec"], pos, void)

    # Run the canceller and the row lanes from the mark's last bits
    init_state = int(sector["sync_pattern"]) & ((1 << cfg["ISI_MEM"]) - 1)
    soft_prev = np.where(void[None], 0.0, soft_symbol(l_out_prev + le_dec, llr_w))
    soft_prev[:, 0, HEAD - 2:HEAD] = start_symbols(init_state, 2)
    z_cancel = iti_cancel(cfg, z, void, soft_prev, taps, first_pass)
    apriori = np.where(void[None], 0.0, le_col_prev + le_dec)
    llr_scale = int(sector["det"]["llr_scale"])
    le_row = row_detect(cfg, z_cancel, erase, apriori, void, sector["target"], llr_scale, init_state)

    # Run the column stage
    le_col, l_out, changed = column_stage(cfg, z, erase, void, le_row, l_out_prev, le_col_prev, le_dec,
                                          sector["target"], taps, llr_scale, init_state)

    # Scatter the segment entries back to positions
    seg_mask = (part == 1) & ~void
    result = {}
    for name, lanes in (("le_row", le_row), ("le_col", le_col), ("l_out", l_out)):
        plane = np.zeros((cfg["TRACKS"], n))
        plane[:, pos[seg_mask]] = lanes[:, seg_mask]
        result[name] = plane
    result["le_dec"] = prev["le_dec"] if prev is not None else np.zeros((cfg["TRACKS"], n))
    result["changed"] = bool(changed.any())
    result["row_in"] = dict(z=z_cancel, apriori=apriori)
    result["taps_next"] = iti_adapt(cfg, z, erase, void, part, soft_prev, l_out_prev, taps, sector["target"],
                                    iti_settings(cfg, sector), first_pass)
    return result


def detect_sector(cfg, sector, running=None):
    """Round 0 of one sector with the fixed-point model's pass schedule and early stop."""
    n = sector["n"]
    if running is None:
        running = np.zeros((cfg["TRACKS"], 2, ITI_TAPS))
    budget = round_budget(sector["det"])
    prev = dict(l_out=np.zeros((cfg["TRACKS"], n)), le_col=np.zeros((cfg["TRACKS"], n)),
                le_dec=np.zeros((cfg["TRACKS"], n)))
    taps = first_pass_taps(cfg, sector, np.round(running).astype(np.int64)).astype(float)
    passes = 0
    for index in range(budget):
        result = run_pass(cfg, sector, prev, first_pass=(index == 0), taps=taps)
        taps = result["taps_next"]
        prev = result
        passes += 1
        if index >= 1 and not result["changed"]:
            break
    return dict(l_out=prev["l_out"], le_col=prev["le_col"], passes=passes, running=taps)
