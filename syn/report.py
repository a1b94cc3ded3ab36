#!/usr/bin/env python3
"""Timing summary of one synthesis or layout run"""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
WORST_PATHS = 20
FLOP_PREFIXES = ("DFF", "SDF")
NETLIST = "1_2_yosys.v"
BREAKDOWN_DEPTH = 3


def fail(message):
    print(f"report: FAIL {message}", file=sys.stderr)
    sys.exit(1)


def plain_name(name):
    return name.lstrip("\\").replace("\\", "")


def read_netlist(path):
    """Return the instances of every module as (cell or module type, instance name)"""
    modules = {}
    instances = None
    module_start = re.compile(r"^module\s+(\\\S+|[A-Za-z_][\w$]*)")
    instance_start = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
    with path.open(errors="replace") as netlist:
        for line in netlist:
            match = module_start.match(line)
            if match:
                instances = modules.setdefault(plain_name(match.group(1)), [])
                continue
            if line.startswith("endmodule"):
                instances = None
                continue
            if instances is None:
                continue
            match = instance_start.match(line)
            if match and match.group(1) not in ("module", "input", "output", "wire", "assign"):
                instances.append((plain_name(match.group(1)), plain_name(match.group(2))))
    return modules


class Netlist:
    """Cells and flops under every module of a hierarchical netlist"""

    def __init__(self, path, design):
        if not path.is_file():
            fail(f"{path} is missing, synthesis did not finish")
        self.modules = read_netlist(path)
        if design not in self.modules:
            fail(f"{path} has no module {design}")
        self.design = design
        self.totals = {}

    def count(self, module):
        """Return the cells and flops of a module, its submodules included"""
        if module not in self.totals:
            cells = 0
            flops = 0
            for cell, _ in self.modules[module]:
                if cell in self.modules:
                    below = self.count(cell)
                    cells += below[0]
                    flops += below[1]
                else:
                    cells += 1
                    flops += cell.startswith(FLOP_PREFIXES)
            self.totals[module] = (cells, flops)
        return self.totals[module]

    def flops_per_submodule(self):
        """Return the flops under each instance of the top, as the timing summary names it"""
        flops = {}
        for cell, instance in self.modules[self.design]:
            if cell in self.modules:
                flops[instance] = flops.get(instance, 0) + self.count(cell)[1]
            elif cell.startswith(FLOP_PREFIXES):
                submodule = instance.split("/")[0] if "/" in instance else "(top)"
                flops[submodule] = flops.get(submodule, 0) + 1
        return flops

    def breakdown(self, depth):
        """Return (path, copies, cells, flops) of the instances down to a depth, with
        the copies of one generate loop folded into one row and the cells of a
        module's own logic in a row named after the module path"""
        rows = {}

        def add(path, cells, flops):
            folded = re.sub(r"\[\d+\]", "[*]", path)
            copies, total_cells, total_flops = rows.get(folded, (0, 0, 0))
            rows[folded] = (copies + 1, total_cells + cells, total_flops + flops)

        def walk(module, path, level):
            own_cells = 0
            own_flops = 0
            for cell, instance in self.modules[module]:
                if cell not in self.modules:
                    own_cells += 1
                    own_flops += cell.startswith(FLOP_PREFIXES)
                elif level < depth:
                    walk(cell, f"{path}/{instance}" if path else instance, level + 1)
                else:
                    cells, flops = self.count(cell)
                    add(f"{path}/{instance}", cells, flops)
            if own_cells:
                has_submodules = any(cell in self.modules for cell, _ in self.modules[module])
                if not path:
                    path = "(top)"
                elif has_submodules:
                    path = f"{path} (own logic)"
                add(path, own_cells, own_flops)

        walk(self.design, "", 0)
        return [(path, copies, cells, flops) for path, (copies, cells, flops) in rows.items()]


def results_of(reports):
    """Return the results folder that belongs to a reports folder of the flow"""
    parts = list(reports.resolve().parts)
    if len(parts) < 4 or parts[-4] != "reports":
        fail(f"{reports} is not a reports folder of the flow")
    parts[-4] = "results"
    return Path(*parts)


def synthesis_summary(reports):
    summary_path = reports / "sta_summary.rpt"
    if not summary_path.is_file():
        fail(f"{summary_path} is missing, synthesis or timing did not finish")

    # Read the summary lines by kind
    facts = {}
    slacks = {}
    internal = {}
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
        elif kind == "path":
            paths.append((words[1], words[2], float(words[3]), words[4], words[5]))
        elif kind == "submodule":
            submodules.append((words[1], int(words[2]), words[3]))
        elif kind == "end":
            facts[kind] = True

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
        if not any(path[0] == corner for path in paths):
            fail(f"no paths listed at {corner}")
    if not submodules:
        fail(f"{summary_path} has no cell count per submodule")
    if sum(cells for _, cells, _ in submodules) != int(facts["cells"]):
        fail(f"the submodule cell counts in {summary_path} do not add up to {facts['cells']}")

    # Match the flops of the netlist to the submodules of the timing summary
    netlist = Netlist(results_of(reports) / NETLIST, facts["design"])
    flops = netlist.flops_per_submodule()
    names = {name for name, _, _ in submodules}
    for name, count in flops.items():
        if count and name not in names:
            fail(f"submodule {name} has {count} flops in the netlist and no cells in {summary_path}")

    # Print the summary
    print(f"design {facts['design']}: {facts['cells']} cells, {facts['macros']} macros")
    print("worst setup slack in ps (all paths, register to register only):")
    for clock in facts["clocks"]:
        for corner in CORNERS:
            print(f"  {clock:5s} {corner}  {float(slacks[(corner, clock)]):8.1f}"
                  f"  {internal[(corner, clock)]:>8s}")
    print(f"flops: {sum(flops.values())}")
    print("cells, flops and worst register setup slack in ps per submodule:")
    for name, cells, slack in sorted(submodules, key=lambda submodule: -submodule[1]):
        print(f"  {cells:9,d}  {flops.get(name, 0):9,d}  {slack:>8s}  {name}")
    print(f"cells and flops per module, {BREAKDOWN_DEPTH} levels down, copies of a loop in one row:")
    rows = netlist.breakdown(BREAKDOWN_DEPTH)
    for path, copies, cells, flops_below in sorted(rows, key=lambda row: -row[2]):
        print(f"  {cells:9,d}  {flops_below:9,d}  {copies:3d}x  {path}")
    print(f"{WORST_PATHS} worst setup paths at WC:")
    worst = sorted((path for path in paths if path[0] == "WC"), key=lambda path: path[2])
    for _, clock, slack, start, end in worst[:WORST_PATHS]:
        print(f"  {slack:8.1f}  {clock:5s} {start} -> {end}")

    negative = [slack for slack in slacks.values() if float(slack) < 0]
    print(f"report: {len(negative)} of {len(slacks)} clock and corner pairs fail setup")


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


def main():
    arguments = sys.argv[1:]
    if len(arguments) == 1:
        synthesis_summary(Path(arguments[0]))
    elif len(arguments) == 3 and arguments[0] == "--layout":
        layout_summary(Path(arguments[1]), Path(arguments[2]))
    else:
        fail("usage: report.py REPORTS_DIR | report.py --layout REPORTS_DIR LOGS_DIR")


if __name__ == "__main__":
    main()
