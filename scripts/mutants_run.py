#!/usr/bin/env python3
"""Apply each mutant to a copy of rtl/ and run its test against the copy."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
SURVIVORS = ROOT / "dv" / "mutants" / "survivors.tsv"
MAX_WAIVED = 2
WORK = ROOT / "build" / "mutants"
TOP_TEST = "dv/tests/test_top.py::"


def rows():
    for line in TABLE.read_text().split("\n"):
        if line and not line.startswith("#") and not line.startswith("id\t"):
            fields = line.split("\t")
            yield dict(zip(["id", "unit", "file", "line", "kind", "operator", "old", "new",
                            "test"], fields))


def apply(row, copy):
    """Write the mutated line into the copy and return a note, or None when the line is gone."""
    path = copy / row["file"]
    if not path.exists():
        return None
    lines = path.read_text().split("\n")
    number = int(row["line"])

    # Find the line by its text, because edits above it move it
    matches = [i for i, text in enumerate(lines, start=1) if text.strip() == row["old"]]
    if not matches:
        return None
    chosen = min(matches, key=lambda i: abs(i - number))
    note = f"line {chosen}"
    if len(matches) > 1:
        note += f", nearest of {len(matches)} lines with this text ({matches})"
    indent = lines[chosen - 1][: len(lines[chosen - 1]) - len(lines[chosen - 1].lstrip())]
    lines[chosen - 1] = indent + row["new"]
    path.write_text("\n".join(lines))
    return note


def build_top(row, env):
    """Build the top-level testbench of the copy once, apart from the test run."""
    config = re.search(r"\[(\w+)-", row["test"]).group(1)
    code = ("import sys; sys.path.insert(0, 'dv/tests'); import test_top; "
            f"test_top.build({config!r})")
    return subprocess.run([sys.executable, "-c", code], cwd=ROOT, env=env, capture_output=True,
                          text=True)


def failed_results(build_root, since):
    """Count failing test cases in the cocotb result files written after since."""
    failures = 0
    for xml in build_root.rglob("*.xml"):
        if xml.stat().st_mtime >= since:
            failures += xml.read_text(errors="replace").count("<failure")
    return failures


def run_one(row, timeout):
    """Run one mutant against its test in its own copy."""
    ident = row["id"]
    copy = WORK / ident
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", copy / "rtl")
    print(f"mutant {ident} ({row['unit']}, {row['operator']}): {row['file']}:{row['line']}",
          flush=True)
    result = dict(id=ident, unit=row["unit"], verdict="", build_s=0.0, test_s=0.0, note="")
    note = apply(row, copy)
    if note is None:
        print(f"mutant {ident}: line gone", flush=True)
        return dict(result, verdict="line gone")
    result["note"] = note
    if not row["test"]:
        print(f"mutant {ident}: no test named", flush=True)
        return dict(result, verdict="no test")

    # Check that the mutant builds before any test can count as a kill
    env = dict(os.environ, BNV_RTL_ROOT=str(copy), BNV_BUILD_ROOT=str(copy / "build"))
    start = time.time()
    if row["test"].startswith(TOP_TEST):
        build = build_top(row, env)
    else:
        build = subprocess.run(
            ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
             "--top-module", "bnv_top", "-f", "rtl/bnv_top.f"],
            cwd=copy, capture_output=True, text=True)
    result["build_s"] = time.time() - start
    if build.returncode != 0:
        (copy / "build.log").write_text(build.stdout + build.stderr)
        print(f"mutant {ident}: does not build (build/mutants/{ident}/build.log)", flush=True)
        return dict(result, verdict="does not build")

    # Run the catching test only, under a wall-clock limit that is never a kill
    start = time.time()
    try:
        test = subprocess.run(
            [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", row["test"]],
            cwd=ROOT, env=env, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired as expired:
        result["test_s"] = time.time() - start
        output = expired.stdout or b""
        (copy / "test.log").write_bytes(output if isinstance(output, bytes) else output.encode())
        print(f"mutant {ident}: timed out after {timeout} s", flush=True)
        return dict(result, verdict="timed out")
    result["test_s"] = time.time() - start
    (copy / "test.log").write_text(test.stdout + test.stderr)
    tail = test.stdout.strip().split("\n")[-1] if test.stdout.strip() else ""
    if test.returncode == 1 and failed_results(copy / "build", start) > 0:
        verdict = "killed"
    elif test.returncode == 1:
        verdict = "error (test failed with no failing test result)"
    elif test.returncode == 0:
        verdict = "survived"
    else:
        verdict = f"error (pytest exit {test.returncode})"
    print(f"mutant {ident}: {verdict} in {result['build_s']:.0f} s build and "
          f"{result['test_s']:.0f} s test ({tail})", flush=True)
    return dict(result, verdict=verdict)


def default_jobs():
    """One mutant per two cores, because each top-level build compiles with two jobs."""
    return max(1, (os.cpu_count() or 2) // 2)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", default="", help="comma-separated units to run (default all)")
    parser.add_argument("--ids", default="", help="comma-separated mutant ids to run")
    parser.add_argument("--jobs", type=int, default=0, help="mutants run at once (default nproc/2)")
    parser.add_argument("--timeout", type=int, default=1800,
                        help="wall-clock seconds for one test run")
    args = parser.parse_args()
    units = set(filter(None, args.units.split(",")))
    ids = set(filter(None, args.ids.split(",")))
    jobs = args.jobs or default_jobs()

    selected = [row for row in rows()
                if (not units or row["unit"] in units) and (not ids or row["id"] in ids)]

    # Start the top-level builds first, because they take longest
    selected.sort(key=lambda row: not row["test"].startswith(TOP_TEST))
    print(f"mutants: {len(selected)} rows, {jobs} at once", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        results = list(pool.map(lambda row: run_one(row, args.timeout), selected))

    # Keep a table of this run
    WORK.mkdir(parents=True, exist_ok=True)
    with open(WORK / "results.tsv", "w") as out:
        out.write("id\tunit\tverdict\tbuild_s\ttest_s\tnote\n")
        for r in results:
            out.write(f"{r['id']}\t{r['unit']}\t{r['verdict']}\t{r['build_s']:.0f}\t"
                      f"{r['test_s']:.0f}\t{r['note']}\n")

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
    for r in results:
        if r["verdict"] == "survived" and r["id"] in accepted:
            kind, reason = accepted[r["id"]]
            label = "known issue" if kind == "open" else kind
            print(f"mutant {r['id']}: survivor, {label}: {reason}", flush=True)

    killed = sum(1 for r in results if r["verdict"] == "killed")
    survived = [r["id"] for r in results if r["verdict"] == "survived" and r["id"] not in accepted]
    excused = sum(1 for r in results if r["verdict"] == "survived" and r["id"] in accepted)
    stale = [r["id"] for r in results if r["verdict"] in ("line gone", "does not build")]
    errors = [r["id"] for r in results
              if r["verdict"] not in ("killed", "survived", "line gone", "does not build")]
    print(f"mutants: {killed} killed, {excused} equivalent, waived or open, "
          f"{len(survived)} survived, {len(stale)} to leave the table, {len(errors)} not run "
          f"of {len(results)}", flush=True)
    if survived:
        print("mutants: survivors " + " ".join(survived), flush=True)
    if stale:
        print("mutants: rows whose line is gone or that do not build, to be removed from the "
              "table: " + " ".join(stale), flush=True)
    if errors:
        print("mutants: not run (time-out, error or no test): " + " ".join(errors), flush=True)
    return 1 if survived or stale or errors else 0


if __name__ == "__main__":
    sys.exit(main())
