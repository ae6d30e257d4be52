"""Max-log-MAP model of one row detector lane, with unbounded integers."""

import numpy as np

SUB_BLOCK = 32
TARGET_ONE = 32
BM_SHIFT = 12


def limits(isi_mem, llr_w):
    ch_max = 2 ** (llr_w + 2) - 1
    ap_max = 2 ** llr_w
    return ch_max, ch_max + ap_max


def ideal_table(target, isi_mem):
    """Ideal sample of every branch, indexed [state][bit]."""
    states = 1 << isi_mem
    table = np.zeros((states, 2), dtype=np.int64)
    for p in range(states):
        for b in range(2):
            y = TARGET_ONE * (2 * b - 1)
            for i in range(1, isi_mem + 1):
                y += int(target[i - 1]) * (2 * ((p >> (i - 1)) & 1) - 1)
            table[p, b] = y
    return table


def branch_metrics(entry, ideal, scale, isi_mem, llr_w):
    """Costs lambda[p][b] of one entry."""
    ch_max, _ = limits(isi_mem, llr_w)
    states = 1 << isi_mem
    lam = np.zeros((states, 2), dtype=np.int64)
    if entry["void"]:
        return lam
    apri = int(entry["apri"])
    ap = (apri if apri > 0 else 0, -apri if apri < 0 else 0)
    for p in range(states):
        for b in range(2):
            ch = 0
            if not entry["erase"]:
                d = int(entry["z"]) - int(ideal[p, b])
                ch = min((d * d * scale + 2 ** (BM_SHIFT - 1)) >> BM_SHIFT, ch_max)
            lam[p, b] = ch + ap[b]
    return lam


def satl(x, width):
    top = 2 ** (width - 1) - 1
    return max(-top, min(top, x))


def lane_llrs(entries, target, scale, init_state, isi_mem, llr_w, first_lane):
    """Le_row of every entry of one pass stream, None where the lane gives no output."""
    states = 1 << isi_mem
    _, bm_max = limits(isi_mem, llr_w)
    count = len(entries)
    blocks = count // SUB_BLOCK
    segment_blocks = blocks - 2
    ideal = ideal_table(target, isi_mem)
    lam = [branch_metrics(e, ideal, scale, isi_mem, llr_w) for e in entries]

    def nxt(p, b):
        return ((p << 1) | b) % states

    # Forward over head and segment
    forward = {}
    metric = [0] * states
    for j in range(SUB_BLOCK * (segment_blocks + 1)):
        if j == SUB_BLOCK and first_lane:
            metric = [0 if s == init_state else isi_mem * bm_max for s in range(states)]
        forward[j - 1] = list(metric)
        new = []
        for s in range(states):
            b = s & 1
            cands = []
            for x in range(2):
                q = (s >> 1) | (x << (isi_mem - 1))
                cands.append(metric[q] + lam[j][q, b])
            new.append(min(cands))
        metric = new

    def backward_step(beta, j):
        return [min(lam[j][p, b] + beta[nxt(p, b)] for b in range(2)) for p in range(states)]

    # Backward per head and segment sub-block
    backward = {}
    for k in range(0, segment_blocks + 1):
        beta = [0] * states
        for j in range(SUB_BLOCK * k + 2 * SUB_BLOCK - 1, SUB_BLOCK * k + SUB_BLOCK - 1, -1):
            beta = backward_step(beta, j)
        backward[SUB_BLOCK * k + SUB_BLOCK - 1] = list(beta)
        for j in range(SUB_BLOCK * k + SUB_BLOCK - 1, SUB_BLOCK * k, -1):
            beta = backward_step(beta, j)
            backward[j - 1] = list(beta)

    # Branch-form LLR per head and segment entry
    out = [None] * count
    for j in range(SUB_BLOCK * (segment_blocks + 1)):
        if entries[j]["void"]:
            continue
        best = [None, None]
        for p in range(states):
            for b in range(2):
                v = forward[j - 1][p] + lam[j][p, b] + backward[j][nxt(p, b)]
                if best[b] is None or v < best[b]:
                    best[b] = v
        out[j] = satl(best[0] - best[1] - int(entries[j]["apri"]), llr_w)
    return out
