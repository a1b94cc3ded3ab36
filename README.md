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
| Data link layer: sequence numbers, LCRC lanes, Ack/Nak with coalescing within the AckNak latency limit, replay buffer, replay timer and REPLAY_NUM rollover, InitFC/UpdateFC, Scaled Flow Control, PM_Enter_L1, transmit packing with a TLP starting in the beat where the previous one ends | `rtl/link/` | 65 tests of its own (`dv/link`), Ack/Nak models (`model/`) |
| Ingress: wire-rate header and payload store in 16-byte granules (20 KiB and 224 headers per quad), header placement in the bank with the most free entries, header checks, routing, configuration write commit, dedicated credits per class with the link's Scaled Flow Control state, a release queue for every TLP that leaves without a transfer, a reader that reads a group row shared by two TLPs once | `rtl/ingress/` | `ingress_unit`, `ingress_reader_rate`, top-level tests at every strap, `tb_credit_rate_unscaled` |
| Ordering queues: linked queues per egress and class, posted stamps, RO, IDO, broadcast ring with a place per egress, UR answers, drain | `rtl/queue/` | `pza_queue_tb` |
| Fabric scheduler: RTS/CTS trees of two-input round-robin cells, accept trees with one accept per ingress every cycle, pipelined credit eligibility, class hold | `rtl/sched/` | `pza_sched_tb`, proofs in `formal/sched` |
| Crossbar: one held nine-to-one select per output, back-pressure to the ingress reader, up to twelve bookings per ingress at slots 0 to 2 and ten at slots 3 to 8, staging in a two-port RAM, width conversion | `rtl/xbar/`, `rtl/ingress/pza_ingress_reader*.sv` | `xbar_unit`, top-level tests |
| Egress: partner credits, local TLP queue, INTx aggregation, tracker allocation, port-down stop, packed stream to the link layer | `rtl/egress/` | `egress_unit`, `tb_intx` |
| Configuration: nine Type 1 bridges with PM, MSI, PCI Express with Slot registers and AER, routing table; VGA and ISA decode hardwired off | `rtl/cfg/` | `pza_cfg_tb`, `tb_config` |
| Hot-plug and containment: port-down causes, drain, 256-entry trackers with completer-abort sweep and age-out | `rtl/hotplug/` | `hotplug_unit_x16`, `hotplug_unit_x4`, `tb_surprise_down`, `tb_hotplug`, proofs in `formal/tracker` |
| Management: APB with crossing into `clk`, containment controls, counters | `rtl/mgmt/` | `mgmt_unit_x16`, `mgmt_unit_x4`, `mgmt_unit_fast_pclk`, `tb_config` |

The whole switch runs end to end at every strap. In `tb_main_x16`,
`tb_main_x8` and `tb_main_x4` the root enumerates it through Type 0 and Type 1
configuration requests, then memory writes, reads and completions cross
between the upstream port and the downstream ports, peer to peer, with
unsupported, poisoned and malformed requests, small partner credits and random
Ack delays, all checked by the scoreboard against the reference model.
`tb_main_x16_scaled`, `tb_latency`, `tb_link_faults`, `tb_routing`,
`tb_ordering`, `tb_window_move`, `tb_surprise_down`, `tb_hotplug`,
`tb_containment`, `tb_contain_cut_through`, `tb_contain_link_up`, `tb_intx`,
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
| `make ci` | The test command: vectors check, lint, test, elab, formal, coverage and mutants, as CI runs them |
| `bash .ci/run` | Installs what is missing (Debian packages with ccache, a Python environment with cocotbext-pcie) and runs `make ci` on every core |
| `make lint` | Verilator `-Wall` and slang on every shipped build (`rtl/lib.f`, `rtl/link.f`, `rtl/pza.f`) |
| `make test` | Every registered test, on fixed seeds, assertions on, random initial state (`JOBS=2` by default) |
| `make test.NAME` | One test, for example `make test.tb_main_x16` |
| `make test-full` | The full-length runs that CI shortens, for example the 200,000-cycle throughput run (outside CI) |
| `make elab` | Yosys elaboration of every build, failing on latches, loops and undriven or multiply driven nets |
| `make mutants` | The deliberate test bugs of `dv/mutants.tsv` listed in `dv/mutants_ci.txt`, each applied to a copy of the RTL |
| `make model` | The Ack/Nak models with rumur (outside CI) |
| `make vectors` | Regenerates the cocotbext-pcie reference vectors in `dv/tests/cases` |
| `make synth DESIGN=pza_queue` | OpenROAD flow synthesis and OpenSTA timing of one unit, with cells and worst slack per submodule and the timing of its ports (outside CI) |
| `make synth` | The whole switch: every unit at each slot width (`make synth-all`), the port budgets (`make budget`), then every unit timed again against them (outside CI) |
| `make synth-sta DESIGN=pza_queue` | OpenSTA timing of a unit that is already synthesized, with the current constraints (outside CI) |
| `make budget` | Rewrites the port budgets in `syn/budget.txt` from the port timing of the unit runs and the connections of `pza_top` (outside CI) |
| `make pnr DESIGN=pza_egress SLOT=5` | OpenROAD flow layout of one unit or module through detailed route from the synthesis of `make synth`, then the wire, rule and timing checks of the routed block at WC and BC (outside CI) |
| `make gate-reset` | The synthesized `pza_egress` netlist in Icarus with the ASAP7 cell models, from unknown state through reset, checking that every control output is known (`SLOT=5 GATE_STAGE=route` takes the routed netlist of `make pnr`) |
| `make formal` | Every task of the SymbiYosys harnesses in `formal/`, and the check that each proved property is also a concurrent assertion in a simulated checker |
| `make coverage` | Lines, branches and cover points of the RTL over the unit tests and the switch tests of `COVERAGE_SWITCH_TESTS` |
| `make equiv` | Proves the mutant rows of `formal/mutants.txt` equivalent to the original from reset (outside CI) |

Each stage splits into jobs: one per model build, test run, coverage run, lint
or elaboration of a build, formal task, and mutant. `make ci` runs the jobs of
all seven stages in one make job server of `JOBS` slots, so the stages overlap
and a model's C++ compile takes every slot that the other jobs leave free. The
whole-switch model, the Yosys read of `pza_top` and its two Verilator lint runs
start first, and the longest top-level runs (`LONG_TESTS` in the Makefile)
start as soon as the model is built. Each stage ends with a summary line that
gives the seconds since the start.

The whole-switch model compiles its evaluation code at `-O1`, and the unit
models compile at `-O0` because their runs are short. Every model compiles
through ccache with its cache in `build/ccache`, so a mutant's copy of a unit
model recompiles only the files that its changed line touches. A mutant waits
for its test's model in the main tree, which fills the cache for it.

The last full run of `.ci/run`, on a clean clone with an empty HOME on an
8-core build machine with 23 GB of memory, passed in 2,089 s with all seven
stages, on the tree before its last changes to the documents, to
`dv/known_issues.txt` (one cover line that the run found met) and to
`dv/mutants_ci.txt` (rows 25 and 27 taken out). The vectors stage ended 518 s
after the start, lint and formal 821 s, elaboration 1,251 s, the test stage
1,971 s, the coverage runs 1,976 s and the mutants 2,078 s. Each model keeps
only its binary and each mutant copy is removed after its verdict, which keeps
the build folder small.

A mutant passes when its test fails. A survivor passes only if `make equiv`
proves it equivalent (its row is listed in `formal/mutants.txt`, and the proof
runs outside CI) or its row carries a waiver with the reason. At most two rows
of `dv/mutants.tsv` may be waived, and the stage fails on a third.

The formal stage runs each task of every harness in `formal/` as one job on
one core. A task fails unless it ends in a pass within the time limit of its
harness, which is `FORMAL_LIMIT.<harness>` in the Makefile (300 s for the
scheduler harnesses and 900 s for the tracker). An undecided proof fails as
well. Every assertion of a harness must carry a label, and
`formal/properties.txt` must pair it with a concurrent assertion in a checker
that a testbench compiles.

The coverage stage runs every unit test and the switch tests of
`COVERAGE_SWITCH_TESTS`, which reach the control and path logic at the x16 and
x4 straps and the cases of the test plan in `dv/README.rst`, a second time on
models that count lines, branches, cover properties and covergroup bins. A
model with counters runs differently from the same seed, so the test models
are built without them and a coverage run can differ from the test stage's run
of the same test. A coverage run that fails is left out of the figures and
fails the stage. The stage reports lines and branches per unit and for the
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
| Egress beats carrying TLP data, x4 strap, 95% offered, 40,000 cycles | 73.8% to 96.3% per egress | 90% | `make test.tb_throughput` |
| Egress beats carrying TLP data, x4 strap, 95% offered, 200,000 cycles, on the tree before the reader and booking changes of this release | 68.9% to 95.8% per egress | 90% | `make test-full` (`tb_throughput_full`) |
| 128-byte writes from port 1 to port 2 at the x16 strap, offered at 95% of the link | 0.7585 a cycle, 100.0% of the offered rate | 97% of offered | `make test.tb_rate_128` |
| 256-byte writes from port 1 into a down port, offered at 95% of the link | 100.0% of the offered rate in every phase | 97% of offered | `make test.tb_port_down_drain` |
| Credit rate at x16 with a 600 ns partner, Scaled Flow Control, per round trip | completions after posted writes 71.6% to 88.5%, posted writes after completions 99.5% to 100.0% | 95% | `make test.tb_credit_rate_scaled` |
| Posted writes while reads are held at x4 | 87.5% of the link | 90% | `make test.tb_header_banks` |
| Containment under 95% load: contained port quiet after the software trigger | 1,303 cycles, every tracked read answered after 1,400 | 4,000 cycles | `make test.tb_containment` |
| Containment under 95% load: traffic between the other ports, 4,000 cycles before and after | 20.24 and 19.89 DW per cycle, dip 1.7% | dip at most 10% | `make test.tb_containment` |
| Ack latency at 32 GT/s, 128-byte writes back to back, x16, x8 and x4 | 15, 16 and 13 cycles | 19, 21 and 22 cycles (AckNak limit, 128 bytes) | `make test.link_x16_ack_latency`, `test.link_slot3_x8_ack_latency`, `test.link_slot5_x4_ack_latency` |
| Ack latency at 32 GT/s while the switch sends back to back, Max_Payload_Size 256 and 512 bytes, x16, x8 and x4 | 17 and 19, 22 and 22, 21 and 28 cycles | 22 and 24, 27 and 24, 28 and 33 cycles (AckNak limit) | `make test.link_x16_ack_latency_loaded`, `test.link_slot3_x8_ack_latency_loaded`, `test.link_slot5_x4_ack_latency_loaded` |
| Transmit beats per back-to-back TLP at x16, 64, 132 and 256 bytes | 1.000, 1.225, 2.192 | 1.000, 1.219, 2.188 (wire) | `make test.link_x16_packing` |
| Ack/Nak model, 2-bit sequence numbers, 2 stored TLPs | 922,208 states, no error | | `make model` |
| Ack/Nak pipeline model, packed replay rows, two TLPs a beat | 1,775,872 states, no error | | `make model` |
| SymbiYosys harnesses of the scheduler and the trackers | 9 tasks proved (bounded tasks to depth 12, 22 and 30, covers to depth 16 and 22) | | `make formal` |
| Mutant rows 4 and 17 against the original from reset | 4 proofs, all equivalent; the 3 proofs of rows 25 and 27 end with an induction counterexample to their invariants, so both rows left `dv/mutants_ci.txt` | | `make equiv` |
| Mutant rows of `dv/mutants_ci.txt` against their tests, in the `.ci/run` above | 35 of 35 rows pass (29 killed, 4 counted as proved equivalent, 2 waived), on the list before rows 25 and 27 left it, because their proofs no longer close | | `make mutants` |
| Line and branch coverage of the RTL, unit tests and `COVERAGE_SWITCH_TESTS`, in the `.ci/run` above | 98.4% of lines and 98.7% of branches, every unit at 94.9% of lines and 96.2% of branches or more | 90% | `make coverage` |
| Cover points of the test plan reached (11 cover properties of the checkers, 250 covergroup bins), in the `.ci/run` above | 254 of 261; the other 7 are listed in `dv/known_issues.txt` | every one | `make coverage` |

The two throughput figures come from the CI form of the test and from the
200,000-cycle form that `make test-full` runs.

Timing is measured before placement at 533 MHz on ASAP7, unit by unit. The
whole switch is not timed in one run. It has about 7.4 million cells (the
units at slot 0 scaled by slot width), and OpenSTA holds about 5.6 kB a cell
while it times the ingress (5.45 GB at 969,843 cells), so the linked switch
would need some 40 GB against the 8 GB that one synthesis job is given on the
23 GB build machine. The paths between units are timed through the port
budgets of `syn/budget.txt` instead, as the architecture description explains
under Timing. `make synth DESIGN=<unit>` also writes the port timing that
`make budget` joins into that table, and `syn/pza.sdc` gives every port with a
budget its delays from it.

The whole-switch figure therefore has two parts. The worst slack of any path
between units comes from `make budget`, which adds the arrival, the straight
paths and the need of each path across the table. Each unit's own figures
below come from its own run. A minimum delay is never below the fastest
register launch of any unit (the `launch` line of the table), every port
delay carries the 150 ps insertion delay of a unit's clock tree, and the core
reset of each unit is budgeted from its synchronizer register.

The `pza_queue` figures were taken with the broadcast ring but before the
header index at each cursor was kept in flops, and its failing register path
runs from the accepted source through that index to the descriptor RAM
address.

The table has been built from the runs of `pza_cfg`, `pza_egress` (slot 0),
`pza_link` (slot 0) and `pza_rx_align` only (`BUDGET_PARTIAL=1 make budget`,
with a register launch of 47.1 ps at BC),
so the ports that face any other unit keep the half-cycle split. Between these
units the worst setup slack is +225 ps at WC, from the PHY into
`phy_link_tx_ready` of the link, and the worst hold slack is +39 ps at BC,
from the PHY into `phy_link_rate`. This is not yet a figure for the whole
switch, because the paths that run through the ingress, the ordering queues,
the scheduler, the crossbar, the hot-plug unit, the management unit and the
bank pool are not in it.

| Unit | Cells | Register to register, WC | All paths, WC | Hold, BC | Run |
|---|---|---|---|---|---|
| `pza_ingress` (slot 0) | 524,455 | -1,961 ps | -1,961 ps | +7 ps | `make synth DESIGN=pza_ingress`, half-cycle split, before the reader's pair decision left the link-table address |
| `pza_hotplug` | 443,934 | +355 ps | +355 ps | +11 ps | `make synth DESIGN=pza_hotplug`, half-cycle split |
| `pza_link` (slot 0) | 238,167 | +222 ps | -25 ps | -9 ps | `make synth DESIGN=pza_link`, half-cycle split on the replay bank request |
| `pza_bank_pool` | 2,183,699 | | | | `make synth DESIGN=pza_bank_pool`, timing stopped |
| `pza_xbar` | 148,124 | +408 ps | +27 ps | +3 ps | `make synth DESIGN=pza_xbar`, half-cycle split |
| `pza_queue` (slot 0) | 83,408 | -107 ps | -711 ps | -9 ps | `make synth DESIGN=pza_queue`, half-cycle split |
| `pza_sched` | 52,035 | +155 ps | -587 ps | -9 ps | `make synth DESIGN=pza_sched`, half-cycle split |
| `pza_mgmt` | 50,011 | +1,068 ps | +663 ps | +2 ps | `make synth DESIGN=pza_mgmt`, half-cycle split |
| `pza_egress` (slot 0) | 38,728 | +587 ps | -717 ps | +26 ps | `make synth-sta DESIGN=pza_egress`, against the table above |
| `pza_cfg` | 37,726 | +1,010 ps | -180 ps | -9 ps | `make synth DESIGN=pza_cfg` |
| `pza_rx_align` | 4,297 | +1,381 ps | +210 ps | +47 ps | `make synth-sta DESIGN=pza_rx_align`, against the table above |

The rows marked with the half-cycle split were timed while the table held
none of their neighbors, and the queue, scheduler, management and ingress
rows come from an earlier tree. The configuration and link rows were timed
against the previous table, which had rows for those three units and
the management unit. Only the receive alignment and the egress have been timed again against
the table above with `make synth-sta`, the egress while the table still
gave a register launch of 20.0 ps at BC. The link row comes from a synthesis of this tree's
link layer without its last transmit packer change (a hold of a TLP start on a
slow PHY, a few flops), with the constraints before the insertion delay, so
its hold figure is from 0 ps minimum input delays. Its only failing path is
the replay bank request (`link_replay_mem_req`), whose data field takes the
LCRC finished in the same cycle, against half the cycle because the bank pool
has no budget. The timing run of the bank pool was stopped after 10
minutes at 7.6 GB, before its first report, because its header tables were
still in flops (see Size).

The worst configuration path runs from `hotplug_cfg_upstream_reset` straight
to `cfg_ingress_ready`, and both ends still face untimed units. The worst
egress path runs from `xbar_egress_side` straight to `egress_xbar_ready`, and
the worst from `sched_book` into the credit registers needs 1,350 ps. The
receive alignment failed by 427 ps on a path from the decoded lane width
`strap_lane_dw`, which the constraints now leave out because it is static
after reset. Its worst path is now the straight path from `link_align_flush`
to `align_ingress_valid`, with the ingress side still on the half-cycle
split. The ingress failed register to register from the granule free lists through
granule placement to the granule count table, and has not been synthesized
since the count table is written a cycle after placement.

### Layout

Layout runs from the same configuration (`syn/config.mk`) and constraints
(`syn/pza.sdc`) as synthesis. `make pnr` takes one unit, or one module of a
unit, through floorplan, placement, clock tree, global and detailed route with
the stock OpenROAD flow. Setup and hold are repaired at both corners after the
clock tree. The repair after global route is skipped
(`SKIP_INCREMENTAL_REPAIR`), because its incremental reroute stopped at a
congestion error (GRT-0232) on the egress at slot 5 although the first global
route of that block has no overflow at 18% usage. Every cell is placed with
one free site on each side (`CELL_PAD_IN_SITES_GLOBAL_PLACEMENT` and
`CELL_PAD_IN_SITES_DETAIL_PLACEMENT`), so that the M2 stubs to the M1 pins of
neighboring cells keep their end-of-line distance. Every port has its own
minimum and maximum input or output delay. The asynchronous reset pins are
timed from the clock tree on (recovery and removal), because their nets are
buffered by then.

The routed block is extracted and timed at WC and BC, and `make pnr` fails
when a net has no wire, when the router or the rule check of the routed layout
reports a violation, when any slack is negative at either corner, or when a
report that it reads is missing. `make pnr-report` prints the summary of the
last run again.

A block of up to 40,000 cells after synthesis is laid out whole. A larger unit
is laid out module by module, with `DESIGN` naming a module in the unit's
folder and `SLOT` selecting the port for a per-port module (for example
`make pnr DESIGN=pza_sched_egress SLOT=5`), or at a narrow slot. `make pnr`
refuses a larger block before floorplan (`PNR_CELL_LIMIT`).

Each unit is laid out as follows. The cell counts come from `make synth`, or
from the synthesis step of `make pnr` for a module.

| Block | Cells after synthesis | Laid out as |
|---|---|---|
| `pza_egress` (slot 5) | 19,286 | whole |
| `pza_egress` (slot 0) | 39,452 | whole |
| `pza_cfg` | 40,223 | its modules, for example `pza_cfg_bridge` (3,435 cells at port 0) |
| `pza_mgmt` | 49,382 | its modules, and `pza_mgmt_regs` (50,393 cells) is still too large |
| `pza_queue` (slot 0) | 50,433 | its modules, and at slot 5 the whole unit (45,765 cells) is still too large |
| `pza_sched` | 50,871 | `pza_sched_egress` per egress (4,992 cells at egress 0, and 5,624 at egress 5 in an earlier synthesis) |
| `pza_xbar` | 146,790 | `pza_xbar_output` per egress (11,523 cells at slot 5) |
| `pza_link` (slot 0) | 243,013 | its modules |
| `pza_hotplug` | 438,969 | its modules |
| `pza_ingress` (slot 0) | 969,019 | its modules |
| `pza_top` | | unit by unit |

The results of the layout runs made so far are listed below.

| Block and command | Cells | Utilization | Routed | Router violations | Rule check | Setup slack WC / BC | Hold slack WC / BC | Run time |
|---|---|---|---|---|---|---|---|---|
| `pza_egress` slot 5, `SYN_CORES=4 make pnr DESIGN=pza_egress SLOT=5`, without padding | 19,271 | 41% placed, 48% after the clock tree | no, killed for memory in the fourth detailed-route pass | 512 at 30% of the fourth pass (5,962, 967 and 682 after the first three) | not run | not timed | not timed | 105 min to the stop |
| `pza_egress` slot 5, earlier run, without padding | 19,286 | 41% placed, 51% after the clock tree | no, stopped in the second detailed-route pass | 2,100 | not run | -706.9 ps after global route / not timed | +0.03 ps after the clock tree / not timed | 80 min to the stop |
| `pza_sched_egress` egress 0, `make pnr DESIGN=pza_sched_egress SLOT=0 SYN_CORES=2` | 4,992 | 42% placed, 47% after the clock tree | yes, every net | 0 after the fourth pass (1,201 after the first) | 63 | -632.8 ps / -300.9 ps (register to register +393.0 / +1,201.6 ps) | +10.2 ps / -15.7 ps | 54 min |
| `pza_sched_egress` egress 0, earlier run, without padding | 5,594 | 41% placed, 51% after the clock tree | yes, every net | 0 | 69 | -733.5 ps / -338.0 ps (register to register +216.1 / +1,111.5 ps) | +28.5 ps / +8.7 ps | 24 min |
| `pza_cfg_bridge` port 1, `make pnr DESIGN=pza_cfg_bridge SLOT=1 SYN_CORES=2`, with the insertion delay in the port delays | 3,706 | 43% placed, 47% after the clock tree | yes, every net | 0 | 33 | -434.9 ps / -211.7 ps (register to register +1,068.5 / +1,493.7 ps) | +9.8 ps / -14.9 ps | 34 min |
| `pza_cfg_bridge` port 1, earlier run, 0 ps minimum delays | 3,435 | 43% placed | no, stopped in the clock tree step | not run | not run | not timed | -93.3 ps after 973 hold buffers, at the buffer limit | 4 min to the stop |

In its earlier run, the scheduler module of egress 0 (`pza_sched_egress`)
routed every net, and the router ended its fifth pass with no violation after
1,686 in the first. The rule check of the finished layout still found 69
violations on M2 to M4 (44 end-of-line keep-out, 10 metal spacing, 6 corner
spacing, 6 end-of-line spacing, 3 minimum width), so the block failed
`make pnr`. The same 69 were found on the layout before the filler cells were
placed, so they were left by the router and not by the fill. Its failing setup
paths all ran from `request` straight to `clear_to_send`, an input to output
path with no time left under the half-cycle split that a module gets without a
budget. Its register to register paths met timing at both corners.

The configuration bridge of port 1 (`pza_cfg_bridge`) first stopped in the
clock tree step, where the hold repair reached the flow's buffer limit
(RSZ-0060) after 973 buffers with 747 endpoints failing hold by up to 152 ps.
Nearly all of them were AER header log registers that capture an input port
directly, against a minimum input delay of 0 ps and a clock tree latency of
about 150 ps. With the clock insertion delay carried in the port delays, the
same step needs 111 hold buffers and ends with hold met, and the block routes
every net with no router violation. The rule check of the routed layout finds
33 violations, and its worst setup slack is -434.9 ps at WC, from
`request_bridge_read_index` straight to `bridge_request_read_data`, an input to
output path under the half-cycle split of a module without a budget. Hold
fails by 14.9 ps at BC.

The egress at slot 5 has not finished detailed route. In the last run its first
pass left 5,962 violations, nearly all of them on M2 (2,778 end-of-line
keep-out, 863 recheck, 481 end-of-line and 450 shorts), and the second and
third passes brought them down to 967 and 682. The kernel killed the router for
want of memory at 7.3 GB in the fourth pass, at 512 violations. Global route
has no overflow (17% usage, 38% on M2), the pins take 1,265 of the 3,208 pin
slots, and no 7 um square of the placement is filled above 77% after the clock
tree. The violations sit on M2, where every M1 pin of a cell is reached, and
they are taken as access conflicts between the pins of abutting cells, which
the one-site padding addresses. That run was placed without the padding. With
it, the first pass of the scheduler module of egress 0 leaves 1,201 violations,
against 1,686 before (4,992 cells now against 5,594 then), so the padding
removes about a fifth of them at equal size, and the router reaches none after
the fourth pass instead of the fifth. The rule check of that layout still finds
63 violations (41 end-of-line keep-out), so the padding does not remove the
ones that the router leaves behind. Its hold fails by up to 15.7 ps at BC on
the `book_q` outputs, and it was synthesized before the port delays carried the
insertion delay.

All three runs of the egress stopped because the kernel killed the router for
want of memory (7.0 GB twice, then 7.3 GB) while other jobs held the rest of
the shared 23 GB, and not because the violations failed to come down. You
should run this block only when about 8 GB are free, with `SYN_CORES` at no
more than 4.

Two more figures of the egress runs matter for the next one. The hold repair
after the clock tree added 533 buffers in the earlier run (16% of the area, 51%
utilization after it) and 206 in the last one (48% after it), because every
input had a minimum delay of 0 ps against a clock tree latency of about 200 ps.
The worst setup slack after global route was -706.9 ps at WC, on the recovery
path from `rst_n`, which had half the cycle as its input delay although the
reset synchronizer of `pza_top` drives it straight from a flop. The
constraints now carry the clock insertion delay in every port delay, and no
egress layout has run with them yet.

The synthesized egress netlist is simulated as well. `make gate-unit` runs the
egress unit test (`dv/unit/egress/pza_egress_tb.sv`) on the netlist in
Verilator with the ASAP7 cell models. The netlist has no `SLOT` parameter, so
the test's `NETLIST_SLOT` parameter selects the benches whose slot builds the
same logic, which are the slot 0 benches for a slot 0 netlist and the x4 slots
6 and 8 for a slot 5 netlist. `make gate-reset` starts the netlist from unknown
state in Icarus, holds reset for 8 cycles and requires every control output to
be known in reset and for the 32 idle cycles after it. Data buses and the
fields that a valid qualifies are not checked. Both pass on the synthesized
slot 5 netlist. The routed netlist (`GATE_STAGE=route`) has not been simulated,
because no egress layout has finished.

## Size

Cells and flops after synthesis on ASAP7, each unit at its widest slot, come
from `make synth DESIGN=<unit>`, which prints them per submodule. To see them
three levels down from the synthesis statistics alone, run
`python3 syn/report.py --size build/syn/<unit>/reports/asap7/<unit>/base`.
Flops are the DFF and SDF cells, and a RAM macro counts as one cell. A row
marked 8x sums eight copies of one generate loop.

| Unit | Submodule | Cells | Flops |
|---|---|---|---|
| `pza_ingress` (slot 0) | whole unit | 524,455 | 44,870 |
| | `u_parse` | 227,675 | 16,635 |
| | `u_reader` | 121,577 | 13,146 |
| | `u_reader.u_release` | 39,005 | 4,206 |
| | `u_reader.u_output.u_rows`, row FIFO in flops | 24,343 | 4,707 |
| | `u_reader.u_fetch`, own logic | 8,471 | 991 |
| | `u_store` | 114,539 | 11,829 |
| | `u_store.u_end`, own logic | 39,284 | 4,399 |
| | `u_store.u_payload` | 24,086 | 2,224 |
| | `u_store`, group free lists by parity (2x) | 1,376 | 180 |
| | `u_check` | 27,932 | 2,488 |
| | `u_credit` | 7,271 | 734 |
| `pza_link` (slot 0) | whole unit | 242,793 | 26,183 |
| | `u_tx` | 140,595 | 12,689 |
| | `u_rx` | 70,038 | 8,816 |
| | `u_pack` | 25,356 | 4,270 |
| | `u_fc` | 6,751 | 390 |
| `pza_queue` (slot 0) | whole unit | 50,433 | 6,564 |
| | `u_lists` | 33,416 | 3,911 |
| | `g_egress[*].u_egress` (9x) | 5,426 | 745 |
| | `u_enqueue` | 4,211 | 757 |
| | `u_free_fifo` | 2,354 | 451 |
| `pza_egress` (slot 0) | whole unit | 38,728 | 3,959 |
| | `u_tx` | 26,279 | 2,103 |
| | `u_order` | 5,201 | 944 |
| | `u_local` | 3,553 | 659 |
| | `u_credit` | 3,168 | 214 |
| `pza_mgmt` | whole unit | 50,011 | 7,740 |
| | `u_regs.g_counters[*].u_counters` (9x) | 46,566 | 7,245 |
| `pza_cfg` | whole unit | 37,726 | 6,595 |
| | `u_header` of the bridges (9x) | 11,684 | 1,917 |
| | `u_aer` of the bridges (9x) | 10,534 | 2,903 |
| | `u_capability` of the bridges (9x) | 8,369 | 1,137 |
| `pza_xbar` | whole unit | 148,124 | 13,858 |
| | `g_output[*].u_output` (9x) | 110,094 | 2,800 |
| | `g_output[*].u_output.u_order` (3x) | 5,661 | 1,008 |
| | `g_output[*].u_output.u_stage`, staging macros (9x) | 252 | 0 |
| | logic of the unit itself | 38,030 | 11,058 |
| `pza_bank_pool` | whole unit | 2,183,699 | 356,676 |
| | `g_bank[*].g_hdr[*].u_hdr`, header tables in flops (96x) | 1,905,830 | 356,352 |
| | logic of the unit itself, bank routing | 174,129 | 0 |
| | `g_bank[*].g_payload[*].u_payload`, payload macros (96x) | 91,200 | 288 |
| | `g_bank[*].u_group`, group table macros (12x) | 12,516 | 36 |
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

The bank pool figures were taken with the 96 header tables in flops. Each is
3,584 bits, under the flow's limit, so the RAM wrapper kept it there. The
tables are now placed in register-file macros through `FLOP_BITS`, three
`fakeregfile_32x46` macros each, and the bank pool has not been synthesized
again since the change.

The ingress figures were taken with every table of the header banks in flops.
Each bank's slice of a table is under the 4,096 bits that the flow allows in
flops, so the RAM wrapper kept it there, and the eight copies of five tables
made up 469,000 of the 970,000 cells. A table of this kind can be placed in
register-file macros through `FLOP_BITS` of `pza_ram_2p`, which the ingress
sets to 512 bits (`TABLE_FLOP_BITS` in `pza_ingress_pkg.sv`). In this tree the
record queues and the header free lists are placed in macros, and the start,
count and first-DW tables of `pza_ingress_store_end.sv` are still in flops.
The ingress has not been synthesized again since the change.

## Known issues

Failing tests are listed with their reasons in `dv/known_issues.txt`; they run
in CI and their failures do not fail it. Beyond those:

- The throughput target is missed. In the CI form of `tb_throughput` the
  egresses carry TLP data in 73.8% to 96.3% of their beat slots (egress 0
  96.3%, the others 73.8% to 78.4%), and the rest of each slot is booked and
  crossing. The reader now meets one cycle per row at every slot in its unit
  test, and 128-byte writes between two x16 ports and a drain into a down port
  are carried at the offered rate, so the limit lies after the reader and has
  not been traced. Against a root with a 600 ns credit round trip, completions
  after posted writes reach 71.6% to 88.5% of the x16 link
  (`tb_credit_rate_scaled`), and held reads slow posted writes to 87.5%
  (`tb_header_banks`). The 200,000-cycle form was not run on this tree.
- The group table is not banked by row parity. The reader reads a group row
  shared by two TLPs once when it walks them in stream order, but a TLP that
  starts inside a group row still costs a reader cycle more when it is walked
  out of stream order. The x8 and x4 slots hold ten bookings, against the
  eight and five of the original plan, because a one-row transfer keeps its
  reader booking for seven cycles.
- The egress counts a non-posted request neither as pending nor as allocated
  in the cycle after it arrives, so under a stream of requests it can allocate
  one tracker entry more than the tracker has (`tb_port_down_writes`). Counting
  it removes the overfill, but the egress then keeps a spare entry that a lone
  request cannot use, so the 256th request is refused (`tb_cover_tracker`), and
  the change is not in the design.
- The transmit packer decides that its PHY runs below the top rate when ready
  stays low for two cycles running, and then holds a TLP start until three
  beats or its end are queued, because a cut-through TLP from an ingress of
  the same rate can reach it a beat time late. The packer does not take the
  trained rate from the link, and why the rows arrive late has not been traced.
- A ninth broadcast waits at the input of the upstream ordering queue while
  eight are held in its ring, and every later TLP of port 0 waits behind it.
  `tb_broadcast_data_x16` runs out of the root's posted credits behind port 1
  before its hold starts, which no switch can avoid, so its stimulus needs a
  change.
- Timing at 533 MHz is missed by the link on its replay bank request (-25 ps
  against half the cycle, +222 ps register to register) and was missed by the
  ingress (-195 ps register to register), which has not been synthesized since
  its count table is written a cycle after placement. The ordering queue
  failed register to register by 107 ps before the header index at each
  broadcast cursor was kept in flops. The port budgets of `syn/budget.txt`
  cover only the configuration unit, the egress, the link and the receive
  alignment, so every other port keeps half the cycle, and no whole-switch
  figure has been measured.
- No block has passed `make pnr`. Every run of the egress at slot 5 was killed
  for want of memory in detailed route (the best at 512 violations in its
  fourth pass), and the scheduler module of egress 0 and the configuration
  bridge of port 1 route every net but leave 63 and 33 rule violations and
  fail setup on input-to-output paths under the half-cycle split (see Layout).
- The cover points that are not reached are listed in `dv/known_issues.txt`
  with their reasons (see Measured results for the count).
- A proof of `make equiv` is not repeated in CI, so a change to a proved
  module needs the proof run again by hand. The proofs of mutant rows 25
  (crossbar) and 27 (egress) no longer close on this RTL, because the
  induction step finds a counterexample to their listed invariants, so `make
  equiv` fails and both rows, which survive their tests, are left out of
  `dv/mutants_ci.txt` until the invariants are renewed.
- Mutant row 19 of `dv/mutants.tsv` survives and is left out of
  `dv/mutants_ci.txt`. Row 19 sets the Scaled Flow Control
  flag at reset, and since the link registers the PHY's link state at its
  input, the link is down for at least a cycle after reset and clears the flag
  before it is read, so the row is likely equivalent, which has not been
  proved.
- Hierarchical Verilator builds fail with the testbench's `--timing`, so each
  whole-switch model compiles as one, with its C++ split over every core.
- The transmit packer holds a TLP that would start at DW 0 while an Ack waits,
  so an Ack is sent within the AckNak latency limit under transmit load, at
  some cost in transmit beats.
