#!/usr/bin/env python3
"""Mutant table of deliberate RTL test bugs."""

import argparse
import concurrent.futures
import csv
import hashlib
import io
import os
import re
import shutil
import signal
import subprocess
import sys
import time
import tomllib
import xml.etree.ElementTree as ET
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
RTL = ROOT / "rtl"
TABLE = ROOT / "dv" / "mutants" / "table.rst"
BUILD = ROOT / "build" / "mut"

SEED = "20261220"
PER_CLASS = 15
CLASSES = ("control", "datapath")
MAX_WAIVERS = 2
EXCLUDED_FILES = {"etq_pkg.sv", "etq_sine_pkg.sv", "etq_top.sv"}
COPY_IGNORE = {"build", ".git", "__pycache__"}

CONTROL = "control"
DATAPATH = "datapath"
TOP_TEST = "top_random_small"
REGS_TEST = "top_control_regs_small"
SEQ_TEST = "sequencer_small"


@dataclass
class Unit:
    """One RTL file: its unit name, where its checker logic starts, and its sections.

    Every section begins at a comment (None for the top of the file) and gives the class
    and test of the lines below it."""

    name: str
    checks: str | None
    sections: list


UNITS = {
    "etq_timebase.sv": Unit("timebase", None, [(None, CONTROL, SEQ_TEST)]),
    "etq_sequencer.sv": Unit("sequencer", None, [(None, CONTROL, SEQ_TEST)]),
    "etq_seq_queue.sv": Unit("queue", "// Check the queue and buffer bounds", [(None, CONTROL, SEQ_TEST)]),
    "etq_branch.sv": Unit("branch", "// Results arrive a fixed time after their close word", [(None, CONTROL, "branch_small")]),
    "etq_regs.sv": Unit("registers", None, [(None, CONTROL, REGS_TEST)]),
    "etq_regs_axi.sv": Unit("registers", "// Handshake rules", [(None, CONTROL, REGS_TEST)]),
    "etq_regs_counters.sv": Unit("registers", None, [(None, CONTROL, REGS_TEST)]),
    "etq_regs_env.sv": Unit("registers", "// Checks", [(None, CONTROL, REGS_TEST)]),
    "etq_result_stream.sv": Unit("result stream", "// Stream rules", [(None, CONTROL, "readout_stream_small")]),
    "etq_boxcar.sv": Unit("boxcar", "// Terms of the checks", [
        (None, CONTROL, "boxcar_random"),
        ("// Carry the decision to the products", DATAPATH, "boxcar_random"),
    ]),
    "etq_close_buffer.sv": Unit("close buffer", None, [(None, CONTROL, "readout_results")]),
    "etq_tone_results.sv": Unit("result paths", None, [(None, CONTROL, "readout_results")]),
    "etq_pulse_player.sv": Unit("player", "// Checks", [
        (None, CONTROL, "player_random"),
        ("// Hold an early word 0 while its bank serves the running pulse", DATAPATH, "player_random"),
        ("// Carrier, cycles T - 5 to T - 1", DATAPATH, "player_carrier"),
    ]),
    "etq_nco.sv": Unit("nco", "// Commands arrive exactly CMD_LEAD words ahead, one per word and kind",
                       [(None, DATAPATH, "nco_readout_advance")]),
    "etq_mixer.sv": Unit("mixer", None, [(None, DATAPATH, "readout_signals")]),
    "etq_discriminator.sv": Unit("discriminator", None, [(None, DATAPATH, "readout_discriminator")]),
    "etq_readout_line.sv": Unit("readout line", None, [(None, DATAPATH, "readout_windows")]),
    "etq_ram_1rw.sv": Unit("ram", None, [(None, DATAPATH, "player_random")]),
    "etq_ram_1r1w.sv": Unit("ram", None, [(None, DATAPATH, SEQ_TEST)]),
}

# Fault operators, in the order they are tried on a drawn line
OPERATORS = (
    "eq",
    "relational",
    "plus-minus",
    "and-or",
    "logical",
    "invert",
    "constant",
    "one-to-zero",
    "select",
)

COLUMNS = ("ID", "Class", "Unit", "File", "Line", "Comment above", "Old text", "New text", "Operator",
           "Test", "Result", "Waiver")
CODE_COLUMNS = ("Old text", "New text")


def fail(message):
    sys.exit(f"mutants: {message}")


# Line scanning


@dataclass
class Candidate:
    file: str
    line: int
    text: str
    unit: str
    klass: str
    test: str
    spans: list = field(default_factory=list)
    condition: tuple | None = None
    step: str = ""

    @property
    def key(self):
        return f"{self.file}:{self.line}"


def strip_comment(line):
    return line.split("//", 1)[0].rstrip()


def depth_changes(text):
    depth = 0
    for char in text:
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
    return depth


def matching_paren(text, start):
    """Index of the parenthesis closing the one at start, or None past the line end."""
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return None


def assignment_at(text, start):
    """Index and length of the first assignment operator at nesting depth 0, or None."""
    depth = 0
    index = start
    while index < len(text):
        char = text[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char == "=":
            before = text[index - 1] if index > 0 else ""
            after = text[index + 1] if index + 1 < len(text) else ""
            if after == "=" or before in "=!>":
                index += 2 if after == "=" else 1
                continue
            if before == "<":
                if index >= 2 and text[index - 2] == "<":
                    index += 1
                    continue
                return index - 1, 2
            return index, 1
        index += 1
    return None


DECLARATION = re.compile(
    r"^\s*(?:[A-Za-z_]\w*(?:::\w+)?)(?:\s+signed)?(?:\s*\[[^\]]*\])*\s+[A-Za-z_]\w*"
    r"(?:\s*\[[^\]]*\])*\s*;\s*$")
CASE_LABEL = re.compile(r"^(\s*(?:default|\d+'[sS]?[dDhHbB][0-9a-fA-F_]+|\d+|[A-Za-z_]\w*"
                        r"(?:\[[^\]]*\])?)\s*:)(?!:)")
INSTANCE = re.compile(r"^\s*[A-Za-z_]\w*\s+(?:#\s*\(|[A-Za-z_]\w*\s*\()\s*$")
NAMED_BLOCK = re.compile(r"\bbegin\s*:\s*\w+")
SKIP_WORDS = ("localparam", "parameter", "typedef", "import", "function", "task", "genvar")


def scan_file(path, unit):
    """Candidate lines of one file: lines that hold logic, with their mutable spans."""
    lines = path.read_text().splitlines()
    markers = [m for m, _, _ in unit.sections if m] + ([unit.checks] if unit.checks else [])
    for marker in markers:
        count = sum(1 for line in lines if line.strip() == marker)
        if count != 1:
            fail(f"{path.name}: section comment '{marker}' found {count} times, expected once")

    candidates = []
    klass, test = unit.sections[0][1], unit.sections[0][2]
    section_by_marker = {m: (c, t) for m, c, t in unit.sections if m}
    in_header = False
    in_instance = False
    skip_statement = False
    skip_depth = 0
    in_assert = False
    assert_depth = 0
    ifdef_stack = []
    in_checks = False
    open_kind = None
    open_depth = 0

    for number, raw in enumerate(lines, start=1):
        stripped = raw.strip()
        if stripped in section_by_marker:
            klass, test = section_by_marker[stripped]
        if unit.checks and stripped == unit.checks:
            in_checks = True

        # Conditional compilation: no simulation defines a macro
        if stripped.startswith("`ifdef") or stripped.startswith("`ifndef"):
            ifdef_stack.append(stripped.startswith("`ifdef"))
            continue
        if stripped.startswith("`else"):
            ifdef_stack[-1] = not ifdef_stack[-1]
            continue
        if stripped.startswith("`endif"):
            ifdef_stack.pop()
            continue
        if any(ifdef_stack):
            continue

        code = strip_comment(raw)
        body = code.strip()
        if not body:
            continue
        if body.startswith("endmodule"):
            in_checks = False
            continue
        if in_checks:
            continue

        # Module header and instances, up to their closing parenthesis
        if body.startswith("module "):
            in_header = True
        if in_header:
            if body == ");":
                in_header = False
            continue
        if INSTANCE.match(code) and not body.startswith(("if", "else", "for", "case")):
            in_instance = True
        if in_instance:
            if body == ");":
                in_instance = False
            continue

        # Assertions, labelled or not, up to their semicolon
        if re.match(r"^(\w+\s*:\s*)?(assert|assume|cover)\s+property\b", body) or in_assert:
            if not in_assert:
                in_assert = True
                assert_depth = 0
            assert_depth += depth_changes(body)
            if assert_depth <= 0 and body.endswith(";"):
                in_assert = False
            continue

        # Declarations that may span lines
        if skip_statement or body.split()[0] in SKIP_WORDS:
            if not skip_statement:
                skip_statement = True
                skip_depth = 0
            skip_depth += depth_changes(body)
            if skip_depth <= 0 and (body.endswith(";") or body.endswith(");")):
                skip_statement = False
            continue

        if "$error" in body or "$fatal" in body or "$display" in body or NAMED_BLOCK.search(body):
            open_kind = None
            continue

        spans = []
        condition = None
        if open_kind:
            # Continuation of an unfinished statement or condition
            if open_kind == "cond":
                depth = open_depth
                close = None
                for index, char in enumerate(code):
                    if char == "(":
                        depth += 1
                    elif char == ")":
                        depth -= 1
                        if depth == 0:
                            close = index
                            break
                if close is None:
                    spans.append((len(code) - len(code.lstrip()), len(code)))
                    open_depth = depth
                else:
                    spans.append((len(code) - len(code.lstrip()), close))
                    open_kind = None
                    rest = code[close + 1:]
                    spans += statement_spans(code, close + 1)
                    if rest.strip() and not rest.strip().endswith((";", "begin")):
                        open_kind = "expr"
            else:
                spans.append((len(code) - len(code.lstrip()), len(code)))
                open_depth += depth_changes(body)
                if open_depth <= 0 and body.endswith(";"):
                    open_kind = None
        else:
            start = len(code) - len(code.lstrip())
            rest = code[start:]
            match = re.match(r"end\s+", rest)
            if match:
                start += match.end()
                rest = code[start:]
            if rest.startswith("for ") or rest.startswith("for("):
                close = matching_paren(code, code.index("(", start))
                if close is None:
                    continue
                spans += statement_spans(code, close + 1)
            elif re.match(r"(else\s+)?if\s*\(", rest):
                paren = code.index("(", start)
                close = matching_paren(code, paren)
                if close is None:
                    spans.append((paren + 1, len(code)))
                    open_kind = "cond"
                    open_depth = depth_changes(code[paren:])
                else:
                    spans.append((paren + 1, close))
                    condition = (paren + 1, close)
                    tail = code[close + 1:].strip()
                    spans += statement_spans(code, close + 1)
                    if tail and not tail.endswith((";", "begin")):
                        open_kind = "expr"
                        open_depth = depth_changes(code[close + 1:])
            elif re.match(r"else\b", rest):
                spans += statement_spans(code, start + 4)
            elif re.match(r"(unique\s+|priority\s+)?case\s*\(", rest):
                paren = code.index("(", start)
                close = matching_paren(code, paren)
                if close is not None:
                    spans.append((paren + 1, close))
            elif DECLARATION.match(code):
                continue
            else:
                label = CASE_LABEL.match(code)
                offset = label.end() if label and "?" not in code[:label.end()] else start
                offset += len(code[offset:]) - len(code[offset:].lstrip())
                if code.startswith("assign ", offset):
                    offset += len("assign ")
                if code.startswith("return ", offset):
                    spans.append((offset + len("return "), len(code)))
                else:
                    spans += statement_spans(code, offset)
                if spans and not body.endswith(";"):
                    open_kind = "expr"
                    open_depth = depth_changes(body)
        spans = [(a, b) for a, b in spans if code[a:b].strip()]
        if not spans:
            continue
        if lvalue_is_sink(code):
            continue
        candidates.append(Candidate(path.name, number, code, unit.name, klass, test, spans, condition,
                                    step_of(lines, number - 1)))
    if ifdef_stack:
        fail(f"{path.name}: unbalanced conditional compilation")
    return candidates


def statement_spans(code, start):
    """The right-hand side of an assignment statement found from start, or nothing."""
    found = assignment_at(code, start)
    if not found:
        return []
    index, length = found
    end = len(code)
    return [(index + length, end)]


def lvalue_is_sink(code):
    """Lint sinks, assignments to signals that nothing reads, hold no function."""
    return re.match(r"^\s*(assign\s+)?unused\w*\s*=", code) is not None


def collect():
    files = sorted(p for p in RTL.glob("etq_*.sv") if p.name not in EXCLUDED_FILES)
    candidates = []
    for path in files:
        unit = UNITS.get(path.name)
        if unit is None:
            fail(f"{path.name} has no unit entry in {Path(__file__).name}")
        candidates += scan_file(path, unit)
    return candidates


# Fault operators


def bracket_mask(code, spans):
    """Characters an operator may change: inside a span, outside any [...] select."""
    allowed = [False] * len(code)
    for a, b in spans:
        depth = 0
        for index in range(len(code)):
            char = code[index]
            if char == "[":
                depth += 1
            elif char == "]":
                depth -= 1
            elif a <= index < b and depth == 0:
                allowed[index] = True
    return allowed


def find(code, allowed, pattern, ok=None):
    for match in re.finditer(pattern, code):
        if all(allowed[i] for i in range(match.start(), match.end())):
            if ok is None or ok(match):
                return match
    return None


def op_eq(code, allowed, cand):
    match = find(code, allowed, r"(?<![=!])(==|!=)(?!=)")
    if match:
        new = "!=" if match.group(1) == "==" else "=="
        return code[:match.start()] + new + code[match.end():]
    return None


def op_relational(code, allowed, cand):
    match = find(code, allowed, r"(?<![<>=!|-])(<=|>=|<|>)(?![<>=])")
    if match:
        swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
        return code[:match.start()] + swap[match.group(1)] + code[match.end():]
    return None


def op_plus_minus(code, allowed, cand):
    def ok(match):
        before = code[match.start() - 1] if match.start() else ""
        after = code[match.end()] if match.end() < len(code) else ""
        return before not in "+-" and after not in "+-:>=" and not re.search(r"\d[eE]$", code[:match.start()])

    match = find(code, allowed, r"[+-]", ok)
    if match:
        new = "-" if match.group() == "+" else "+"
        return code[:match.start()] + new + code[match.end():]
    return None


def op_and_or(code, allowed, cand):
    def ok(match):
        before = code[match.start() - 1] if match.start() else ""
        after = code[match.end()] if match.end() < len(code) else ""
        return before not in "&|" and after not in "&|=-"

    match = find(code, allowed, r"[&|]", ok)
    if match:
        new = "|" if match.group() == "&" else "&"
        return code[:match.start()] + new + code[match.end():]
    return None


def op_logical(code, allowed, cand):
    match = find(code, allowed, r"&&|\|\|")
    if match:
        new = "||" if match.group() == "&&" else "&&"
        return code[:match.start()] + new + code[match.end():]
    return None


def op_invert(code, allowed, cand):
    places = []
    if cand.condition:
        a, b = cand.condition
        places.append((a, b))
    for index, char in enumerate(code):
        if char == "?" and allowed[index]:
            start = ternary_condition_start(code, index, cand.spans)
            if start is not None:
                places.append((start, index))
            break
    if not places:
        return None
    a, b = min(places)
    inner = code[a:b].strip()
    lead = code[a:b][: len(code[a:b]) - len(code[a:b].lstrip())]
    trail = code[a:b][len(code[a:b].rstrip()):]
    return code[:a] + lead + f"!({inner})" + trail + code[b:]


def ternary_condition_start(code, question, spans):
    span_start = max((a for a, b in spans if a <= question < b), default=None)
    if span_start is None:
        return None
    depth = 0
    index = question - 1
    while index >= span_start:
        char = code[index]
        if char in ")]}":
            depth += 1
        elif char in "([{":
            if depth == 0:
                return index + 1
            depth -= 1
        elif char == "," and depth == 0:
            return index + 1
        index -= 1
    return span_start


SIZED = r"(\d+)'([sS]?)([dDhHbB])([0-9a-fA-F_]+)"


def op_constant(code, allowed, cand):
    pattern = SIZED + r"|(?<![\w'])(\d+)(?![\w'])"
    for match in re.finditer(pattern, code):
        if not all(allowed[i] for i in range(match.start(), match.end())):
            continue
        if match.group(1):
            size = int(match.group(1))
            if size < 2:
                continue
            base = {"d": 10, "h": 16, "b": 2}[match.group(3).lower()]
            value = (int(match.group(4).replace("_", ""), base) + 1) % (1 << size)
            digits = {10: str(value), 16: format(value, "x"), 2: format(value, "b")}[base]
            new = f"{size}'{match.group(2)}{match.group(3)}{digits}"
        else:
            new = str(int(match.group(5)) + 1)
        return code[:match.start()] + new + code[match.end():]
    return None


def op_one_to_zero(code, allowed, cand):
    match = find(code, allowed, r"1'b1\b")
    if match:
        return code[:match.start()] + "1'b0" + code[match.end():]
    return None


def op_select(code, allowed, cand):
    inside = [False] * len(code)
    for a, b in cand.spans:
        for index in range(a, b):
            inside[index] = True
    for match in re.finditer(r"\[([^\[\]]*)\]", code):
        if not inside[match.start()]:
            continue
        content = match.group(1)
        if "?" in content:
            continue
        indexed = re.match(r"^(.*?)([+-]):(.*)$", content)
        if indexed:
            base, sign, width = indexed.groups()
            new_width = decrement(width.strip(), "1")
            if new_width is None:
                continue
            new = f"[{base}{sign}:{new_width}]"
        elif ":" in content:
            high, low = content.split(":", 1)
            new_high = decrement(high.strip(), low.strip())
            if new_high is None:
                continue
            new = f"[{new_high}:{low}]"
        else:
            continue
        return code[:match.start()] + new + code[match.end():]
    return None


def decrement(expr, floor):
    """The expression less one, or None where that empties the select."""
    if re.fullmatch(r"\d+", expr):
        value = int(expr) - 1
        if re.fullmatch(r"\d+", floor) and value < int(floor):
            return None
        return str(value)
    match = re.fullmatch(r"(.*\S)\s*-\s*(\d+)", expr)
    if match:
        return f"{match.group(1)}-{int(match.group(2)) + 1}"
    return f"{expr}-1"


APPLY = {
    "eq": op_eq,
    "relational": op_relational,
    "plus-minus": op_plus_minus,
    "and-or": op_and_or,
    "logical": op_logical,
    "invert": op_invert,
    "constant": op_constant,
    "one-to-zero": op_one_to_zero,
    "select": op_select,
}


def choose_fault(cand):
    """The first operator that applies to the line, and the new line."""
    allowed = bracket_mask(cand.text, cand.spans)
    for name in OPERATORS:
        new = APPLY[name](cand.text, allowed, cand)
        if new is not None and new != cand.text:
            return name, new
    return None, None


# Table


HEADER = """\
Mutant table
============

These are deliberate test bugs. Every row is a one-line fault that
``scripts/mutants.py run`` plants in its own copy of the repository under
``build/mut/<ID>/``, never in ``rtl/``, to show that the named test fails on
it. The rows were drawn by ``scripts/mutants.py draw``, and
``dv/mutants/README.rst`` describes the draw and how to run the table.

"""


def draw_note(used, total, digest):
    return (f"The draw used positions 1 to {used} of the shuffled list of {total}\n"
            f"candidate lines (list digest {digest}).\n")


def read_table():
    """The draw note, the rows, and any text that follows the table."""
    if not TABLE.exists():
        return None, [], ""
    text = TABLE.read_text()
    note = re.search(r"positions\s+1\s+to\s+(\d+)\s+of\s+the\s+shuffled\s+list\s+of\s+(\d+)\s+"
                     r"candidate\s+lines\s+\(list\s+digest\s+(\w+)\)", text)
    rows = []
    trailer = ""
    body = text.split(":header:", 1)
    if len(body) == 2:
        lines = body[1].splitlines(keepends=True)[1:]
        data = []
        for index, line in enumerate(lines):
            if line.strip() and not line.startswith("   "):
                trailer = "".join(lines[index:])
                break
            if line.strip() and not line.strip().startswith(":"):
                data.append(line[3:])
        for values in csv.reader(io.StringIO("".join(data)), skipinitialspace=True):
            if not values:
                continue
            if len(values) != len(COLUMNS):
                fail(f"table row {values[:1]} has {len(values)} fields, expected {len(COLUMNS)}")
            row = dict(zip(COLUMNS, values))
            for name in CODE_COLUMNS:
                row[name] = row[name][2:-2] if row[name].startswith("``") else row[name]
            rows.append(row)
    if rows and not note:
        fail(f"{TABLE.relative_to(ROOT)} lacks its draw note")
    found = (int(note.group(1)), int(note.group(2)), note.group(3)) if note else None
    return found, rows, trailer


def write_table(rows, used, total, digest, trailer=""):
    out = io.StringIO()
    writer = csv.writer(out, quoting=csv.QUOTE_ALL, lineterminator="\n")
    for row in rows:
        values = [row[name] for name in COLUMNS]
        for name in CODE_COLUMNS:
            index = COLUMNS.index(name)
            values[index] = f"``{values[index]}``"
        writer.writerow(values)
    header = ", ".join(f'"{name}"' for name in COLUMNS)
    body = "\n".join("   " + line for line in out.getvalue().splitlines())
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    text = (HEADER + draw_note(used, total, digest) + "\n.. csv-table::\n"
            f"   :header: {header}\n\n{body}\n")
    if trailer:
        text += "\n" + trailer.lstrip("\n")
    TABLE.write_text(text)


def manifest_names(root):
    names = []
    for manifest in sorted(root.glob("dv/**/tests*.toml")):
        with open(manifest, "rb") as handle:
            names += [entry["name"] for entry in tomllib.load(handle).get("test", [])]
    return names


def check_test_name(name, names):
    if names.count(name) != 1:
        fail(f"test '{name}' names {names.count(name)} manifest entries, expected exactly one")


# Draw


def shuffled(keys):
    """The candidate keys in the order of the fixed shuf draw."""
    # Draw from a seeded cipher stream. A repeating source such as the output of yes makes
    # shuf step through the sorted list in strides, which clustered the first draw.
    stream = f"openssl enc -aes-256-ctr -pass pass:{SEED} -nosalt -pbkdf2 </dev/zero 2>/dev/null"
    proc = subprocess.run(["bash", "-c", f"shuf --random-source=<({stream})"],
                          input="\n".join(keys) + "\n", capture_output=True, text=True)
    if proc.returncode != 0:
        fail(f"shuf failed: {proc.stderr.strip()}")
    order = proc.stdout.split()
    if sorted(order) != sorted(keys):
        fail("shuf returned a different set of lines")
    return order


def command_draw(args):
    candidates = collect()
    by_key = {c.key: c for c in candidates}
    keys = sorted(by_key)
    digest = hashlib.sha256("\n".join(f"{k} {by_key[k].text.strip()}" for k in keys).encode()).hexdigest()[:12]
    note, rows, trailer = read_table()
    names = manifest_names(ROOT)

    counts = {klass: 0 for klass in CLASSES}
    for klass in CLASSES:
        counts[klass] = sum(1 for c in candidates if c.klass == klass)
    print(f"mutants: {len(candidates)} candidate lines, "
          + ", ".join(f"{counts[k]} {k}" for k in CLASSES))

    start = 0
    if note:
        start = note[0]
        if note[2] != digest:
            print(f"mutants: the RTL changed since the last draw (digest {note[2]}, now {digest}); "
                  f"the draw starts again at the top of the current list")
            start = 0
    order = shuffled(keys)
    if args.list:
        for position, key in enumerate(order, start=1):
            cand = by_key[key]
            name, new = choose_fault(cand)
            print(f"{position:4d} {cand.klass:8s} {key:30s} {name or '-':12s} {cand.text.strip()}")
        return 0

    have = {klass: sum(1 for r in rows if r["Class"] == klass) for klass in CLASSES}
    taken = {(r["File"], r["Old text"]) for r in rows}
    used_ids = [int(n) for n in re.findall(r"\bm(\d+)\b", TABLE.read_text())] if TABLE.exists() else []
    next_id = max(used_ids, default=0) + 1
    position = start
    added = 0
    discarded = []
    while any(have[k] < PER_CLASS for k in CLASSES) and position < len(order):
        cand = by_key[order[position]]
        position += 1
        if have[cand.klass] >= PER_CLASS:
            continue
        if (f"rtl/{cand.file}", cand.text.strip()) in taken:
            continue
        name, new = choose_fault(cand)
        if name is None:
            discarded.append(cand)
            continue
        check_test_name(cand.test, names)
        row = {
            "ID": f"m{next_id:02d}",
            "Class": cand.klass,
            "Unit": cand.unit,
            "File": f"rtl/{cand.file}",
            "Line": str(cand.line),
            "Comment above": cand.step,
            "Old text": cand.text.strip(),
            "New text": new.strip(),
            "Operator": name,
            "Test": cand.test,
            "Result": "not run",
            "Waiver": "",
        }
        rows.append(row)
        taken.add((row["File"], row["Old text"]))
        have[cand.klass] += 1
        next_id += 1
        added += 1
        print(f"  {row['ID']} {cand.klass:8s} {cand.key:30s} {name:12s} {row['Old text']}")
        print(f"  {'':3s} {'':8s} {'':30s} {'':12s} {row['New text']}")
    for cand in discarded:
        print(f"  discarded, no operator applies: {cand.key} {cand.text.strip()}")
    if any(have[k] < PER_CLASS for k in CLASSES):
        fail(f"the candidate list ran out with {have}")
    write_table(rows, position, len(order), digest, trailer)
    print(f"mutants: {added} rows added, {len(rows)} in {TABLE.relative_to(ROOT)}, "
          f"positions 1 to {position} used")
    return 0


# Run


def copy_tree(source, target):
    if target.exists():
        shutil.rmtree(target)

    def ignore(directory, names):
        if Path(directory) == source:
            return [n for n in names if n in COPY_IGNORE]
        return [n for n in names if n == "__pycache__"]

    shutil.copytree(source, target, ignore=ignore, symlinks=True)


def normalize(text):
    return " ".join(text.split())


def step_of(lines, index):
    """The comment that heads the step holding a line, without tool pragmas."""
    for above in range(index - 1, -1, -1):
        text = lines[above].strip()
        if text.startswith("//") and not re.match(r"//\s*(verilator|verilog_format)\b", text):
            return normalize(text[2:])
    return ""


def locate(lines, row):
    """Index of the row's line in the file as it is now, or None when it is gone.

    The line is matched by its text, spaces aside, and by the comment heading its step, so
    a line that moved is found and a repeated line such as a reset condition is never taken
    from another step. The recorded number settles a tie."""
    old = normalize(row["Old text"])
    matches = [i for i, line in enumerate(lines) if normalize(line) == old]
    if row["Comment above"]:
        in_step = [i for i in matches if step_of(lines, i) == row["Comment above"]]
        if len(in_step) == 1:
            return in_step[0]
        if len(in_step) > 1:
            return int(row["Line"]) - 1 if int(row["Line"]) - 1 in in_step else None
    return matches[0] if len(matches) == 1 else None


def plant(copy, row):
    path = copy / row["File"]
    lines = path.read_text().splitlines(keepends=True)
    index = locate(lines, row)
    if index is None:
        return None
    line = lines[index]
    indent = line[: len(line) - len(line.lstrip())]
    ending = "\n" if line.endswith("\n") else ""
    lines[index] = indent + row["New text"] + ending
    path.write_text("".join(lines))
    return index + 1


@dataclass
class Outcome:
    name: str
    verdict: str
    reason: str
    seconds: float
    line: int | None = None
    cases: int = 0


def run_test(copy, test, timeout):
    """Run one manifest entry in a copy and judge it."""
    build = copy / "build" / "run"
    log_path = copy / "run.log"
    cmd = [sys.executable, "dv/run_tests.py", "--filter", f"^{re.escape(test)}$", "--jobs", "1",
           "--build", str(build)]
    start = time.time()
    with open(log_path, "w") as log:
        proc = subprocess.Popen(cmd, cwd=copy, stdout=log, stderr=subprocess.STDOUT,
                                start_new_session=True)
        try:
            code = proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return "invalid", f"wall-clock time-out after {timeout} s", time.time() - start, 0
    seconds = time.time() - start
    output = log_path.read_text()
    sim_log = build / test / "sim.log"
    results = build / test / "results.xml"
    started = sim_log.exists() and "Running tests" in sim_log.read_text(errors="replace")
    if not results.exists():
        if started:
            return "invalid", "the simulation stopped without results", seconds, 0
        return "invalid", "build error", seconds, 0
    cases = []
    for case in ET.parse(results).getroot().iter("testcase"):
        failure = case.find("failure")
        if failure is None:
            failure = case.find("error")
        skipped = case.find("skipped") is not None
        cases.append((case.get("name"), failure, skipped))
    if not cases:
        return "invalid", "no test cases ran", seconds, 0
    if any(skipped for _, _, skipped in cases):
        return "invalid", "a test case was skipped", seconds, len(cases)
    failed = [(name, failure) for name, failure, _ in cases if failure is not None]
    exit_match = re.search(r"simulator exit (\S+)", output)
    if failed:
        message = " ".join(failure.get("message", "") for _, failure in failed)
        kind = "cycle watchdog" if "cycle watchdog" in message else "test failed"
        names = ", ".join(name for name, _ in failed[:3])
        if len(failed) > 3:
            names += f" and {len(failed) - 3} more"
        return "killed", f"{kind}: {names}", seconds, len(cases)
    if exit_match or code != 0:
        return "killed", f"design assertion, simulator exit {exit_match.group(1) if exit_match else code}", \
            seconds, len(cases)
    return "survived", "", seconds, len(cases)


def judge_row(tree, row, test, timeout):
    copy = BUILD / row["ID"]
    copy_tree(tree, copy)
    line = plant(copy, row)
    if line is None:
        return Outcome(row["ID"], "invalid", "line gone", 0.0)
    verdict, reason, seconds, cases = run_test(copy, test, timeout)
    return Outcome(row["ID"], verdict, reason, seconds, line, cases)


def judge_baseline(tree, test, timeout):
    copy = BUILD / f"base_{test}"
    copy_tree(tree, copy)
    verdict, reason, seconds, cases = run_test(copy, test, timeout)
    return Outcome(test, verdict, reason, seconds, None, cases)


def command_run(args):
    note, rows, trailer = read_table()
    if not rows:
        fail(f"no rows in {TABLE.relative_to(ROOT)}, run draw first")
    if args.test and args.record:
        fail("--test tries another test on the rows and cannot be recorded")
    rows_to_run = [r for r in rows if not args.only or re.fullmatch(args.only, r["ID"])]
    if not rows_to_run:
        fail(f"no row matches '{args.only}'")
    waived = [r for r in rows if r["Waiver"].strip()]
    if len(waived) > MAX_WAIVERS:
        fail(f"{len(waived)} waivers in the table, at most {MAX_WAIVERS} are allowed")
    test_of = {r["ID"]: args.test or r["Test"] for r in rows_to_run}

    # Copy the working tree once, so every run sees the same sources
    BUILD.mkdir(parents=True, exist_ok=True)
    tree = BUILD / "tree"
    copy_tree(ROOT, tree)
    names = manifest_names(tree)
    for row in rows_to_run:
        check_test_name(test_of[row["ID"]], names)
        if not (tree / row["File"]).exists():
            fail(f"{row['ID']}: {row['File']} does not exist")
    tests = sorted(set(test_of.values()))
    print(f"mutants: {len(rows_to_run)} mutants and {len(tests)} unmutated baselines on {args.jobs} jobs,"
          f" {args.timeout} s wall-clock limit each, sources copied to {tree.relative_to(ROOT)}")

    # Start the longest tests first, baselines ahead of their mutants
    weight = {TOP_TEST: 0}
    jobs = [("base", t) for t in sorted(tests, key=lambda t: weight.get(t, 1))]
    jobs += [("row", r) for r in sorted(rows_to_run, key=lambda r: weight.get(test_of[r["ID"]], 1))]
    outcomes = {}
    baselines = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        for kind, item in jobs:
            if kind == "base":
                futures[pool.submit(judge_baseline, tree, item, args.timeout)] = (kind, item)
            else:
                futures[pool.submit(judge_row, tree, item, test_of[item["ID"]], args.timeout)] = (kind, item)
        for future in concurrent.futures.as_completed(futures):
            kind, item = futures[future]
            outcome = future.result()
            if kind == "base":
                baselines[item] = outcome
                state = "pass" if outcome.verdict == "survived" else f"FAIL ({outcome.reason})"
                print(f"  baseline  {item:24s} {state}, {outcome.cases} cases, {outcome.seconds:.0f} s",
                      flush=True)
            else:
                outcomes[item["ID"]] = outcome
                where = f"{item['File']}:{outcome.line or item['Line']}"
                reason = f" ({outcome.reason})" if outcome.reason else ""
                waiver = " waived" if outcome.verdict == "survived" and item["Waiver"].strip() else ""
                print(f"  {outcome.verdict + waiver:15s} {item['ID']} {item['Class']:8s} {where:34s}"
                      f" {test_of[item['ID']]:22s} {outcome.seconds:4.0f} s{reason}", flush=True)

    # Judge a mutant only against a passing baseline
    status = 0
    for test, outcome in sorted(baselines.items()):
        if outcome.verdict != "survived":
            print(f"mutants: baseline {test} did not pass ({outcome.reason}), "
                  f"so its mutants cannot be judged")
            status = 1
    for row in rows_to_run:
        outcome = outcomes[row["ID"]]
        base = baselines[test_of[row["ID"]]]
        if base.verdict != "survived":
            outcome.verdict, outcome.reason = "invalid", "baseline failed"
        elif outcome.verdict == "killed" and outcome.cases and outcome.cases != base.cases:
            outcome.reason += f", {outcome.cases} of {base.cases} cases ran"

    killed = sum(1 for o in outcomes.values() if o.verdict == "killed")
    survived = [r for r in rows_to_run if outcomes[r["ID"]].verdict == "survived"]
    invalid = [r for r in rows_to_run if outcomes[r["ID"]].verdict == "invalid"]
    unwaived = [r for r in survived if not r["Waiver"].strip()]
    print(f"{killed} killed, {len(survived)} survived, {len(invalid)} invalid")
    if survived:
        print(f"mutants: {len(survived) - len(unwaived)} of the survivors are waived")
    for row in unwaived:
        print(f"mutants: {row['ID']} survived without a waiver: {row['File']}:{row['Line']}"
              f" '{row['Old text']}' -> '{row['New text']}' under {test_of[row['ID']]}")
        status = 1
    for row in invalid:
        print(f"mutants: {row['ID']} is invalid ({outcomes[row['ID']].reason}); "
              f"remove the row and draw again")
        status = 1

    if args.record:
        for row in rows_to_run:
            outcome = outcomes[row["ID"]]
            result = outcome.verdict
            if outcome.reason:
                result += f" ({outcome.reason})"
            if outcome.verdict == "survived" and row["Waiver"].strip():
                result = "survived, waived"
            row["Result"] = result
            if outcome.line:
                row["Line"] = str(outcome.line)
        write_table(rows, note[0], note[1], note[2], trailer)
        print(f"mutants: results written to {TABLE.relative_to(ROOT)}")
    return status


def command_check(args):
    _, rows, _ = read_table()
    if not rows:
        fail(f"no rows in {TABLE.relative_to(ROOT)}")
    gone = 0
    for row in rows:
        lines = (ROOT / row["File"]).read_text().splitlines() if (ROOT / row["File"]).exists() else []
        index = locate(lines, row)
        if index is None:
            gone += 1
            state = "gone"
        elif index + 1 == int(row["Line"]):
            state = "in place"
        else:
            state = f"moved to line {index + 1}"
        print(f"  {row['ID']} {row['File']}:{row['Line']:5s} {state}")
    print(f"mutants: {len(rows) - gone} rows found, {gone} gone")
    return 1 if gone else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    sub = parser.add_subparsers(dest="command", required=True)
    draw = sub.add_parser("draw", help="draw lines and faults into the table")
    draw.add_argument("--list", action="store_true",
                      help="print the shuffled candidate list with each line's operator, change nothing")
    run = sub.add_parser("run", help="run every row on its own copy")
    run.add_argument("--jobs", type=int, default=os.cpu_count())
    run.add_argument("--timeout", type=int, default=480, help="wall-clock limit of one run, in seconds")
    run.add_argument("--only", help="regular expression on row IDs")
    run.add_argument("--test", help="run the rows under this manifest entry instead, to probe a survivor")
    run.add_argument("--record", action="store_true", help="write the results into the table")
    sub.add_parser("check", help="find every row's line in the working tree, change nothing")
    args = parser.parse_args()
    if args.command == "draw":
        return command_draw(args)
    if args.command == "check":
        return command_check(args)
    return command_run(args)


if __name__ == "__main__":
    sys.exit(main())
