#!/usr/bin/env python3
"""Apply each mutant to a copy of rtl/ and run its test against the copy."""

import argparse
import os
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", default="", help="comma-separated units to run (default all)")
    parser.add_argument("--ids", default="", help="comma-separated mutant ids to run")
    args = parser.parse_args()
    units = set(filter(None, args.units.split(",")))
    ids = set(filter(None, args.ids.split(",")))

    results = []
    for row in rows():
        if units and row["unit"] not in units:
            continue
        if ids and row["id"] not in ids:
            continue
        copy = WORK / row["id"]
        if copy.exists():
            shutil.rmtree(copy)
        copy.mkdir(parents=True)
        shutil.copytree(ROOT / "rtl", copy / "rtl")
        print(f"mutant {row['id']} ({row['unit']}, {row['operator']}): {row['file']}:{row['line']}",
              flush=True)
        if not apply(row, copy):
            print(f"mutant {row['id']}: line gone", flush=True)
            results.append((row["id"], "line gone"))
            continue
        lint = subprocess.run(
            ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
             "--top-module", "bnv_top", "-f", "rtl/bnv_top.f"],
            cwd=copy, capture_output=True, text=True)
        if lint.returncode != 0:
            print(f"mutant {row['id']}: does not build", flush=True)
            results.append((row["id"], "does not build"))
            continue
        if not row["test"]:
            print(f"mutant {row['id']}: no test named", flush=True)
            results.append((row["id"], "no test"))
            continue
        env = dict(os.environ, BNV_RTL_ROOT=str(copy), BNV_BUILD_ROOT=str(copy / "build"),
                   BNV_EXPECT_FAIL="1")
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
        results.append((row["id"], verdict))

    killed = sum(1 for _, v in results if v == "killed")
    survived = [i for i, v in results if v == "survived"]
    errors = [i for i, v in results if v.startswith("error") or v == "no test"]
    print(f"mutants: {killed} killed, {len(survived)} survived, {len(errors)} not run "
          f"of {len(results)}", flush=True)
    if survived:
        print("mutants: survivors " + " ".join(survived), flush=True)
    return 1 if survived or errors else 0


if __name__ == "__main__":
    sys.exit(main())
