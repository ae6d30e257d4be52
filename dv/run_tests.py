#!/usr/bin/env python3
"""Top-level test runner"""

import argparse
import os
import re
import shlex
import subprocess
import sys
import time

import yaml

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, ROOT)

from dv.model import run_case  # noqa: E402
from dv.model.known import known_issues  # noqa: E402
from dv import case_checks  # noqa: E402

CASES = os.path.join(ROOT, "dv", "tests", "cases")
TB_LIST = [os.path.join("dv", "tb", "tb.f")]
RESULT = re.compile(r"^(\d+) passed, (\d+) failed\s*$", re.MULTILINE)
BIT_ERRORS = re.compile(r"^bit errors of track (\d+): (\d+) in (\d+) bits over (\d+) data messages, "
                        r"limit (\d+) \((\w+)\)", re.MULTILINE)
STAT_RECORD = re.compile(r"^apb: statistics record of tag (\d+) matched \(info ([0-9a-fA-F]+)\)", re.MULTILINE)
STAT_UNMATCHED = re.compile(r"^apb: FAIL statistics record ([0-9a-fA-F]+) .*\(tag (\d+)\) matches no expected",
                            re.MULTILINE)
STAT_FLAGS = dict(cut=0, aborted=1, sync_fail=2, overrun=3, missing=4, skew_fix=5, no_estimate=6)


def test(name, case, seed=1, build=None, plusargs=""):
    return dict(name=name, case=case, seed=seed, build=build or {}, plusargs=plusargs)


DEFAULT_SUITE = [
    test("single", "single.yaml"),
    test("back_to_back", "back_to_back.yaml", seed=2),
    test("rate_050", "rate_050.yaml", seed=3),
    test("rate_094", "rate_094.yaml", seed=4),
    test("skew_limit", "skew_limit.yaml", seed=5),
    test("asperity", "asperity.yaml", seed=6),
    test("asperity_hangover", "asperity_hangover.yaml", seed=6),
    test("asperity_weak", "asperity_weak.yaml", seed=6),
    test("gate_after_last", "gate_after_last.yaml", seed=7),
    test("gate_skew_limit", "gate_skew_limit.yaml", seed=8),
    test("gate_mid", "gate_mid.yaml", seed=8),
    test("sync_fail", "sync_fail.yaml", seed=9),
    test("merge_stall", "merge_stall.yaml", seed=10),
    test("reset_mid", "reset_mid.yaml", seed=11),
    test("reset_fill", "reset_fill.yaml", seed=23),
    test("reset_pass", "reset_pass.yaml", seed=25),
    test("reset_send", "reset_send.yaml", seed=17),
    test("reset_apb", "reset_apb.yaml", seed=26),
    test("reset_pulse", "reset_pulse.yaml", seed=19),
    test("reset_short", "reset_short.yaml", seed=27),
    test("readers_2", "single.yaml", build=dict(READERS=2, TRACKS=2)),
    test("readers_2_tracks_1", "single.yaml", build=dict(READERS=2, TRACKS=1)),
    test("readers_4", "single.yaml", build=dict(READERS=4)),
    test("tracks_1", "single.yaml", build=dict(TRACKS=1)),
    test("tracks_2", "single.yaml", build=dict(TRACKS=2)),
    test("isi_mem_2", "single.yaml", build=dict(ISI_MEM=2)),
    test("isi_mem_3", "single.yaml", build=dict(ISI_MEM=3)),
    test("windows_2", "single.yaml", build=dict(WINDOWS=2)),
    test("windows_3", "single.yaml", build=dict(WINDOWS=3)),
    test("windows_4", "single.yaml", build=dict(WINDOWS=4)),
    test("windows_5", "single.yaml", build=dict(WINDOWS=5)),
    test("windows_6", "single.yaml", build=dict(WINDOWS=6)),
    test("windows_7", "single.yaml", build=dict(WINDOWS=7)),
    test("llr_w_5", "single.yaml", build=dict(LLR_W=5)),
    test("llr_w_7", "single.yaml", build=dict(LLR_W=7)),
    test("two_pass_w2", "two_pass.yaml", seed=12, build=dict(WINDOWS=2)),
    test("two_pass_w7", "two_pass.yaml", seed=13, build=dict(WINDOWS=7)),
    test("two_pass_w8", "two_pass.yaml", seed=14),
    test("eq_fast", "eq_fast.yaml", seed=15),
    test("fe_loops", "fe_loops.yaml", seed=30),
    test("fe_loops_slow", "fe_loops_slow.yaml", seed=30),
    test("fe_wander_050", "fe_wander_050.yaml", seed=62),
    test("fe_wander_asperity", "fe_wander_asperity.yaml", seed=63),
    test("fe_ta_wander", "fe_ta_wander.yaml", seed=9),
    test("fe_ta_readers_4", "fe_ta_readers_4.yaml", seed=9, build=dict(READERS=4)),
    test("fe_ta_wander_fast", "fe_ta_wander_fast.yaml", seed=1),
    test("fe_wander_readers_4", "fe_wander_readers_4.yaml", seed=9, build=dict(READERS=4)),
    test("wander_asperity", "wander_asperity.yaml", seed=32),
    test("wander_asperity_held", "wander_asperity_held.yaml", seed=27),
    test("wander_span_drift", "wander_span_drift.yaml", seed=841),
    test("wander_span_drift_r4", "wander_span_drift_r4.yaml", seed=1517,
         build=dict(READERS=4, TRACKS=2, ISI_MEM=3, WINDOWS=4, LLR_W=7)),
    test("fe_span_one_sided", "fe_span_one_sided.yaml", seed=3),
    test("fe_span_tail_050", "fe_span_tail_050.yaml", seed=1),
    test("tail_fade_050", "tail_fade_050.yaml", seed=5),
    test("ta_sync_reset", "ta_sync_reset.yaml", seed=31),
    test("ta_sync_skew", "ta_sync_skew.yaml", seed=32),
    test("ta_sync_lead", "ta_sync_lead.yaml", seed=38),
    test("ta_sync_offset", "ta_sync_offset.yaml", seed=170),
    test("acq_050_minus", "acq_050_minus.yaml", seed=33),
    test("acq_050_plus", "acq_050_plus.yaml", seed=34),
    test("acq_094_minus", "acq_094_minus.yaml", seed=35),
    test("acq_094_plus", "acq_094_plus.yaml", seed=36),
    test("acq_094_sweep_plus", "acq_094_sweep_plus.yaml", seed=48),
    test("acq_094_sweep_minus", "acq_094_sweep_minus.yaml", seed=49),
    test("acq_094_sweep_low_plus", "acq_094_sweep_low_plus.yaml", seed=50),
    test("acq_094_sweep_low_minus", "acq_094_sweep_low_minus.yaml", seed=51),
    test("acq_094_missing", "acq_094_missing.yaml", seed=5003),
    test("acq_094_place_late", "acq_094_place_late.yaml", seed=5094),
    test("acq_094_place_lost", "acq_094_place_lost.yaml", seed=5040),
    test("acq_050_borrow", "acq_050_borrow.yaml", seed=60),
    test("acq_050_borrow_rate", "acq_050_borrow_rate.yaml", seed=60),
    test("fe_restart_frozen", "fe_restart_frozen.yaml", seed=61),
    test("retry_verdicts", "retry_verdicts.yaml", seed=30),
    test("gate_retry", "gate_retry.yaml", seed=31),
    test("wait_release", "wait_release.yaml", seed=32),
    test("wait_pressure", "wait_pressure.yaml", seed=38),
    test("pressure_cut", "pressure_cut.yaml", seed=50),
    test("overrun_recover", "overrun_recover.yaml", seed=34),
    test("settings_retry", "settings_retry.yaml", seed=35),
    test("settings_values", "settings_values.yaml", seed=39),
    test("settings_nominal", "settings_nominal.yaml", seed=39),
    test("settings_eq", "settings_eq.yaml", seed=39),
    test("gpr_target", "gpr_target.yaml", seed=41),
    test("freeze_periodic", "freeze_periodic.yaml", seed=36),
    test("abort_after_three", "abort_after_three.yaml", seed=37),
    test("stat_missing", "stat_missing.yaml", seed=39),
    test("skew_limit_slack", "skew_limit_slack.yaml", seed=109),
    test("random_01", "random_01.yaml", seed=101),
    test("random_02", "random_02.yaml", seed=102),
    test("random_03", "random_03.yaml", seed=103),
    test("random_04", "random_04.yaml", seed=104),
    test("random_05", "random_05.yaml", seed=105),
    test("random_06", "random_06.yaml", seed=106),
    test("random_07", "random_07.yaml", seed=107),
    test("random_08", "random_08.yaml", seed=108),
    test("random_09", "random_09.yaml", seed=109),
    test("random_10", "random_10.yaml", seed=110),
    test("random_41", "random_41.yaml", seed=141),
    test("random_52", "random_52.yaml", seed=152),
    test("random_54", "random_54.yaml", seed=154),
    test("random_70", "random_70.yaml", seed=170),
    # Faults of the third review
    test("slicer_110", "slicer_110.yaml", seed=40),
    test("ta_window_1", "ta_window_1.yaml", seed=5),
    test("ta_window_2", "ta_window_2.yaml", seed=5),
    test("skew_two_bits", "skew_two_bits.yaml", seed=1),
    test("fe_gain_frozen", "fe_gain_frozen.yaml", seed=6),
    # Stored skews, the mark search window and lead readers
    test("skew_reset_40", "skew_reset_40.yaml", seed=41),
    test("skew_late_mark", "skew_late_mark.yaml", seed=42),
    test("skew_limit_window", "skew_limit_window.yaml", seed=43),
    test("leader_asperity", "leader_asperity.yaml", seed=44, build=dict(READERS=4)),
    test("low_snr", "low_snr.yaml", seed=45),
    test("skew_missing_lead", "skew_missing_lead.yaml", seed=46),
    test("skew_seek", "skew_seek.yaml", seed=47),
    # Stored skews loaded and read by firmware, and the missing reader's phase windows
    test("skew_load_reset", "skew_load_reset.yaml", seed=53),
    test("skew_readback", "skew_readback.yaml", seed=54),
    test("skew_window_back", "skew_window_back.yaml", seed=55),
    test("skew_window_noisy", "skew_window_noisy.yaml", seed=1),
    # Mark bits before data bit 0 in the column stage and the canceller
    test("start_pr121", "start_pr121.yaml", seed=1),
    test("start_pr121_tracks_2", "start_pr121.yaml", seed=1, build=dict(TRACKS=2)),
    test("start_pr121_isi_mem_3", "start_pr121.yaml", seed=1, build=dict(ISI_MEM=3)),
    test("start_pr121_isi_mem_2", "start_pr121.yaml", seed=1, build=dict(ISI_MEM=2)),
    test("start_two_pass", "start_two_pass.yaml", seed=2),
    test("start_two_pass_tracks_2", "start_two_pass.yaml", seed=2, build=dict(TRACKS=2)),
    test("start_two_pass_isi_mem_3", "start_two_pass.yaml", seed=2, build=dict(ISI_MEM=3)),
    test("start_two_pass_isi_mem_2", "start_two_pass.yaml", seed=2, build=dict(ISI_MEM=2)),
]

# Full sectors at 1.5 Gb/s that measure throughput and latency, the absorbed-stall rules and the
# canceller's adaptation at its reset shift
THROUGHPUT_SUITE = [
    test("throughput", "throughput.yaml", seed=30),
    test("throughput_ready", "throughput_ready.yaml", seed=30),
    test("throughput_stall", "throughput_stall.yaml", seed=30),
    test("throughput_snr28", "throughput_snr28.yaml", seed=30),
    test("throughput_stall_3pass", "throughput_stall_3pass.yaml", seed=30),
    test("throughput_3pass_cut", "throughput_3pass_cut.yaml", seed=30),
    test("iti_reset_shift", "iti_reset_shift.yaml", seed=30),
    test("iti_reset_tracks_2", "iti_reset_tracks_2.yaml", seed=30,
         build=dict(READERS=4, TRACKS=2, ISI_MEM=3, WINDOWS=4, LLR_W=7)),
]

LONG_SUITE = [
    test("full_sector", "full_sector.yaml", seed=20),
]


def log(message):
    print(f"run_tests: {message}", flush=True)


BOUNDARY = []
BUILD_JOBS = [0]


def defines(build):
    return [f"+define+SOL_{key}={value}" for key, value in sorted(build.items())] + BOUNDARY


def simulator_command(entry, out_dir, plusargs):
    sim = shlex.split(os.environ.get("SIM", ""))
    if not sim:
        raise RuntimeError("SIM is not set, run through make")
    flags = shlex.split(os.environ.get("SIM_FLAGS", ""))
    random_state = shlex.split(os.environ.get("SIM_RANDOM_FLAGS", ""))
    return (sim + flags + random_state + defines(entry["build"])
            + ["-f", TB_LIST[0], "--top", "sol_tb", "--seed", str(entry["seed"])] + plusargs)


def verilator_build(entry, build_root):
    verilator = shlex.split(os.environ.get("VERILATOR", ""))
    if not verilator:
        raise RuntimeError("VERILATOR is not set, run through make")
    key = "_".join(f"{k}{v}" for k, v in sorted(entry["build"].items())) or "default"
    key += "_boundary" if BOUNDARY else ""
    obj_dir = os.path.join(build_root, "obj", key)
    binary = os.path.join(obj_dir, "sim")
    if not os.path.exists(binary):
        # Create the whole path, because Verilator makes only the last folder of -Mdir
        os.makedirs(obj_dir, exist_ok=True)
        command = (verilator + ["--binary", "-j", str(BUILD_JOBS[0]), "--timing", "--assert", "--timescale",
                                "1ns/1ps", "-Wno-fatal", "-Wno-lint", "-Wno-style", "-O2", "--x-assign", "unique", "--x-initial",
                                "unique"] + defines(entry["build"])
                   + ["-f", TB_LIST[0], "--top-module", "sol_tb", "-Mdir", obj_dir, "-o", "sim"])
        log(f"building {key} under Verilator")
        started = time.time()
        done = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
        build_log = os.path.join(build_root, f"verilator_{key}.log")
        with open(build_log, "w") as handle:
            handle.write(done.stdout + done.stderr)
        if done.returncode != 0 or not os.path.exists(binary):
            raise RuntimeError(f"Verilator build {key} failed, see {build_log}")
        log(f"built {key} in {time.time() - started:.0f} s")
    return [binary]


def run_one(entry, build_root, use_verilator):
    out_dir = os.path.join(build_root, "tests", entry["name"])
    started = time.time()
    os.makedirs(out_dir, exist_ok=True)
    model_log = os.path.join(out_dir, "model.log")
    with open(model_log, "w") as handle:
        stdout = sys.stdout
        sys.stdout = handle
        try:
            with case_checks.capture(os.path.join(CASES, entry["case"])) as captured:
                run_case.build(os.path.join(CASES, entry["case"]), out_dir, entry["build"], seed=entry["seed"])
            case_checks.prepare(captured, out_dir)
        finally:
            sys.stdout = stdout
    with open(os.path.join(out_dir, "plusargs.txt")) as handle:
        # Put the suite's own plusargs first, because the testbench takes the first match
        plusargs = shlex.split(entry["plusargs"]) + shlex.split(handle.read())

    # Compare the boundary traces of a reset case only from its reset on
    with open(os.path.join(CASES, entry["case"])) as handle:
        case = yaml.safe_load(handle) or {}
    if BOUNDARY and case.get("reset"):
        plusargs.append("+traces_after_reset")
    if case.get("check_alignment"):
        plusargs.append("+check_alignment")
    if use_verilator:
        command = verilator_build(entry, build_root) + plusargs + [
            f"+verilator+seed+{entry['seed']}", "+verilator+rand+reset+2"]
    else:
        command = simulator_command(entry, out_dir, plusargs)
    sim_log = os.path.join(out_dir, "verilator.log" if use_verilator else "sim.log")
    with open(sim_log, "w") as handle:
        done = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    with open(sim_log) as handle:
        text = handle.read()
    found = RESULT.findall(text)
    passed, failed = (int(found[-1][0]), int(found[-1][1])) if found else (0, 0)
    # Report the hard-decision errors of every track, which a run without them fails
    tracks = BIT_ERRORS.findall(text)
    ok = done.returncode == 0 and bool(found) and failed == 0 and bool(tracks)
    check_failures = case_checks.check(captured, out_dir)
    flag_faults = stat_flag_faults(case, text)
    ok = ok and not check_failures and not flag_faults
    if tracks:
        counts = "/".join(track[1] for track in tracks)
        bit_detail = f"bit errors {counts} per track (limit {tracks[0][4]}, {tracks[0][5]})"
    else:
        bit_detail = "no bit-error count"
    if found:
        detail = f"{passed} checks passed, {failed} failed, {bit_detail}"
    else:
        errors = [line for line in text.splitlines() if "error" in line.lower()]
        detail = "no result line" + (f" ({errors[0].strip()})" if errors else "")
    if check_failures:
        detail += f", case check failed: {check_failures[0]}" + (
            f" and {len(check_failures) - 1} more" if len(check_failures) > 1 else "")
    if flag_faults:
        detail += ", " + ", ".join(flag_faults)
    return ok, f"{detail}, exit {done.returncode}, {time.time() - started:.0f} s, log {sim_log}"


def stat_flag_faults(case, text):
    """Statistics flags that differ from those the case names for a tag, or that it names for no record,
    whatever the model expects."""
    wanted = case.get("stat_flags") or {}
    seen = {}
    records = STAT_RECORD.findall(text) + [(tag, info) for info, tag in STAT_UNMATCHED.findall(text)]
    for tag, info in records:
        seen.setdefault(int(tag), (int(info, 16) >> 8) & 0xFF)
    faults = []
    for tag, names in sorted(wanted.items()):
        mask = sum(1 << STAT_FLAGS[name] for name in names)
        if int(tag) not in seen:
            faults.append(f"no statistics record of tag {tag}")
        elif seen[int(tag)] != mask:
            faults.append(f"tag {tag} flags {seen[int(tag)]:02x}, case wants {mask:02x} ({', '.join(names) or 'none'})")
    never = case.get("stat_flags_never") or []
    mask = sum(1 << STAT_FLAGS[name] for name in never)
    if never and not seen:
        faults.append("no statistics record")
    for tag, flags in sorted(seen.items()):
        if flags & mask:
            names = [name for name, bit in STAT_FLAGS.items() if flags & mask & (1 << bit)]
            faults.append(f"tag {tag} flags {flags:02x}, carrying {', '.join(names)}")
    for fault in faults:
        log(f"  {fault}")
    return faults


def main():
    parser = argparse.ArgumentParser(description="Run the top-level tests")
    parser.add_argument("--suite", choices=("default", "throughput", "long", "all"), default="default")
    parser.add_argument("--verilator", action="store_true", help="run under Verilator instead of the simulator")
    parser.add_argument("--only", action="append", default=[], help="run only the named tests")
    parser.add_argument("--case", action="append", default=[], metavar="FILE",
                        help="run a case file outside the suites, on the seed that it gives")
    parser.add_argument("--boundary", action="store_true",
                        help="also compare the row and column outputs inside the design with the model")
    parser.add_argument("--tb-list", help="file list of the testbench and design, relative to the top")
    parser.add_argument("--build", action="append", default=[], metavar="KEY=VALUE",
                        help="set a build parameter of every test, over the test's own")
    parser.add_argument("--build-dir", default=os.path.join(ROOT, "build", "tests"))
    parser.add_argument("-j", "--jobs", type=int, default=0,
                        help="compile jobs for each Verilator build, 0 for every core")
    args = parser.parse_args()

    if args.tb_list:
        TB_LIST[0] = args.tb_list
    if args.boundary:
        BOUNDARY.append("+define+SOL_TB_BOUNDARY")
    suite = {"default": DEFAULT_SUITE, "throughput": THROUGHPUT_SUITE, "long": LONG_SUITE,
             "all": DEFAULT_SUITE + THROUGHPUT_SUITE + LONG_SUITE}[args.suite]
    BUILD_JOBS[0] = args.jobs
    unknown = sorted(set(args.only) - {entry["name"] for entry in suite})
    if unknown:
        log(f"no test named {', '.join(unknown)} in the {args.suite} suite")
        print("0 passed, 1 failed", flush=True)
        return 1
    if args.only:
        suite = [entry for entry in suite if entry["name"] in args.only]
    if args.case:
        # Run drawn cases on their own, for example those of dv/tests/make_random.py
        suite = []
        for path in args.case:
            with open(path) as handle:
                seed = int((yaml.safe_load(handle) or {}).get("seed", 1))
            name = os.path.splitext(os.path.basename(path))[0]
            suite.append(test(name, os.path.abspath(path), seed=seed))
    if args.build:
        overrides = {key: int(value) for key, _, value in (item.partition("=") for item in args.build)}
        suite = [dict(entry, build=dict(entry["build"], **overrides)) for entry in suite]
    issues = known_issues()
    build_root = os.path.join(args.build_dir, "verilator" if args.verilator else "sim")
    os.makedirs(build_root, exist_ok=True)

    passed = failed = 0
    known = []
    stale = []
    for number, entry in enumerate(suite, 1):
        log(f"[{number}/{len(suite)}] {entry['name']} ({entry['case']}, seed {entry['seed']}, "
            f"build {entry['build'] or 'default'})")
        try:
            ok, detail = run_one(entry, build_root, args.verilator)
        except Exception as error:  # a test that cannot run fails
            ok, detail = False, f"could not run: {error}"
        if ok:
            passed += 1
            log(f"  PASS {entry['name']}: {detail}")
            if entry["name"] in issues:
                stale.append(entry["name"])
        elif entry["name"] in issues:
            known.append(entry["name"])
            log(f"  KNOWN {entry['name']}: {detail} ({issues[entry['name']]})")
        else:
            failed += 1
            log(f"  FAIL {entry['name']}: {detail}")

    # Keep known issues out of the closing line, which counts only passed and unexpected failures
    if stale:
        log(f"passed although listed in dv/known_issues.txt: {', '.join(stale)}")
    if known:
        print(f"{len(known)} known issues failed as listed in dv/known_issues.txt: {', '.join(known)}", flush=True)
    print(f"{passed} passed, {failed} failed", flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
