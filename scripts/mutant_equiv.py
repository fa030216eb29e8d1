#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the product module with eqy."""

import argparse
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COMMON = ["rtl/pkg/bnv_pkg.sv", "rtl/common/bnv_fifo.sv", "rtl/common/bnv_ram_sp_model.sv",
          "rtl/common/bnv_ram_sp.sv", "rtl/common/bnv_ram_1r1w.sv"]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--id", required=True, help="mutant id from the table")
    parser.add_argument("--top", required=True, help="module that holds the mutated line")
    parser.add_argument("--blackbox", default="",
                        help="comma-separated modules compared as black boxes (RAM models)")
    args = parser.parse_args()

    row = None
    for line in TABLE.read_text().split("\n"):
        fields = line.split("\t")
        if fields and fields[0] == args.id:
            row = fields
    if row is None:
        print(f"equiv: no mutant {args.id}")
        return 2
    unit, path, old, new = row[1], row[2], row[6], row[7]

    work = ROOT / "build" / "eqy" / args.id
    if work.exists():
        shutil.rmtree(work)
    for side in ("gold", "gate"):
        (work / side).mkdir(parents=True)
        shutil.copytree(ROOT / "rtl", work / side / "rtl")
    target = work / "gate" / path
    lines = target.read_text().split("\n")
    hits = [i for i, text in enumerate(lines) if text.strip() == old]
    if not hits:
        print(f"equiv: {args.id} line gone")
        return 2
    number = min(hits, key=lambda i: abs(i + 1 - int(row[3])))
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + new
    target.write_text("\n".join(lines))

    # Read the unit's own files after the shared ones
    listing = (ROOT / "rtl" / unit / f"{unit}.f").read_text().split()
    sections = []
    for side in ("gold", "gate"):
        files = " ".join(f"{side}/{f}" for f in COMMON + listing)
        boxes = "".join(f"blackbox {name}\n" for name in filter(None, args.blackbox.split(",")))
        keep = "--keep-hierarchy " if boxes else ""
        sections.append(f"[{side}]\nread_slang {keep}{files} --top {args.top}\n{boxes}"
                        f"prep -top {args.top}\nmemory_map\n")
    # Try the quick SAT check on each partition before the SymbiYosys proof
    config = "\n".join(sections) + ("\n[strategy sat]\nuse sat\ndepth 5\n"
                                   "\n[strategy sby]\nuse sby\ndepth 2\nengine smtbmc yices\n")
    (work / "equiv.eqy").write_text(config)
    print(f"equiv: {args.id} ({path}) against {args.top}", flush=True)
    result = subprocess.run(["eqy", "-f", "equiv.eqy"], cwd=work, capture_output=True, text=True)
    (work / "eqy.log").write_text(result.stdout + result.stderr)
    proved = result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout
    print(f"equiv: {args.id} {'proved equivalent' if proved else 'NOT proved'}", flush=True)
    return 0 if proved else 1


if __name__ == "__main__":
    sys.exit(main())
