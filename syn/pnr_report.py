#!/usr/bin/env python3
"""Read the layout reports of each unit and fail on any violation."""

import pathlib
import re
import sys

CHECK_KEYS = [
    "nets", "unrouted_nets", "cells", "cell_area_um2", "macros", "macro_area_um2",
    "core_area_um2", "utilization_pct", "done",
] + [f"{corner}_{kind}_{figure}_ps" for corner in ("WC", "BC") for kind in ("setup", "hold")
     for figure in ("wns", "tns")]


def read_check(path):
    values = {}
    for line in path.read_text().splitlines():
        match = re.fullmatch(r"(\w+) (-?[0-9.]+(?:e[-+]?[0-9]+)?)", line.strip())
        if not match:
            raise ValueError(f"unparsed line in {path.name}: {line!r}")
        values[match.group(1)] = float(match.group(2))
    missing = [key for key in CHECK_KEYS if key not in values]
    if missing:
        raise ValueError(f"{path.name} lacks {' '.join(missing)}")
    return values


def read_drc(logs, reports):
    """Return the violation count of the last detailed route pass."""
    counts = re.findall(r"Number of violations = (\d+)", (logs / "5_2_route.log").read_text())
    if not counts:
        raise ValueError("no violation count in 5_2_route.log")
    listed = (reports / "5_route_drc.rpt").read_text().count("violation type")
    if listed != int(counts[-1]):
        raise ValueError(f"5_route_drc.rpt lists {listed} violations, the log {counts[-1]}")
    return listed


def read_load(path):
    loads = [float(value) for value in re.findall(r"load average: ([0-9.]+)", path.read_text())]
    if not loads:
        raise ValueError("no load samples")
    return f"{min(loads):.1f}-{max(loads):.1f} (mean {sum(loads) / len(loads):.1f})"


def unit_row(out, unit):
    """Return the figures and the violations of one unit."""
    folder = out / unit
    status = (folder / "status").read_text().split()
    if status[0] == "oversize":
        return None, [f"over 40,000 cells after synthesis ({status[-1]}), too large to lay out"]
    if status[0] != "done":
        return None, [f"flow {status[0]}, see build/pnr/{unit}/flow.log"]
    base = pathlib.Path("asap7") / unit / "base"
    check = read_check(folder / "check.txt")
    drc = read_drc(folder / "logs" / base, folder / "reports" / base)
    seconds, kib = (folder / "time.txt").read_text().split()[-2:]
    sizes = (folder / "sizes.txt").read_text().split()
    if not sizes:
        raise ValueError("sizes.txt is empty")
    row = dict(check, drc=drc, minutes=float(seconds) / 60, gib=int(kib) / 2**20,
               load=read_load(folder / "load.txt"),
               sizes="full" if sizes == ["full"] else
               " ".join(f"{name}={value}" for name, value in zip(sizes[::2], sizes[1::2])))
    faults = []
    if check["unrouted_nets"]:
        faults.append(f"{check['unrouted_nets']:.0f} unrouted nets")
    if drc:
        faults.append(f"{drc} DRC violations")
    for corner in ("WC", "BC"):
        for kind in ("setup", "hold"):
            if check[f"{corner}_{kind}_wns_ps"] < 0:
                faults.append(f"negative {kind} slack at {corner}")
    return row, faults


def main():
    out = pathlib.Path(sys.argv[1])
    units = sys.argv[2:]
    print(f"{'unit':<18} {'nets':>7} {'open':>4} {'drc':>4} {'WC setup':>16} {'BC setup':>16} "
          f"{'WC hold':>8} {'BC hold':>8} {'cells':>6} {'cell um2':>9} {'macro um2':>9} "
          f"{'util':>5} {'min':>6} {'GiB':>5}  load")
    failed = []
    for unit in units:
        try:
            row, faults = unit_row(out, unit)
        except (OSError, ValueError, IndexError) as error:
            row, faults = None, [f"report missing or unparsed: {error}"]
        if row:
            print(f"{unit:<18} {row['nets']:>7.0f} {row['unrouted_nets']:>4.0f} {row['drc']:>4} "
                  f"{row['WC_setup_wns_ps']:>7.1f}/{row['WC_setup_tns_ps']:<8.1f} "
                  f"{row['BC_setup_wns_ps']:>7.1f}/{row['BC_setup_tns_ps']:<8.1f} "
                  f"{row['WC_hold_wns_ps']:>8.1f} {row['BC_hold_wns_ps']:>8.1f} "
                  f"{row['cells']:>6.0f} {row['cell_area_um2']:>9.1f} {row['macro_area_um2']:>9.1f} "
                  f"{row['utilization_pct']:>5.1f} {row['minutes']:>6.1f} {row['gib']:>5.1f}  "
                  f"{row['load']}")
            print(f"{unit:<18} sizes {row['sizes']}")
        for fault in faults:
            print(f"{unit:<18} FAIL: {fault}")
        if faults:
            failed.append(unit)
    if failed:
        print(f"pnr: FAILED for {' '.join(failed)}")
        return 1
    print(f"pnr: {len(units)} units routed with no DRC violation and no negative slack")
    return 0


if __name__ == "__main__":
    sys.exit(main())
