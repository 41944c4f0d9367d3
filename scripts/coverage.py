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
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
TARGET = 90.0

# Designs measured apart, each with the instance name of its cover checker and the file
# prefix of its own RTL. Shared RTL counts for the design of the instance that holds it,
# and for the sequencer elsewhere.
DESIGNS = {
    "sequencer": {"checker": "u_cover", "cover_file": ROOT / "dv" / "coverage" / "etq_cover.sv",
                  "prefix": None},
    "decoder": {"checker": "u_dec_cover", "cover_file": ROOT / "dv" / "coverage" / "etq_dec_cover.sv",
                "prefix": "rtl/etq_dec_"},
}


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
    holding ANCHOR, and a plain text names every line that holds it. The kind block takes
    "ANCHOR ... TARGET" only and names every line from ANCHOR's to TARGET's, with every
    line and branch point on them. A file written DESIGN:FILE is excluded in that design only,
    and the result is keyed by design (None for every design) and file."""
    result, blocks, count = defaultdict(set), [], 0
    for number, raw in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not raw.strip() or raw.strip().startswith("#"):
            continue
        parts = [part.strip() for part in raw.split(" | ")]
        if len(parts) != 4 or not all(parts) or not re.fullmatch(r"line|block|branch:\w+", parts[1]):
            sys.exit(f"coverage: {EXCLUSIONS.name} line {number} needs FILE | line, block or branch:ARM | TEXT | REASON")
        scope, _, name = parts[0].rpartition(":")
        kind, text = parts[1], parts[2]
        if scope and scope not in DESIGNS:
            sys.exit(f"coverage: {EXCLUSIONS.name} line {number} names no design {scope}")
        scope = scope or None
        count += 1
        if not (ROOT / name).exists():
            problems.append(f"exclusion on line {number}: {name} does not exist")
            continue
        rows = (ROOT / name).read_text().splitlines()
        anchor, separator, target = text.partition(" ... ")
        if kind == "block" and not separator:
            sys.exit(f"coverage: {EXCLUSIONS.name} line {number} needs ANCHOR ... TARGET for a block")
        if separator:
            start = next((i for i, row in enumerate(rows) if anchor in row), len(rows))
            hits = [next((i + 1 for i in range(start + 1, len(rows)) if target in rows[i]), None)]
            hits = [hit for hit in hits if hit]
            if kind == "block" and hits:
                hits = list(range(start + 1, hits[0] + 1))
                blocks.append((scope, name, number, set(hits)))
        else:
            hits = [i for i, row in enumerate(rows, 1) if text in row]
        if not hits:
            problems.append(f"exclusion on line {number}: text not found in {name}: {text}")
        result[(scope, name)].update((line, kind) for line in hits)
    return result, blocks, count


def skipped(skip, line, kind):
    return (line, kind) in skip or (line, "block") in skip


def rtl_name(point):
    path = Path(point.get("f", ""))
    path = (path if path.is_absolute() else ROOT / path).resolve()
    if path.is_relative_to(ROOT) and path.relative_to(ROOT).parts[0] == "rtl" and path.suffix == ".sv":
        return str(path.relative_to(ROOT))
    return None


def hierarchy(point):
    return point.get("h", "").replace("__BRA__", "[").replace("__KET__", "]").replace("__DOT__", ".")


def cover_name(point):
    """The design whose checker holds a cover point, and the point's scope inside it with its label"""
    hier, label = hierarchy(point), point.get("o", "")
    for design, settings in DESIGNS.items():
        marker = f".{settings['checker']}."
        if marker in f".{hier}.":
            scope = f".{hier}.".partition(marker)[2].rstrip(".")
            return design, scope if scope.endswith(label) else f"{scope}.{label}" if scope else label
    return None, label


def design_of(name, hier, scopes):
    """The design that a line or branch of an RTL file belongs to"""
    for design, settings in DESIGNS.items():
        if settings["prefix"] and name.startswith(settings["prefix"]):
            return design
    parts = hier.split(".")
    for cut in range(len(parts) - 1, 0, -1):
        parent = ".".join(parts[:cut])
        for design, paths in scopes.items():
            if parent in paths:
                return design
    return "sequencer"


def file_table(name, lines, branches, skip):
    """Hit and total lines and branches of one file less its exclusions, and its uncovered list"""
    kept_lines = {k: v for k, v in lines.items() if not skipped(skip, k, "line")}
    kept_branches = {k: v for k, v in branches.items() if not skipped(skip, k[0], f"branch:{k[2]}")}
    figures = [sum(v > 0 for v in kept_lines.values()), len(kept_lines),
               sum(v > 0 for v in kept_branches.values()), len(kept_branches)]
    source = (ROOT / name).read_text().splitlines()
    uncovered = [f"{name}:{k}: line: {source[k - 1].strip()}" for k, v in sorted(kept_lines.items()) if not v]
    uncovered += [f"{name}:{k[0]}: branch {k[2]}: {source[k[0] - 1].strip()}"
                  for k, v in sorted(kept_branches.items()) if not v]
    return figures, uncovered


def cells(figures):
    return " ".join(f"{hit:5d}/{total:5d} {100 * hit / total:5.1f}%" if total else f"{hit:5d}/{total:5d}      -"
                    for hit, total in (figures[:2], figures[2:]))


def report(points, out):
    problems = []
    excluded, blocks, count = excluded_lines(problems)

    # Find the instances of each design's own modules, which claim the shared RTL below them
    scopes = defaultdict(set)
    for point in points:
        name = rtl_name(point) or ""
        for design, settings in DESIGNS.items():
            if settings["prefix"] and name.startswith(settings["prefix"]):
                scopes[design].add(hierarchy(point))

    lines = defaultdict(lambda: defaultdict(dict))
    branches = defaultdict(lambda: defaultdict(dict))
    covers = defaultdict(lambda: defaultdict(int))
    for point in points:
        kind, name = point.get("page", "").split("/", 1)[0], rtl_name(point)
        if kind == "v_user":
            design, label = cover_name(point)
            if design is None:
                # A cover of a bound rule checker counts by its label for the design it sits in
                top = hierarchy(point).split(".", 1)[0]
                design = "decoder" if top.startswith("etq_dec") else "sequencer"
            covers[design][label] += point["count"]
            continue
        if not name:
            continue
        design = design_of(name, hierarchy(point), scopes)
        if kind == "v_line":
            spans = point.get("S") or point["l"]
            for first, _, last in (span.partition("-") for span in spans.split(",")):
                for line in range(int(first), int(last or first) + 1):
                    lines[design][name][line] = max(lines[design][name].get(line, 0), point["count"])
        elif kind == "v_branch":
            key = (int(point["l"]), point.get("n", ""), point.get("o", ""))
            branches[design][name][key] = branches[design][name].get(key, 0) + point["count"]
        else:
            problems.append(f"unexpected coverage kind {kind} in {name}")

    # An exclusion must name a point of its file, in its own design or in any
    used = defaultdict(set)
    for design in DESIGNS:
        for name, rows in lines[design].items():
            used[(design, name)] |= {(line, "line") for line in rows}
            used[(None, name)] |= {(line, "line") for line in rows}
        for name, rows in branches[design].items():
            used[(design, name)] |= {(k[0], f"branch:{k[2]}") for k in rows}
            used[(None, name)] |= {(k[0], f"branch:{k[2]}") for k in rows}
    for (scope, name), skip in sorted(excluded.items(), key=str):
        problems += [f"exclusion {scope + ':' if scope else ''}{name}:{line} {kind} names no coverage point"
                     for line, kind in sorted(skip - used[(scope, name)]) if kind != "block"]
    for scope, name, number, rows in blocks:
        if not any(line in rows for line, _ in used[(scope, name)]):
            problems.append(f"exclusion on line {number} names no coverage point in {name}")

    # Count every file's lines and branches in each design, less the exclusions
    uncovered = []
    out.mkdir(parents=True, exist_ok=True)
    for design, settings in DESIGNS.items():
        totals = [0, 0, 0, 0]
        print(f"coverage: {design}")
        print(f"{'file':32s} {'lines':>18s} {'branches':>18s}")
        for name in sorted(set(lines[design]) | set(branches[design])):
            skip = excluded.get((None, name), set()) | excluded.get((design, name), set())
            figures, missing = file_table(name, lines[design][name], branches[design][name], skip)
            totals = [a + b for a, b in zip(totals, figures)]
            uncovered += [f"{design}: {line}" for line in missing]
            print(f"{name:32s} {cells(figures)}")
        line_pct = 100 * totals[0] / totals[1] if totals[1] else 0.0
        branch_pct = 100 * totals[2] / totals[3] if totals[3] else 0.0
        print(f"coverage: {design} lines {totals[0]}/{totals[1]} ({line_pct:.1f}%), branches "
              f"{totals[2]}/{totals[3]} ({branch_pct:.1f}%), target {TARGET:.0f}%")

        # Cover points
        hits = covers[design]
        missed = sorted(name for name, total in hits.items() if not total)
        print(f"coverage: {design} cover points {len(hits) - len(missed)}/{len(hits)} hit")
        print("".join(f"  missed  {name}\n" for name in missed), end="")
        declared = set(re.findall(r"^\s*(c_\w+)\s*:", settings["cover_file"].read_text(), re.MULTILINE))
        absent = sorted(declared - {name.rsplit(".", 1)[-1] for name in hits})
        if absent:
            problems.append(f"{design} cover points declared but not measured: {', '.join(absent)}")

        if not totals[1] or not hits:
            problems.append(f"no {design} line or cover point data in the merged coverage")
        for kind, percent in (("line", line_pct), ("branch", branch_pct)):
            if percent < TARGET:
                problems.append(f"{design} {kind} coverage {percent:.1f}% is under {TARGET:.0f}%")
        if missed:
            problems.append(f"{len(missed)} {design} cover points missed")

    print(f"coverage: {count} exclusions")
    (out / "uncovered.txt").write_text("".join(line + "\n" for line in uncovered))
    (out / "covers.txt").write_text("".join(f"{total:8d} {design}: {name}\n"
                                            for design in DESIGNS for name, total in sorted(covers[design].items())))
    print(f"coverage: {len(uncovered)} uncovered lines and branches in {out / 'uncovered.txt'}")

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
