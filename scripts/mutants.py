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

UNITS = ["csr", "cmd", "dma", "glb", "feed", "noc", "pe", "arr", "seq", "ppu"]

# Test expected to catch a fault in each unit, or in one file named by its
# stem. A unit left out uses the first test registered in dv/<unit>/test.mk.
UNIT_TESTS = {
    "csr": "csr_full",
    "cmd": "cmd_full",
    "dma": "dma_random_s1",
    "glb": "glb_banks32",
    "feed": "feed_random",
    "noc": "noc_mcast_4x4",
    "bz_noc_psum_in": "noc_psum_4x4",
    "bz_noc_psum_out": "noc_psum_4x4",
    "pe": "pe_random_head",
    "arr": "arr_count_16",
    "bz_arr_count": "arr_count_16",
    "seq": "seq_conv",
    "ppu": "ppu_random_s5",
}

DRAW_COUNT = 30
SEED = "bozcaada-mutants"
TREE_LOCK = threading.Lock()
MANUAL_PREFIXES = ("equivalent", "waived")
# A survivor that is listed as a known issue keeps its note and is run again.
KNOWN_PREFIX = "known survivor"

CONTROL_NAME = re.compile(r"state|valid|ready|count|cnt|ptr|pointer", re.IGNORECASE)
ASSIGNMENT = re.compile(r"^(\s*(?:assign\s+)?)([A-Za-z_][\w.\[\]:+\-\s']*?)\s*(<=|=)(?!=)(.*;\s*)$")
DECLARATION = re.compile(r"(localparam|parameter|typedef|genvar|logic|wire|int|bit)\b")
CONDITION = re.compile(r"^(\s*(?:end\s+)?(?:else\s+)?if\s*)\((.*)\)(\s*begin)?\s*$")

# Fault operators in the order they are offered for one line
BINARY_SWAPS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    ("<=", "<"),
    (">=", ">"),
    ("<", "<="),
    (">", ">="),
    ("+", "-"),
    ("-", "+"),
    ("&", "|"),
    ("|", "&"),
    ("^", "|"),
]
SIZED_CONSTANT = re.compile(r"(\d+)'([dhb])([0-9a-fA-F_]+)")
CONSTANT_INDEX = re.compile(r"\[(\d+)\]")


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
        if operator in ("-", "+") and not re.search(r"[\w)\]]\s*$", text[:position]):
            continue
        if operator in ("&", "|", "^") and not re.search(r"[\w)\]}]\s*$", text[:position]):
            continue
        if outside_brackets(text, position):
            found.append(position)


def expression_faults(expression):
    """Every fault the operator list allows in one expression, in a fixed order."""
    faults = []
    for old, new in BINARY_SWAPS:
        for position in operator_positions(expression, old):
            faults.append(expression[:position] + new + expression[position + len(old):])

    for match in SIZED_CONSTANT.finditer(expression):
        width, base, digits = match.groups()
        value = int(digits.replace("_", ""), {"d": 10, "h": 16, "b": 2}[base])
        if base == "b":
            replacement = f"{width}'b{value ^ 1:0{len(digits.replace('_', ''))}b}"
        else:
            replacement = f"{width}'d{(value + 1) % (1 << int(width))}"
        faults.append(expression[:match.start()] + replacement + expression[match.end():])

    for match in CONSTANT_INDEX.finditer(expression):
        flipped = int(match.group(1)) ^ 1
        faults.append(expression[:match.start()] + f"[{flipped}]" + expression[match.end():])

    for match in re.finditer(r"!(?!=)\s*", expression):
        faults.append(expression[:match.start()] + expression[match.end():])

    if expression.count("?") == 1:
        condition, choices = expression.split("?")
        faults.append(f" !({condition.strip()}) ?{choices}")

    return [fault for fault in faults if fault != expression]


def line_faults(text):
    assignment = ASSIGNMENT.match(text)
    if assignment:
        head = text[:assignment.start(4)]
        expression = assignment.group(4).rstrip().rstrip(";")
        return [f"{head}{fault};" for fault in expression_faults(expression)]

    condition = CONDITION.match(text)
    if condition:
        prefix, expression, begin = condition.groups()
        begin = begin or ""
        faults = [f"{prefix}(!({expression})){begin}"]
        faults += [f"{prefix}({fault}){begin}" for fault in expression_faults(expression)]
        return faults
    return []


# Line classes, decided line by line:
#   control   inside always_ff or always_comb, an if condition or an assignment
#             whose target name contains state, valid, ready, count, cnt, ptr or pointer
#   datapath  every other single-line assignment, continuous or procedural
# Declarations, assertion sections (`ifndef SYNTHESIS to `endif), reset
# conditions and lines with a backtick or a system call are never drawn.
def classify(path):
    in_always = False
    depth = 0
    in_assertions = False
    with open(path) as source:
        lines = source.read().splitlines()
    for number, text in enumerate(lines, 1):
        stripped = text.strip()
        code = stripped.split("//")[0]
        if stripped.startswith("`ifndef SYNTHESIS"):
            in_assertions = True
        if in_assertions:
            if stripped.startswith("`endif"):
                in_assertions = False
            continue
        if re.match(r"always_(ff|comb)\b", code):
            in_always = True
            depth = 0
        if in_always:
            depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
        skipped = "`" in code or "$" in code or "rst_n" in code or DECLARATION.match(code)
        if skipped or not line_faults(text.split("//")[0].rstrip()):
            if in_always and depth <= 0 and not re.match(r"always_(ff|comb)\b", code):
                in_always = False
            continue

        assignment = ASSIGNMENT.match(code)
        if assignment and in_always and CONTROL_NAME.search(assignment.group(2)):
            kind = "control"
        elif assignment:
            kind = "datapath"
        else:
            kind = "control" if in_always else None
        if kind:
            yield number, text, kind
        if in_always and depth <= 0:
            in_always = False


# TABLE

HEADER = """Mutation testing
================

These are deliberate test bugs planted in copies of the tree. Each row changes
one line of unit RTL, and the named test is run against that copy. A mutant is
killed when the test fails on its own checks, assertions or watchdog. A build
error or a wall-clock time-out is not a kill.

"""
COLUMNS = ["Id", "File", "Line", "Old text", "New text", "Test", "Result"]


def literal(text):
    return f"``{text}``"


def unliteral(text):
    text = text.strip()
    if text.startswith("``") and text.endswith("``"):
        return text[2:-2]
    return text


def read_table(path):
    if not os.path.exists(path):
        return HEADER, []
    with open(path) as table:
        content = table.read()
    marker = content.find(".. list-table::")
    preface = content[:marker] if marker >= 0 else content
    rows = []
    cells = []
    for line in content[marker:].splitlines() if marker >= 0 else []:
        if line.startswith("   * - "):
            cells = [line[7:]]
            rows.append(cells)
        elif line.startswith("     - ") and cells is not None and rows:
            cells.append(line[7:])
    parsed = []
    for cells in rows[1:]:
        parsed.append(dict(zip(COLUMNS, [unliteral(cell) for cell in cells])))
    return preface, parsed


def write_table(path, preface, rows):
    lines = [preface.rstrip(), "", ".. list-table::", "   :header-rows: 1", ""]
    for cells in [COLUMNS] + [[row[column] for column in COLUMNS] for row in rows]:
        lines.append(f"   * - {cells[0]}")
        lines.extend(f"     - {cell}" for cell in cells[1:])
    with open(path + ".tmp", "w") as table:
        table.write("\n".join(lines) + "\n")
    os.replace(path + ".tmp", path)


def table_row(row):
    shown = dict(row)
    for column in ("File", "Old text", "New text"):
        shown[column] = literal(row[column])
    return shown


# DRAW

def random_source(path, seed):
    """A fixed byte stream for shuf, so a draw can be repeated."""
    with open(path, "wb") as stream:
        for block in range(4096):
            stream.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())


def unit_test(unit, overrides):
    if unit in overrides:
        return overrides[unit]
    if unit in UNIT_TESTS:
        return UNIT_TESTS[unit]
    fragment = f"dv/{unit}/test.mk"
    if os.path.exists(fragment):
        with open(fragment) as tests:
            match = re.search(r"BZ_VL_TEST,\s*([\w-]+)", tests.read())
            if match:
                return match.group(1)
    return "none"


def shuffle(candidates, count, work, seed):
    os.makedirs(work, exist_ok=True)
    listing = os.path.join(work, "candidates.txt")
    source = os.path.join(work, "random-source")
    with open(listing, "w") as out:
        out.write("".join(f"{path}:{number}\n" for path, number in candidates))
    random_source(source, seed)
    picked = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}", listing],
                            check=True, capture_output=True, text=True).stdout.split()
    return [(entry.rsplit(":", 1)[0], int(entry.rsplit(":", 1)[1])) for entry in picked]


def draw(arguments):
    preface, rows = read_table(arguments.table)
    taken = {(row["File"], int(row["Line"])) for row in rows}
    files = sorted(path for pattern in arguments.files for path in glob.glob(pattern))
    if not files:
        sys.exit("no RTL files match " + " ".join(arguments.files))

    candidates = {"control": [], "datapath": []}
    texts = {}
    for path in files:
        for number, text, kind in classify(path):
            if (path, number) not in taken:
                candidates[kind].append((path, number))
                texts[(path, number)] = text

    control_count = arguments.count // 2
    picked = shuffle(candidates["control"], control_count, arguments.work, SEED + ":control")
    picked += shuffle(candidates["datapath"], arguments.count - len(picked), arguments.work,
                      SEED + ":datapath")

    overrides = dict(item.split("=", 1) for item in arguments.test)
    next_id = max([int(row["Id"][1:]) for row in rows] + [0]) + 1
    for path, number in picked:
        text = texts[(path, number)].split("//")[0].rstrip()
        faults = line_faults(text)
        choice = int(hashlib.sha256(f"{path}:{number}".encode()).hexdigest(), 16) % len(faults)
        unit = path.split("/")[1] if path.startswith("rtl/") else path
        stem = os.path.splitext(os.path.basename(path))[0]
        key = stem if stem in UNIT_TESTS or stem in overrides else unit
        rows.append({
            "Id": f"M{next_id:02d}",
            "File": path,
            "Line": str(number),
            "Old text": text.strip(),
            "New text": faults[choice].strip(),
            "Test": unit_test(key, overrides),
            "Result": "not yet run",
        })
        next_id += 1

    write_table(arguments.table, preface, [table_row(row) for row in rows])
    print(f"{len(picked)} rows added to {arguments.table}, {len(rows)} in all")


# RUN

def make_test(tree, build, test, timeout):
    """Run one registered test and return its verdict word."""
    command = ["make", "-C", tree, f"BUILD={build}", f"VL_JOBS=1", f"test-{test}"]
    try:
        subprocess.run(command, capture_output=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "timed out"
    result = os.path.join(tree, build, "test", f"{test}.result")
    if not os.path.exists(result):
        return "not built"
    with open(result) as verdict:
        line = verdict.read()
    if line.startswith("PASS"):
        return "PASS"
    if "build failed" in line:
        return "not built"
    if "time-out" in line:
        return "timed out"
    return "FAIL"


def apply_mutant(row, copy):
    path = os.path.join(copy, row["File"])
    if not os.path.exists(path):
        return False
    with open(path) as source:
        lines = source.read().split("\n")
    index = int(row["Line"]) - 1
    if index >= len(lines) or lines[index].split("//")[0].strip() != row["Old text"]:
        return False
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["New text"]
    with open(path, "w") as source:
        source.write("\n".join(lines))
    return True


def copy_build(test, root, copy):
    """Copy the test's build from the unchanged tree, times kept, so that only
    the files that the fault changes are compiled again."""
    link = os.path.join(root, "test", test, "sim")
    if not os.path.islink(link):
        return
    build = os.path.dirname(os.path.realpath(link))
    if not os.path.isdir(build):
        return
    target = os.path.join(copy, "build", os.path.relpath(build, os.path.realpath(root)))
    shutil.copytree(build, target, symlinks=True)


def run_mutant(row, arguments, root):
    copy = os.path.join(arguments.build, row["Id"])
    shutil.rmtree(copy, ignore_errors=True)
    with TREE_LOCK:
        shutil.copytree(".", copy, ignore=shutil.ignore_patterns("build", ".git", "*.tmp"))
    if not apply_mutant(row, copy):
        return "line gone"
    copy_build(row["Test"], root, copy)
    verdict = make_test(copy, "build", row["Test"], arguments.timeout)
    return {"PASS": "survived", "FAIL": "killed"}.get(verdict, verdict)


def run(arguments):
    preface, rows = read_table(arguments.table)
    selected = [row for row in rows
                if not row["Result"].startswith(MANUAL_PREFIXES)
                and (not arguments.ids or row["Id"] in arguments.ids)]

    listed = {row["Id"]: row["Result"] for row in rows if row["Result"].startswith(KNOWN_PREFIX)}

    # A verdict that make test already wrote in this tree serves as the
    # baseline, and its builds are where the mutant builds start.
    root = (os.path.dirname(os.path.normpath(arguments.results)) if arguments.results
            else os.path.join(arguments.build, "baseline"))
    baseline = {}
    for test in sorted({row["Test"] for row in selected}):
        earlier = os.path.join(arguments.results, f"{test}.result")
        if test == "none":
            verdict = "FAIL"
        elif arguments.results and os.path.exists(earlier):
            with open(earlier) as result:
                verdict = "PASS" if result.read().startswith("PASS") else "FAIL"
        else:
            verdict = make_test(".", os.path.join(arguments.build, "baseline"), test,
                                arguments.timeout)
        baseline[test] = verdict
        print(f"baseline {test}: {verdict}")

    runnable = []
    for row in selected:
        if baseline[row["Test"]] == "PASS":
            runnable.append(row)
        else:
            row["Result"] = "not yet run"

    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        futures = {pool.submit(run_mutant, row, arguments, root): row for row in runnable}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            row["Result"] = future.result()
            print(f"{row['Id']} {row['File']}:{row['Line']} {row['Result']}")
            with TREE_LOCK:
                write_table(arguments.table, preface, [table_row(row) for row in rows])

    known = [row["Id"] for row in rows if row["Result"] == "survived" and row["Id"] in listed]
    for row in rows:
        if row["Id"] in known:
            row["Result"] = listed[row["Id"]]
    write_table(arguments.table, preface, [table_row(row) for row in rows])
    survivors = [row["Id"] for row in rows if row["Result"] == "survived"]
    print(f"{len(runnable)} run, {len(survivors)} survived {' '.join(survivors)}".rstrip())
    if known:
        print(f"known survivors {' '.join(known)}")
    return 1 if survivors else 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)

    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--table", default="doc/mutants.rst")
    draw_parser.add_argument("--count", type=int, default=DRAW_COUNT)
    draw_parser.add_argument("--files", nargs="+", default=[f"rtl/{unit}/*.sv" for unit in UNITS])
    draw_parser.add_argument("--test", nargs="*", default=[], help="unit or file stem=test")
    draw_parser.add_argument("--work", default="build/mutants")

    run_parser = commands.add_parser("run")
    run_parser.add_argument("--table", default="doc/mutants.rst")
    run_parser.add_argument("--build", default="build/mutants")
    run_parser.add_argument("--ids", nargs="*", default=[])
    run_parser.add_argument("--jobs", type=int, default=3)
    run_parser.add_argument("--results", default="", help="folder of make test verdicts")
    run_parser.add_argument("--timeout", type=int, default=1800, help="seconds per build and run")

    arguments = parser.parse_args()
    if arguments.command == "draw":
        draw(arguments)
        return 0
    return run(arguments)


if __name__ == "__main__":
    sys.exit(main())
