#!/usr/bin/env python3
"""Run the gate-level tests of dv/gate/runs.toml on a synthesized netlist."""

import argparse
import os
import subprocess
import sys
import time
import tomllib
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
sys.path.insert(0, str(ROOT / "dv"))

from run_tests import load_manifests, read_results  # noqa: E402

SIM = ROOT / "tools" / "sim_cocotb.sh"
FILE_LIST = HERE / "etq_gate.f"


def resolve(run):
    """A run with `rtl_run` takes its RTL entry's module, seed and environment."""
    entry = dict(run)
    entry.setdefault("dir", HERE)
    if "rtl_run" in run:
        matches = load_manifests(f"^{run['rtl_run']}$")
        if len(matches) != 1:
            sys.exit(f"run_gate: {run['name']}: RTL run {run['rtl_run']} not found once in the manifests")
        rtl = matches[0]
        if rtl["top"] != "etq_top":
            sys.exit(f"run_gate: {run['name']}: RTL run {run['rtl_run']} is not on etq_top")
        if "testcase" in rtl and "testcase" not in run:
            entry["testcase"] = rtl["testcase"]
        entry.update(module=rtl["module"], dir=rtl["dir"], seed=rtl.get("seed", 1),
                     env={**rtl.get("env", {}), **run.get("env", {})})
    return entry


def run_one(entry, build, sources, sim_args):
    env = {name: value for name, value in os.environ.items() if name != "ETQ_RANDOM_INIT"}
    paths = [str(entry["dir"]), str(ROOT / "dv"), str(HERE)]
    if env.get("PYTHONPATH"):
        paths.append(env["PYTHONPATH"])
    env["PYTHONPATH"] = os.pathsep.join(paths)
    env["COCOTB_RANDOM_SEED"] = str(entry.get("seed", 1))
    env.pop("COCOTB_TEST_FILTER", None)
    if "testcase" in entry:
        env["COCOTB_TEST_FILTER"] = entry["testcase"]
    for name, value in entry.get("env", {}).items():
        env[name] = str(value)
    cmd = [str(SIM), str(build), "etq_top", entry["module"]] + sources + sim_args
    build.mkdir(parents=True, exist_ok=True)
    print(f"run_gate: {entry['name']}: {entry['module']}"
          f"{' case ' + entry['testcase'] if 'testcase' in entry else ''}, seed {env['COCOTB_RANDOM_SEED']},"
          f" log in {build}/sim.log")
    start = time.time()
    with open(build / "sim.log", "w") as log:
        try:
            code = subprocess.run(cmd, env=env, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=entry.get("timeout", 3600)).returncode
        except subprocess.TimeoutExpired:
            code = "timeout"
    return code, time.time() - start


def main():
    sys.stdout.reconfigure(line_buffering=True)
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True, help="synthesized netlist of etq_top")
    parser.add_argument("--cells", nargs="+", required=True, help="simulation models of the standard cells")
    parser.add_argument("--sim-arg", action="append", default=[], help="extra simulator argument")
    parser.add_argument("--build", default=str(ROOT / "build" / "gate"))
    parser.add_argument("--filter", help="run only the names that contain this text")
    args = parser.parse_args()

    netlist = Path(args.netlist).resolve()
    missing = [path for path in [netlist] + [Path(cell) for cell in args.cells] if not path.is_file()]
    if missing:
        print(f"run_gate: missing inputs: {[str(path) for path in missing]}")
        print("0 passed, 1 failed")
        return 1
    sources = ["-F", str(FILE_LIST), str(netlist)] + [str(Path(cell).resolve()) for cell in args.cells]

    with open(HERE / "runs.toml", "rb") as handle:
        runs = [resolve(run) for run in tomllib.load(handle)["run"]]
    if args.filter:
        runs = [run for run in runs if args.filter in run["name"]]
    if not runs:
        print("run_gate: no runs selected")
        print("0 passed, 1 failed")
        return 1

    build_root = Path(args.build).resolve()
    print(f"run_gate: {len(runs)} runs on {netlist}")
    passed = failed = 0
    for entry in runs:
        build = build_root / entry["name"]
        code, seconds = run_one(entry, build, sources, args.sim_arg)
        cases = read_results(build)
        if not cases:
            failed += 1
            print(f"  FAIL  {entry['name']} no results, exit {code}, {seconds:.0f} s, see {build}/sim.log")
            continue
        for key, bad, skipped in cases:
            if bad or skipped:
                failed += 1
                print(f"  FAIL  {entry['name']}:{key}{' skipped' if skipped else ''}, {seconds:.0f} s")
            else:
                passed += 1
                print(f"  pass  {entry['name']}:{key}, {seconds:.0f} s")
        if code != 0 and not any(bad for _, bad, _ in cases):
            failed += 1
            print(f"  FAIL  {entry['name']} simulator exit {code}, see {build}/sim.log")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
