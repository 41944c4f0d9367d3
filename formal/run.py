#!/usr/bin/env python3
"""Run the SymbiYosys proofs in formal/ and fail on any status but PASS."""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
FORMAL = ROOT / "formal"


def load_known_failures():
    """Proofs that fail on the current design, each with its reason."""
    known = {}
    path = FORMAL / "known_failures.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            if not reason.strip():
                sys.exit(f"formal: known failure {name} gives no reason")
            known[name] = reason.strip()
    return known


def proof_settings(path):
    """Read mode and depth from the options section of one sby file."""
    mode = depth = None
    section = None
    for line in path.read_text().splitlines():
        line = line.strip()
        header = re.fullmatch(r"\[(\w+)\]", line)
        if header:
            section = header.group(1)
            continue
        if section == "options":
            words = line.split()
            if len(words) == 2 and words[0] == "mode":
                mode = words[1]
            if len(words) == 2 and words[0] == "depth":
                depth = int(words[1])
    if mode is None or depth is None:
        raise ValueError(f"{path.name}: options must give mode and depth")
    return mode, depth


def descendants(pid):
    """Every process below pid, found through /proc, deepest last."""
    children = {}
    for stat in Path("/proc").glob("[0-9]*/stat"):
        try:
            fields = stat.read_text().rsplit(")", 1)[1].split()
        except OSError:
            continue
        children.setdefault(int(fields[1]), []).append(int(stat.parent.name))
    found = []
    stack = [pid]
    while stack:
        for child in children.get(stack.pop(), []):
            found.append(child)
            stack.append(child)
    return found


def stop_tree(process):
    """Kill a timed-out proof and the engines that sby started in their own groups."""
    for pid in reversed(descendants(process.pid)):
        try:
            os.kill(pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    os.killpg(process.pid, signal.SIGKILL)
    process.wait()


def run_one(path, build, limit):
    """Run one proof and return its name, status, seconds and log tail."""
    name = path.stem
    work = build / name
    if work.exists():
        shutil.rmtree(work)
    log = build / f"{name}.log"
    start = time.monotonic()
    print(f"formal: {name} started", flush=True)
    with open(log, "w") as handle:
        process = subprocess.Popen(
            ["sby", "-f", path.name, "-d", str(work)],
            cwd=FORMAL,
            stdout=handle,
            stderr=subprocess.STDOUT,
            start_new_session=True,
        )
        try:
            code = process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            stop_tree(process)
            code = None
    seconds = time.monotonic() - start

    # Take the verdict from the status file alone, never from the exit code
    status_file = work / "status"
    if code is None:
        status = "TIMEOUT"
    elif not status_file.exists():
        status = "NO_STATUS"
    else:
        words = status_file.read_text().split()
        status = words[0] if words else "EMPTY_STATUS"
        if status == "PASS" and code != 0:
            status = f"PASS_BUT_EXIT_{code}"
    tail = log.read_text().splitlines()[-12:] if log.exists() else []
    print(f"formal: {name} {status} in {seconds:.0f} s", flush=True)
    return name, status, seconds, tail


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=str(ROOT / "build" / "formal"))
    parser.add_argument("--filter", help="regular expression on proof names")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=420, help="seconds for each proof")
    parser.add_argument("--list", action="store_true", help="list the proofs and stop")
    args = parser.parse_args()

    # Check the tools first, because a proof that cannot run fails
    for tool in ("sby", "yosys", "yosys-smtbmc", "yosys-abc"):
        if shutil.which(tool) is None:
            sys.exit(f"formal: {tool} is missing")

    proofs = sorted(FORMAL.glob("*.sby"))
    if args.filter:
        proofs = [p for p in proofs if re.search(args.filter, p.stem)]
    if not proofs:
        sys.exit("formal: no proof selected")
    settings = {p.stem: proof_settings(p) for p in proofs}
    known = load_known_failures()
    for name in known:
        if not (FORMAL / f"{name}.sby").exists():
            sys.exit(f"formal: known failure {name} names no proof")
    if args.list:
        for name, (mode, depth) in settings.items():
            print(f"{name:28} {mode:6} {depth}")
        return 0

    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    print(f"formal: {len(proofs)} proofs, {args.jobs} at a time, "
          f"{args.timeout} s each", flush=True)
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, p, build, args.timeout) for p in proofs]
        for future in concurrent.futures.as_completed(futures):
            results.append(future.result())

    # Report every proof, with its settings and time
    results.sort()
    lines = [f"{'proof':28} {'mode':6} {'depth':>5} {'status':12} {'seconds':>7}"]
    for name, status, seconds, _ in results:
        mode, depth = settings[name]
        lines.append(f"{name:28} {mode:6} {depth:5} {status:12} {seconds:7.0f}")
    summary = "\n".join(lines)
    (build / "summary.txt").write_text(summary + "\n")
    print(summary)

    # A listed proof may fail only with FAIL, a counterexample; an error or a
    # time-out still fails the target
    failed = [r for r in results if r[1] != "PASS" and not (r[0] in known and r[1] == "FAIL")]
    expected = [r for r in results if r[1] == "FAIL" and r[0] in known]
    fixed = [r for r in results if r[1] == "PASS" and r[0] in known]
    for name, status, _, tail in failed:
        print(f"formal: {name} {status}, end of {build / (name + '.log')}:")
        for line in tail:
            print(f"  {line}")
    for name, _, _, _ in expected:
        print(f"formal: {name} fails as listed in known_failures.txt: {known[name]}")
    for name, _, _, _ in fixed:
        print(f"formal: {name} is listed as a known failure but passes; take it off the list")
    passed = len(results) - len(failed) - len(expected)
    print(f"formal: {passed} passed, {len(expected)} known failures, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
