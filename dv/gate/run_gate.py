#!/usr/bin/env python3
"""Run the gate-level tests of dv/gate/runs.toml on a synthesized netlist."""

import argparse
import os
import re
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

# Testbench top, gate-level file list and netlist module name of each design
DESIGNS = {
    "etq_top": {"top": "etq_top", "files": HERE / "etq_gate.f", "rename": None},
    "etq_dec_top": {"top": "etq_dec_harness", "files": HERE / "etq_dec_gate.f", "rename": "etq_dec_top_gates"},
}


def resolve(run, design, file_list):
    """A run with `rtl_run` takes its RTL entry's module, seed and environment,
    and that entry must build the netlist's design from the netlist's file list."""
    entry = dict(run)
    entry.setdefault("dir", HERE)
    if "rtl_run" in run:
        matches = load_manifests(f"^{run['rtl_run']}$")
        if len(matches) != 1:
            sys.exit(f"run_gate: {run['name']}: RTL run {run['rtl_run']} not found once in the manifests")
        rtl = matches[0]
        if rtl["top"] != DESIGNS[design]["top"]:
            sys.exit(f"run_gate: {run['name']}: RTL run {run['rtl_run']} is not on {DESIGNS[design]['top']}")
        if rtl.get("filelists") != [file_list]:
            sys.exit(f"run_gate: {run['name']}: RTL run {run['rtl_run']} is not built from {file_list}")
        if "testcase" in rtl and "testcase" not in run:
            entry["testcase"] = rtl["testcase"]
        entry.update(module=rtl["module"], dir=rtl["dir"], seed=rtl.get("seed", 1),
                     env={**rtl.get("env", {}), **run.get("env", {})})
    return entry


def parameters_of(file_list):
    """The -G options of a build's file list, which set the parameters of a harness."""
    options = [word for line in (ROOT / file_list).read_text().splitlines()
               for word in line.split("//", 1)[0].split() if word.startswith("-G")]
    return {name[2:]: int(value) for name, _, value in (option.partition("=") for option in options)}


def gate_netlist(netlist, design, parameters, build_root):
    """The netlist itself, or a copy with its top renamed for the harness's shim.
    The source count of the file list must match the netlist's source ports."""
    rename = DESIGNS[design]["rename"]
    if rename is None:
        return netlist
    text = netlist.read_text()
    header = re.compile(rf"^module {design}\(", re.MULTILINE)
    if len(header.findall(text)) != 1:
        sys.exit(f"run_gate: {netlist} does not define module {design} once")
    ports = re.search(r"^\s*input \[(\d+):0\] i_src_tvalid;", text, re.MULTILINE)
    if not ports or int(ports[1]) + 1 != parameters.get("N_SRC"):
        sys.exit(f"run_gate: the source ports of {netlist} do not match N_SRC = {parameters.get('N_SRC')}")
    copy = build_root / "netlist.v"
    build_root.mkdir(parents=True, exist_ok=True)
    copy.write_text(header.sub(f"module {rename}(", text))
    print(f"run_gate: {design} of {netlist} renamed {rename} in {copy}")
    return copy


def run_one(entry, build, top, sources, sim_args):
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
    cmd = [str(SIM), str(build), top, entry["module"]] + sources + sim_args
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
    parser.add_argument("--netlist", required=True, help="synthesized netlist")
    parser.add_argument("--design", choices=sorted(DESIGNS), default="etq_top", help="top module of the netlist")
    parser.add_argument("--file-list", required=True, help="RTL file list of the netlist's build, such as "
                        "rtl/etq_small.f")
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
    if not (ROOT / args.file_list).is_file():
        print(f"run_gate: missing file list {args.file_list}")
        print("0 passed, 1 failed")
        return 1

    # Select the runs of this design, where a filter that only other designs' runs match selects none
    with open(HERE / "runs.toml", "rb") as handle:
        every = tomllib.load(handle)["run"]
    chosen = [run for run in every if not args.filter or args.filter in run["name"]]
    runs = [resolve(run, args.design, args.file_list) for run in chosen
            if run.get("design", "etq_top") == args.design]
    if chosen and not runs:
        print(f"run_gate: no run of {args.design} contains '{args.filter}', so none is run on this netlist")
        return 0
    if not runs:
        print(f"run_gate: no runs of {args.design} selected")
        print("0 passed, 1 failed")
        return 1

    # Give a harness the parameters of the netlist's build
    design = DESIGNS[args.design]
    build_root = Path(args.build).resolve()
    parameters = parameters_of(args.file_list) if design["rename"] else {}
    netlist = gate_netlist(netlist, args.design, parameters, build_root)
    sources = (["-F", str(design["files"])] + [f"-G{name}={value}" for name, value in parameters.items()]
               + [str(netlist)] + [str(Path(cell).resolve()) for cell in args.cells])
    print(f"run_gate: {len(runs)} runs of {args.design} on {netlist}")
    passed = failed = 0
    for entry in runs:
        build = build_root / entry["name"]
        code, seconds = run_one(entry, build, design["top"], sources, args.sim_arg)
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
