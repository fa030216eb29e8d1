#!/usr/bin/env python3
"""Apply each mutant to a copy of rtl/ and run its test against the copy."""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
SURVIVORS = ROOT / "dv" / "mutants" / "survivors.tsv"
MAX_WAIVED = 2
KINDS = ("equivalent", "waived", "open")
WORK = ROOT / "build" / "mutants"
TOP_TEST = "dv/tests/test_top.py::"


def rows():
    for line in TABLE.read_text().split("\n"):
        if line and not line.startswith("#") and not line.startswith("id\t"):
            fields = line.split("\t")
            row = dict(zip(["id", "unit", "file", "line", "kind", "operator", "old", "new",
                            "test", "case"], fields))
            row.setdefault("case", "")
            yield row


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


def run_measured(command, cwd, env, log, timeout=None):
    """Run a command with its output in log, and return its exit code and CPU seconds.

    The exit code is None when the command ran past timeout and was killed.
    """
    start = time.monotonic()
    with open(log, "w") as out:
        process = subprocess.Popen(command, cwd=cwd, env=env, stdout=out, stderr=subprocess.STDOUT,
                                   start_new_session=True)

        # Reap the process here, so that its rusage covers it and every child it waited for
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                break
            if timeout is not None and time.monotonic() - start > timeout:
                os.killpg(process.pid, signal.SIGKILL)
                pid, status, usage = os.wait4(process.pid, 0)
                process.returncode = status
                return None, usage.ru_utime + usage.ru_stime
            time.sleep(0.5)
    process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode, usage.ru_utime + usage.ru_stime


def build_top(row, env, log):
    """Build the top-level testbench of the copy once, apart from the test run."""
    config = re.search(r"\[(\w+)-", row["test"]).group(1)
    code = ("import sys; sys.path.insert(0, 'dv/tests'); import test_top; "
            f"test_top.build({config!r})")
    return run_measured([sys.executable, "-c", code], ROOT, env, log)


def build_reference(jobs):
    """Build the default top-level testbench from rtl/ once, so that ccache holds every object that a
    mutant copy shares with it. Returns the exit code and CPU seconds."""
    env = {key: value for key, value in os.environ.items()
           if key not in ("BNV_RTL_ROOT", "BNV_BUILD_ROOT")}
    env["BNV_BUILD_JOBS"] = str(2 * jobs)
    WORK.mkdir(parents=True, exist_ok=True)
    code = ("import sys; sys.path.insert(0, 'dv/tests'); import test_top; "
            "test_top.build('default')")
    return run_measured([sys.executable, "-c", code], ROOT, env, WORK / "reference-build.log")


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
    (copy / "dv").symlink_to(ROOT / "dv")
    print(f"mutant {ident} ({row['unit']}, {row['operator']}): {row['file']}:{row['line']}",
          flush=True)
    result = dict(id=ident, unit=row["unit"], verdict="", build_s=0.0, test_s=0.0, cpu_s=0.0,
                  note="")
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
        code, cpu = build_top(row, env, copy / "build.log")
    else:
        code, cpu = run_measured(
            ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
             "--top-module", "bnv_top", "-f", "rtl/bnv_top.f"], copy, env, copy / "build.log")
    result["build_s"] = time.time() - start
    result["cpu_s"] += cpu
    if code != 0:
        print(f"mutant {ident}: does not build (build/mutants/{ident}/build.log)", flush=True)
        return dict(result, verdict="does not build")

    # Run the catching test only, under a wall-clock limit that is never a kill. A row of a
    # unit testbench may name the one test of that bench that catches it
    if row["case"]:
        env["BNV_TESTCASE"] = row["case"]
        env["TRK_TESTCASE"] = row["case"]
    start = time.time()
    code, cpu = run_measured([sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider",
                              row["test"]], ROOT, env, copy / "test.log", timeout)
    result["test_s"] = time.time() - start
    result["cpu_s"] += cpu
    if code is None:
        print(f"mutant {ident}: timed out after {timeout} s", flush=True)
        return dict(result, verdict="timed out")
    output = (copy / "test.log").read_text(errors="replace").strip()
    tail = output.split("\n")[-1] if output else ""
    if code == 1 and failed_results(copy / "build", start) > 0:
        verdict = "killed"
    elif code == 1:
        verdict = "error (test failed with no failing test result)"
    elif code == 0:
        verdict = "survived"
    else:
        verdict = f"error (pytest exit {code})"
    test = row["test"].split("::", 1)[1] + (f" {row['case']}" if row["case"] else "")
    print(f"mutant {ident}: {verdict} by {test} in {result['build_s']:.0f} s build and "
          f"{result['test_s']:.0f} s test, {result['cpu_s']:.0f} s CPU ({tail})", flush=True)
    return dict(result, verdict=verdict)


def default_jobs():
    """One mutant per two cores, because each top-level build compiles with two jobs."""
    return max(1, (os.cpu_count() or 2) // 2)


def read_survivors():
    """Survivors proved equivalent, waived with a reason, or open."""
    accepted = {}
    if SURVIVORS.exists():
        for number, line in enumerate(SURVIVORS.read_text().split("\n"), start=1):
            if not line or line.startswith("#"):
                continue
            fields = line.split("\t", 2)
            if len(fields) != 3 or fields[1] not in KINDS or not fields[2].strip():
                raise ValueError(f"{SURVIVORS.name}:{number}: expected id, one of "
                                 f"{', '.join(KINDS)} and a reason, separated by tabs")
            accepted[fields[0]] = (fields[1], fields[2])
    return accepted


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
    try:
        accepted = read_survivors()
    except ValueError as error:
        print(f"mutants: FAILED, {error}", flush=True)
        return 1
    waivers = [i for i, (kind, _) in accepted.items() if kind == "waived"]
    if len(waivers) > MAX_WAIVED:
        print(f"mutants: FAILED, {len(waivers)} waivers, at most {MAX_WAIVED} allowed", flush=True)
        return 1

    selected = [row for row in rows()
                if (not units or row["unit"] in units) and (not ids or row["id"] in ids)]

    # Build the unmutated top-level testbench first, for the cache
    reference_cpu = 0.0
    if any(row["test"].startswith(TOP_TEST) for row in selected):
        print("mutants: building the default top-level testbench from rtl/ for the cache", flush=True)
        code, reference_cpu = build_reference(jobs)
        print(f"mutants: reference build {'done' if code == 0 else 'FAILED'}, {reference_cpu:.0f} s CPU "
              f"(build/mutants/reference-build.log)", flush=True)
        if code != 0:
            print("mutants: FAILED", flush=True)
            return 1

    # Start the top-level builds first, because they take longest
    selected.sort(key=lambda row: not row["test"].startswith(TOP_TEST))
    print(f"mutants: {len(selected)} rows, {jobs} at once", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        results = list(pool.map(lambda row: run_one(row, args.timeout), selected))

    # Keep a table of this run
    WORK.mkdir(parents=True, exist_ok=True)
    with open(WORK / "results.tsv", "w") as out:
        out.write("id\tunit\tverdict\tbuild_s\ttest_s\tcpu_s\tnote\n")
        for r in results:
            out.write(f"{r['id']}\t{r['unit']}\t{r['verdict']}\t{r['build_s']:.0f}\t"
                      f"{r['test_s']:.0f}\t{r['cpu_s']:.0f}\t{r['note']}\n")

    # Sort the survivors by their entry in the survivor list
    survivors = {kind: [] for kind in KINDS + ("unlisted",)}
    for r in results:
        if r["verdict"] != "survived":
            continue
        kind, reason = accepted.get(r["id"], ("unlisted", "no entry in survivors.tsv"))
        survivors[kind].append(r["id"])
        print(f"mutant {r['id']}: survivor, {kind}: {reason}", flush=True)
    for r in results:
        if r["verdict"] == "killed" and r["id"] in accepted:
            print(f"mutant {r['id']}: killed, but listed as {accepted[r['id']][0]} in "
                  f"survivors.tsv; remove its entry", flush=True)

    killed = sum(1 for r in results if r["verdict"] == "killed")
    stale = [r["id"] for r in results if r["verdict"] in ("line gone", "does not build")]
    errors = [r["id"] for r in results
              if r["verdict"] not in ("killed", "survived", "line gone", "does not build")]
    counts = ", ".join(f"{len(survivors[kind])} {kind}" for kind in survivors)
    print(f"mutants: {killed} killed, survivors {counts}, {len(stale)} to leave the table, "
          f"{len(errors)} not run, of {len(results)} rows", flush=True)
    print(f"mutants: {(reference_cpu + sum(r['cpu_s'] for r in results)) / 60:.1f} minutes of CPU time, "
          f"{reference_cpu / 60:.1f} of them in the reference build", flush=True)
    failing = survivors["open"] + survivors["unlisted"]
    if failing:
        print("mutants: open or unlisted survivors " + " ".join(failing), flush=True)
    if stale:
        print("mutants: rows whose line is gone or that do not build, to be removed from the "
              "table: " + " ".join(stale), flush=True)
    if errors:
        print("mutants: not run (time-out, error or no test): " + " ".join(errors), flush=True)
    failed = bool(failing or stale or errors)
    print("mutants: FAILED" if failed else "mutants: done", flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
