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
| Lane map and memory bank pool, per strap | `rtl/pza_lane_map.sv`, `rtl/pza_bank_pool.sv` | top-level tests at x16 |
| Data link layer: sequence numbers, LCRC lanes, Ack/Nak with coalescing, replay buffer, replay timer and REPLAY_NUM rollover, InitFC/UpdateFC, Scaled Flow Control, PM_Enter_L1 | `rtl/link/` | 49 tests of its own (`dv/link`), Ack/Nak models (`model/`) |
| Ingress: wire-rate header and payload store in 16-byte granules, header checks, routing, configuration write commit, credit pool with floors and lending | `rtl/ingress/` | `ingress_unit`, top-level main path |
| Ordering queues: linked queues per egress and class, posted stamps, RO, IDO, broadcast list, UR answers, drain | `rtl/queue/` | `pza_queue_tb` |
| Fabric scheduler: RTS/CTS trees of two-input round-robin cells, accept trees, pipelined credit eligibility, class hold | `rtl/sched/` | `pza_sched_tb`, proofs in `formal/sched` |
| Crossbar with output staging and width conversion | `rtl/xbar/` | `xbar_unit` |
| Egress: partner credits, local TLP queue, INTx aggregation, tracker allocation, port-down stop | `rtl/egress/` | `egress_unit` |
| Configuration: nine Type 1 bridges with PM, MSI, PCI Express with Slot registers and AER, routing table | `rtl/cfg/` | `pza_cfg_tb`, top-level enumeration |
| Hot-plug and containment: port-down causes, drain, 256-entry trackers with completer-abort sweep and age-out | `rtl/hotplug/` | `hotplug_unit_x16`, `hotplug_unit_x4`, proofs in `formal/tracker` |
| Management: APB with crossing into `clk`, containment controls, counters | `rtl/mgmt/` | `mgmt_unit_x16`, `mgmt_unit_x4`, `mgmt_unit_fast_pclk` |

The whole switch runs end to end at the x16 strap. In `tb_main_x16` the root
enumerates it through Type 0 and Type 1 configuration requests, then memory
writes, reads and completions cross between the upstream port and both
downstream ports, peer to peer, with unsupported, poisoned and malformed
requests, small partner credits and random Ack delays, all checked by the
scoreboard against the reference model. `tb_ordering`, `tb_link_faults`,
`tb_window_move`, `tb_surprise_down`, `tb_hotplug` and `tb_main_x16_scaled`
pass as well. The other top-level tests
are known issues.

## Using it

| Command | What it does |
|---|---|
| `make ci` | The test command: vectors check, lint, test, elab and mutants, as CI runs them |
| `bash .ci/run` | Installs what is missing (Debian packages, a Python environment with cocotbext-pcie) and runs `make ci` |
| `make lint` | Verilator `-Wall` and slang on every shipped build (`rtl/lib.f`, `rtl/link.f`, `rtl/pza.f`) |
| `make test` | Every registered test, on fixed seeds, assertions on, random initial state |
| `make test.NAME` | One test, for example `make test.tb_main_x16` |
| `make elab` | Yosys elaboration of every build, failing on latches, loops and undriven or multiply driven nets |
| `make mutants` | The deliberate test bugs of `dv/mutants.tsv`, each applied to a copy of the RTL |
| `make model` | The Ack/Nak models with rumur (outside CI) |
| `make vectors` | Regenerates the cocotbext-pcie reference vectors in `dv/tests/cases` |
| `make synth DESIGN=pza_queue` | OpenROAD flow synthesis and OpenSTA timing of one unit or of `pza_top` (outside CI) |

## Measured results

| Figure | Value | Target | Make target |
|---|---|---|---|
| Idle latency, 64-byte write x16 to x16, first beat in to first beat out | 36 cycles | 40 cycles | `make test.tb_latency` |
| Ack/Nak model, 2-bit sequence numbers, 2 stored TLPs | 922,208 states, no error | | `make model` |
| Ack/Nak pipeline model, two TLP ends per beat | 656,678 states, no error | | `make model` |
| Scheduler tree, wait of a held request | at most 9 grants, proved unbounded (abc pdr) | 9 grants | `sby` in `formal/sched` |

Pre-placement timing of single units at 533 MHz, ASAP7 slow corner (WC), from
`make synth DESIGN=<unit>`. Each unit alone gets half the cycle on each side of
its ports, so paths from an input to an output fail by construction; the
register-to-register figure is the one that counts.

| Unit | Cells | Worst slack, all paths | Worst slack, register to register |
|---|---|---|---|
| `pza_ingress` (slot 0) | 794,600 | -23,740 ps | -1,737 ps |
| `pza_queue` (slot 0) | 41,714 | -851 ps | -134 ps |
| `pza_sched` | 67,459 | -576 ps | +242 ps |
| `pza_egress` (slot 0) | 19,905 | -463 ps | +215 ps |
| `pza_cfg` | 40,223 | -191 ps | +935 ps |
| `pza_mgmt` | 49,382 | +648 ps | +1,134 ps |

The crossbar, link layer and hot-plug units and the whole switch have no
timing figure yet.

## Known issues

Failing tests are listed with their reasons in `dv/known_issues.txt`; they run
in CI and their failures do not fail it. Beyond those:

- The throughput and containment targets have not been measured on the RTL yet
  (`tb_throughput` and `tb_containment` fail earlier).
- The link layer starts each transmitted TLP in a new beat, so a 256-byte write
  takes 3 beats where the wire needs 2.19. The throughput target is at risk.
- The idle latency split into cut-through, queuing and fabric delay is not
  visible at the ports and is not reported.
- Credits: a class is held to 127 headers and 2,047 data credits outstanding,
  below the 600 ns round trip at x16. That is the limit without Scaled Flow
  Control, and the ingress applies it with Scaled Flow Control too, because it
  cannot see the outcome of the Data Link Feature exchange yet.
  A class that stops while holding its largest share strands those credits
  (design review R19).
- The crossbar output staging is built from flops, not a two-port RAM, because
  several packets can land rows in one output in the same cycle. Synthesis of
  the crossbar infers memories over 4,096 bits and stops.
- Timing at 533 MHz is missed. The ingress misses by 1,737 ps register to
  register (header allocation over the eight banks in one cycle) and is far
  larger than planned (794,600 cells for one x16 slot); a reset net reaches
  data pins because a parse register is only partly reset. `pza_queue` misses
  by 134 ps. The crossbar, link layer, hot-plug unit and whole switch have not
  been synthesized.
- Compiling the whole-switch simulation model takes 10 to 20 minutes, so CI
  takes far longer than ten minutes.
- Coverage, formal proofs in CI and `make pnr` are not built yet.
- The ingress has no VGA or ISA decode, and I/O routing is untested.
  `pza_ingress_reader.sv` and `pza_ingress_store.sv` exceed 600 lines.
- The configuration unit does not set Master Data Parity Error for a poisoned
  request it sends.
- The link layer's Ack latency against the AckNak limit is not tested.
