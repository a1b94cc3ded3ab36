#!/usr/bin/env python3
"""Merge the coverage of test runs and report lines, branches and cover points of the RTL"""

import argparse
import collections
import glob
import os
import re
import subprocess
import sys

from known_issues import KnownIssuesError, read_known_issues

TARGET = 90.0
COVERGROUP_SOURCE = "dv/tb/pza_dv_cover.svh"


def read_exclusions(path):
    """Excluded functions as (file, function, reason), each with its reason"""
    if not os.path.exists(path):
        sys.exit(f"coverage: FAIL {path} is missing")
    exclusions = []
    for number, line in enumerate(open(path), 1):
        if not line.strip() or line.startswith("#"):
            continue
        words = line.split(None, 2)
        if len(words) < 3:
            sys.exit(f"coverage: FAIL {path}:{number} needs a file, a function and a reason")
        exclusions.append(tuple(word.strip() for word in words))
    return exclusions


def excluded_lines(exclusions):
    """Line ranges of the excluded functions, found in the current sources"""
    ranges = collections.defaultdict(list)
    for path, function, reason in exclusions:
        lines = open(path).read().split("\n") if os.path.exists(path) else []
        start = next((number for number, text in enumerate(lines, 1)
                      if re.search(rf"\bfunction\b.*\b{function}\s*\(", text)), None)
        end = next((number for number, text in enumerate(lines, 1)
                    if start and number > start and re.search(r"\bendfunction\b", text)), None)
        if start is None or end is None:
            sys.exit(f"coverage: FAIL the excluded function {function} is not in {path}")
        ranges[path].append((start, end))
        print(f"coverage: excluded {path}:{start}-{end} {function}: {reason}")
    return ranges


def lines_of(span):
    result = set()
    for part in span.split(","):
        if "-" in part:
            low, high = part.split("-")
            result.update(range(int(low), int(high) + 1))
        elif part:
            result.add(int(part))
    return result


def unit_of(path):
    parts = path.split("/")
    return "top" if len(parts) == 2 else parts[1]


def is_rtl(path):
    # Checkers, testbenches and cell models are not part of the RTL
    return (path.startswith("rtl/") and not path.endswith("_checker.sv") and "/tests/" not in path
            and "/asap7/" not in path)


def read_points(merged, excluded):
    """Line blocks, branches and cover points of the merged data. A point counts as
    hit if any instance of its module hit it."""
    branches = collections.defaultdict(int)
    blocks = collections.defaultdict(int)
    block_lines = {}
    covers = collections.defaultdict(int)
    for line in open(merged):
        match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        path = fields.get("f", "")
        count = int(match.group(2))
        page = fields.get("page", "").split("/")[0]
        line_number = int(fields.get("l", 0))

        # Name a covergroup bin by its group, coverpoint and bin
        if page.startswith("v_covergroup"):
            name = re.sub(r"^__vlAnonCG_", "", fields.get("h", ""))
            covers[name] += count
            continue

        # Name a cover point by its checker and its label, else its line
        if page == "v_user" and path.startswith(("rtl/", "dv/")):
            label = fields.get("o", "") if fields.get("o", "") not in ("", "cover") else line_number
            covers[f"{os.path.splitext(os.path.basename(path))[0]}.{label}"] += count
            continue
        if not is_rtl(path):
            continue
        if any(start <= line_number <= end for start, end in excluded.get(path, [])):
            continue
        point = (path, fields.get("l"), fields.get("n"), fields.get("o"), fields.get("S", ""))
        if page == "v_branch":
            branches[point] = max(branches[point], count)
        elif page == "v_line":
            blocks[point] = max(blocks[point], count)
            block_lines[point] = lines_of(fields.get("S", "")) or {line_number}

    # A line is hit when a block that contains it ran
    line_hits = collections.defaultdict(dict)
    for point, count in blocks.items():
        for number in block_lines[point]:
            line_hits[point[0]][number] = line_hits[point[0]].get(number, False) or count > 0
    files = collections.defaultdict(lambda: [0, 0, 0, 0])
    for path, numbers in line_hits.items():
        files[path][0] += sum(numbers.values())
        files[path][1] += len(numbers)
    for point, count in branches.items():
        files[point[0]][2] += count > 0
        files[point[0]][3] += 1
    return files, covers


def declared_groups(path):
    """Covergroups of the test plan, each of which must reach the merged data"""
    if not os.path.exists(path):
        sys.exit(f"coverage: FAIL {path} is missing")
    return re.findall(r"^\s*covergroup\s+(\w+)\s*;", open(path).read(), re.M)


def known_name(name, known):
    """A cover point is named in the known issues by itself or by its coverpoint"""
    parts = name.split(".")
    return any(".".join(parts[:length]) in known for length in range(2, len(parts) + 1))


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("tests", nargs="+", help="tests whose runs are merged")
    parser.add_argument("--exclusions", default="dv/coverage_exclusions.txt")
    arguments = parser.parse_args()
    build = os.environ.get("BUILD", "build")
    known_issues_file = os.environ.get("KNOWN_ISSUES", "dv/known_issues.txt")
    folder = os.path.join(build, "coverage")
    runs = os.path.join(build, "test")
    os.makedirs(folder, exist_ok=True)
    try:
        known = read_known_issues(known_issues_file)
    except KnownIssuesError as error:
        print(f"coverage: FAIL {error}")
        sys.exit(1)
    excluded = excluded_lines(read_exclusions(arguments.exclusions))

    # Merge the runs that passed. A run that failed is left out, and fails the
    # stage unless it is a known issue.
    problems = []
    data = []
    print(f"coverage: {len(arguments.tests)} test runs")
    for name in arguments.tests:
        result_file = os.path.join(runs, name, "result")
        result = open(result_file).read().strip() if os.path.exists(result_file) else "NOT RUN"
        data_file = os.path.join(runs, name, "coverage.dat")
        if result != "PASS":
            problems.append((f"coverage-run-{name}",
                             f"{name} ended {result}, so its data is left out"))
        elif not os.path.exists(data_file):
            problems.append((f"coverage-run-{name}", f"{name} passed but wrote no coverage data"))
        else:
            data.append(data_file)
        print(f"  {result:8} {name}")
    if not data:
        print("coverage: FAIL no test run left coverage data")
        sys.exit(1)
    merged = os.path.join(folder, "merged.dat")
    for path in (merged, os.path.join(folder, "coverage.info")):
        if os.path.exists(path):
            os.remove(path)
    subprocess.run(["verilator_coverage", "--write", merged] + data, check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--write-info", os.path.join(folder, "coverage.info"),
                    merged], check=True, stdout=subprocess.DEVNULL)
    files, covers = read_points(merged, excluded)

    # Write every file, then print every unit and the whole RTL
    report = os.path.join(folder, "files.txt")
    with open(report, "w") as handle:
        for path in sorted(files):
            hit, total, branch_hit, branch_total = files[path]
            handle.write(f"{path} lines {hit}/{total} {percent(hit, total):.1f}% branches "
                         f"{branch_hit}/{branch_total} {percent(branch_hit, branch_total):.1f}%\n")
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    for path, totals in files.items():
        for key in (unit_of(path), "all"):
            units[key] = [sum(pair) for pair in zip(units[key], totals)]
    print(f"coverage: lines and branches of the RTL, target {TARGET:.0f}% (files in {report})")
    print(f"  {'unit':10} {'lines':>20} {'branches':>20}")
    for unit in sorted(units, key=lambda unit: (unit == "all", unit)):
        hit, total, branch_hit, branch_total = units[unit]
        lines = percent(hit, total)
        branches = percent(branch_hit, branch_total)
        print(f"  {unit:10} {hit:6}/{total:<6} {lines:5.1f}% {branch_hit:6}/{branch_total:<6} "
              f"{branches:5.1f}%")
        if lines < TARGET or branches < TARGET:
            problems.append((f"coverage-{unit}", f"{unit} has {lines:.1f}% of lines and "
                             f"{branches:.1f}% of branches"))

    # Every RTL unit must be compiled into some run
    sources = [path for path in glob.glob("rtl/**/*.sv", recursive=True)
               if is_rtl(path) and not path.endswith("_pkg.sv")]
    for unit in sorted({unit_of(path) for path in sources} - set(units)):
        problems.append((f"coverage-{unit}", f"{unit} is in no test run"))

    # Every cover point must be reached, and every covergroup must be in the data
    print("coverage: cover points, times reached")
    if not covers:
        problems.append(("coverage-cover", "no cover point was compiled into a test run"))
    for group in declared_groups(COVERGROUP_SOURCE):
        if not any(name.startswith(group + ".") for name in covers):
            problems.append((f"cover-{group}", f"covergroup {group} is in no test run"))
    for name in sorted(covers):
        print(f"  {covers[name]:8} {name}")
        if not covers[name]:
            problems.append((f"cover-{name}", f"cover point {name} was never reached"))
    reached = sum(1 for count in covers.values() if count)
    print(f"coverage: {reached} of {len(covers)} cover points reached")

    # A shortfall in the known issues is reported, any other fails
    failed = 0
    for name, text in problems:
        if name in known or (name.startswith("cover-") and known_name(name, known)):
            print(f"coverage: KNOWN ISSUE {name}: {text}")
        else:
            print(f"coverage: FAIL {name}: {text}")
            failed += 1
    names = {name for name, _ in problems}
    for name in sorted(known):
        listed = any(problem == name or problem.startswith(name + ".") for problem in names)
        if name.startswith(("coverage-", "cover-")) and not listed:
            print(f"coverage: {name} is listed as a known issue but meets the target: remove it "
                  f"from {known_issues_file}")
    print(f"known issues: {len(problems) - failed}")
    print(f"coverage: {len(data)} runs merged, {failed} failures")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
