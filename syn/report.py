#!/usr/bin/env python3
"""Timing summary of one synthesis run"""

import sys
from pathlib import Path

CORNERS = ("WC", "BC")
WORST_PATHS = 20


def fail(message):
    print(f"report: FAIL {message}", file=sys.stderr)
    sys.exit(1)


def main():
    if len(sys.argv) != 2:
        fail("usage: report.py REPORTS_DIR")
    summary_path = Path(sys.argv[1]) / "sta_summary.rpt"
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

    # Print the summary
    print(f"design {facts['design']}: {facts['cells']} cells, {facts['macros']} macros")
    print("worst setup slack in ps (all paths, register to register only):")
    for clock in facts["clocks"]:
        for corner in CORNERS:
            print(f"  {clock:5s} {corner}  {float(slacks[(corner, clock)]):8.1f}"
                  f"  {internal[(corner, clock)]:>8s}")
    print("cells and worst register setup slack in ps per submodule:")
    for name, cells, slack in sorted(submodules, key=lambda submodule: -submodule[1]):
        print(f"  {cells:9,d}  {slack:>8s}  {name}")
    print(f"{WORST_PATHS} worst setup paths at WC:")
    worst = sorted((path for path in paths if path[0] == "WC"), key=lambda path: path[2])
    for _, clock, slack, start, end in worst[:WORST_PATHS]:
        print(f"  {slack:8.1f}  {clock:5s} {start} -> {end}")

    negative = [slack for slack in slacks.values() if float(slack) < 0]
    print(f"report: {len(negative)} of {len(slacks)} clock and corner pairs fail setup")


if __name__ == "__main__":
    main()
