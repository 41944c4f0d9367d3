#!/usr/bin/env python3
"""Run the cocotb tests listed in the tests*.toml manifests under dv/."""

import argparse
import concurrent.futures
import hashlib
import os
import re
import resource
import signal
import subprocess
import sys
import time
import threading
import tomllib
import xml.etree.ElementTree as ET
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
SIM = ROOT / "tools" / "sim_cocotb.sh"
VERILATOR = ROOT / "scripts" / "sim_verilator.sh"
COVER = ROOT / "dv" / "coverage" / "etq_cover.sv"


def load_manifests(pattern, chosen=None):
    tests = []
    for manifest in sorted(ROOT.glob("dv/**/tests*.toml")):
        with open(manifest, "rb") as handle:
            data = tomllib.load(handle)
        for entry in data.get("test", []):
            entry["dir"] = manifest.parent
            if pattern is not None and not re.search(pattern, entry["name"]):
                continue
            if chosen is not None and entry["name"] not in chosen:
                continue
            tests.append(entry)
    names = [t["name"] for t in tests]
    duplicates = {n for n in names if names.count(n) > 1}
    if duplicates:
        sys.exit(f"run_tests: duplicate test names {sorted(duplicates)}")
    if chosen is not None:
        missing = sorted(set(chosen) - set(names))
        if missing:
            sys.exit(f"run_tests: listed runs not in any manifest: {missing}")
    return tests


def load_list(path):
    """Read run names, one a line, with # comments."""
    names = []
    for line in Path(path).read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            names.append(line)
    return names


def load_costs():
    """Expected CPU seconds of each run, from the committed list."""
    costs = {}
    path = ROOT / "dv" / "run_costs.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.split("#", 1)[0].split()
            if line:
                costs[line[0]] = float(line[1])
    return costs


def longest_first(tests):
    """Order runs by expected cost, a manifest's `cost` before the list's, so
    that the long ones start first and the short ones fill the gaps. A run
    without either takes the middle cost of the others."""
    listed = load_costs()
    known = sorted(listed.values())
    middle = known[len(known) // 2] if known else 0.0

    def cost(entry):
        return float(entry.get("cost", listed.get(entry["name"], middle)))

    return sorted(tests, key=cost, reverse=True)


def load_known_failures():
    known = {}
    path = ROOT / "dv" / "known_failures.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                key, _, reason = line.partition(" ")
                known[key] = reason.strip()
    return known


def sources_of(entry, verilator=False):
    args = []
    for item in entry.get("filelists", []):
        args += ["-F", str(ROOT / item)]
    for item in entry.get("sources", []):
        args.append(str(ROOT / item))
    for name, value in entry.get("params", {}).items():
        args.append(f"-G{name}={value}")
    for name in entry.get("defines", []):
        args.append(f"-D{name}")
    if not verilator:
        args += entry.get("sim_args", [])
    return args


def verilator_command(entry, build_root, build):
    """Share one model among runs that compile the same sources."""
    args = sources_of(entry, verilator=True)
    if entry["top"] == "etq_top":
        args.append(str(COVER))
    elif entry["top"] == "etq_dec_harness":
        args.append(str(COVER.with_name("etq_dec_cover.sv")))
    key = hashlib.sha1("\n".join([entry["top"]] + args).encode()).hexdigest()[:10]
    model = build_root / "models" / f"{entry['top']}_{key}"
    return [str(VERILATOR), str(model), str(build), entry["top"], entry["module"]] + args


def build_models(tests, build_root, jobs):
    """Compile each Verilator model once, ahead of the runs that share it."""
    models = {}
    for entry in tests:
        cmd = verilator_command(entry, build_root, build_root / entry["name"])
        models.setdefault(cmd[1], cmd)
    workers = min(len(models), max(1, jobs // 2))
    env = dict(os.environ, ETQ_VERILATOR_BUILD_ONLY="1",
               ETQ_VERILATOR_JOBS=str(max(1, jobs // workers)))

    def build(cmd):
        name = Path(cmd[1]).name
        print(f"run_tests: compiling {name}")
        start = time.time()
        proc = subprocess.run(cmd, env=env, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              text=True)
        seconds = time.time() - start
        print(f"run_tests: {name} done in {seconds:.0f} s, exit {proc.returncode}")
        if proc.returncode != 0:
            print(proc.stdout)
        # Count a build's time once for each compile job that it ran
        return name if proc.returncode else None, seconds * max(1, jobs // workers)

    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        results = list(pool.map(build, models.values()))
    return [name for name, _ in results if name], sum(seconds for _, seconds in results)


def run_one(entry, build_root, sim):
    build = build_root / entry["name"]
    env = dict(os.environ)
    paths = [str(entry["dir"]), str(ROOT / "dv")]
    if env.get("PYTHONPATH"):
        paths.append(env["PYTHONPATH"])
    env["PYTHONPATH"] = os.pathsep.join(paths)
    env["COCOTB_RANDOM_SEED"] = str(entry.get("seed", 1))
    if "testcase" in entry:
        env["COCOTB_TEST_FILTER"] = entry["testcase"]
    for name, value in entry.get("env", {}).items():
        env[name] = str(value)
    env.setdefault("ETQ_SIM_CACHE", str(build_root / "cache"))
    if sim == "verilator":
        cmd = verilator_command(entry, build_root, build)
    else:
        cmd = [str(SIM), str(build), entry["top"], entry["module"]] + sources_of(entry)
    start = time.time()
    build.mkdir(parents=True, exist_ok=True)
    with open(build / "sim.log", "w") as log:
        code, cpu = run_timed(cmd, env, log, entry.get("timeout", 1200))
    return entry, build, code, time.time() - start, cpu


def run_timed(cmd, env, log, timeout):
    """Run a command and give its exit code and the CPU seconds of its process tree."""
    proc = subprocess.Popen(cmd, env=env, stdout=log, stderr=subprocess.STDOUT,
                            start_new_session=True)
    expired = threading.Event()

    def stop():
        expired.set()
        os.killpg(proc.pid, signal.SIGKILL)

    # Reap the child here rather than through Popen, so that its resource use is kept
    timer = threading.Timer(timeout, stop)
    timer.start()
    _, status, usage = os.wait4(proc.pid, 0)
    timer.cancel()
    proc.returncode = os.waitstatus_to_exitcode(status)
    code = "timeout" if expired.is_set() else proc.returncode
    return code, usage.ru_utime + usage.ru_stime


def read_results(build):
    path = build / "results.xml"
    if not path.exists():
        return None
    cases = []
    for case in ET.parse(path).getroot().iter("testcase"):
        failed = case.find("failure") is not None or case.find("error") is not None
        skipped = case.find("skipped") is not None
        cases.append((f"{case.get('classname')}.{case.get('name')}", failed, skipped))
    return cases


def main():
    sys.stdout.reconfigure(line_buffering=True)
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--filter", help="regular expression on test names")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--build", default=str(ROOT / "build" / "test"))
    parser.add_argument("--sim", choices=["default", "verilator"], default="default",
                        help="run on the simulator, or on Verilator with line, branch and cover "
                        "point coverage (one coverage.dat a run)")
    parser.add_argument("--list", help="file of run names, one a line, to run instead of all")
    args = parser.parse_args()

    chosen = load_list(args.list) if args.list else None
    tests = load_manifests(args.filter, chosen)
    known = load_known_failures()
    if not tests:
        print("run_tests: no tests selected")
        return 1
    build_root = Path(args.build)
    print(f"run_tests: {len(tests)} runs on {args.jobs} jobs, {args.sim} simulator")
    job_seconds = 0.0
    if args.sim == "verilator":
        broken, job_seconds = build_models(tests, build_root, args.jobs)
        if broken:
            print(f"run_tests: models failed to compile: {broken}")
            print(f"0 passed, {len(tests)} failed")
            return 1

    passed = failed = known_failed = 0
    problems = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, t, build_root, args.sim) for t in longest_first(tests)]
        for future in concurrent.futures.as_completed(futures):
            entry, build, code, seconds, cpu = future.result()
            job_seconds += seconds
            cases = read_results(build)
            print(f"  run   {entry['name']} took {seconds:.0f} s, CPU {cpu:.0f} s")
            if cases is None or not cases:
                failed += 1
                problems.append(f"{entry['name']}: no results (exit {code}), see {build}/sim.log")
                print(f"  FAIL  {entry['name']:40s} no results, exit {code}, {seconds:.0f} s")
                continue
            for key, bad, skipped in cases:
                label = f"{entry['name']}:{key}"
                if skipped:
                    failed += 1
                    problems.append(f"{label}: skipped")
                    print(f"  FAIL  {label} skipped")
                elif bad and key in known:
                    known_failed += 1
                    print(f"  KNOWN {label} ({known[key]})")
                elif bad:
                    failed += 1
                    problems.append(f"{label}: failed, see {build}/sim.log")
                    print(f"  FAIL  {label}")
                else:
                    passed += 1
                    note = " (listed as known failure, now passes)" if key in known and code == 0 else ""
                    print(f"  pass  {label}{note}")
            if code not in (0,) and not any(bad for _, bad, _ in cases):
                # A failed RTL assertion ends the simulator with an error while the cases pass
                listed = [key for key, _, _ in cases if key in known]
                if listed:
                    known_failed += 1
                    print(f"  KNOWN {entry['name']} simulator exit {code} ({known[listed[0]]})")
                    continue
                failed += 1
                problems.append(f"{entry['name']}: simulator exit {code}, see {build}/sim.log")
                print(f"  FAIL  {entry['name']} simulator exit {code}")

    for line in problems:
        print(f"run_tests: {line}")
    if known_failed:
        print(f"run_tests: {known_failed} known failures, listed in doc/known_issues.rst")
    print(f"{passed} passed, {failed} failed")
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"job seconds: {job_seconds:.0f} (CPU {usage.ru_utime + usage.ru_stime:.0f})")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
