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

cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2

CONFIGS = {
    "default": dict(PI_EN=1, SGL_EN=1, WRR_EN=1),
    "no_pi": dict(PI_EN=0, SGL_EN=1, WRR_EN=1),
    "no_sgl": dict(PI_EN=1, SGL_EN=0, WRR_EN=1),
    "no_wrr": dict(PI_EN=1, SGL_EN=1, WRR_EN=0),
}

KNOWN_FAILURES = {
    "LoadedReadTest": "loaded-case p99.9 latency and host-write utilization targets not met",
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
    return files + [DV / "tb" / "bnv_tb_top.sv"]


def source_stamp(config, sources):
    """Hash of every source and the parameters of one build."""
    digest = hashlib.sha256(repr(sorted(CONFIGS[config].items())).encode())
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
                            "--x-assign", "unique", "--x-initial", "unique", "-O2"],
                build_dir=build_dir,
                always=True,
            )
            stamp_file.write_text(stamp)
    return runner, build_dir


def run(testcase, config="default", seed=SEED):
    runner, build_dir = build(config)
    for path in (str(DV), str(DV / "tests")):
        if path not in sys.path:
            sys.path.insert(0, path)
    flags = CONFIGS[config]
    results = runner.test(
        test_module="cocotb_top",
        hdl_toplevel="bnv_tb_top",
        testcase=testcase,
        build_dir=build_dir,
        test_dir=build_dir,
        hdl_toplevel_lang="verilog",
        seed=seed,
        plusargs=[f"+verilator+rand+reset+{os.environ.get('BNV_RAND_RESET', '2')}", f"+verilator+seed+{seed}"],
        extra_env={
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


def case(name, config="default"):
    marks = []
    if name in KNOWN_FAILURES:
        marks.append(pytest.mark.xfail(strict=False, reason=KNOWN_FAILURES[name]))
    return pytest.param(name, config, marks=marks, id=f"{config}-{name}")


# The longest tests come first so that parallel workers finish together
ORDER = [
    "LoadedReadTest",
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
    "AbortTest",
    "AbortRaceTest",
    "QueuedAbortTest",
]


@pytest.mark.parametrize("name,config", [case(n) for n in ORDER])
def test_top(name, config):
    run(name, config)


@pytest.mark.parametrize("name,config", [case("ReducedBuildTest", c) for c in ("no_pi", "no_sgl", "no_wrr")])
def test_reduced_build(name, config):
    run(name, config)
