"""Per-test CPU time record"""

import fcntl
import os
import resource
import sys
import time
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[1]
RECORD = Path(os.environ.get("BNV_BUILD_ROOT", ROOT / "build")) / "test_cpu.tsv"


def cpu_seconds(who):
    usage = resource.getrusage(who)
    return usage.ru_utime + usage.ru_stime


def pytest_collection_modifyitems(items):
    # Move the long tests that the top-level list names to the front
    top = sys.modules.get("test_top")
    first = getattr(top, "START_FIRST", [])
    rank = {name: index for index, name in enumerate(first)}
    items.sort(key=lambda item: rank.get(item.name, len(first)))


def pytest_sessionstart(session):
    # Start a new record in the controller only, because xdist workers share it
    if not hasattr(session.config, "workerinput"):
        RECORD.parent.mkdir(parents=True, exist_ok=True)
        RECORD.write_text("test\tcpu_s\twall_s\n")


@pytest.hookimpl(hookwrapper=True)
def pytest_runtest_call(item):
    # Count the simulator and compiler processes that the test waited for
    start_children = cpu_seconds(resource.RUSAGE_CHILDREN)
    start_self = cpu_seconds(resource.RUSAGE_SELF)
    start_wall = time.monotonic()
    yield
    cpu = (cpu_seconds(resource.RUSAGE_CHILDREN) - start_children
           + cpu_seconds(resource.RUSAGE_SELF) - start_self)
    wall = time.monotonic() - start_wall
    with open(RECORD, "a") as record:
        fcntl.flock(record, fcntl.LOCK_EX)
        record.write(f"{item.nodeid}\t{cpu:.1f}\t{wall:.1f}\n")


def pytest_terminal_summary(terminalreporter):
    if not RECORD.exists():
        return
    rows = []
    for line in RECORD.read_text().splitlines()[1:]:
        name, cpu, wall = line.split("\t")
        rows.append((float(cpu), float(wall), name))
    if not rows:
        return

    # Print the tests by CPU time, largest first
    terminalreporter.section("CPU time per test")
    for cpu, wall, name in sorted(rows, reverse=True):
        terminalreporter.write_line(f"{cpu:8.1f} s cpu {wall:8.1f} s wall  {name}")
    total = sum(cpu for cpu, _, _ in rows)
    terminalreporter.write_line(f"{total:8.1f} s cpu in {len(rows)} tests ({RECORD})")
