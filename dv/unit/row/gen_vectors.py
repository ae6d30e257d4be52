#!/usr/bin/env python3
"""Write row detector stimulus and expected Le_row for the unit testbench."""

import argparse
import sys

import numpy as np

import row_model

ROW_LAT = 132
SB = row_model.SUB_BLOCK


def make_pass(rng, kind, windows, isi_mem, llr_w, segment_blocks):
    """One pass: per-lane entry lists and its settings."""
    low = segment_blocks * (windows - 1) + 1
    sector_blocks = int(rng.integers(low, segment_blocks * windows + 1))
    n = SB * sector_blocks
    ap_top = 2 ** llr_w

    # Settings
    if kind == "extreme":
        target = rng.integers(-128, 128, isi_mem)
        target[0] = int(rng.choice([-128, 127]))
        scale = int(rng.choice([1, 255]))
    else:
        target = np.round(rng.normal(0, 20, isi_mem)).astype(np.int64).clip(-128, 127)
        scale = int(rng.integers(1, 10)) if kind != "max_apri" else 255
    init_state = int(rng.integers(0, 1 << isi_mem))

    # Sector samples
    bits = rng.integers(0, 2, n + isi_mem)
    bits[:isi_mem] = [(init_state >> (isi_mem - 1 - i)) & 1 for i in range(isi_mem)]
    sym = 2 * bits - 1
    z = np.zeros(n, dtype=np.int64)
    for k in range(n):
        y = 32 * sym[k + isi_mem]
        for i in range(1, isi_mem + 1):
            y += int(target[i - 1]) * sym[k + isi_mem - i]
        z[k] = y
    sigma = float(rng.choice([6.0, 12.0, 20.0]))
    z = np.round(z + rng.normal(0, sigma, n)).astype(np.int64).clip(-128, 127)
    if kind == "extreme":
        picks = rng.random(n) < 0.3
        z[picks] = rng.choice([-128, 127], int(picks.sum()))

    erase = np.zeros(n, dtype=np.int64)
    runs = 6 if kind == "erasures" else 2
    for _ in range(runs):
        start = int(rng.integers(0, n))
        erase[start:start + int(rng.integers(1, 48))] = 1

    if kind == "max_apri":
        apri = rng.choice([-ap_top, ap_top - 1], n)
    elif kind == "first":
        apri = np.zeros(n, dtype=np.int64)
    else:
        apri = np.round(rng.normal(0, ap_top / 8, n)).astype(np.int64).clip(-ap_top, ap_top - 1)

    # Lane streams
    lanes = []
    for w in range(windows):
        stream = []
        for j in range(SB * (segment_blocks + 2)):
            pos = SB * segment_blocks * w - SB + j
            if 0 <= pos < n:
                stream.append({"void": 0, "z": int(z[pos]), "erase": int(erase[pos]),
                               "apri": int(apri[pos])})
            else:
                stream.append({"void": 1, "z": int(rng.integers(-128, 128)),
                               "erase": int(rng.integers(0, 2)),
                               "apri": int(rng.integers(-ap_top, ap_top))})
        lanes.append(stream)
    return {"lanes": lanes, "target": [int(t) for t in target], "scale": scale,
            "init": init_state, "blocks": segment_blocks, "sector_blocks": sector_blocks}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--isi-mem", type=int, required=True)
    parser.add_argument("--llr-w", type=int, required=True)
    parser.add_argument("--windows", type=int, required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--reset", action="store_true", help="reset once in mid-pass")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    isi_mem, llr_w, windows = args.isi_mem, args.llr_w, args.windows
    ap_top = 2 ** llr_w

    plan = [("first", 1, 0), ("normal", 2, 0), ("max_apri", 3, int(rng.integers(1, 40))),
            ("extreme", 1, 0), ("erasures", 2, 150), ("normal", 3, 0)]
    reset_pass = 2 if args.reset else None

    clocks = []

    def idle(count, rst_n=1):
        for _ in range(count):
            clocks.append({"rst_n": rst_n, "valid": 0, "head": 0, "tail": 0,
                           "lanes": [{"void": 0, "z": 0, "erase": 0, "apri": 0, "exp": None}
                                     for _ in range(windows)]})

    idle(4, rst_n=0)
    idle(3)
    for index, (kind, blocks, gap) in enumerate(plan):
        p = make_pass(rng, kind, windows, isi_mem, llr_w, blocks)
        expected = [row_model.lane_llrs(p["lanes"][w], p["target"], p["scale"], p["init"],
                                        isi_mem, llr_w, w == 0) for w in range(windows)]
        length = SB * (blocks + 2)
        cut = length // 2 + 7 if index == reset_pass else length
        print(f"gen: pass {index} {kind} S={blocks} sector={p['sector_blocks']} sub-blocks"
              f" scale={p['scale']}{' (reset mid-pass)' if cut < length else ''}")
        for j in range(cut):
            clocks.append({
                "rst_n": 1, "valid": 1, "head": int(j < SB), "tail": int(j >= length - SB),
                "settings": (p["target"], p["scale"], p["init"]) if j == 0 else None,
                "lanes": [dict(p["lanes"][w][j], exp=expected[w][j]) for w in range(windows)]})
        if cut < length:
            idle(3, rst_n=0)
            idle(5)
        idle(gap)
    idle(ROW_LAT + 8)

    # Drop outputs that a reset reaches before they leave
    for c, clk in enumerate(clocks):
        later = clocks[c + 1:c + ROW_LAT]
        if clk["rst_n"] == 0 or any(x["rst_n"] == 0 for x in later):
            for lane in clk["lanes"]:
                lane["exp"] = None

    # Write one line per clock, with junk settings outside pass starts
    with open(args.out, "w") as f:
        f.write(f"{len(clocks)} {windows} {isi_mem} {llr_w}\n")
        for clk in clocks:
            settings = clk.get("settings")
            if settings is None:
                settings = ([int(v) for v in rng.integers(-128, 128, isi_mem)],
                            int(rng.integers(0, 256)), int(rng.integers(0, 1 << isi_mem)))
            target, scale, init = settings
            fields = [clk["rst_n"], clk["valid"], clk["head"], clk["tail"], scale, init] + target
            for lane in clk["lanes"]:
                exp = lane["exp"]
                fields += [lane["void"], lane["erase"], lane["z"], lane["apri"],
                           0 if exp is None else 1, 0 if exp is None else exp]
            f.write(" ".join(str(v) for v in fields) + "\n")
    checked = sum(1 for clk in clocks for lane in clk["lanes"] if lane["exp"] is not None)
    print(f"gen: wrote {len(clocks)} clocks, {checked} expected LLRs, to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
