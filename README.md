# Piacenza-PCIeSW

Piacenza-PCIeSW is a nine-port PCI Express 5.0 switch in SystemVerilog. It has
one x16 upstream port and 32 downstream lanes strapped as two x16, four x8 or
eight x4 ports. It starts at each port's data link layer and meets the physical
layer on a stream of 64 bits per lane. Everything runs on one core clock `clk`
(target 533 MHz on ASAP7) except the APB management port on `pclk`.

```
 PHY quads -> lane map -> link layer -> rx align -> ingress TL -> ordering queues --+   request / grant
                              ^             |          | receive buffer (quad banks)  +--> scheduler (9 trees)
                              |             v          v                              |
 PHY quads <- lane map <- link layer <--- egress TL <-- crossbar output staging <-----+--> crossbar 9 x 1,024 bits
                                            ^ local TLPs (completions, messages, MSI)
           configuration (9 bridges) . hot-plug and containment . management (APB)
```

The interface (ports, stream formats, registers, configuration space, routing,
ordering, flow control, errors and resets) is specified in `doc/interface.rst`,
the microarchitecture in `doc/architecture.rst`, and the review of the plan in
`doc/design_review.rst`. Software sees the APB registers through
`include/pza_regs.h`.

## Features

What is built, and what the tests show of it:

| Unit | RTL | Shown by |
|---|---|---|
| Lane map and memory bank pool, per strap | `rtl/pza_lane_map.sv`, `rtl/pza_bank_pool.sv` | top-level tests at x16, x8 and x4 |
| Receive marker alignment on the strapped lanes | `rtl/pza_rx_align.sv` | top-level tests at every strap, bound checker |
| Data link layer: sequence numbers, LCRC lanes, Ack/Nak with coalescing within the AckNak latency limit, replay buffer, replay timer and REPLAY_NUM rollover, InitFC/UpdateFC with the Flow Control Protocol Error checks, Scaled Flow Control, PM_Enter_L1 with the D3hot drain and the L1 exit rule, an error count per event, transmit packing with a TLP starting in the beat where the previous one ends and two TLP ends with their LCRCs in one beat | `rtl/link/` | 89 tests of its own (`dv/link`), Ack/Nak models (`model/`) |
| Ingress: wire-rate header and payload store in 16-byte granules (24 KiB and 224 headers per quad), header placement in the bank with the most free entries, header checks, routing by downstream claims first, configuration write commit, a Receiver Overflow check of every TLP against its class's advertised credits, dedicated credits per class with the link's Scaled Flow Control state, a release queue for every TLP that leaves without a transfer, a reader that reads a group row shared by two TLPs once, takes its bookings toward the crossbar outputs that free within its lead (oldest first, each egress in accept order) and passes non-posted requests discarded at a down output to its ordering queue for UR | `rtl/ingress/` | `ingress_unit`, `ingress_reader_rate`, top-level tests at every strap, `tb_credit_rate_unscaled` |
| Ordering queues: linked queues per egress and class, posted stamps, RO, IDO, broadcast ring with a place per egress, UR answers, drain | `rtl/queue/` | `pza_queue_tb` |
| Fabric scheduler: RTS/CTS trees of two-input round-robin cells, accept trees with one accept per ingress every cycle, pipelined credit eligibility, class hold | `rtl/sched/` | `pza_sched_tb`, proofs in `formal/sched` |
| Crossbar: crossing order set by the readers' takes, one accepted per output and cycle by a round-robin tree, an exact pending count per output, one held nine-to-one select per output, discard at a down output with staging rows and partner credits returned, up to twelve bookings per ingress at slots 0 to 2 and ten at slots 3 to 8, staging in a two-port RAM, width conversion with the next packet's first beat offered beside a last beat at every width (a row held at x16) | `rtl/xbar/`, `rtl/ingress/pza_ingress_reader*.sv` | `xbar_unit`, top-level tests |
| Egress: partner credits with the credits of discarded takes returned, local TLP queue, INTx aggregation decided in transmit order, tracker allocation, port-down stop, packed stream to the link layer with every waiting TLP, crossed or local, packed into the beat where the one before it ends, also when it ends in that beat, DW_OUT counted at a good end | `rtl/egress/` | `egress_unit`, `tb_intx`, `tb_intx_order`, `tb_intx_short_credits` |
| Configuration: nine Type 1 bridges with PM, MSI, PCI Express with Slot registers and AER, routing table; VGA and ISA decode hardwired off | `rtl/cfg/` | `pza_cfg_tb`, `tb_config` |
| Hot-plug and containment: port-down causes, the request that closed a port held until its link is DL_Inactive, drain, 256-entry trackers with completer-abort sweep with the bytes still owed, and age-out | `rtl/hotplug/` | `hotplug_unit_x16`, `hotplug_unit_x4`, `tb_surprise_down`, `tb_hotplug`, proofs in `formal/tracker` |
| Management: APB with crossing into `clk` whose held fields have no reset, containment controls, counters | `rtl/mgmt/` | `mgmt_unit_x16`, `mgmt_unit_x4`, `mgmt_unit_fast_pclk`, `tb_config` |

The whole switch runs end to end at every strap. In `tb_main_x16`,
`tb_main_x8` and `tb_main_x4` the root enumerates it through Type 0 and Type 1
configuration requests, then memory writes, reads and completions cross
between the upstream port and the downstream ports, peer to peer, with
unsupported, poisoned and malformed requests, small partner credits and random
Ack delays, all checked by the scoreboard against the reference model.
`tb_main_x16_scaled`, `tb_latency`, `tb_link_faults`, `tb_routing`,
`tb_ordering`, `tb_window_move`, `tb_surprise_down`, `tb_hotplug`,
`tb_containment`, `tb_contain_cut_through`, `tb_contain_link_up`, `tb_lost_request_x16`,
`tb_lost_request_x4`, `tb_intx`, `tb_intx_order`, `tb_intx_order_two_headers`,
`tb_intx_short_credits`, `tb_intx_one_header`, `tb_digest_credits`, `tb_broadcast_release`,
`tb_route_claims`, `tb_header_rules`, `tb_d3hot_entry`, `tb_release_early`,
`tb_lost_read_byte_count`, the `tb_transmit_packing` runs of 64- and 256-byte writes,
the x8 and x4 runs of 132-byte writes and of the payload sweeps,
the four `tb_digest_overflow` runs, `tb_transmit_mixed_x8`, the three `tb_receive_cut` straps,
`tb_replay_rollover_x16`,
`tb_replay_rollover_x4`,
`tb_broadcast`, `tb_pme_gather`, `tb_config`, `tb_credit_rate_unscaled`, the
three `tb_fabric` straps, the two `tb_fabric_trained` runs, which train ports
narrower than their strap, `tb_fabric_rate_x8` and `tb_fabric_rate_x4`, which
train two ports at 5 GT/s, `tb_resets`, which takes each reset alone in
mid-traffic with an access in its first cycle after, and `tb_cover_tracker`
pass as well, with the bound checkers of `rtl/checkers.f`
compiled into the whole-switch model. The other top-level tests are known
issues.

## Using it

| Command | What it does |
|---|---|
| `make ci` | The test command: vectors check, lint, test, elab, formal, coverage and mutants, as CI runs them, followed by the wall and CPU time of each stage and of the 20 largest jobs |
| `bash .ci/run` | Installs what is missing (Debian packages with ccache, a Python environment with cocotbext-pcie) and runs `make ci` on every core that it may use |
| `make lint` | The Verible format check, and Verilator `-Wall` and slang on every shipped build (`rtl/lib.f`, `rtl/link.f`, `rtl/pza.f`) |
| `make format-check` | Names every `.sv` and `.svh` file under `rtl/` and `dv/` that `verible-verilog-format` would change, and fails if there is one (`make format` formats them in place) |
| `make test` | Every registered test, on fixed seeds, assertions on, random initial state (`JOBS=2` by default) |
| `make test.NAME` | One test, for example `make test.tb_main_x16` |
| `make test-full` | The full-length runs that CI shortens, for example the 200,000-cycle throughput run (outside CI) |
| `make elab` | Yosys elaboration of every build, failing on latches, loops and undriven or multiply driven nets |
| `make mutants` | Every deliberate test bug of `dv/mutants.tsv` that is not gone, each applied to a copy of the RTL and run against its test, and the proofs of `formal/mutants.txt` |
| `make model` | The Ack/Nak models with rumur (outside CI) |
| `make vectors` | Regenerates the cocotbext-pcie reference vectors in `dv/tests/cases` |
| `make synth DESIGN=pza_queue` | OpenROAD flow synthesis and OpenSTA timing of one unit, with cells and worst slack per submodule and the timing of its ports (outside CI) |
| `make synth` | The whole switch: every unit at each slot width side by side (`make synth-all`, `SYN_JOBS`), the port budgets (`make budget`), then every unit timed again against them and one table of all units (outside CI) |
| `make synth-sta DESIGN=pza_queue` | OpenSTA timing of a unit that is already synthesized, with the current constraints (outside CI) |
| `make budget` | Rewrites the port budgets in `syn/budget.txt` from the port timing of the unit runs and the connections of `pza_top` (outside CI) |
| `make pnr` | Layout of every unit at every slot width (`PNR_BLOCKS`), one verdict per block, failing unless every block passes (outside CI) |
| `make pnr DESIGN=pza_egress SLOT=5` | OpenROAD flow layout of one unit or module through detailed route from the synthesis of `make synth`, then the wire, rule and timing checks of the routed block at WC and BC and the reset check of its routed netlist (outside CI) |
| `make budget-modules` | Port budgets of the modules that synthesis keeps, from the timing of each unit's own netlist, added to `syn/budget.txt` (outside CI) |
| `make gate-reset GATE_DESIGN=pza_egress` | A block's synthesized netlist in Icarus with the ASAP7 cell models, from unknown state through reset, checking that every control output is known (`SLOT=5 GATE_STAGE=route` takes the routed netlist of `make pnr`) |
| `make gate-top` | A whole-switch test with chosen units replaced by their synthesized netlists (`GATE_TOP_UNITS`, `GATE_TOP_TEST`) |
| `make formal` | Every task of the SymbiYosys harnesses in `formal/`, and the check that each proved property is also a concurrent assertion in a simulated checker |
| `make coverage` | Runs the unit tests and the switch tests of `COVERAGE_SWITCH_TESTS`, and merges their lines, branches and cover points of the RTL |
| `make equiv` | Only the proofs of `formal/mutants.txt`, one after another, each showing a surviving mutant equivalent to the original from reset (`make mutants` runs them too) |

Each stage splits into jobs: one per model build, test run, lint or
elaboration of a build, formal task, mutant, and mutant row's proofs, and one
for the format check. `make ci` runs the jobs of all seven stages in one make
job server of `JOBS` slots, so the stages overlap and a model's C++ compile
takes every slot that the other jobs leave free. The whole-switch model
starts first, and the longest top-level runs (`LONG_TESTS` in the Makefile)
start as soon as it is built. The Yosys read of `pza_top` and its two
Verilator lint runs are named next, but in the last run make started them
only after the unit models. Each stage ends with a summary line that gives the seconds
since the start. When every stage has ended, `make ci` prints one block with
the wall time and CPU minutes of each stage and the 20 jobs that took the most
CPU time, from the records that each job leaves in `build/times`. A model
build is listed as its own stage, because the test, coverage and mutant
stages share it.

Every test runs once. Its model is built with assertions on and with
counters for lines, branches, cover properties and covergroup bins, and the
same run decides the test and gives its coverage data. The whole-switch model
compiles its evaluation code at `-O1`, and the unit models compile at `-O0`
because their runs are short. Every model compiles through ccache with its
cache in `build/ccache`, so a mutant's copy of a unit model recompiles only
the files that its changed line touches. A mutant waits for its test's model
in the main tree, which fills the cache for it.

Note that a seed gives the same run only on the same model. Verilator draws
`$urandom` for every `initial` and `always` process from one generator per
thread, and seeds a forked process from it, so the stimulus depends on the
order in which processes run within a time step. That order is set when the
model is compiled, and the coverage counters change it (the crossbar unit
test, for example, delivers 481 packets at the x8 strap without the counters
and 483 with them, on seed 1). Because every run now uses the counting model,
the test result and the coverage always come from the same stimulus.

The last full run, `bash .ci/run` on a clean clone with an empty HOME on the
eight-core build machine, before the last change to the list RAM address of
the queue and the repointed mutant row 62, ran in 2,939 s with 353.5 CPU
minutes: models 72.9, test 115.0 (204 tests, 184 passed and 20 listed rate
misses), mutants with their proofs 149.4, elab 9.8, lint 5.0 and formal 1.1.
Coverage reached 267 of 267 cover points. It failed in the mutant stage on
row 62, whose line had moved, and on the proofs of rows 27 and 46, which are
now listed as known issues, and `make mutant.62` then killed row 62. At that
CPU time a two-core machine of its own would need about 177 minutes, over the
120-minute limit, and no run was made on one.

An earlier run, `taskset -c 0,1 bash .ci/run` on a clean tree with an
empty HOME, before the tests of takes, lost requests, INTx order and
REPLAY_NUM rollover were added, ran `make ci` with two jobs and ended in 6,438 s (107 minutes)
with 133.6 CPU minutes. It was taken on a shared eight-core machine pinned to
two cores, while other users kept the load average near 15, so every job got
about half a core (the whole-switch model took 2,192 s for 19.7 CPU minutes).
No run was made on a two-core machine of its own, where the CPU time alone
would take at least 67 minutes. Its only failure was the format check, which
found 15 files of the tree not yet formatted. The table gives the block that `make ci` printed.

| Stage | Jobs | First job started (s) | Last job ended (s) | CPU minutes |
|---|---|---|---|---|
| models | 17 | 1 | 2,193 | 32.1 |
| lint, with the format check | 25 | 1,641 | 2,665 | 3.8 |
| elab | 15 | 1,734 | 2,579 | 5.9 |
| formal | 9 | 1,784 | 1,853 | 0.7 |
| vectors | 1 | 1,875 | 1,877 | 0.0 |
| test | 132 | 1,452 | 4,661 | 35.7 |
| coverage merge | 1 | 6,402 | 6,408 | 0.1 |
| mutants, with their proofs | 50 | 4,661 | 6,424 | 55.3 |
| all | 250 | 0 | 6,424 | 133.6 |

The largest jobs were the whole-switch model (19.7 CPU minutes), the proofs
of rows 4 and 8 (5.9 each), the Yosys read of `pza_top` (5.7) and the mutants
of rows 17, 37 and 44 (3.5 to 3.8 each). The longest test, `tb_resets_x4`,
took 2.3. The summary recipes of the stages, the coverage merge among them,
ran only near the end, after the mutants, although every run that the merge
reads had ended at 4,661 s. Why make held them back has not been traced. Each model
keeps only its binary and each mutant copy is removed after its verdict,
which keeps the build folder small.

The test stage judges each run from its exit status and log, and writes the
result to `build/test/<name>/result`. Its summary prints one line per test
and fails unless every test passes or is a known issue.

| Result | The run | In the summary |
|---|---|---|
| `PASS` | Exits cleanly and prints a `PASS` line, with no `FAIL` line and no `%Error` or `%Fatal` | PASS |
| `RATE <checks>` | Exits cleanly, fails no other check and closes with `RATE MISS: <name> (<checks>)` | KNOWN ISSUE if the test's entry names every missed check, else FAIL |
| `FAIL` | A check or assertion fails, the cycle watchdog ends the run, or the simulator exits with an error | FAIL |
| `TIMEOUT` | Runs past `TEST_TIMEOUT` (900 s, and 3,600 s in `make test-full`) | FAIL |
| `NOBUILD` | Its model did not build | FAIL |
| `MISSING` | Left no result | FAIL |

A rate check compares a measured share with its target and prints both on a
line that begins with `rate`, met or missed. A miss is counted apart from the
errors, so the scoreboard, credit and ordering checks, the watchdog and the
time-out of a listed test still decide CI. You list a test by its name, the
rate checks that it misses and the reason, for example
`tb_throughput rate:egress_share,partner_share At the x4 strap ...`. A test
entry without a rate field never counts as a known issue, and a listed test
that passes counts as passed, with a note to remove its entry.

The mutant stage runs every row of `dv/mutants.tsv` whose result is not
`gone`, and the proofs of every row listed in `formal/mutants.txt`, each row's
proofs as one job with their log in `build/mutants/<row>.equiv.log`. A mutant
passes when its test fails. A survivor passes only if its proof passed in the
same run or its row carries a waiver with the reason, and at most two rows of
the table may be waived. A failed or undecided proof does not count, and a
proof listed for a row that its test kills fails the stage, because a killed
row cannot be equivalent. A row is applied only at its own line. Every
other survivor, a row that does not build or times out, and a row whose line
is not found all fail the stage, unless `dv/known_issues.txt` lists the row
as `mutant-<row>` with its reason. A row that lost its line must be
repointed. A row leaves the runs only when its line has left the RTL and its
result is set to `gone` by hand, and a gone row whose text is still in its
file fails the stage. The stage prints a line per row and then the count of
each outcome. The rows that came back, the rows that were repointed and the
rows that left are described under Mutants in the switch testbench guide.

In that run the proofs took 14 s (row 17) to 399 s (row 4) each, one job
each, within the 600 s limit of a proof.

The formal stage runs each task of every harness in `formal/` as one job on
one core. A task fails unless it ends in a pass within the time limit of its
harness, which is `FORMAL_LIMIT.<harness>` in the Makefile (300 s for the
scheduler harnesses and 900 s for the tracker). An undecided proof fails as
well. Every assertion of a harness must carry a label, and
`formal/properties.txt` must pair it with a concurrent assertion in a checker
that a testbench compiles.

The coverage stage merges the test stage's runs of every unit test and of the
switch tests of `COVERAGE_SWITCH_TESTS`, which reach the control and path
logic at the x16 and x4 straps and the cases of the test plan in
`dv/README.rst`. A run that fails is left out of the figures and fails the
stage. The stage reports lines and branches per unit and for the
whole RTL, and how often each cover point was reached. Every unit and the
whole RTL must reach 90% of their lines and of their branches, every cover
point must be reached, and every covergroup of the test plan must be in the
merged data. The only exclusions are the functions listed with their reasons
in `dv/coverage_exclusions.txt`. A shortfall fails the stage unless
`dv/known_issues.txt` lists it as `coverage-<unit>`, `coverage-all`,
`cover-<checker>.<label>`, `cover-<group>.<coverpoint>` (each of its bins),
`cover-<group>.<coverpoint>.<bin>` or `coverage-run-<test>`, the way it lists
failing tests.

## Measured results

| Figure | Value | Target | Make target |
|---|---|---|---|
| Idle latency, 64-byte write x16 to x16, first beat in to first beat out | 36 cycles (cut-through 18, queuing 1, fabric 17) | 40 cycles | `make test.tb_latency` |
| Egress beats carrying TLP data, 95% offered, 40,000 cycles, crossing order set by takes | x16 strap 96.8% to 96.9%, x8 strap 80.5% to 96.5%, x4 strap 74.8% to 96.4% per egress | 90% | `make test.tb_throughput_x16`, `test.tb_throughput_x8`, `test.tb_throughput` |
| Partner links used under the same load | x16 strap 64.3% to 65.1%, x8 strap 63.2% to 70.2%, x4 strap 66.2% to 71.6% | 90% | the same three tests |
| Egress beats carrying TLP data, x4 strap, 95% offered, 200,000 cycles, on the tree before the crossing order was set by takes | 74.6% to 96.3% per egress | 90% | `make test-full` (`tb_throughput_full`) |
| 128-byte writes from port 1 to port 2 at the x16 strap, offered at 95% of the link | 0.7585 a cycle, 100.0% of the offered rate | 97% of offered | `make test.tb_rate_128` |
| 256-byte writes from port 1 into a down port, offered at 95% of the link | 100.0% of the offered rate in every phase | 97% of offered | `make test.tb_port_down_drain` |
| Credit rate at x16 with a 600 ns partner, Scaled Flow Control, per round trip | completions after posted writes 71.6% to 88.5%, posted writes after completions 99.5% to 100.0% | 95% | `make test.tb_credit_rate_scaled` |
| Posted writes while reads are held at x4 | 100.0% of the link in each of the three windows | 90% | `make test.tb_header_banks` |
| Containment under 95% load: contained port quiet after the software trigger | 1,564 cycles, every tracked read answered after 1,951 | 4,000 cycles | `make test.tb_containment` |
| Containment under 95% load: traffic between the other ports, 4,000 cycles before and after | 20.72 and 20.02 DW per cycle, dip 3.4% | dip at most 10% | `make test.tb_containment` |
| Reads booked for a port that goes down by surprise or by containment, 16 rounds at x16 and at x4 | every read answered exactly once (Unsupported Request, or completer abort for a read the egress had sent), the last 338 cycles after containment at x16 | every read answered | `make test.tb_lost_request_x16`, `test.tb_lost_request_x4` |
| REPLAY_NUM rollover with Acks withheld for nine replays, port 1 at x16 and port 5 at x4 | a retrain request at the fourth and eighth replays only, REPLAY_NUM Rollover set in AER and cleared by writing 1 | as specified | `make test.tb_replay_rollover_x16`, `test.tb_replay_rollover_x4` |
| Ack latency at 32 GT/s, 128-byte writes back to back, x16, x8 and x4 | 15, 16 and 13 cycles | 19, 21 and 22 cycles (AckNak limit, 128 bytes) | `make test.link_x16_ack_latency`, `test.link_slot3_x8_ack_latency`, `test.link_slot5_x4_ack_latency` |
| Ack latency at 32 GT/s while the switch sends back to back, Max_Payload_Size 256 and 512 bytes, x16, x8 and x4 | 17 and 19, 22 and 22, 21 and 28 cycles | 22 and 24, 27 and 24, 28 and 33 cycles (AckNak limit) | `make test.link_x16_ack_latency_loaded`, `test.link_slot3_x8_ack_latency_loaded`, `test.link_slot5_x4_ack_latency_loaded` |
| Ack latency while the switch sends back to back on links trained below their strap, Max_Payload_Size 256 and 512 bytes, x2 at 8 GT/s and x2 at 32 GT/s on the x8 strap, x16 at 8 GT/s | 160 and 176, 32 and 44, 80 and 88 cycles | 166 and 205, 41 and 51, 89 and 97 cycles (AckNak limit) | `make test.link_slot3_x8_ack_latency_x2_8gts`, `test.link_slot3_x8_ack_latency_x2_32gts`, `test.link_x16_ack_latency_8gts` |
| Transmit beats per back-to-back TLP at x16, 64, 132 and 256 bytes | 1.000, 1.225, 2.192 | 1.000, 1.219, 2.188 (wire) | `make test.link_x16_packing` |
| Transmit beats per TLP through the switch, 48 stored or streamed writes with 64-bit addresses, 64 and 256 bytes | the wire figure at x16, x8 and x4 (100.0% of it) | wire figure, plus a beat per batch and a DW per DLLP | `make test.tb_transmit_packing_x16`, `_x8`, `_x4` |
| The same, 132-byte writes | 1.875 beats at x16, the wire figure at x8 and x4 | 1.219, 2.438, 4.875 (wire) | `make test.tb_transmit_packing_132_x16`, `_x8`, `_x4` |
| The same, every payload from 4 to 512 bytes, on two ports of each strap | see the known issues of the `tb_transmit_packing_every` tests: at x16 the writes whose crossbar rows outrun the wire miss (132 to 220, 260 to 348 and 388 to 476 bytes, 65.0% of the wire figure at worst), at x8 and x4 a few short streamed writes and single sizes by a beat | wire figure, plus a beat per batch and a DW per DLLP | `make test.tb_transmit_packing_every_x8_port3_stored` and the other `tb_transmit_packing_every` tests |
| Ack/Nak model, 2-bit sequence numbers, 2 stored TLPs | 922,208 states, no error | | `make model` |
| Ack/Nak pipeline model, packed replay rows, two TLPs a beat | 1,775,872 states, no error | | `make model` |
| SymbiYosys harnesses of the scheduler and the trackers | 9 tasks proved (bounded tasks to depth 12, 22 and 30, covers to depth 16 and 22) | | `make formal` |
| Mutant rows of `dv/mutants.tsv` against their tests, and the proofs of `formal/mutants.txt`, in the eight-core `.ci/run` above | 56 rows: 42 killed (row 62 by `make mutant.62`), 5 proved equivalent (4, 8, 17, 19 and 26), 0 waived, 3 survived and listed as known issues (27, 46 and 60), 6 gone | every row killed or proved, at most two waived | `make mutants` |
| Proofs of `formal/mutants.txt` in the same run | every listed row proved, rows 4 (three widths) and 8 (two slots) in 354 s and 395 s, the others in 8 s to 252 s | 600 s each | `make mutants`, `make equiv` |
| Line and branch coverage of the RTL, unit tests and `COVERAGE_SWITCH_TESTS`, in the eight-core `.ci/run` above | 98.5% of lines and 98.9% of branches, every unit at 95.5% of lines and 95.8% of branches or more | 90% | `make coverage` |
| Cover points of the test plan reached (cover properties of the checkers and covergroup bins), in the eight-core `.ci/run` above | 267 of 267 | every one | `make coverage` |

The throughput figures come from the CI forms of the tests and from the
200,000-cycle form that `make test-full` runs. The 200,000-cycle forms at the
x16 and x8 straps (`tb_throughput_x16_full`, `tb_throughput_x8_full`) were
run only on the tree before takes (84.8% to 84.9%, and 81.2% to 96.6%).

### Timing

Timing is measured before placement at 533 MHz on ASAP7, unit by unit, at the
slow (WC) and fast (BC) corners. The whole switch is not timed in one run. Its
units add up to about 4.2 million cells in the 23 unit runs, and more with
every copy of a slice, which OpenSTA cannot hold on the build machine. The
paths between units are timed through the port budgets of `syn/budget.txt`
instead, as the architecture description explains under Timing.

Plain `make synth` synthesizes every unit at each slot width, side by side
through make's job server (`SYN_JOBS`, 4 by default, with `SYN_CORES` cores
each). Each run reserves an estimate of its memory within `SYN_MEMORY`, the
free memory at the start less 2 GB, so that the largest runs do not start
together. It then joins the port timing of every unit into `syn/budget.txt`
(`make budget`), times every unit again against that table and prints one
table of all units. A unit that fails to synthesize or to be timed fails
`make synth`. `make synth` reports negative slack and does not fail on it,
because a timing miss is judged by `make pnr`.

The timing script launches the core inputs from copies of `clk` with 200
input bits each (`SYN_PART_BITS`), because OpenSTA seeds the input delays of
one clock in a time that grows with the square of their count. The slacks are
the same as under `clk` alone. With this, the bank pool (95,474 input bits) is
timed in 12 minutes at 2.2 GB.

The last plain `make synth` ran in 5,737 s on the eight-core build machine,
with other jobs sharing it. Its table follows. The ingress, queue, crossbar and
egress have changed since, and the figures after those changes are given
below the table.

| Unit | Slot | Cells | All paths, WC | Register to register, WC | Hold, BC |
|---|---|---|---|---|---|
| `pza_ingress` | 0 | 549,123 | -1,252.2 ps | -1,252.2 ps | +5.4 ps |
| `pza_ingress` | 1 | 551,371 | -1,294.9 ps | -1,294.9 ps | +5.3 ps |
| `pza_ingress` | 3 | 400,017 | -823.7 ps | -823.7 ps | +1.4 ps |
| `pza_ingress` | 5 | 311,199 | -505.9 ps | -474.3 ps | +4.1 ps |
| `pza_link` | 0 | 257,933 | -552.7 ps | +410.9 ps | +4.4 ps |
| `pza_link` | 1 | 259,803 | -657.9 ps | +269.6 ps | +4.4 ps |
| `pza_link` | 3 | 152,501 | -341.1 ps | +315.7 ps | +4.4 ps |
| `pza_link` | 5 | 107,285 | -242.0 ps | +416.3 ps | +4.4 ps |
| `pza_hotplug` | | 458,516 | -183.1 ps | +235.1 ps | +21.2 ps |
| `pza_bank_pool` | | 231,981 | +484.1 ps | +1,605.6 ps | +4.3 ps |
| `pza_xbar` | | 234,030 | -784.3 ps | -170.5 ps | +34.4 ps |
| `pza_queue` | 0 | 83,885 | -243.9 ps | +40.7 ps | +32.6 ps |
| `pza_queue` | 1 | 85,209 | -253.3 ps | +58.3 ps | +32.6 ps |
| `pza_queue` | 3 | 82,748 | -217.8 ps | +388.6 ps | +30.5 ps |
| `pza_queue` | 5 | 81,641 | -229.4 ps | +490.2 ps | +13.6 ps |
| `pza_egress` | 0 | 69,359 | -784.3 ps | +160.2 ps | +35.7 ps |
| `pza_egress` | 1 | 73,523 | -704.4 ps | +236.4 ps | +35.7 ps |
| `pza_egress` | 3 | 38,047 | -613.9 ps | +361.9 ps | +35.7 ps |
| `pza_egress` | 5 | 23,716 | -492.9 ps | +322.7 ps | +35.7 ps |
| `pza_sched` | | 51,706 | +25.4 ps | +208.1 ps | +30.8 ps |
| `pza_mgmt` | | 51,786 | +722.7 ps | +948.3 ps | +7.9 ps |
| `pza_cfg` | | 37,720 | +564.5 ps | +1,009.9 ps | +35.9 ps |
| `pza_rx_align` | | 4,297 | +833.6 ps | +1,381.0 ps | +41.2 ps |

Between units, the worst setup slack at WC is -784.3 ps, into `xbar_egress_side`
of the egress at slot 0, and the worst hold slack at BC is +4.3 ps, into the
bank pool (`make budget`, run by `make synth`).

After that run, the crossbar and egress were changed to take their decisions
from registered state, and the queue and the ingress check and store stages
were shortened. Each changed unit was synthesized again alone
(`make synth DESIGN=<unit>`), against the table that the run before it had
left:

| Unit | Cells | Register to register, WC | All paths, WC |
|---|---|---|---|
| `pza_xbar` | 234,350 | +392.7 ps | -121.9 ps, from the input `egress_xbar_next_ready` to the staging RAM read enable |
| `pza_egress` (slot 0) | 60,660 | +298.7 ps | -404.3 ps, from `xbar_egress_next_valid` straight to `egress_xbar_next_ready` |
| `pza_queue` (slot 0) | not counted | +93.0 ps | the transfer and release descriptors now leave from registers, 109.6 ps after the clock |

In the crossbar, 636 ps of the worst path is one net, a BUFx2 that drives the
read enable of 35 staging macros, which synthesis does not buffer because it
does not see the macro pins as load. The egress paths were timed against a
table that had no rows for the `xbar_egress_next_*` ports, so they had the
half-cycle split. The worst register path of the ingress is in its reader
(-1,252.2 ps at slot 0, from the take of a crossing through the start of a
read job), and it is not fixed. The changed ingress has not been synthesized
as a whole unit.

### Layout

Layout runs from the same configuration (`syn/config.mk`) and constraints
(`syn/pza.sdc`) as synthesis, with the stock OpenROAD flow. Plain `make pnr`
lays out the switch unit by unit. It takes every unit at every slot width
(`PNR_BLOCKS`), runs `make pnr DESIGN=<unit> SLOT=<slot>` for each, continues
after a failure, and prints one verdict per block at the end (`make pnr-report`
prints it again). It fails unless every block passes. `PNR_JOBS` runs blocks
side by side, and each needs up to about 8 GB.

A block passes when every net is routed, the router ends with no violation, the
rule check of the routed layout finds no marker, no setup, hold, recovery or
removal slack is negative at WC or BC, and the routed netlist leaves reset with
every control output known (`make gate-reset`). A report that is missing counts
as a failure. A block over 40,000 cells after synthesis is refused before
floorplan (`PNR_CELL_LIMIT`), and fails.

The flow repairs setup and hold after the clock tree, with a hold margin of
20 ps, and again after global route. The egress skips the second repair,
because its incremental reroute stopped at a congestion error (GRT-0232) on
slot 5. Every cell is placed with one free site on each side, so that the M2
stubs to the M1 pins of neighboring cells keep their end-of-line distance.
Every port has its own minimum and maximum delay from the budget table, and
each port delay carries the 150 ps insertion delay of a unit's clock tree. A
block without rows keeps half the cycle for each port.

The rule check is the router's own checker (`check_drc`), run on the routed
layout with one gcell over the whole die, and every marker it reports counts
as a violation. Under the flow's grid the checker works in tiles of 7 by 7
gcells that load only the shapes reaching a few nanometres past their edge.
Those tiles reported false spacing and end-of-line keep-out markers on their
edges, which moved when the grid was shifted, and they kept every tile in
memory at once, which took the egress at slot 5 past 12.6 GB. With one tile,
wires planted at 120 places on the AER block, half of them on tile edges, gave
every marker that the tiled check gave, with the same pair of nets, and no
other. The one-tile check of the routed egress at slot 5 took 26 minutes at
3.4 GB.

### Layout of each unit

Only the receive alignment, the configuration unit and the egress at slots 3
and 5 are at or under 40,000 cells. Every other unit is refused by `make pnr`,
so plain `make pnr` fails on them until their cell counts come down. The
table lists the last layout of each unit.

| Block | Cells after synthesis | Last layout run | Result |
|---|---|---|---|
| `pza_rx_align` | 4,297 | `make pnr DESIGN=pza_rx_align`, with the repair after global route | passes: every net routed, 0 router violations, 0 markers, every slack positive at WC and BC, and `make gate-reset GATE_STAGE=route` passes |
| `pza_egress` slot 5 | 23,716 | `make pnr DESIGN=pza_egress SLOT=5` | every net routed, 0 router violations after five passes, 0 markers, hold +9.0 ps at BC, setup fails by 253.7 ps at WC and 122.3 ps at BC from `xbar_egress_next_valid` to `egress_xbar_next_ready` under the half-cycle split; 165 min, 8.1 GB at peak; the routed netlist passes `make gate-reset` |
| `pza_egress` slot 3 | 38,047 | not run | |
| `pza_cfg` | 37,720 | not run | |
| every other unit and slot | over 40,000 | refused | |

The receive alignment was laid out before the budget table was last written,
and the egress before the changes to the egress and crossbar and before the
table, so neither layout was run again after the last change. The cell count
of a routed block is larger than after synthesis, because it includes the
buffers, tap and filler cells of the layout.

A module of a unit can be laid out alone with `make pnr DESIGN=<module>`, with
`SLOT` selecting the port of a per-port module. `make budget-modules` times
each unit's own netlist and writes rows for the boundary of every module that
synthesis keeps, the worst over all instances with the same parameters, so
that such a module does not get the half-cycle split. `make budget` drops those
rows when the unit rows change, so you must run `make budget-modules` after
`make synth` before you lay out a module. The table in the repository holds
the unit rows of the last `make synth` only.

With module rows and the one-tile rule check, two modules pass `make pnr`
whole, each laid out alone with the present flow after `make budget-modules
DESIGN=pza_hotplug` and `make budget-modules DESIGN=pza_cfg`:

| Block | Cells in the layout | Rule check | Setup WC / BC | Hold WC / BC | Reset check of the routed netlist | Run |
|---|---|---|---|---|---|---|
| `pza_hotplug_pick` (`make pnr DESIGN=pza_hotplug_pick`) | 9,788 | 0 markers, 0 router violations, every net routed | +677.5 / +1,232.3 ps | +106.1 / +19.4 ps | passes | 15.0 min, 1.8 GB |
| `pza_cfg_aer` port 0 (`make pnr DESIGN=pza_cfg_aer`) | 4,971 | 0 markers, 0 router violations, every net routed | +720.1 / +871.6 ps | +81.1 / +7.1 ps | passes | 11.1 min, 1.6 GB |

Under the half-cycle split, the same two modules had failed setup by 88.8 ps
and 298.3 ps at WC, and with the tiled check they had 22 and 18 markers. The
scheduler module of egress 0 (`make pnr DESIGN=pza_sched_egress SLOT=0`), laid
out with module rows before the one-tile check, met setup by +21.0 ps at WC
and +201.0 ps at BC and hold by +6.3 ps at BC, where it had failed by 632.8 ps
under the half-cycle split, and its tiled check reported 77 markers.

### Gate-level simulation

`make gate-reset GATE_DESIGN=<block> [SLOT=n] [GATE_STAGE=synth|route]` checks
that a netlist leaves reset with every control output known.
`syn/gate/reset_bench.py` writes the testbench from the port list of the
netlist's top module. The netlist starts from unknown state in Icarus with the
ASAP7 cell and macro models. Every clock toggles, every active-low reset is
held for 8 cycles and every other input is 0. Each output must be known in
reset and in the 32 idle cycles after it, except the data outputs listed in
`syn/gate/data_outputs.txt`, which must be known while their valid is set.
`make pnr` runs it on the routed netlist. The receive alignment, egress,
hot-plug port, tracker picker and port counters also run a bench of their own
in `syn/`. The synthesized netlists of 46 blocks and slots passed, and the
routed netlists of the receive alignment, the egress at slot 5, the hot-plug
port, the tracker picker and the AER block passed.

`make gate-top` runs a whole-switch test with chosen units replaced by their
synthesized netlists and the rest in RTL (`GATE_TOP_UNITS`, `GATE_TOP_TEST`).
With the configuration unit as a netlist, `tb_config` passes, and a copy of
the netlist with one OR3 replaced by an AND3 fails it with 44 scoreboard
errors. The flip-flops of a netlist use the models in `dv/gate/asap7_flops.v`,
because the library's flip-flop model changes its output before the other
processes of the same edge under Verilator, so that a flop fed by it captures
a cycle early. `dv/gate/README.rst` gives the details. `make gate-unit` runs
the egress unit test on the egress netlist with the library models, and has
not been checked for that hazard.

## Size

Cells and flops after synthesis on ASAP7, each unit at its widest slot, come
from `make synth DESIGN=<unit>`, which prints them per submodule. To see them
three levels down from the synthesis statistics alone, run
`python3 syn/report.py --size build/syn/<unit>/reports/asap7/<unit>/base`.
Flops are the DFF and SDF cells, and a RAM macro counts as one cell. A row
marked 8x sums eight copies of one generate loop.

The submodule rows below were measured before the latest changes to the
ingress, egress, ordering queue, crossbar, link layer and hot-plug unit. The
current totals of every unit are in the table of `make synth` under Timing.

| Unit | Submodule | Cells | Flops |
|---|---|---|---|
| `pza_ingress` (slot 0) | whole unit | 515,429 | 44,416 |
| | `u_parse` | 227,675 | 16,635 |
| | `u_reader` | 116,987 | 12,780 |
| | `u_reader.u_release` | 37,714 | 4,238 |
| | `u_reader.u_output.u_rows` | 24,343 | 4,707 |
| | `u_store` | 111,254 | 11,745 |
| | `u_store.u_end`, its own logic | 38,964 | 4,399 |
| | `u_store.u_payload` | 23,507 | 2,224 |
| | `u_check` | 28,367 | 2,488 |
| | `u_credit` | 7,339 | 734 |
| | logic of the unit itself | 23,807 | 34 |
| `pza_link` (slot 0) | whole unit | 238,551 | 26,348 |
| | `u_tx` | 135,605 | 12,689 |
| | `u_rx` | 70,089 | 8,806 |
| | `u_rx.u_dllp` | 14,834 | 1,271 |
| | `u_pack` | 25,689 | 4,273 |
| | `u_fc` | 6,755 | 382 |
| | logic of the unit itself | 413 | 198 |
| `pza_queue` (slot 0) | whole unit | 84,247 | 8,867 |
| | `u_lists`, its own lists and broadcast ring | 45,918 | 5,737 |
| | `u_lists`, descriptor and link RAM macros | 2,922 | 8 |
| | `g_egress[*].u_egress` (9x) | 22,628 | 996 |
| | `u_enqueue` | 4,226 | 756 |
| | logic of the unit itself | 3,845 | 468 |
| | `u_free_fifo` | 2,354 | 451 |
| | `u_transfer_fifo` | 2,354 | 451 |
| `pza_egress` (slot 0) | whole unit | 39,678 | 3,959 |
| | `u_tx` | 27,031 | 2,103 |
| | `u_order` | 5,201 | 944 |
| | `u_local` | 3,553 | 659 |
| | `u_credit` | 3,366 | 214 |
| | logic of the unit itself | 527 | 39 |
| `pza_mgmt` | whole unit | 50,011 | 7,740 |
| | `u_regs.g_counters[*].u_counters` (9x) | 46,566 | 7,245 |
| `pza_cfg` | whole unit | 37,726 | 6,595 |
| | `u_header` of the bridges (9x) | 11,684 | 1,917 |
| | `u_aer` of the bridges (9x) | 10,534 | 2,903 |
| | `u_capability` of the bridges (9x) | 8,369 | 1,137 |
| `pza_xbar` | whole unit | 149,090 | 14,068 |
| | `g_output[*].u_output` (9x) | 103,904 | 1,792 |
| | `g_output[*].u_output.u_order` (3x) | 5,661 | 1,008 |
| | `g_output[*].u_output.u_stage`, staging macros (9x) | 252 | 0 |
| | logic of the unit itself | 39,273 | 11,268 |
| `pza_bank_pool` | whole unit | 278,349 | 324 |
| | logic of the unit itself, bank routing | 174,129 | 0 |
| | `g_bank[*].g_payload[*].u_payload`, payload macros (96x) | 91,200 | 288 |
| | `g_bank[*].u_group`, group table macros (12x) | 12,516 | 36 |
| | `g_bank[*].g_hdr[*].u_hdr`, header table macros (96x) | 480 | 0 |
| | `g_bank[*].u_replay`, replay macros (12x) | 24 | 0 |
| `pza_sched` | whole unit | 52,035 | 2,993 |
| | `g_egress[*].u_egress` (9x) | 45,902 | 2,831 |
| | `u_egress`, its own trees and staging (9x) | 24,010 | 608 |
| | `u_egress.u_credit` (9x) | 21,892 | 2,223 |
| | logic of the unit itself | 6,133 | 162 |
| `pza_hotplug` | whole unit | 443,934 | 69,215 |
| | `g_port[*].g_downstream.u_tracker` (8x) | 441,812 | 68,600 |
| | `u_tracker`, its own entry table and logic (8x) | 316,441 | 64,448 |
| | `u_tracker.u_match` (8x) | 91,696 | 2,776 |
| | `u_tracker.u_pick` (8x) | 25,811 | 1,352 |
| | `u_tracker.u_payload`, macros (8x) | 7,864 | 24 |
| | logic of the unit itself | 2,122 | 615 |
| `pza_rx_align` | whole unit | 4,297 | 1,150 |

Nearly all of the hot-plug unit is the entry tables of its eight trackers.
Of the 316,441 cells of the trackers' own logic, 64,448 are the entry flops
and 61,591 are inverters, because the flop has only an inverted output. The
55,372 OA21 gates, about one per flop, hold or load each entry, 30,390 cells
are buffers, and the rest selects the entry that is read.

The 96 header tables of the bank pool are placed in register-file macros
through `FLOP_BITS`, three `fakeregfile_32x46` macros each, although each is
only 3,584 bits. In flops they took 1,905,830 of the 2,183,699 cells of the
unit.

In that synthesis, before the receive payload grew to 192 rows per sub-bank,
the ingress had 416 macros. Its record queues and header free lists are placed
in register-file macros through `FLOP_BITS` of `pza_ram_2p`, which the ingress
sets to 512 bits (`TABLE_FLOP_BITS` in `pza_ingress_pkg.sv`), although each
bank's slice of a table is under the 4,096 bits that the flow allows in flops.
In an earlier tree, with these tables in flops, the ingress had 969,843 cells.

## Known issues

Tests that miss a rate target are listed in `dv/known_issues.txt` with the
rate checks that they miss and the reason. They run in CI, and a run that
misses only those checks is reported without failing it (see Using it).
The same file lists, under names of their own, the weaknesses that no failing
test shows yet. Beyond those:

- Plain `make pnr` fails. Nineteen of its 23 blocks are over the 40,000
  cells that a block laid out whole may have, and no unit has a reduced-size
  configuration yet. Of the four under the limit, the receive alignment
  passes, the egress at slot 5 fails on setup through the xbar-to-egress
  ports, and the others were not run (see Layout). Plain `make synth` passes,
  and its table shows negative setup slack in the ingress, link layer,
  hot-plug unit, crossbar, egress and queue.

- At x16, back-to-back writes whose crossbar rows take longer than their
  wire beats miss the wire figure, for example 1.875 beats per 132-byte
  write against 1.219 (`tb_transmit_packing_every_x16_port1_stored`). A
  crossbar output moves one row of one packet a cycle, so a fix needs rows
  that carry two packets or more than one row a cycle.
- After PM_Enter_L1 a downstream port can still start TLPs that its link
  layer had already framed, up to 11 cycles after the request.
- On a link trained narrower or slower than its strap, the Ack lead can turn
  transmit packing off (x2 links on the x8 strap), and the throughput of such
  links has not been measured.
- With random initial state, seeds 2 to 6 stop `tb_port_down_writes` at cycle
  938 on assertions of slots that the x16 strap leaves unused. CI runs seed 1.

- The throughput target is missed at every strap. With the crossing order set
  by takes, the CI forms of the throughput tests give these shares of egress
  beat slots carrying TLP data: 96.8% to 96.9% at the x16 strap
  (`tb_throughput_x16`), 96.5% at egress 0 and 80.5% to 84.5% at the others
  at the x8 strap (`tb_throughput_x8`), and 96.4% at egress 0 and 74.8% to
  80.3% at the others at the x4 strap (`tb_throughput`). The partners send
  only 63% to 72% of their links at every strap (64.3% to 65.1% at x16, 63.2%
  to 70.2% at x8, 66.2% to 71.6% at x4), against the 90% the tests
  require, so even where the egress slots are full the switch takes the
  offered load at about two thirds of the link rate. At the x4 strap the
  upstream reader crosses rows in 70.6% of its cycles and waits inside
  itself in 28.8%, and each x4 output has accepted work but moves no row in
  70% to 74% of its cycles. The stage that limits the partners has not been
  traced. The reader compares an output's pending cycles with its own
  accepted rows, which it does not scale by the row period of an x4 or x8
  source, so it may take outputs too early at the narrower straps.
- The group table is not banked by row parity, so a TLP that starts inside a
  group row costs the reader a cycle more, and takes now walk TLPs out of
  stream order all the time. The x8 and x4 slots hold ten bookings, against
  the eight and five of the original plan, because a one-row transfer keeps
  its reader booking for seven cycles.
- Against a root with a 600 ns credit round trip, completions after posted
  writes reach 71.6% to 88.5% of the x16 link (`tb_credit_rate_scaled`). In
  the 250-cycle round of `tb_port_down_writes`, port 1 waits for credits in
  only 83.6% of the cycles while port 2 is down, against the 90% the test
  requires. Neither cause has been traced.
- After a Secondary Bus Reset of the upstream bridge commits, the bridge has
  Bus Master Enable clear and drops the posted writes that its downstream
  ports send to the root, while the reference model resets its bridges only
  when the reset's completion returns. `tb_resets` now stops port 1's writes
  and waits for their Acks before that reset, so the disagreement is not
  exercised and the specification has not been checked on it.
- The specification gives no REPLAY_TIMER limit, so no test checks how long
  the switch waits before a timer replay.
- On a link trained narrower than its strap or below 32 GT/s, the transmit
  packer holds a TLP start until three beats or its end are queued, because a
  cut-through TLP from an ingress of the same rate can reach it a beat time
  late. Why such rows arrive late has not been traced.
- A ninth broadcast waits at the input of the upstream ordering queue while
  eight are held in its ring, and every later TLP of port 0 waits behind it.
- Timing at 533 MHz is missed (see Timing). The take of the ingress reader,
  the crossbar's take accept and the egress's INTx decision in transmit order
  have not been synthesized. On the tree before them, the ingress reader
  failed register to register by 1,474.7 ps and the round trip from the
  ordering queue through the ingress and back by 792.4 ps, and the bank
  pool's timing run does not finish. No whole-switch figure has been
  measured.
- No block has passed `make pnr` (see Layout). Every block laid out so far
  routes every net with no router violation but leaves rule check markers,
  and most fail setup on input-to-output paths under the half-cycle split of
  a module without a budget of its own. `TNS_END_PERCENT` stays, because the
  modules laid out have no budget rows.
- Every mutant row runs against a test that may already fail on the
  unchanged design, which the stage does not check first, so such a row would
  count as killed.
- Hierarchical Verilator builds fail with the testbench's `--timing`, so each
  whole-switch model compiles as one, with its C++ split over every core.
- The transmit packer holds a TLP that would start at DW 0 while an Ack waits,
  so an Ack is sent within the AckNak latency limit under transmit load, at
  some cost in transmit beats.
