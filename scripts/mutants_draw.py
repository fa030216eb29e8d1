#!/usr/bin/env python3
"""Draw mutant lines with shuf and pick each one's fault from a fixed list."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"

UNITS = ["regs", "arb", "cmd", "walk", "dma", "buf", "sched", "trk", "pi", "cpl", "exc"]

# Fixed fault operators, tried in this order
OPERATORS = [
    ("eq", r"==", "!="),
    ("ne", r"!=", "=="),
    ("land", r"&&", "||"),
    ("lor", r"\|\|", "&&"),
    ("add", r"(?<=\w|\)) \+ (?=\w|\()", " - "),
    ("sub", r"(?<=\w|\)) - (?=\w|\()", " + "),
    ("lt", r"(?<=\w|\)) < (?=\w|\()", " <= "),
    ("gt", r"(?<=\w|\)) > (?=\w|\()", " >= "),
    ("ge", r"(?<=\w|\)) >= (?=\w|\()", " > "),
    ("one", r"1'b1", "1'b0"),
    ("zero", r"1'b0", "1'b1"),
    ("not", r"!(?=[\w(])", ""),
    ("and", r"(?<=\w|\)) & (?=\w|\(|~|!)", " | "),
    ("or", r"(?<=\w|\)) \| (?=\w|\(|~|!)", " & "),
    ("fill", r"'0\b", "'1"),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|busy|pend|full|empty|count|credit|\bif\b|case|fence|stall|"
    r"squash|grant|take|pop|push|done|last|enable|stop|clear"
)
SKIP = re.compile(
    r"^\s*(//|logic\b|input\b|output\b|localparam\b|parameter\b|import\b|typedef\b|"
    r"module\b|endmodule|`|assert|cover|assume|\)|\(|end\b|begin\b|else\s*begin)"
)


def unit_files(unit):
    listing = ROOT / "rtl" / unit / f"{unit}.f"
    return [ROOT / line.strip() for line in listing.read_text().split("\n") if line.strip()]


def candidates(unit):
    """Lines of a unit's RTL that one operator can change, split by kind."""
    control, data = [], []
    for path in unit_files(unit):
        in_assert = False
        for number, text in enumerate(path.read_text().split("\n"), start=1):
            if "`ifndef SYNTHESIS" in text:
                in_assert = True
            if in_assert:
                if "`endif" in text:
                    in_assert = False
                continue
            code = text.split("//")[0]
            if not code.strip() or SKIP.match(code):
                continue
            if not any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                continue
            rel = path.relative_to(ROOT)
            entry = f"{unit}\t{rel}\t{number}"
            (control if CONTROL_WORDS.search(code) else data).append(entry)
    return control, data


def shuf(lines, count, seed):
    if not lines or count == 0:
        return []
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"],
                            capture_output=True, check=True).stdout
    # Feed the random source on stdin and the lines from a file
    tmp = ROOT / "build" / "mutants" / "draw.txt"
    tmp.parent.mkdir(parents=True, exist_ok=True)
    tmp.write_text("\n".join(lines) + "\n")
    out = subprocess.run(["shuf", "-n", str(count), "--random-source=/dev/stdin", str(tmp)],
                         input=source, capture_output=True, check=True).stdout.decode()
    return [line for line in out.split("\n") if line]


def mutate(path, number):
    """Apply the first operator from the fixed list that changes the line."""
    text = (ROOT / path).read_text().split("\n")[number - 1]
    code, sep, comment = text.partition("//")
    for name, pattern, repl in OPERATORS:
        if re.search(pattern, code):
            new = re.sub(pattern, repl, code, count=1) + sep + comment
            return name, text.strip(), new.strip()
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=20261)
    parser.add_argument("--tests", required=True,
                        help="file mapping each unit to the pytest node that runs its tests")
    parser.add_argument("--like", default="",
                        help="draw one line for each unit:kind pair given (comma separated), to "
                             "replace rows that left the table with lines of the same unit and kind")
    args = parser.parse_args()

    tests = {}
    for line in Path(args.tests).read_text().split("\n"):
        if line.strip() and not line.startswith("#"):
            unit, node = line.split(None, 1)
            tests[unit] = node.strip()

    existing = TABLE.read_text().split("\n") if TABLE.exists() else []
    rows = [line for line in existing if line and not line.startswith("#") and not line.startswith("id\t")]
    taken = {tuple(r.split("\t")[2:4]) for r in rows}
    # New rows continue after the highest id, including rows that left the table
    retired = TABLE.with_name("retired.tsv")
    retired_rows = [line for line in retired.read_text().split("\n")
                    if line and not line.startswith("#")] if retired.exists() else []
    start = max((int(r.split("\t")[0][1:]) for r in rows + retired_rows), default=0)

    picked = []
    if args.like:
        wanted = [pair.split(":") for pair in args.like.split(",")]
        args.count = len(wanted)
        print(f"mutants: drawing {args.count} lines like {args.like}, seed {args.seed}", flush=True)
        for unit in sorted({unit for unit, _ in wanted}):
            control, data = candidates(unit)
            pools = {"control": [c for c in control if tuple(c.split("\t")[1:3]) not in taken],
                     "data": [d for d in data if tuple(d.split("\t")[1:3]) not in taken]}
            for kind in ("control", "data"):
                count = sum(1 for u, k in wanted if u == unit and k == kind)
                picked += [(c, kind) for c in shuf(pools[kind], count, args.seed)]
    else:
        print(f"mutants: drawing {args.count} lines, seed {args.seed}", flush=True)
    per_unit = max(1, args.count // len(UNITS))
    for unit in [] if args.like else UNITS:
        control, data = candidates(unit)
        control = [c for c in control if tuple(c.split("\t")[1:3]) not in taken]
        data = [d for d in data if tuple(d.split("\t")[1:3]) not in taken]
        want_control = (per_unit + 1) // 2
        picked += [(c, "control") for c in shuf(control, want_control, args.seed)]
        picked += [(d, "data") for d in shuf(data, per_unit - want_control, args.seed)]
        print(f"mutants: {unit}: {len(control)} control and {len(data)} data candidates", flush=True)
    extra = args.count - len(picked)
    if extra > 0 and not args.like:
        control_pool, data_pool = [], []
        for unit in UNITS:
            control, data = candidates(unit)
            control_pool += [c for c in control if (c, "control") not in picked]
            data_pool += [d for d in data if (d, "data") not in picked]
        control_now = sum(1 for _, kind in picked if kind == "control")
        want_control = max(0, min(extra, args.count // 2 - control_now))
        picked += [(c, "control") for c in shuf(control_pool, want_control, args.seed + 1)]
        picked += [(d, "data") for d in shuf(data_pool, extra - want_control, args.seed + 2)]

    header = [
        "# Deliberate test bugs. Each row is one fault that scripts/mutants_run.py applies",
        "# to a copy of rtl/, never to the product, and runs against the named test. The case",
        "# column names the one test of a unit testbench that catches the row; without it the",
        "# whole testbench runs.",
        "id\tunit\tfile\tline\tkind\toperator\told\tnew\ttest\tcase",
    ]
    for index, (entry, kind) in enumerate(picked[: args.count], start=start + 1):
        unit, path, number = entry.split("\t")
        result = mutate(path, int(number))
        if result is None:
            continue
        name, old, new = result
        rows.append("\t".join([f"M{index:02d}", unit, path, number, kind, name, old, new,
                               tests.get(unit, ""), ""]))
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    TABLE.write_text("\n".join(header + rows) + "\n")
    print(f"mutants: {len(rows)} rows in {TABLE.relative_to(ROOT)}", flush=True)


if __name__ == "__main__":
    sys.exit(main())
