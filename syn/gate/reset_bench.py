#!/usr/bin/env python3
"""Gate-level reset bench writer"""

import argparse
import re
import sys
from dataclasses import dataclass
from pathlib import Path

CLOCK_NAMES = re.compile(r"^(clk|pclk|.*_clk)$")
RESET_NAMES = re.compile(r"^(rst_n|presetn|.*_rst_n|.*_resetn)$")
NETLIST_PORT = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?(\\?\S+?)\s*;")
HEADER_PORT = re.compile(r"^\s*(?:input|output)\s+(.*?)\s*([A-Za-z_]\w*)\s*,?\s*(?://.*)?$")
NAMED_TYPE = re.compile(r"([A-Za-z_]\w*(?:::[A-Za-z_]\w*)?)\s*(\[[^\]]+\]\s*)*")
HALF_PERIOD_NS = 0.938
RESET_CYCLES = 8
IDLE_CYCLES = 32
SHOWN_BITS = 32


class BenchError(Exception):
    pass


@dataclass
class DataEntry:
    path: str
    port: str
    mask: str
    condition: str
    qualifier: str
    elements: int = 0
    element_width: int = 0


def netlist_ports(netlist, top):
    """Return the ports of the top module as (direction, name, width), in order"""
    ports = []
    inside = False
    with open(netlist) as text:
        for line in text:
            if not inside:
                inside = re.match(rf"^\s*module\s+{re.escape(top)}\s*\(", line) is not None
                continue
            if re.match(r"^\s*endmodule\b", line):
                break
            match = NETLIST_PORT.match(line)
            if match:
                direction, msb, lsb, name = match.groups()
                width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
                ports.append((direction, name.lstrip("\\"), width))
    if not inside:
        raise BenchError(f"{netlist} has no module {top}")
    return ports


def header_types(rtl_file, top):
    """Return the declared type of each port in the header of the RTL module"""
    types = {}
    inside = False
    with open(rtl_file) as text:
        for line in text:
            if not inside:
                inside = re.match(rf"^\s*module\s+{re.escape(top)}\b", line) is not None
                continue
            match = HEADER_PORT.match(line)
            if match:
                types[match.group(2)] = match.group(1)
            if re.match(r"^\s*\);", line):
                break
    return types


def read_table(table, block):
    """Return the entries of one block as (output, qualifier)"""
    entries = []
    with open(table) as text:
        for number, line in enumerate(text, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 3)
            if len(fields) < 4:
                raise BenchError(f"{table}:{number}: an entry needs a block, an output, "
                                 "a qualifier and a reason")
            if fields[0] == block:
                entries.append((fields[1], fields[2]))
    return entries


def defining_package(files, type_name):
    """Return the package file that declares a type, by its name or pkg::name"""
    package, _, name = type_name.rpartition("::")
    declaration = re.compile(rf"(\}}|\btypedef\b[^;{{}}]*)\s{re.escape(name)}\s*;")
    for path in files:
        text = Path(path).read_text()
        if package and not re.search(rf"^\s*package\s+{package}\s*;", text, re.MULTILINE):
            continue
        if declaration.search(text):
            return path
    raise BenchError(f"no package among {' '.join(files)} declares {type_name}")


def package_name(path):
    return Path(path).stem


def vector(width):
    return f"[{width - 1}:0] " if width > 1 else ""


class Bench:
    def __init__(self, args):
        self.top = args.top
        self.netlist = args.netlist
        self.package_files = args.package
        self.used_packages = []
        self.ports = netlist_ports(args.netlist, args.top)
        self.inputs = [(name, width) for direction, name, width in self.ports if direction == "input"]
        self.outputs = {name: width for direction, name, width in self.ports if direction == "output"}
        inouts = [name for direction, name, _ in self.ports if direction == "inout"]
        if inouts:
            raise BenchError(f"{args.top} has inout ports, which the bench cannot drive: {inouts}")
        if not self.outputs:
            raise BenchError(f"{args.top} has no outputs in {args.netlist}")
        self.clocks = [name for name, width in self.inputs if width == 1 and CLOCK_NAMES.match(name)]
        self.resets = [name for name, width in self.inputs if width == 1 and RESET_NAMES.match(name)]

        # Refuse a block whose clock or reset the names do not show. An active-low
        # input held at 0 would keep the block in reset, and the check would pass.
        if not self.clocks or not self.resets:
            raise BenchError(f"{args.top} needs a clock (clk, pclk or *_clk) and an active-low "
                             f"reset (rst_n, presetn, *_rst_n or *_resetn), found {self.clocks} "
                             f"and {self.resets}")
        active_low = [name for name, _ in self.inputs if name.endswith("_n") and name not in self.resets]
        if active_low:
            raise BenchError(f"{args.top} has active-low inputs that 0 would assert: {active_low}")
        self.types = header_types(args.rtl, args.top)
        table = read_table(args.table, args.top)
        self.data_paths = [path.removesuffix("[*]") for path, _ in table]
        self.functions = []
        self.element_checks = []
        self.entries = [self.resolve(path, qualifier) for path, qualifier in table]

    def split(self, path):
        """Split an output path into its port and its field, checking the port"""
        port, _, field = path.partition(".")
        if port not in self.outputs:
            raise BenchError(f"{path} does not name an output of {self.top} in {self.netlist}")
        return port, field

    def struct_type(self, port):
        """Return the struct type of a port, or of each element of a packed array port"""
        declared = self.types.get(port)
        match = NAMED_TYPE.fullmatch(declared or "")
        if match is None or match.group(1) == "logic":
            raise BenchError(f"{port} needs a struct type of its own in the RTL header for a "
                             f"field to be selected, and it is declared {declared!r}")
        return match.group(1)

    def mask(self, path):
        """Return an expression for the bits of an output path, in every element of an array"""
        port, field = self.split(path)
        width = self.outputs[port]
        if not field:
            return f"{{{width}{{1'b1}}}}"
        name = f"mask_{len(self.functions)}"
        declared = self.struct_type(port)
        package = defining_package(self.package_files, declared)
        if package not in self.used_packages:
            self.used_packages.append(package)
        self.functions.append("\n".join([
            f"  function automatic logic {vector(width)}{name}();",
            f"    {declared} element;",
            f"    logic {vector(width)}mask;",
            "    element = '0;",
            f"    element.{field} = '1;",
            "    mask = '0;",
            f"    for (int index = 0; index < {width} / $bits({declared}); index++) begin",
            f"      mask[index*$bits({declared})+:$bits({declared})] = element;",
            "    end",
            "    return mask;",
            "  endfunction",
            ""]))
        self.element_checks.append((port, declared))
        return f"{name}()"

    def resolve(self, path, qualifier):
        """Turn one table entry into a data mask and the condition that qualifies it.

        A qualifier inside the listed output itself (a valid field of a struct)
        is taken out of the data bits, so it stays control. An output written
        name[*] is split into as many elements as its qualifier valid[*] has bits,
        and each element is checked while its own bit is set.
        """
        if path.endswith("[*]"):
            return self.resolve_elements(path[:-3], qualifier)
        port, _ = self.split(path)
        mask = self.mask(path)
        terms = []
        if qualifier != "-":
            for term in qualifier.split("&"):
                term_port, _ = self.split(term)
                inside = term.startswith(path + ".")
                others = [data for data in self.data_paths if data != path]
                if term == path or any(term == data or term.startswith(data + ".") for data in others):
                    raise BenchError(f"{term} qualifies {path} but is listed as data itself")
                term_mask = self.mask(term)
                if inside:
                    mask = f"({mask} & ~{term_mask})"
                terms.append(f"({term_port} & {term_mask}) !== '0")
        return DataEntry(path, port, mask, " && ".join(terms), qualifier)

    def resolve_elements(self, path, qualifier):
        if not qualifier.endswith("[*]") or "&" in qualifier or "." in qualifier:
            raise BenchError(f"{path}[*] needs one valid[*] output as its qualifier, not {qualifier}")
        valid = qualifier[:-3]
        port, _ = self.split(path)
        self.split(valid)
        if valid in self.data_paths:
            raise BenchError(f"{valid} qualifies {path} but is listed as data itself")
        elements = self.outputs[valid]
        if self.outputs[port] % elements:
            raise BenchError(f"{port} has {self.outputs[port]} bits, not a multiple of the "
                             f"{elements} bits of {valid}")
        return DataEntry(path, port, self.mask(path), valid, qualifier, elements,
                         self.outputs[port] // elements)

    def packages(self):
        """Return the package files the bench imports, the common one first"""
        if not self.used_packages:
            return []
        needed = {self.package_files[0], *self.used_packages}
        return [package for package in self.package_files if package in needed]

    def checks(self):
        """Return each check as (name, condition, value, width)"""
        checks = []
        for name, width in self.outputs.items():
            data = [entry.mask for entry in self.entries if entry.port == name]
            value = f"({name} & ~({' | '.join(data)}))" if data else name
            checks.append((name, "", value, width))
        for entry in self.entries:
            data = f"({entry.port} & {entry.mask})"
            if entry.elements:
                size = entry.element_width
                for element in range(entry.elements):
                    valid = f"{entry.condition}[{element}]" if entry.elements > 1 else entry.condition
                    checks.append((f"{entry.path} element {element} while {valid}", f"{valid} !== 1'b0",
                                   f"(({data} >> {element * size}) & {{{size}{{1'b1}}}})", size))
            elif entry.condition:
                checks.append((f"{entry.path} while {entry.qualifier}", entry.condition, data,
                               self.outputs[entry.port]))
        return checks

    def text(self):
        checks = self.checks()
        lines = [f"// Reset check of {self.top}, written by syn/gate/reset_bench.py from the netlist",
                 "",
                 "`timescale 1ns / 10ps",
                 "",
                 "module gate_reset_tb;"]
        lines += [f"  import {package_name(package)}::*;" for package in self.packages()]
        lines += ["",
                  f"  localparam int ResetCycles = {RESET_CYCLES};",
                  f"  localparam int IdleCycles = {IDLE_CYCLES};",
                  f"  localparam int Checks = {len(checks)};",
                  "",
                  "  int errors = 0;",
                  "  int type_errors = 0;",
                  "  int checks_done = 0;",
                  "  int unknown_count[Checks];",
                  "  string first_unknown[Checks];",
                  "  string check_name[Checks];",
                  "",
                  "  // Inputs"]
        for name, width in self.inputs:
            lines.append(f"  logic {vector(width)}{name} = '0;")
        lines.append("")
        lines += [f"  always #{HALF_PERIOD_NS} {name} = ~{name};" for name in self.clocks]
        lines += ["", "  // Outputs"]
        lines += [f"  wire {vector(width)}{name};" for name, width in self.outputs.items()]
        lines += ["", f"  {self.top} u_dut ("]
        lines.append(",\n".join(f"      .{name}({name})" for _, name, _ in self.ports))
        lines += ["  );", ""]
        lines += self.functions

        # Note the first failure of each check
        widest = max(self.outputs.values())
        lines += [
            "  // Icarus misjudges $isunknown on a masked expression, for example x & 0 of",
            "  // under 64 bits, so every value is tested as a function argument.",
            f"  function automatic logic is_unknown(logic [{widest - 1}:0] value);",
            "    return $isunknown(value);",
            "  endfunction",
            "",
            "  // Note one unknown output",
            f"  task automatic note_unknown(int index, logic [{widest - 1}:0] value, int width, string when);",
            "    string seen;",
            "    int count;",
            "    count = 0;",
            "    for (int bit_index = 0; bit_index < width; bit_index++) begin",
            "      count += $isunknown(value[bit_index]);",
            "    end",
            "    seen = $sformatf(\"%0d of %0d bits unknown\", count, width);",
            f"    if (width <= {SHOWN_BITS}) begin",
            "      seen = {seen, \" (\"};",
            "      for (int bit_index = width - 1; bit_index >= 0; bit_index--) begin",
            "        seen = {seen, $sformatf(\"%b\", value[bit_index])};",
            "      end",
            "      seen = {seen, \")\"};",
            "    end",
            "    if (unknown_count[index] == 0) begin",
            "      first_unknown[index] = $sformatf(\"%s, %s\", when, seen);",
            "      $display(\"gate-reset: %s unknown %s, %s\", check_name[index], when, seen);",
            "    end",
            "    unknown_count[index]++;",
            "    errors++;",
            "  endtask",
            ""]

        # Check control bits always and data bits while qualified
        lines += ["  // Check every output",
                  "  task automatic check_outputs(string when);",
                  "    checks_done++;"]
        for index, (_, condition, value, width) in enumerate(checks):
            guard = f"{condition} && " if condition else ""
            lines.append(f"    if ({guard}is_unknown({value})) note_unknown({index}, {value}, {width}, when);")
        lines += ["  endtask", ""]

        # Hold reset, release it and idle
        described = [f"{entry.path} known while {entry.qualifier}" if entry.condition
                     else f"{entry.path} never checked" for entry in self.entries]
        lines += ["  initial begin",
                  "    $timeformat(-9, 2, \" ns\", 0);"]
        lines += [f"    check_name[{index}] = \"{name}\";" for index, (name, _, _, _) in enumerate(checks)]
        lines += [
            f"    $display(\"gate-reset: {self.top} from unknown state, {len(self.inputs)} inputs, "
            f"{len(self.outputs)} outputs\");",
            f"    $display(\"gate-reset: clocks {' '.join(self.clocks) or 'none'}, resets "
            f"{' '.join(self.resets) or 'none'} low for %0d cycles, every other input 0\", ResetCycles);"]
        lines += [f"    $display(\"gate-reset: data {text}\");" for text in described]

        # Refuse a struct type that does not tile its port
        for port, declared in dict.fromkeys(self.element_checks):
            lines += [f"    if ({self.outputs[port]} % $bits({declared}) != 0) begin",
                      f"      $display(\"gate-reset: {port} is not made of {declared}\");",
                      "      type_errors++;",
                      "    end"]
        lines += [
            "",
            "    // Hold reset from time zero",
            f"    repeat (ResetCycles) #{2 * HALF_PERIOD_NS};",
            "",
            "    // Check the outputs in reset, then release it away from the clock edge",
            f"    #{HALF_PERIOD_NS / 2};",
            "    check_outputs(\"in reset\");"]
        lines += [f"    {name} = 1'b1;" for name in self.resets]
        lines += [
            "    $display(\"gate-reset: reset released at %0t\", $realtime);",
            "",
            "    // Check the idle outputs after each edge",
            "    for (int cycle = 0; cycle < IdleCycles; cycle++) begin",
            f"      #{2 * HALF_PERIOD_NS};",
            "      check_outputs($sformatf(\"in cycle %0d after reset\", cycle));",
            "    end",
            "",
            "    // Sum up each output that was unknown",
            "    for (int index = 0; index < Checks; index++) begin",
            "      if (unknown_count[index] != 0) begin",
            "        $display(\"gate-reset: %s unknown in %0d of %0d checks, first %s\", check_name[index],",
            "                 unknown_count[index], checks_done, first_unknown[index]);",
            "      end",
            "    end",
            "    if (errors == 0 && type_errors == 0 && checks_done == IdleCycles + 1) begin",
            f"      $display(\"PASS gate_reset_tb: every control output of {self.top} known in reset and "
            "for %0d cycles after it\", IdleCycles);",
            "    end else begin",
            f"      $display(\"FAIL gate_reset_tb: {self.top} has %0d unknown outputs in %0d checks\", "
            "errors, checks_done);",
            "    end",
            "    $finish;",
            "  end",
            "",
            "endmodule",
            ""]
        return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--rtl", required=True, help="RTL file whose header declares the ports")
    parser.add_argument("--table", required=True)
    parser.add_argument("--package", action="append", default=[],
                        help="package file that may declare a port type, the common one first")
    parser.add_argument("--output", required=True)
    parser.add_argument("--package-list", required=True, help="file list of the packages used")
    args = parser.parse_args()
    try:
        bench = Bench(args)
        Path(args.output).write_text(bench.text())
        Path(args.package_list).write_text("".join(f"{package}\n" for package in bench.packages()))
    except (BenchError, OSError) as error:
        print(f"reset_bench: FAIL {error}", file=sys.stderr)
        sys.exit(1)
    print(f"reset_bench: wrote {args.output} for {args.top}, {len(bench.inputs)} inputs, "
          f"{len(bench.outputs)} outputs, {len(bench.entries)} data entries")


if __name__ == "__main__":
    main()
