#!/usr/bin/env python3
"""Timing summary of one synthesis or layout run"""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
WORST_PATHS = 20
FLOP_PREFIXES = ("DFF", "SDF")
BREAKDOWN_DEPTH = 3


def fail(message):
    print(f"report: FAIL {message}", file=sys.stderr)
    sys.exit(1)


def read_module_stats(stat_path, design):
    """Return the cells and flops of every kept module, by instance path, from the
    statistics of a hierarchical synthesis. Each kept module is named after its
    one instance (module$top.instance.path), so the name gives its place."""
    if not stat_path.is_file():
        fail(f"{stat_path} is missing, synthesis did not finish")
    modules = {}
    name = None
    cells_line = re.compile(r"^\s+(\d+)\s+\S+\s+cells$")
    cell_line = re.compile(r"^\s+(\d+)\s+\S+\s+(\S+)$")
    for line in stat_path.read_text().splitlines():
        match = re.match(r"^=== (.*) ===$", line)
        if match:
            name = match.group(1)
            if name == "design hierarchy":
                break
            if name == design:
                path = design
            elif f"${design}." in name:
                path = name.split("$", 1)[1]
            else:
                fail(f"{stat_path}: module {name} does not name its instance under {design}")
            if path in modules:
                fail(f"{stat_path}: instance {path} appears twice")
            modules[path] = [0, 0]
            continue
        if name is None:
            continue
        match = cells_line.match(line)
        if match:
            modules[path][0] = int(match.group(1))
            continue
        match = cell_line.match(line)
        if match and match.group(2).startswith(FLOP_PREFIXES):
            modules[path][1] += int(match.group(1))
    if design not in modules:
        fail(f"{stat_path} has no statistics of {design}")
    return modules


def parent_of(path, modules):
    """Return the nearest kept module above an instance path"""
    cut = len(path)
    while True:
        cut = path.rfind(".", 0, cut)
        if cut < 0:
            return None
        if path[:cut] in modules:
            return path[:cut]


def breakdown(modules, design, depth, fold=True):
    """Return (path, copies, cells, flops) of the kept modules down to a depth. A
    module at the depth counts the modules below it, and one above it that has
    rows of its own below counts only its own logic. The copies of one generate
    loop share a row when folded."""
    ancestors = {}
    for path in modules:
        chain = [path]
        while chain[-1] != design:
            parent = parent_of(chain[-1], modules)
            if parent is None:
                fail(f"instance {path} has no parent under {design}")
            chain.append(parent)
        chain.reverse()
        ancestors[path] = chain[min(depth, len(chain) - 1)]
    split = {parent_of(shown, modules) for shown in ancestors.values() if shown != design}
    rows = {}
    copies = {}
    for path, (cells, flops) in modules.items():
        shown = ancestors[path]
        name = "(top)" if shown == design else shown[len(design) + 1:]
        if shown in split and shown != design:
            name = f"{name} (own logic)"
        folded = re.sub(r"\[\d+\]", "[*]", name) if fold else name
        total_cells, total_flops = rows.get(folded, (0, 0))
        rows[folded] = (total_cells + cells, total_flops + flops)
        copies.setdefault(folded, set()).add(shown)
    return [(name, len(copies[name]), cells, flops) for name, (cells, flops) in rows.items()]


def read_summary(reports):
    """Return the facts, slacks and paths of one timing summary, checked whole"""
    summary_path = reports / "sta_summary.rpt"
    if not summary_path.is_file():
        fail(f"{summary_path} is missing, synthesis or timing did not finish")

    # Read the summary lines by kind
    facts = {}
    slacks = {}
    internal = {}
    hold = {}
    paths = []
    submodules = []
    for line in summary_path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        kind = words[0]
        if kind in ("design", "cells", "macros"):
            facts[kind] = words[1]
        elif kind == "clocks":
            facts[kind] = words[1:]
        elif kind == "slack":
            slacks[(words[1], words[2])] = words[3]
        elif kind == "internal":
            internal[(words[1], words[2])] = words[3]
        elif kind == "hold":
            hold[(words[1], words[2])] = words[3]
        elif kind == "path":
            paths.append((words[1], words[2], float(words[3]), words[4], words[5]))
        elif kind == "submodule":
            submodules.append((words[1], int(words[2]), words[3]))
        elif kind == "end":
            facts[kind] = True
        else:
            fail(f"{summary_path} has an unknown line: {line}")

    # Check that every section is there
    for kind in ("design", "cells", "macros", "clocks", "end"):
        if kind not in facts:
            fail(f"{summary_path} has no '{kind}' line")
    if not facts["clocks"]:
        fail(f"{summary_path} lists no clock")
    for corner in CORNERS:
        for clock in facts["clocks"]:
            slack = slacks.get((corner, clock))
            if slack is None:
                fail(f"no worst slack for {clock} at {corner}")
            if slack == "none":
                fail(f"no timed path ends on {clock} at {corner}")
            if (corner, clock) not in internal:
                fail(f"no register to register slack for {clock} at {corner}")
            if (corner, clock) not in hold:
                fail(f"no hold slack for {clock} at {corner}")
        if not any(path[0] == corner for path in paths):
            fail(f"no paths listed at {corner}")
    if not submodules:
        fail(f"{summary_path} has no cell count per submodule")
    if sum(cells for _, cells, _ in submodules) != int(facts["cells"]):
        fail(f"the submodule cell counts in {summary_path} do not add up to {facts['cells']}")
    return facts, slacks, internal, hold, paths, submodules


def synthesis_summary(reports):
    facts, slacks, internal, hold, paths, submodules = read_summary(reports)
    summary_path = reports / "sta_summary.rpt"

    # Match the module statistics of synthesis to the submodules of the timing summary
    design = facts["design"]
    modules = read_module_stats(reports / "synth_stat.txt", design)
    if sum(cells for cells, _ in modules.values()) != int(facts["cells"]):
        fail(f"the module cell counts of synthesis do not add up to {facts['cells']}")
    flops = {name: module_flops
             for name, _, _, module_flops in breakdown(modules, design, 1, fold=False)}
    names = {name for name, _, _ in submodules}
    for name in flops:
        if name not in names:
            fail(f"submodule {name} of synthesis has no cells in {summary_path}")

    # Print the summary
    print(f"design {facts['design']}: {facts['cells']} cells, {facts['macros']} macros")
    print("worst setup slack in ps (all paths, register to register only):")
    for clock in facts["clocks"]:
        for corner in CORNERS:
            print(f"  {clock:5s} {corner}  {float(slacks[(corner, clock)]):8.1f}"
                  f"  {internal[(corner, clock)]:>8s}")
    print("worst hold slack in ps:")
    for clock in facts["clocks"]:
        for corner in CORNERS:
            print(f"  {clock:5s} {corner}  {hold[(corner, clock)]:>8s}")
    print(f"flops: {sum(flops.values())}")
    print("cells, flops and worst register setup slack in ps per submodule:")
    for name, cells, slack in sorted(submodules, key=lambda submodule: -submodule[1]):
        print(f"  {cells:9,d}  {flops.get(name, 0):9,d}  {slack:>8s}  {name}")
    print(f"cells and flops per module, {BREAKDOWN_DEPTH} levels down, copies of a loop in one row:")
    rows = breakdown(modules, design, BREAKDOWN_DEPTH)
    for path, copies, cells, flops_below in sorted(rows, key=lambda row: -row[2]):
        print(f"  {cells:9,d}  {flops_below:9,d}  {copies:3d}x  {path}")
    print(f"{WORST_PATHS} worst setup paths at WC:")
    worst = sorted((path for path in paths if path[0] == "WC"), key=lambda path: path[2])
    for _, clock, slack, start, end in worst[:WORST_PATHS]:
        print(f"  {slack:8.1f}  {clock:5s} {start} -> {end}")

    negative = [slack for slack in slacks.values() if float(slack) < 0]
    print(f"report: {len(negative)} of {len(slacks)} clock and corner pairs fail setup")


def lowest(values):
    """Return the lowest of slack texts, leaving out those without a path"""
    numbers = [float(value) for value in values if value != "none"]
    return min(numbers) if numbers else None


def slack_text(value):
    return "none" if value is None else f"{value:.1f}"


def ports_summary(reports):
    """Check the port timing of one unit and print its size"""
    ports_path = reports / "sta_ports.rpt"
    if not ports_path.is_file():
        fail(f"{ports_path} is missing, port timing did not finish")
    counts = {}
    ended = False
    for line in ports_path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        counts[words[0]] = counts.get(words[0], 0) + 1
        ended = ended or words[0] == "end"
    if not ended:
        fail(f"{ports_path} has no 'end' line")
    for kind in ("design", "period", "input", "output"):
        if kind not in counts:
            fail(f"{ports_path} has no '{kind}' line")
    print(f"ports: {counts['input']} input, {counts['output']} output and "
          f"{counts.get('through', 0)} through lines in {ports_path}")


def units_summary(build, entries):
    """Print one row per unit run and the worst figures over all of them"""
    rows = []
    for entry in entries:
        unit, _, slot = entry.partition(":")
        slot = slot or "0"
        folder = unit if slot == "0" else f"{unit}_slot{slot}"
        reports = build / folder / "reports" / "asap7" / unit / "base"
        facts, slacks, internal, hold, _, _ = read_summary(reports)
        rows.append((unit, slot, int(facts["cells"]),
                     lowest(slacks[("WC", clock)] for clock in facts["clocks"]),
                     lowest(internal[("WC", clock)] for clock in facts["clocks"]),
                     lowest(hold[("BC", clock)] for clock in facts["clocks"])))
    print("unit and slot, cells, worst slack in ps at WC (all paths, register to register) "
          "and hold at BC:")
    for unit, slot, cells, setup, register, hold_slack in rows:
        print(f"  {unit:14s} {slot}  {cells:9,d}  {slack_text(setup):>8s}  "
              f"{slack_text(register):>8s}  {slack_text(hold_slack):>8s}")
    print(f"units: {sum(row[2] for row in rows):,d} cells in {len(rows)} unit runs")
    for name, column in (("all paths, WC", 3), ("register to register, WC", 4),
                         ("hold, BC", 5)):
        timed = [row for row in rows if row[column] is not None]
        if not timed:
            fail(f"no unit has a timed path for {name}")
        worst = min(timed, key=lambda row: row[column])
        print(f"units: worst {name} {worst[column]:.1f} ps in {worst[0]} slot {worst[1]}")


STAGE_LOGS = ("1_2_yosys", "2_1_floorplan", "3_3_place_gp", "3_5_place_dp", "4_1_cts",
              "5_1_grt", "5_2_route", "route_check")
CHECKS = ("setup", "hold", "register_setup", "register_hold", "recovery", "removal")
ELAPSED = re.compile(r"^Elapsed time: ([0-9:.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB\.")
ROUTER_VIOLATIONS = re.compile(r"Number of violations = (\d+)")


def seconds_of(elapsed):
    total = 0.0
    for part in elapsed.split(":"):
        total = total * 60 + float(part)
    return total


def read_stage_logs(logs):
    """Return the run time in seconds and the peak memory in MB of every stage"""
    stages = {}
    for log_path in sorted(logs.glob("*.log")):
        for line in log_path.read_text(errors="replace").splitlines():
            match = ELAPSED.match(line)
            if match:
                seconds, memory = stages.get(log_path.stem, (0.0, 0.0))
                stages[log_path.stem] = (seconds + seconds_of(match.group(1)),
                                         max(memory, int(match.group(2)) / 1024))
    for stage in STAGE_LOGS:
        if stage not in stages:
            fail(f"no finished {stage} step in {logs}")
    return stages


def router_violations(logs):
    log_path = logs / "5_2_route.log"
    if not log_path.is_file():
        fail(f"{log_path} is missing")
    text = log_path.read_text(errors="replace")
    counts = ROUTER_VIOLATIONS.findall(text)
    if not counts:
        fail(f"{log_path} gives no violation count")
    return int(counts[-1])


def drc_violations(path):
    if not path.is_file():
        fail(f"{path} is missing, the rule check did not run")
    return sum(1 for line in path.read_text().splitlines() if line.startswith("violation type"))


def layout_summary(reports, logs):
    summary_path = reports / "route_summary.rpt"
    if not summary_path.is_file():
        fail(f"{summary_path} is missing, layout or its checks did not finish")

    # Read the summary lines by kind
    facts = {}
    slacks = {}
    paths = []
    unrouted_nets = []
    for line in summary_path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        kind = words[0]
        if kind in ("design", "cells", "macros", "nets", "unrouted", "drc_report", "reset_pins"):
            facts[kind] = words[1]
        elif kind == "clocks":
            facts[kind] = words[1:]
        elif kind in CHECKS:
            slacks[(kind, words[1], words[2])] = words[3]
        elif kind == "path":
            paths.append((words[1], words[2], words[3], float(words[4]), words[5], words[6]))
        elif kind == "unrouted_net":
            unrouted_nets.append(words[1])
        elif kind == "end":
            facts[kind] = True
        else:
            fail(f"{summary_path} has an unknown line: {line}")

    # Check that every section is there
    for kind in ("design", "cells", "macros", "clocks", "nets", "unrouted", "drc_report",
                 "reset_pins", "end"):
        if kind not in facts:
            fail(f"{summary_path} has no '{kind}' line")
    if not facts["clocks"]:
        fail(f"{summary_path} lists no clock")
    checks = CHECKS if int(facts["reset_pins"]) > 0 else CHECKS[:4]
    for corner in CORNERS:
        for check in checks:
            for clock in facts["clocks"]:
                if (check, corner, clock) not in slacks:
                    fail(f"no worst {check} slack for {clock} at {corner}")
            if all(slacks[(check, corner, clock)] == "none" for clock in facts["clocks"]):
                fail(f"no timed {check} path at {corner}")

    # Gather the route results
    stages = read_stage_logs(logs)
    router = router_violations(logs)
    drc = drc_violations(Path(facts["drc_report"]))
    unrouted = int(facts["unrouted"])

    # Print the summary
    print(f"design {facts['design']}: {facts['cells']} cells, {facts['macros']} macros, "
          f"{facts['nets']} routable nets")
    print(f"unrouted nets: {unrouted}")
    for name in unrouted_nets:
        print(f"  {name}")
    print(f"router violations after the last iteration: {router}")
    print(f"rule check violations on the routed layout: {drc}")
    print("worst slack in ps:")
    print(f"  {'clock':5s} {'corner':6s} " + " ".join(f"{check:>14s}" for check in checks))
    for clock in facts["clocks"]:
        for corner in CORNERS:
            values = [slacks[(check, corner, clock)] for check in checks]
            print(f"  {clock:5s} {corner:6s} " + " ".join(f"{value:>14s}" for value in values))
    for check in ("setup", "hold"):
        worst = sorted((path for path in paths if path[0] == check), key=lambda path: path[3])
        print(f"{WORST_PATHS} worst {check} paths:")
        for _, corner, clock, slack, start, end in worst[:WORST_PATHS]:
            print(f"  {slack:8.1f}  {corner} {clock:5s} {start} -> {end}")
    print("run time and peak memory per step:")
    for stage, (seconds, memory) in stages.items():
        print(f"  {seconds:8.0f} s  {memory:8.0f} MB  {stage}")
    total = sum(seconds for seconds, _ in stages.values())
    peak = max(memory for _, memory in stages.values())
    print(f"total {total / 60:.1f} min, peak memory {peak / 1024:.1f} GB")

    # Decide
    failures = []
    if unrouted:
        failures.append(f"{unrouted} unrouted nets")
    if router:
        failures.append(f"{router} router violations")
    if drc:
        failures.append(f"{drc} rule check violations")
    for (check, corner, clock), slack in sorted(slacks.items()):
        if slack != "none" and float(slack) < 0:
            failures.append(f"{check} {slack} ps on {clock} at {corner}")
    if failures:
        print("report: FAIL " + ", ".join(failures))
        sys.exit(1)
    print("report: every net routed, no rule violation, no negative slack")


def size_summary(reports):
    """Print cells and flops per module from the synthesis statistics alone"""
    design = reports.resolve().parts[-2]
    modules = read_module_stats(reports / "synth_stat.txt", design)
    cells = sum(module_cells for module_cells, _ in modules.values())
    flops = sum(module_flops for _, module_flops in modules.values())
    print(f"design {design}: {cells} cells, {flops} flops")
    for depth in (1, BREAKDOWN_DEPTH):
        print(f"cells and flops per module, {depth} levels down, copies of a loop in one row:")
        rows = breakdown(modules, design, depth)
        for path, copies, row_cells, row_flops in sorted(rows, key=lambda row: -row[2]):
            print(f"  {row_cells:9,d}  {row_flops:9,d}  {copies:3d}x  {path}")


def blocks_summary(runs, blocks):
    """Print the verdict of every block of a whole-switch layout and fail unless all pass"""
    failed = []
    print(f"{'block':28s} verdict")
    for block in blocks:
        status = runs / (block.replace(":", ".") + ".status")
        verdict = status.read_text().strip() if status.is_file() else "fail, did not finish"
        print(f"{block:28s} {verdict}")
        if verdict != "pass":
            failed.append(block)
    if failed:
        print(f"report: FAIL {len(failed)} of {len(blocks)} blocks: {' '.join(failed)}")
        sys.exit(1)
    print(f"report: all {len(blocks)} blocks routed and checked with no violation")


def main():
    arguments = sys.argv[1:]
    if len(arguments) == 1:
        synthesis_summary(Path(arguments[0]))
    elif len(arguments) == 2 and arguments[0] == "--size":
        size_summary(Path(arguments[1]))
    elif len(arguments) == 2 and arguments[0] == "--ports":
        ports_summary(Path(arguments[1]))
    elif len(arguments) > 2 and arguments[0] == "--units":
        units_summary(Path(arguments[1]), arguments[2:])
    elif len(arguments) == 3 and arguments[0] == "--layout":
        layout_summary(Path(arguments[1]), Path(arguments[2]))
    elif len(arguments) >= 3 and arguments[0] == "--blocks":
        blocks_summary(Path(arguments[1]), arguments[2:])
    else:
        fail("usage: report.py REPORTS_DIR | report.py --size REPORTS_DIR | "
             "report.py --ports REPORTS_DIR | report.py --units SYN_DIR UNIT[:SLOT]... | "
             "report.py --layout REPORTS_DIR LOGS_DIR | report.py --blocks RUNS_DIR BLOCK...")


if __name__ == "__main__":
    main()
