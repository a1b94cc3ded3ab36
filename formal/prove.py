#!/usr/bin/env python3
"""Run the SymbiYosys harnesses and match their properties to simulation checkers"""

import argparse
import glob
import os
import re
import shutil
import signal
import subprocess
import sys
import time

LABEL = re.compile(r"\b(\w+)\s*:\s*assert\b")
ASSERT = re.compile(r"\bassert\b")


def options_of(config):
    """Mode, depth and engine of one task, from the config that sby wrote for it"""
    section = None
    values = {"depth": "20", "engine": ""}
    for line in open(config):
        line = line.split("#", 1)[0].strip()
        if re.fullmatch(r"\[\w+\]", line):
            section = line[1:-1]
        elif section == "options" and line:
            key, _, value = line.partition(" ")
            values[key] = value.strip()
        elif section == "engines" and line and not values["engine"]:
            values["engine"] = line
    return values


def describe(values):
    mode = values.get("mode", "?")
    depth = values["depth"]
    if mode == "bmc":
        return f"bounded, depth {depth}"
    if mode == "cover":
        return f"cover, every point reached within {depth} steps"
    if mode == "prove" and "pdr" in values["engine"]:
        return "unbounded (PDR)"
    if mode == "prove":
        return f"unbounded, k-induction of depth {depth}"
    return f"mode {mode}"


def run_harness(harness, build, jobs, timeout):
    name = os.path.splitext(os.path.basename(harness))[0]
    folder = os.path.dirname(harness)
    prefix = os.path.abspath(os.path.join(build, "formal", name))
    tasks = subprocess.run(["sby", "--dumptasks", os.path.basename(harness)], cwd=folder,
                           capture_output=True, text=True).stdout.split()
    print(f"formal: {harness} started, tasks {' '.join(tasks) or '(one)'}", flush=True)
    for task in tasks or [None]:
        shutil.rmtree(f"{prefix}_{task}" if task else prefix, ignore_errors=True)
    start = time.time()
    log = open(f"{prefix}.log", "w")
    process = subprocess.Popen(["sby", "-f", "-j", str(jobs), "--prefix", prefix,
                                os.path.basename(harness)], cwd=folder, stdout=log,
                               stderr=subprocess.STDOUT, start_new_session=True)
    try:
        process.wait(timeout=timeout)
        timed_out = False
    except subprocess.TimeoutExpired:
        # Stop the solvers too, which sby leaves running when it is killed alone
        os.killpg(process.pid, signal.SIGTERM)
        process.wait()
        timed_out = True
    elapsed = time.time() - start

    # A task without a PASS status, a time-out included, fails
    results = []
    for task in tasks or [None]:
        workdir = f"{prefix}_{task}" if task else prefix
        label = f"{name}.{task}" if task else name
        status_file = os.path.join(workdir, "status")
        words = open(status_file).read().split() if os.path.exists(status_file) else ["MISSING"]
        status = words[0]
        seconds = int(words[2]) if len(words) > 2 and words[2].isdigit() else elapsed
        if timed_out and status != "PASS":
            status = "TIMEOUT"
            seconds = elapsed
        config = os.path.join(workdir, "config.sby")
        how = describe(options_of(config)) if os.path.exists(config) else "no config"
        results.append((label, status, how, seconds, f"{prefix}.log"))
    return results


def expand_list(path, seen=None):
    """Every file that a Verilator file list names, through its -f includes"""
    seen = set() if seen is None else seen
    files = set()
    if path in seen or not os.path.exists(path):
        return files
    seen.add(path)
    for line in open(path):
        words = line.split("//", 1)[0].split()
        if len(words) == 2 and words[0] == "-f":
            files |= expand_list(words[1], seen)
        elif len(words) == 1 and not words[0].startswith(("-", "+")):
            files.add(words[0])
    return files


def check_properties(harnesses, table):
    """Every assertion of a harness must name a concurrent assertion in a simulated checker"""
    simulated = set()
    for file_list in glob.glob("dv/**/*.f", recursive=True):
        simulated |= expand_list(file_list)
    if not os.path.exists(table):
        print(f"formal: FAIL {table} is missing")
        return 1
    mapping = {}
    for number, line in enumerate(open(table), 1):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        if len(words) < 4:
            print(f"formal: FAIL {table}:{number} needs harness, property, checker and property")
            return 1
        mapping.setdefault((words[0], words[1]), []).append((words[2], words[3:]))

    failed = 0
    sources = sorted({source for harness in harnesses
                      for source in glob.glob(os.path.join(os.path.dirname(harness), "*.sv"))})
    for source in sources:
        text = re.sub(r"//[^\n]*", "", open(source).read())
        labels = LABEL.findall(text)
        unnamed = len(ASSERT.findall(text)) - len(labels)
        if unnamed:
            print(f"formal: FAIL {source} has {unnamed} unnamed assertions, so none can be matched")
            failed += 1
        for label in labels:
            entries = mapping.get((source, label))
            if not entries:
                print(f"formal: FAIL {source} {label} has no checker in {table}")
                failed += 1
                continue
            for checker, checker_labels in entries:
                checker_text = open(checker).read() if os.path.exists(checker) else ""
                for checker_label in checker_labels:
                    if not re.search(rf"\b{checker_label}\s*:\s*assert\s+property\b", checker_text):
                        print(f"formal: FAIL {checker} has no concurrent assertion {checker_label}")
                        failed += 1
                if checker not in simulated:
                    print(f"formal: FAIL {checker} is in no testbench file list")
                    failed += 1
            if all(os.path.exists(checker) for checker, _ in entries):
                names = ", ".join(f"{os.path.basename(checker)} {' '.join(checker_labels)}"
                                  for checker, checker_labels in entries)
                print(f"formal: {label} also checked in simulation by {names}")
    return failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("harnesses", nargs="+")
    parser.add_argument("--properties", default="formal/properties.txt")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=600)
    arguments = parser.parse_args()
    build = os.environ.get("BUILD", "build")
    os.makedirs(os.path.join(build, "formal"), exist_ok=True)

    missing = [harness for harness in arguments.harnesses if not os.path.exists(harness)]
    for harness in missing:
        print(f"formal: FAIL {harness} is missing")
    present = [harness for harness in arguments.harnesses if harness not in missing]

    # Run the harnesses one after another, their tasks side by side
    results = [result for harness in present
               for result in run_harness(harness, build, arguments.jobs, arguments.timeout)]
    print("formal: results")
    failed = len(missing)
    for label, status, how, elapsed, log in results:
        failed += status != "PASS"
        note = "" if status == "PASS" else f", log in {log}"
        print(f"  {status:8} {label:32} {how}, {elapsed:.0f} s{note}")

    # Match every proved property to its simulation checker
    failed += check_properties(present, arguments.properties)
    print(f"formal: {len(results) + len(missing)} tasks, {failed} failures")
    sys.exit(1 if failed or not results else 0)


if __name__ == "__main__":
    main()
