"""Data buffer testbench: pytest entry point"""

import os
import sys
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
import layout_sizes  # noqa: E402

TESTS = ("RateTest", "MixedTest", "CollisionTest", "BankMapTest", "AllocTest", "ResetTest",
         "StopTest")


def seed():
    return int(os.environ.get("BNV_SEED", "1"))


def test_buf():
    run_bench()


def test_buf_layout():
    """The same tests on the buffer at its layout sizes."""
    sizes = layout_sizes.unit_params("bnv_data_buf")
    run_bench(sizes["SLOTS"], sizes["BANKS"])


def run_bench(slots=None, banks=None):
    # Share the machine: at most two compile jobs
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2

    here = Path(__file__).resolve().parent
    root = here.parents[2]
    # A mutant run points these at a patched copy of the sources
    rtl = Path(os.environ.get("BNV_RTL_ROOT", root))
    build = Path(os.environ.get("BNV_BUILD_ROOT", root / "build")) / "buf"
    parameters = {}
    size_env = {}
    if slots is not None:
        print(f"test_buf: building the buffer with {slots} slots and {banks} data banks", flush=True)
        parameters = {"SLOTS": slots, "BANKS": banks}
        size_env = {"BNV_BUF_SLOTS": str(slots), "BNV_BUF_BANKS": str(banks)}
        build = build.with_name(f"buf_{slots}x{banks}")
    sources = [rtl / "rtl/pkg/bnv_pkg.sv", rtl / "rtl/common/bnv_ram_sp_model.sv",
               rtl / "rtl/common/bnv_ram_sp.sv"]
    sources += [rtl / line.strip() for line in (rtl / "rtl/buf/buf.f").read_text().splitlines()
                if line.strip()]
    sources += [here / "tb_buf.vlt", here / "tb_buf.sv"]
    # Cancel the runner's --public-flat-rw, with which the model evaluated all its logic again
    # whenever the bench drove an input. tb_buf.vlt makes public what the bench reaches
    runner = get_runner("verilator")
    runner.build(sources=sources, hdl_toplevel="tb_buf", build_dir=build, parameters=parameters,
                 build_args=["--assert", "-Wno-fatal", "-Werror-USERERROR", "-j", "2", "-Wno-UNUSEDPARAM",
                             "--x-assign", "unique", "--x-initial", "unique",
                             "--no-public-flat-rw"],
                 always=False)
    testcase = os.environ.get("BNV_TESTCASE") or None
    results = runner.test(hdl_toplevel="tb_buf", test_module="cocotb_buf", build_dir=build,
                          test_dir=build, seed=seed(), testcase=testcase,
                          plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed()}"],
                          extra_env={"PYTHONPATH": str(here), "BNV_SEED": str(seed()), **size_env})
    tests, failed = get_results(results)
    print(f"test_buf: {tests} tests, {failed} failed")
    expected = 1 if testcase else len(TESTS)
    assert tests >= expected and failed == 0
