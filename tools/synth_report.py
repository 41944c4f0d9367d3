#!/usr/bin/env python3
"""Summary of the gatesyn reports of each build."""

import argparse
import collections
import gzip
import os
import re
import sys
from pathlib import Path

ENDPOINT_LINE = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$")
PATH_HEAD = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+)$")
PATH_START = re.compile(r"^Startpoint (\S+),")
NO_PATH = "no path is found"
PATH_ROW = re.compile(r"^\s+-?\d+\s+-?\d+\s+[v^]\s+\d+")
CELL_LINE = re.compile(r"^\s*(\d+)\s+([0-9.]+)\s+(\S+)$")
PERIOD_LINE = re.compile(r"^Module (\S+): period ([0-9.]+),")
ESTIMATE_NOTE = re.compile(r"\[FLOW-040\] (.*)$")
RELAXED_NOTE = "[FLOW-042]"
REGISTER_TAG = re.compile(r"\$_[A-Z0-9_]+_/[A-Z]+$")

# How far the endpoint listing and the summary may differ by rounding (ps)
SLACK_TOLERANCE = 0.01


class ReportError(Exception):
    pass


def read_report(folder, name, allow_empty=False):
    path = folder / name
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    text = path.read_text()
    if not text.strip() and not allow_empty:
        raise ReportError(f"{path} is empty")
    return [line for line in text.splitlines() if not line.startswith("# generated-by")]


def read_results(folder):
    wanted = {
        "cells": r"^cells (\d+)$",
        "registers": r"^registers (\d+)$",
        "area": r"^area ([0-9.]+)$",
        "worst": r"^worst slack (-?[0-9.]+)$",
        "total": r"^total negative slack (-?[0-9.]+)$",
    }
    results = {}
    for line in read_report(folder, "results.rpt"):
        for key, pattern in wanted.items():
            match = re.match(pattern, line)
            if match:
                results[key] = float(match.group(1))
    missing = sorted(set(wanted) - set(results))
    if missing:
        raise ReportError(f"{folder}/results.rpt lacks {', '.join(missing)}")
    return results


def macro_names():
    names = set()
    for lib in os.environ.get("ADDITIONAL_LIBS", "").split():
        opener = gzip.open if lib.endswith(".gz") else open
        with opener(lib, "rt") as handle:
            names.update(re.findall(r"^\s*cell\s*\(\s*\"?(\w+)\"?\s*\)", handle.read(), re.M))
    if not names:
        raise ReportError("no macro libraries: ADDITIONAL_LIBS is unset or names no cells")
    return names


def read_cells(folder, top, macros):
    lines = read_report(folder, "cells.rpt")
    if f"=== {top} ===" not in [line.strip() for line in lines]:
        raise ReportError(f"{folder}/cells.rpt has no section for {top}")
    total = None
    counts = {}
    in_top = False
    for line in lines:
        if line.startswith("==="):
            in_top = line.strip() == f"=== {top} ==="
            continue
        match = CELL_LINE.match(line)
        if not in_top or not match:
            continue
        count, name = int(match.group(1)), match.group(3)
        if name == "cells":
            total = count
        else:
            counts[name] = count
    if total is None:
        raise ReportError(f"{folder}/cells.rpt has no cell total for {top}")
    found = {name: counts.get(name, 0) for name in sorted(macros)}
    return total, found


def read_period(folder, top):
    for line in read_report(folder, "estimate.rpt"):
        match = PERIOD_LINE.match(line)
        if match and match.group(1) == top:
            return float(match.group(2))
    raise ReportError(f"{folder}/estimate.rpt gives no period for {top}")


def read_estimate_note(folder):
    """Return the layout estimate and whether the clock was out of reach."""
    notes = []
    relaxed = False
    for line in read_report(folder, "synth.log"):
        relaxed = relaxed or RELAXED_NOTE in line
        if line.startswith("ERROR"):
            raise ReportError(f"{folder}/synth.log holds an error: {line}")
        match = ESTIMATE_NOTE.search(line)
        if match:
            notes.append(match.group(1))
    if len(notes) != 1:
        raise ReportError(f"{folder}/synth.log has {len(notes)} layout estimates, expected one")
    return notes[0], relaxed


def read_endpoints(folder):
    endpoints = []
    for number, line in enumerate(read_report(folder, "endpoints.rpt"), start=1):
        if not line.strip():
            continue
        match = ENDPOINT_LINE.match(line)
        if not match:
            raise ReportError(f"{folder}/endpoints.rpt:{number}: cannot read '{line}'")
        endpoints.append((match.group(1), float(match.group(2)), match.group(3)))
    if not endpoints:
        raise ReportError(f"{folder}/endpoints.rpt lists no endpoint")
    return endpoints


def read_failing(folder):
    """Return {endpoint: (slack, start, depth)} from the full failing-path report."""
    paths = {}
    current = None
    for number, line in enumerate(read_report(folder, "failing.rpt", allow_empty=True), start=1):
        head = PATH_HEAD.match(line)
        if head:
            current = [head.group(1), float(head.group(2)), None, 0]
            paths[current[0]] = current
            continue
        if current is None:
            if line.strip() and not (line.strip() == NO_PATH and not paths):
                raise ReportError(f"{folder}/failing.rpt:{number}: cannot read '{line}'")
            continue
        start = PATH_START.match(line)
        if start:
            current[2] = start.group(1)
        elif PATH_ROW.match(line):
            current[3] += 1
    for endpoint, slack, start, depth in paths.values():
        if start is None or depth == 0:
            raise ReportError(f"{folder}/failing.rpt: path to {endpoint} is incomplete")
    return {key: (value[1], value[2], value[3]) for key, value in paths.items()}


def unit_of(point):
    """Top-level instance of a start or end point, or 'port'."""
    name = point.split("/")[0]
    if "." not in name:
        return "etq_top" if "$" in name or "/" in point else "port"
    parts = name.split(".")
    for index, part in enumerate(parts[:-1]):
        if part.startswith("u_"):
            return ".".join(parts[: index + 1])
    return parts[0]


def unit_kind(unit):
    return re.sub(r"\[\d+\]", "[*]", unit)


def short(point):
    return REGISTER_TAG.sub("", point)


def summarize(folder, top, macros):
    print(f"synth_report: reading {folder}")
    results = read_results(folder)
    total_cells, macro_counts = read_cells(folder, top, macros)
    period = read_period(folder, top)
    estimate, relaxed = read_estimate_note(folder)
    source = read_report(folder, "source.txt")
    endpoints = read_endpoints(folder)
    failing = read_failing(folder)

    # Cross-check the reports against each other
    if total_cells != results["cells"]:
        raise ReportError(f"{folder}: cell counts differ ({total_cells} and {results['cells']:.0f})")
    worst = min(slack for _, slack, _ in endpoints)
    if abs(worst - results["worst"]) > SLACK_TOLERANCE:
        raise ReportError(f"{folder}: worst slack {results['worst']} but endpoints give {worst}")
    violated = [point for point, slack, _ in endpoints if slack <= 0]
    if sorted(violated) != sorted(failing):
        raise ReportError(
            f"{folder}: {len(violated)} endpoints at or below zero slack, "
            f"{len(failing)} paths in failing.rpt"
        )

    # Worst path between each pair of unit kinds
    groups = collections.OrderedDict()
    for end, slack, start in sorted(endpoints, key=lambda item: item[1]):
        key = (unit_kind(unit_of(start)), unit_kind(unit_of(end)))
        if key not in groups:
            groups[key] = {"slack": slack, "start": start, "end": end, "failing": 0}
        if slack <= 0:
            groups[key]["failing"] += 1

    print(f"build {folder.name}")
    changed = sum(1 for line in source if line.startswith("changed"))
    print(f"  sources               {source[0]}, {changed} files changed in rtl/ and syn/")
    print(f"  clock period          {period:.0f} ps")
    print(f"  worst setup slack     {results['worst']:.0f} ps (ideal clock, wires by fan-out)")
    print(f"  total negative slack  {results['total']:.0f} ps over {len(violated)} endpoints")
    print(f"  layout estimate       {estimate}")
    if relaxed:
        print("  aim                   clock out of reach, so other paths may miss by up to the worst")
    print(f"  cells                 {results['cells']:.0f}, of them {results['registers']:.0f} registers")
    print(f"  cell area             {results['area']:.0f} um2")
    macros = ", ".join(f"{count} {name}" for name, count in macro_counts.items())
    print(f"  macros                {macros}")
    print(f"  setup                 {'MET' if results['worst'] > 0 else 'VIOLATED'}")
    print("  worst path per unit pair (slack ps, failing endpoints, cells on the path, start -> end):")
    for (start_kind, end_kind), group in groups.items():
        depth = failing[group["end"]][2] if group["end"] in failing else "-"
        print(
            f"    {group['slack']:8.0f} {group['failing']:6d} {depth!s:>4}  "
            f"{start_kind} -> {end_kind}: {short(group['start'])} -> {short(group['end'])}"
        )
    print()


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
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
