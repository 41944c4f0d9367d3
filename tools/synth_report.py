#!/usr/bin/env python3
"""Summary of the gatesyn reports of each build"""

import argparse
import gzip
import os
import re
import sys
from pathlib import Path

ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$")
PATH_HEAD = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+)$")
PATH_ROW = re.compile(r"^\s+-?\d+\s+-?\d+\s+[v^]\s+\d+")

# How far the endpoint listing and the summary may differ by rounding (ps)
SLACK_TOLERANCE = 0.01


class ReportError(Exception):
    pass


def read(folder, name, allow_empty=False):
    path = folder / name
    if not path.is_file() or not (allow_empty or path.read_text().strip()):
        raise ReportError(f"{path} is missing or empty")
    return [line for line in path.read_text().splitlines() if not line.startswith("# generated-by")]


def find(folder, name, pattern):
    """The first match of a pattern in a report, as a float"""
    for line in read(folder, name):
        match = re.match(pattern, line)
        if match:
            return float(match.group(1))
    raise ReportError(f"{folder}/{name} lacks '{pattern}'")


def macro_names():
    names = set()
    for lib in os.environ.get("ADDITIONAL_LIBS", "").split():
        with (gzip.open if lib.endswith(".gz") else open)(lib, "rt") as handle:
            names.update(re.findall(r"^\s*cell\s*\(\s*\"?(\w+)\"?\s*\)", handle.read(), re.M))
    if not names:
        raise ReportError("no macro libraries: ADDITIONAL_LIBS is unset or names no cells")
    return names


def read_cells(folder, top):
    """Cell total and counts of the top module's section"""
    counts, section = {}, None
    for line in read(folder, "cells.rpt"):
        if line.startswith("==="):
            section = line.strip()
            continue
        match = re.match(r"^\s*(\d+)\s+([0-9.]+)\s+(\S+)$", line)
        if section == f"=== {top} ===" and match:
            counts[match.group(3)] = int(match.group(1))
    if "cells" not in counts:
        raise ReportError(f"{folder}/cells.rpt has no cell total for {top}")
    return counts


def read_failing(folder):
    """Start point and cells on the path of every failing endpoint"""
    paths, current = {}, None
    for number, line in enumerate(read(folder, "failing.rpt", allow_empty=True), start=1):
        head = PATH_HEAD.match(line)
        if head:
            current = paths.setdefault(head.group(1), [None, 0])
        elif current is None:
            if line.strip() and not (line.strip() == "no path is found" and not paths):
                raise ReportError(f"{folder}/failing.rpt:{number}: cannot read '{line}'")
        elif re.match(r"^Startpoint (\S+),", line):
            current[0] = re.match(r"^Startpoint (\S+),", line).group(1)
        elif PATH_ROW.match(line):
            current[1] += 1
    for endpoint, (start, depth) in paths.items():
        if start is None or depth == 0:
            raise ReportError(f"{folder}/failing.rpt: path to {endpoint} is incomplete")
    return paths


def unit_kind(point):
    """Top-level instance of a start or end point, with indices as [*], or 'port'"""
    name = point.split("/")[0]
    if "." not in name:
        return "etq_top" if "$" in name or "/" in point else "port"
    parts = name.split(".")
    index = next((i for i, part in enumerate(parts[:-1]) if part.startswith("u_")), 0)
    return re.sub(r"\[\d+\]", "[*]", ".".join(parts[:index + 1]))


def short(point):
    """A register's name without the cell type that synthesis appends"""
    return re.sub(r"\$_[A-Z0-9_]+_/[A-Z]+$", "", point)


def summarize(folder, top, macros):
    print(f"synth_report: reading {folder}")
    results = {key: find(folder, "results.rpt", pattern) for key, pattern in (
        ("cells", r"^cells (\d+)$"), ("registers", r"^registers (\d+)$"), ("area", r"^area ([0-9.]+)$"),
        ("worst", r"^worst slack (-?[0-9.]+)$"), ("total", r"^total negative slack (-?[0-9.]+)$"))}
    cells = read_cells(folder, top)
    period = find(folder, "estimate.rpt", rf"^Module {re.escape(top)}: period ([0-9.]+),")
    log = read(folder, "synth.log")
    errors = [line for line in log if line.startswith("ERROR")]
    notes = [re.search(r"\[FLOW-040\] (.*)$", line).group(1) for line in log if "[FLOW-040]" in line]
    if errors or len(notes) != 1:
        raise ReportError(f"{folder}/synth.log holds an error or {len(notes)} layout estimates: {errors[:1]}")
    source = read(folder, "source.txt")
    endpoints = []
    for number, line in enumerate(read(folder, "endpoints.rpt"), start=1):
        match = ENDPOINT.match(line)
        if line.strip() and not match:
            raise ReportError(f"{folder}/endpoints.rpt:{number}: cannot read '{line}'")
        endpoints += [(match.group(1), float(match.group(2)), match.group(3))] if match else []
    if not endpoints:
        raise ReportError(f"{folder}/endpoints.rpt lists no endpoint")
    failing = read_failing(folder)

    # Cross-check the reports against each other
    if cells["cells"] != results["cells"]:
        raise ReportError(f"{folder}: cell counts differ ({cells['cells']} and {results['cells']:.0f})")
    worst = min(slack for _, slack, _ in endpoints)
    if abs(worst - results["worst"]) > SLACK_TOLERANCE:
        raise ReportError(f"{folder}: worst slack {results['worst']} but endpoints give {worst}")
    violated = [point for point, slack, _ in endpoints if slack <= 0]
    if sorted(violated) != sorted(failing):
        raise ReportError(f"{folder}: {len(violated)} endpoints at or below zero slack, "
                          f"{len(failing)} paths in failing.rpt")

    # Worst path between each pair of unit kinds
    groups = {}
    for end, slack, start in sorted(endpoints, key=lambda item: item[1]):
        group = groups.setdefault((unit_kind(start), unit_kind(end)), {"slack": slack, "start": start,
                                                                      "end": end, "failing": 0})
        group["failing"] += slack <= 0

    changed = sum(line.startswith("changed") for line in source)
    print(f"build {folder.name}")
    print(f"  sources               {source[0]}, {changed} files changed in rtl/ and syn/")
    print(f"  clock period          {period:.0f} ps")
    print(f"  worst setup slack     {results['worst']:.0f} ps (ideal clock, wires by fan-out)")
    print(f"  total negative slack  {results['total']:.0f} ps over {len(violated)} endpoints")
    print(f"  layout estimate       {notes[0]}")
    if any("[FLOW-042]" in line for line in log):
        print("  aim                   clock out of reach, so other paths may miss by up to the worst")
    print(f"  cells                 {results['cells']:.0f}, of them {results['registers']:.0f} registers")
    print(f"  cell area             {results['area']:.0f} um2")
    print(f"  macros                {', '.join(f'{cells.get(name, 0)} {name}' for name in sorted(macros))}")
    print(f"  setup                 {'MET' if results['worst'] > 0 else 'VIOLATED'}")
    print("  worst path per unit pair (slack ps, failing endpoints, cells on the path, start -> end):")
    for (start_kind, end_kind), group in groups.items():
        depth = failing[group["end"]][1] if group["end"] in failing else "-"
        print(f"    {group['slack']:8.0f} {group['failing']:6d} {depth!s:>4}  {start_kind} -> {end_kind}: "
              f"{short(group['start'])} -> {short(group['end'])}")
    print()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folders", nargs="+", type=Path, help="build folders of tools/synth.tcl")
    parser.add_argument("--top", default=os.environ.get("DESIGN_NAME", "etq_top"))
    args = parser.parse_args()
    try:
        macros = macro_names()
        for folder in args.folders:
            summarize(folder, args.top, macros)
    except (ReportError, OSError) as error:
        print(f"synth_report: FAILED: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
