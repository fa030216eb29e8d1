"""PRP and SGL walker testbench: pytest entry points"""

import os
import sys
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
import layout_sizes  # noqa: E402

TESTS = ("prp1_only", "prp1_prp2", "prp_list_chain", "prp_list_page_cross_offset",
         "metadata_layouts", "many_interleaved", "invalid_offsets", "list_read_error",
         "sgl_odd_blocks", "sgl_bit_buckets", "sgl_segment_chains", "sgl_errors",
         "dsm_range_list", "stop_under_traffic", "stop_request_pacing", "psdt_ignored_without_sgl",
         "context_and_unit_same_cycle", "sgl_data_block_no_stall", "list_read_overlap",
         "reset_under_traffic", "many_commands_random_return", "list_read_rate",
         "sgl_descriptor_count", "sgl_scatter", "sgl_block_read_once",
         "sgl_failed_block_read", "sgl_invalid_type_mid_unit", "sgl_empty_run_bound",
         "prp_chain_pointer_read_error", "sgl_small_descriptor_rate", "stop_boundary",
         "sgl_metadata_between_prp_units", "sgl_list_read_error_later_units")
TESTS_WITHOUT_SGL = ("prp1_only", "prp1_prp2", "prp_list_chain", "prp_list_page_cross_offset",
                     "invalid_offsets", "psdt_ignored_without_sgl")
# Reduced sizes of the layout come from syn/sizes.mk (BNV_LAYOUT_PARAMS_bnv_walker). The rate
# tests measure the full-size walker's figures, which one lane cannot reach
RATE_TESTS = ("sgl_data_block_no_stall", "list_read_overlap", "list_read_rate",
              "sgl_small_descriptor_rate")
TESTS_LAYOUT = tuple(name for name in TESTS if name not in RATE_TESTS)


def run_walker(name, sgl_en, tests, sizes=None):
    # Share the machine: at most two compile jobs
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2

    here = Path(__file__).resolve().parent
    root = here.parents[2]
    # A mutant run points these at a patched copy of the sources
    rtl = Path(os.environ.get("BNV_RTL_ROOT", root))
    build = (Path(os.environ.get("BNV_BUILD_ROOT", root / "build")) / "walk"
             / os.environ.get("BNV_BUILD_NAME", name))
    sources = [rtl / "rtl/pkg/bnv_pkg.sv", rtl / "rtl/common/bnv_fifo.sv",
               rtl / "rtl/common/bnv_ram_1r1w.sv"]
    sources += [rtl / line.strip() for line in (rtl / "rtl/walk/walk.f").read_text().splitlines()
                if line.strip()]
    sources.insert(0, here / "bnv_walker.vlt")
    # Cancel the runner's --public-flat-rw, with which the model evaluated all its logic again
    # whenever the bench drove an input. bnv_walker.vlt makes the walker's ports public
    runner = get_runner("verilator")
    runner.build(sources=sources, hdl_toplevel="bnv_walker", build_dir=build,
                 parameters={"SGL_EN": sgl_en, **(sizes or {})},
                 build_args=["--assert", "-Wno-fatal", "-Werror-USERERROR", "-j", "2", "--no-public-flat-rw"], always=True)
    selected = os.environ.get("BNV_TESTCASE")
    testcase = selected.split(",") if selected else list(tests)
    results = runner.test(hdl_toplevel="bnv_walker", test_module="cocotb_walk", build_dir=build,
                          test_dir=build, seed=int(os.environ.get("BNV_SEED", "1")),
                          testcase=testcase,
                          extra_env={"PYTHONPATH": str(here), "BNV_SGL_EN": str(sgl_en),
                                     "BNV_WALK_TAGS": str((sizes or {}).get("TAGS", 4096)),
                                     "BNV_WALK_LANES": str((sizes or {}).get("LANES", 8))})
    count, failed = get_results(results)
    print(f"{name}: {count} tests, {failed} failed")
    assert count == len(testcase) and failed == 0


def test_walk():
    run_walker("walker", 1, TESTS)


def test_walk_without_sgl():
    run_walker("walker_nosgl", 0, TESTS_WITHOUT_SGL)


def test_walk_layout():
    run_walker("walker_layout", 1, TESTS_LAYOUT, layout_sizes.unit_params("bnv_walker"))
