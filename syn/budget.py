#!/usr/bin/env python3
"""Port budgets of every unit from the port timing of each unit's own run"""

import argparse
import json
import re
import sys
from collections import defaultdict
from pathlib import Path

CORNERS = ("WC", "BC")
UNITS = ("pza_link", "pza_rx_align", "pza_ingress", "pza_queue", "pza_egress", "pza_sched",
         "pza_xbar", "pza_cfg", "pza_hotplug", "pza_mgmt", "pza_bank_pool")
SLOTTED = ("pza_link", "pza_ingress", "pza_queue", "pza_egress")
SAME_WIDTH = (0, 1, 1, 3, 3, 5, 5, 5, 5)
OTHER_CLOCK_PORTS = ("clk", "pclk", "presetn")
SYNCHRONIZERS = ("pza_reset_sync",)
STATIC_PREFIX = "strap_"
UNKNOWN = "unknown"
COMBINATIONAL_GLUE = ("$and", "$or", "$xor", "$xnor", "$not", "$mux", "$pmux", "$bmux", "$eq",
                      "$ne", "$logic_not", "$logic_or", "$logic_and", "$reduce_or",
                      "$reduce_and", "$reduce_bool", "$mul", "$add", "$sub", "$shr", "$shl",
                      "$demux", "$pos", "$lt", "$le", "$gt", "$ge", "$shiftx", "$shift")
SLOT_PARAMETERS = ("SLOT", "EGRESS", "PORT")
REGISTER_GLUE = ("$dff", "$adff", "$aldff", "$dffe", "$adffe", "$sdff", "$sdffe")


def fail(message):
    print(f"budget: FAIL {message}", file=sys.stderr)
    sys.exit(1)


def number(word):
    return None if word == "none" else float(word)


def combine(values, late):
    if UNKNOWN in values:
        return UNKNOWN
    present = [value for value in values if value is not None]
    if not present:
        return None
    return max(present) if late else min(present)


def text(value):
    return "none" if value is None or value == UNKNOWN else f"{value:.1f}"


def read_ports(path):
    """Read one sta_ports.rpt into per-corner tables"""
    facts = {"input": {}, "output": {}, "through": defaultdict(dict)}
    design = period = None
    ended = False
    for line in path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "design":
            design = words[1]
        elif words[0] == "period":
            period = float(words[1])
        elif words[0] in ("input", "output") and len(words) == 5:
            facts[words[0]][(words[1], words[2])] = (number(words[3]), number(words[4]))
        elif words[0] == "through" and len(words) == 6:
            facts["through"][(words[1], words[3])][words[2]] = (number(words[4]),
                                                                number(words[5]))
        elif words[0] == "end":
            ended = True
        else:
            fail(f"{path}: unparsed line '{line}'")
    if not ended or design is None or period is None:
        fail(f"{path} is incomplete")
    return design, period, facts


def read_modules(path):
    """Read one sta_modules.rpt, the boundary timing of the modules of a unit"""
    run = {"rows": set(), "instances": {}, "input": {}, "output": {}, "parameters": []}
    ended = False
    for line in path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] in ("design", "slot"):
            run[words[0]] = words[1]
        elif words[0] in ("period", "insertion"):
            run[words[0]] = float(words[1])
        elif words[0] == "row":
            run["rows"].add(tuple(words[1:]))
        elif words[0] == "slack" and len(words) == 3:
            run.setdefault("slack", {})[words[1]] = words[2]
        elif words[0] == "instance" and len(words) == 3:
            run["instances"][dotted(words[1])] = words[2]
        elif words[0] in ("input", "output") and len(words) == 6:
            run[words[0]][(dotted(words[1]), words[2], words[3])] = (number(words[4]),
                                                                    number(words[5]))
        elif words[0] == "parameters" and len(words) >= 3:
            run["parameters"].append((path.parent / words[1], words[2:]))
        elif words[0] == "end":
            ended = True
        else:
            fail(f"{path}: unparsed line '{line}'")
    if not ended or not all(key in run for key in ("design", "slot", "period", "insertion")):
        fail(f"{path} is incomplete")
    return run


def dotted(path):
    return path.replace("/", ".")


def module_parameters(run, path):
    """Map every module instance of a unit to its module and parameters"""
    found = {}
    for json_path, modules in run["parameters"]:
        if not json_path.is_file():
            fail(f"{json_path} is missing")
        design = json.loads(json_path.read_text())["modules"]

        def walk(module, prefix):
            for name, cell in design.get(module, {}).get("cells", {}).items():
                instance = f"{prefix}{name}"
                if cell["type"] in modules:
                    found[instance] = (cell["type"], tuple(sorted(cell["parameters"].items())))
                elif cell["type"] in design:
                    walk(cell["type"], f"{instance}.")

        walk(run["design"], "")
    missing = [instance for instance in run["instances"] if instance not in found]
    if missing:
        fail(f"{path}: no parameters for {' '.join(missing[:5])}")
    return found


def slot_parameter(parameters):
    for name, value in parameters:
        if name in SLOT_PARAMETERS:
            return str(int(value, 2))
    return "-"


def slot_of(cell):
    value = cell.get("parameters", {}).get("SLOT")
    return int(value, 2) if value is not None else None


def bus_key(instance, port):
    return (instance, port)


def unit_table(args):
    """Join the port timing of the units through the connections of pza_top"""
    # Read the unit runs, keyed by design and slot
    runs = {}
    period = None
    for name in args.reports:
        path = Path(name)
        if not path.is_file():
            fail(f"{path} is missing")
        design, run_period, facts = read_ports(path)
        match = re.search(r"/syn/(pza_\w+?)(?:_slot(\d+))?/reports/", str(path.resolve()))
        slot = int(match.group(2)) if match and match.group(2) else 0
        if design not in SLOTTED:
            slot = None
        if period is not None and run_period != period:
            fail(f"{path} has period {run_period}, others {period}")
        period = run_period
        runs[(design, slot)] = (facts, path)
        print(f"budget: read {design} slot {slot if slot is not None else '-'} from {path}")
    missing = [unit for unit in UNITS if not any(design == unit for design, _ in runs)]
    if missing and not args.partial:
        fail(f"no port timing of {' '.join(missing)}")
    for unit in missing:
        print(f"budget: {unit} has not been timed, its neighbors keep the half-cycle split")
    half = 0.5 * period

    # Read the connections of the switch
    top = json.loads(Path(args.top).read_text())["modules"]["pza_top"]
    instances = {}
    for name, cell in top["cells"].items():
        if cell["type"] in UNITS:
            slot = slot_of(cell) if cell["type"] in SLOTTED else None
            run = (cell["type"], None)
            if cell["type"] in missing:
                run = None
            elif slot is not None:
                run = (cell["type"], SAME_WIDTH[slot])
                if run not in runs:
                    run = (cell["type"], 0)
                if run not in runs:
                    fail(f"no run of {cell['type']} at slot {SAME_WIDTH[slot]} or 0")
            instances[name] = (cell["type"], slot, run)
    print(f"budget: {len(instances)} unit instances in pza_top")

    # Find the driver of every bit
    driver = {}
    for port, info in top["ports"].items():
        if info["direction"] == "input":
            for bit in info["bits"]:
                driver[bit] = ("port", port)
    for name, cell in top["cells"].items():
        directions = cell.get("port_directions", {})
        for port, bits in cell["connections"].items():
            if directions.get(port) != "output":
                continue
            for bit in bits:
                if isinstance(bit, int):
                    driver[bit] = ("cell", name, port)

    # Trace each bit back through the glue logic of the top level to unit
    # outputs, top-level inputs and top-level registers
    sources_memo = {}

    def sources_of(bit):
        if not isinstance(bit, int):
            return frozenset()
        if bit in sources_memo:
            return sources_memo[bit]
        sources_memo[bit] = frozenset()
        found = set()
        origin = driver.get(bit)
        if origin is None:
            pass
        elif origin[0] == "port":
            found.add(("top_input", origin[1]))
        else:
            name, port = origin[1], origin[2]
            cell = top["cells"][name]
            if name in instances:
                found.add(("unit", name, port))
            elif cell["type"] in REGISTER_GLUE or cell["type"] in SYNCHRONIZERS:
                found.add(("top_register", name))
            elif cell["type"] in COMBINATIONAL_GLUE:
                directions = cell["port_directions"]
                for input_port, bits in cell["connections"].items():
                    if directions[input_port] == "input":
                        for source in bits:
                            found |= sources_of(source)
            else:
                fail(f"glue cell {name} of type {cell['type']} is not known")
        sources_memo[bit] = frozenset(found)
        return sources_memo[bit]

    sys.setrecursionlimit(100000)

    # Collect the edges between buses: unit inputs, top outputs and top register inputs
    edges = defaultdict(set)
    for name, (unit, _, _) in instances.items():
        cell = top["cells"][name]
        for port, bits in cell["connections"].items():
            if cell["port_directions"][port] != "input":
                continue
            for bit in bits:
                for source in sources_of(bit):
                    edges[("unit", name, port)].add(source)
    for port, info in top["ports"].items():
        if info["direction"] == "output":
            for bit in info["bits"]:
                for source in sources_of(bit):
                    edges[("top_output", port)].add(source)
    for name, cell in top["cells"].items():
        if cell["type"] in REGISTER_GLUE:
            for port, bits in cell["connections"].items():
                if cell["port_directions"][port] == "input":
                    for bit in bits:
                        for source in sources_of(bit):
                            edges[("top_register_input", name)].add(source)
    sinks = defaultdict(set)
    for sink, sources in edges.items():
        for source in sources:
            sinks[source].add(sink)

    def facts_of(name):
        if instances[name][2] is None:
            return {"input": {}, "output": {}, "through": {}}
        return runs[instances[name][2]][0]

    def timed(name):
        return instances[name][2] is not None

    # A register of the top level launches and captures like the fastest
    # register-to-port and port-to-register path measured in any unit. The
    # earliest of those launches also stands for the registered outputs of the
    # PHY, so that no input is given a minimum delay of 0 ps.
    top_launch = {}
    top_capture = {}
    for corner in CORNERS:
        arrivals = [value for facts, _ in runs.values()
                    for (bus, at), value in facts["output"].items() if at == corner]
        latest = [value[0] for value in arrivals if value[0] is not None]
        earliest = [value[1] for value in arrivals if value[1] is not None]
        needs = [value for facts, _ in runs.values()
                 for (bus, at), value in facts["input"].items() if at == corner]
        setup = [period - value[0] for value in needs if value[0] is not None]
        hold = [value[1] for value in needs if value[1] is not None]
        top_launch[corner] = (min(latest), min(earliest))
        top_capture[corner] = (min(setup), min(hold))

    # Propagate arrivals forward and needs backward until nothing changes
    arrival = {}
    need = {}
    for corner in CORNERS:
        for name in instances:
            facts = facts_of(name)
            for (bus, at), (latest, earliest) in facts["output"].items():
                if at == corner:
                    arrival[(name, bus, corner)] = (latest, earliest)
            for (bus, at), (setup, hold) in facts["input"].items():
                if at == corner:
                    need[(name, bus, corner)] = (None if setup is None else period - setup, hold)

    def source_arrival(source, corner):
        if source[0] == "top_input":
            return (half, top_launch[corner][1])
        if source[0] == "top_register":
            return top_launch[corner]
        if not timed(source[1]):
            return (UNKNOWN, UNKNOWN)
        return arrival.get((source[1], source[2], corner), (None, None))

    def sink_need(sink, corner):
        if sink[0] == "top_output":
            return (half, 0.0)
        if sink[0] == "top_register_input":
            return top_capture[corner]
        if not timed(sink[1]):
            return (UNKNOWN, UNKNOWN)
        return need.get((sink[1], sink[2], corner), (None, None))

    def known(pair):
        return tuple(None if value == UNKNOWN else value for value in pair)

    input_budget = {}
    output_budget = {}
    for step in range(1, 51):
        changed = False
        for corner in CORNERS:
            for name in instances:
                facts = facts_of(name)
                ports = top["cells"][name]["port_directions"]
                for port, direction in ports.items():
                    if port in OTHER_CLOCK_PORTS or port.startswith("apb_"):
                        continue
                    if direction == "input":
                        values = [source_arrival(source, corner)
                                  for source in edges.get(("unit", name, port), ())]
                        budget = (combine([value[0] for value in values], True),
                                  combine([value[1] for value in values], False))
                        if input_budget.get((name, port, corner)) != budget:
                            input_budget[(name, port, corner)] = budget
                            changed = True
                    else:
                        values = [sink_need(sink, corner)
                                  for sink in sinks.get(("unit", name, port), ())]
                        budget = (combine([value[0] for value in values], True),
                                  combine([value[1] for value in values], False))
                        if output_budget.get((name, port, corner)) != budget:
                            output_budget[(name, port, corner)] = budget
                            changed = True

                # Carry input arrivals and output needs through the unit
                for (source_bus, at), targets in facts["through"].items():
                    if at != corner:
                        continue
                    for target_bus, (longest, shortest) in targets.items():
                        latest, earliest = known(input_budget.get((name, source_bus, corner),
                                                                  (None, None)))
                        old = arrival.get((name, target_bus, corner), (None, None))
                        new = (combine([old[0], None if latest is None or longest is None
                                        else latest + longest], True),
                               combine([old[1], None if earliest is None or shortest is None
                                        else earliest + shortest], False))
                        if new != old:
                            arrival[(name, target_bus, corner)] = new
                            changed = True
                        setup_need, hold_margin = known(
                            output_budget.get((name, target_bus, corner), (None, None)))
                        old = need.get((name, source_bus, corner), (None, None))
                        new = (combine([old[0], None if setup_need is None or longest is None
                                        else setup_need + longest], True),
                               combine([old[1], None if hold_margin is None or shortest is None
                                        else hold_margin + shortest], False))
                        if new != old:
                            need[(name, source_bus, corner)] = new
                            changed = True
        if not changed:
            print(f"budget: settled after {step} passes")
            break
    else:
        fail("the budgets do not settle, there is a loop through the units")

    # Report the worst setup and hold slack of every path between units. The
    # strap ports are static after reset and their paths are false.
    worst = {}
    for (name, port, corner), pair in input_budget.items():
        if port.startswith(STATIC_PREFIX):
            continue
        latest, earliest = known(pair)
        setup_need, hold_margin = known(need.get((name, port, corner), (None, None)))
        checks = []
        if latest is not None and setup_need is not None:
            checks.append(("setup", period - latest - setup_need))
        if earliest is not None and hold_margin is not None:
            checks.append(("hold", earliest + hold_margin))
        for kind, slack in checks:
            if (kind, corner) not in worst or slack < worst[(kind, corner)][0]:
                worst[(kind, corner)] = (slack, name, port)
    for (kind, corner), (slack, name, port) in sorted(worst.items()):
        print(f"budget: worst {kind} slack between units at {corner} {slack:.1f} ps, "
              f"into {name}.{port}")

    # Report the worst setup and hold slack into the inputs of each unit
    by_unit = {}
    for (name, port, corner), pair in input_budget.items():
        if port.startswith(STATIC_PREFIX):
            continue
        latest, earliest = known(pair)
        setup_need, hold_margin = known(need.get((name, port, corner), (None, None)))
        unit = instances[name][0]
        entry = by_unit.setdefault((unit, corner), [None, None])
        if latest is not None and setup_need is not None:
            slack = period - latest - setup_need
            entry[0] = slack if entry[0] is None else min(entry[0], slack)
        if earliest is not None and hold_margin is not None:
            slack = earliest + hold_margin
            entry[1] = slack if entry[1] is None else min(entry[1], slack)
    for (unit, corner), (setup, hold) in sorted(by_unit.items()):
        setup_text = "none" if setup is None else f"{setup:.1f}"
        hold_text = "none" if hold is None else f"{hold:.1f}"
        print(f"budget: into {unit} at {corner} setup {setup_text} ps, hold {hold_text} ps")

    # Merge instances of the same design and slot, keeping the worst
    rows = {}
    for (name, port, corner), (latest, earliest) in input_budget.items():
        unit, slot, run = instances[name]
        if run is None:
            continue
        key = (unit, slot, port, "input")
        merged = rows.setdefault(key, {})
        old = merged.get(corner, (None, None))
        merged[corner] = (combine([old[0], latest], True), combine([old[1], earliest], False))
    for (name, port, corner), (setup_need, hold_margin) in output_budget.items():
        unit, slot, run = instances[name]
        if run is None:
            continue
        key = (unit, slot, port, "output")
        merged = rows.setdefault(key, {})
        old = merged.get(corner, (None, None))
        merged[corner] = (combine([old[0], setup_need], True),
                          combine([old[1], hold_margin], False))

    # Write the unit rows
    launch_line = "launch " + " ".join(f"{top_launch[corner][0]:.1f} {top_launch[corner][1]:.1f}"
                                       for corner in CORNERS)
    unit_lines = []
    for (unit, slot, port, direction), merged in sorted(rows.items(),
                                                         key=lambda item: (item[0][0],
                                                                           item[0][1] or 0,
                                                                           item[0][3],
                                                                           item[0][2])):
        values = []
        for corner in CORNERS:
            maximum, minimum = merged.get(corner, (None, None))
            values += [text(maximum), text(minimum)]
        unit_lines.append(f"{unit} {'-' if slot is None else slot} {port} {direction} "
                          + " ".join(values))
    measured = sorted(f"{design}{'' if slot is None else f':{slot}'}" for design, slot in runs)
    header = [f"# Period {period:.0f} ps. Unit runs: {' '.join(measured)}.",
              *([f"# Not timed, so its neighbors keep the half-cycle split: {' '.join(missing)}."]
                if missing else [])]
    print(f"budget: {len(rows)} unit port rows")
    return period, header, launch_line, unit_lines


def module_table(args, period, launch_line, unit_lines):
    """Rows of the modules laid out alone, from the boundary timing in their units"""
    # Turn the boundary timing of every module instance into rows of its
    # module and slot, the worst over all instances with the same parameters
    module_rows = {}
    parameter_sets = defaultdict(set)
    module_runs = []
    stale_runs = []
    for name in args.modules:
        path = Path(name)
        if not path.is_file():
            fail(f"{path} is missing")
        run = read_modules(path)
        unit, unit_slot = run["design"], run["slot"]
        if run["period"] != period:
            fail(f"{path} has period {run['period']}, the unit runs {period}")
        expected = {tuple(line.split()) for line in [launch_line] + unit_lines
                    if line.split()[:2] == [unit, unit_slot] or line.startswith("launch ")}
        label = f"{unit}{'' if unit_slot == '-' else f':{unit_slot}'}"
        if run["rows"] != expected:
            slot_option = "" if unit_slot == "-" else f" SLOT={unit_slot}"
            print(f"budget: the modules of {unit} slot {unit_slot} were timed against other "
                  f"rows of {unit}, so they keep the half-cycle split until "
                  f"make budget-modules DESIGN={unit}{slot_option} runs again")
            stale_runs.append(label)
            continue
        module_runs.append(label)
        instances = module_parameters(run, path)
        insertion = run["insertion"]
        for direction in ("input", "output"):
            for (instance, port, corner), (first, second) in run[direction].items():
                module, parameters = instances[instance]
                key = (module, slot_parameter(parameters))
                parameter_sets[key].add(parameters)
                if direction == "input":
                    latest = None if first is None else first - insertion
                    earliest = None if second is None else second - insertion
                else:
                    latest = None if first is None else period + insertion - first
                    earliest = None if second is None else insertion - second
                merged = module_rows.setdefault((*key, port, direction), {})
                old = merged.get(corner, (None, None))
                merged[corner] = (combine([old[0], latest], True),
                                  combine([old[1], earliest], False))
        count = len(run["instances"])
        print(f"budget: read {count} module instances of {unit} slot {unit_slot} from {path}")
    for (module, slot), sets in sorted(parameter_sets.items()):
        if len(sets) > 1:
            print(f"budget: {module} slot {slot} has {len(sets)} parameter sets in its units, "
                  f"its rows take the worst of them")
    module_lines = []
    for (module, slot, port, direction), merged in sorted(module_rows.items()):
        values = []
        for corner in CORNERS:
            maximum, minimum = merged.get(corner, (None, None))
            values += [text(maximum), text(minimum)]
        module_lines.append(f"{module} {slot} {port} {direction} " + " ".join(values))
    return module_runs, stale_runs, module_lines


def kept_table(path):
    """Take the unit rows of the present table, for a refresh of the module rows"""
    if not path.is_file():
        fail(f"{path} is missing, run make budget first")
    header, launch_line, unit_lines, period = [], None, [], None
    for line in path.read_text().splitlines():
        words = line.split()
        if line.startswith("# Period ") or line.startswith("# Not timed"):
            header.append(line)
            period = float(words[2]) if words[1] == "Period" else period
        elif words and words[0] == "launch":
            launch_line = line
        elif len(words) == 8 and words[0] in UNITS:
            unit_lines.append(line)
    if period is None or launch_line is None:
        fail(f"{path} has no period or launch row")
    print(f"budget: kept {len(unit_lines)} unit port rows of {path}")
    return period, header, launch_line, unit_lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", help="JSON netlist of pza_top, units as blackboxes")
    parser.add_argument("--output", required=True, help="budget table to write")
    parser.add_argument("--partial", action="store_true",
                        help="leave the ports next to an untimed unit without a budget")
    parser.add_argument("--modules", action="append", default=[],
                        help="sta_modules.rpt of a unit run, for the modules laid out alone")
    parser.add_argument("--keep-units", action="store_true",
                        help="keep the unit rows of the present table and renew the module rows")
    parser.add_argument("reports", nargs="*", help="sta_ports.rpt of each unit run")
    args = parser.parse_args()

    if args.keep_units:
        period, header, launch_line, unit_lines = kept_table(Path(args.output))
    else:
        if not args.top or not args.reports:
            fail("the unit rows need --top and the port timing of the units")
        period, header, launch_line, unit_lines = unit_table(args)
    module_runs, stale_runs, module_lines = module_table(args, period, launch_line, unit_lines)

    # Write the table
    lines = [
        "# Generated by syn/budget.py (make budget); do not edit by hand.",
        *header,
        f"# Modules timed inside: {' '.join(module_runs) if module_runs else 'none'}.",
        *([f"# Modules timed against older rows, so they keep the half-cycle split: "
           f"{' '.join(stale_runs)}."] if stale_runs else []),
        "# Input rows give set_input_delay and output rows set_output_delay, in ps.",
        "# The launch row gives the fastest register launch, for ports without a row.",
        launch_line,
        "# design slot port direction max_WC min_WC max_BC min_BC",
        *unit_lines,
        *(["# Modules laid out alone, from the boundary timing of their unit"] + module_lines
          if module_lines else []),
    ]
    # Replace the table in one step, because layout runs may be reading it
    part = Path(f"{args.output}.part")
    part.write_text("\n".join(lines) + "\n")
    part.replace(args.output)
    print(f"budget: wrote {len(unit_lines)} unit port rows and {len(module_lines)} module port "
          f"rows to {args.output}")


if __name__ == "__main__":
    main()
