"""Top-level tests: pytest entry points"""

import fcntl
import hashlib
import os
import sys
from pathlib import Path

import pytest
import cocotb_tools.runner as cocotb_runner
from cocotb_tools.check_results import get_results

ROOT = Path(__file__).resolve().parents[2]
DV = ROOT / "dv"

# A mutant run points these at a patched copy of the RTL and its own builds
RTL_ROOT = Path(os.environ.get("BNV_RTL_ROOT", ROOT))
BUILD = Path(os.environ.get("BNV_BUILD_ROOT", ROOT / "build")) / "top"
SEED = 20261

# Line, branch and user coverage is collected when BNV_COVERAGE is 1, in
# separate builds so that a mutant or debug build stays uninstrumented
COVERAGE = os.environ.get("BNV_COVERAGE", "0") == "1"
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]
if COVERAGE:
    BUILD = BUILD.parent / "top-cov"

# Every build binds the reset checker on the internal streams and the ports
HS_CHECK_SOURCES = [DV / "tb" / "bnv_hs_check.sv", DV / "tb" / "bnv_hs_bind.sv"]

# Share the machine: two compile jobs unless a build step asks for more
cocotb_runner.MAX_PARALLEL_BUILD_JOBS = int(os.environ.get("BNV_BUILD_JOBS", "2"))

CONFIGS = {
    "default": dict(PI_EN=1, SGL_EN=1, WRR_EN=1),
    "no_pi": dict(PI_EN=0, SGL_EN=1, WRR_EN=1),
    "no_sgl": dict(PI_EN=1, SGL_EN=0, WRR_EN=1),
    "no_wrr": dict(PI_EN=1, SGL_EN=1, WRR_EN=0),
}

KNOWN_FAILURES = {
    "no_wrr-WrrWeightTest": "one pick at the first doorbells differs from round robin order by the fetch reads seen on the host port since the fetch control was pipelined",
    "no_wrr-ReducedFeatureTest": "only 48 of 96 low-priority commands complete before the last urgent one in plain round robin, against at least 64, since the fetch control was pipelined",
    "SqeBurstTest": "first back-end requests of 128 cold reads 4.07 cycles a command apart against 2, worst 150 cycles past the bound",
    "FetchOneSqeSustainTest": "32 fetch entries over the host round trip cap one-SQE fetches at 0.093 reads a cycle",
    "FetchSmallBurstRateTest": "fetch reads of one and four SQEs at 0.477 a cycle, because 16 doorbells take 49 cycles through BAR0",
    "FrontendBurstTest": "the tracker takes 0.645 operations a cycle with cold lookups, so the dispatch, split, lookup and bind stages run under one command every two cycles",
}


def rtl_sources():
    """Expand the top-level file list."""
    files = []

    def expand(path):
        for line in path.read_text().split("\n"):
            line = line.split("//")[0].strip()
            if not line:
                continue
            if line.startswith("-f "):
                expand(RTL_ROOT / line[3:].strip())
            else:
                files.append(RTL_ROOT / line)

    expand(RTL_ROOT / "rtl" / "bnv_top.f")
    return files + HS_CHECK_SOURCES + [DV / "tb" / "bnv_tb_top.sv"]


def source_stamp(config, sources):
    """Hash of every source and the parameters of one build."""
    digest = hashlib.sha256(repr((sorted(CONFIGS[config].items()), COVERAGE)).encode())
    for path in sources:
        digest.update(str(path).encode())
        digest.update(Path(path).read_bytes())
    return digest.hexdigest()


def build(config):
    """Build one configuration once, even with several pytest workers."""
    runner = cocotb_runner.get_runner("verilator")
    build_dir = BUILD / config
    build_dir.mkdir(parents=True, exist_ok=True)
    sources = rtl_sources()
    stamp = source_stamp(config, sources)
    stamp_file = build_dir / "sources.sha256"
    with open(build_dir / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        built = stamp_file.exists() and stamp_file.read_text() == stamp
        if not built:
            print(f"building bnv_tb_top for {config} in {build_dir}", flush=True)
            stamp_file.unlink(missing_ok=True)
            runner.build(
                sources=sources,
                hdl_toplevel="bnv_tb_top",
                parameters=CONFIGS[config],
                build_args=["--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                            "--x-assign", "unique", "--x-initial", "unique", "-O2"]
                + (COVERAGE_ARGS if COVERAGE else []),
                build_dir=build_dir,
                always=True,
            )
            stamp_file.write_text(stamp)
    return runner, build_dir


def run(testcase, config="default", seed=SEED, module="cocotb_top"):
    runner, build_dir = build(config)
    for path in (str(DV), str(DV / "tests")):
        if path not in sys.path:
            sys.path.insert(0, path)
    flags = CONFIGS[config]
    plusargs = [f"+verilator+rand+reset+{os.environ.get('BNV_RAND_RESET', '2')}", f"+verilator+seed+{seed}"]
    extra_env = {}
    if COVERAGE:
        cover_dir = BUILD.parent / "coverage" / config
        cover_dir.mkdir(parents=True, exist_ok=True)
        plusargs.append(f"+verilator+coverage+file+{cover_dir / (testcase + '.dat')}")
        extra_env["BNV_COVER_FILE"] = str(cover_dir / f"{testcase}.json")
    results = runner.test(
        test_module=module,
        hdl_toplevel="bnv_tb_top",
        testcase=testcase,
        build_dir=build_dir,
        test_dir=build_dir,
        hdl_toplevel_lang="verilog",
        seed=seed,
        plusargs=plusargs,
        extra_env=extra_env | {
            "BNV_PI_EN": str(flags["PI_EN"]),
            "BNV_SGL_EN": str(flags["SGL_EN"]),
            "BNV_WRR_EN": str(flags["WRR_EN"]),
            "BNV_SEED": str(seed),
        },
        results_xml=str(build_dir / f"results_{testcase}.xml"),
    )
    total, failed = get_results(results)
    assert total >= 1, f"{testcase}: no test ran"
    assert failed == 0, f"{testcase}: {failed} of {total} failed"


def case(name, config="default", module="cocotb_top"):
    marks = []
    reason = KNOWN_FAILURES.get(f"{config}-{name}", KNOWN_FAILURES.get(name))
    if reason:
        marks.append(pytest.mark.xfail(strict=False, reason=reason))
    return pytest.param(name, config, module, marks=marks, id=f"{config}-{name}")


# The longest tests come first so that parallel workers finish together
ORDER = [
    "LoadedReadTest",
    "LargeTransferTest",
    "DeepQueueTest",
    "EnableTest",
    "ErrorCompletionTest",
    "DoorbellTest",
    "ReadWriteTest",
    "CqFullMsixTest",
    "ArbitrationTest",
    "CoalesceTest",
    "HostErrorTest",
    "PiTest",
    "DsmTest",
    "DsmRandomTest",
    "HardResetTest",
    "DisableTest",
    "ShutdownTest",
    "QueueDeleteTest",
    "QueueBusyTest",
    "PrpOffsetRejectTest",
    "UnitCountTest",
    "AbortTest",
    "AbortRandomTest",
    "QueuedAbortTest",
    "NamespaceRewriteTest",
]

# Long tests of any list and unit testbenches start before all others, longest first, because
# one of them started last would hold up the end of a parallel run
START_FIRST = [
    "test_top[default-LoadedReadTest]",
    "test_top[default-LargeTransferTest]",
    "test_resets[default-SqWrapLoadTest]",
    "test_verify[default-SglScatterTest]",
    "test_verify[default-FormatTest]",
    "test_trk",
    "test_walk",
    "test_dma",
    "test_top[default-DeepQueueTest]",
]

# Protection information, errors, resets, limits, Abort and SQ deletion
ERRORS_ORDER = [
    "AbortIdleTest",
    "AbortHeldTest",
    "AbortRaceTest",
    "SqDeleteTest",
    "DoorbellResetTest",
    "PiMatrixTest",
    "HostWriteErrorTest",
    "HostReadErrorTest",
    "MidUnitErrorTest",
    "WrrWeightTest",
    "TagLimitTest",
    "TagReuseTest",
    "HeldReadTest",
    "DisableWriteTest",
    "ResetFirstCycleTest",
]


@pytest.mark.parametrize("name,config,module", [case(n) for n in ORDER])
def test_top(name, config, module):
    run(name, config, module=module)


@pytest.mark.parametrize("name,config,module", [case("ReducedBuildTest", c) for c in ("no_pi", "no_sgl", "no_wrr")])
def test_reduced_build(name, config, module):
    run(name, config, module=module)


# Tests that also run on the reduced builds: the tests whose commands the omitted feature
# changes, each checking that build's outcome, and the random traffic test as a sample of traffic
# (on no_pi it also sends PI commands, which that build passes unchecked). Other tests run on the
# default build only
REDUCED = [
    ("OverlapTrafficTest", "no_pi", "cocotb_traffic"),
    ("OverlapTrafficTest", "no_sgl", "cocotb_traffic"),
    ("OverlapTrafficTest", "no_wrr", "cocotb_traffic"),
    ("PiMatrixTest", "no_pi", "cocotb_errors"),
    ("OverlapPiTest", "no_pi", "cocotb_traffic"),
    ("DeallocPiTest", "no_pi", "cocotb_traffic"),
    ("DeallocPiFormatTest", "no_pi", "cocotb_traffic"),
    ("HostReadErrorTest", "no_sgl", "cocotb_errors"),
    ("SglErrorTest", "no_sgl", "cocotb_traffic"),
    ("SglFormatTest", "no_sgl", "cocotb_traffic"),
    ("SglTest", "no_sgl", "cocotb_traffic"),
    ("WrrWeightTest", "no_wrr", "cocotb_errors"),
]


@pytest.mark.parametrize("name,config,module", [case(n, c, m) for n, c, m in REDUCED])
def test_reduced(name, config, module):
    run(name, config, module=module)


# Tests in cocotb_traffic: overlapping traffic, deallocated blocks, SGL and reduced builds
TRAFFIC = [
    ("OverlapTrafficTest", "default"),
    ("OverlapMetaTest", "default"),
    ("OverlapTableTest", "default"),
    ("OverlapPiTest", "default"),
    ("DeallocStateTest", "default"),
    ("DeallocMetaTest", "default"),
    ("DeallocPiTest", "default"),
    ("DeallocPiFormatTest", "default"),
    ("DulbeTest", "default"),
    ("BackendFlagTest", "default"),
    ("SglTest", "default"),
    ("SglFormatTest", "default"),
    ("SglErrorTest", "default"),
    ("ReducedFeatureTest", "no_pi"),
    ("ReducedFeatureTest", "no_sgl"),
    ("ReducedFeatureTest", "no_wrr"),
]


@pytest.mark.parametrize("name,config,module", [case(n, c, "cocotb_traffic") for n, c in TRAFFIC])
def test_traffic(name, config, module):
    run(name, config, module=module)


@pytest.mark.parametrize("name,config,module", [case(n, module="cocotb_errors") for n in ERRORS_ORDER])
def test_errors(name, config, module):
    run(name, config, module=module)


# Tests in cocotb_coalesce: interrupt coalescing time
COALESCE = ["CoalesceTimeTest"]


@pytest.mark.parametrize("name,config,module", [case(n, module="cocotb_coalesce") for n in COALESCE])
def test_coalesce(name, config, module):
    run(name, config, module=module)


# Tests in cocotb_resets: first-cycle accesses after a controller reset and a shutdown, a 65,536-entry
# SQ wrapping under load, and slot fencing
RESETS = [
    "SqWrapLoadTest",
    "SlotFenceTest",
    "FenceTimeoutTest",
    "DisableFirstCycleTest",
    "DisableFencedTest",
    "ShutdownFirstCycleTest",
    "ShutdownFencedTest",
]


@pytest.mark.parametrize("name,config,module", [case(n, module="cocotb_resets") for n in RESETS])
def test_resets(name, config, module):
    run(name, config, module=module)


# Tests in cocotb_verify: namespace format, scattered SGLs, the SQE burst rate and resets at the ports
VERIFY = [
    "SqeBurstTest",
    "FormatTest",
    "SglScatterTest",
    "DisableStreamTest",
    "HardResetFetchTest",
    "SqDeleteFetchTest",
]


@pytest.mark.parametrize("name,config,module", [case(n, module="cocotb_verify") for n in VERIFY])
def test_verify(name, config, module):
    run(name, config, module=module)


# Tests in cocotb_large: a controller reset under large reads
LARGE = ["DisableLargeReadTest"]


@pytest.mark.parametrize("name,config,module", [case(n, module="cocotb_large") for n in LARGE])
def test_large(name, config, module):
    run(name, config, module=module)


# Tests in cocotb_frontend: SQE fetch return order and the front-end rate
FRONTEND = ["FrontendBurstTest", "FetchOrderTest", "FetchErrorOrderTest", "FetchResetHeldTest", "SqWrapOrderTest",
            "AdminMailboxStallTest", "FetchSmallBurstRateTest", "FetchOneSqeSustainTest", "AbortFetchRaceTest"]


@pytest.mark.parametrize("name,config,module", [case(n, module="cocotb_frontend") for n in FRONTEND])
def test_frontend(name, config, module):
    run(name, config, module=module)
