#!/usr/bin/env python3
"""Line and branch coverage of the RTL"""

import argparse
import fnmatch
import itertools
import json
import os
import re
import shlex
import subprocess
import sys
import time
from collections import defaultdict

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, ROOT)

from dv.model.known import known_issues  # noqa: E402

EXCLUSIONS = os.path.join(ROOT, "dv", "coverage", "exclusions.txt")
COVER_BIND = os.path.join("dv", "coverage", "sol_cover_top.sv")
FATAL_HOOK = os.path.join("dv", "coverage", "sol_cover_fatal.cpp")
RESULT = re.compile(r"^(\d+) passed, (\d+) failed\s*$", re.MULTILINE)
TARGET = 90.0
UNITS = ["sync", "row", "itc", "col", "itr", "regs", "fe", "eq2d"]
TOP_TESTS = ["single", "back_to_back", "gate_mid", "sync_fail", "merge_stall", "reset_mid", "fe_loops",
             "asperity_hangover", "stat_missing", "freeze_periodic", "retry_verdicts", "pressure_cut",
             "overrun_recover", "tracks_1", "gpr_target", "skew_late_mark", "skew_seek", "ta_window_2"]
BUILD_TESTS = ["tracks_2", "readers_2", "readers_2_tracks_1", "readers_4", "isi_mem_2", "isi_mem_3", "two_pass_w2", "windows_3",
               "windows_4", "windows_5", "windows_6", "two_pass_w7", "llr_w_5", "llr_w_7"]
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "-CFLAGS", "-DVL_USER_FATAL"]
VERILATE_FLAGS = ["--cc", "--exe", "--main", "--timing", "--assert", "--timescale", "1ns/1ps", "-Wno-fatal",
                  "-Wno-lint", "-Wno-style", "-O2", "--x-assign", "unique", "--x-initial", "unique",
                  "--output-split", "5000"]
# Compile the models without optimization, because -Os on the large generated functions of the
# instrumented top level costs far more time than the slower runs save
COMPILE_OPT = ["OPT_FAST=-O0", "OPT_SLOW=-O0"]
BRANCH_KINDS = ("if", "elsif", "else", "cond_then", "cond_else", "case", "default")
GAPS_SHOWN = 10
ERROR_LIMIT = "+verilator+error+limit+100000"


def log(message):
    print(f"coverage: {message}", flush=True)


def verilator():
    return shlex.split(os.environ.get("VERILATOR", "verilator"))


def verilator_coverage():
    tool = os.environ.get("VERILATOR_COVERAGE")
    if tool:
        return shlex.split(tool)
    first = verilator()[0]
    if os.sep in first:
        return [os.path.join(os.path.dirname(first), "verilator_coverage")]
    return ["verilator_coverage"]


class Model:
    """One coverage model: a testbench verilated with one set of defines."""

    def __init__(self, name, file_list, top, obj_dir, defines=(), extra=()):
        self.name = name
        self.obj_dir = obj_dir
        self.binary = os.path.join(obj_dir, "sim")
        self.stamp = os.path.join(obj_dir, "command.txt")
        self.log = os.path.join(obj_dir, "build.log")
        self.makefile = f"V{top}.mk"
        extra = [FATAL_HOOK] + list(extra)
        self.sources = ([os.path.join(ROOT, file_list)] + list_sources(file_list)
                        + [os.path.join(ROOT, e) for e in extra])
        self.command = (verilator() + VERILATE_FLAGS + COVERAGE_FLAGS + list(defines)
                        + ["-f", file_list] + extra + ["--top-module", top, "-Mdir", obj_dir, "-o", "sim"])
        self.compile = ["-C", obj_dir, "-f", self.makefile, "sim"] + COMPILE_OPT

    def signature(self):
        return shlex.join(self.command + ["make"] + self.compile)

    def up_to_date(self):
        if not (os.path.exists(self.binary) and os.path.exists(self.stamp)):
            return False
        with open(self.stamp) as handle:
            if handle.read() != self.signature():
                return False
        return all(os.path.getmtime(source) <= os.path.getmtime(self.binary) for source in self.sources)


def list_sources(file_list):
    found = []
    with open(os.path.join(ROOT, file_list)) as handle:
        for line in handle:
            words = line.split("//")[0].split()
            if len(words) == 2 and words[0] == "-f":
                found += list_sources(words[1])
            elif len(words) == 1 and not words[0].startswith(("+", "-")):
                found.append(os.path.join(ROOT, words[0]))
    return found


def build_key(build):
    return "_".join(f"{k}{v}" for k, v in sorted(build.items())) or "default"


def top_suite():
    from dv import run_tests

    return {entry["name"]: entry for entry in run_tests.DEFAULT_SUITE + run_tests.LONG_SUITE}


class Plan:
    """The models, stimuli and runs of one coverage run."""

    def __init__(self, args, build):
        self.build = build
        self.models = {}
        self.runs = []
        self.errors = []
        self.seed = args.seed
        for unit in args.units:
            file_list = os.path.join("dv", "unit", unit, "tb.f")
            name = f"vunit-{unit}"
            if not os.path.exists(os.path.join(ROOT, file_list)):
                self.errors.append((name, "no file list"))
                continue
            key = f"unit {unit}"
            out_dir = os.path.join(build, "unit", unit)
            self.models[key] = Model(key, file_list, f"sol_{unit}_tb", out_dir)
            self.runs.append(dict(name=name, model=key, out_dir=out_dir, top=None))
        suite = top_suite() if args.top else {}
        for name in args.top:
            entry = suite.get(name)
            if entry is None:
                self.errors.append((name, "not in the top-level suites"))
                continue
            key = f"top {build_key(entry['build'])}"
            if key not in self.models:
                from dv import run_tests

                defines = [f"+define+SOL_{k}={v}" for k, v in sorted(entry["build"].items())]
                self.models[key] = Model(key, run_tests.TB_LIST[0], "sol_tb",
                                         os.path.join(build, "top", "obj", build_key(entry["build"])),
                                         defines, [COVER_BIND])
            self.runs.append(dict(name=name, model=key, out_dir=os.path.join(build, "top", name), top=name))

    def result_path(self, run):
        return os.path.join(run["out_dir"], f"{run['name']}.result.json")


def make_recipe(words):
    return shlex.join(words).replace("$", "$$")


# Write one makefile that verilates and compiles the models, writes the stimuli and runs the tests,
# so that every step shares the same job slots and a test starts as soon as its model is built
def write_makefile(plan, args, stale):
    script = os.path.relpath(os.path.abspath(__file__), ROOT)
    python = ([sys.executable, script, "--build", plan.build, "--seed", str(args.seed), "--units"] + args.units
              + ["--top"] + args.top)
    text = [".PHONY: all", ""]
    order = defaultdict(list)
    for key, model in plan.models.items():
        target = "model-" + key.replace(" ", "-")
        order["top models" if key.startswith("top") else "unit models"].append(target)
        text.append(f".PHONY: {target}")
        if key not in stale:
            text += [f"{target}:", ""]
            continue
        log_path = model.log
        text += [f"{target}:",
                 f"\t@echo 'coverage: {key}: building coverage model'",
                 f"\t@mkdir -p {model.obj_dir} && date +%s > {model.obj_dir}/started",
                 f"\t@cd {ROOT} && {make_recipe(model.command)} > {log_path} 2>&1 || "
                 f"{{ echo 'coverage: {key}: verilation failed, see {os.path.relpath(log_path, ROOT)}'; exit 1; }}",
                 f"\t@$(MAKE) --no-print-directory {make_recipe(model.compile)} >> {log_path} 2>&1 || "
                 f"{{ echo 'coverage: {key}: compile failed, see {os.path.relpath(log_path, ROOT)}'; exit 1; }}",
                 f"\t@cp {model.stamp}.next {model.stamp}",
                 f"\t@echo \"coverage: {key}: built in $$(( $$(date +%s) - $$(cat {model.obj_dir}/started) )) s\"",
                 ""]
    runs = []
    for run in plan.runs:
        target = f"run-{run['name']}"
        needs = ["model-" + run["model"].replace(" ", "-")]
        if run["top"]:
            stimulus = f"stimulus-{run['name']}"
            text += [f".PHONY: {stimulus}", f"{stimulus}:",
                     f"\t@echo 'coverage: {run['name']}: writing stimulus and expected messages'",
                     f"\t@{make_recipe(python + ['--stimulus', run['name']])}", ""]
            order["stimuli"].append(stimulus)
            needs.append(stimulus)
        text += [f".PHONY: {target}", f"{target}: {' '.join(needs)}",
                 f"\t@echo 'coverage: {run['name']}: running'",
                 f"\t@{make_recipe(python + ['--run', run['name']])}",
                 ""]
        order["top runs" if run["top"] else "unit runs"].append(target)

    # Start the top-level models first, because they take longest and their runs follow
    targets = [target for group in ("top models", "stimuli", "top runs", "unit models", "unit runs")
               for target in order[group]]
    text.insert(1, f"all: {' '.join(targets)}")
    path = os.path.join(plan.build, "coverage.mk")
    with open(path, "w") as handle:
        handle.write("\n".join(text) + "\n")
    return path


# Write the stimulus and expected messages of one top-level test
def write_stimulus(plan, name):
    from dv import run_tests
    from dv.model import run_case

    run = next(run for run in plan.runs if run["name"] == name)
    entry = top_suite()[name]
    os.makedirs(run["out_dir"], exist_ok=True)
    with open(os.path.join(run["out_dir"], "model.log"), "w") as handle:
        stdout, sys.stdout = sys.stdout, handle
        try:
            run_case.build(os.path.join(run_tests.CASES, entry["case"]), run["out_dir"], entry["build"],
                           seed=entry["seed"])
        finally:
            sys.stdout = stdout


# Run one testbench and keep its coverage data and result
def run_one(plan, name, data_dir):
    run = next(run for run in plan.runs if run["name"] == name)
    model = plan.models[run["model"]]
    os.makedirs(run["out_dir"], exist_ok=True)
    if run["top"]:
        entry = top_suite()[name]
        with open(os.path.join(run["out_dir"], "plusargs.txt")) as handle:
            plusargs = shlex.split(entry["plusargs"]) + shlex.split(handle.read())
        command = [model.binary] + plusargs + [f"+verilator+seed+{entry['seed']}", "+verilator+rand+reset+2"]
    else:
        command = [model.binary, f"+verilator+seed+{plan.seed}"]
    data = os.path.join(data_dir, f"{name}.dat")
    ok, detail = run_test(command, data, os.path.join(run["out_dir"], f"{name}.log"))
    with open(plan.result_path(run), "w") as handle:
        json.dump(dict(ok=ok, detail=detail), handle)


# Run one test and keep its coverage data
def run_test(command, data, log_path):
    started = time.time()
    if os.path.exists(data):
        os.remove(data)

    # Keep running past a failed check, because a run that stops writes no coverage data
    command = command + [ERROR_LIMIT, f"+verilator+coverage+file+{data}"]
    with open(log_path, "w") as handle:
        done = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    with open(log_path) as handle:
        found = RESULT.findall(handle.read())
    ok = done.returncode == 0 and bool(found) and int(found[-1][1]) == 0 and int(found[-1][0]) > 0
    detail = f"{found[-1][0]} passed, {found[-1][1]} failed" if found else "no result line"
    detail += f", exit {done.returncode}, {time.time() - started:.0f} s"
    if not os.path.exists(data):
        ok = False
        detail += ", no coverage data"
    return ok, detail


# Build the models and run every test under one make, then collect the results
def run_all(plan, args, data_dir):
    stale = {key for key, model in plan.models.items() if not model.up_to_date()}
    for key, model in plan.models.items():
        if key in stale:
            for path in (model.binary, model.stamp):
                if os.path.exists(path):
                    os.remove(path)
            os.makedirs(model.obj_dir, exist_ok=True)
            with open(f"{model.stamp}.next", "w") as handle:
                handle.write(model.signature())
        else:
            log(f"{key}: coverage model is up to date")
    for run in plan.runs:
        if os.path.exists(plan.result_path(run)):
            os.remove(plan.result_path(run))
    makefile = write_makefile(plan, args, stale)

    # Give the inner make its own job slots, because the caller's are not passed to this script
    env = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    started = time.time()
    log(f"building {len(stale)} models and running {len(plan.runs)} tests with {args.jobs} jobs")
    subprocess.run(["make", "--no-print-directory", "-k", f"-j{args.jobs}", "-f", makefile, "all"], cwd=ROOT,
                   env=env)
    log(f"models built and tests run in {time.time() - started:.0f} s")

    results = [(name, False, error) for name, error in plan.errors]
    for run in plan.runs:
        model = plan.models[run["model"]]
        path = plan.result_path(run)
        if os.path.exists(path):
            with open(path) as handle:
                result = json.load(handle)
            results.append((run["name"], result["ok"], result["detail"]))
        elif not os.path.exists(model.binary):
            results.append((run["name"], False, f"build failed, see {os.path.relpath(model.log, ROOT)}"))
        else:
            results.append((run["name"], False, "could not run, see the log above"))
    return results


# Find the lines of a named function or task, or of the simulation-only blocks
def region_lines(path, name):
    spans = []
    with open(os.path.join(ROOT, path)) as handle:
        text = handle.read().splitlines()
    if name == "assertions":
        depth = 0
        for number, line in enumerate(text, 1):
            word = line.strip()
            if word.startswith("`ifndef SYNTHESIS") and depth == 0:
                depth, first = 1, number
            elif depth and word.startswith(("`ifdef", "`ifndef")):
                depth += 1
            elif depth and word.startswith("`endif"):
                depth -= 1
                if depth == 0:
                    spans.append((first, number))
        return spans
    start = re.compile(rf"\b(function|task)\b.*\b{re.escape(name)}\s*\(")
    for number, line in enumerate(text, 1):
        if start.search(line):
            for end in range(number, len(text) + 1):
                if re.match(r"\s*end(function|task)\b", text[end - 1]):
                    spans.append((number, end))
                    break
    return spans


def read_exclusions():
    rules = []
    with open(EXCLUSIONS) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            words = line.split(None, 1)
            if len(words) < 2:
                raise ValueError(f"exclusions.txt line {number} gives no reason")
            pattern, first, last = words[0], 0, sys.maxsize
            if "@" in pattern:
                pattern, name = pattern.split("@", 1)
                paths = [p for p in list_sources(os.path.join("rtl", "sol.f"))
                         if fnmatch.fnmatch(os.path.relpath(p, ROOT), pattern)]
                spans = [(os.path.relpath(p, ROOT), span) for p in paths
                         for span in region_lines(os.path.relpath(p, ROOT), name)]
                if not spans:
                    raise ValueError(f"exclusions.txt line {number}: {name} is not found in {pattern}")
                rules += [(path, first, last) for path, (first, last) in spans]
                continue
            if ":" in pattern:
                pattern, span = pattern.split(":", 1)
                first, _, last = span.partition("-")
                first = int(first)
                last = int(last) if last else first
            rules.append((pattern, first, last))
    return rules


def excluded(rules, path, line):
    return any(fnmatch.fnmatch(path, pattern) and first <= line <= last for pattern, first, last in rules)


# Collect lines and branches per RTL file from the merged lcov data
def read_info(path, rules):
    files = defaultdict(lambda: dict(lines={}, branches=defaultdict(int), skipped=0))
    current = None
    with open(path) as handle:
        for raw in handle:
            raw = raw.strip()
            if raw.startswith("SF:"):
                name = os.path.relpath(os.path.join(ROOT, raw[3:]), ROOT)
                current = files[name] if name.startswith("rtl" + os.sep) else None
            elif current is None:
                continue
            elif raw.startswith("DA:"):
                line, count = (int(x) for x in raw[3:].split(",")[:2])
                if excluded(rules, name, line):
                    current["skipped"] += 1
                else:
                    current["lines"][line] = max(current["lines"].get(line, 0), count)
            elif raw.startswith("BRDA:"):
                line, block, kind, count = raw[5:].split(",")
                if kind not in BRANCH_KINDS:
                    continue
                if not excluded(rules, name, int(line)):
                    key = (int(line), block, kind)
                    current["branches"][key] += 0 if count == "-" else int(count)
    return files


# Sum the user cover points by label over instances
def read_cover_points(path):
    points = defaultdict(int)
    with open(path) as handle:
        for raw in handle:
            if not raw.startswith("C '"):
                continue
            key, _, count = raw.rstrip().rpartition("' ")
            fields = dict(item.split("\x02", 1) for item in key[3:].split("\x01") if "\x02" in item)
            if fields.get("page", "").startswith("v_user"):
                points[fields.get("o", "?")] += int(count)
    return points


# Every cover point that the bound module declares
def declared_cover_points():
    with open(os.path.join(ROOT, COVER_BIND)) as handle:
        return set(re.findall(r"^\s*(COVER_\w+)\s*:", handle.read(), re.MULTILINE))


# A file of assigns and instances only gets no coverage points
def has_procedural_code(path):
    with open(os.path.join(ROOT, path)) as handle:
        return re.search(r"\b(always\w*|initial|function|task)\b", handle.read()) is not None


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def unit_of(path):
    stem = os.path.splitext(os.path.basename(path))[0]
    parts = stem.split("_")
    return parts[1] if len(parts) > 1 else stem


def gaps(name, data):
    missed = sorted({line for line, count in data["lines"].items() if count == 0}
                    | {line for (line, _, _), count in data["branches"].items() if count == 0})
    runs = []
    for line in missed:
        if runs and line - runs[-1][1] <= 2:
            runs[-1][1] = line
            runs[-1][2] += 1
        else:
            runs.append([line, line, 1])
    return [(points, name, first, last) for first, last, points in runs]


def report(files, out_path, runs, cover_points, rules):
    rows = []
    total = dict(lines=0, lines_hit=0, branches=0, branches_hit=0)
    by_unit = defaultdict(list)
    for name in sorted(files):
        data = files[name]
        lines = len(data["lines"])
        lines_hit = sum(1 for c in data["lines"].values() if c > 0)
        branches = len(data["branches"])
        branches_hit = sum(1 for c in data["branches"].values() if c > 0)
        if not lines and not branches:
            continue
        rows.append((name, lines_hit, lines, branches_hit, branches, data["skipped"]))
        total["lines"] += lines
        total["lines_hit"] += lines_hit
        total["branches"] += branches
        total["branches_hit"] += branches_hit
        by_unit[unit_of(name)] += gaps(name, data)

    line_pct = percent(total["lines_hit"], total["lines"])
    branch_pct = percent(total["branches_hit"], total["branches"])
    text = ["Line and branch coverage of the RTL", "",
            f"{'file':30} {'lines':>11} {'%':>6} {'branches':>11} {'%':>6} {'excluded':>8}"]
    for name, lines_hit, lines, branches_hit, branches, skipped in rows:
        text.append(f"{name:30} {f'{lines_hit}/{lines}':>11} {percent(lines_hit, lines):6.1f} "
                    f"{f'{branches_hit}/{branches}':>11} {percent(branches_hit, branches):6.1f} {skipped:>8}")
    measured = {row[0] for row in rows}
    unmeasured = [os.path.relpath(f, ROOT) for f in list_sources(os.path.join("rtl", "sol.f"))
                  if os.path.relpath(f, ROOT) not in measured and f.endswith(".sv") and not f.endswith("_pkg.sv")
                  and not excluded(rules, os.path.relpath(f, ROOT), sys.maxsize)]
    wiring = [name for name in unmeasured if not has_procedural_code(name)]
    unmeasured = [name for name in unmeasured if name not in wiring]
    for name in wiring:
        text.append(f"{name:30} {'no points':>11}")
    for name in unmeasured:
        text.append(f"{name:30} {'no data':>11}")
    line_count = f"{total['lines_hit']}/{total['lines']}"
    branch_count = f"{total['branches_hit']}/{total['branches']}"
    text.append(f"{'total':30} {line_count:>11} {line_pct:6.1f} {branch_count:>11} {branch_pct:6.1f}")
    verdict = "met" if line_pct >= TARGET and branch_pct >= TARGET and not unmeasured else "NOT met"
    text += ["", f"target {TARGET:.0f}% of lines and of branches: {verdict}"]
    if unmeasured:
        text.append(f"  files without data: {len(unmeasured)}, so the total is incomplete")
    if wiring:
        text.append(f"  files of assigns and instances only, which get no coverage points: {len(wiring)}")
    text.append("")

    text.append("Largest gaps per unit (missed lines and branches within two lines of each other)")
    for unit in sorted(by_unit):
        largest = sorted(by_unit[unit], key=lambda gap: (-gap[0], gap[1], gap[2]))[:GAPS_SHOWN]
        if not largest:
            continue
        text.append(f"  {unit}")
        for points, name, first, last in largest:
            span = f"{first}" if first == last else f"{first}-{last}"
            text.append(f"    {name}:{span}  {points} missed")
    text += ["", "Cover points (hits summed over tracks)"]
    labels = sorted(set(cover_points) | declared_cover_points())
    for label in labels:
        count = cover_points.get(label, 0)
        text.append(f"  {label:16} {count:>8}" + ("" if count else "  not hit"))
    missed = [label for label in labels if not cover_points.get(label)]
    text.append(f"  {len(labels) - len(missed)} of {len(labels)} hit")
    text += ["", "Runs"] + [f"  {name}: {'pass' if ok else 'FAIL'} ({detail})" for name, ok, detail in runs]

    with open(out_path, "w") as handle:
        handle.write("\n".join(text) + "\n")
    print("\n".join(text), flush=True)
    return line_pct, branch_pct, not unmeasured, missed


# A run is known to fail under its test's name, or as coverage-NAME when it fails only in this run
def is_known(name, issues):
    return any(key in issues for key in (name, name.replace("vunit-", "unit-"), f"coverage-{name}"))


def main():
    parser = argparse.ArgumentParser(description="Measure line and branch coverage of the RTL")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "coverage"))
    parser.add_argument("--units", nargs="*", default=UNITS, help="unit testbenches to run")
    parser.add_argument("--top", nargs="*", default=TOP_TESTS, help="top-level tests to run")
    parser.add_argument("--all-builds", action="store_true",
                        help="also run one test in every other build of the top-level suite")
    parser.add_argument("--jobs", type=int, default=2, help="job slots shared by the builds and the runs")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--keep", action="store_true", help="keep the data of runs not repeated now")
    parser.add_argument("--report-only", action="store_true", help="merge and report the data already there")
    parser.add_argument("--stimulus", help=argparse.SUPPRESS)
    parser.add_argument("--run", help=argparse.SUPPRESS)
    args = parser.parse_args()
    if args.all_builds:
        args.top += [name for name in BUILD_TESTS if name not in args.top]

    build = os.path.abspath(args.build)
    data_dir = os.path.join(build, "data")
    os.makedirs(data_dir, exist_ok=True)
    plan = Plan(args, build)

    # Steps of the inner make
    if args.stimulus:
        write_stimulus(plan, args.stimulus)
        return 0
    if args.run:
        run_one(plan, args.run, data_dir)
        return 0

    rules = read_exclusions()
    issues = known_issues()
    started = time.time()

    # Run the testbenches
    runs = []
    if not args.report_only:
        for old in os.listdir(data_dir) if not args.keep else []:
            os.remove(os.path.join(data_dir, old))
        runs = run_all(plan, args, data_dir)
        for name, ok, detail in runs:
            known = is_known(name, issues)
            log(f"{name}: {'pass' if ok else 'known issue' if known else 'FAIL'} ({detail})")
    # Keep the results of earlier runs whose data is kept
    results = os.path.join(data_dir, "runs.json")
    if os.path.exists(results) and (args.keep or args.report_only):
        with open(results) as handle:
            earlier = [tuple(run) for run in json.load(handle)]
        runs = [run for run in earlier if run[0] not in {name for name, _, _ in runs}] + runs
    with open(results, "w") as handle:
        json.dump(runs, handle)
    failed = sum(1 for name, ok, _ in runs
                 if not ok and not is_known(name, issues))

    # Merge the data and write lcov and annotated sources
    merged = os.path.join(build, "merged.dat")
    info = os.path.join(build, "merged.info")
    inputs = sorted(os.path.join(data_dir, f) for f in os.listdir(data_dir) if f.endswith(".dat"))
    if not inputs:
        log("no coverage data")
        print("0 passed, 1 failed", flush=True)
        return 1
    log(f"merging {len(inputs)} data files")
    subprocess.run(verilator_coverage() + ["--write", merged] + inputs, cwd=ROOT, check=True)
    subprocess.run(verilator_coverage() + ["--write-info", info, merged], cwd=ROOT, check=True)
    subprocess.run(verilator_coverage() + ["--annotate", os.path.join(build, "annotated"), merged], cwd=ROOT,
                   check=True, stdout=subprocess.DEVNULL)

    line_pct, branch_pct, complete, missed = report(read_info(info, rules), os.path.join(build, "report.txt"),
                                                    runs, read_cover_points(merged), rules)
    log(f"report in {os.path.relpath(os.path.join(build, 'report.txt'), ROOT)}, {time.time() - started:.0f} s")

    # Let a cover point that is not hit pass only where the known issues list it
    for label in missed:
        known = is_known(label, issues)
        log(f"{label}: not hit{', known issue' if known else ''}")
    all_hit = not [label for label in missed if not is_known(label, issues)]
    checks = [failed == 0, complete, line_pct >= TARGET, branch_pct >= TARGET, all_hit]
    print(f"{sum(checks)} passed, {len(checks) - sum(checks)} failed", flush=True)
    return 0 if all(checks) else 1


if __name__ == "__main__":
    sys.exit(main())
