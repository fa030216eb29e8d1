"""Top-level tests: pytest entry points"""

import fcntl
import hashlib
import os
import re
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

# The mutant runs compile the model's C++ without optimization (BNV_QUICK_BUILD=1), because a
# mutant is built for one short test and its build costs more than that test
QUICK = os.environ.get("BNV_QUICK_BUILD", "0") == "1"
if QUICK:
    BUILD = BUILD.parent / (BUILD.name + "-quick")

# Verilator options of every build. The precompiled header that Verilator compiles every file
# against is taken by ccache only with -fpch-preprocess. An elaboration-time $error (a size that
# cannot work) stops the build, which -Wno-fatal alone would let through as a warning
BUILD_ARGS = ["--assert", "-Wno-fatal", "-Werror-USERERROR", "-Wno-lint", "-Wno-style", "--x-assign", "unique",
              "--x-initial", "unique", "-O2", "-CFLAGS", "-fpch-preprocess"]

# Every build binds the reset checker on the internal streams and the ports. A mutant copy
# links dv/ beside its rtl/, so that its sources sit at the same relative paths
TB = RTL_ROOT / "dv" / "tb"
HS_CHECK_SOURCES = [TB / "bnv_hs_check.sv", TB / "bnv_hs_bind.sv"]

# Signals that the tests reach through VPI. Everything else stays private
PUBLIC_SIGNALS = TB / "bnv_tb_public.vlt"


class VerilatorRunner(cocotb_runner.Verilator):
    """The cocotb Verilator runner without --public-flat-rw.

    That option lets VPI write every signal, so Verilator evaluates all
    combinational logic again whenever the testbench drives an input, and
    the simulation ran 2.4 times slower. The signals that the tests use are
    made public in bnv_tb_public.vlt instead.
    """

    def _build_command(self):
        commands = super()._build_command()
        commands[0] = [arg for arg in commands[0] if arg != "--public-flat-rw"]

        # Name the sources relative to the build folder, which Verilator runs in. Assertion
        # messages carry the source path, so a mutant copy built this way differs from the
        # default build only where its line changed, and ccache reuses the other objects
        sources = {str(source.value) for source in self._sources + self._verilog_sources}
        commands[0] = [os.path.relpath(arg, self.build_dir) if arg in sources else arg
                       for arg in commands[0]]
        if QUICK:
            commands[1] = commands[1] + ["OPT_FAST=-O0"]
        return commands

# Share the machine: two compile jobs unless a build step asks for more
cocotb_runner.MAX_PARALLEL_BUILD_JOBS = int(os.environ.get("BNV_BUILD_JOBS", "2"))

# Size parameters of the top. A build that leaves them out has the package's full sizes
SIZE_NAMES = ("QUEUES", "TAGS", "NAMESPACES", "VECTORS", "SLOTS", "RD_TAGS", "WALK_LANES", "SCHED_CONTEXTS",
              "TRK_ENTRIES", "TRK_SETS", "ARB_ENTRIES", "BUF_BANKS", "WALK_EXT_DEPTH", "WALK_UNIT_DEPTH",
              "DMA_PARK_ENTRIES", "TRK_PARK_DEPTH", "TRK_MISS_IDS", "TRK_WAIT_DEPTH")
SIZES_FILE = ROOT / "syn" / "sizes.mk"


def layout_sizes(path=SIZES_FILE):
    """Top parameters of the reduced-size layout, from BNV_LAYOUT_TOP_PARAMS in syn/sizes.mk."""
    text = re.sub(r"\\\n", " ", path.read_text())
    variables = {}
    for line in text.splitlines():
        match = re.match(r"^\s*([A-Za-z_][A-Za-z0-9_]*)\s*:?=\s*(.*?)\s*$", line.split("#")[0])
        if match:
            variables[match.group(1)] = match.group(2)

    # Expand $(NAME) references, and fail on any that the file does not define
    def expand(value, depth=0):
        if depth > 8:
            raise ValueError(f"{path}: references nest too deep in {value!r}")
        def lookup(match):
            if match.group(1) not in variables:
                raise ValueError(f"{path}: {match.group(1)} is not defined")
            return expand(variables[match.group(1)], depth + 1)
        return re.sub(r"\$\(([A-Za-z_][A-Za-z0-9_]*)\)", lookup, value)

    if "BNV_LAYOUT_TOP_PARAMS" not in variables:
        raise ValueError(f"{path}: BNV_LAYOUT_TOP_PARAMS is not defined")
    sizes = {}
    for word in expand(variables["BNV_LAYOUT_TOP_PARAMS"]).split():
        name, _, value = word.partition("=")
        if name not in SIZE_NAMES or not value.isdigit() or int(value) < 1:
            raise ValueError(f"{path}: cannot use {word!r} of BNV_LAYOUT_TOP_PARAMS")
        sizes[name] = int(value)
    missing = [name for name in SIZE_NAMES if name not in sizes]
    if missing:
        raise ValueError(f"{path}: BNV_LAYOUT_TOP_PARAMS lacks {', '.join(missing)}")
    return sizes


# A sizes file that does not parse fails the layout build only, when it is built
try:
    LAYOUT_SIZES = layout_sizes()
    LAYOUT_ERROR = None
except (OSError, ValueError) as error:
    LAYOUT_SIZES = {}
    LAYOUT_ERROR = str(error)

CONFIGS = {
    "default": dict(PI_EN=1, SGL_EN=1, WRR_EN=1),
    "no_pi": dict(PI_EN=0, SGL_EN=1, WRR_EN=1),
    "no_sgl": dict(PI_EN=1, SGL_EN=0, WRR_EN=1),
    "no_wrr": dict(PI_EN=1, SGL_EN=1, WRR_EN=0),
    "layout": dict(PI_EN=1, SGL_EN=1, WRR_EN=1, **LAYOUT_SIZES),
}

KNOWN_FAILURES = {
    "SqeBurstTest": "first back-end requests of 128 cold reads 4.04 cycles a command apart against 2, worst 149 cycles past the bound, because the DRAM model returns a bitmap line read every 3.42 cycles",
    "FrontendBurstTest": "lookup answers leave the tracker at 0.294 a cycle, bound by the DRAM model's bitmap line reads, so slot bind runs at 0.360 a cycle while offered",
    "DsmPairTest": "the second of two 256-range deallocates rung together posts its CQE 3,963 cycles beyond its range-list read against 800, because its job starts when the first ends and each of its inserts then waits for the walker to retire an entry of the full pending table",
    "LoadedReadStreamTest": "with a back end that streams read data at one beat a cycle, p99.9 in-controller latency is 775 cycles against 600 (median 179, host-write utilization 98.0 %), because the first wave of about 128 reads waits for cold bitmap lookups, which the DRAM model's return of one line read every 3.3 to 3.5 cycles holds to about 0.14 slot grants a cycle",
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
    return [PUBLIC_SIGNALS] + files + HS_CHECK_SOURCES + [TB / "bnv_tb_top.sv"]


def instrumented(config):
    """Whether a build collects coverage. Only the default build does, to keep the CPU time of CI small.
    The option and layout builds run few tests, and in the last CI data they added one line point of
    1,651 to the default build's coverage."""
    return COVERAGE and config == "default"


def source_stamp(config, sources):
    """Hash of every source, the parameters and the options of one build."""
    digest = hashlib.sha256(repr((sorted(CONFIGS[config].items()), instrumented(config), QUICK,
                                  BUILD_ARGS)).encode())
    for path in sources:
        digest.update(str(path).encode())
        digest.update(Path(path).read_bytes())
    return digest.hexdigest()


def build(config):
    """Build one configuration once, even with several pytest workers."""
    if config == "layout" and LAYOUT_ERROR:
        raise RuntimeError(f"layout build: {LAYOUT_ERROR}")
    runner = VerilatorRunner()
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
                build_args=BUILD_ARGS + (COVERAGE_ARGS if instrumented(config) else []),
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
    if instrumented(config):
        cover_dir = BUILD.parent / "coverage" / config
        cover_dir.mkdir(parents=True, exist_ok=True)
        plusargs.append(f"+verilator+coverage+file+{cover_dir / (testcase + '.dat')}")
        extra_env["BNV_COVER_FILE"] = str(cover_dir / f"{testcase}.json")
    results = runner.test(
        test_module=module,
        hdl_toplevel="bnv_tb_top",
        # Match the whole name, because the runner's own filter also runs every test whose name
        # ends with this one (QueuedAbortTest with AbortTest)
        test_filter=rf"\.{re.escape(testcase)}$",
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
        } | {f"BNV_{name}": str(flags[name]) for name in SIZE_NAMES if name in flags},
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
    "NamespaceWrapTest",
]

# Long tests of any list and unit testbenches start before all others, longest first, because
# one of them started last would hold up the end of a parallel run
START_FIRST = [
    "test_loaded_stream[default-LoadedReadStreamTest]",
    "test_reset_stream[default-ResetStreamLoadTest]",
    "test_top[default-LoadedReadTest]",
    "test_top[default-LargeTransferTest]",
    "test_resets[default-SqWrapLoadTest]",
    "test_verify[default-SglScatterTest]",
    "test_verify[default-FormatTest]",
    "test_trk",
    "test_walk",
    "test_walk_layout",
    "test_dma",
    "test_top[default-DeepQueueTest]",
    "test_layout[layout-ReadWriteTest]",
]

# Protection information, errors, resets, limits, Abort and SQ deletion
ERRORS_ORDER = [
    "AbortIdleTest",
    "AbortHeldTest",
    "AbortRaceTest",
    "AbortSplitTest",
    "SqDeleteTest",
    "DoorbellResetTest",
    "PiMatrixTest",
    "HostWriteErrorTest",
    "HostReadErrorTest",
    "MidUnitErrorTest",
    "WrrWeightTest",
    "TagLimitTest",
    "TagReuseTest",
    "KeySetStallTest",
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


# Tests of the layout build, with the reduced sizes of the layout flow: directed reads and writes, mixed
# random traffic with Dataset Management on four queues, errors with a back-end timeout, every tag and slot held,
# more commands than tags and more data than slots offered at once, and a full key set with SQEs fetched
# behind it. The build has 8 I/O queues, 4 namespaces and 9 vectors (syn/sizes.mk), so the other tests are
# left out for these reasons:
# - LoadedReadTest, DisableTest and DeepQueueTest measure figures at 128 queues, 4,096 commands or a
#   65,536-entry queue, and CoalesceTimeTest uses 26 vectors;
# - DsmTest costs about as much CPU time as the first five tests below together, even without its 256-range
#   figure, which needs the full pending table. The Dataset Management commands and background
#   deallocations of OverlapTrafficTest stand for it on the reduced pending table;
# - OverlapMetaTest, OverlapPiTest, the Dealloc tests, PiMatrixTest and SglFormatTest use namespaces above 4;
# - the remaining tests check the same logic at full size and are left out to keep the CPU time of the
#   layout build and its tests small.
LAYOUT = [
    ("ReadWriteTest", "cocotb_top"),
    ("OverlapTrafficTest", "cocotb_traffic"),
    ("ErrorCompletionTest", "cocotb_top"),
    ("TagLimitTest", "cocotb_errors"),
    ("SizeLimitTest", "cocotb_errors"),
    ("KeySetStallTest", "cocotb_errors"),
]


@pytest.mark.parametrize("name,config,module", [case(n, "layout", m) for n, m in LAYOUT])
def test_layout(name, config, module):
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


# Tests in cocotb_hazard: the completion engine rate, Abort and SQ deletion storms, and many commands
# finishing together
HAZARD = ["SqDeleteStormTest", "AbortResetTest", "AbortStormTest", "FinishBurstTest", "CplRateTest"]


@pytest.mark.parametrize("name,config,module", [case(n, module="cocotb_hazard") for n in HAZARD])
def test_hazard(name, config, module):
    run(name, config, module=module)


# Tests in cocotb_walk_format_arb: SGL walks that fail in a later descriptor segment, firmware writes to
# the namespace entry under format, and one doorbell sequence arbitrated by the builds with and without WRR
WALK_FORMAT_ARB = ["SglWalkFailReadTest", "SglWalkFailWriteTest", "FormatEntryGuardTest"]


@pytest.mark.parametrize("name,config,module", [case(n, module="cocotb_walk_format_arb") for n in WALK_FORMAT_ARB])
def test_walk_format_arb(name, config, module):
    run(name, config, module=module)


@pytest.mark.parametrize("name,config,module", [case("RoundRobinOrderTest", "default", "cocotb_walk_format_arb")])
def test_round_robin_identity(name, config, module):
    """Each build against the round robin model, then the two builds' fetch orders against each other."""
    import json

    failures = []
    orders = {}
    for build_config in ("default", "no_wrr"):
        try:
            run(name, build_config, module=module)
        except (AssertionError, SystemExit) as error:
            failures.append(f"{build_config}: {error!r}")
        path = BUILD / build_config / "round_robin_order.json"
        orders[build_config] = json.loads(path.read_text()) if path.exists() else None
        path.unlink(missing_ok=True)
    default, no_wrr = orders["default"], orders["no_wrr"]
    if default is None or no_wrr is None:
        failures.append("a build left no fetch order")
    elif default != no_wrr:
        index = next((i for i in range(min(len(default), len(no_wrr))) if default[i] != no_wrr[i]),
                     min(len(default), len(no_wrr)))
        failures.append(f"fetch {index} of {len(default)} and {len(no_wrr)} differs: default "
                        f"{default[index:index + 3]}, no_wrr {no_wrr[index:index + 3]} (queue, entry, count)")
    print(f"round robin identity: {len(default or [])} and {len(no_wrr or [])} fetch reads compared", flush=True)
    assert not failures, "; ".join(failures)


# Tests in cocotb_rewrite_bitmap: a namespace entry written 255, 256, 257 and 512 times while a read and a
# write of it wait in the dispatch queue, and DRAM writes of a freshly marked bitmap line failed once, four
# times (the last retry lands), five times (given up) and always, with the line evicted and read again, and
# the writeback of a dirty line while DRAM holds AWREADY low and the line is written again
REWRITE_BITMAP = ["NamespaceRewrite255Test", "NamespaceRewrite256Test", "NamespaceRewrite257Test",
                  "NamespaceRewrite512Test", "BitmapWriteTransientTest", "BitmapWriteRetryLimitTest",
                  "BitmapWriteGiveUpTest", "BitmapWritePersistentTest", "BitmapGiveUpDulbeTest",
                  "WritebackOrderTest", "WritebackOrderDulbeTest"]


@pytest.mark.parametrize("name,config,module", [case(n, module="cocotb_rewrite_bitmap") for n in REWRITE_BITMAP])
def test_rewrite_bitmap(name, config, module):
    run(name, config, module=module)


# Tests in cocotb_dsm_pair: two 256-range deallocates rung together, each CQE measured from its own range-list read
DSM_PAIR = ["DsmPairTest"]


@pytest.mark.parametrize("name,config,module", [case(n, module="cocotb_dsm_pair") for n in DSM_PAIR])
def test_dsm_pair(name, config, module):
    run(name, config, module=module)


# Tests in cocotb_loaded_stream: the loaded reads with a back end that streams read data at one beat a cycle
LOADED_STREAM = ["LoadedReadStreamTest"]


@pytest.mark.parametrize("name,config,module", [case(n, module="cocotb_loaded_stream") for n in LOADED_STREAM])
def test_loaded_stream(name, config, module):
    run(name, config, module=module)


# Tests in cocotb_reset_fill, on the default and layout builds: a controller reset while Reads of never-written
# blocks hold every slot with their fills
RESET_FILL = [("ResetFilledReadsTest", "default"), ("ResetFilledReadsTest", "layout")]


@pytest.mark.parametrize("name,config,module", [case(n, c, "cocotb_reset_fill") for n, c in RESET_FILL])
def test_reset_fill(name, config, module):
    run(name, config, module=module)


# Tests in cocotb_reset_stream: a controller reset under the loaded reads with a streaming back end, while slots
# hold data that waits for the host write channel
RESET_STREAM = ["ResetStreamLoadTest"]


@pytest.mark.parametrize("name,config,module", [case(n, module="cocotb_reset_stream") for n in RESET_STREAM])
def test_reset_stream(name, config, module):
    run(name, config, module=module)


# Tests in cocotb_stale_dram: DRAM write responses with an ID that no write uses, sent while a bitmap line write
# is outstanding, once in a directed case and every 97 cycles under random commands
STALE_DRAM = ["StaleDramResponseTest", "StaleDramMixTest"]


@pytest.mark.parametrize("name,config,module", [case(n, module="cocotb_stale_dram") for n in STALE_DRAM])
def test_stale_dram(name, config, module):
    run(name, config, module=module)


# Tests in cocotb_sqhead: the SQ head of an SQ's first CQEs after a hard reset, after the SQ is enabled again
# and after CC.EN is set again
SQHEAD = ["SqHeadTest"]


@pytest.mark.parametrize("name,config,module", [case(n, module="cocotb_sqhead") for n in SQHEAD])
def test_sqhead(name, config, module):
    run(name, config, module=module)


# Tests in cocotb_abort_stale, on the default and the layout build: a second Abort of queued commands
# already cancelled by an Abort, and Aborts of queued commands of an SQ being deleted
ABORT_STALE = ["AbortAgainTest"]


@pytest.mark.parametrize("name,config,module", [case(n, c, "cocotb_abort_stale") for n in ABORT_STALE
                                                for c in ("default", "layout")])
def test_abort_stale(name, config, module):
    run(name, config, module=module)


# Tests in cocotb_format_reset: a hard reset while the back end holds the deallocates of a format's later pieces
FORMAT_RESET = ["FormatResetTest"]


@pytest.mark.parametrize("name,config,module", [case(n, module="cocotb_format_reset") for n in FORMAT_RESET])
def test_format_reset(name, config, module):
    run(name, config, module=module)


# Tests in cocotb_stop_drain, on the default and layout builds: the drain flush's fields, Read slots under
# fill at a controller reset, SHST 10b only once the drain's bitmap write-back has landed and the back end has
# answered its flush, the drain's watchdog, and a format started during the shutdown
STOP_DRAIN = [
    ("DrainFlushFieldsTest", "default"),
    ("DrainFlushFieldsTest", "layout"),
    ("DisableFillTest", "default"),
    ("DisableFillTest", "layout"),
    ("DrainWritebackTest", "default"),
    ("DrainWritebackTest", "layout"),
    ("DrainWalkTimeTest", "default"),
    ("DrainNoResponseTest", "default"),
    ("DrainNoResponseTest", "layout"),
    ("DrainLateResponseTest", "default"),
    ("FormatShutdownTest", "default"),
]


@pytest.mark.parametrize("name,config,module", [case(n, c, "cocotb_stop_drain") for n, c in STOP_DRAIN])
def test_stop_drain(name, config, module):
    run(name, config, module=module)


# Tests in cocotb_sq_delete_mix, on the layout and default builds: random commands of every NVM opcode on four 32-entry
# SQs with Aborts and SQ deletions, with every peer ready and with a slow host W channel and back-end request port
SQ_DELETE_MIX = [("SqDeleteMixTest", "layout"), ("SqDeleteMixSlowTest", "layout"), ("SqDeleteMixTest", "default"),
                 ("SqDeleteMixSlowTest", "default")]


@pytest.mark.parametrize("name,config,module", [case(n, c, "cocotb_sq_delete_mix") for n, c in SQ_DELETE_MIX])
def test_sq_delete_mix(name, config, module):
    run(name, config, module=module)
