"""Protection engine testbench: pytest entry point"""

import os
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

TESTS = ("crc_reference", "insert_then_check", "error_injection", "pass_through", "full_rate",
         "reset_under_traffic")


def test_pi():
    # Share the machine: at most two compile jobs
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2

    here = Path(__file__).resolve().parent
    root = here.parents[2]
    # A mutant run points these at a patched copy of the sources
    rtl = Path(os.environ.get("BNV_RTL_ROOT", root))
    build = (Path(os.environ.get("BNV_BUILD_ROOT", root / "build")) / "walk"
             / os.environ.get("BNV_BUILD_NAME", "pi"))
    sources = [rtl / "rtl/pkg/bnv_pkg.sv", rtl / "rtl/common/bnv_fifo.sv"]
    sources += [rtl / line.strip() for line in (rtl / "rtl/pi/pi.f").read_text().splitlines()
                if line.strip()]
    sources += [here / "tb_pi.vlt", here / "tb_pi.sv"]
    # Cancel the runner's --public-flat-rw, with which the model evaluated all its logic again
    # whenever the bench drove an input. tb_pi.vlt makes the harness public
    runner = get_runner("verilator")
    runner.build(sources=sources, hdl_toplevel="tb_pi", build_dir=build,
                 build_args=["--assert", "-Wno-fatal", "-Werror-USERERROR", "-j", "2", "--no-public-flat-rw"], always=True)
    selected = os.environ.get("BNV_TESTCASE")
    testcase = [selected] if selected else list(TESTS)
    results = runner.test(hdl_toplevel="tb_pi", test_module="cocotb_pi", build_dir=build,
                          test_dir=build, seed=int(os.environ.get("BNV_SEED", "1")),
                          testcase=testcase, extra_env={"PYTHONPATH": str(here)})
    count, failed = get_results(results)
    print(f"test_pi: {count} tests, {failed} failed")
    assert count == len(testcase) and failed == 0
