#!/usr/bin/env python3
"""Merge the top-level coverage data and check it against its targets"""

import argparse
import json
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(ROOT / "dv"))

from env.coverage import PLAN  # noqa: E402

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0


def parse_point(text):
    """Split a Verilator coverage key into its fields."""
    fields = {}
    for item in text.split("\x01"):
        if not item:
            continue
        key, sep, value = item.partition("\x02")
        if not sep:
            raise ValueError(f"field without a value: {item!r}")
        fields[key] = value
    return fields


def source_name(path, root):
    path = Path(path)
    try:
        return str(path.resolve().relative_to(root))
    except ValueError:
        parts = path.parts
        if "rtl" in parts:
            return str(Path(*parts[parts.index("rtl"):]))
        return str(path)


def read_dat(path, root, points):
    """Add the counts of one coverage file; a point is keyed by its source position."""
    lines = path.read_text(errors="strict").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise ValueError(f"{path}: not a Verilator coverage file")
    for number, line in enumerate(lines[1:], start=2):
        if not line.strip():
            continue
        if not line.startswith("C '"):
            raise ValueError(f"{path}:{number}: unparsed line")
        key, sep, count = line[3:].rpartition("' ")
        if not sep:
            raise ValueError(f"{path}:{number}: unparsed line")
        fields = parse_point(key)
        for need in ("f", "l", "t"):
            if need not in fields:
                raise ValueError(f"{path}:{number}: point without '{need}'")
        name = source_name(fields["f"], root)
        if not name.startswith("rtl/"):
            continue
        point = (name, int(fields["l"]), int(fields.get("n", 0)), fields["t"], fields.get("o", ""))
        points[point] += int(count)


def read_exclusions(path):
    """Excluded points: file, line and a reason on each line."""
    excluded = {}
    if not path.exists():
        return excluded
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = line.split("\t")
        if len(parts) != 3 or not parts[2].strip():
            raise ValueError(f"{path}:{number}: expected file, line and reason separated by tabs")
        excluded[(parts[0], int(parts[1]))] = parts[2]
    return excluded


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", default=str(ROOT / "build" / "coverage"))
    parser.add_argument("--exclusions", default=str(ROOT / "dv" / "coverage_exclusions.tsv"))
    parser.add_argument("--known-miss", default="",
                        help="comma-separated targets whose miss is a listed known issue: line, branch, points")
    args = parser.parse_args()
    data = Path(args.data)
    known_miss = {name for name in args.known_miss.split(",") if name}

    dats = sorted(data.glob("*/*.dat"))
    jsons = sorted(data.glob("*/*.json"))
    if not dats or not jsons:
        print(f"coverage: FAILED, no coverage data in {data} (run make test first)")
        return 1
    print(f"coverage: merging {len(dats)} coverage files and {len(jsons)} cover point files")

    points = defaultdict(int)
    try:
        for path in dats:
            read_dat(path, ROOT, points)
        excluded = read_exclusions(Path(args.exclusions))
    except ValueError as err:
        print(f"coverage: FAILED, {err}")
        return 1

    # Line and branch figures, per unit and in total
    per_unit = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    missed = []
    used_exclusions = set()
    for (name, line, column, kind, comment), count in sorted(points.items()):
        if (name, line) in excluded:
            used_exclusions.add((name, line))
            continue
        kind = "branch" if kind == "branch" else "line"
        unit = name.split("/")[1]
        per_unit[unit][kind][1] += 1
        per_unit["total"][kind][1] += 1
        if count:
            per_unit[unit][kind][0] += 1
            per_unit["total"][kind][0] += 1
        else:
            missed.append(f"{name}:{line}:{column} {kind} {comment}")
    unused = set(excluded) - used_exclusions
    for name, line in sorted(unused):
        print(f"coverage: exclusion {name}:{line} matches no coverage point")

    # Cover points of the test plan
    hits = defaultdict(int)
    for path in jsons:
        try:
            record = json.loads(path.read_text())
        except json.JSONDecodeError as err:
            print(f"coverage: FAILED, {path}: {err}")
            return 1
        for name, count in record.get("hits", {}).items():
            hits[name] += count
    unhit = [name for name in PLAN if not hits.get(name)]

    report = data / "report.txt"
    with report.open("w") as out:
        out.write(f"{'unit':10} {'lines':>16} {'branches':>16}\n")
        for unit in sorted(per_unit, key=lambda u: (u == "total", u)):
            line_hit, line_total = per_unit[unit]["line"]
            br_hit, br_total = per_unit[unit]["branch"]
            out.write(f"{unit:10} {line_hit:6}/{line_total:<6} {percent(line_hit, line_total):5.1f}% "
                      f"{br_hit:6}/{br_total:<6} {percent(br_hit, br_total):5.1f}%\n")
        out.write("\ncover points\n")
        for name, text in PLAN.items():
            out.write(f"{hits.get(name, 0):8} {name:36} {text}\n")
        out.write("\npoints never hit\n")
        out.writelines(f"{item}\n" for item in missed)
    print(f"coverage: report in {report}")

    line_hit, line_total = per_unit["total"]["line"]
    br_hit, br_total = per_unit["total"]["branch"]
    figures = {
        "line": (percent(line_hit, line_total), LINE_TARGET, f"{line_hit} of {line_total} line points"),
        "branch": (percent(br_hit, br_total), BRANCH_TARGET, f"{br_hit} of {br_total} branch points"),
        "points": (percent(len(PLAN) - len(unhit), len(PLAN)), 100.0,
                   f"{len(PLAN) - len(unhit)} of {len(PLAN)} test plan cover points"),
    }
    failed = False
    for name, (value, target, text) in figures.items():
        if value >= target:
            verdict = "met"
        elif name in known_miss:
            verdict = "MISSED, a listed known issue"
        else:
            verdict = "MISSED"
            failed = True
        print(f"coverage: {name} {value:.1f} % against {target:.0f} % ({text}): {verdict}")
    for name in unhit:
        print(f"coverage: cover point {name} never hit ({PLAN[name]})")
    for name in sorted(set(known_miss) - {n for n, (v, t, _) in figures.items() if v < t}):
        print(f"coverage: {name} is listed as a known miss but is met; remove it from the list")
    print("coverage: FAILED" if failed else "coverage: done")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
