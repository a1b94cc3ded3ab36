#!/usr/bin/env python3
"""Build tests with Verilator line coverage, run them and report coverage per RTL unit"""

import argparse
import collections
import concurrent.futures
import glob
import os
import re
import shlex
import subprocess
import sys
import time

TARGET = 90.0

# Excluded functions: file, function and reason. Nothing else is excluded.
EXCLUDED = [
    ("rtl/link/pza_link_rx.sv", "position_matrices",
     "constant function, run only at elaboration for the localparam DW_MATRIX"),
    ("rtl/link/pza_link_rx.sv", "position_seeds",
     "constant function, run only at elaboration for the localparam START_SEED"),
    ("rtl/link/pza_link_rx.sv", "position_residues",
     "constant function, run only at elaboration for the END_RESIDUE localparams"),
    ("rtl/link/pza_link_tx.sv", "position_matrices",
     "constant function, run only at elaboration for the localparam DW_MATRIX"),
    ("rtl/sched/pza_sched.sv", "staging_rows",
     "constant function, run only at elaboration for the ROWS_CAPACITY parameter"),
]


def sources_of(file_list, seen=None):
    """Every file that a Verilator file list names, through its -f includes"""
    seen = set() if seen is None else seen
    if file_list in seen or not os.path.exists(file_list):
        return {file_list}
    seen.add(file_list)
    files = {file_list}
    for line in open(file_list):
        words = line.split("//", 1)[0].split()
        if len(words) == 2 and words[0] == "-f":
            files |= sources_of(words[1], seen)
        elif len(words) == 1 and not words[0].startswith(("-", "+")):
            files.add(words[0])
    return files


def build(key, top, file_list, folder, jobs):
    directory = os.path.join(folder, "sim", key)
    os.makedirs(directory, exist_ok=True)

    # Keep a model that is newer than every source it was built from
    marker = os.path.join(directory, "built")
    newest = max(os.path.getmtime(path) if os.path.exists(path) else time.time()
                 for path in sources_of(file_list))
    if os.path.exists(marker) and os.path.getmtime(marker) > newest:
        print(f"coverage: {key} is up to date", flush=True)
        return True
    log = open(os.path.join(directory, "build.log"), "w")
    print(f"coverage: building {key}", flush=True)
    start = time.time()
    # Compile the C++ unoptimized, because the build takes far longer than the runs
    command = ["verilator", "--cc", "--exe", "--main", "--assert", "--timing", "--coverage-line",
               "-Wno-fatal", "--x-assign", "unique", "--x-initial", "unique", "-CFLAGS", "-O0",
               "--Mdir", directory, "--top-module", top, "-f", file_list]
    ok = (subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode == 0
          and subprocess.run(["make", "-j", str(jobs), "-C", directory, "-f", f"V{top}.mk"],
                             stdout=log, stderr=subprocess.STDOUT).returncode == 0)
    print(f"coverage: {key} {'built' if ok else 'FAIL: build error'} in {time.time() - start:.0f} s"
          f", log in {directory}/build.log", flush=True)
    if ok:
        open(marker, "w").close()
    return ok


def run(test, folder, seed, timeout):
    name, key, top, arguments = test
    data = os.path.abspath(os.path.join(folder, "data", f"{name}.dat"))
    log_file = os.path.join(folder, "logs", f"{name}.log")
    print(f"coverage: running {name}", flush=True)
    command = [os.path.join(folder, "sim", key, f"V{top}"), "+verilator+rand+reset+2",
               f"+verilator+seed+{seed}", f"+verilator+coverage+file+{data}"] + arguments
    try:
        result = subprocess.run(command, stdout=open(log_file, "w"), stderr=subprocess.STDOUT,
                                timeout=timeout)
        text = open(log_file).read()
        passed = (result.returncode == 0 and re.search(r"^PASS", text, re.M)
                  and not re.search(r"^FAIL|%Error|%Fatal", text, re.M))
        verdict = "PASS" if passed else "FAIL"
    except subprocess.TimeoutExpired:
        verdict = "TIMEOUT"
    if not os.path.exists(data):
        verdict += ", no coverage data"
    print(f"coverage: {name} {verdict}", flush=True)
    return verdict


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
    return "rtl" if len(parts) == 2 else f"{parts[0]}/{parts[1]}"


def excluded_lines():
    """Line ranges of the excluded functions, found in the current sources"""
    ranges = collections.defaultdict(list)
    for path, function, reason in EXCLUDED:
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


# Merge the instances of a module: a point counts as hit if any instance hit it
def summarize(merged, report):
    excluded = excluded_lines()
    branches = collections.defaultdict(int)
    blocks = collections.defaultdict(int)
    block_lines = {}
    for line in open(merged):
        match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        path = fields.get("f", "")
        # Checkers, testbenches and cell models are not part of the RTL
        if (not path.startswith("rtl/") or path.endswith("_checker.sv") or "/tests/" in path
                or "/asap7/" in path):
            continue
        line_number = int(fields.get("l", 0))
        if any(start <= line_number <= end for start, end in excluded.get(path, [])):
            continue
        page = fields.get("page", "").split("/")[0]
        point = (path, fields.get("l"), fields.get("n"), fields.get("o"), fields.get("S", ""))
        if page == "v_branch":
            branches[point] = max(branches[point], int(match.group(2)))
        elif page == "v_line":
            blocks[point] = max(blocks[point], int(match.group(2)))
            block_lines[point] = lines_of(fields.get("S", "")) or {int(fields.get("l", 0))}

    # A line is hit when a block that contains it ran
    line_hits = collections.defaultdict(dict)
    for point, count in blocks.items():
        for number in block_lines[point]:
            line_hits[point[0]][number] = line_hits[point[0]].get(number, False) or count > 0
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    files = collections.defaultdict(lambda: [0, 0, 0, 0])
    for path, numbers in line_hits.items():
        for totals in (units[unit_of(path)], files[path]):
            totals[0] += sum(numbers.values())
            totals[1] += len(numbers)
    for point, count in branches.items():
        for totals in (units[unit_of(point[0])], files[point[0]]):
            totals[2] += count > 0
            totals[3] += 1

    # A unit or file without points of a kind counts as fully covered in that kind
    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    with open(report, "w") as handle:
        for path in sorted(files):
            hit, total, branch_hit, branch_total = files[path]
            handle.write(f"{path} lines {hit}/{total} {percent(hit, total):.1f}% branches "
                         f"{branch_hit}/{branch_total} {percent(branch_hit, branch_total):.1f}%\n")
    # A unit whose files no test compiled is reported, never skipped
    sources = [path for path in glob.glob("rtl/**/*.sv", recursive=True)
               if not path.endswith(("_checker.sv", "_pkg.sv")) and "/tests/" not in path
               and "/asap7/" not in path]
    unmeasured = sorted({unit_of(path) for path in sources} - set(units))
    print(f"coverage: per unit, target {TARGET:.0f}% of lines and branches (files in {report})")
    print(f"  {'unit':14} {'lines':>16} {'branches':>16}")
    below = []
    for unit in sorted(units):
        hit, total, branch_hit, branch_total = units[unit]
        line_percent = percent(hit, total)
        branch_percent = percent(branch_hit, branch_total)
        print(f"  {unit:14} {hit:6}/{total:<6} {line_percent:5.1f}% "
              f"{branch_hit:6}/{branch_total:<6} {branch_percent:5.1f}%")
        if line_percent < TARGET or branch_percent < TARGET:
            below.append(unit)
    for unit in unmeasured:
        print(f"  {unit:14} {'not compiled into any test run':>34}")
    return units, below, unmeasured


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("tests", help="file of tests, one a line: name, top, file list, arguments")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--build-jobs", type=int, default=1)
    parser.add_argument("--seed", default="1")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--report-only", action="store_true",
                        help="summarize the data of an earlier run, naming the tests it lacks")
    arguments = parser.parse_args()
    folder = os.path.join(os.environ.get("BUILD", "build"), "coverage")
    for sub in ("data", "logs"):
        os.makedirs(os.path.join(folder, sub), exist_ok=True)
    if not arguments.report_only:
        for old in glob.glob(os.path.join(folder, "data", "*.dat")):
            os.remove(old)

    tests = []
    models = {}
    for line in open(arguments.tests):
        words = shlex.split(line)
        if words:
            name, top, file_list = words[:3]
            key = f"{top}-{file_list.replace('/', '_')}"
            tests.append((name, key, top, words[3:]))
            models[key] = (top, file_list)
    if not tests:
        sys.exit("coverage: no test is listed")
    print(f"coverage: {len(tests)} tests on {len(models)} models")

    # Build each model and run its tests as soon as it is built
    built = {}
    verdicts = {}

    def cover_model(key):
        built[key] = build(key, *models[key], folder, arguments.build_jobs)
        for test in tests:
            if test[1] == key and built[key]:
                verdicts[test[0]] = run(test, folder, arguments.seed, arguments.timeout)

    if arguments.report_only:
        for name, _, _, _ in tests:
            log_file = os.path.join(folder, "logs", f"{name}.log")
            text = open(log_file).read() if os.path.exists(log_file) else ""
            passed = re.search(r"^PASS", text, re.M) and not re.search(r"^FAIL|%Error|%Fatal",
                                                                        text, re.M)
            verdict = "PASS" if passed else "FAIL" if text else "NOT RUN"
            if not os.path.exists(os.path.join(folder, "data", f"{name}.dat")):
                verdict += ", no coverage data"
            verdicts[name] = verdict
    else:
        # Start the models that must be built first, so their builds overlap the other runs
        order = sorted(models, key=lambda key: os.path.exists(
            os.path.join(folder, "sim", key, "built")))
        with concurrent.futures.ThreadPoolExecutor(arguments.jobs) as pool:
            list(pool.map(cover_model, order))
    failures = [key for key, ok in built.items() if not ok]

    data = sorted(glob.glob(os.path.join(folder, "data", "*.dat")))
    if not data:
        sys.exit("coverage: FAIL no test wrote coverage data")
    merged = os.path.join(folder, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + data, check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--write-info", os.path.join(folder, "coverage.info"),
                    merged], check=True, stdout=subprocess.DEVNULL)
    print("coverage: tests")
    for name, verdict in sorted(verdicts.items()):
        print(f"  {verdict:8} {name}")
    units, below, unmeasured = summarize(merged, os.path.join(folder, "files.txt"))

    # Missing data or a unit under the target fails; a failing test still counts its coverage
    problems = [f"model {key} did not build" for key in failures]
    problems += [f"{name} wrote no coverage data" for name, verdict in verdicts.items()
                 if "no coverage data" in verdict]
    problems += [f"{unit} is below {TARGET:.0f}%" for unit in below]
    problems += [f"{unit} is not measured, name a switch test in COVERAGE_SWITCH_TESTS"
                 for unit in unmeasured]
    for problem in problems:
        print(f"coverage: FAIL {problem}")
    failed_tests = sum(not verdict.startswith("PASS") for verdict in verdicts.values())
    print(f"coverage: {len(verdicts)} tests run, {failed_tests} failed, "
          f"{len(units) - len(below)} of {len(units) + len(unmeasured)} units at target")
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
