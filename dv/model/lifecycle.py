"""Sector lifecycle: retry rounds, verdicts, cuts, overruns, statistics and interrupts"""

import numpy as np

from . import detect, messages

SLOTS = 3
TAG_MOD = 256

# Register offsets
IRQ_STATUS = 0x020
IRQ_ENABLE = 0x024
SECTORS = 0x030
OVERRUNS = 0x034
VERDICTS = 0x038
STAT_DROPS = 0x03C
STAT_LEVEL = 0x040

IRQ_BITS = dict(done=0, stat=1, overrun=2, sync_fail=3, abort=4, cut=5, mismatch=6)
KIND_FLAG = dict(abort="aborted", sync_fail="sync_fail", overrun="overrun")
SYNC_FLAG_BITS = dict(skew_fix=5, no_estimate=6)
KIND_IRQ = dict(abort="abort", sync_fail="sync_fail", overrun="overrun")

OP_WRITE = 0
OP_CHECK = 1
OP_POLL = 2
OP_STAT = 4
OP_IRQ = 5


def log(message):
    print(f"lifecycle: {message}", flush=True)


def entry_of(case, index):
    entries = case.get("sectors", [{}])
    return (entries[index] or {}) if index < len(entries) else {}


def decoder_values(cfg, data, track, confidence, wrong_every=0):
    """Le_dec of a failing verdict: the written bits with a fixed confidence, every k-th one wrong."""
    limit = (1 << (cfg["LLR_W"] - 1)) - 1
    value = min(int(confidence), limit)
    symbols = 2 * np.asarray(data[track], dtype=np.int64) - 1
    if wrong_every:
        symbols[::int(wrong_every)] *= -1
    return value * symbols


def record_iti(outcome):
    return outcome["record"]["iti"]


def sector_input(cfg, outcome):
    record = outcome["record"]
    return dict(n=record["n"], z=np.asarray(record["z"]), erase=np.asarray(record["erase"]),
                target=np.asarray(record["target"]).reshape(cfg["TRACKS"], cfg["ISI_MEM"]),
                det=record["det"], iti=[np.asarray(x["taps"]).reshape(2, 5) for x in record["iti"]],
                iti_set=record["iti"], sync_pattern=record["sync_pattern"])


def data_message(cfg, outcome, track, l_out, round_=0, cut=0):
    return messages.Message(tag=outcome["tag"] % TAG_MOD, round=round_, cut=cut,
                            missing=int(any(outcome["missing"])),
                            beats=messages.pack_beats(l_out[track], cfg["LLR_W"]))


def bit_errors(l_out, data):
    return int(((np.asarray(l_out) > 0).astype(np.int64) != np.asarray(data)[:, :l_out.shape[1]]).sum())


def sync_flags(record):
    """Flag bits of the sync outcome: a reader read from the reference position, or one without an estimate."""
    return sum(1 << (8 + bit) for name, bit in SYNC_FLAG_BITS.items() if any(record.get(name, ())))


def data_stat(cfg, outcome, passes, cut):
    record = outcome["record"]
    flags = (["cut"] if cut else []) + (["missing"] if any(outcome["missing"]) else [])
    words = messages.stat_words(cfg, outcome["tag"], flags, passes=passes,
                                erasures=int(np.sum(record["erasures"])), skew=record["skew"],
                                err_energy=int(np.sum(record["err_energy"])),
                                sig_energy=int(np.sum(record["sig_energy"])))
    words[0] |= sync_flags(record)
    return words


def adaptation_drift(cfg, outcome, programmed):
    """Largest move of the GPR target and of the canceller taps over the sector's round 0."""
    record = outcome["record"]
    target = np.asarray(record["target"]).reshape(cfg["TRACKS"], cfg["ISI_MEM"])
    start = np.array([np.asarray(programmed["eq"][t]["target"])[:cfg["ISI_MEM"]] for t in range(cfg["TRACKS"])])
    loaded = np.array([detect.signed_coef(np.asarray(x["taps"]).reshape(2, 5), detect.ITI_COEF_W)
                       for x in record["iti"]])
    taps = np.asarray(outcome["trace"][-1]["taps_next"])
    present = np.zeros_like(loaded, dtype=bool)
    for t in range(cfg["TRACKS"]):
        for n, _ in detect.neighbours(cfg, t):
            present[t, n] = True
    return (int(np.abs(target - start).max()), int(np.abs(np.where(present, taps - loaded, 0)).max()),
            target.tolist(), np.where(present, taps, 0).tolist())


def plan(cfg, case, outcomes, truth, pulse_lines, programmed=None):
    """Expected messages, verdict scripts and statistics records of a case with the lifecycle key.

    outcomes are the round-0 results in tag order, each with the index of its sector in the case.
    Returns per-track message lists, per-track verdict lists, statistics groups and event counts.
    """
    spec = case.get("lifecycle", {})
    tracks = cfg["TRACKS"]
    expected = [[] for _ in range(tracks)]
    verdicts = [[] for _ in range(tracks)]
    stats = []
    events = dict(overrun=0, sync_fail=0, abort=0, cut=int(bool(spec.get("cut_expected") or spec.get("cut"))), mismatch=0,
                  verdicts=0, sectors=0)
    overruns = set(spec.get("overrun", []))
    if programmed:
        # An unarmed sector runs from the settings armed last
        programmed = list(programmed)
        for index in range(1, len(programmed)):
            programmed[index] = programmed[index] or programmed[index - 1]

    # The running taps of the detection model follow tag order, so a sector that a cut, an overrun
    # or a retry round takes out of that order must not hand its taps to the next first pass.
    for outcome in outcomes:
        if outcome["kind"] != "ok" or tracks == 1:
            continue
        det = outcome["record"]["det"]
        reorders = spec.get("pressure") or overruns or int(det["retry_enable"])
        multi = detect.round_budget(det) > 1 or int(det["retry_enable"])
        if reorders and multi and not all(int(x["load"]) for x in record_iti(outcome)[:tracks]):
            raise ValueError(f"tag {outcome['tag']}: load the canceller taps in a case with cuts, overruns "
                             "or retry rounds")

    for outcome in outcomes:
        index = outcome["index"]
        entry = entry_of(case, index)
        tag = outcome["tag"] % TAG_MOD
        kind = "overrun" if index in overruns and outcome["kind"] == "ok" else outcome["kind"]
        events["sectors"] += 1

        # Expect one beat for an aborted, failed or overrun sector
        if kind != "ok":
            flag = KIND_FLAG[kind]
            for t in range(tracks):
                expected[t].append(messages.Message(tag=tag, beats=[0], **{flag: 1}))
            stats.append([messages.stat_words(cfg, tag, [flag])])
            events[KIND_IRQ[kind]] += 1
            log(f"tag {tag}: one-beat {kind}")
            continue

        sector = sector_input(cfg, outcome)
        det = sector["det"]
        data = np.asarray(truth[index]["data"])[:, :sector["n"]]
        trace = outcome["trace"]
        natural = outcome["passes"]

        # Expect round 0, and every shorter round that a cut can leave
        # A case that lists its cut sectors expects exactly those cut, after any number of passes.
        listed = "cut" in spec
        must_cut = index in spec.get("cut", [])
        for t in range(tracks):
            cut_rounds = [data_message(cfg, outcome, t, trace[k]["l_out"], cut=1) for k in range(natural)]
            if must_cut:
                message = cut_rounds[-1]
                message.alternatives = cut_rounds[:-1]
            else:
                message = data_message(cfg, outcome, t, outcome["l_out"])
                if spec.get("pressure") and not listed:
                    message.alternatives = cut_rounds
            expected[t].append(message)
        candidates = [] if must_cut else [data_stat(cfg, outcome, natural, 0)]
        if must_cut or (spec.get("pressure") and not listed):
            candidates += [data_stat(cfg, outcome, k + 1, 1) for k in range(natural)]
        stats.append(candidates)
        if must_cut:
            log(f"tag {tag}: expected to be cut")
        log(f"tag {tag}: round 0 of {natural} passes, {bit_errors(outcome['l_out'], data)} bit errors")

        # Report how far the target and canceller taps moved, and hold frozen ones to zero
        if spec.get("drift") and programmed and programmed[index]:
            target_move, tap_move, target, taps = adaptation_drift(cfg, outcome, programmed[index])
            eq = programmed[index]["eq"]
            frozen = all(int(x["target_freeze"]) for x in eq[:tracks])
            iti_frozen = all(int(x["freeze"]) for x in record_iti(outcome)[:tracks])
            log(f"tag {tag}: target moved by up to {target_move} to {target}, canceller taps by up to "
                f"{tap_move} to {taps} ({'frozen' if frozen else 'adapting'} target, "
                f"{'frozen' if iti_frozen else 'adapting'} taps)")
            if (frozen and target_move) or (iti_frozen and tap_move):
                raise ValueError(f"tag {tag}: a frozen setting moved in the model")

        # Script the verdicts and run the retry rounds they cause
        if not int(det["retry_enable"]) and not entry.get("verdict"):
            continue
        verdict = dict(entry.get("verdict") or {})
        fail_rounds = set(verdict.get("fail", []))
        fail_tracks = verdict.get("tracks", list(range(tracks)))
        confidence = int(verdict.get("confidence", 8))
        wrong_every = int(verdict.get("wrong_every", 0))
        not_before = 0
        if "after_sector" in verdict:
            not_before = pulse_lines[int(verdict["after_sector"])] + int(verdict.get("delay", 400))
        used = natural
        round_ = 0
        last = trace[-1]
        taps = outcome["running"]
        while True:
            failing = [t for t in range(tracks) if round_ in fail_rounds and t in fail_tracks]
            for t in range(tracks):
                item = dict(tag=tag, round=round_, not_before=not_before, **{"pass": int(t not in failing)})
                if t in failing:
                    item["beats"] = messages.pack_beats(decoder_values(cfg, data, t, confidence, wrong_every),
                                                        cfg["LLR_W"])
                verdicts[t].append(item)
            events["verdicts"] += tracks
            if index in spec.get("released", []):
                # The slot was given to a new sector before its verdicts came, so they match nothing
                if int(det["retry_enable"]):
                    events["mismatch"] += tracks
                log(f"tag {tag}: released from WAIT before its verdicts of round {round_}")
                break
            if not failing or not int(det["retry_enable"]):
                break
            budget = detect.retry_budget(det, used)
            if budget == 0:
                log(f"tag {tag}: retry budget spent after {used} passes")
                break
            le_dec = np.zeros((tracks, sector["n"]), dtype=np.int64)
            for t in failing:
                le_dec[t] = decoder_values(cfg, data, t, confidence, wrong_every)
            result = detect.retry_round(cfg, sector, last, le_dec, taps, budget)
            used += result["passes"]
            round_ += 1
            last = result["trace"][-1]
            taps = result["running"]
            for t in range(tracks):
                expected[t].append(data_message(cfg, outcome, t, result["l_out"], round_=round_))
            log(f"tag {tag}: round {round_} of {result['passes']} passes (budget {budget}), "
                f"{used} used, {bit_errors(result['l_out'], data)} bit errors, "
                f"failing tracks {failing}")

    # Send verdicts that match no slot after a chosen message of track 0
    for item in spec.get("stray_verdicts", []):
        trigger = (int(item["after_tag"]) % TAG_MOD, int(item.get("after_round", 0)))
        verdicts[0].append(dict(tag=int(item["tag"]), round=int(item.get("round", 0)),
                                trigger=trigger, **{"pass": int(item.get("pass", 1))}))
        events["verdicts"] += 1
        if int(outcomes[0]["record"]["det"]["retry_enable"]):
            events["mismatch"] += 1
    return dict(expected=expected, verdicts=verdicts, stats=stats, events=events)


def apb_checks(script, spec, result, start):
    """Read every statistics record, check the counters and raise and clear the interrupts."""
    events = result["events"]
    cycle = start
    if spec.get("irq"):
        script.access(cycle, OP_POLL, IRQ_STATUS, 1 << IRQ_BITS["stat"], 1 << IRQ_BITS["stat"])
        script.access(cycle, OP_IRQ, 0, 1)
    for _ in result["stats"]:
        script.access(cycle, OP_STAT, STAT_LEVEL)
    if spec.get("counters", True):
        script.access(cycle, OP_POLL, SECTORS, events["sectors"])
        script.access(cycle, OP_CHECK, OVERRUNS, events["overrun"])
        script.access(cycle, OP_POLL, VERDICTS, events["verdicts"])
        script.access(cycle, OP_CHECK, STAT_DROPS, 0)
        script.access(cycle, OP_CHECK, STAT_LEVEL, 0)
    if spec.get("irq"):
        raised = {"done"} | {name for name in ("overrun", "sync_fail", "abort", "cut", "mismatch") if events[name]}
        silent = {"overrun", "sync_fail", "abort", "cut", "mismatch"} - raised
        mask = sum(1 << IRQ_BITS[name] for name in IRQ_BITS)
        want = sum(1 << IRQ_BITS[name] for name in raised)
        script.access(cycle, OP_CHECK, IRQ_STATUS, want, mask)
        script.access(cycle, OP_IRQ, 0, 1)
        for name in sorted(raised, key=IRQ_BITS.get):
            want &= ~(1 << IRQ_BITS[name])
            script.access(cycle, OP_WRITE, IRQ_STATUS, 1 << IRQ_BITS[name])
            script.access(cycle, OP_CHECK, IRQ_STATUS, want, mask)
            script.access(cycle, OP_IRQ, 0, int(want != 0))
        log(f"interrupts raised {sorted(raised)}, not raised {sorted(silent)}")
