#!/usr/bin/env python3
# Switch testbench sources with synthesized units

import argparse
import os
import re
import sys

NAME = r"(?:\\\S+|[A-Za-z_][\w$]*)"
MODULE = re.compile(rf"^module\s+({NAME})", re.MULTILINE)
INSTANCE = re.compile(rf"^(\s+)({NAME})(\s+)({NAME})(\s*\()", re.MULTILINE)
KEYWORDS = {"module", "input", "output", "inout", "wire", "assign", "reg"}
MACROS = re.compile(r"\bfake(?:ram|regfile)\w*")


def progress(message):
    print(f"gate-top: {message}", flush=True)


def fail(message):
    sys.exit(f"gate-top: {message}")


def read_list(path):
    with open(path) as source:
        return [line.strip() for line in source if line.strip() and not line.startswith("//")]


def renamed(name, prefix):
    if name.startswith("\\"):
        return "\\" + prefix + name[1:]
    return prefix + name


class Unit:
    def __init__(self, entry, build):
        self.name, _, slot = entry.partition(":")
        self.slot = int(slot) if slot else None
        work = self.name if not self.slot else f"{self.name}_slot{self.slot}"
        self.netlist = os.path.join(build, "syn", work, "results", "asap7", self.name, "base", "1_2_yosys.v")
        self.folder = "rtl/" + self.name.removeprefix("pza_") + "/"
        self.gate_name = f"{work}_gate"
        self.prefix = f"gate_{work}_"

    def owns(self, path):
        if os.path.isdir(self.folder):
            return path.startswith(self.folder) and not path.endswith("_pkg.sv")
        return path in (f"rtl/{self.name}.sv", f"rtl/{self.name}_checker.sv")


def cell_names(paths):
    names = set()
    for path in paths:
        with open(path) as source:
            names |= set(MODULE.findall(source.read()))
    return names


def copy_netlist(unit, output, fault, cells_known):
    """Write the netlist with its own module names, and with one cell swapped if asked."""
    if not os.path.isfile(unit.netlist):
        fail(f"{unit.netlist} is missing")
    with open(unit.netlist) as source:
        text = source.read()

    # Rename every module, so that netlists of two slots can sit side by side
    modules = MODULE.findall(text)
    if unit.name not in modules:
        fail(f"{unit.netlist} has no module {unit.name}")
    names = {module: renamed(module, unit.prefix) for module in modules}
    names[unit.name] = unit.gate_name
    text = MODULE.sub(lambda match: "module " + names[match.group(1)], text)

    # Point the instances at the renamed modules and count the cells
    cells = 0
    unknown = set()

    def instance(match):
        nonlocal cells
        indent, module, space, name, bracket = match.groups()
        if module in names:
            module = names[module]
        elif module not in KEYWORDS:
            cells += 1
            if module not in cells_known and not MACROS.fullmatch(module):
                unknown.add(module)
        return indent + module + space + name + bracket

    text = INSTANCE.sub(instance, text)
    if unknown:
        fail(f"{unit.netlist} uses cells without a model: {' '.join(sorted(unknown))}")

    # Swap the cell of one instance in the top module
    if fault:
        fault_instance, _, fault_cell = fault.partition("=")
        if not fault_cell:
            fail("the fault is given as INSTANCE=CELL")
        top = re.search(rf"^module {re.escape(unit.gate_name)}\s*\(", text, re.MULTILINE)
        end = text.index("endmodule", top.start())
        swapped = []

        def swap(match):
            indent, module, space, name, bracket = match.groups()
            if name.rstrip() != fault_instance or module in KEYWORDS:
                return match.group(0)
            swapped.append(module)
            return indent + fault_cell + space + name + bracket

        text = text[: top.start()] + INSTANCE.sub(swap, text[top.start() : end]) + text[end:]
        if len(swapped) != 1:
            fail(f"{len(swapped)} instances named {fault_instance} in {unit.name}, expected 1")
        progress(f"fault in the copy, {fault_instance} of {unit.name} is {fault_cell} instead of {swapped[0]}")

    path = os.path.join(output, unit.gate_name + ".v")
    with open(path, "w") as copy:
        copy.write(text)
    progress(f"{unit.netlist} has {cells} cells in {len(modules)} modules, copied to {path}")
    ports = re.search(rf"^module {re.escape(unit.gate_name)}\s*\(([^)]*)\)", text, re.MULTILINE)
    return path, [port.strip() for port in ports.group(1).split(",")], bool(MACROS.search(text))


def rtl_header(path, module):
    with open(path) as source:
        text = source.read()
    header = re.search(rf"^module {module}\b.*?^\);\n", text, re.MULTILINE | re.DOTALL)
    if not header:
        fail(f"{path} has no header of module {module}")
    return text, header.group(0)


def write_wrapper(units, output):
    """Write the module that stands in for a unit, with the netlist at the given slots."""
    name = units[0].name
    source = units[0].folder + name + ".sv"
    text, header = rtl_header(source, name)
    ports = re.findall(r"^\s*(?:input|output|inout)\b[^;,]*?(\w+)\s*,?\s*$", header, re.MULTILINE)
    for unit in units:
        different = sorted(set(ports) ^ set(unit.ports))
        if different:
            fail(f"the ports of {name} and of {unit.netlist} differ in {' '.join(different)}")
    slotted = re.search(r"^\s*parameter\b.*\bSLOT\b", header, re.MULTILINE) is not None
    if slotted != (units[0].slot is not None):
        fail(f"{name} must be given {'as ' + name + ':<slot>' if slotted else 'without a slot'}")

    def connections(indent):
        return ",\n".join(f"{indent}.{port}({port})" for port in ports)

    lines = [f"// {name} from synthesized netlists, generated by dv/gate/gate_top.py", "", header]

    # Take the netlist of the whole unit
    if units[0].slot is None:
        lines += [f"  {units[0].gate_name} u_gate (", connections("      "), "  );", "", "endmodule"]
        copy = None
    else:
        # Keep the RTL under another name for the other slots
        copy = os.path.join(output, name + "_rtl.sv")
        with open(copy, "w") as target:
            target.write(re.sub(rf"^module {name}\b", f"module {name}_rtl", text, count=1, flags=re.MULTILINE))
        parameters = re.findall(r"^\s*parameter\s+.*?(\w+)\s*=", header, re.MULTILINE)
        for index, unit in enumerate(units):
            keyword = "if" if index == 0 else "end else if"
            lines += [f"  {keyword} (SLOT == {unit.slot}) begin : g_slot{unit.slot}"]
            lines += [f"    {unit.gate_name} u_gate (", connections("        "), "    );"]
        lines += ["  end else begin : g_rtl", f"    {name}_rtl #("]
        lines += [",\n".join(f"        .{parameter}({parameter})" for parameter in parameters)]
        lines += ["    ) u_rtl (", connections("        "), "    );", "  end", "", "endmodule"]

    wrapper = os.path.join(output, name + ".sv")
    with open(wrapper, "w") as target:
        target.write("\n".join(lines) + "\n")
    if copy:
        slots = " ".join(str(unit.slot) for unit in units)
        progress(f"{wrapper} takes the netlist at slot {slots} and {name}_rtl at the other slots")
    else:
        progress(f"{wrapper} takes the netlist")
    return source, copy, wrapper


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True, help="build folder that holds syn/")
    parser.add_argument("--output", required=True, help="folder of the copies and the file list")
    parser.add_argument("--cells", nargs="+", required=True, help="ASAP7 cell models")
    parser.add_argument("--fault", metavar="INSTANCE=CELL", help="cell swap in the first unit")
    parser.add_argument("--units", nargs="+", required=True, help="unit, or unit:slot for a slot-parameterized unit")
    args = parser.parse_args()
    os.makedirs(args.output, exist_ok=True)

    # Copy every netlist
    units = [Unit(entry, args.build) for entry in args.units]
    macros = False
    known = cell_names(args.cells)
    for index, unit in enumerate(units):
        fault = args.fault if index == 0 else None
        unit.path, unit.ports, uses_macros = copy_netlist(unit, args.output, fault, known)
        macros |= uses_macros

    # Stand in for every unit
    whole = [unit for unit in units if unit.slot is None]
    replaced = {}
    wrappers = []
    for name in sorted({unit.name for unit in units}):
        source, copy, wrapper = write_wrapper([unit for unit in units if unit.name == name], args.output)
        if copy:
            replaced[source] = copy
        wrappers.append(wrapper)

    # Expand the testbench list
    sources = []
    skipped = []
    for line in read_list("dv/pza_tb.f"):
        expanded = read_list(line[3:]) if line.startswith("-f ") else [line]
        for path in expanded:
            if any(unit.owns(path) for unit in whole):
                skipped.append(path)
                continue
            if path in replaced:
                sources.append(replaced[path])
                continue
            sources.append(path)

    # Move the binds of the unit's own top to the RTL copy
    for index, path in enumerate(sources):
        for name in {unit.name for unit in units if unit.slot is not None}:
            if not path.endswith("_checker.sv"):
                continue
            with open(path) as source:
                text = source.read()
            if not re.search(rf"^bind {name}\b", text, re.MULTILINE):
                continue
            copy = os.path.join(args.output, os.path.basename(path))
            with open(copy, "w") as target:
                target.write(re.sub(rf"^bind {name}\b", f"bind {name}_rtl", text, flags=re.MULTILINE))
            sources[index] = copy

    checkers = [path for path in skipped if path.endswith("_checker.sv")]
    progress(f"{len(skipped) - len(checkers)} RTL files left out, and the checkers {' '.join(checkers) or 'none'}")

    # Write the file list
    models = ["-f rtl/lib/asap7/models.f"] if macros else []
    lines = args.cells + models + sources + wrappers + [unit.path for unit in units]
    path = os.path.join(args.output, "pza_tb.f")
    with open(path, "w") as target:
        target.write("\n".join(lines) + "\n")
    progress(f"file list {path}")


if __name__ == "__main__":
    main()
