#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the product module with eqy or a sequential miter."""

import argparse
import json
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COMMON = ["rtl/pkg/bnv_pkg.sv", "rtl/common/bnv_fifo.sv", "rtl/common/bnv_ram_sp_model.sv",
          "rtl/common/bnv_ram_sp.sv", "rtl/common/bnv_ram_1r1w.sv"]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--id", required=True, help="mutant id from the table")
    parser.add_argument("--top", required=True, help="module that holds the mutated line")
    parser.add_argument("--blackbox", default="",
                        help="comma-separated modules compared as black boxes (RAM models)")
    parser.add_argument("--miter", action="store_true",
                        help="prove with a sequential miter in SymbiYosys instead of eqy")
    parser.add_argument("--relate", action="append", default=[], metavar="REG=EXPR",
                        help="miter: relate register REG of both copies by EXPR instead of equality")
    parser.add_argument("--param", action="append", default=[], metavar="NAME=VALUE",
                        help="miter: parameter of both copies")
    parser.add_argument("--define", action="append", default=[], metavar="NAME=VALUE",
                        help="miter: macro for both copies")
    parser.add_argument("--reset", default="rst_n", help="miter: active-low reset input")
    parser.add_argument("--depth", type=int, default=2, help="miter: induction depth")
    parser.add_argument("--engine", default="smtbmc bitwuzla", help="miter: sby engine")
    args = parser.parse_args()

    row = None
    for line in TABLE.read_text().split("\n"):
        fields = line.split("\t")
        if fields and fields[0] == args.id:
            row = fields
    if row is None:
        print(f"equiv: no mutant {args.id}")
        return 2
    unit, path, old, new = row[1], row[2], row[6], row[7]

    work = ROOT / "build" / ("miter" if args.miter else "eqy") / args.id
    if work.exists():
        shutil.rmtree(work)
    for side in ("gold", "gate"):
        (work / side).mkdir(parents=True)
        shutil.copytree(ROOT / "rtl", work / side / "rtl")
    target = work / "gate" / path
    lines = target.read_text().split("\n")
    hits = [i for i, text in enumerate(lines) if text.strip() == old]
    if not hits:
        print(f"equiv: {args.id} line gone")
        return 2
    number = min(hits, key=lambda i: abs(i + 1 - int(row[3])))
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + new
    target.write_text("\n".join(lines))

    # Read the unit's own files after the shared ones
    listing = (ROOT / "rtl" / unit / f"{unit}.f").read_text().split()
    if args.miter:
        return run_miter(args, work, path, listing)
    sections = []
    for side in ("gold", "gate"):
        files = " ".join(f"{side}/{f}" for f in COMMON + listing)
        boxes = "".join(f"blackbox {name}\n" for name in filter(None, args.blackbox.split(",")))
        keep = "--keep-hierarchy " if boxes else ""
        sections.append(f"[{side}]\nread_slang {keep}{files} --top {args.top}\n{boxes}"
                        f"prep -top {args.top}\nmemory_map\n")
    # Try the quick SAT check on each partition before the SymbiYosys proof
    config = "\n".join(sections) + ("\n[strategy sat]\nuse sat\ndepth 5\n"
                                   "\n[strategy sby]\nuse sby\ndepth 2\nengine smtbmc yices\n")
    (work / "equiv.eqy").write_text(config)
    print(f"equiv: {args.id} ({path}) against {args.top}", flush=True)
    result = subprocess.run(["eqy", "-f", "equiv.eqy"], cwd=work, capture_output=True, text=True)
    (work / "eqy.log").write_text(result.stdout + result.stderr)
    proved = result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout
    print(f"equiv: {args.id} {'proved equivalent' if proved else 'NOT proved'}", flush=True)
    return 0 if proved else 1


def registers(work, files, top, read_options):
    """List the flops and memory words of the flattened module and its ports."""
    command = (f"read_slang {read_options} {' '.join(files)} --top {top}; prep -top {top}; "
               "flatten; opt_clean; write_json design.json")
    result = subprocess.run(["yosys", "-q", "-p", command], cwd=work, capture_output=True,
                            text=True)
    if result.returncode != 0:
        raise RuntimeError(result.stdout + result.stderr)
    module = json.loads((work / "design.json").read_text())["modules"][top]

    # Name every flop bit by a visible net, preferring names without a hierarchy prefix
    flop_bits = set()
    memories = []
    for cell in module["cells"].values():
        if "dff" in cell["type"]:
            flop_bits.update(b for b in cell["connections"]["Q"] if isinstance(b, int))
        elif cell["type"].startswith("$mem"):
            memid = cell["parameters"]["MEMID"].lstrip("\\")
            offset = int(cell["parameters"]["OFFSET"], 2)
            size = int(cell["parameters"]["SIZE"], 2)
            memories += [f"{memid}[{offset + i}]" for i in range(size)]
    names = sorted(((n, v) for n, v in module["netnames"].items() if not v.get("hide_name")),
                   key=lambda item: (item[0].count("."), item[0]))
    covered = set()
    terms = []
    for name, net in names:
        if name.startswith("$") or "\\" in name:
            continue
        bits = net["bits"]
        runs = []
        for index, bit in enumerate(bits):
            if bit in flop_bits and bit not in covered:
                if runs and runs[-1][1] == index - 1:
                    runs[-1][1] = index
                else:
                    runs.append([index, index])
        for low, high in runs:
            covered.update(bits[low:high + 1])
            whole = low == 0 and high == len(bits) - 1
            offset = net.get("offset", 0)
            terms.append(name if whole else f"{name}[{high + offset}:{low + offset}]")
    missing = flop_bits - covered
    ports = {name: (port["direction"], len(port["bits"])) for name, port in module["ports"].items()}
    return terms + memories, missing, ports


def run_miter(args, work, path, listing):
    """Run the original and the mutant side by side and prove every output equal."""
    top = args.top
    text = (work / "gate" / path).read_text()
    if not re.search(rf"^module {top}\b", text, re.M):
        print(f"equiv: {path} does not hold module {top}")
        return 2
    (work / "gate" / path).write_text(re.sub(rf"^module {top}\b", f"module {top}_mutant", text,
                                             flags=re.M))
    defines = " ".join(f"-D{d}" for d in args.define)
    params = " ".join(f"-G {p}" for p in args.param)
    read_options = f"-DSYNTHESIS -DFORMAL {defines} {params}"
    files = [f"gold/{f}" for f in COMMON + listing]
    terms, missing, ports = registers(work, files, top, read_options)
    if missing:
        print(f"equiv: {len(missing)} flop bits of {top} have no visible name")
        return 2
    related = dict(item.split("=", 1) for item in args.relate)
    for name in related:
        if name not in terms:
            print(f"equiv: {name} is not a register of {top}")
            return 2
    print(f"equiv: {args.id} miter of {top}, {len(terms)} registers and words, "
          f"{len(related)} related by hand", flush=True)

    # Build the miter: shared inputs, reset in the first cycle, both copies from one state
    lines = ["// Mutant miter", "", "module mutant_miter #("]
    lines += [",\n".join(f"    parameter {p.split('=')[0]} = {p.split('=')[1]}" for p in args.param)
              or "    parameter int unsigned UNUSED = 0"]
    lines += [") (", "    input logic clk,"]
    inputs = [n for n, (d, _) in ports.items() if d == "input" and n != "clk"]
    outputs = [n for n, (d, _) in ports.items() if d == "output"]
    lines += [",\n".join(f"    input logic [{ports[n][1] - 1}:0] {n}" for n in inputs), ");", ""]
    lines += ["  logic started_r = 1'b0;", "", "  always_ff @(posedge clk) begin",
              "    started_r <= 1'b1;", "  end", ""]
    for n in outputs:
        lines.append(f"  logic [{ports[n][1] - 1}:0] gold_{n};")
        lines.append(f"  logic [{ports[n][1] - 1}:0] gate_{n};")
    overrides = "".join(f"      .{p.split('=')[0]}({p.split('=')[0]}),\n" for p in args.param)
    for side, module in (("gold", top), ("gate", f"{top}_mutant")):
        lines.append("")
        lines.append(f"  {module} #(\n{overrides.rstrip().rstrip(',')}\n  ) {side} (" if overrides
                     else f"  {module} {side} (")
        conns = ["      .clk(clk)"]
        for n in inputs:
            value = f"{n} && started_r" if n == args.reset else n
            conns.append(f"      .{n}({value})")
        conns += [f"      .{n}({side}_{n})" for n in outputs]
        lines.append(",\n".join(conns))
        lines.append("  );")
    lines += ["", "  always_comb begin", "    if (!started_r) begin"]
    lines += [f"      assume (gold.{t} == gate.{t});" for t in terms]
    lines += ["    end else begin"]
    lines += [f"      assert (gold_{n} == gate_{n});" for n in outputs]
    for t in terms:
        if t in related:
            lines.append(f"      assert ({related[t]});")
        else:
            lines.append(f"      assert (gold.{t} == gate.{t});")
    lines += ["    end", "  end", "", "endmodule", ""]
    (work / "miter.sv").write_text("\n".join(lines))

    sby = f"""[options]
mode prove
depth {args.depth}

[engines]
{args.engine}

[script]
read_slang {read_options} {' '.join(files)} gate/{path} miter.sv --top mutant_miter
prep -top mutant_miter
memory_map
opt -fast

[files]
gold
gate
miter.sv
"""
    (work / "miter.sby").write_text(sby)
    print(f"equiv: {args.id} proving {top} against {top}_mutant ({args.engine}, depth "
          f"{args.depth})", flush=True)
    result = subprocess.run(["sby", "-f", "miter.sby"], cwd=work, capture_output=True, text=True)
    (work / "miter.log").write_text(result.stdout + result.stderr)
    status = (work / "miter" / "status").read_text().split()[0] if (
        work / "miter" / "status").exists() else "ERROR"
    seconds = re.search(r"Elapsed clock time \[H:MM:SS \(secs\)\]: \S+ \((\d+)\)", result.stdout)
    proved = result.returncode == 0 and status == "PASS"
    print(f"equiv: {args.id} {'proved equivalent (unbounded)' if proved else 'NOT proved'} "
          f"{status} {seconds.group(1) if seconds else '?'}s", flush=True)
    return 0 if proved else 1


if __name__ == "__main__":
    sys.exit(main())
