#!/usr/bin/env python3
"""Merge the Verilator coverage of the runs and check it against the targets."""

import argparse
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
COVER_FILE = ROOT / "dv" / "coverage" / "etq_cover.sv"
TARGET = 90.0



def cover_labels():
    """Labels of the cover points that the checker declares."""
    return set(re.findall(r"^\s*(c_\w+)\s*:", COVER_FILE.read_text(), re.MULTILINE))


def parse_point(text):
    """Split one coverage key into its fields."""
    fields = {}
    for part in text.split("\x01"):
        if "\x02" in part:
            key, _, value = part.partition("\x02")
            fields[key] = value
    return fields


def read_points(path):
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not line.startswith("C "):
            continue
        match = pattern.match(line)
        if not match:
            sys.exit(f"coverage: cannot parse line {number} of {path}")
        fields = parse_point(match.group(1))
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def lines_of(point):
    """Source lines that a line point stands for."""
    spans = point.get("S")
    if not spans:
        return [int(point["l"])]
    lines = []
    for span in spans.split(","):
        first, _, last = span.partition("-")
        lines += range(int(first), int(last or first) + 1)
    return lines


def load_exclusions(path):
    """Each exclusion names a file, what it excludes, a source text and a reason."""
    entries = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        parts = [p.strip() for p in line.split(" | ")]
        if len(parts) != 4 or not all(parts):
            sys.exit(f"coverage: {path.name} line {number} needs FILE | KIND | TEXT | REASON")
        if not re.fullmatch(r"line|branch:\w+", parts[1]):
            sys.exit(f"coverage: {path.name} line {number}: kind must be line or branch:ARM")
        entries.append((number, *parts))
    return entries


def excluded_lines(entries):
    """Map each RTL file to the lines its exclusions name.

    A text of the form "ANCHOR ... TARGET" names the first line holding TARGET after the
    first line holding ANCHOR. A plain text names every line that holds it.
    """
    result = defaultdict(set)
    problems = []
    for number, name, kind, text, _reason in entries:
        source = ROOT / name
        if not source.exists():
            problems.append(f"exclusion on line {number}: {name} does not exist")
            continue
        rows = source.read_text().splitlines()
        if " ... " in text:
            anchor, _, target = text.partition(" ... ")
            starts = [i for i, row in enumerate(rows) if anchor in row]
            hits = []
            if starts:
                after = [i for i in range(starts[0] + 1, len(rows)) if target in rows[i]]
                hits = [after[0] + 1] if after else []
        else:
            hits = [i for i, row in enumerate(rows, 1) if text in row]
        if not hits:
            problems.append(f"exclusion on line {number}: text not found in {name}: {text}")
        result[name].update((line, kind) for line in hits)
    return result, problems


def kind_of(point):
    page = point.get("page", "")
    return page.split("/", 1)[0]


def rtl_name(point):
    name = point.get("f", "")
    path = Path(name)
    if not path.is_absolute():
        path = ROOT / path
    try:
        relative = path.resolve().relative_to(ROOT)
    except ValueError:
        return None
    return str(relative) if relative.parts[0] == "rtl" and relative.suffix == ".sv" else None


def cover_name(point):
    """Name a cover point by its scope inside the checker and its label."""
    hier = point.get("h", "")
    for mangled, plain in (("__BRA__", "["), ("__KET__", "]"), ("__DOT__", ".")):
        hier = hier.replace(mangled, plain)
    scope = hier.split(".u_cover.", 1)[1] if ".u_cover." in hier else ""
    label = point.get("o", "")
    if scope.endswith(label):
        return scope
    return f"{scope}.{label}" if scope else label


def report(points, exclusions, out_dir):
    excluded, problems = excluded_lines(exclusions)
    line_count = defaultdict(dict)
    branch_points = defaultdict(dict)
    covers = {}
    for point in points:
        kind = kind_of(point)
        if kind == "v_user":
            name = cover_name(point)
            covers[name] = covers.get(name, 0) + point["count"]
            continue
        name = rtl_name(point)
        if name is None:
            continue
        if kind == "v_line":
            for line in lines_of(point):
                line_count[name][line] = max(line_count[name].get(line, 0), point["count"])
        elif kind == "v_branch":
            key = (int(point["l"]), point.get("n", ""), point.get("o", ""))
            branch_points[name][key] = branch_points[name].get(key, 0) + point["count"]
        else:
            problems.append(f"unexpected coverage kind {kind} in {name}")

    totals = {"lines": [0, 0], "branches": [0, 0]}
    uncovered = []
    rows = []
    for name in sorted(set(line_count) | set(branch_points)):
        skip = excluded.get(name, set())
        lines = {k: v for k, v in line_count[name].items() if (k, "line") not in skip}
        branches = {k: v for k, v in branch_points[name].items()
                    if (k[0], f"branch:{k[2]}") not in skip}
        used = {(k, "line") for k in line_count[name]}
        used |= {(k[0], f"branch:{k[2]}") for k in branch_points[name]}
        for line, kind in sorted(skip - used):
            problems.append(f"exclusion {name}:{line} {kind} names no coverage point")
        line_hit = sum(1 for v in lines.values() if v > 0)
        branch_hit = sum(1 for v in branches.values() if v > 0)
        totals["lines"][0] += line_hit
        totals["lines"][1] += len(lines)
        totals["branches"][0] += branch_hit
        totals["branches"][1] += len(branches)
        rows.append((name, line_hit, len(lines), branch_hit, len(branches)))
        source = (ROOT / name).read_text().splitlines()
        for line in sorted(k for k, v in lines.items() if v == 0):
            uncovered.append(f"{name}:{line}: line: {source[line - 1].strip()}")
        for (line, column, comment) in sorted(k for k, v in branches.items() if v == 0):
            uncovered.append(f"{name}:{line}: branch {comment}: {source[line - 1].strip()}")

    def percent(hit, total):
        return 100.0 * hit / total if total else 0.0

    def cell(hit, total):
        share = f"{percent(hit, total):5.1f}%" if total else "     -"
        return f"{hit:5d}/{total:5d} {share}"

    print(f"{'file':32s} {'lines':>18s} {'branches':>18s}")
    for name, lh, lt, bh, bt in rows:
        print(f"{name:32s} {cell(lh, lt)} {cell(bh, bt)}")
    line_pct = percent(*totals["lines"])
    branch_pct = percent(*totals["branches"])
    print(f"coverage: lines {totals['lines'][0]}/{totals['lines'][1]} ({line_pct:.1f}%), "
          f"branches {totals['branches'][0]}/{totals['branches'][1]} ({branch_pct:.1f}%), "
          f"target {TARGET:.0f}%, {len(exclusions)} exclusions")

    missed = sorted(name for name, count in covers.items() if count == 0)
    hit = len(covers) - len(missed)
    print(f"coverage: cover points {hit}/{len(covers)} hit")
    for name in missed:
        print(f"  missed  {name}")
    labels = {name.rsplit(".", 1)[-1] for name in covers}
    absent = sorted(cover_labels() - labels)
    if absent:
        problems.append(f"cover points declared but not measured: {', '.join(absent)}")

    out_dir.mkdir(parents=True, exist_ok=True)
    (out_dir / "uncovered.txt").write_text("\n".join(uncovered) + "\n")
    (out_dir / "covers.txt").write_text(
        "".join(f"{count:8d} {name}\n" for name, count in sorted(covers.items())))
    print(f"coverage: {len(uncovered)} uncovered lines and branches in {out_dir / 'uncovered.txt'}")

    failed = False
    if not line_count or not covers:
        problems.append("no line or cover point data in the merged coverage")
    if line_pct < TARGET:
        problems.append(f"line coverage {line_pct:.1f}% is under {TARGET:.0f}%")
    if branch_pct < TARGET:
        problems.append(f"branch coverage {branch_pct:.1f}% is under {TARGET:.0f}%")
    if missed:
        problems.append(f"{len(missed)} cover points missed")
    for line in problems:
        print(f"coverage: FAIL: {line}")
        failed = True
    print("coverage: " + ("FAIL" if failed else "pass"))
    return 1 if failed else 0


def main():
    sys.stdout.reconfigure(line_buffering=True)
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--runs", required=True, help="folder holding one folder per run")
    parser.add_argument("--expect", help="file of run names whose coverage must be present")
    parser.add_argument("--out", required=True, help="folder for the merged data and lists")
    parser.add_argument("--exclusions", default=str(EXCLUSIONS), help="exclusion file")
    args = parser.parse_args()

    runs = Path(args.runs)
    out = Path(args.out)
    files = sorted(runs.glob("*/coverage.dat"))
    if args.expect:
        names = [line.split("#", 1)[0].strip() for line in Path(args.expect).read_text().splitlines()]
        names = [n for n in names if n]
        missing = [n for n in names if not (runs / n / "coverage.dat").exists()]
        if missing:
            print(f"coverage: FAIL: runs without coverage data: {', '.join(missing)}")
            return 1
        files = [runs / n / "coverage.dat" for n in names]
    if not files:
        print(f"coverage: FAIL: no coverage data under {runs}")
        return 1
    tool = shutil.which("verilator_coverage")
    if tool is None:
        print("coverage: FAIL: verilator_coverage not found")
        return 1
    out.mkdir(parents=True, exist_ok=True)
    merged = out / "merged.dat"
    print(f"coverage: merging {len(files)} runs into {merged}")
    proc = subprocess.run([tool, "--write", str(merged)] + [str(f) for f in files],
                          capture_output=True, text=True)
    if proc.returncode != 0 or not merged.exists():
        print(proc.stdout + proc.stderr)
        print("coverage: FAIL: merge failed")
        return 1
    return report(read_points(merged), load_exclusions(Path(args.exclusions)), out)


if __name__ == "__main__":
    sys.exit(main())
