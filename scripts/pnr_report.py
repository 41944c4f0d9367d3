#!/usr/bin/env python3
"""Layout results summary"""

import argparse
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
CHECKS = [(corner, check) for corner in ("WC", "BC") for check in ("setup", "hold")]
ENDPOINT = re.compile(r"^(\S+)(?: \([^)]*\))?\s+-?[\d.]+\s+-?[\d.]+\s+(-?[\d.]+)\s+\((?:MET|VIOLATED)\)$")
NOT_ENDPOINTS = ("No paths found.", "max_delay/setup group", "min_delay/hold group", "Required", "Endpoint")


class ReportError(Exception):
    """A report, section or line that cannot be read"""


def read(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text(errors="replace")


def search(pattern, text, where, flags=re.MULTILINE):
    match = re.search(pattern, text, flags)
    if not match:
        raise ReportError(f"{where}: no match for '{pattern}'")
    return match


def read_corners(path):
    """Nets, worst slacks and failing endpoints from the corner report of the last step"""
    lines = read(path).splitlines()
    if not lines or lines[-1] != "end":
        raise ReportError(f"{path.name}: cut short, no end line")
    nets, slack, failing, paths, section = None, {}, {}, {}, None
    for line in lines:
        words = line.split()
        if words[:1] == ["nets"] and len(words) == 5 and words[1] == "signal" and words[3] == "routed":
            nets, section = (int(words[2]), int(words[4])), None
        elif words[:1] == ["slack"] and len(words) == 4 and tuple(words[1:3]) in CHECKS:
            slack[tuple(words[1:3])], section = float(words[3]), None
        elif words[:1] in (["failing"], ["path"]) and len(words) == 3:
            section = (words[0], words[1], words[2])
            (failing if words[0] == "failing" else paths)[section[1:]] = []
        elif words == ["end"] or (section is None and not line.strip()):
            section = None
        elif section is None:
            raise ReportError(f"{path.name}: cannot read '{line}'")
        elif section[0] == "path":
            paths[section[1:]].append(line)
        elif line.strip() and set(line.strip()) != {"-"} and not line.strip().startswith(NOT_ENDPOINTS):
            match = ENDPOINT.match(line.strip())
            if not match:
                raise ReportError(f"{path.name}: cannot read endpoint line '{line}'")
            failing[section[1:]].append((match.group(1), float(match.group(2))))
    missing = [f"{part} {c} {k}" for part, found in (("slack", slack), ("failing", failing), ("path", paths))
               for c, k in CHECKS if (c, k) not in found]
    if nets is None or missing:
        raise ReportError(f"{path.name}: no net count or no section for {', '.join(missing)}")
    return nets, slack, failing


def summarize(unit, build, need_equivalence):
    """One unit's figures and problems"""
    folder = build / unit
    if not (folder / "run.txt").is_file():
        return {"unit": unit, "status": "not run", "problems": ["not run"]}
    run = {}
    for line in read(folder / "run.txt").splitlines():
        name, _, value = line.partition(" ")
        if not value.strip().lstrip("-").isdigit():
            raise ReportError(f"run.txt: cannot read line '{line}'")
        run[name] = int(value)
    if not {"synth_seconds", "flow_seconds", "flow_status"} <= set(run):
        raise ReportError("run.txt: lacks a time or the flow status")
    row = {"unit": unit, "problems": [], "seconds": run["synth_seconds"] + run["flow_seconds"]}
    row["synth_cells"] = int(search(r"^\s+(\d+)\s+[\d.]+ cells$", read(folder / "synth" / "stat.txt"), "stat.txt")[1])
    if run["flow_status"]:
        return dict(row, status="flow failed", problems=[f"flow exit status {run['flow_status']}"])

    # Cells and area of the final step, less fill and tap cells
    reports = folder / "flow" / "reports" / "asap7" / unit / "base"
    logs = folder / "flow" / "logs" / "asap7" / unit / "base"
    final = read(logs / "6_report.log")
    table = search(r"^Cell type report:.*?^\s+Total\s+(\d+)\s+[\d.]+$", final, "6_report.log", re.MULTILINE | re.S)
    physical = sum(int(m) for m in re.findall(r"^\s+(?:Fill|Tap) cell\s+(\d+)\s+[\d.]+$", table[0], re.MULTILINE))
    area = search(r"^Design area ([\d.]+) um\^2 ([\d.]+)% utilization\.$", final, "6_report.log")
    row.update(cells=int(table[1]) - physical, area=float(area[1]))

    # Routing, router DRC and the wiring check
    route = read(logs / "5_2_route.log")
    counts = re.findall(r"Number of violations = (\d+)\.", route)
    if "DRT-0198" not in route or not counts:
        raise ReportError("5_2_route.log: detailed routing did not complete, or gives no violation count")
    row["drc"] = int(counts[-1])
    listed = len(re.findall(r"^\s*violation type:", read(reports / "5_route_drc.rpt"), re.MULTILINE))
    if row["drc"] <= 20000 and listed != row["drc"]:
        raise ReportError(f"5_route_drc.rpt lists {listed} violations, the route log counts {row['drc']}")
    wiring = read(folder / "wiring.txt").split()
    if len(wiring) != 2 or wiring[0] != "wiring_faults" or not wiring[1].isdigit():
        raise ReportError(f"wiring.txt: cannot read '{' '.join(wiring)}'")
    row["wiring"] = int(wiring[1])
    (row["signal_nets"], row["routed_nets"]), row["slack"], failing = read_corners(reports / "6_corners.rpt")
    if row["routed_nets"] != row["signal_nets"]:
        row["problems"].append(f"{row['signal_nets'] - row['routed_nets']} nets unrouted")
    if row["drc"]:
        row["problems"].append(f"{row['drc']} DRC violations")
    if row["wiring"]:
        row["problems"].append(f"{row['wiring']} wiring faults")

    # Timing at both corners, where the worst slack and the failing endpoints must agree
    for corner, check in CHECKS:
        slack, ends = row["slack"][(corner, check)], failing[(corner, check)]
        if (slack < 0) != bool(ends):
            raise ReportError(f"{unit}: {corner} {check} worst slack {slack} disagrees with {len(ends)} failing endpoints")
        if slack < 0:
            row["problems"].append(f"{corner} {check} slack {slack:.1f} ps at {len(ends)} endpoints, "
                                   f"worst at {min(ends, key=lambda end: end[1])[0]}")

    # Equivalence with the RTL
    result = folder / "equiv" / "result.txt"
    words = result.read_text().split() if result.is_file() else ["equiv_status", "not-run"]
    if len(words) < 2 or words[0] != "equiv_status" or not (words[1].isdigit() or words[1] in ("none", "not-run")):
        raise ReportError(f"equiv/result.txt: cannot read '{' '.join(words)}'")
    row["equivalence"] = {"none": "could not run", "not-run": "not run", "0": "pass"}.get(words[1], f"exit {words[1]}")
    if need_equivalence and row["equivalence"] != "pass":
        row["problems"].append(f"equivalence {row['equivalence']}")
    row["status"] = "missed" if row["problems"] else "met"
    return row


def table(rows):
    header = ["Unit", "Cells (synthesis)", "Cells (layout)", "Area um2", "Routed nets", "DRC", "Wiring",
              "WC setup", "WC hold", "BC setup", "BC hold", "Time s", "Equivalence", "Status"]
    lines = []
    for row in rows:
        if "slack" not in row:
            lines.append([row["unit"]] + ["-"] * 10 + [str(row.get("seconds", "-")), "-", row["status"]])
            continue
        lines.append([row["unit"], str(row["synth_cells"]), str(row["cells"]), f"{row['area']:.0f}",
                      f"{row['routed_nets']}/{row['signal_nets']}", str(row["drc"]), str(row["wiring"])]
                     + [f"{row['slack'][key]:.1f}" for key in CHECKS]
                     + [str(row["seconds"]), row["equivalence"], row["status"]])
    widths = [max(len(line[i]) for line in [header] + lines) for i in range(len(header))]
    rule = "  ".join("=" * width for width in widths)
    body = ["  ".join(cell.ljust(width) for cell, width in zip(line, widths)).rstrip() for line in [header] + lines]
    return "\n".join([rule, body[0], rule] + body[1:] + [rule])


def main():
    parser = argparse.ArgumentParser(description="Check and summarize the routed units: exit 1 on a failed "
                                     "check, 2 on a report, section or line that cannot be read")
    parser.add_argument("units", nargs="*", help="layout units (default: every unit of the table)")
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "pnr", help="layout build folder")
    parser.add_argument("--equivalence", action="store_true", help="fail a unit without a passed equivalence check")
    parser.add_argument("--out", type=Path, help="file for the summary table")
    args = parser.parse_args()
    try:
        known = []
        for line in read(ROOT / "syn" / "pnr_units.txt").splitlines():
            words = line.split()
            if words and not words[0].startswith("#"):
                if len(words) != 6:
                    raise ReportError(f"syn/pnr_units.txt: cannot read line '{line}'")
                known.append(words[0])
        units = args.units or known
        if set(units) - set(known):
            raise ReportError(f"{', '.join(sorted(set(units) - set(known)))} not in syn/pnr_units.txt")
        rows = []
        for unit in units:
            print(f"pnr report: reading {unit}", flush=True)
            rows.append(summarize(unit, args.build, args.equivalence))
    except ReportError as error:
        print(f"pnr report: FAILED: {error}", file=sys.stderr)
        return 2

    problems = [f"{row['unit']}: {problem}" for row in rows for problem in row["problems"]]
    text = table(rows) + "\n" + "".join(f"\n{line}" for line in problems) + "\n"
    print(text)
    if args.out:
        args.out.parent.mkdir(parents=True, exist_ok=True)
        args.out.write_text(text)
    print(f"pnr report: {len(problems)} problems in {len(units)} units" if problems
          else f"pnr report: all {len(units)} units met every check")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
