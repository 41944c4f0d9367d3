#!/usr/bin/env python3
"""Formal proof runner"""

import argparse
import concurrent.futures
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

FORMAL = Path(__file__).resolve().parent
TIMEOUT = 420


def settings(path):
    """Mode and depth from the options section of a proof"""
    options = path.read_text().partition("[options]")[2].split("\n[", 1)[0]
    found = dict(re.findall(r"^\s*(mode|depth)\s+(\S+)\s*$", options, re.MULTILINE))
    if set(found) != {"mode", "depth"}:
        sys.exit(f"formal: {path.name} must give mode and depth in its options")
    return found["mode"], int(found["depth"])


def stop_tree(process):
    """Kill a timed-out proof with the engines that sby starts in groups of their own"""
    parent = {}
    for stat in Path("/proc").glob("[0-9]*/stat"):
        try:
            parent[int(stat.parent.name)] = int(stat.read_text().rsplit(")", 1)[1].split()[1])
        except (OSError, ValueError, IndexError):
            continue
    tree = [process.pid]
    for pid in tree:
        tree += [child for child, up in parent.items() if up == pid]
    for pid in reversed(tree[1:]):
        try:
            os.kill(pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    os.killpg(process.pid, signal.SIGKILL)
    process.wait()


def run_one(path, build):
    work, log = build / path.stem, build / f"{path.stem}.log"
    shutil.rmtree(work, ignore_errors=True)
    print(f"formal: {path.stem} started", flush=True)
    start = time.monotonic()
    with open(log, "w") as handle:
        process = subprocess.Popen(["sby", "-f", path.name, "-d", str(work)], cwd=FORMAL, stdout=handle,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = process.wait(timeout=TIMEOUT)
        except subprocess.TimeoutExpired:
            stop_tree(process)
            code = None
    seconds = time.monotonic() - start

    # Take the verdict from the status file, never from the exit code alone
    words = (work / "status").read_text().split() if (work / "status").exists() else []
    if code is None:
        status = "TIMEOUT"
    elif not words:
        status = "NO_STATUS"
    else:
        status = words[0] if words[0] != "PASS" or code == 0 else f"PASS_BUT_EXIT_{code}"
    print(f"formal: {path.stem} {status} in {seconds:.0f} s", flush=True)
    return path.stem, status, seconds, log.read_text().splitlines()[-12:]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=str(FORMAL.parent / "build" / "formal"))
    parser.add_argument("--filter", help="regular expression on proof names")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    # Check the tools first, because a proof that cannot run fails
    for tool in ("sby", "yosys", "yosys-smtbmc", "yosys-abc"):
        if shutil.which(tool) is None:
            sys.exit(f"formal: {tool} is missing")
    proofs = [p for p in sorted(FORMAL.glob("*.sby")) if not args.filter or re.search(args.filter, p.stem)]
    if not proofs:
        sys.exit("formal: no proof selected")
    mode_depth = {p.stem: settings(p) for p in proofs}

    # Read the proofs that fail on the current design, each with its reason
    known = {}
    for line in (FORMAL / "known_failures.txt").read_text().splitlines():
        name, _, reason = line.strip().partition(" ")
        if name and not name.startswith("#"):
            if not reason.strip() or not (FORMAL / f"{name}.sby").exists():
                sys.exit(f"formal: known failure {name} gives no reason or names no proof")
            known[name] = reason.strip()

    # Run the proofs
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    print(f"formal: {len(proofs)} proofs, {args.jobs} at a time, {TIMEOUT} s each", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = sorted(pool.map(lambda proof: run_one(proof, build), proofs))

    # Report every proof with its settings and time
    lines = [f"{'proof':28} {'mode':6} {'depth':>5} {'status':12} {'seconds':>7}"]
    lines += [f"{name:28} {mode_depth[name][0]:6} {mode_depth[name][1]:5} {status:12} {seconds:7.0f}"
              for name, status, seconds, _ in results]
    (build / "summary.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))

    # A listed proof may fail only with a counterexample. An error or a time-out still fails.
    failed = expected = 0
    for name, status, _, tail in results:
        if status == "FAIL" and name in known:
            expected += 1
            print(f"formal: {name} fails as listed in known_failures.txt: {known[name]}")
        elif status != "PASS":
            failed += 1
            print(f"formal: {name} {status}, end of {build / (name + '.log')}:")
            print("\n".join(f"  {line}" for line in tail))
        elif name in known:
            print(f"formal: {name} is listed as a known failure but passes, so take it off the list")
    print(f"formal: {len(results) - failed - expected} passed, {expected} known failures, {failed} failed")
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"job seconds: {sum(r[2] for r in results):.0f} (CPU {usage.ru_utime + usage.ru_stime:.0f})")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
