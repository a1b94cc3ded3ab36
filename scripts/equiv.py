#!/usr/bin/env python3
"""Prove mutant rows equivalent to the original module from reset"""

import argparse
import fnmatch
import itertools
import json
import os
import re
import shlex
import signal
import subprocess
import sys
import time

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

  // Check the matched flops and invariants in the reset cycle too, so that an induction
  // starting there cannot give the copies different unreset flops
  always @* begin
    if (started) begin
{asserts}
    end
{state_asserts}
  end
endmodule
"""

SBY = """\
[options]
mode prove
depth {depth}

[engines]
{engine}

[script]
{gold}
{gate}
read_verilog -formal -sv harness.sv
prep -top equiv_top
flatten
async2sync
setundef -undriven -anyseq
setundef -zero -init
simplemap t:$*ff*
opt -full

[files]
harness.sv
"""


def escaped(name):
    return name if re.fullmatch(r"[A-Za-z_]\w*", name) else f"\\{name} "


def plain(name):
    return re.sub(r"\W+", "_", name).strip("_")


def read_design(sources, top, name, arguments, exposed=True):
    """Yosys commands that read one copy, flatten it and stash it under name"""
    hierarchy = " --keep-hierarchy" if arguments.cut else ""
    lines = [f"read_slang {' '.join(sources)} --top {top}{hierarchy} "
             + " ".join(f"-G {parameter}" for parameter in arguments.parameter)]

    # Empty the cut modules before prep, which would spend minutes on their logic
    if arguments.cut:
        lines.append("blackbox " + " ".join(f"{module}*" for module in arguments.cut))
    lines.append(f"prep -top {top}")

    # Turn each cut instance into ports, so both copies share what it returns
    if arguments.cut and exposed:
        lines.append("flatten")
        lines += [f"expose -evert -sep __ {top}/t:{module}*" for module in arguments.cut]
        lines.append(f"hierarchy -top {top}")
    lines.append("flatten")

    # Let an undefined value take any value in each copy apart, for a mutant that
    # reads outside an array. Elsewhere both copies read undefined values as zero.
    if arguments.undefined_free:
        lines.append("setundef -anyseq")

    # Map memories to flops, so that both copies start from the same contents
    lines += ["memory_map", "opt_clean"]

    # Bits of a flop word that no flop drives read as zero in both copies
    if arguments.same_state and exposed:
        lines += ["setundef -undriven -zero", f"expose -dff {top}"]
    lines += [f"rename {top} {name}", f"design -stash {name}"]
    return lines


def read_ports(folder, sources, arguments, stem, exposed=True):
    """Ports of one copy as read by read_design, before or after the cuts and exposed flops"""
    json_file = os.path.join(folder, f"{stem}.json")
    script = read_design(sources, arguments.top, "equiv_ports", arguments, exposed)[:-2]
    result = subprocess.run(["yosys", "-q", "-l", os.path.join(folder, f"{stem}.log"), "-p",
                             "; ".join(script + [f"write_json {json_file}"])])
    if result.returncode != 0:
        print(f"equiv: FAIL yosys cannot read {arguments.top}, log in {folder}/{stem}.log")
        return None
    ports = json.load(open(json_file))["modules"][arguments.top]["ports"]
    return {name: (port["direction"], len(port["bits"])) for name, port in ports.items()}


def parse(argv):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("id")
    parser.add_argument("top")
    parser.add_argument("sources", nargs="+")
    parser.add_argument("--table", default="dv/mutants.tsv")
    parser.add_argument("--parameter", action="append", default=[])
    parser.add_argument("--invert", action="append", default=[],
                        help="a one-bit port whose encoding the mutant inverts")
    parser.add_argument("--cut", action="append", default=[],
                        help="a submodule whose instances the copies share")
    parser.add_argument("--same-state", action="store_true",
                        help="also require every flop to match between the copies")
    parser.add_argument("--differ", action="append", default=[],
                        help="a flop that may differ, which an invariant must cover")
    parser.add_argument("--invariant", action="append", default=[],
                        help="an expression over gold_ and gate_ signals that must hold")
    parser.add_argument("--undefined-free", action="store_true",
                        help="give each undefined value its own free value in each copy")
    parser.add_argument("--invariant-for", nargs=2, action="append", default=[],
                        metavar=("RANGES", "EXPRESSION"),
                        help="an invariant for every combination of ranges such as "
                        "'source=0:9,entry=0:4', each named $source and $entry")
    parser.add_argument("--engine", default="abc pdr")
    parser.add_argument("--depth", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=600)
    return parser.parse_args(argv)


def prove(arguments):
    build = os.environ.get("BUILD", "build")
    name = arguments.id + "".join(f"_{plain(parameter)}" for parameter in arguments.parameter)
    folder = os.path.abspath(os.path.join(build, "equiv", name))
    os.makedirs(folder, exist_ok=True)
    row = next((row for row in read_table(arguments.table) if row["id"] == arguments.id), None)
    if row is None:
        print(f"equiv: FAIL row {arguments.id} is missing from {arguments.table}")
        return False
    if row["file"] not in arguments.sources:
        print(f"equiv: FAIL row {arguments.id} changes {row['file']}, not among the sources")
        return False
    print(f"equiv: row {row['id']}, {row['old']} -> {row['new']} in {row['file']}, "
          f"top {arguments.top}")

    # Write the mutated copy of the row's file
    mutated = os.path.join(folder, os.path.basename(row["file"]))
    if not apply_row(row, row["file"], mutated):
        print(f"equiv: FAIL row {arguments.id} no longer applies")
        return False
    gold_sources = [os.path.abspath(source) for source in arguments.sources]
    gate_sources = [mutated if source == row["file"] else os.path.abspath(source)
                    for source in arguments.sources]

    # Sort the ports into design ports, shared cut outputs and flops to match
    design_ports = read_ports(folder, gold_sources, arguments, "ports", exposed=False)
    ports = read_ports(folder, gold_sources, arguments, "ports_exposed")
    gate_ports = read_ports(folder, gate_sources, arguments, "ports_gate")
    if None in (design_ports, ports, gate_ports):
        return False
    if gate_ports != ports:
        print(f"equiv: FAIL row {arguments.id} changes the ports or flops of {arguments.top}")
        return False
    inputs = {name: width for name, (direction, width) in ports.items() if direction == "input"}
    outputs = {name: width for name, (direction, width) in ports.items()
               if direction == "output"}
    flops = {name for name in outputs if name not in design_ports}
    for name in arguments.invert:
        if design_ports.get(name, ("", 0))[1] != 1:
            print(f"equiv: FAIL {name} is not a one-bit port of {arguments.top}")
            return False

    # Expand the patterns of flops that may differ and the ranged invariants
    differ = set()
    for pattern in arguments.differ:
        matched = fnmatch.filter(flops, pattern)
        if not matched:
            print(f"equiv: FAIL {pattern} names no flop of {arguments.top}")
            return False
        differ.update(matched)
    invariants = list(arguments.invariant)
    for ranges, expression in arguments.invariant_for:
        names = []
        spans = []
        for item in ranges.split(","):
            variable, _, span = item.partition("=")
            low, _, high = span.partition(":")
            names.append(variable)
            spans.append(range(int(low), int(high)))
        for values in itertools.product(*spans):
            text = expression
            for variable, value in sorted(zip(names, values), key=lambda pair: -len(pair[0])):
                text = text.replace(f"${variable}", str(value))
            invariants.append(text)
    if differ and not invariants:
        print("equiv: FAIL flops may differ but no invariant covers them")
        return False
    if "clk" not in inputs or "rst_n" not in inputs:
        print(f"equiv: FAIL {arguments.top} has no clk and rst_n")
        return False

    # Hold both copies in reset in the first cycle, then compare every output.
    # Registers and memories without a reset start at zero in both copies, because
    # two copies that power up with different contents differ without any mutant.
    def vector(width):
        return f"[{width - 1}:0] " if width > 1 else ""

    port_lines = [f"  input {vector(width)}{plain(name)}" for name, width in inputs.items()]
    wire_lines = ["  wire rst_n_run = rst_n & started;"]
    gold_lines = []
    gate_lines = []
    assert_lines = []
    state_lines = []
    for name in inputs:
        source = "rst_n_run" if name == "rst_n" else plain(name)
        gold_lines.append(f"    .{escaped(name)}({source})")
        gate_lines.append(f"    .{escaped(name)}({'~' if name in arguments.invert else ''}{source})")
    for name, width in outputs.items():
        wire_lines.append(f"  wire {vector(width)}gold_{plain(name)};")
        wire_lines.append(f"  wire {vector(width)}gate_{plain(name)};")
        gold_lines.append(f"    .{escaped(name)}(gold_{plain(name)})")
        gate_lines.append(f"    .{escaped(name)}(gate_{plain(name)})")
        if name in differ:
            continue
        flip = "~" if name in arguments.invert else ""
        check = f"assert (gold_{plain(name)} == {flip}gate_{plain(name)});"
        if name in flops:
            state_lines.append(f"    {check}")
        else:
            assert_lines.append(f"      {check}")
    for invariant in invariants:
        state_lines.append(f"    assert ({invariant});")
    open(os.path.join(folder, "harness.sv"), "w").write(HARNESS.format(
        ports=",\n".join(port_lines), wires="\n".join(wire_lines),
        gold=",\n".join(gold_lines), gate=",\n".join(gate_lines),
        asserts="\n".join(assert_lines), state_asserts="\n".join(state_lines)))

    # Prove it unbounded; anything but PASS fails
    script = (read_design(gold_sources, arguments.top, "equiv_gold", arguments)
              + read_design(gate_sources, arguments.top, "equiv_gate", arguments)
              + ["design -reset", "design -copy-from equiv_gold -as equiv_gold equiv_gold",
                 "design -copy-from equiv_gate -as equiv_gate equiv_gate"])
    half = len(script) // 2 - 1
    open(os.path.join(folder, "equiv.sby"), "w").write(SBY.format(
        engine=arguments.engine, depth=arguments.depth, gold="\n".join(script[:half]),
        gate="\n".join(script[half:])))
    compared = len(outputs) - len(flops)
    matched = f", {len(flops) - len(differ)} flops and cut inputs matched" if flops else ""
    print(f"equiv: proving with {arguments.engine} in {folder}, {compared} outputs compared"
          f"{matched}, {len(invariants)} invariants")
    start = time.time()
    process = subprocess.Popen(["sby", "-f", "equiv.sby"], cwd=folder,
                               stdout=open(os.path.join(folder, "sby.log"), "w"),
                               stderr=subprocess.STDOUT, start_new_session=True)
    try:
        process.wait(timeout=arguments.timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGTERM)
        process.wait()
        print(f"equiv: FAIL row {arguments.id}, no result within {arguments.timeout} s")
        return False
    elapsed = time.time() - start
    status_file = os.path.join(folder, "equiv", "status")
    status = open(status_file).read().split()[0] if os.path.exists(status_file) else "ERROR"
    log = open(os.path.join(folder, "sby.log")).read()
    cpu = re.search(r"Elapsed process time \[H:MM:SS \(secs\)\]: \S+ \((\d+)\)", log)
    spent = f"{elapsed:.0f} s ({cpu.group(1) if cpu else 'unknown'} s of CPU)"
    if status != "PASS":
        # Tell a difference from reset apart from an invariant too weak to induct
        if "returned FAIL for basecase" in log or "for basecase: FAIL" in log:
            found = f"the copies differ from reset, trace in {folder}/equiv/engine_0/trace.vcd"
        elif "Temporal induction failed" in log:
            found = ("the induction failed, counterexample in "
                     f"{folder}/equiv/engine_0/trace_induct.vcd")
        else:
            found = f"log in {folder}/sby.log"
        print(f"equiv: FAIL row {arguments.id}, the proof ended {status} after {spent}, {found}")
        return False
    how = ("by PDR, unbounded" if "pdr" in arguments.engine
           else f"by k-induction of depth {arguments.depth}")
    inverted = f", with {' and '.join(arguments.invert)} inverted" if arguments.invert else ""
    sized = f" ({', '.join(arguments.parameter)})" if arguments.parameter else ""
    print(f"equiv: PASS row {arguments.id} is equivalent to {arguments.top}{sized} from reset"
          f"{inverted}, proved {how} in {spent}")
    return True


# Run every row of a list, or only the proofs of one row: row, top, options and sources,
# with indented lines continuing it
def prove_rows(path, only=None):
    rows = []
    for line in open(path):
        words = shlex.split(line, comments=True)
        if words and line[0].isspace() and rows:
            rows[-1] += words
        elif words:
            rows.append(words)
    if only is not None:
        rows = [words for words in rows if words[0] == only]
    if not rows:
        sys.exit(f"equiv: {path} lists no row" + (f" {only}" if only is not None else ""))
    failed = [words[0] for words in rows if not prove(parse(words))]
    names = sorted({words[0] for words in rows}, key=int)
    if failed:
        sys.exit(f"equiv: {len(failed)} of {len(rows)} proofs failed, rows {' '.join(failed)}")
    print(f"equiv: {len(rows)} proofs passed, rows {' '.join(names)} are equivalent")


def main():
    if len(sys.argv) == 3 and sys.argv[1] == "--rows":
        prove_rows(sys.argv[2])
    elif len(sys.argv) == 5 and sys.argv[1] == "--rows" and sys.argv[3] == "--row":
        prove_rows(sys.argv[2], sys.argv[4])
    else:
        sys.exit(0 if prove(parse(sys.argv[1:])) else 1)


if __name__ == "__main__":
    main()
