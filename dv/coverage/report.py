#!/usr/bin/env python3
import argparse
import glob
import os
import re
import subprocess
import sys
from collections import defaultdict

TARGET = 90.0
KINDS = {"line", "branch", "user"}
# every arm of an if, else-if chain, case or conditional operator is a branch, a plain block only lines
ARMS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}


def fail(message):
    sys.exit(f"coverage: {message}")


def parse_span(text):
    lines = set()
    for part in text.split(","):
        if not re.fullmatch(r"\d+(-\d+)?", part):
            raise ValueError(part)
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_data(path):
    points = []
    with open(path) as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if number == 1 and text.startswith("# SystemC::Coverage"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not match:
                fail(f"unparsed line {number} of {path}: {text[:80]!r}")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, separator, value = item.partition("\x02")
                if not separator:
                    fail(f"unparsed field on line {number} of {path}: {item[:40]!r}")
                fields[key] = value
            if not {"f", "l", "n", "t", "o"} <= fields.keys() or fields["t"] not in KINDS or (
                    fields["t"] != "user" and fields["o"] not in ARMS | {"block"}):
                fail(f"unparsed point on line {number} of {path}: {text[:80]!r}")
            try:
                span = parse_span(fields["S"]) if "S" in fields else set()
            except ValueError:
                fail(f"unparsed span on line {number} of {path}: {fields['S']!r}")
            if fields["t"] == "line" and not span:
                span = {int(fields["l"])}
            points.append((fields["f"], int(fields["l"]), int(fields["n"]), fields["t"],
                           fields["o"], span, int(match.group(2))))
    return points


def merge_by_source(points):
    merged = {}
    for file, line, column, kind, name, span, count in points:
        key = (file, line, column, kind, name)
        if key in merged:
            merged[key] = (merged[key][0] | span, merged[key][1] + count)
        else:
            merged[key] = (span, count)
    return merged


def read_exclusions(path):
    exclusions = []
    with open(path) as table:
        for number, text in enumerate(table, 1):
            if not text.strip() or text.startswith("#"):
                continue
            match = re.fullmatch(r"(\S+)\s+(\d+(?:-\d+)?|/\S+/(?:,/\S+/)?)\s+(\S.*)", text.rstrip("\n"))
            if not match:
                fail(f"unparsed line {number} of {path}")
            exclusions.append((number, *match.groups()))
    return exclusions


def excluded_lines(exclusions, path):
    excluded = defaultdict(set)
    for number, file, selector, _ in exclusions:
        if not os.path.isfile(file):
            fail(f"line {number} of {path}: no file {file}")
        source = open(file).read().split("\n")
        chosen = set()
        if selector.startswith("/"):
            patterns = [re.compile(part[1:-1]) for part in selector.split(",")]
            start = None
            for index, text in enumerate(source, 1):
                if start is None and patterns[0].search(text):
                    start = index
                if start is not None and patterns[-1].search(text) and (
                        len(patterns) == 1 or index > start):
                    chosen.update(range(start, index + 1))
                    start = None
            if start is not None:
                fail(f"line {number} of {path}: range in {file} has no end")
        else:
            first, _, last = selector.partition("-")
            chosen = set(range(int(first), int(last or first) + 1))
            if max(chosen) > len(source):
                fail(f"line {number} of {path}: {file} has only {len(source)} lines")
        if not chosen:
            fail(f"line {number} of {path}: {selector} matches no line of {file}")
        excluded[file] |= chosen
    return excluded


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--cover-points", default="dv/coverage/cover_points.txt")
    arguments = parser.parse_args()
    data_folder = os.path.join(arguments.folder, "data")

    # runs and their data
    runs_path = os.path.join(data_folder, "runs.txt")
    if not os.path.isfile(runs_path):
        fail(f"no {runs_path}, run the tests with COVERAGE=1 first")
    data_files = []
    without_data = []
    for number, text in enumerate(open(runs_path), 1):
        fields = text.split()
        if len(fields) != 3 or fields[2] not in ("pass", "fail"):
            fail(f"unparsed line {number} of {runs_path}")
        run, run_set, result = fields
        if result == "fail" and run_set != "known":
            fail(f"run {run} failed")
        path = os.path.join(data_folder, run + ".dat")
        if os.path.isfile(path):
            data_files.append(path)
        elif result == "pass":
            fail(f"run {run} passed but wrote no coverage data")
        else:
            without_data.append(run)
    if not data_files:
        fail("no coverage data")
    stray = set(glob.glob(os.path.join(data_folder, "*.dat"))) - set(data_files)
    if stray:
        fail(f"data of runs not in {runs_path}: {' '.join(sorted(stray))}")

    # merge with the standard tool, then read the merged points
    merged_path = os.path.join(arguments.folder, "merged.dat")
    for command in (["--write", merged_path], ["--write-info", os.path.join(arguments.folder, "merged.info")]):
        result = subprocess.run(["verilator_coverage", *command, *data_files], capture_output=True, text=True)
        if result.returncode != 0:
            fail(f"verilator_coverage {command[0]} failed: {result.stderr.strip()}")
    annotate = subprocess.run(["verilator_coverage", "--annotate", os.path.join(arguments.folder, "annotated"),
                               "--annotate-all", merged_path], capture_output=True, text=True)
    if annotate.returncode != 0:
        fail(f"verilator_coverage --annotate failed: {annotate.stderr.strip()}")
    merged = merge_by_source(read_data(merged_path))

    exclusions = read_exclusions(arguments.exclusions)
    excluded = excluded_lines(exclusions, arguments.exclusions)

    # line and branch figures of rtl/
    line_counts = defaultdict(dict)
    branches = defaultdict(list)
    used = set()
    for (file, line, column, kind, name), (span, count) in merged.items():
        if not file.startswith("rtl/") or kind == "user":
            continue
        if line in excluded[file]:
            used.add((file, line))
            continue
        for covered_line in span - excluded[file]:
            line_counts[file][covered_line] = max(line_counts[file].get(covered_line, 0), count)
        if name in ARMS:
            branches[file].append((line, column, name, count))
    excluded_points = []
    for number, file, selector, reason in exclusions:
        chosen = excluded_lines([(number, file, selector, "")], arguments.exclusions)[file]
        points = sum(1 for (point_file, line, *_), _ in merged.items()
                     if point_file == file and line in chosen and (file, line) in used)
        if not points:
            fail(f"line {number} of {arguments.exclusions}: {file} {selector} excludes no coverage point")
        excluded_points.append(f"excluded {file} {selector}: {points} points, {reason}")

    report = []
    uncovered = []
    total = [0, 0, 0, 0]
    report.append(f"{'file':34} {'lines':>15} {'branches':>15}")
    for file in sorted(set(line_counts) | set(branches)):
        lines_hit = sum(1 for count in line_counts[file].values() if count)
        lines_all = len(line_counts[file])
        branches_hit = sum(1 for *_, count in branches[file] if count)
        branches_all = len(branches[file])
        total = [total[0] + lines_hit, total[1] + lines_all, total[2] + branches_hit, total[3] + branches_all]
        report.append(f"{file:34} {percent(lines_hit, lines_all):6.1f}% {lines_hit:>4}/{lines_all:<4}"
                      f"{percent(branches_hit, branches_all):6.1f}% {branches_hit:>4}/{branches_all:<4}")
        for line in sorted(line for line, count in line_counts[file].items() if not count):
            uncovered.append(f"{file}:{line} line")
        for line, column, name, count in sorted(branches[file]):
            if not count:
                uncovered.append(f"{file}:{line}:{column} branch {name}")
    line_total = percent(total[0], total[1])
    branch_total = percent(total[2], total[3])
    report.append(f"{'total':34} {line_total:6.1f}% {total[0]:>4}/{total[1]:<4}"
                  f"{branch_total:6.1f}% {total[2]:>4}/{total[3]:<4}")
    report.append(f"{len(data_files)} runs merged")
    report.extend(excluded_points)
    for run in without_data:
        report.append(f"no data from the failed known-issue run {run}")

    # cover properties, with the runs that hit each
    runs_hitting = defaultdict(int)
    for path in data_files:
        for (file, line, _, kind, name), (_, count) in merge_by_source(read_data(path)).items():
            if kind == "user" and count:
                runs_hitting[(file, name)] += 1
    cover_total = defaultdict(int)
    for (file, line, _, kind, name), (_, count) in merged.items():
        if kind == "user":
            cover_total[(file, name)] += count
    plan = {}
    for number, text in enumerate(open(arguments.cover_points), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split(None, 1)
        if len(fields) != 2:
            fail(f"unparsed line {number} of {arguments.cover_points}")
        plan[fields[0]] = fields[1].strip()
    names = {name for _, name in cover_total}
    for name in plan:
        if name != "-" and name not in names:
            fail(f"cover property {name} of {arguments.cover_points} is in no run")
    report.append("")
    report.append(f"{'cover property':36} {'hits':>9} {'runs':>5}  plan")
    missed_points = []
    order = list(plan)
    for file, name in sorted(cover_total, key=lambda key: (order.index(key[1]) if key[1] in plan else len(order), key)):
        hits = cover_total[(file, name)]
        report.append(f"{name:36} {hits:>9} {runs_hitting[(file, name)]:>5}  {plan.get(name, '')}")
        if name in plan and not hits:
            missed_points.append(name)
    for name, case in plan.items():
        if name == "-":
            report.append(f"{'(no property)':36} {'':>9} {'':>5}  {case}")

    report.append("")
    if line_total < TARGET or branch_total < TARGET:
        report.append(f"MISSED: lines {line_total:.1f}%, branches {branch_total:.1f}% against {TARGET:.0f}%")
    else:
        report.append(f"met: lines {line_total:.1f}%, branches {branch_total:.1f}%")
    if missed_points:
        report.append(f"MISSED: plan cover points not hit: {' '.join(missed_points)}")

    with open(os.path.join(arguments.folder, "report.txt"), "w") as out:
        out.write("\n".join(report) + "\n")
    with open(os.path.join(arguments.folder, "uncovered.txt"), "w") as out:
        out.write("\n".join(uncovered) + "\n")
    print("\n".join(report))


main()
