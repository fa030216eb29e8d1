#!/usr/bin/env python3
"""Tabulate the bottom-up synthesis and timing results."""

import pathlib
import re
import sys


def read_fields(path):
    words = path.read_text().split()
    return dict(zip(words[::2], words[1::2]))


def read_slack(path):
    corners = {}
    for line in path.read_text().splitlines():
        corner, *rest = line.split()
        corners[corner] = {key: float(value) for key, value in zip(rest[::2], rest[1::2])}
    return corners


def read_load(path):
    loads = [float(match) for match in re.findall(r"load average: ([0-9.]+)", path.read_text())]
    if not loads:
        raise ValueError("no load samples")
    return min(loads), sum(loads) / len(loads), max(loads)


def block_row(out, block):
    """Return the table row of one block, or raise if a report is missing."""
    folder = out / block
    status = (folder / "status").read_text().strip()
    seconds, kib = (folder / "time.txt").read_text().split()[-2:]
    low, mean, high = read_load(folder / "load.txt")
    row = {
        "block": block,
        "status": status,
        "minutes": float(seconds) / 60,
        "gib": int(kib) / 2**20,
        "load": f"{low:.1f}-{high:.1f} (mean {mean:.1f})",
    }
    if status != "done":
        return row
    row.update(read_fields(folder / "stats.txt"))
    slack = read_slack(folder / "slack.txt")
    row["wc_wns"] = slack["wc"]["setup_wns_ps"]
    row["wc_tns"] = slack["wc"]["setup_tns_ps"]
    row["bc_wns"] = slack["bc"]["setup_wns_ps"]
    row["bc_tns"] = slack["bc"]["setup_tns_ps"]
    row["bc_hold"] = slack["bc"]["hold_wns_ps"]
    row["wc_hold"] = slack["wc"]["hold_wns_ps"]
    return row


def main():
    out = pathlib.Path(sys.argv[1])
    blocks = sys.argv[2:]
    missing = []
    header = (f"{'block':<18} {'cells':>8} {'flops':>7} {'area_um2':>10} {'macros':<28} "
              f"{'wc_wns':>8} {'wc_tns':>11} {'bc_hold':>8} {'wc_hold':>8} {'min':>6} "
              f"{'GiB':>5}  load")
    print(header)
    for block in blocks:
        if not (out / block / "status").exists():
            print(f"{block:<18} not run")
            missing.append(block)
            continue
        try:
            row = block_row(out, block)
        except (OSError, ValueError, KeyError) as error:
            print(f"{block:<18} report missing: {error}")
            missing.append(block)
            continue
        if row["status"] != "done":
            print(f"{block:<18} {row['status']} after {row['minutes']:.1f} min, "
                  f"{row['gib']:.1f} GiB, load {row['load']}")
            missing.append(block)
            continue
        print(f"{block:<18} {int(row['cells']):>8} {int(row['flops']):>7} "
              f"{float(row['area_um2']):>10.0f} {row['macros']:<28} {row['wc_wns']:>8.1f} "
              f"{row['wc_tns']:>11.1f} {row['bc_hold']:>8.1f} {row['wc_hold']:>8.1f} "
              f"{row['minutes']:>6.1f} {row['gib']:>5.1f}  {row['load']}")
        black_boxes = (out / block / "missing.txt").read_text().split()
        if black_boxes != ["none"]:
            print(f"{'':<18} timed with no netlist for {' '.join(black_boxes)}")
            missing.append(block)

    # Give the linked top in full
    top = blocks[-1]
    if (out / top / "slack.txt").exists():
        slack = read_slack(out / top / "slack.txt")
        print()
        for corner in ("wc", "bc"):
            values = slack[corner]
            print(f"{top} {corner}: setup WNS {values['setup_wns_ps']:.1f} ps, "
                  f"TNS {values['setup_tns_ps']:.1f} ps, hold WNS {values['hold_wns_ps']:.1f} ps")
        for name in ("setup_wc", "hold_bc"):
            print(f"\n{top} 20 worst paths, {name.replace('_', ' at ')}")
            print((out / top / f"{name}.txt").read_text().rstrip())
    if missing:
        print(f"\nsummary: no result for {' '.join(missing)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
