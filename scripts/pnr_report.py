#!/usr/bin/env python3
"""Layout results summary"""

import argparse
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
UNIT_TABLE = ROOT / "syn" / "pnr_units.txt"
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

ENDPOINT_LINE = re.compile(
    r"^(?P<pin>\S+)(?: \([^)]*\))?\s+(?P<required>-?[\d.]+)\s+(?P<actual>-?[\d.]+)"
    r"\s+(?P<slack>-?[\d.]+)\s+\((?P<state>MET|VIOLATED)\)$"
)


class ReportError(Exception):
    """A report, section or line that cannot be read"""


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text(errors="replace")


def read_units():
    units = {}
    for line in read_text(UNIT_TABLE).splitlines():
        words = line.split()
        if not words or words[0].startswith("#"):
            continue
        if len(words) != 5:
            raise ReportError(f"syn/pnr_units.txt: cannot read line '{line}'")
        units[words[0]] = {"top": words[1], "parameters": words[2]}
    return units


def read_run(unit_dir):
    figures = {}
    for line in read_text(unit_dir / "run.txt").splitlines():
        name, _, value = line.partition(" ")
        if not value.strip().lstrip("-").isdigit():
            raise ReportError(f"run.txt: cannot read line '{line}'")
        figures[name] = int(value)
    for name in ("synth_seconds", "flow_seconds", "flow_status"):
        if name not in figures:
            raise ReportError(f"run.txt: no {name}")
    return figures


def read_synth_cells(unit_dir):
    text = read_text(unit_dir / "synth" / "stat.txt")
    match = re.search(r"^\s+(\d+)\s+([\d.]+) cells$", text, re.MULTILINE)
    if not match:
        raise ReportError("synth/stat.txt: no cell count")
    return int(match.group(1))


def read_corners(path):
    """Nets, slacks and failing endpoints from the corner report of the final step"""
    lines = read_text(path).splitlines()
    if not lines or lines[-1] != "end":
        raise ReportError(f"{path.name}: cut short, no end line")
    result = {"slack": {}, "failing": {}, "paths": {}}
    section = None
    for line in lines:
        words = line.split()
        if words[:1] == ["nets"]:
            if len(words) != 5 or words[1] != "signal" or words[3] != "routed":
                raise ReportError(f"{path.name}: cannot read '{line}'")
            result["signal_nets"] = int(words[2])
            result["routed_nets"] = int(words[4])
            section = None
        elif words[:1] == ["slack"]:
            if len(words) != 4 or words[1] not in CORNERS or words[2] not in CHECKS:
                raise ReportError(f"{path.name}: cannot read '{line}'")
            result["slack"][(words[1], words[2])] = float(words[3])
            section = None
        elif words[:1] == ["failing"] and len(words) == 3:
            section = (words[1], words[2])
            result["failing"][section] = []
        elif words[:1] == ["path"] and len(words) == 3:
            section = ("path", words[1], words[2])
            result["paths"][(words[1], words[2])] = []
        elif words == ["end"]:
            section = None
        elif section is None:
            if line.strip():
                raise ReportError(f"{path.name}: line outside a section '{line}'")
        elif section[0] == "path":
            result["paths"][section[1:]].append(line)
        else:
            read_endpoint_line(path, line, result["failing"][section])
    if "signal_nets" not in result:
        raise ReportError(f"{path.name}: no net count")
    for corner in CORNERS:
        for check in CHECKS:
            for part in ("slack", "failing", "paths"):
                if (corner, check) not in result[part]:
                    raise ReportError(f"{path.name}: no {part} section for {corner} {check}")
    return result


def read_endpoint_line(path, line, endpoints):
    text = line.strip()
    if (
        not text
        or text == "No paths found."
        or text.startswith(("max_delay/setup group", "min_delay/hold group"))
        or set(text) == {"-"}
        or text.startswith(("Required", "Endpoint"))
    ):
        return
    match = ENDPOINT_LINE.match(text)
    if not match:
        raise ReportError(f"{path.name}: cannot read endpoint line '{line}'")
    endpoints.append((match.group("pin"), float(match.group("slack"))))


def read_route(logs_dir, reports_dir):
    log = read_text(logs_dir / "5_2_route.log")
    if "DRT-0198" not in log:
        raise ReportError("5_2_route.log: detailed routing did not complete (no DRT-0198)")
    counts = re.findall(r"Number of violations = (\d+)\.", log)
    if not counts:
        raise ReportError("5_2_route.log: no violation count")
    violations = int(counts[-1])
    drc = read_text(reports_dir / "5_route_drc.rpt")
    listed = len(re.findall(r"^\s*violation type:", drc, re.MULTILINE))
    if violations <= 20000 and listed != violations:
        raise ReportError(
            f"5_route_drc.rpt lists {listed} violations, the route log counts {violations}"
        )
    return violations


def read_wiring(unit_dir):
    words = read_text(unit_dir / "wiring.txt").split()
    if len(words) != 2 or words[0] != "wiring_faults" or not words[1].isdigit():
        raise ReportError(f"wiring.txt: cannot read '{' '.join(words)}'")
    return int(words[1])


def read_final(logs_dir):
    log = read_text(logs_dir / "6_report.log")
    table = re.search(r"^Cell type report:.*?^\s+Total\s+(\d+)\s+([\d.]+)$", log, re.MULTILINE | re.S)
    if not table:
        raise ReportError("6_report.log: no cell type report")
    section = table.group(0)
    physical = 0
    for kind in ("Fill cell", "Tap cell"):
        match = re.search(rf"^\s+{kind}\s+(\d+)\s+[\d.]+$", section, re.MULTILINE)
        if match:
            physical += int(match.group(1))
    area = re.search(r"^Design area ([\d.]+) um\^2 ([\d.]+)% utilization\.$", log, re.MULTILINE)
    if not area:
        raise ReportError("6_report.log: no design area")
    return {
        "cells": int(table.group(1)) - physical,
        "area": float(area.group(1)),
        "utilization": float(area.group(2)),
    }


def read_equivalence(unit_dir):
    path = unit_dir / "equiv" / "result.txt"
    if not path.is_file():
        return None, "not run"
    words = path.read_text().split()
    if len(words) < 2 or words[0] != "equiv_status":
        raise ReportError(f"equiv/result.txt: cannot read '{' '.join(words)}'")
    if words[1] == "none":
        return False, "could not run"
    if not words[1].isdigit():
        raise ReportError(f"equiv/result.txt: cannot read status '{words[1]}'")
    return int(words[1]) == 0, "pass" if words[1] == "0" else f"exit {words[1]}"


def summarize(unit, build, need_equivalence):
    unit_dir = build / unit
    row = {"unit": unit, "problems": []}
    if not (unit_dir / "run.txt").is_file():
        row["status"] = "not run"
        row["problems"].append("not run")
        return row
    run = read_run(unit_dir)
    row["seconds"] = run["synth_seconds"] + run["flow_seconds"]
    row["synth_cells"] = read_synth_cells(unit_dir)
    if run["flow_status"] != 0:
        row["status"] = "flow failed"
        row["problems"].append(f"flow exit status {run['flow_status']}")
        return row
    reports_dir = unit_dir / "flow" / "reports" / "asap7" / unit / "base"
    logs_dir = unit_dir / "flow" / "logs" / "asap7" / unit / "base"
    corners = read_corners(reports_dir / "6_corners.rpt")
    row.update(read_final(logs_dir))
    row["drc"] = read_route(logs_dir, reports_dir)
    row["wiring"] = read_wiring(unit_dir)
    row["signal_nets"] = corners["signal_nets"]
    row["routed_nets"] = corners["routed_nets"]
    row["slack"] = corners["slack"]
    if row["routed_nets"] != row["signal_nets"]:
        row["problems"].append(f"{row['signal_nets'] - row['routed_nets']} nets unrouted")
    if row["drc"]:
        row["problems"].append(f"{row['drc']} DRC violations")
    if row["wiring"]:
        row["problems"].append(f"{row['wiring']} wiring faults")
    for corner in CORNERS:
        for check in CHECKS:
            slack = corners["slack"][(corner, check)]
            failing = corners["failing"][(corner, check)]
            if (slack < 0) != bool(failing):
                raise ReportError(
                    f"{unit}: {corner} {check} worst slack {slack} disagrees with "
                    f"{len(failing)} failing endpoints"
                )
            if slack < 0:
                worst = min(failing, key=lambda endpoint: endpoint[1])
                row["problems"].append(
                    f"{corner} {check} slack {slack:.1f} ps at {len(failing)} endpoints, "
                    f"worst at {worst[0]}"
                )
    row["equivalent"], row["equivalence"] = read_equivalence(unit_dir)
    if need_equivalence and not row["equivalent"]:
        row["problems"].append(f"equivalence {row['equivalence']}")
    row["status"] = "met" if not row["problems"] else "missed"
    return row


def table(rows):
    header = [
        "Unit", "Cells (synthesis)", "Cells (layout)", "Area um2", "Routed nets", "DRC",
        "Wiring", "WC setup", "WC hold", "BC setup", "BC hold", "Time s", "Equivalence", "Status",
    ]
    lines = []
    for row in rows:
        if "slack" not in row:
            cells = [row["unit"]] + ["-"] * 10 + [str(row.get("seconds", "-")), "-", row["status"]]
        else:
            cells = [
                row["unit"],
                str(row["synth_cells"]),
                str(row["cells"]),
                f"{row['area']:.0f}",
                f"{row['routed_nets']}/{row['signal_nets']}",
                str(row["drc"]),
                str(row["wiring"]),
            ]
            cells += [f"{row['slack'][(c, k)]:.1f}" for c in CORNERS for k in CHECKS]
            cells += [str(row["seconds"]), row["equivalence"], row["status"]]
        lines.append(cells)
    widths = [max(len(line[i]) for line in [header] + lines) for i in range(len(header))]
    rule = "  ".join("=" * width for width in widths)
    out = [rule, "  ".join(h.ljust(w) for h, w in zip(header, widths)).rstrip(), rule]
    for line in lines:
        out.append("  ".join(c.ljust(w) for c, w in zip(line, widths)).rstrip())
    out.append(rule)
    return "\n".join(out)


def main():
    parser = argparse.ArgumentParser(
        description="Check and summarize the routed units: exit 1 on a failed check, "
        "2 on a report, section or line that cannot be read"
    )
    parser.add_argument("units", nargs="*", help="layout units (default: every unit of the table)")
    parser.add_argument("--build", default=str(ROOT / "build" / "pnr"), help="layout build folder")
    parser.add_argument("--equivalence", action="store_true", help="fail a unit without a passed equivalence check")
    parser.add_argument("--out", help="file for the summary table")
    args = parser.parse_args()

    try:
        known = read_units()
        units = args.units or list(known)
        for unit in units:
            if unit not in known:
                raise ReportError(f"{unit} is not in syn/pnr_units.txt")
        rows = []
        for unit in units:
            print(f"pnr report: reading {unit}", flush=True)
            rows.append(summarize(unit, Path(args.build), args.equivalence))
    except ReportError as error:
        print(f"pnr report: FAILED: {error}", file=sys.stderr)
        return 2

    summary = table(rows)
    problems = [f"{row['unit']}: {problem}" for row in rows for problem in row["problems"]]
    text = summary + "\n" + "".join(f"\n{line}" for line in problems) + "\n"
    print(text)
    if args.out:
        Path(args.out).parent.mkdir(parents=True, exist_ok=True)
        Path(args.out).write_text(text)
    if problems:
        print(f"pnr report: {len(problems)} problems in {len(units)} units")
        return 1
    print(f"pnr report: all {len(units)} units met every check")
    return 0


if __name__ == "__main__":
    sys.exit(main())
