#!/usr/bin/env python3
"""Gate-level simulation in Icarus"""

import os
import re
import subprocess
import sys
import time
from pathlib import Path

import cocotb_tools.runner as cocotb_runner
from cocotb_tools.check_results import get_results

ROOT = Path(__file__).resolve().parents[1]
SYN = Path(os.environ.get("BNV_GLS_SYN", ROOT / "build" / "syn"))
TOP = os.environ.get("BNV_GLS_TOP", "bnv_top")
RTL = os.environ.get("BNV_GLS_RTL", "0") == "1"
OUT = ROOT / "build" / "gls" / ("rtl" if RTL else TOP)
TOP_TESTS = ["ResetKnownTest", "IdleReadWriteTest"]

# OpenSTA and Icarus read no parameters on an instance of a netlist module, and a black box keeps
# those of the RTL (the same rule as in syn/synth.sh)
INSTANCE_PARAMETERS = re.compile(r"(\n\s*\\?[\w$]+)\s+#\(\s*(?:\.\w+\([^()]*\)\s*,?\s*)*\)")


def say(text):
    print(f"gls[{TOP}]: {text}", flush=True)


def config_lists():
    """Read the black-box lists of syn/config.mk."""
    text = (ROOT / "syn" / "config.mk").read_text().replace("\\\n", " ")
    return {match.group(1): match.group(2).split()
            for match in re.finditer(r"^BNV_BLACKBOXES_(\w+)\s*=(.*)$", text, re.M)}


def blocks_below(block, lists):
    """Return the block and every unit that its netlist leaves as a black box, recursively."""
    found = [block]
    for child in lists.get(block, []):
        found += [name for name in blocks_below(child, lists) if name not in found]
    return found


def netlist(block):
    return SYN / block / "results" / "asap7" / block / "base" / "1_2_yosys.v"


def write_if_changed(path, text):
    # Keep the file date when nothing changed, so that the runner skips the build
    if not path.exists() or path.read_text() != text:
        path.write_text(text)


def prepare_netlists(blocks):
    folder = OUT / "netlists"
    folder.mkdir(parents=True, exist_ok=True)
    files = []
    for block in blocks:
        path = folder / f"{block}.v"
        write_if_changed(path, INSTANCE_PARAMETERS.sub(r"\1", netlist(block).read_text()))
        files.append(path)
    return files


def prepare_harness():
    """Elaborate the top-level harness into plain Verilog, because Icarus cannot read the package.

    The clock gate's enable is set by the test and left undriven here, because Yosys turns its
    initial value into a constant driver.
    """
    raw = OUT / "harness_raw.v"
    script = "\n".join([
        f"read_slang -f {ROOT / 'rtl' / 'bnv_top.f'} {ROOT / 'dv' / 'tb' / 'bnv_tb_top.sv'} "
        "--top bnv_tb_top --blackboxed-module bnv_top",
        "hierarchy -top bnv_tb_top",
        "proc",
        "connect -unset clock_run",
        f"write_verilog -noattr {raw}",
    ])
    subprocess.run(["yosys", "-q", "-p", script], cwd=ROOT, check=True)
    harness = OUT / "bnv_tb_top.v"
    write_if_changed(harness, INSTANCE_PARAMETERS.sub(r"\1", raw.read_text()))
    return harness


def run_rtl():
    """Run the top-level gate-level tests on the Verilator build of the RTL."""
    OUT.mkdir(parents=True, exist_ok=True)
    say("elaborating the top-level harness with Yosys for its port list")
    os.environ["BNV_GLS_PORTS"] = str(prepare_harness())
    os.environ["BNV_GLS_TOP"] = "bnv_tb_top"
    sys.path.insert(0, str(ROOT / "dv" / "tests"))
    import test_top
    failed = []
    for test in TOP_TESTS:
        say(f"running {test} on the RTL in Verilator")
        try:
            test_top.run(test, "default", module="cocotb_gls")
            say(f"{test} passed")
        except AssertionError as error:
            say(f"{test} FAILED: {error}")
            failed.append(test)
    return 1 if failed else 0


def main():
    if RTL:
        return run_rtl()
    flow = Path(os.environ.get("FLOW_HOME", ""))
    cells_dir = flow / "platforms" / "asap7" / "verilog" / "stdcell"
    cells = sorted(cells_dir.glob("*RVT*.v")) + [cells_dir / "empty.v"]
    if not cells[-1].exists() or len(cells) < 2:
        say(f"FAILED, no ASAP7 cell models in {cells_dir} (set FLOW_HOME)")
        return 1

    # Find every netlist that the block needs
    blocks = blocks_below(TOP, config_lists())
    missing = [block for block in blocks if not netlist(block).is_file() or netlist(block).stat().st_size == 0]
    if missing:
        say(f"FAILED, no netlist for {' '.join(missing)} in {SYN} (run make synth)")
        return 1
    say(f"netlists of {' '.join(blocks)}")
    OUT.mkdir(parents=True, exist_ok=True)
    sources = prepare_netlists(blocks)
    macros = [ROOT / line.strip() for line in (ROOT / "syn" / "macros.f").read_text().split("\n") if line.strip()]

    # Simulate the top in the harness, and a unit alone on its own ports
    if TOP == "bnv_top":
        say("elaborating the top-level harness with Yosys")
        sources.append(prepare_harness())
        toplevel, ports, tests = "bnv_tb_top", OUT / "bnv_tb_top.v", TOP_TESTS
    else:
        toplevel, ports, tests = TOP, sources[0], ["UnitResetTest"]

    runner = cocotb_runner.get_runner("icarus")
    say(f"compiling {len(sources)} netlists with {len(cells)} cell model files in Icarus")
    start = time.monotonic()
    runner.build(sources=cells + macros + sources, hdl_toplevel=toplevel, build_dir=OUT, timescale=("1ns", "1ps"))
    say(f"compiled in {time.monotonic() - start:.0f} s")

    for path in (ROOT / "dv", ROOT / "dv" / "tests"):
        sys.path.insert(0, str(path))
    failed = []
    for test in tests:
        start = time.monotonic()
        say(f"running {test}")
        results = runner.test(test_module="cocotb_gls", hdl_toplevel=toplevel, hdl_toplevel_lang="verilog",
                              testcase=test, build_dir=OUT, test_dir=OUT,
                              extra_env={"BNV_GLS_PORTS": str(ports), "BNV_GLS_TOP": toplevel},
                              results_xml=str(OUT / f"results_{test}.xml"))
        total, errors = get_results(results)
        outcome = "passed" if total >= 1 and errors == 0 else "FAILED"
        say(f"{test} {outcome} in {time.monotonic() - start:.0f} s")
        if outcome != "passed":
            failed.append(test)
    if failed:
        say(f"FAILED: {' '.join(failed)}")
        return 1
    say("passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
