"""Command splitter testbench: pytest entry point"""

import os
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

TESTS = ("LastUnitEndFullDeletionTest", "LastUnitEndFullAbortTest", "SplitTest", "HeadCancelAbortTest",
         "HeadCancelDeletionTest", "RandomTest")
QUEUES = 4
CONTEXTS = 8


def seed():
    return int(os.environ.get("BNV_SEED", "1"))


def test_sched_ctl():
    # Share the machine: at most two compile jobs
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2

    here = Path(__file__).resolve().parent
    root = here.parents[2]
    # A mutant run points these at a patched copy of the sources
    rtl = Path(os.environ.get("BNV_RTL_ROOT", root))
    build = Path(os.environ.get("BNV_BUILD_ROOT", root / "build")) / "sched_ctl"
    sources = [rtl / "rtl/pkg/bnv_pkg.sv", rtl / "rtl/common/bnv_fifo.sv",
               rtl / "rtl/common/bnv_ram_sp_model.sv", rtl / "rtl/common/bnv_ram_sp.sv",
               rtl / "rtl/common/bnv_ram_1r1w.sv"]
    sources += [rtl / line.strip() for line in (rtl / "rtl/sched/sched.f").read_text().splitlines()
                if line.strip()]
    sources += [here / "tb_sched_ctl.vlt", here / "tb_sched_ctl.sv"]
    print(f"test_sched_ctl: building the splitter with {QUEUES} queues and {CONTEXTS} contexts",
          flush=True)
    # Cancel the runner's --public-flat-rw, with which the model evaluated all its logic again
    # whenever the bench drove an input. tb_sched_ctl.vlt makes public what the bench reaches
    runner = get_runner("verilator")
    runner.build(sources=sources, hdl_toplevel="tb_sched_ctl", build_dir=build,
                 parameters={"QUEUES": QUEUES, "CONTEXTS": CONTEXTS},
                 build_args=["--assert", "-Wno-fatal", "-Werror-USERERROR", "-j", "2",
                             "-Wno-UNUSEDPARAM", "--x-assign", "unique", "--x-initial", "unique",
                             "--no-public-flat-rw"],
                 always=False)
    testcase = os.environ.get("BNV_TESTCASE") or None
    results = runner.test(hdl_toplevel="tb_sched_ctl", test_module="cocotb_ctl", build_dir=build,
                          test_dir=build, seed=seed(), testcase=testcase,
                          plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed()}"],
                          extra_env={"PYTHONPATH": str(here), "BNV_SEED": str(seed()),
                                     "BNV_SCHED_QUEUES": str(QUEUES),
                                     "BNV_SCHED_CONTEXTS": str(CONTEXTS)})
    tests, failed = get_results(results)
    print(f"test_sched_ctl: {tests} tests, {failed} failed")
    expected = 1 if testcase else len(TESTS)
    assert tests >= expected and failed == 0
