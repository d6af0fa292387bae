#!/usr/bin/env python3
"""Merge the coverage data of a make coverage run and print it per RTL folder."""

import argparse
import collections
import pathlib
import re
import subprocess
import sys

BRANCH_KINDS = {"if", "else", "elsif", "case"}
LINE_AIM = 95.0
BRANCH_AIM = 90.0
TOGGLE_FILE = "dv/top/bz_tb_top_cov.sv"


def fail(message):
    print(f"FAIL coverage: {message}")
    sys.exit(1)


def read_points(path):
    points = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("# SystemC::Coverage"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            fail(f"{path}:{number}: unparsed line")
        fields = {}
        for item in match.group(1).split("\x01"):
            if not item:
                continue
            key, sep, value = item.partition("\x02")
            if not sep:
                fail(f"{path}:{number}: unparsed field {item!r}")
            fields[key] = value
        for key in ("t", "f", "l"):
            if key not in fields:
                fail(f"{path}:{number}: no {key} field")
        points.append((fields, int(match.group(2))))
    return points


def read_lines(path):
    lines = collections.defaultdict(dict)
    source = None
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if text.startswith("SF:"):
            source = text[3:]
        elif text.startswith("DA:"):
            line, count = text[3:].split(",")[:2]
            lines[source][int(line)] = max(int(count), lines[source].get(int(line), 0))
        elif text == "end_of_record":
            source = None
        elif re.fullmatch(r"(TN|BRDA|BRF|BRH|LF|LH|FN|FNDA|FNF|FNH):.*", text) or not text:
            pass
        else:
            fail(f"{path}:{number}: unparsed line")
    return lines


def unit_of(source, rtl):
    parts = pathlib.PurePath(source).parts
    if len(parts) >= 3 and parts[0] == rtl:
        return parts[1]
    return None


def percent(covered, total):
    return 100.0 * covered / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--tests", nargs="+", required=True)
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--out", required=True)
    parser.add_argument("--layer-tests", nargs="*", default=[])
    args = parser.parse_args()

    build = pathlib.Path(args.build)
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    # Runs
    problems = []
    data = []
    for test in args.tests:
        result = build / "test" / f"{test}.result"
        verdict = result.read_text().strip() if result.exists() else "no result"
        if not verdict.startswith("PASS"):
            problems.append(f"{test}: {verdict}")
        dat = build / "dat" / f"{test}.dat"
        if not dat.exists():
            problems.append(f"{test}: no coverage data file")
        else:
            data.append(str(dat))
    layer_counts = []
    for test in args.tests:
        if not test.startswith("top_"):
            continue
        log = build / "test" / f"{test}.log"
        text = log.read_text(errors="replace") if log.exists() else ""
        sampled = re.findall(r"^coverage monitor: (\d+) layers sampled", text, re.M)
        ran = re.findall(r"^\S+ cover: (\d+) layers,", text, re.M)
        unmatched = re.findall(r"^coverage monitor: (\d+) error records without", text, re.M)
        if len(sampled) != 1 or len(unmatched) != 1:
            problems.append(f"{test}: no layer or error count of the coverage monitor")
            continue
        if unmatched[0] != "0":
            problems.append(f"{test}: {unmatched[0]} error records matched no error response")
        layer_counts.append(f"layers {test}: monitor {sampled[0]}, test {ran[0] if ran else '-'}")
        if test not in args.layer_tests:
            continue
        if len(ran) != 1:
            problems.append(f"{test}: no layer count of the test")
        elif sampled[0] != ran[0]:
            problems.append(f"{test}: the monitor sampled {sampled[0]} of {ran[0]} layers")
    for problem in problems:
        print(f"FAIL coverage run {problem}")
    if not data:
        fail("no coverage data")

    merged = out / "merged.dat"
    info = out / "merged.info"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + data, check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(info), str(merged)], check=True)

    points = read_points(merged)
    lines = read_lines(info)

    # Lines per unit
    line_total = collections.Counter()
    line_hit = collections.Counter()
    missed_lines = collections.defaultdict(list)
    for source, counts in lines.items():
        unit = unit_of(source, args.rtl)
        if unit is None:
            continue
        for line, count in sorted(counts.items()):
            line_total[unit] += 1
            if count:
                line_hit[unit] += 1
            else:
                missed_lines[unit].append(f"{source}:{line}")

    # Branches per unit, one per arm of an if or case in the source
    arms = {}
    for fields, count in points:
        if fields["t"] not in ("line", "branch") or fields.get("o") not in BRANCH_KINDS:
            continue
        if unit_of(fields["f"], args.rtl) is None:
            continue
        key = (fields["f"], int(fields["l"]), int(fields.get("n", 0)), fields["o"])
        arms[key] = arms.get(key, 0) + count
    branch_total = collections.Counter()
    branch_hit = collections.Counter()
    missed_branches = collections.defaultdict(list)
    for (source, line, column, kind), count in sorted(arms.items()):
        unit = unit_of(source, args.rtl)
        branch_total[unit] += 1
        if count:
            branch_hit[unit] += 1
        else:
            missed_branches[unit].append(f"{source}:{line}:{column} {kind}")

    report = []
    report.append(f"{'unit':<8} {'lines':>15} {'':>7} {'branches':>15} {'':>7}")
    units = sorted(set(line_total) | set(branch_total))
    for unit in units:
        lp = percent(line_hit[unit], line_total[unit])
        bp = percent(branch_hit[unit], branch_total[unit])
        below = "" if lp >= LINE_AIM and bp >= BRANCH_AIM else "  below aim"
        report.append(
            f"{args.rtl + '/' + unit:<8} {line_hit[unit]:>7}/{line_total[unit]:<7} {lp:6.1f}%"
            f" {branch_hit[unit]:>7}/{branch_total[unit]:<7} {bp:6.1f}%{below}"
        )
    all_lines = sum(line_total.values())
    all_branches = sum(branch_total.values())
    report.append(
        f"{'total':<8} {sum(line_hit.values()):>7}/{all_lines:<7}"
        f" {percent(sum(line_hit.values()), all_lines):6.1f}%"
        f" {sum(branch_hit.values()):>7}/{all_branches:<7}"
        f" {percent(sum(branch_hit.values()), all_branches):6.1f}%"
    )

    # Covergroup bins, by group and coverpoint or cross
    bins = collections.defaultdict(list)
    toggles = collections.defaultdict(dict)
    covers = collections.defaultdict(list)
    for fields, count in points:
        if fields["t"] == "covergroup":
            name = fields.get("h", "")
            group, _, rest = name.partition(".")
            item, _, bin_name = rest.partition(".")
            if not bin_name:
                fail(f"covergroup point without a bin name: {name!r}")
            bins[f"{group}.{item}"].append((bin_name, count))
        elif fields["t"] == "user" and fields["f"] == TOGGLE_FILE:
            # Verilator folds the points of every bit of a port into one.
            match = re.search(r"g_toggle_(\w+?)__BRA__", fields.get("h", ""))
            if not match or fields.get("o") not in ("rise", "fall"):
                fail(f"toggle point not understood: {fields}")
            toggles[match.group(1)][fields["o"]] = count
        elif fields["t"] == "user":
            covers[fields["f"]].append((fields.get("h", ""), count))

    report.append("")
    missed_bins = []
    for name in sorted(bins):
        hit = sum(1 for _, count in bins[name] if count)
        report.append(f"bins {name}: {hit} of {len(bins[name])} hit")
        missed_bins += [f"{name}.{bin_name}" for bin_name, count in bins[name] if not count]

    missed_toggles = []
    for port in sorted(toggles):
        seen = toggles[port]
        if not (seen.get("rise", 0) and seen.get("fall", 0)):
            missed_toggles.append(port)
    if toggles:
        report.append(
            f"toggle bz_top ports: {len(toggles) - len(missed_toggles)} of {len(toggles)}"
            " ports with a rising and a falling bit"
        )
    for source in sorted(covers):
        hit = sum(1 for _, count in covers[source] if count)
        report.append(f"cover {source}: {hit} of {len(covers[source])} hit")
    report.append("")
    report += layer_counts

    print("\n".join(report))
    (out / "report.txt").write_text("\n".join(report) + "\n")

    # Misses, for the listing in the verification note
    with open(out / "missed.txt", "w") as listing:
        for unit in units:
            for entry in missed_lines[unit]:
                listing.write(f"line {entry}\n")
            for entry in missed_branches[unit]:
                listing.write(f"branch {entry}\n")
        for entry in missed_bins:
            listing.write(f"bin {entry}\n")
        for entry in missed_toggles:
            listing.write(f"toggle {entry}\n")
    print(f"misses listed in {out / 'missed.txt'}")
    if missed_bins:
        print("bins not hit:")
        for entry in missed_bins:
            print(f"  {entry}")

    if problems:
        fail(f"{len(problems)} of {len(args.tests)} runs failed or left no data")


if __name__ == "__main__":
    main()
