#!/usr/bin/env python3

import argparse
import concurrent.futures
import glob
import os
import re
import shutil
import subprocess
import sys
import threading

# Own tests of a unit, or of one file named by its stem, in the order they
# run. Each list stays on one build of its bench, except in the library and
# for bz_arr, whose two benches test counters and idle.
UNIT_TESTS = {
    "csr": ["csr_full"],
    "cmd": ["cmd_full", "cmd_err_info"],
    "dma": ["dma_random_s1"],
    "glb": ["glb_banks32"],
    "feed": ["feed_random", "feed_random_s7"],
    "noc": ["noc_mcast_4x4", "noc_psum_4x4"],
    "bz_noc_psum_in": ["noc_psum_4x4", "noc_psum_in_idle"],
    "bz_noc_psum_out": ["noc_psum_4x4"],
    "bz_noc_row": ["noc_row_4x", "noc_row_16", "noc_mcast_4x4"],
    "pe": ["pe_random_head", "pe_random_row", "pe_shapes_head", "pe_fc_head", "pe_interrupt",
           "pe_stall"],
    "arr": ["arr_reset", "arr_idle"],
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

# A survivor of its unit's tests runs these on the small top-level build.
TOP_TESTS = ["top_smoke", "top_random_small_s1", "top_random_small_s2"]

# The DMA and NoC rows stay out of CI, because each rebuilds most of its bench.
CI_UNITS = ["cmd", "csr", "glb", "feed", "pe", "arr", "seq", "ppu", "lib"]

COLUMNS = ["Id", "File", "Line", "Operator", "Old text", "New text", "Test", "Result"]


def code_of(text):
    return text.split("//")[0].rstrip()


def normalized(text):
    return " ".join(code_of(text).split())


# TABLE

def read_table(path):
    """Rows of the first list-table, and the index of the line after it."""
    with open(path) as table:
        lines = table.read().split("\n")
    start = next(index for index, line in enumerate(lines) if line.startswith(".. list-table::"))
    end = start + 1
    while end < len(lines) and (not lines[end].strip() or lines[end].startswith("   ")):
        end += 1
    cells = []
    for line in lines[start + 1:end]:
        if line.startswith("   * - "):
            cells.append([line[7:]])
        elif line.startswith("     - ") and cells:
            cells[-1].append(line[7:])
    rows = [dict(zip(COLUMNS, [re.sub(r"^``(.*)``$", r"\1", cell.strip()) for cell in row]))
            for row in cells[1:]]
    return lines, rows, end


def locate(row, root="."):
    """Line of the row's old text nearest its recorded line, or None."""
    path = os.path.join(root, row["File"])
    if not os.path.exists(path):
        return None
    with open(path) as source:
        found = [number for number, text in enumerate(source.read().split("\n"), 1)
                 if normalized(text) == normalized(row["Old text"])]
    return min(found, key=lambda number: abs(number - int(row["Line"])), default=None)


def unit_of(path):
    return path.split("/")[1]


def unit_tests(path):
    stem = os.path.splitext(os.path.basename(path))[0]
    return UNIT_TESTS.get(stem, UNIT_TESTS.get(unit_of(path), []))


def apply(row, tree):
    """Write the row's new text over its line in the tree, indent kept."""
    number = locate(row, tree)
    if number is None:
        return False
    path = os.path.join(tree, row["File"])
    with open(path) as source:
        lines = source.read().split("\n")
    text = lines[number - 1]
    lines[number - 1] = text[:len(text) - len(text.lstrip())] + row["New text"]
    with open(path, "w") as source:
        source.write("\n".join(lines))
    return True


# RUN

def make_test(tree, build, test, arguments):
    """Verdict of one registered test in the tree."""
    try:
        subprocess.run(["make", "-C", tree, f"BUILD={build}", "VL_JOBS=1",
                        f"BZ_TIMEOUT={arguments.sim_timeout}", f"test-{test}"],
                       capture_output=True, timeout=arguments.timeout)
    except subprocess.TimeoutExpired:
        return "timed out"
    result = os.path.join(tree, build, "test", f"{test}.result")
    if not os.path.exists(result):
        return "not built"
    with open(result) as verdict:
        line = verdict.read()
    if line.startswith("PASS"):
        return "PASS"
    return "not built" if "build failed" in line else "timed out" if "time-out" in line else "FAIL"


def baseline(test, arguments):
    """Whether the test passes on the unchanged tree. CI reads the verdicts of
    make test, and the full run makes the missing ones, one at a time because
    tests share builds."""
    with BASELINE_LOCK:
        if test not in BASELINES:
            result = os.path.join(arguments.root, "test", f"{test}.result")
            if not os.path.exists(result) and not arguments.ci:
                make_test(".", arguments.root, test, arguments)
            BASELINES[test] = os.path.exists(result) and open(result).read().startswith("PASS")
            print(f"baseline {test}: {'PASS' if BASELINES[test] else 'not passing'}", flush=True)
        return BASELINES[test]


def mutant_tree(row, arguments):
    """A copy of the tree with the row applied. Lint warnings are off in it,
    because a fault often leaves a signal unused or makes a loop through a
    dropped default, and the warning would stop the build before any test."""
    tree = os.path.abspath(os.path.join(arguments.build, row["Id"]))
    shutil.rmtree(tree, ignore_errors=True)
    with COPY_LOCK:
        shutil.copytree(".", tree, ignore=shutil.ignore_patterns("build", ".git", "*.tmp"))
    if not apply(row, tree):
        return None
    with open(os.path.join(tree, "lint", "verilator.vlt"), "a") as waivers:
        waivers.write("\nlint_off\nlint_off -rule UNOPTFLAT\n")
    return tree


def copy_build(test, root, tree):
    """Copy the clean build of the test with its times, so that only the files
    that the fault changes compile again. The build command names C sources by
    absolute path, and a changed command would start the build afresh."""
    link = os.path.join(root, "test", test, "sim")
    if not os.path.islink(link):
        return
    build = os.path.dirname(os.path.realpath(link))
    target = os.path.join(tree, "build", os.path.relpath(build, os.path.realpath(root)))
    if os.path.isdir(build) and not os.path.exists(target):
        shutil.copytree(build, target, symlinks=True)
        command = os.path.join(target, "command")
        if os.path.exists(command):
            with open(command) as text:
                words = text.read().replace(os.path.abspath(".") + "/", tree + "/")
            with open(command, "w") as text:
                text.write(words)


def run_mutant(row, tests, arguments):
    """Run the tests on the mutant in turn up to the first that fails."""
    tree = mutant_tree(row, arguments)
    if tree is None:
        return "text gone", ""
    verdict, killer, timed_out = "survived", "", []
    for test in tests:
        if not baseline(test, arguments):
            print(f"{row['Id']}: {test} does not pass unchanged, not run", flush=True)
            continue
        copy_build(test, arguments.root, tree)
        outcome = make_test(tree, "build", test, arguments)
        print(f"{row['Id']} {test} {outcome}", flush=True)
        if outcome in ("FAIL", "not built"):
            verdict, killer = ("killed" if outcome == "FAIL" else "not built"), test
            break
        if outcome == "timed out":
            timed_out.append(test)
    if verdict == "survived" and timed_out:
        verdict = "survived, wall-clock time-out in " + " ".join(timed_out)
    if not arguments.keep:
        shutil.rmtree(tree, ignore_errors=True)
    return verdict, killer


PORT_LINE = re.compile(r"^\s*(input|output)\s+(.*?)\s*\b(\w+)\s*,?\s*(//.*)?$")
PARAMETER = re.compile(r"^\s*(parameter|localparam)\s+(.*?)\s*=\s*(.*?),?\s*$", re.MULTILINE)


def harness(module, tree):
    """A wrapper that holds the unit in reset in its first cycle and shows its
    outputs only after that, so that both sides of a proof start from reset."""
    with open(glob.glob(os.path.join(tree, "rtl", "*", f"{module}.sv"))[0]) as source:
        text = source.read()
    header = text[text.index(f"module {module}"):]
    header = header[:re.search(r"^\);", header, re.MULTILINE).start()]
    parameters = PARAMETER.findall(header)
    ports = [PORT_LINE.match(line).groups()[:3] for line in header.split("\n") if PORT_LINE.match(line)]
    lines = ["module bz_eqy_wrap"] + re.findall(r"^\s*import\s+[\w:*]+\s*;", header, re.MULTILINE)
    if parameters:
        lines += ["#(", ",\n".join(f"{kind} {name} = {value}" for kind, name, value in parameters), ")"]
    lines += ["(", ",\n".join(f"output logic [$bits({kind})-1:0] {name}" if direction == "output"
                              else f"input {kind} {name}" for direction, kind, name in ports), ");",
              "logic started = 1'b0;", "always_ff @(posedge clk) started <= 1'b1;"]
    for direction, kind, name in ports:
        if direction == "output":
            lines += [f"{kind} unit_{name};", f"assign {name} = started ? unit_{name} : '0;"]
    overrides = ", ".join(f".{name.split()[-1]}({name.split()[-1]})"
                          for kind, name, _ in parameters if kind == "parameter")
    lines += [f"{module} " + (f"#({overrides}) " if overrides else "") + "u_unit (",
              ",\n".join(f".{name}(unit_{name})" if direction == "output" else
                         ".rst_n(rst_n && started)" if name == "rst_n" else f".{name}({name})"
                         for direction, _, name in ports), ");", "endmodule", ""]
    return "\n".join(lines)


def prove(row, arguments):
    """The row's eqy proof against the unchanged RTL, in a copy of the tree."""
    script = os.path.abspath(os.path.join("dv", "eqy", f"{row['Id']}.eqy"))
    tree = mutant_tree(row, arguments)
    if tree is None:
        return "text gone", ""
    shutil.copytree("rtl", os.path.join(tree, "gold", "rtl"))
    with open(os.path.join("rtl", "bz_full.f")) as full:
        listing = full.read().replace("rtl/top/bz_top.sv", "")
    for side, prefix in (("gate", ""), ("gold", "gold/")):
        with open(os.path.join(tree, f"{side}.f"), "w") as files:
            files.write(listing.replace("-y rtl/", f"-y {prefix}rtl/"))
    with open(script) as config:
        for module in set(re.findall(r"wrap_(\w+)\.sv", config.read())):
            with open(os.path.join(tree, f"wrap_{module}.sv"), "w") as wrapper:
                wrapper.write(harness(module, tree))
    try:
        output = subprocess.run(["eqy", "-j", "1", "-f", script, "-d", "eqy"], cwd=tree, text=True,
                                capture_output=True, timeout=arguments.timeout).stdout
    except subprocess.TimeoutExpired:
        output = "wall-clock time-out\n"
    with open(os.path.join(arguments.build, f"{row['Id']}.eqy.log"), "w") as log:
        log.write(output)
    if not arguments.keep:
        shutil.rmtree(tree, ignore_errors=True)
    proved = "Successfully proved designs equivalent" in output and "DONE (PASS" in output
    return ("equivalent, proved by eqy" if proved else "equivalence not proved"), "eqy"


def run(arguments):
    """Run the selected rows and print a verdict for each. A row fails the run
    unless it is killed or proved, or it is waived and survives."""
    _, rows, _ = read_table(arguments.table)
    plans, failed = {}, []
    for row in rows:
        number = locate(row)
        if number is None:
            failed.append(row["Id"])
            print(f"{row['Id']}: text of {row['File']}:{row['Line']} is gone, {row['Old text']}")
            continue
        if number != int(row["Line"]):
            print(f"{row['Id']} moved from {row['File']}:{row['Line']} to line {number}")
        own = unit_tests(row["File"])
        proof = os.path.exists(os.path.join("dv", "eqy", f"{row['Id']}.eqy"))
        if arguments.ids and row["Id"] not in arguments.ids:
            continue
        if not arguments.ci:
            plans[row["Id"]] = None if proof else own + [t for t in arguments.top if t not in own]
        elif unit_of(row["File"]) in CI_UNITS and not proof:
            if row["Result"] == "killed" and row["Test"] in own:
                plans[row["Id"]] = [row["Test"]]
            elif row["Result"] == "not yet run" and own:
                plans[row["Id"]] = own

    # The proofs run one at a time in one worker, because a proof of the
    # command check takes about 2.5 GB, and the other workers take the tests.
    selected = [row for row in rows if row["Id"] in plans]
    proofs = [row for row in selected if plans[row["Id"]] is None]
    tests = sorted((row for row in selected if plans[row["Id"]] is not None),
                   key=lambda row: not unit_tests(row["File"]))
    verdicts = {}

    def report(row, outcome):
        verdict, test = verdicts[row["Id"]] = outcome
        print(f"{row['Id']} {row['File']}:{row['Line']} {verdict} {test}".rstrip(), flush=True)
        waived = row["Result"].startswith("waived") and verdict == "survived"
        if verdict not in ("killed", "equivalent, proved by eqy") and not waived:
            failed.append(row["Id"])

    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        waits = [pool.submit(lambda: [report(row, prove(row, arguments)) for row in proofs])]
        if not arguments.ci:
            waits += [pool.submit(baseline, test, arguments) for test in arguments.top]
        futures = {pool.submit(run_mutant, row, plans[row["Id"]], arguments): row for row in tests}
        for future in concurrent.futures.as_completed(futures):
            report(futures[future], future.result())
        for future in waits:
            future.result()

    counts = {}
    for verdict, _ in verdicts.values():
        counts[verdict] = counts.get(verdict, 0) + 1
    print(f"{len(selected)} rows run: " + ", ".join(f"{n} {v}" for v, n in sorted(counts.items())))
    if arguments.ci:
        print("left to make mutants-all: " + " ".join(r["Id"] for r in rows if r["Id"] not in plans))
    if failed:
        print("neither killed nor proved: " + " ".join(sorted(failed)))
    return 1 if failed else 0


COPY_LOCK = threading.Lock()
BASELINE_LOCK = threading.Lock()
BASELINES = {}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="doc/mutants.rst")
    parser.add_argument("--build", default="build/mutants", help="folder of the mutant copies")
    parser.add_argument("--root", default="build", help="build folder of the unchanged tree")
    parser.add_argument("--ids", nargs="*", default=[])
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--ci", action="store_true", help="CI share, each row against its killer")
    parser.add_argument("--top", nargs="*", default=TOP_TESTS)
    parser.add_argument("--keep", action="store_true", help="keep the mutant copies")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per build and run")
    parser.add_argument("--sim-timeout", type=int, default=900, help="seconds per run")
    arguments = parser.parse_args()
    os.makedirs(arguments.build, exist_ok=True)
    return run(arguments)


if __name__ == "__main__":
    sys.exit(main())
