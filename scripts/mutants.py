#!/usr/bin/env python3
"""Draw one-line RTL mutants, or apply one to a copy and run its test"""

import argparse
import concurrent.futures
import fcntl
import hashlib
import os
import re
import shutil
import subprocess
import sys
import tempfile
import threading
import time

from known_issues import KnownIssuesError, read_known_issues

HEADER = [
    "# Deliberate test bugs: each row is a one-line fault applied only to a copy of the RTL",
    "# in build/mutants/<id>/, never to the product, to show that its test catches it.",
    "# A row leaves only if it does not build or its line is gone. Later draws only add rows.",
    "# The result column is written by each run, and a waived survivor has its reason in waiver.",
]
COLUMNS = ["id", "file", "line", "old", "new", "test", "result", "waiver"]
UNITS = ["rtl/link", "rtl/ingress", "rtl/queue", "rtl/sched", "rtl/xbar", "rtl/egress", "rtl/cfg",
         "rtl/hotplug", "rtl/mgmt"]
PROOFS = "formal/mutants.txt"
RESULTS = {"PASS": "survived", "FAIL": "killed", "NOBUILD": "no build", "TIMEOUT": "timeout"}
CONTROL = re.compile(r"\bif\b|\bcase\b|state|valid|ready|enable")
SKIP = re.compile(r"^\s*(//|/\*|\*|module|endmodule|import|input|output|inout|logic|wire|"
                  r"parameter|localparam|typedef|genvar|function|endfunction|`)")


# Fixed operators, each a function from code to mutated code or None
def replace_first(pattern, replacement):
    return lambda code: (re.sub(pattern, replacement, code, count=1)
                         if re.search(pattern, code) else None)


def invert_condition(code):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    depth = 0
    for index in range(match.end() - 1, len(code)):
        depth += {"(": 1, ")": -1}.get(code[index], 0)
        if depth == 0:
            inner = code[match.end():index]
            return code[:match.end()] + "!(" + inner + ")" + code[index:]
    return None


OPERATORS = [
    ("equal", replace_first(r"==", "!=")),
    ("not_equal", replace_first(r"!=", "==")),
    ("less", replace_first(r"(?<=\s)<(?=\s)", "<=")),
    ("and_or", replace_first(r"(?<![&|])&(?![&|])|&&", lambda m: "|" if m.group() == "&" else "||")),
    ("plus_minus", replace_first(r"(?<![+])\+(?![+:=])", "-")),
    ("invert_condition", invert_condition),
    ("constant_0_1", replace_first(r"1'b0|1'b1|'0|'1",
                                   lambda m: {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0"}[m.group()])),
    ("drop_term", replace_first(r"\s+(\|\||&&|\||&|\^|\+)\s+[~!]?[A-Za-z_][\w.]*(\[[^\]]*\])?", "")),
]


def mutate(text, row_id):
    code, _, comment = text.partition("//")
    results = [result for _, operator in OPERATORS if (result := operator(code)) not in (None, code)]
    if not results:
        return None
    return results[row_id % len(results)] + ("//" + comment if comment else "")


def read_table(path):
    rows = []
    if os.path.exists(path):
        for line in open(path):
            if line.startswith("#") or line.startswith("id\t") or not line.strip():
                continue
            rows.append({"result": "not run", "waiver": "-",
                         **dict(zip(COLUMNS, line.rstrip("\n").split("\t")))})
    return rows


# Write a new table beside the old one and move it over, so that a parallel
# run never reads a half-written table
def write_table(path, rows):
    partial = f"{path}.{os.getpid()}.{threading.get_ident()}"
    with open(partial, "w") as handle:
        handle.write("\n".join(HEADER + ["\t".join(COLUMNS)]) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")
    os.replace(partial, path)


def candidate_files(sources):
    for root, _, files in sorted(walk for source in sources for walk in os.walk(source)):
        for name in sorted(files):
            path = os.path.join(root, name)
            if (name.endswith(".sv") and not name.endswith(("_checker.sv", "_pkg.sv"))
                    and "/tests/" not in path + "/" and "/asap7/" not in path + "/"):
                yield path


def shuffled(lines, seed):
    # shuf draws from a byte stream that a fixed seed makes the same on every machine
    with tempfile.NamedTemporaryFile(delete=False) as stream:
        for block in range(4096):
            stream.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())
    try:
        result = subprocess.run(["shuf", f"--random-source={stream.name}"], input="\n".join(lines),
                                capture_output=True, text=True, check=True)
    finally:
        os.unlink(stream.name)
    return [line for line in result.stdout.splitlines() if line]


def draw(arguments):
    rows = read_table(arguments.table)
    taken = {(row["file"], row["line"]) for row in rows}
    pools = {"control": [], "datapath": []}
    for path in candidate_files(arguments.source):
        for number, text in enumerate(open(path), 1):
            if text.strip() and not SKIP.match(text) and (path, str(number)) not in taken:
                kind = "control" if CONTROL.search(text.partition("//")[0]) else "datapath"
                pools[kind].append(f"{path}:{number}")
    wanted = {"control": (arguments.count + 1) // 2, "datapath": arguments.count // 2}
    next_id = max([int(row["id"]) for row in rows], default=0) + 1
    for kind in ("control", "datapath"):
        added = 0
        for entry in shuffled(pools[kind], f"{arguments.seed}:{kind}"):
            if added == wanted[kind]:
                break
            path, number = entry.rsplit(":", 1)
            old = open(path).read().splitlines()[int(number) - 1]
            new = mutate(old, next_id)
            if new is None:
                continue
            rows.append({"id": next_id, "file": path, "line": number, "old": old.strip(),
                         "new": new.strip(), "test": "unassigned", "result": "not run",
                         "waiver": "-"})
            print(f"mutants: drew {next_id} ({kind}) {path}:{number}")
            next_id += 1
            added += 1
        if added < wanted[kind]:
            print(f"mutants: only {added} {kind} lines could be mutated", file=sys.stderr)
    write_table(arguments.table, rows)
    print(f"mutants: {len(rows)} rows in {arguments.table}")


# Write the row's file with the row applied at its line. The line must read
# exactly as the row says, spacing aside, because a nearby copy of the same text
# can be another loop or another reset.
def read_lines(path):
    return open(path).read().split("\n") if os.path.exists(path) else []


# Line numbers, from 1, of the lines that read as the row's old text
def old_text_lines(row, lines):
    return [number + 1 for number, text in enumerate(lines) if text.split() == row["old"].split()]


def apply_row(row, source, target):
    lines = read_lines(source)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].split() != row["old"].split():
        found = old_text_lines(row, lines)
        where = f", its text is at line {', '.join(map(str, found))}" if found else ""
        print(f"mutants: {row['id']} line {row['line']} of {row['file']} no longer reads as the "
              f"row says{where}")
        return False
    lines[index] = lines[index][:len(lines[index]) - len(lines[index].lstrip())] + row["new"]
    os.makedirs(os.path.dirname(target) or ".", exist_ok=True)
    open(target, "w").write("\n".join(lines))
    return True


# Write only the mutated file, for an equivalence proof against the original
def apply(arguments):
    row = next((row for row in read_table(arguments.table) if row["id"] == arguments.id), None)
    if row is None:
        sys.exit(f"mutants: row {arguments.id} is missing")
    if not apply_row(row, row["file"], arguments.output):
        sys.exit(1)
    print(f"mutants: {row['id']} applied to {arguments.output}")


def run(arguments):
    row = next((row for row in read_table(arguments.table) if row["id"] == arguments.id), None)
    if row is None or row["test"] == "unassigned":
        sys.exit(f"mutants: row {arguments.id} is missing or has no test assigned")
    build = os.environ.get("BUILD", "build")
    copy = os.path.join(build, "mutants", row["id"])
    print(f"mutants: {row['id']} {row['file']}:{row['line']} against {row['test']} in {copy}")
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    for item in ("Makefile", "rtl", "dv", "scripts", "include", "model"):
        if os.path.isdir(item):
            shutil.copytree(item, os.path.join(copy, item))
        elif os.path.exists(item):
            shutil.copy(item, os.path.join(copy, item))

    # A run never marks a row gone, because the table keeps it until it is
    # repointed or retired by hand
    if not apply_row(row, row["file"], os.path.join(copy, row["file"])):
        record(arguments.table, row["id"], "line gone")
        shutil.rmtree(copy, ignore_errors=True)
        return "line gone"
    start = time.monotonic()

    # Share the compiler cache of this tree, so only the changed files compile.
    # A build error or time-out is no kill; a failing test, watchdog included, is.
    os.environ.setdefault("CCACHE_DIR", os.path.abspath(os.path.join(build, "ccache")))
    subprocess.run(["make", "--no-print-directory", "-C", copy, "BUILD=build", f"test.{row['test']}"],
                   check=False)
    result_file = os.path.join(copy, "build", "test", row["test"], "result")
    result = open(result_file).read().strip() if os.path.exists(result_file) else "NOBUILD"
    verdict = RESULTS.get(result, result)
    record(arguments.table, row["id"], verdict)

    # Keep the test log beside the verdict and remove the copy, to save disk
    log = os.path.join(copy, "build", "test", row["test"], "run.log")
    if os.path.exists(log):
        shutil.copy(log, os.path.join(build, "mutants", f"{row['id']}.log"))
    shutil.rmtree(copy, ignore_errors=True)
    print(f"mutants: {row['id']} {verdict} in {time.monotonic() - start:.0f} s")
    return verdict


def result_file(row_id, kind):
    return os.path.join(os.environ.get("BUILD", "build"), "mutants", f"{row_id}.{kind}")


def verdict_file(row_id):
    return result_file(row_id, "verdict")


# Write one verdict into the result column and beside the copy. Parallel runs
# share the table, so it is locked.
def record(path, row_id, verdict):
    folder = os.path.join(os.environ.get("BUILD", "build"), "mutants")
    os.makedirs(folder, exist_ok=True)
    with open(verdict_file(row_id), "w") as handle:
        handle.write(verdict + "\n")
    with open(os.path.join(folder, "table.lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        rows = read_table(path)
        for row in rows:
            if row["id"] == row_id:
                row["result"] = verdict
        write_table(path, rows)


# Rows that a run takes: every row but those retired as gone
def live_rows(table):
    return [row for row in read_table(table) if row["result"] != "gone"]


def dry_run():
    flags = os.environ.get("MAKEFLAGS", "").split()
    return bool(flags) and not flags[0].startswith("-") and "n" in flags[0]


# Run one row for make, whose summary decides: only a run that ends without a
# verdict fails here. Make runs this recipe under make -n too, because it
# passes the job server on, so a dry run only names the row.
def job(arguments):
    if dry_run():
        print(f"mutants: would run {arguments.id}")
        return
    try:
        os.unlink(verdict_file(arguments.id))
    except FileNotFoundError:
        pass
    run(arguments)


# Run the proofs of one row from the proof list and keep their log beside the
# verdicts. Only an exit status of 0 counts as proved.
def prove(arguments):
    outcome = result_file(arguments.id, "proof")
    log = result_file(arguments.id, "equiv.log")
    os.makedirs(os.path.dirname(outcome), exist_ok=True)
    for stale in (outcome, log):
        if os.path.exists(stale):
            os.unlink(stale)
    print(f"mutants: proving {arguments.id} from {PROOFS}, log in {log}")
    start = time.monotonic()
    status = 1
    with open(log, "w") as handle:
        try:
            process = subprocess.Popen(
                [sys.executable, os.path.join(os.path.dirname(__file__), "equiv.py"),
                 "--rows", PROOFS, "--row", arguments.id],
                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
            for line in process.stdout:
                handle.write(line)
                handle.flush()
                if line.startswith("equiv: PASS") or line.startswith("equiv: FAIL"):
                    print(f"mutants: {arguments.id} {line.strip()}")
            status = process.wait()
        except OSError as error:
            handle.write(f"equiv.py could not start: {error}\n")
    proved = "proved" if status == 0 else f"failed (exit {status})"
    with open(outcome, "w") as handle:
        handle.write(proved + "\n")
    print(f"mutants: {arguments.id} proof {proved} in {time.monotonic() - start:.0f} s")


def prove_job(arguments):
    if dry_run():
        print(f"mutants: would prove {arguments.id}")
        return
    prove(arguments)


# Run every row that is not gone and every proof of the proof list, then
# summarize them
def run_all(arguments):
    rows = [row["id"] for row in live_rows(arguments.table)]
    proofs = sorted(proved_rows(PROOFS), key=int)
    print(f"mutants: {len(rows)} rows and the proofs of {len(proofs)} rows on {arguments.jobs} jobs")
    tasks = ([(prove_job, row_id) for row_id in proofs] + [(job, row_id) for row_id in rows])
    with concurrent.futures.ThreadPoolExecutor(arguments.jobs) as pool:
        list(pool.map(lambda task: task[0](argparse.Namespace(table=arguments.table, id=task[1])),
                      tasks))
    summary(arguments)


# Rows that the proof list claims equivalent: the first word of each unindented
# line of the list
def proved_rows(path):
    if not os.path.exists(path):
        return set()
    return {line.split()[0] for line in open(path)
            if line.strip() and not line[0].isspace() and not line.startswith("#")}


def read_result(row_id, kind):
    path = result_file(row_id, kind)
    return open(path).read().strip() if os.path.exists(path) else "not run"


# Judge one row from this run's verdict and proof. Returns its category, the
# text of its summary line, and whether it fails the stage.
def judge(row, proofs, known):
    listed = f"mutant-{row['id']}" in known
    if row["result"] == "gone":
        found = old_text_lines(row, read_lines(row["file"]))
        if found:
            return "failed", f"marked gone, but its line is at {found[0]}: repoint it", True
        return "gone", "gone, its line left the RTL", False

    verdict = read_result(row["id"], "verdict")
    proof = read_result(row["id"], "proof") if row["id"] in proofs else None
    proof_note = f", proof {proof}" if proof else ""
    # Keep proofs for survivors only, because a killed row cannot be equivalent
    if verdict == "killed":
        if proof:
            return "killed", f"killed{proof_note}, and its proof must leave {PROOFS}", True
        return "killed", "killed", False
    if verdict == "line gone":
        return "failed", "line gone in this run: repoint the row or retire it as gone", True
    if verdict != "survived":
        return "failed", verdict, True
    if proof == "proved":
        return "proved", f"survived, proved equivalent in this run ({PROOFS})", False
    if row["waiver"] != "-":
        return "waived", f"survived (waived{proof_note})", bool(proof) and not listed
    if listed:
        return "known", f"survived{proof_note} (known issue)", False
    return "survived", f"survived{proof_note}", True


# Print each row's verdict from this run and the counts. A row fails the stage
# when it was not run, does not build, times out, lost its line, or survives
# without a proof from this run, a waiver or a known-issues line.
def summary(arguments):
    rows = read_table(arguments.table)
    try:
        known = read_known_issues(os.environ.get("KNOWN_ISSUES", "dv/known_issues.txt"))
    except KnownIssuesError as error:
        sys.exit(f"mutants: {error}")
    proofs = proved_rows(PROOFS)
    counts = dict.fromkeys(["killed", "proved", "waived", "survived", "known", "gone", "failed"], 0)
    passed = failed = 0
    for row in rows:
        if row["test"] == "unassigned":
            category, text, fails = "failed", "no test assigned", True
        else:
            category, text, fails = judge(row, proofs, known)
        counts[category] += 1
        passed += category in ("killed", "proved", "waived") and not fails
        failed += fails
        if category in ("killed", "proved", "waived") and f"mutant-{row['id']}" in known:
            text += f", listed as a known issue: remove mutant-{row['id']}"
        print(f"  {row['id']:>3} {row['test']:24} {row['file']}:{row['line']}  {text}")

    # At most two survivors may be waived in the whole table
    waivers = [row["id"] for row in rows if row["waiver"] != "-"]
    if len(waivers) > 2:
        print(f"mutants: rows {', '.join(waivers)} are waived, at most two may be")
        failed += 1

    # A known-issues line must name a row that can still fail
    ids = {row["id"] for row in rows if row["result"] != "gone"}
    for name in known:
        if name.startswith("mutant-") and name[len("mutant-"):] not in ids:
            print(f"mutants: {name} in the known issues names no live row")
            failed += 1

    print(f"mutants: {len(rows)} rows: {counts['killed']} killed, {counts['proved']} proved "
          f"equivalent, {counts['waived']} waived, {counts['survived']} survived, "
          f"{counts['known']} listed as known issues, {counts['gone']} gone, "
          f"{counts['failed']} not run, not built, timed out or lost; "
          f"{passed} passed, {failed} failed")
    sys.exit(0 if rows and failed == 0 else 1)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants.tsv")
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="add rows drawn from the RTL units")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--source", nargs="+", default=UNITS)
    draw_parser.add_argument("--seed", default="piacenza-mutants")
    run_parser = commands.add_parser("run", help="apply one row to a copy and run its test")
    run_parser.add_argument("id")
    apply_parser = commands.add_parser("apply", help="write the row's file with the row applied")
    apply_parser.add_argument("id")
    apply_parser.add_argument("output")
    job_parser = commands.add_parser("job", help="run one row and record its verdict for summary")
    job_parser.add_argument("id")
    prove_parser = commands.add_parser("prove", help="run the proofs of one row of the proof list")
    prove_parser.add_argument("id")
    all_parser = commands.add_parser("all", help="run every row that is not gone, and the proofs")
    all_parser.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS", "2")))
    commands.add_parser("summary", help="report the verdicts and proofs of the last run")
    arguments = parser.parse_args()

    if arguments.command == "draw":
        draw(arguments)
    elif arguments.command == "apply":
        apply(arguments)
    elif arguments.command == "run":
        sys.exit(0 if run(arguments) == "killed" else 1)
    elif arguments.command == "job":
        job(arguments)
    elif arguments.command == "prove":
        prove_job(arguments)
    elif arguments.command == "summary":
        summary(arguments)
    else:
        run_all(arguments)


if __name__ == "__main__":
    main()
