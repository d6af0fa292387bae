#!/usr/bin/env python3

import argparse
import concurrent.futures
import glob
import hashlib
import os
import re
import shutil
import subprocess
import sys
import threading
import time

UNITS = ["cmd", "csr", "dma", "glb", "feed", "noc", "pe", "arr", "seq", "ppu", "lib"]
UNIT_ROWS = {unit: 8 for unit in UNITS}
UNIT_ROWS["lib"] = 4
SEED = "bozcaada-mutants"

# Own tests of a unit, or of one file named by its stem, in the order they
# run. A mutant that survives them goes on to TOP_TESTS. Each list stays on
# one build of its bench, except in the library, whose builds take seconds.
UNIT_TESTS = {
    "csr": ["csr_full"],
    "cmd": ["cmd_full", "cmd_err_info"],
    "dma": ["dma_random_s1"],
    "glb": ["glb_banks32"],
    "feed": ["feed_random", "feed_random_s7"],
    "noc": ["noc_mcast_4x4", "noc_psum_4x4"],
    "bz_noc_psum_in": ["noc_psum_4x4", "noc_psum_in_idle"],
    "bz_noc_psum_out": ["noc_psum_4x4"],
    "pe": ["pe_random_head", "pe_random_row", "pe_shapes_head", "pe_fc_head", "pe_interrupt",
           "pe_stall"],
    "arr": ["arr_reset"],
    "bz_arr_count": ["arr_count_16", "arr_count_5", "arr_count_256", "arr_count_idle"],
    "seq": ["seq_conv", "seq_flush", "seq_dw", "seq_fc"],
    "ppu": ["ppu_random_s5", "ppu_random"],
    "bz_fifo": ["lib_fifo_d3", "lib_fifo_d1", "lib_fifo_d4", "lib_fifo_d13"],
    "bz_fifo_rf": ["lib_fifo_rf_d32", "lib_fifo_rf_head_d16", "lib_fifo_rf_d2",
                   "lib_fifo_rf_head_d2"],
    "bz_skid": ["lib_skid"],
    "bz_slice": ["lib_slice"],
    "bz_rr_arb": ["lib_rr_arb_n5", "lib_rr_arb_n8", "lib_rr_arb_n1"],
}

# All three run on the small top-level build, so a survivor costs one build.
TOP_TESTS = ["top_smoke", "top_random_small_s1", "top_random_small_s2"]

# Units whose mutants make mutants runs in CI, against the unit test that
# killed each of them in the last full run. The DMA and NoC rows stay out,
# because each of them rebuilds most of its bench and together they would
# double the CI share.
CI_UNITS = ["cmd", "csr", "glb", "feed", "pe", "arr", "seq", "ppu", "lib"]

OPERATORS = [
    "inverted condition",
    "wrong operand",
    "off by one",
    "stuck bit",
    "wrong reset value",
    "dropped statement",
    "wrong state transition",
]

TREE_LOCK = threading.Lock()
KEYWORDS = {
    "if", "else", "begin", "end", "assign", "case", "unique", "priority", "for", "int",
    "logic", "default", "inside", "signed", "unsigned", "genvar", "localparam", "return",
}

CONTROL_NAME = re.compile(
    r"state|valid|ready|count|cnt|ptr|pointer|busy|done|pending|full|empty|last|grant|req",
    re.IGNORECASE)
BOOLEAN_NAME = re.compile(r"valid|ready|busy|done|pending|full|empty|last|hit|ok|start|stall",
                          re.IGNORECASE)
DECLARATION = re.compile(r"(localparam|parameter|typedef|genvar|logic|wire|int|bit)\b")
LABEL = re.compile(r"^(\s*(?:default|[A-Za-z0-9_][\w']*(?:\s*,\s*[A-Za-z0-9_][\w']*)*)\s*:(?!:)\s*)")
STATEMENT = re.compile(r"^(\s*(?:assign\s+)?)([A-Za-z_][\w.\[\]:+\-*\s']*?)\s*(<=|=)(?!=)\s*(.*?)\s*;\s*$")
PORT = re.compile(r"^(\s*\.)(\w+)(\s*\()(.*)(\)\s*,?\s*)$")
STATE_VALUE = re.compile(r"(\w+)\s*<?=\s*([A-Z][A-Z0-9_]+)\s*;")
SIZED_CONSTANT = re.compile(r"(\d+)'([dhb])([0-9a-fA-F_]+)")
BARE_NUMBER = re.compile(r"(?<![\w'.])(\d+)(?![\w'])")
CONSTANT_INDEX = re.compile(r"\[(\d+)\]")
IDENTIFIER = re.compile(r"(?<![\w.'$`])([a-z_]\w*)\b(?!\s*[('.])")

# Binary operators by the fault they stand for
INVERSIONS = [("==", "!="), ("!=", "==")]
OFF_BY_ONE = [("<=", "<"), (">=", ">"), ("<", "<="), (">", ">=")]


def code_of(text):
    return text.split("//")[0].rstrip()


def normalized(text):
    return " ".join(code_of(text).split())


def matching_paren(text, start):
    depth = 0
    for position in range(start, len(text)):
        if text[position] == "(":
            depth += 1
        elif text[position] == ")":
            depth -= 1
            if depth == 0:
                return position
    return -1


def outside_brackets(text, position):
    depth = 0
    for char in text[:position]:
        if char == "[":
            depth += 1
        elif char == "]":
            depth -= 1
    return depth == 0


def operator_positions(text, operator):
    """Positions of a binary operator that is not part of a longer one."""
    found = []
    start = 0
    while True:
        position = text.find(operator, start)
        if position < 0:
            return found
        start = position + 1
        before = text[position - 1] if position > 0 else " "
        after = text[position + len(operator)] if position + len(operator) < len(text) else " "
        if before in "=!<>&|^~+-*" or after in "=&|<>+-":
            continue
        if not re.search(r"[\w)\]}]\s*$", text[:position]):
            continue
        if outside_brackets(text, position):
            found.append(position)


def swapped(expression, pairs):
    faults = []
    for old, new in pairs:
        for position in operator_positions(expression, old):
            faults.append(expression[:position] + new + expression[position + len(old):])
    return faults


def inverted_faults(expression):
    faults = swapped(expression, INVERSIONS)
    for match in re.finditer(r"!(?!=)\s*", expression):
        faults.append(expression[:match.start()] + expression[match.end():])
    if expression.count("?") == 1:
        condition, choices = expression.split("?")
        faults.append(f"!({condition.strip()}) ?{choices}")
    return faults


def off_by_one_faults(expression):
    faults = swapped(expression, OFF_BY_ONE)
    for match in SIZED_CONSTANT.finditer(expression):
        if not outside_brackets(expression, match.start()):
            continue
        width, base, digits = match.groups()
        value = int(digits.replace("_", ""), {"d": 10, "h": 16, "b": 2}[base])
        if width == "1":
            continue
        if base == "b":
            replacement = f"{width}'b{(value + 1) % (1 << int(width)):0{int(width)}b}"
        else:
            replacement = f"{width}'d{(value + 1) % (1 << int(width))}"
        faults.append(expression[:match.start()] + replacement + expression[match.end():])
    sized = [match.span() for match in SIZED_CONSTANT.finditer(expression)]
    for match in BARE_NUMBER.finditer(expression):
        if any(start <= match.start() < end for start, end in sized):
            continue
        if not outside_brackets(expression, match.start()):
            continue
        value = int(match.group(1))
        faults.append(expression[:match.start()] + str(value + 1) + expression[match.end():])
    return faults


def signal_names(expression):
    return [match for match in IDENTIFIER.finditer(expression)
            if match.group(1) not in KEYWORDS]


def operand_faults(expression, names):
    faults = []
    matches = signal_names(expression)
    for match in matches:
        name = match.group(1)
        if name.endswith("_r") and name[:-2] + "_nxt" in names:
            other = name[:-2] + "_nxt"
        elif name.endswith("_nxt") and name[:-4] + "_r" in names:
            other = name[:-4] + "_r"
        else:
            continue
        faults.append(expression[:match.start()] + other + expression[match.end():])
    for match in CONSTANT_INDEX.finditer(expression):
        flipped = int(match.group(1)) ^ 1
        faults.append(expression[:match.start()] + f"[{flipped}]" + expression[match.end():])

    # Copy and paste of the neighbouring operand at the same bracket depth
    distinct = []
    for match in matches:
        if match.group(1) not in [other.group(1) for other in distinct]:
            distinct.append(match)
    depth = lambda match: expression[:match.start()].count("[") - expression[:match.start()].count("]")
    for earlier, last in zip(distinct, distinct[1:]):
        if depth(earlier) == depth(last):
            faults.append(expression[:last.start()] + earlier.group(1) + expression[last.end():])
    return faults


def boolean(target, expression):
    if BOOLEAN_NAME.search(target.split("[")[0].split(".")[-1]):
        return True
    if "?" in expression:
        return False
    return bool(re.search(r"&&|\|\||==|!=|^\s*!|^\s*1'b[01]\s*$", expression))


def reset_faults(expression, values):
    faults = []
    stripped = expression.strip()
    for old, new in (("'0", "'1"), ("'1", "'0"), ("1'b0", "1'b1"), ("1'b1", "1'b0")):
        if stripped == old:
            faults.append(new)
    if not faults:
        faults = [fault for fault in off_by_one_faults(expression)]
    if stripped in values:
        faults += [value for value in sorted(values) if value != stripped]
    return faults


class Line:
    """One candidate line split into the parts that faults replace."""

    def __init__(self, text, context):
        self.text = code_of(text)
        self.context = context
        self.kind = None
        self.parse()

    def parse(self):
        rest = self.text
        self.head = ""
        label = LABEL.match(rest)
        if label and not re.match(r"\s*(assign|if|else|end|begin)\b", rest):
            self.head = label.group(1)
            rest = rest[label.end():]
        self.condition = None
        self.statement = None
        port = PORT.match(rest)
        if port and not self.head:
            self.kind = "port"
            self.port = port
            return
        branch = re.match(r"(\s*(?:end\s+)?(?:else\s+)?if\s*)\(", rest)
        if branch:
            close = matching_paren(rest, branch.end() - 1)
            if close < 0:
                return
            self.condition = (self.head + rest[:branch.end()], rest[branch.end():close],
                              rest[close:])
            after = rest[close + 1:]
            if after.strip() in ("", "begin"):
                self.kind = "if"
                return
            self.head = self.head + rest[:close + 1] + " "
            rest = after.lstrip()
        statement = STATEMENT.match(rest)
        if statement:
            self.kind = "statement"
            self.statement = statement

    def faults(self):
        """Every fault that each operator gives for this line."""
        faults = {operator: [] for operator in OPERATORS}
        names = self.context["names"]
        if self.kind == "port":
            dot, port, open_paren, expression, close = self.port.groups()
            wrap = lambda new: f"{dot}{port}{open_paren}{new}{close}".strip()
            if port in ("clk", "rst_n") or not expression.strip():
                return faults
            faults["inverted condition"] += [wrap(new) for new in inverted_faults(expression)]
            faults["off by one"] += [wrap(new) for new in off_by_one_faults(expression)]
            faults["wrong operand"] += [wrap(new) for new in operand_faults(expression, names)]
            if BOOLEAN_NAME.search(port):
                faults["stuck bit"] += [wrap("1'b0"), wrap("1'b1")]
            return faults

        if self.condition:
            prefix, expression, suffix = self.condition
            if "rst_n" in expression:
                return faults
            wrap = lambda new: f"{prefix}{new}{suffix}"
            if self.kind == "if":
                faults["inverted condition"].append(wrap(f"!({expression})"))
                faults["inverted condition"] += [wrap(new) for new in inverted_faults(expression)]
                faults["off by one"] += [wrap(new) for new in off_by_one_faults(expression)]
                faults["wrong operand"] += [wrap(new) for new in operand_faults(expression, names)]
            else:
                faults["inverted condition"].append(
                    wrap(f"!({expression})") + self.text[len(wrap(expression)):])

        if self.kind != "statement":
            return {operator: [fault.strip() for fault in found]
                    for operator, found in faults.items()}

        lead, target, assign, expression = self.statement.groups()
        head = self.head + lead
        wrap = lambda new: f"{head}{target} {assign} {new};"
        values = self.context["states"].get(target.strip(), set())
        if self.context["reset"]:
            faults["wrong reset value"] += [wrap(new) for new in reset_faults(expression, values)]
        else:
            faults["inverted condition"] += [wrap(new) for new in inverted_faults(expression)]
            faults["off by one"] += [wrap(new) for new in off_by_one_faults(expression)]
            faults["wrong operand"] += [wrap(new) for new in operand_faults(expression, names)]
            if boolean(target, expression):
                faults["stuck bit"] += [wrap(new) for new in ("1'b0", "1'b1")
                                        if new != expression.strip()]
            elif not re.match(r"^\s*('[01]|\d+'[dhb]\w+|[A-Z][A-Z0-9_]*)\s*$", expression):
                faults["stuck bit"].append(wrap(f"({expression}) | 1'b1"))
            if self.context["procedural"]:
                faults["dropped statement"].append(f"{self.head}{lead};")
            if "state" in target.lower() and expression.strip() in values:
                faults["wrong state transition"] += [
                    wrap(value) for value in sorted(values) if value != expression.strip()]
        return {operator: [fault.strip() for fault in found if fault.strip() != self.text.strip()]
                for operator, found in faults.items()}


# Line classes, decided line by line:
#   control   an if condition inside always_ff or always_comb, or any assignment
#             or port connection whose target or port name contains state, valid,
#             ready, count, cnt, ptr, pointer, busy, done, pending, full, empty,
#             last, grant or req
#   datapath  every other single-line assignment or port connection
# Declarations, assertion sections (`ifndef SYNTHESIS to `endif), reset
# conditions and lines with a backtick or a system call are never drawn.
def scan(path):
    with open(path) as source:
        lines = source.read().splitlines()
    names = set(re.findall(r"\b[A-Za-z_]\w*\b", "\n".join(lines)))
    states = {}
    for text in lines:
        for target, value in STATE_VALUE.findall(code_of(text)):
            states.setdefault(target, set()).add(value)

    in_always = False
    depth = 0
    reset_level = None
    in_assertions = False
    for number, text in enumerate(lines, 1):
        code = code_of(text).strip()
        if code.startswith("`ifndef SYNTHESIS"):
            in_assertions = True
        if in_assertions:
            if code.startswith("`endif"):
                in_assertions = False
            continue
        if re.match(r"always(_ff|_comb)?\b", code):
            in_always = True
            depth = 0
        ends = len(re.findall(r"\bend\b", code))
        begins = len(re.findall(r"\bbegin\b", code))
        if reset_level is not None and re.match(r"end\b", code) and depth - 1 <= reset_level:
            reset_level = None
        before = depth
        if in_always:
            depth += begins - ends
        if in_always and re.search(r"\bif\s*\(\s*!\s*(rst_n|clear_n)\s*\)", code):
            reset_level = before
            continue

        skipped = ("`" in code or "$" in code or "rst_n" in code or DECLARATION.match(code)
                   or re.match(r"(assign\s+)?unused", code))
        context = {"names": names, "states": states, "procedural": in_always,
                   "reset": reset_level is not None}
        line = Line(text, context)
        if not skipped and line.kind:
            faults = line.faults()
            if any(faults.values()):
                if line.kind == "if":
                    kind = "control" if in_always else None
                elif line.kind == "port":
                    kind = "control" if CONTROL_NAME.search(line.port.group(2)) else "datapath"
                else:
                    target = line.statement.group(2)
                    control = CONTROL_NAME.search(target) or line.condition
                    kind = "control" if control and in_always else "datapath"
                    if CONTROL_NAME.search(target):
                        kind = "control"
                if kind:
                    yield number, text, kind, faults
        if in_always and depth <= 0 and not re.match(r"always", code):
            in_always = False


# TABLE

HEADER = """Mutation testing
================

"""
COLUMNS = ["Id", "File", "Line", "Operator", "Old text", "New text", "Test", "Result"]
LITERAL_COLUMNS = ("File", "Old text", "New text")


def literal(text):
    return f"``{text}``"


def unliteral(text):
    text = text.strip()
    if text.startswith("``") and text.endswith("``"):
        return text[2:-2]
    return text


def read_table(path):
    """The text before the table, its rows, and the text after it."""
    if not os.path.exists(path):
        return HEADER, [], ""
    with open(path) as table:
        lines = table.read().split("\n")
    start = next((index for index, line in enumerate(lines)
                  if line.startswith(".. list-table::")), None)
    if start is None:
        return "\n".join(lines), [], ""
    end = start + 1
    while end < len(lines) and (not lines[end].strip() or lines[end].startswith("   ")):
        end += 1
    rows = []
    for line in lines[start + 1:end]:
        if line.startswith("   * - "):
            rows.append([line[7:]])
        elif line.startswith("     - ") and rows:
            rows[-1].append(line[7:])
    header = [unliteral(cell) for cell in rows[0]] if rows else COLUMNS
    parsed = []
    for cells in rows[1:]:
        row = {column: "" for column in COLUMNS}
        row.update(zip(header, [unliteral(cell) for cell in cells]))
        parsed.append(row)
    return "\n".join(lines[:start]), parsed, "\n".join(lines[end:])


def write_table(path, preface, rows, rest):
    lines = [preface.rstrip(), "", ".. list-table::", "   :header-rows: 1",
             "   :widths: 5 20 5 12 25 25 12 16", ""]
    for index, row in enumerate([dict(zip(COLUMNS, COLUMNS))] + rows):
        cells = [literal(row[column]) if column in LITERAL_COLUMNS and index else row[column]
                 for column in COLUMNS]
        lines.append(f"   * - {cells[0]}")
        lines.extend(f"     - {cell}" for cell in cells[1:])
    text = "\n".join(lines) + "\n"
    if rest.strip():
        text += "\n" + rest.strip("\n") + "\n"
    with open(path + ".tmp", "w") as table:
        table.write(text)
    os.replace(path + ".tmp", path)


def unit_of(path):
    return path.split("/")[1] if path.startswith("rtl/") else path


def stem_of(path):
    return os.path.splitext(os.path.basename(path))[0]


def unit_tests(path):
    stem = stem_of(path)
    return UNIT_TESTS.get(stem, UNIT_TESTS.get(unit_of(path), []))


def locate(row, root="."):
    """Line of the row's old text nearest its recorded line, or None."""
    path = os.path.join(root, row["File"])
    if not os.path.exists(path):
        return None
    with open(path) as source:
        lines = source.read().split("\n")
    wanted = normalized(row["Old text"])
    found = [number for number, text in enumerate(lines, 1) if normalized(text) == wanted]
    if not found:
        return None
    return min(found, key=lambda number: abs(number - int(row["Line"])))


# DRAW

def random_source(path, seed):
    """A fixed byte stream for shuf, so a draw can be repeated."""
    with open(path, "wb") as stream:
        for block in range(4096):
            stream.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())


def shuffle(candidates, work, seed):
    os.makedirs(work, exist_ok=True)
    listing = os.path.join(work, "candidates.txt")
    source = os.path.join(work, "random-source")
    with open(listing, "w") as out:
        out.write("".join(f"{path}:{number}\n" for path, number in candidates))
    random_source(source, seed)
    picked = subprocess.run(["shuf", f"--random-source={source}", listing],
                            check=True, capture_output=True, text=True).stdout.split()
    return [(entry.rsplit(":", 1)[0], int(entry.rsplit(":", 1)[1])) for entry in picked]


def seeded(text):
    return int(hashlib.sha256(f"{SEED}:{text}".encode()).hexdigest(), 16)


def elaborates(path, number, new_text, work):
    """Whether slang still elaborates the design with the fault in place.
    Warnings are off, as lint warnings are in the mutant builds."""
    tree = os.path.join(work, "elab")
    shutil.rmtree(tree, ignore_errors=True)
    shutil.copytree("rtl", os.path.join(tree, "rtl"))
    target = os.path.join(tree, path)
    with open(target) as source:
        lines = source.read().split("\n")
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + new_text
    with open(target, "w") as source:
        source.write("\n".join(lines))
    result = subprocess.run(["slang", "--quiet", "-Wnone", "-f", "rtl/bz_full.f", "--top", "bz_top"],
                            cwd=tree, capture_output=True, text=True)
    return result.returncode == 0


def operator_of(row):
    """Operator of a row drawn before the operator column existed."""
    for number, text, kind, faults in scan(row["File"]):
        if number == int(row["Line"]):
            for operator, found in faults.items():
                if normalized(row["New text"]) in [normalized(fault) for fault in found]:
                    return operator
    return "wrong operator"


def draw(arguments):
    """Top every unit up to its row count. The operators come round in turn
    from OPERATORS, and each row's line is drawn with shuf among the unit's
    lines of its class (control or datapath) that the operator applies to."""
    preface, rows, rest = read_table(arguments.table)
    for row in rows:
        if not row["Operator"]:
            row["Operator"] = operator_of(row)
    taken = {(row["File"], normalized(row["Old text"])) for row in rows}
    next_id = max([int(row["Id"][1:]) for row in rows] + [0]) + 1
    turn = 0

    for unit in UNITS:
        have = len([row for row in rows if unit_of(row["File"]) == unit])
        need = UNIT_ROWS[unit] - have
        if need <= 0:
            continue
        lines = {}
        for path in sorted(glob.glob(f"rtl/{unit}/*.sv")):
            for number, text, kind, faults in scan(path):
                lines[(path, number)] = (text, kind, faults)
        order = {}
        for kind in ("control", "datapath"):
            for operator in OPERATORS:
                found = [key for key, (text, line_kind, faults) in lines.items()
                         if line_kind == kind and faults[operator]]
                order[(kind, operator)] = shuffle(found, arguments.work,
                                                  f"{SEED}:{unit}:{kind}:{operator}")

        added = 0
        for index in range(need):
            kinds = ["control", "datapath"] if index % 2 == 0 else ["datapath", "control"]
            picked = None
            for step in range(len(OPERATORS) * 2):
                kind = kinds[step // len(OPERATORS)]
                operator = OPERATORS[(turn + step) % len(OPERATORS)]
                while order[(kind, operator)] and not picked:
                    path, number = order[(kind, operator)].pop(0)
                    text, line_kind, faults = lines[(path, number)]
                    if (path, normalized(text)) in taken:
                        continue
                    found = faults[operator]
                    fault = found[seeded(f"{path}:{number}") % len(found)]
                    if elaborates(path, number, fault, arguments.work):
                        picked = (path, number, text, operator, fault)
                    else:
                        print(f"{path}:{number} {operator} does not elaborate, next line")
                if picked:
                    turn = (turn + step + 1) % len(OPERATORS)
                    break
            if not picked:
                print(f"{unit}: no line left to draw")
                break
            path, number, text, operator, fault = picked
            tests = unit_tests(path) or TOP_TESTS
            rows.append({
                "Id": f"M{next_id:02d}",
                "File": path,
                "Line": str(number),
                "Operator": operator,
                "Old text": code_of(text).strip(),
                "New text": fault,
                "Test": tests[0],
                "Result": "not yet run",
            })
            taken.add((path, normalized(text)))
            next_id += 1
            added += 1
        print(f"{unit}: {added} rows added")

    write_table(arguments.table, preface, rows, rest)
    print(f"{len(rows)} rows in {arguments.table}")


# RUN

def make_test(tree, build, test, timeout, sim_timeout):
    """Run one registered test and return its verdict word and seconds."""
    command = ["make", "-C", tree, f"BUILD={build}", "VL_JOBS=1", f"BZ_TIMEOUT={sim_timeout}",
               f"test-{test}"]
    start = time.time()
    try:
        subprocess.run(command, capture_output=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "timed out", time.time() - start
    seconds = time.time() - start
    result = os.path.join(tree, build, "test", f"{test}.result")
    if not os.path.exists(result):
        return "not built", seconds
    with open(result) as verdict:
        line = verdict.read()
    if line.startswith("PASS"):
        return "PASS", seconds
    if "build failed" in line:
        return "not built", seconds
    if "time-out" in line:
        return "timed out", seconds
    return "FAIL", seconds


def apply_mutant(row, copy):
    path = os.path.join(copy, row["File"])
    number = locate(row, copy)
    if number is None:
        return False
    with open(path) as source:
        lines = source.read().split("\n")
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["New text"]
    with open(path, "w") as source:
        source.write("\n".join(lines))
    return True


def copy_tree(row, arguments):
    copy = os.path.abspath(os.path.join(arguments.build, row["Id"]))
    shutil.rmtree(copy, ignore_errors=True)
    with TREE_LOCK:
        shutil.copytree(".", copy, ignore=shutil.ignore_patterns("build", ".git", "*.tmp"))
    if not apply_mutant(row, copy):
        return None

    # A fault often leaves a signal unused, a width changed or a loop through
    # a dropped default, and such warnings would stop the build before any
    # test ran.
    with open(os.path.join(copy, "lint", "verilator.vlt"), "a") as waivers:
        waivers.write("\nlint_off\nlint_off -rule UNOPTFLAT\n")
    return copy


def copy_build(test, root, copy):
    """Copy the test's build from the unchanged tree, times kept, so that only
    the files that the fault changes are compiled again."""
    link = os.path.join(root, "test", test, "sim")
    if not os.path.islink(link):
        return
    build = os.path.dirname(os.path.realpath(link))
    target = os.path.join(copy, "build", os.path.relpath(build, os.path.realpath(root)))
    if os.path.isdir(build) and not os.path.exists(target):
        shutil.copytree(build, target, symlinks=True)

        # The build command names C sources by their absolute path, and a
        # changed command would start the build afresh.
        command = os.path.join(target, "command")
        if os.path.exists(command):
            with open(command) as text:
                words = text.read().replace(os.path.abspath(".") + "/", copy + "/")
            with open(command, "w") as text:
                text.write(words)


class Baselines:
    """Verdicts of the unchanged tree, from make test or run on first use."""

    def __init__(self, root, run_missing, sim_timeout):
        self.root = root
        self.run_missing = run_missing
        self.sim_timeout = sim_timeout
        self.verdicts = {}
        self.lock = threading.Lock()

    def passes(self, test):
        # Tests share builds, so baselines run one at a time.
        with self.lock:
            if test not in self.verdicts:
                result = os.path.join(self.root, "test", f"{test}.result")
                if not os.path.exists(result) and self.run_missing:
                    make_test(".", self.root, test, 7200, self.sim_timeout)
                verdict = "missing"
                if os.path.exists(result):
                    with open(result) as line:
                        verdict = "PASS" if line.read().startswith("PASS") else "FAIL"
                self.verdicts[test] = verdict
                print(f"baseline {test}: {verdict}", flush=True)
            return self.verdicts[test] == "PASS"


def run_mutant(row, tests, arguments, baselines):
    start = time.time()
    copy = copy_tree(row, arguments)
    if copy is None:
        return "text gone", "", 0
    verdict = "survived"
    killer = ""
    timed_out = []
    for test in tests:
        if not baselines.passes(test):
            print(f"{row['Id']}: {test} does not pass unchanged, not run", flush=True)
            continue
        copy_build(test, baselines.root, copy)
        outcome, seconds = make_test(copy, "build", test, arguments.timeout, arguments.sim_timeout)
        print(f"{row['Id']} {test} {outcome} {seconds:.0f}s", flush=True)
        if outcome == "FAIL":
            verdict, killer = "killed", test
            break
        if outcome == "not built":
            verdict, killer = "not built", test
            break
        if outcome == "timed out":
            timed_out.append(test)
    if verdict == "survived" and timed_out:
        verdict = f"survived, wall-clock time-out in {' '.join(timed_out)}"
    if not arguments.keep:
        shutil.rmtree(copy, ignore_errors=True)
    return verdict, killer, time.time() - start


PORT_LINE = re.compile(r"^\s*(input|output)\s+(.*?)\s*\b(\w+)\s*,?\s*(//.*)?$")


def harness(module, tree):
    """A wrapper that holds the unit in reset in its first cycle and shows
    its outputs only after that, so the proof starts from reset."""
    path = next(iter(glob.glob(os.path.join(tree, "rtl", "*", f"{module}.sv"))))
    with open(path) as source:
        text = source.read()
    header = text[text.index(f"module {module}"):]
    header = header[:re.search(r"^\);", header, re.MULTILINE).start()]
    imports = re.findall(r"^\s*import\s+[\w:*]+\s*;", header, re.MULTILINE)
    parameters = re.findall(r"^\s*(parameter|localparam)\s+(.*?)\s*=\s*(.*?),?\s*$", header,
                            re.MULTILINE)
    ports = [PORT_LINE.match(line).groups()[:3] for line in header.split("\n")
             if PORT_LINE.match(line)]

    lines = ["module bz_eqy_wrap"] + [f"  {line.strip()}" for line in imports]
    if parameters:
        lines.append("#(")
        lines.append(",\n".join(f"    {kind} {name} = {value}" for kind, name, value in parameters))
        lines.append(")")
    declarations = []
    for direction, kind, name in ports:
        if direction == "output":
            declarations.append(f"    output logic [$bits({kind})-1:0] {name}")
        else:
            declarations.append(f"    input {kind} {name}")
    lines += ["(", ",\n".join(declarations), ");"]
    lines += ["  logic started = 1'b0;", "  always_ff @(posedge clk) started <= 1'b1;"]
    connections = []
    for direction, kind, name in ports:
        if direction == "output":
            lines.append(f"  {kind} unit_{name};")
            lines.append(f"  assign {name} = started ? unit_{name} : '0;")
            connections.append(f"      .{name}(unit_{name})")
        elif name == "rst_n":
            connections.append("      .rst_n(rst_n && started)")
        else:
            connections.append(f"      .{name}({name})")
    names = [name.split()[-1] for kind, name, value in parameters if kind == "parameter"]
    overrides = ", ".join(f".{name}({name})" for name in names)
    lines.append(f"  {module} " + (f"#({overrides}) " if overrides else "") + "u_unit (")
    lines.append(",\n".join(connections))
    lines += ["  );", "endmodule", ""]
    return "\n".join(lines)


def prove(row, arguments):
    """Run the row's eqy proof of equivalence with the unchanged RTL."""
    script = os.path.abspath(os.path.join("dv", "eqy", f"{row['Id']}.eqy"))
    copy = copy_tree(row, arguments)
    if copy is None:
        return "text gone"
    shutil.copytree("rtl", os.path.join(copy, "gold", "rtl"))
    with open(script) as config:
        modules = set(re.findall(r"wrap_(\w+)\.sv", config.read()))
    with open(os.path.join("rtl", "bz_full.f")) as full:
        listing = full.read()
    for side, prefix in (("gate", ""), ("gold", "gold/")):
        with open(os.path.join(copy, f"{side}.f"), "w") as files:
            files.write(re.sub(r"-y rtl/", f"-y {prefix}rtl/", listing).replace("rtl/top/bz_top.sv", ""))
    for module in modules:
        with open(os.path.join(copy, f"wrap_{module}.sv"), "w") as wrapper:
            wrapper.write(harness(module, copy))
    start = time.time()
    try:
        result = subprocess.run(["eqy", "-j", "1", "-f", script, "-d", "eqy"], cwd=copy,
                                capture_output=True,
                                text=True, timeout=arguments.timeout)
        output = result.stdout
    except subprocess.TimeoutExpired:
        output = ""
    with open(os.path.join(arguments.build, f"{row['Id']}.eqy.log"), "w") as log:
        log.write(output)
    if not arguments.keep:
        shutil.rmtree(copy, ignore_errors=True)
    print(f"{row['Id']} eqy {time.time() - start:.0f}s", flush=True)
    if "Successfully proved designs equivalent" in output and "DONE (PASS" in output:
        return "equivalent, proved by eqy"
    return "equivalence not proved"


def run(arguments):
    preface, rows, rest = read_table(arguments.table)
    baselines = Baselines(os.path.normpath(arguments.root), not arguments.ci, arguments.sim_timeout)

    # Rows whose line moved are found by their old text.
    gone = []
    for row in rows:
        number = locate(row)
        if number is None:
            gone.append(row)
            row["Result"] = "text gone"
        elif number != int(row["Line"]):
            print(f"{row['Id']} moved from {row['File']}:{row['Line']} to line {number}")
            row["Line"] = str(number)

    selected = [row for row in rows
                if row not in gone and (not arguments.ids or row["Id"] in arguments.ids)]
    selected.sort(key=lambda row: not unit_tests(row["File"]))
    plans = {}
    proofs = []
    outside = []
    for row in selected:
        own = unit_tests(row["File"])
        proof = os.path.exists(os.path.join("dv", "eqy", f"{row['Id']}.eqy"))
        if arguments.ci:
            if unit_of(row["File"]) not in CI_UNITS or proof:
                outside.append(row)
            elif row["Result"] == "killed" and row["Test"] in own:
                plans[row["Id"]] = [row["Test"]]
            elif row["Result"] == "not yet run" and own:
                plans[row["Id"]] = own
            else:
                outside.append(row)
        elif proof:
            proofs.append(row)
        else:
            plans[row["Id"]] = own + [test for test in arguments.top if test not in own]

    def record(row, verdict, killer):
        row["Result"] = verdict
        if killer:
            row["Test"] = killer
        with TREE_LOCK:
            write_table(arguments.table, preface, rows, rest)

    runnable = [row for row in selected if row["Id"] in plans]

    # The command checker's proofs take longest, so they start last.
    proofs.sort(key=lambda row: unit_of(row["File"]) == "cmd")
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        # The top-level baseline builds first, while the other jobs run unit tests.
        if not arguments.ci:
            for test in arguments.top:
                pool.submit(baselines.passes, test)
        futures = {pool.submit(run_mutant, row, plans[row["Id"]], arguments, baselines): row
                   for row in runnable}
        futures.update({pool.submit(prove, row, arguments): row for row in proofs})
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            outcome = future.result()
            if isinstance(outcome, tuple):
                verdict, killer, seconds = outcome
                print(f"{row['Id']} {row['File']}:{row['Line']} {verdict} {killer} "
                      f"{seconds:.0f}s", flush=True)
                record(row, verdict, killer)
            else:
                print(f"{row['Id']} {row['File']}:{row['Line']} {outcome}", flush=True)
                record(row, outcome, "")

    write_table(arguments.table, preface, rows, rest)
    counts = {}
    for row in rows:
        word = row["Result"].split(",")[0]
        counts[word] = counts.get(word, 0) + 1
    # CI answers for the rows it ran, and the full run for every row.
    checked = runnable + proofs if arguments.ci else rows
    failed = [row["Id"] for row in checked + gone
              if row["Result"] != "killed" and not row["Result"].startswith("equivalent, proved")]
    failed = sorted(set(failed))
    still_open = [row["Id"] for row in rows if row not in checked and row["Result"] != "killed"
                  and not row["Result"].startswith("equivalent, proved")]
    if still_open:
        print("open rows outside this run: " + " ".join(still_open))
    print(f"{len(runnable)} run, {len(proofs)} proofs, {len(outside)} outside CI; "
          + ", ".join(f"{count} {word}" for word, count in sorted(counts.items())))
    for row in gone:
        print(f"{row['Id']}: text of {row['File']}:{row['Line']} is gone, {row['Old text']}")
    if outside:
        print("run by make mutants-all only: " + " ".join(row["Id"] for row in outside))
    if failed:
        print("neither killed nor proved: " + " ".join(failed))
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)

    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--table", default="doc/mutants.rst")
    draw_parser.add_argument("--work", default="build/mutants")

    run_parser = commands.add_parser("run")
    run_parser.add_argument("--table", default="doc/mutants.rst")
    run_parser.add_argument("--build", default="build/mutants")
    run_parser.add_argument("--root", default="build", help="build folder of the unchanged tree")
    run_parser.add_argument("--ids", nargs="*", default=[])
    run_parser.add_argument("--jobs", type=int, default=2)
    run_parser.add_argument("--ci", action="store_true",
                            help="CI units only, each against its recorded killing test")
    run_parser.add_argument("--top", nargs="*", default=TOP_TESTS)
    run_parser.add_argument("--keep", action="store_true", help="keep the mutant copies")
    run_parser.add_argument("--timeout", type=int, default=3600, help="seconds per build and run")
    run_parser.add_argument("--sim-timeout", type=int, default=900, help="seconds per run")

    arguments = parser.parse_args()
    if arguments.command == "draw":
        draw(arguments)
        return 0
    return run(arguments)


if __name__ == "__main__":
    sys.exit(main())
