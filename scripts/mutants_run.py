#!/usr/bin/env python3
"""Apply each mutant to a copy of rtl/ and run its test against the copy."""

import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
SURVIVORS = ROOT / "dv" / "mutants" / "survivors.tsv"
MAX_WAIVED = 2
WORK = ROOT / "build" / "mutants"


def rows():
    for line in TABLE.read_text().split("\n"):
        if line and not line.startswith("#") and not line.startswith("id\t"):
            fields = line.split("\t")
            yield dict(zip(["id", "unit", "file", "line", "kind", "operator", "old", "new",
                            "test"], fields))


def apply(row, copy):
    """Write the mutated line into the copy; False when the line is gone."""
    path = copy / row["file"]
    if not path.exists():
        return False
    lines = path.read_text().split("\n")
    number = int(row["line"])

    # Follow the line when edits above it moved it
    matches = [i for i, text in enumerate(lines, start=1) if text.strip() == row["old"]]
    if not matches:
        return False
    number = min(matches, key=lambda i: abs(i - number))
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    path.write_text("\n".join(lines))
    return True


def run_one(row):
    """Run one mutant against its test in its own copy."""
    copy = WORK / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", copy / "rtl")
    print(f"mutant {row['id']} ({row['unit']}, {row['operator']}): {row['file']}:{row['line']}",
          flush=True)
    if not apply(row, copy):
        print(f"mutant {row['id']}: line gone", flush=True)
        return (row["id"], "line gone")
    lint = subprocess.run(
        ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
         "--top-module", "bnv_top", "-f", "rtl/bnv_top.f"],
        cwd=copy, capture_output=True, text=True)
    if lint.returncode != 0:
        print(f"mutant {row['id']}: does not build", flush=True)
        return (row["id"], "does not build")
    if not row["test"]:
        print(f"mutant {row['id']}: no test named", flush=True)
        return (row["id"], "no test")
    env = dict(os.environ, BNV_RTL_ROOT=str(copy), BNV_BUILD_ROOT=str(copy / "build"))
    test = subprocess.run(
        [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", row["test"]],
        cwd=ROOT, env=env, capture_output=True, text=True)
    tail = test.stdout.strip().split("\n")[-1] if test.stdout.strip() else ""
    if test.returncode == 1:
        verdict = "killed"
    elif test.returncode == 0:
        verdict = "survived"
    else:
        verdict = f"error (pytest exit {test.returncode})"
    print(f"mutant {row['id']}: {verdict} ({tail})", flush=True)
    return (row["id"], verdict)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", default="", help="comma-separated units to run (default all)")
    parser.add_argument("--ids", default="", help="comma-separated mutant ids to run")
    parser.add_argument("--jobs", type=int, default=1, help="mutants run at once")
    args = parser.parse_args()
    units = set(filter(None, args.units.split(",")))
    ids = set(filter(None, args.ids.split(",")))

    selected = [row for row in rows()
                if (not units or row["unit"] in units) and (not ids or row["id"] in ids)]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(run_one, selected))

    # Survivors proved equivalent or waived with a reason
    accepted = {}
    if SURVIVORS.exists():
        for line in SURVIVORS.read_text().split("\n"):
            if line and not line.startswith("#"):
                ident, kind, reason = line.split("\t", 2)
                accepted[ident] = (kind, reason)
    waived = [i for i, (kind, _) in accepted.items() if kind == "waived"]
    if len(waived) > MAX_WAIVED:
        print(f"mutants: {len(waived)} waivers, at most {MAX_WAIVED} allowed", flush=True)
        return 1
    for ident, verdict in results:
        if verdict == "survived" and ident in accepted:
            kind, reason = accepted[ident]
            label = "known issue" if kind == "open" else kind
            print(f"mutant {ident}: survivor, {label}: {reason}", flush=True)

    killed = sum(1 for _, v in results if v == "killed")
    survived = [i for i, v in results if v == "survived" and i not in accepted]
    errors = [i for i, v in results if v.startswith("error") or v == "no test"]
    excused = sum(1 for i, v in results if v == "survived" and i in accepted)
    print(f"mutants: {killed} killed, {excused} equivalent, waived or open, "
          f"{len(survived)} survived, {len(errors)} not run of {len(results)}", flush=True)
    if survived:
        print("mutants: survivors " + " ".join(survived), flush=True)
    return 1 if survived or errors else 0


if __name__ == "__main__":
    sys.exit(main())
