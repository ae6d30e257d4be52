#!/usr/bin/env python3
# Mutant drawing

import argparse
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" >= ", " > "),
    (" > ", " >= "),
    (" < ", " <= "),
    (" + 1", " + 2"),
    (" - 1", " - 2"),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("!", ""),
    ("~", ""),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " & "),
]

# Test that each unit's mutants run against
TESTS = {
    "fe": "unit-fe",
    "itr": "unit-itr",
    "sync": "unit-sync",
    "eq2d": "unit-eq2d",
    "row": "unit-row",
    "sbuf": "unit-itc",
    "ram": "unit-itc",
    "itc": "unit-itc",
    "regs": "unit-regs",
    "iti": "unit-col",
    "col": "unit-col",
}

CONTROL_WORDS = re.compile(
    r"\b(state|valid|ready|count|slot|tag|round|pass|busy|full|empty|ptr|pointer|"
    r"start|last|first|done|owner|grant|req|head|tail|abort|fall|window|open)\w*",
    re.IGNORECASE,
)


def unit_of(path):
    name = path.stem
    for unit in ("fe", "itr", "sync", "eq2d", "sbuf", "ram", "row", "iti", "col",
                 "itc", "llr", "regs", "pass1d", "top"):
        if name == f"sol_{unit}" or name.startswith(f"sol_{unit}_"):
            return unit
    return "top"


def candidates():
    rows = []
    for path in sorted((ROOT / "rtl").glob("sol_*.sv")):
        if path.name == "sol_pkg.sv":
            continue
        in_checks = False
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            stripped = text.strip()
            if stripped.startswith("`ifndef SYNTHESIS"):
                in_checks = True
            if in_checks:
                if stripped.startswith("`endif"):
                    in_checks = False
                continue
            if not stripped or stripped.startswith("//"):
                continue
            if re.match(r"^(localparam|parameter|input|output|import|module|typedef|logic|`|for\b)", stripped):
                continue
            if "rst_n" in stripped or "genvar" in stripped:
                continue
            code = stripped.split("//")[0]
            for old, new in OPERATORS:
                if old in code and not (old == "!" and "!=" in code):
                    kind = "control" if CONTROL_WORDS.search(code) else "data"
                    rel = path.relative_to(ROOT)
                    rows.append((str(rel), number, unit_of(path), kind, old, new, code))
                    break
    return rows


def shuffled(lines, seed):
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 1000000"],
                            capture_output=True, check=True).stdout
    scratch = ROOT / "build" / "mutants"
    scratch.mkdir(parents=True, exist_ok=True)
    (scratch / "random_source").write_bytes(source)
    result = subprocess.run(["shuf", f"--random-source={scratch / 'random_source'}"],
                            input="\n".join(lines) + "\n", capture_output=True,
                            text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", default="solingen")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--add", choices=("control", "data"),
                        help="append --count rows of one kind to the existing table")
    args = parser.parse_args()
    if args.add:
        add_rows(args.add, args.count, args.seed)
        return
    if TABLE.exists():
        sys.exit("draw: the table exists already; use --add to append rows")

    rows = candidates()
    keyed = {f"{r[0]}:{r[1]}": r for r in rows}
    half = args.count // 2
    picked = []
    for kind, wanted in (("control", half), ("data", args.count - half)):
        keys = [k for k, r in keyed.items() if r[3] == kind]
        picked += [keyed[k] for k in shuffled(keys, args.seed)[:wanted]]
    print(f"draw: {len(rows)} candidate lines, {len(picked)} drawn")

    with TABLE.open("w") as table:
        table.write("# Deliberate test bugs. Each row is applied to a copy of the RTL, never to the product.\n")
        table.write("id\tfile\tline\tunit\tkind\told\tnew\ttest\n")
        for index, (path, number, unit, kind, old, new, code) in enumerate(picked, start=1):
            mutated = code.replace(old, new, 1)
            table.write(f"m{index:02d}\t{path}\t{number}\t{unit}\t{kind}\t{code}\t{mutated}\t{TESTS.get(unit, 'top')}\n")


def add_rows(kind, count, seed):
    """Append rows for lines that are gone, drawn from lines that no row uses yet."""
    lines = TABLE.read_text().splitlines()
    used = set()
    last = 0
    for line in lines:
        fields = line.split("\t")
        if re.match(r"^m\d+$", fields[0]):
            used.add(f"{fields[1]}:{fields[5]}")
            last = max(last, int(fields[0][1:]))
    keyed = {f"{r[0]}:{r[1]}": r for r in candidates() if r[3] == kind and f"{r[0]}:{r[6]}" not in used}
    picked = [keyed[k] for k in shuffled(list(keyed), seed)[:count]]
    print(f"draw: {len(keyed)} unused {kind} lines, {len(picked)} added")
    with TABLE.open("a") as table:
        for index, (path, number, unit, kind, old, new, code) in enumerate(picked, start=last + 1):
            mutated = code.replace(old, new, 1)
            table.write(f"m{index:02d}\t{path}\t{number}\t{unit}\t{kind}\t{code}\t{mutated}\t{TESTS.get(unit, 'top')}\n")


if __name__ == "__main__":
    main()
