#!/usr/bin/env python3
"""Coverage check of the RTL"""

import argparse
import re
import resource
import shutil
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
COVER_FILE = ROOT / "dv" / "coverage" / "etq_cover.sv"
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
TARGET = 90.0


def read_points(path):
    """Fields and count of every point of a Verilator coverage file"""
    points = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if line.startswith("C "):
            match = re.fullmatch(r"C '(.*)' (\d+)", line)
            if not match:
                sys.exit(f"coverage: cannot parse line {number} of {path}")
            fields = dict(part.split("\x02", 1) for part in match.group(1).split("\x01") if "\x02" in part)
            points.append(dict(fields, count=int(match.group(2))))
    return points


def excluded_lines(problems):
    """Lines of each RTL file that the exclusions name, with the kind they exclude.

    A text "ANCHOR ... TARGET" names the first line holding TARGET after the first line
    holding ANCHOR, and a plain text names every line that holds it."""
    result, count = defaultdict(set), 0
    for number, raw in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not raw.strip() or raw.strip().startswith("#"):
            continue
        parts = [part.strip() for part in raw.split(" | ")]
        if len(parts) != 4 or not all(parts) or not re.fullmatch(r"line|branch:\w+", parts[1]):
            sys.exit(f"coverage: {EXCLUSIONS.name} line {number} needs FILE | line or branch:ARM | TEXT | REASON")
        name, kind, text, _ = parts
        count += 1
        if not (ROOT / name).exists():
            problems.append(f"exclusion on line {number}: {name} does not exist")
            continue
        rows = (ROOT / name).read_text().splitlines()
        anchor, separator, target = text.partition(" ... ")
        if separator:
            start = next((i for i, row in enumerate(rows) if anchor in row), len(rows))
            hits = [next((i + 1 for i in range(start + 1, len(rows)) if target in rows[i]), None)]
            hits = [hit for hit in hits if hit]
        else:
            hits = [i for i, row in enumerate(rows, 1) if text in row]
        if not hits:
            problems.append(f"exclusion on line {number}: text not found in {name}: {text}")
        result[name].update((line, kind) for line in hits)
    return result, count


def rtl_name(point):
    path = Path(point.get("f", ""))
    path = (path if path.is_absolute() else ROOT / path).resolve()
    if path.is_relative_to(ROOT) and path.relative_to(ROOT).parts[0] == "rtl" and path.suffix == ".sv":
        return str(path.relative_to(ROOT))
    return None


def cover_name(point):
    """A cover point's scope inside the checker and its label"""
    hier = point.get("h", "").replace("__BRA__", "[").replace("__KET__", "]").replace("__DOT__", ".")
    scope, label = hier.partition(".u_cover.")[2], point.get("o", "")
    return scope if scope.endswith(label) else f"{scope}.{label}" if scope else label


def report(points, out):
    problems = []
    excluded, count = excluded_lines(problems)
    lines, branches, covers = defaultdict(dict), defaultdict(dict), defaultdict(int)
    for point in points:
        kind, name = point.get("page", "").split("/", 1)[0], rtl_name(point)
        if kind == "v_user":
            covers[cover_name(point)] += point["count"]
        elif name and kind == "v_line":
            spans = point.get("S") or point["l"]
            for first, _, last in (span.partition("-") for span in spans.split(",")):
                for line in range(int(first), int(last or first) + 1):
                    lines[name][line] = max(lines[name].get(line, 0), point["count"])
        elif name and kind == "v_branch":
            key = (int(point["l"]), point.get("n", ""), point.get("o", ""))
            branches[name][key] = branches[name].get(key, 0) + point["count"]
        elif name:
            problems.append(f"unexpected coverage kind {kind} in {name}")

    # Count every file's lines and branches, less the exclusions
    totals, uncovered = [0, 0, 0, 0], []
    print(f"{'file':32s} {'lines':>18s} {'branches':>18s}")
    for name in sorted(set(lines) | set(branches)):
        skip = excluded.get(name, set())
        used = {(line, "line") for line in lines[name]} | {(k[0], f"branch:{k[2]}") for k in branches[name]}
        problems += [f"exclusion {name}:{line} {kind} names no coverage point" for line, kind in sorted(skip - used)]
        kept_lines = {k: v for k, v in lines[name].items() if (k, "line") not in skip}
        kept_branches = {k: v for k, v in branches[name].items() if (k[0], f"branch:{k[2]}") not in skip}
        figures = [sum(v > 0 for v in kept_lines.values()), len(kept_lines),
                   sum(v > 0 for v in kept_branches.values()), len(kept_branches)]
        totals = [a + b for a, b in zip(totals, figures)]
        cells = [f"{hit:5d}/{total:5d} {100 * hit / total:5.1f}%" if total else f"{hit:5d}/{total:5d}      -"
                 for hit, total in (figures[:2], figures[2:])]
        print(f"{name:32s} {cells[0]} {cells[1]}")
        source = (ROOT / name).read_text().splitlines()
        uncovered += [f"{name}:{k}: line: {source[k - 1].strip()}" for k, v in sorted(kept_lines.items()) if not v]
        uncovered += [f"{name}:{k[0]}: branch {k[2]}: {source[k[0] - 1].strip()}"
                      for k, v in sorted(kept_branches.items()) if not v]
    line_pct = 100 * totals[0] / totals[1] if totals[1] else 0.0
    branch_pct = 100 * totals[2] / totals[3] if totals[3] else 0.0
    print(f"coverage: lines {totals[0]}/{totals[1]} ({line_pct:.1f}%), branches {totals[2]}/{totals[3]} "
          f"({branch_pct:.1f}%), target {TARGET:.0f}%, {count} exclusions")

    # Cover points
    missed = sorted(name for name, hits in covers.items() if not hits)
    print(f"coverage: cover points {len(covers) - len(missed)}/{len(covers)} hit")
    print("".join(f"  missed  {name}\n" for name in missed), end="")
    declared = set(re.findall(r"^\s*(c_\w+)\s*:", COVER_FILE.read_text(), re.MULTILINE))
    absent = sorted(declared - {name.rsplit(".", 1)[-1] for name in covers})
    if absent:
        problems.append(f"cover points declared but not measured: {', '.join(absent)}")

    out.mkdir(parents=True, exist_ok=True)
    (out / "uncovered.txt").write_text("".join(line + "\n" for line in uncovered))
    (out / "covers.txt").write_text("".join(f"{hits:8d} {name}\n" for name, hits in sorted(covers.items())))
    print(f"coverage: {len(uncovered)} uncovered lines and branches in {out / 'uncovered.txt'}")

    if not lines or not covers:
        problems.append("no line or cover point data in the merged coverage")
    for kind, percent in (("line", line_pct), ("branch", branch_pct)):
        if percent < TARGET:
            problems.append(f"{kind} coverage {percent:.1f}% is under {TARGET:.0f}%")
    if missed:
        problems.append(f"{len(missed)} cover points missed")
    print("".join(f"coverage: FAIL: {line}\n" for line in problems), end="")
    print("coverage: " + ("FAIL" if problems else "pass"))
    return 1 if problems else 0


def main():
    sys.stdout.reconfigure(line_buffering=True)
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--runs", required=True, type=Path, help="folder holding one folder per run")
    parser.add_argument("--expect", required=True, type=Path, help="file of the runs whose coverage must be present")
    parser.add_argument("--out", required=True, type=Path, help="folder for the merged data and lists")
    args = parser.parse_args()

    # Merge the runs, every one of which must have left its data
    start = time.time()
    names = [line.split("#", 1)[0].strip() for line in args.expect.read_text().splitlines()]
    files = [args.runs / name / "coverage.dat" for name in names if name]
    missing = [str(path.parent.name) for path in files if not path.exists()]
    tool = shutil.which("verilator_coverage")
    if missing or not files or tool is None:
        print(f"coverage: FAIL: {'verilator_coverage not found' if tool is None else 'no coverage data'}"
              f"{', runs without data: ' + ', '.join(missing) if missing else ''}")
        return 1
    merged = args.out / "merged.dat"
    args.out.mkdir(parents=True, exist_ok=True)
    print(f"coverage: merging {len(files)} runs into {merged}")
    proc = subprocess.run([tool, "--write", str(merged)] + [str(f) for f in files], capture_output=True, text=True)
    if proc.returncode != 0 or not merged.exists():
        print(proc.stdout + proc.stderr + "coverage: FAIL: merge failed")
        return 1
    status = report(read_points(merged), args.out)
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"job seconds: {time.time() - start:.0f} (CPU {usage.ru_utime + usage.ru_stime:.0f})")
    return status


if __name__ == "__main__":
    sys.exit(main())
