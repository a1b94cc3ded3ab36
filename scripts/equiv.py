#!/usr/bin/env python3
"""Prove a mutant row equivalent to the original module from reset"""

import argparse
import json
import os
import subprocess
import sys

from mutants import apply_row, read_table

HARNESS = """\
module equiv_top (
{ports}
);
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;

{wires}

  equiv_gold u_gold (
{gold}
  );

  equiv_gate u_gate (
{gate}
  );

  always @* begin
    if (started) begin
{asserts}
    end
  end
endmodule
"""

SBY = """\
[options]
mode prove

[engines]
{engine}

[script]
{gold}
{gate}
read_verilog -formal harness.v
prep -top equiv_top
flatten
async2sync
setundef -undriven -anyseq
setundef -zero -init

[files]
harness.v
"""


def read_design(sources, top, name, parameters):
    lines = [f"read_slang {' '.join(sources)} --top {top} "
             + " ".join(f"-G {parameter}" for parameter in parameters),
             f"prep -top {top}", "flatten", f"rename {top} {name}", f"design -stash {name}"]
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("id")
    parser.add_argument("top")
    parser.add_argument("sources", nargs="+")
    parser.add_argument("--table", default="dv/mutants.tsv")
    parser.add_argument("--parameter", action="append", default=[])
    parser.add_argument("--invert", action="append", default=[],
                        help="a one-bit port whose encoding the mutant inverts")
    parser.add_argument("--engine", default="abc pdr")
    parser.add_argument("--timeout", type=int, default=1800)
    arguments = parser.parse_args()

    build = os.environ.get("BUILD", "build")
    folder = os.path.abspath(os.path.join(build, "equiv", arguments.id))
    os.makedirs(folder, exist_ok=True)
    row = next((row for row in read_table(arguments.table) if row["id"] == arguments.id), None)
    if row is None:
        sys.exit(f"equiv: row {arguments.id} is missing from {arguments.table}")
    if row["file"] not in arguments.sources:
        sys.exit(f"equiv: row {arguments.id} changes {row['file']}, which is not among the sources")
    print(f"equiv: row {row['id']}, {row['old']} -> {row['new']} in {row['file']}, top {arguments.top}")

    # Write the mutated copy of the row's file
    mutated = os.path.join(folder, os.path.basename(row["file"]))
    if not apply_row(row, row["file"], mutated):
        sys.exit(f"equiv: row {arguments.id} no longer applies")
    gold_sources = [os.path.abspath(source) for source in arguments.sources]
    gate_sources = [mutated if source == row["file"] else os.path.abspath(source)
                    for source in arguments.sources]

    # Read the ports of the original
    ports_json = os.path.join(folder, "ports.json")
    subprocess.run(["yosys", "-q", "-l", os.path.join(folder, "ports.log"), "-p",
                    "; ".join(read_design(gold_sources, arguments.top, "equiv_gold",
                                          arguments.parameter)[:2]
                              + [f"write_json {ports_json}"])], check=True)
    ports = json.load(open(ports_json))["modules"][arguments.top]["ports"]
    inputs = {name: len(port["bits"]) for name, port in ports.items() if port["direction"] == "input"}
    outputs = {name: len(port["bits"]) for name, port in ports.items()
               if port["direction"] == "output"}
    for name in arguments.invert:
        if ports.get(name, {}).get("bits") is None or len(ports[name]["bits"]) != 1:
            sys.exit(f"equiv: {name} is not a one-bit port of {arguments.top}")
    if "clk" not in inputs or "rst_n" not in inputs:
        sys.exit(f"equiv: {arguments.top} has no clk and rst_n")

    # Hold both copies in reset in the first cycle, then compare every output.
    # Registers without a reset start at zero in both copies, because two copies
    # that power up with different contents differ without any mutant.
    def vector(width):
        return f"[{width - 1}:0] " if width > 1 else ""

    port_lines = [f"  input {vector(width)}{name}" for name, width in inputs.items()]
    wire_lines = ["  wire rst_n_run = rst_n & started;"]
    gold_lines = []
    gate_lines = []
    assert_lines = []
    for name, width in inputs.items():
        source = "rst_n_run" if name == "rst_n" else name
        gold_lines.append(f"    .{name}({source})")
        gate_lines.append(f"    .{name}({'~' if name in arguments.invert else ''}{source})")
    for name, width in outputs.items():
        wire_lines.append(f"  wire {vector(width)}gold_{name};")
        wire_lines.append(f"  wire {vector(width)}gate_{name};")
        gold_lines.append(f"    .{name}(gold_{name})")
        gate_lines.append(f"    .{name}(gate_{name})")
        flip = "~" if name in arguments.invert else ""
        assert_lines.append(f"      assert (gold_{name} == {flip}gate_{name});")
    open(os.path.join(folder, "harness.v"), "w").write(HARNESS.format(
        ports=",\n".join(port_lines), wires="\n".join(wire_lines),
        gold=",\n".join(gold_lines), gate=",\n".join(gate_lines),
        asserts="\n".join(assert_lines)))

    # Prove it with unbounded induction; anything but PASS fails
    script = (read_design(gold_sources, arguments.top, "equiv_gold", arguments.parameter)
              + read_design(gate_sources, arguments.top, "equiv_gate", arguments.parameter)
              + ["design -reset", "design -copy-from equiv_gold -as equiv_gold equiv_gold",
                 "design -copy-from equiv_gate -as equiv_gate equiv_gate"])
    open(os.path.join(folder, "equiv.sby"), "w").write(SBY.format(
        engine=arguments.engine, gold="\n".join(script[:5]), gate="\n".join(script[5:])))
    print(f"equiv: proving with {arguments.engine} in {folder}, {len(outputs)} outputs compared")
    try:
        subprocess.run(["sby", "-f", "equiv.sby"], cwd=folder, timeout=arguments.timeout,
                       stdout=open(os.path.join(folder, "sby.log"), "w"), stderr=subprocess.STDOUT)
    except subprocess.TimeoutExpired:
        print(f"equiv: FAIL row {arguments.id}, no result within {arguments.timeout} s")
        sys.exit(1)
    status_file = os.path.join(folder, "equiv", "status")
    status = open(status_file).read().split()[0] if os.path.exists(status_file) else "ERROR"
    if status != "PASS":
        print(f"equiv: FAIL row {arguments.id}, the proof ended {status}, log in {folder}/sby.log")
        sys.exit(1)
    inverted = f", with {' and '.join(arguments.invert)} inverted" if arguments.invert else ""
    print(f"equiv: PASS row {arguments.id} is equivalent to {arguments.top} from reset{inverted}")


if __name__ == "__main__":
    main()
