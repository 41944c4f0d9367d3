#!/usr/bin/env python3
"""Mutant table of deliberate RTL test bugs"""

import argparse
import concurrent.futures
import csv
import hashlib
import io
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import time
import tomllib
import xml.etree.ElementTree as ET
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "table.rst"
BUILD = ROOT / "build" / "mut"
SEED = "20261220"
MAX_WAIVERS = 2
TIMEOUT = 480
COLUMNS = ("ID", "Class", "Unit", "File", "Line", "Comment above", "Old text", "New text", "Operator",
           "Test", "Result", "Waiver")
CODE = ("Old text", "New text")

# Unit of each RTL file, the comment that starts its assertion logic, and the class and
# test of its lines. Further sections start at their comment and set another class and
# test. A file mapped to None holds no drawable logic.
SEQ, REGS, PLAYER = "sequencer_small", "top_control_regs_small", "player_random"
DEC_ENGINE, DEC_TOP, DEC_OUT = "dec_engine_x_small", "dec_error_rates_small", "dec_output_stalls_small"
DEC_COUNT, DEC_REGS = "dec_err_stale_small", "dec_err_registers_small"
UNITS = {
    "etq_top.sv": None,
    "etq_dec_top.sv": None,
    "etq_timebase.sv": ("timebase", None, "control", SEQ),
    "etq_sequencer.sv": ("sequencer", None, "control", SEQ),
    "etq_seq_queue.sv": ("queue", "// Check the queue and buffer bounds", "control", SEQ),
    "etq_seq_dispatch.sv": ("queue", "// Check the pending list and the command buses", "control", SEQ),
    "etq_branch.sv": ("branch", "// Results arrive a fixed time after their close word", "control", "branch_small"),
    "etq_regs.sv": ("registers", None, "control", REGS),
    "etq_regs_axi.sv": ("registers", "// Handshake rules", "control", REGS),
    "etq_regs_counters.sv": ("registers", None, "control", REGS),
    "etq_sat_count.sv": ("registers", None, "control", REGS),
    "etq_regs_env.sv": ("registers", "// Checks", "control", REGS),
    "etq_result_stream.sv": ("result stream", "// Stream rules", "control", "readout_stream_small"),
    "etq_boxcar.sv": ("boxcar", "// Terms of the checks", "control", "boxcar_random",
                      ("// Carry the decision to the products", "datapath", "boxcar_random")),
    "etq_close_buffer.sv": ("close buffer", None, "control", "readout_results"),
    "etq_tone_results.sv": ("result paths", None, "control", "readout_results"),
    "etq_pulse_player.sv": ("player", "// Checks", "control", PLAYER,
                            ("// Hold an early word 0 while its bank serves the running pulse", "datapath", PLAYER),
                            ("// Carrier, cycles T - 5 to T - 1", "datapath", "player_carrier")),
    "etq_nco.sv": ("nco", "// Commands arrive exactly CMD_LEAD words ahead, one per word and kind", "datapath",
                   "nco_readout_advance"),
    "etq_mixer.sv": ("mixer", None, "datapath", "readout_signals"),
    "etq_discriminator.sv": ("discriminator", None, "datapath", "readout_discriminator"),
    "etq_readout_line.sv": ("readout line", None, "datapath", "readout_windows"),
    "etq_ram_1rw.sv": ("ram", None, "datapath", PLAYER),
    "etq_ram_1r1w.sv": ("ram", None, "datapath", SEQ),
    "etq_dec_intake.sv": ("decoder intake", "// Input rules", "control", DEC_TOP),
    "etq_dec_rounds.sv": ("decoder rounds", "// Rounds complete in order, up to four at a time", "control", DEC_TOP),
    "etq_dec_fifo.sv": ("decoder fifo", "// Occupancy", "control", DEC_TOP),
    "etq_dec_data.sv": ("decoder data", "// Buffer rules", "datapath", DEC_TOP),
    "etq_dec_count.sv": ("decoder count", None, "datapath", DEC_COUNT),
    "etq_dec_engine.sv": ("decoder engine", "// The row copies follow the controller's phase", "datapath", DEC_ENGINE,
                          ("// Load rows while idle, slide after each commit", "control", DEC_ENGINE),
                          ("// Register the edges of the window as loaded", "datapath", DEC_ENGINE)),
    "etq_dec_engine_ctrl.sv": ("decoder engine", "// Commit held until taken", "control", DEC_ENGINE),
    "etq_dec_pe.sv": ("decoder engine", "// Growth saturates at full", "datapath", DEC_ENGINE),
    "etq_dec_frame.sv": ("decoder frame", "// Track the end record of each session, for the checks", "control",
                         DEC_OUT),
    "etq_dec_out.sv": ("decoder output", "// Stream rules, with the reset sampled in the antecedent so that a short "
                       "reset ends the offer", "control", DEC_OUT),
    "etq_dec_regs.sv": ("decoder registers", "// Control pulses", "control", DEC_REGS),
}


def fail(message):
    sys.exit(f"mutants: {message}")


def normalize(text):
    return " ".join(text.split())


def depth_of(text):
    return sum(char in "([{" for char in text) - sum(char in ")]}" for char in text)


def closing_paren(text):
    depth = 0
    for index, char in enumerate(text):
        depth += (char == "(") - (char == ")")
        if char == ")" and depth == 0:
            return index
    return None


def step_of(lines, index):
    """The comment heading the step that holds a line, tool pragmas aside"""
    for text in (line.strip() for line in reversed(lines[:index])):
        if text.startswith("//") and not re.match(r"//\s*(verilator|verilog_format)\b", text):
            return normalize(text[2:])
    return ""


# Candidate lines

DECLARATION = re.compile(r"^\s*(?:[A-Za-z_]\w*(?:::\w+)?)(?:\s+signed)?(?:\s*\[[^\]]*\])*\s+[A-Za-z_]\w*"
                         r"(?:\s*\[[^\]]*\])*\s*;\s*$")
ASSERTION = re.compile(r"^(\w+\s*:\s*)?(assert|assume|cover)\s+property\b")
IF = re.compile(r"(end\s+)?(else\s+)?if\s*\(")
CASE = re.compile(r"(end\s+)?(unique\s+|priority\s+)?case\s*\(")
SKIP_WORDS = ("localparam", "parameter", "typedef", "import", "function", "task", "genvar")


def right_side(code, start):
    """Span of what the first assignment at nesting depth 0 after start assigns"""
    depth = 0
    for index in range(start, len(code)):
        depth += (code[index] in "([{") - (code[index] in ")]}")
        if depth == 0 and code[index] == "=" and code[index + 1:index + 2] != "=" \
                and code[index - 1:index] not in "=!>" and code[index - 2:index] != "<<":
            return [(index + 1, len(code))]
    return []


def scan_file(path):
    """Lines that hold logic, each with the spans an operator may change"""
    unit, checks, klass, test, *sections = UNITS[path.name]
    lines = path.read_text().splitlines()
    markers = {marker: (kind, name) for marker, kind, name in sections}
    for marker in list(markers) + ([checks] if checks else []):
        if sum(line.strip() == marker for line in lines) != 1:
            fail(f"{path.name}: section comment '{marker}' is not found exactly once")
    found, ifdefs, in_checks, skipping, depth, open_kind = [], [], False, False, 0, None
    for number, raw in enumerate(lines, start=1):
        stripped = raw.strip()
        klass, test = markers.get(stripped, (klass, test))
        in_checks = in_checks or stripped == checks

        # Leave out code under `ifdef, since no simulation defines a macro
        if stripped.startswith(("`ifdef", "`ifndef")):
            ifdefs.append(stripped.startswith("`ifdef"))
        elif stripped.startswith("`else"):
            ifdefs[-1] = not ifdefs[-1]
        elif stripped.startswith("`endif"):
            ifdefs.pop()
        if stripped.startswith("`") or any(ifdefs):
            continue
        code = raw.split("//", 1)[0].rstrip()
        body = code.strip()
        if body.startswith("endmodule"):
            in_checks = False
        if not body or in_checks or body.startswith("endmodule"):
            continue

        # Skip assertions and declarations to their end
        if skipping or ASSERTION.match(body) or body.split()[0] in SKIP_WORDS:
            depth = depth_of(body) + (depth if skipping else 0)
            skipping = depth > 0 or not body.endswith(";")
            continue
        if re.search(r"\$(error|fatal|display)|\bbegin\s*:\s*\w+", body):
            open_kind = None
            continue

        # Find the spans of a new statement or of the rest of an open one
        indent = len(code) - len(code.lstrip())
        spans, condition, fresh = [], None, open_kind is None and IF.match(body)
        if fresh:
            open_kind, depth, indent = "cond", 1, code.index("(", indent) + 1
        if open_kind == "cond":
            close = closing_paren("(" * depth + code[indent:])
            if close is None:
                spans.append((indent, len(code)))
                depth += depth_of(code[indent:])
            else:
                close += indent - depth
                spans += [(indent, close)] + right_side(code, close + 1)
                condition = (indent, close) if fresh else None
                tail = code[close + 1:].strip()
                open_kind = "expr" if tail and not tail.endswith((";", "begin")) else None
                depth = depth_of(code[close + 1:])
        elif open_kind == "expr":
            spans.append((indent, len(code)))
            depth += depth_of(body)
            open_kind = None if depth <= 0 and body.endswith(";") else open_kind
        elif CASE.match(body):
            close = closing_paren(code[code.index("("):])
            spans += [(code.index("(") + 1, code.index("(") + close)] if close else []
        elif not DECLARATION.match(code):
            returned = re.search(r"\breturn ", code)
            spans += [(returned.end(), len(code))] if returned else right_side(code, indent)
            if spans and not body.endswith(";"):
                open_kind, depth = "expr", depth_of(body)
        spans = [(a, b) for a, b in spans if code[a:b].strip()]
        if spans and not re.match(r"^\s*(assign\s+)?unused\w*\s*=", code):
            found.append({"key": f"{path.name}:{number}", "file": f"rtl/{path.name}", "line": number,
                          "code": code, "unit": unit, "class": klass, "test": test, "spans": spans,
                          "condition": condition, "step": step_of(lines, number - 1)})
    if ifdefs:
        fail(f"{path.name}: unbalanced conditional compilation")
    return found


# Fault operators, tried in this order on a drawn line

def swap(pattern, table):
    """An operator that replaces the first allowed match of a pattern"""
    def operator(code, allowed, cand):
        for match in re.finditer(pattern, code):
            if match.start() and all(allowed[match.start():match.end()]):
                return code[:match.start()] + table[match.group()] + code[match.end():]
        return None
    return operator


def invert(code, allowed, cand):
    """Negate the if condition or the condition before the first ?, whichever comes first"""
    places = [cand["condition"]] if cand["condition"] else []
    question = next((i for i, char in enumerate(code) if char == "?" and allowed[i]), None)
    if question is not None:
        start, index, depth = max(a for a, b in cand["spans"] if a <= question < b), question - 1, 0
        while index >= start and not (code[index] in "([{," and not depth):
            depth += (code[index] in ")]}") - (code[index] in "([{")
            index -= 1
        places.append((index + 1, question))
    if not places:
        return None
    a, b = min(places)
    inner = code[a:b]
    lead, trail = inner[:len(inner) - len(inner.lstrip())], inner[len(inner.rstrip()):]
    return code[:a] + lead + f"!({inner.strip()})" + trail + code[b:]


def constant(code, allowed, cand):
    for match in re.finditer(r"(\d+)'([sS]?)([dDhHbB])([0-9a-fA-F_]+)|(?<![\w'])(\d+)(?![\w'])", code):
        if not all(allowed[match.start():match.end()]):
            continue
        if not match.group(1):
            return code[:match.start()] + str(int(match.group(5)) + 1) + code[match.end():]
        size, base = int(match.group(1)), {"d": 10, "h": 16, "b": 2}[match.group(3).lower()]
        if size >= 2:
            value = (int(match.group(4).replace("_", ""), base) + 1) % (1 << size)
            digits = {10: str(value), 16: format(value, "x"), 2: format(value, "b")}[base]
            return code[:match.start()] + f"{size}'{match.group(2)}{match.group(3)}{digits}" + code[match.end():]
    return None


def less_one(expr, floor):
    """The expression less one, or None where that empties the select"""
    if expr.isdigit():
        return None if floor.isdigit() and int(expr) - 1 < int(floor) else str(int(expr) - 1)
    match = re.fullmatch(r"(.*\S)\s*-\s*(\d+)", expr)
    return f"{match.group(1)}-{int(match.group(2)) + 1}" if match else f"{expr}-1"


def select(code, allowed, cand):
    for match in re.finditer(r"\[([^\[\]]*)\]", code):
        content = match.group(1)
        if not any(a <= match.start() < b for a, b in cand["spans"]) or "?" in content:
            continue
        indexed = re.match(r"^(.*?)([+-]):(.*)$", content)
        if indexed:
            width = less_one(indexed.group(3).strip(), "1")
            new = width and f"[{indexed.group(1)}{indexed.group(2)}:{width}]"
        elif ":" in content:
            high, low = (part.strip() for part in content.split(":", 1))
            new = less_one(high, low) and f"[{less_one(high, low)}:{low}]"
        else:
            new = None
        if new:
            return code[:match.start()] + new + code[match.end():]
    return None


OPERATORS = {
    "eq": swap(r"(?<![=!])(==|!=)(?!=)", {"==": "!=", "!=": "=="}),
    "relational": swap(r"(?<![<>=!|-])(<=|>=|<|>)(?![<>=])", {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}),
    "plus-minus": swap(r"(?<![+-])(?<!\d[eE])[+-](?![+\-:>=]|$)", {"+": "-", "-": "+"}),
    "and-or": swap(r"(?<![&|])[&|](?![&|=-]|$)", {"&": "|", "|": "&"}),
    "logical": swap(r"&&|\|\|", {"&&": "||", "||": "&&"}),
    "invert": invert,
    "constant": constant,
    "one-to-zero": swap(r"1'b1\b", {"1'b1": "1'b0"}),
    "select": select,
}


def choose_fault(cand):
    """The first operator that changes the line, outside any [...] select"""
    code, depth, allowed = cand["code"], 0, []
    for index, char in enumerate(code):
        depth += (char == "[") - (char == "]")
        allowed.append(char not in "[]" and depth == 0 and any(a <= index < b for a, b in cand["spans"]))
    for name, operator in OPERATORS.items():
        new = operator(code, allowed, cand)
        if new and new != code:
            return name, new
    return None, None


# Table

NOTE = re.compile(r"positions\s+1\s+to\s+(\d+)\s+of\s+the\s+shuffled\s+list\s+of\s+(\d+)\s+"
                  r"candidate\s+lines\s+\(list\s+digest\s+(\w+)\)")


def read_table():
    """The title, the draw notes (last position, list length, digest), the rows and the text after them"""
    text = TABLE.read_text()
    head, _, body = text.partition(":header:")
    if "The draw used" not in head:
        fail("the table lacks its draw note")
    lines = body.splitlines(keepends=True)[1:]
    end = next((i for i, line in enumerate(lines) if line.strip() and not line.startswith("   ")), len(lines))
    data = [line[3:] for line in lines[:end] if line.strip() and not line.strip().startswith(":")]
    rows = []
    for values in csv.reader(io.StringIO("".join(data)), skipinitialspace=True):
        if len(values) != len(COLUMNS):
            fail(f"table row {values[:1]} has {len(values)} fields, expected {len(COLUMNS)}")
        row = dict(zip(COLUMNS, values))
        rows.append(row | {name: row[name].removeprefix("``").removesuffix("``") for name in CODE})
    notes = [(int(u), int(t), d) for u, t, d in NOTE.findall(head)]
    return head[:head.index("The draw used")], notes, rows, "".join(lines[end:])


def write_table(title, notes, rows, trailer):
    out = io.StringIO()
    writer = csv.writer(out, quoting=csv.QUOTE_ALL, lineterminator="\n")
    for row in rows:
        writer.writerow([f"``{row[name]}``" if name in CODE else row[name] for name in COLUMNS])
    text = title + "\n".join(f"The draw used positions 1 to {used} of the shuffled list of {total}\n"
                              f"candidate lines (list digest {digest}).\n" for used, total, digest in notes)
    text += "\n.. csv-table::\n   :header: " + ", ".join(f'"{name}"' for name in COLUMNS) + "\n\n"
    text += "".join("   " + line + "\n" for line in out.getvalue().splitlines())
    TABLE.write_text(text + ("\n" + trailer.lstrip("\n") if trailer.strip() else ""))


def check_tests(root, tests):
    names = []
    for manifest in sorted(root.glob("dv/**/tests*.toml")):
        names += [entry["name"] for entry in tomllib.loads(manifest.read_text()).get("test", [])]
    for test in tests:
        if names.count(test) != 1:
            fail(f"test '{test}' names {names.count(test)} manifest entries, expected exactly one")


# Draw

def command_draw(args):
    paths = sorted({path for pattern in args.files for path in ROOT.glob(pattern)
                    if path.suffix == ".sv" and not path.name.endswith("_pkg.sv")})
    missing = [path.name for path in paths if path.name not in UNITS]
    if args.count < 1:
        fail("the count of rows to add must be one or more")
    if not paths or missing:
        fail(f"no unit entry for {', '.join(missing)}" if missing else "no RTL file matches")
    candidates = {c["key"]: c for path in paths if UNITS[path.name] for c in scan_file(path)}
    keys = sorted(candidates)
    digest = hashlib.sha256("\n".join(f"{k} {candidates[k]['code'].strip()}" for k in keys).encode())
    digest = digest.hexdigest()[:12]
    title, notes, rows, trailer = read_table()
    print(f"mutants: {len(keys)} candidate lines in {len(paths)} files, list digest {digest}")

    # Shuffle from a seeded cipher stream. A repeating source such as the output of yes makes
    # shuf step through the sorted list in strides, which clustered the first draw.
    stream = f"openssl enc -aes-256-ctr -pass pass:{SEED} -nosalt -pbkdf2 </dev/zero 2>/dev/null"
    proc = subprocess.run(["bash", "-c", f"shuf --random-source=<({stream})"], input="\n".join(keys) + "\n",
                          capture_output=True, text=True)
    order = proc.stdout.split()
    if proc.returncode != 0 or sorted(order) != keys:
        fail(f"shuf failed or changed the list: {proc.stderr.strip()}")

    # Walk on from where the last draw of this list stopped, and only add rows
    position = next((used for used, _, d in notes if d == digest), 0)
    want = {"control": args.count // 2, "datapath": args.count - args.count // 2}
    taken = {(row["File"], row["Old text"]) for row in rows}
    next_id = max((int(n) for n in re.findall(r"\bm(\d+)\b", TABLE.read_text())), default=0) + 1
    check_tests(ROOT, {c["test"] for c in candidates.values()})
    while any(want.values()) and position < len(order):
        cand = candidates[order[position]]
        position += 1
        if not want[cand["class"]] or (cand["file"], cand["code"].strip()) in taken:
            continue
        name, new = choose_fault(cand)
        if name is None:
            print(f"  passed over, no operator applies: {cand['key']} {cand['code'].strip()}")
            continue
        rows.append({"ID": f"m{next_id:02d}", "Class": cand["class"], "Unit": cand["unit"], "File": cand["file"],
                     "Line": str(cand["line"]), "Comment above": cand["step"], "Old text": cand["code"].strip(),
                     "New text": new.strip(), "Operator": name, "Test": cand["test"], "Result": "not run",
                     "Waiver": ""})
        taken.add((cand["file"], cand["code"].strip()))
        want[cand["class"]] -= 1
        next_id += 1
        print(f"  {rows[-1]['ID']} {cand['class']:8s} {cand['key']:30s} {name:12s} {rows[-1]['Old text']}")
    if any(want.values()):
        fail(f"the candidate list ran out, still wanting {want}")
    notes = [note for note in notes if note[2] != digest] + [(position, len(order), digest)]
    write_table(title, notes, rows, trailer)
    print(f"mutants: {args.count} rows added, {len(rows)} in the table, positions 1 to {position} used")
    return 0


# Run

def copy_tree(source, target):
    shutil.rmtree(target, ignore_errors=True)
    shutil.copytree(source, target, symlinks=True, ignore=lambda folder, names: [
        n for n in names if n == "__pycache__" or (Path(folder) == source and n in ("build", ".git"))])


def locate(lines, row):
    """Index of the row's line, matched by its text and the comment above it, or None"""
    old, recorded = normalize(row["Old text"]), int(row["Line"]) - 1
    matches = [i for i, line in enumerate(lines) if normalize(line) == old]
    in_step = [i for i in matches if row["Comment above"] and step_of(lines, i) == row["Comment above"]]
    if len(in_step) == 1:
        return in_step[0]
    if in_step:
        return recorded if recorded in in_step else None
    return matches[0] if len(matches) == 1 else None


def judge(tree, row, test):
    """Plant a row's fault in a fresh copy, or none for a baseline, run its test and judge it"""
    copy, line = BUILD / (row["ID"] if row else f"base_{test}"), None
    copy_tree(tree, copy)
    if row:
        lines = (copy / row["File"]).read_text().splitlines(keepends=True)
        index = locate(lines, row)
        if index is None:
            return "invalid", "line gone", 0.0, None
        indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["New text"] + ("\n" if lines[index].endswith("\n") else "")
        (copy / row["File"]).write_text("".join(lines))
        line = index + 1

    # Run the test alone, and kill the whole run at the wall-clock limit. A mutant's run stops
    # after its first failed test case, because one failure kills it, while a baseline runs
    # every case.
    build, start = copy / "build" / "run" / test, time.time()
    env = dict(os.environ, COCOTB_MAX_FAILURES="1") if row else dict(os.environ)
    with open(copy / "run.log", "w") as log:
        proc = subprocess.Popen([sys.executable, "dv/run_tests.py", "--filter", f"^{re.escape(test)}$", "--jobs", "1",
                                 "--build", str(build.parent)], cwd=copy, env=env, stdout=log, stderr=subprocess.STDOUT,
                                start_new_session=True)
        try:
            code = proc.wait(timeout=TIMEOUT)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return "invalid", f"wall-clock time-out after {TIMEOUT} s", time.time() - start, line
    seconds = time.time() - start

    # Judge the run by its results file, then by the simulator's exit status
    if not (build / "results.xml").exists():
        log_text = (build / "sim.log").read_text(errors="replace") if (build / "sim.log").exists() else ""
        reason = "the simulation stopped without results" if "Running tests" in log_text else "build error"
        return "invalid", reason, seconds, line
    cases = [(case.get("name"), case.find("failure") if case.find("failure") is not None else case.find("error"),
              case.find("skipped") is not None) for case in ET.parse(build / "results.xml").getroot().iter("testcase")]
    if not cases or any(skipped for _, _, skipped in cases):
        return "invalid", "a test case was skipped" if cases else "no test cases ran", seconds, line
    # Leave out the cases that cocotb marked failed without running them, once the first failed
    failed = [(name, failure) for name, failure, _ in cases if failure is not None
              and failure.get("type") != "RegressionTerminated"]
    if failed:
        kind = "cycle watchdog" if any("cycle watchdog" in f.get("message", "") for _, f in failed) else "test failed"
        names = ", ".join(name for name, _ in failed[:3]) + (f" and {len(failed) - 3} more" if len(failed) > 3 else "")
        return "killed", f"{kind}: {names}", seconds, line
    exit_match = re.search(r"simulator exit (\S+)", (copy / "run.log").read_text())
    if exit_match or code != 0:
        return "killed", f"design assertion, simulator exit {exit_match[1] if exit_match else code}", seconds, line
    return "survived", "", seconds, line


def command_run(args):
    title, notes, rows, trailer = read_table()
    chosen = [row for row in rows if not args.only or re.fullmatch(args.only, row["ID"])]
    if not chosen:
        fail(f"no row matches '{args.only}'")
    if sum(bool(row["Waiver"].strip()) for row in rows) > MAX_WAIVERS:
        fail(f"more than {MAX_WAIVERS} rows carry a waiver")

    # Copy the working tree once, so every run sees the same sources
    tree = BUILD / "tree"
    copy_tree(ROOT, tree)
    tests = sorted({row["Test"] for row in chosen})
    check_tests(tree, tests)
    for row in chosen:
        if not (tree / row["File"]).exists():
            fail(f"{row['ID']}: {row['File']} does not exist")
    print(f"mutants: {len(chosen)} mutants and {len(tests)} unmutated baselines on {args.jobs} jobs, "
          f"{TIMEOUT} s wall-clock limit each", flush=True)

    # Start the baselines ahead of the mutants, and the longest test first
    jobs = sorted([(None, test) for test in tests] + [(row, row["Test"]) for row in chosen],
                  key=lambda job: (job[0] is not None, job[1] != "top_random_small"))
    base, outcome, job_seconds = {}, {}, 0.0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(judge, tree, row, test): (row, test) for row, test in jobs}
        for future in concurrent.futures.as_completed(futures):
            (row, test), result = futures[future], future.result()
            job_seconds += result[2]
            if row is None:
                base[test] = result
                state = "pass" if result[0] == "survived" else f"FAIL ({result[1]})"
                print(f"  baseline  {test:24s} {state}, {result[2]:.0f} s", flush=True)
                continue
            outcome[row["ID"]] = result
            verdict = result[0] + (" waived" if result[0] == "survived" and row["Waiver"].strip() else "")
            print(f"  {verdict:15s} {row['ID']} {row['Class']:8s} {row['File']}:{result[3] or row['Line']:<5} "
                  f"{test:22s} {result[2]:4.0f} s{f' ({result[1]})' if result[1] else ''}", flush=True)

    # Judge a mutant only against a passing baseline
    status = 0
    for test, result in sorted(base.items()):
        if result[0] != "survived":
            print(f"mutants: baseline {test} did not pass ({result[1]}), so its mutants cannot be judged")
            status = 1
    for row in chosen:
        if base[row["Test"]][0] != "survived":
            outcome[row["ID"]] = ("invalid", "baseline failed") + outcome[row["ID"]][2:]
    verdicts = [outcome[row["ID"]][0] for row in chosen]
    print(f"{verdicts.count('killed')} killed, {verdicts.count('survived')} survived, "
          f"{verdicts.count('invalid')} invalid")
    for row in chosen:
        verdict, reason, _, line = outcome[row["ID"]]
        waived = verdict == "survived" and row["Waiver"].strip()
        if verdict == "survived" and not waived:
            print(f"mutants: {row['ID']} survived without a waiver: {row['File']}:{row['Line']} "
                  f"'{row['Old text']}' -> '{row['New text']}' under {row['Test']}")
            status = 1
        elif verdict == "invalid":
            print(f"mutants: {row['ID']} is invalid ({reason}), remove the row and draw again")
            status = 1
        if args.record:
            row["Result"] = "survived, waived" if waived else verdict + (f" ({reason})" if reason else "")
            row["Line"] = str(line or row["Line"])
    if args.record:
        write_table(title, notes, rows, trailer)
        print("mutants: results written to the table")
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"job seconds: {job_seconds:.0f} (CPU {usage.ru_utime + usage.ru_stime:.0f})")
    return status


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw = sub.add_parser("draw", help="append rows drawn from the named RTL files")
    draw.add_argument("files", nargs="+", help="RTL files or glob patterns, from the repository top")
    draw.add_argument("--count", type=int, required=True, help="rows to add, half of them control")
    run = sub.add_parser("run", help="run each row on its own copy of the tree")
    run.add_argument("--jobs", type=int, default=os.cpu_count())
    run.add_argument("--only", help="regular expression on row IDs")
    run.add_argument("--record", action="store_true", help="write the results into the table")
    args = parser.parse_args()
    return command_draw(args) if args.command == "draw" else command_run(args)


if __name__ == "__main__":
    sys.exit(main())
