#!/usr/bin/env python3
# Mutant equivalence proofs

import argparse
import os
import pathlib
import shutil
import subprocess
import sys

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(HERE.parent))

import run_mutants  # noqa: E402


def script_of(name):
    for suffix in run_mutants.PROOFS:
        if (HERE / f"{name}{suffix}").exists():
            return HERE / f"{name}{suffix}"
    return None


def prove(row, script, build, jobs):
    work = build / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)

    # Copy the RTL twice and apply the mutant to the gate copy only
    for side in ("gold", "gate"):
        shutil.copytree(ROOT / "rtl", work / side / "rtl")
    reason = run_mutants.apply(row, work / "gate")
    if reason:
        print(f"equiv {row['id']}: mutant not applied, {reason}", flush=True)
        return False

    # Run from the copy, because the scripts name the sources by relative path
    shutil.copy(script, work / script.name)
    print(f"equiv {row['id']}: proving {row['file']}:{row['line']} with {script.name}", flush=True)
    if script.suffix == ".eqy":
        command = ["eqy", "-f", "-j", str(jobs), script.name]
        success = "Successfully proved designs equivalent"
    else:
        command = ["sby", "-f", script.name]
        success = "DONE (PASS"
    result = subprocess.run(command, cwd=work, capture_output=True, text=True)
    log = build / f"{row['id']}.log"
    log.write_text(result.stdout + result.stderr)
    proved = result.returncode == 0 and success in result.stdout
    print(f"equiv {row['id']}: {'proved' if proved else 'not proved, see ' + str(log)}", flush=True)
    return proved


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/equiv")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("ids", nargs="*")
    args = parser.parse_args()
    build = (ROOT / args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    rows = {r["id"]: r for r in run_mutants.read_rows()}
    ids = args.ids or sorted({p.stem for suffix in run_mutants.PROOFS for p in HERE.glob(f"m*{suffix}")})
    passed = failed = 0
    for name in ids:
        script = script_of(name)
        if name not in rows or script is None:
            print(f"equiv {name}: no such mutant or no proof script", flush=True)
            failed += 1
        elif prove(rows[name], script, build, args.jobs):
            passed += 1
        else:
            failed += 1
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
