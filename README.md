# Monzonite-PP

Monzonite-PP is the port packet processor of one port of a satellite's onboard
cell switch, written in SystemVerilog. It takes IPv4 and IPv6 packets from the
beam modems at 10 Gb/s, cells from a 16-port switch fabric at 2:1 speedup, and
packets from the application processor, buffers every packet in two channels of
external DRAM, classifies the first 128 bytes, and schedules the packets back
out to the fabric, the beams and the processor. Everything runs on one 80 MHz
clock.

```
 line in ──┐                                              ┌── line out
 fabric in ┼─► reassembly ──► resolution ──► queue ──► line / fabric ─► output ──┼── fabric out
 proc in ──┘       │            │   ▲        manager    schedulers    segmentation └── proc out
                   │            ▼   │           │                         │   ▲
                   │         route lookup,      │                         │   │
                   │         exact match,       │                         │   │
                   │         general filter     │                         │   │
                   ▼                            ▼                         ▼   │
             buffer manager ◄──── releases ─────┴─────────────────────────┘   │
                   │                                                          │
                   └──────────► memory port ◄─────────────────────────────────┘
                                 │      │
                             DRAM ch 0  DRAM ch 1         control, statistics: AXI4-Lite, interrupt
```

## What works now

- The unicast path end to end: line packets through route lookup to a VOQ and
  out as fabric cells, fabric cells to a best-effort queue and out on the line,
  and processor traffic both ways, at the default build with full route tables
  and at the reduced builds.
- Reassembly of 256 line contexts, 16 x 8 fabric contexts and one processor
  context, with length, header, sequence and time-out checks from one shared
  time-out scan, at one line beat and one fabric cell per cycle.
- The chunked buffer with per-channel free-list caches spilling to and filling
  from DRAM rings, copy counts and chain release.
- The memory port with 32 reads in flight per channel and a reorder buffer.
- Tree Bitmap route lookup for IPv4 and IPv6 with live updates.
- Exact match of 4K IPv4 and IPv6 5-tuple flows in 8K buckets with ingress and
  egress valid bits, four entry banks, and 64-bit packet and byte counters per
  flow that never lose a hit.
- The general filter: 256 rules of prefix, range, exact and wildcard fields
  matched by field decomposition, the best exclusive and the best monitor
  match at one lookup per cycle, and double-banked tables swapped between
  packets.
- Resolution of route, exact-match and filter results by priority, monitor
  copies, and 1K multicast groups of up to 16 copies, one copy per cycle.
- The queue manager with one enqueue and one dequeue per cycle, admission,
  best-effort push-out, VOQ backlog reports, the lengths of the first three
  packets of every reserved flow with join events and the third length in each
  dequeue answer, and queues marked broken when their state word is
  uncorrectable, so that the damage stays in that queue.
- The line scheduler: 256 token-bucket interface shapers brought up to date
  at every visit from the cycles elapsed times the rate, SCFQ over each
  interface's reserved flows and its best-effort aggregate through a
  three-level calendar with a second bank for the next span, with each
  reserved flow put back at once from the lengths held ahead, byte deficit
  round robin among each interface's four
  best-effort queues, quanta between interfaces that follow the shaper rates,
  and the processor port's outstanding-packet window.
- The fabric scheduler: bursts of two VOQs in flight under credits, parking and resume, VOQ pacing
  charged in fabric slots and cell padding, the rate exchange by control cells
  every 256 cycles with one credit kept per destination for them, the
  rate allocator, which counts silent and deaf inputs at their base rates, one
  rate set held in the control cells until every input whose rate fell has
  echoed it however long the echoes take, highest rates and bases raised only
  by released sets, bases taken from reservations that the output has
  acknowledged by report number, the last four sets sent and their bases and
  the reported backlogs kept in RAM,
  the restart of the exchange from zero after a port's reset, and its VOQ
  reservations as a table of the window.
- The control block: register window, table-update queue with barriers to
  every table owner, a statistics engine with 64-bit port counters and the
  units' drop, discard and error counters (with their bytes where the unit
  knows the length), and SECDED on every RAM with scrub and error injection.

The known-issues list (`doc/known_issues.rst`) gives every missing feature,
missed target, failing test and known weakness. Among them: the line output at
the default build carries 6.48 to 7.40 Gb/s of 10 at 64 to 129 bytes with every
table full, 4.32 Gb/s with 64-byte packets spread over every interface, and
by the line scheduler's rules about 2 Gb/s when each interface holds one
64-byte packet, because a turn ends only once its dequeue answers have returned; reserved flows
end up to 2.04 allowances from their share where exact SCFQ reaches 2.02, and
SCFQ itself allows up to 7.65 for the largest of 64 flows; the line scheduler's calendar
carries out one command at a time and makes one decision per 5.6 to 8.1 cycles
with reserved flows against 4.1 (the lengths held ahead are built, the
pipelined stages and background moves are not); reassembly holds about 76,000
registers against 30,000, mostly in its write queues, commit entries and processor path; the reference model
predicts push-outs and packet-limit discards only where a test holds the
congested queues still, and the line-rate tests keep every copy on the side
of the block its packet was headed for; formal proofs cover
the library FIFOs, the picker, the SECDED codec and the descriptor free list,
and, for 18 to 56 cycles only, chunk ownership in a buffer manager channel,
queue order, old-or-new route answers and the fabric scheduler's progress,
and the allocator's released sets only at 2-bit widths, while the line
scheduler's progress and reassembly's commit rules are checked in simulation
only; and nine units of thirteen have been laid out.

## Using it

| Path | Contents |
|---|---|
| `rtl/` | The design, one folder per unit, with `.f` file lists (`rtl/mzp_top.f` is the whole design) |
| `dv/` | Unit benches, the top-level environment and reference model, test inputs, mutants and protocol models |
| `doc/` | `interface.rst` (ports, formats, registers, behaviour), `design_review.rst`, `known_issues.rst`, `verification.rst` (the top-level testbench) |
| `sw/mzp_regs.h` | The register header, generated by `sw/gen_regs.py` from `doc/regs/*.csv` |
| `syn/` | Timing constraints and the layout configuration |
| `tools/` | The commands of the simulator, synthesis, layout and equivalence tools, with their versions |

The test command is `make ci`, which CI runs through `.ci/run`. It checks the
test runner's verdicts on fake tests, then runs lint and elaboration of every
shipped build, the formal proofs, every registered test once, coverage and the
mutants, in one pool of jobs sized from the cores that it may use (`nproc`).
`make regress` runs the same checks with every seed of every test in each
simulator that the test names, and is run outside CI before a release.
`make test T="name ..."` runs the named tests on every seed in both simulators. `make model` runs the Murphi protocol models, and `make synth` and
`make pnr` run synthesis and the unit-by-unit layout. Regenerating the packet
templates in `dv/tests/cases/` needs the Python package scapy.

| Tests | `make ci` | `make regress` |
|---|---|---|
| Unit benches (`dv/<unit>/`) at their own sizes | first seed, in Verilator, which gives the line and branch coverage | every seed, in the simulator and Verilator |
| Unit benches at other sizes (`tb_reasm_default`, `tb_qm_default`, `tb_fabsched_xchg32`, `tb_gfilter_rules64` and `_rules512`) | first seed, in the simulator | every seed, in the simulator and Verilator |
| Unit tests of the control block at the top (`ctrl_top_*`, `ctrl_stats_top`) | first seed, in the simulator | every seed, in the simulator |
| Top level, reduced build (`tb_top`) | first seed, in Verilator where the test runs there | every seed, in the simulator and Verilator where the test names both |
| Top level, default build (`tb_top_default`), and the agents' test | first seed, in the simulator | every seed, in the simulator and Verilator where the test names both |
| Top level at the other sizes (the tops `tb_top_if16`, `_ports4`, `_ports32`, `_flows1k`, `_flows16k`, `_rules64` and `_rules512`) | first seed, in the simulator | every seed, in the simulator |

A test can name another simulator for CI (`NAME_CI_SIMULATOR`). A run of a known failure
counts as `XFAIL` only where every FAIL line in its log matches an entry of
`dv/known_failures.txt` for its test and simulator. Any other failure of the test fails the
check, as does a run that reaches its time limit or cannot start and a build that fails.

## Measured results

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Default build, every table full (routes, flows, rules, groups), 1,500 and 9,216 bytes, a mix, IPv6 from 100 bytes | 10 Gb/s in and out, no loss | 9.52 to 11.46 Gb/s out on the line and to the fabric with the monitor copies, each output ending within 471 cycles of the last input, every copy predicted | `make test T="top_full_line_1500 top_full_line_9216 top_full_line_mixed top_full_line_v6"` |
| Default build, every table full, 64, 65 and 129 bytes | 10 Gb/s, no loss | line out 6.48, 6.52 and 7.40 Gb/s (missed), ending 12,280, 12,238 and 5,802 cycles after the input; fabric out 8.85 Gb/s at 64 bytes, with the last packet out 899 cycles after the input ended | `make test T="top_full_line_64 top_full_line_65 top_full_line_129"` |
| Default build, 64-byte packets from the fabric spread over the 256 interfaces beside 64-byte line input, no shapers | 10 Gb/s, no loss | no loss, line out 4.32 and 4.33 Gb/s (missed), ending 9,204 and 9,214 cycles after a 10 Gb/s server fed by the same cells; 10.02 and 9.98 Gb/s with every packet for one interface | `make test T="top_full_spread_64 top_full_one_if_64"` |
| Reduced build, line in, 64 and 65-byte packets | 10 Gb/s, no loss | 10.00 Gb/s line and fabric input, every packet predicted | `make test T="top_unicast_64 top_unicast_65"` |
| Header path, 64-byte packets on the line and from the fabric | 0.49 packets per cycle | 0.479 carried of 0.488 offered in the simulator, 0.478 in Verilator (missed), held by the line output | `make test T=top_review_header_rate` |
| Header path with a monitor filter on 1 packet in 20 | 0.49 packets per cycle | 0.504 offered, no loss; copies left at 0.426 per cycle of 0.457 due in the steady window, the rest after the input ends | `make test T=top_class_header_rate` |
| Reserved flows, 64 spread 1,000:1 on a saturated 2.5 Gb/s interface, 200,000 cycles, line scheduler bench | within the allowance, the larger of 0.5% of the reservation and the largest packet that the interface carries | 1.226 of that allowance on flow 0 (missed), the same as exact SCFQ on the same service | `make test T=linesched_reserved` |
| The same at the top level, default build | within the same allowance | 1.074 of that allowance in the simulator, where exact SCFQ on the same arrivals reaches 1.262 (0.931 before the testbench's packets changed); 1.539 in Verilator, where exact SCFQ reaches 1.015 (missed) | `make test T=top_sched_reserved` |
| 32 flows spread 1,000:1 on a 2.5 Gb/s interface, 50,000 cycles, reduced build | within the same allowance | 2.037 of that allowance on the worst flow in both simulators, where exact SCFQ on the same arrivals reaches 2.022 (missed); SCFQ's fairness bound for the largest flow is 7.39 | `make test T=top_sched_reserved32` |
| Interface shapers, 1 Mb/s to 10 Gb/s, line scheduler bench | 0.05% plus one packet | 0.0124%, and within the allowance at 1 Mb/s to 10 Gb/s with 64 to 9,216-byte packets and a burst of one maximum packet | `make test T="linesched_shaper linesched_shaper_exact"` |
| Interface shaper at the top level, 4 Mb/s, 100 Mb/s and 5 Gb/s, 64 to 1,500-byte packets | 0.05% plus one packet | 0.029 of that allowance over the window, 0.222 at any departure | `make test T=top_sched_shaper` |
| Fabric rates against a double-precision computation | within 2^-12 of capacity | 0.29 x 2^-12, no set past capacity | `make test T="fabsched_alloc fabsched_alloc32"` |
| Rate allocation pass | within the 256-cycle period | 177 cycles at 16 ports, 193 at 32 | `make test T="fabsched_alloc fabsched_alloc32"` |
| Rate sets with backlogs that drift by 0.97 to 1.03 each period, 160 periods, reduced build | a new allocation reaches its input within a few periods, applied rates never past capacity | every allocation taken within 4 periods, 54 sets released, at most 25,794 of 25,803 applied; with 2% of the control cells lost, within 7 periods | `make test T="top_xchg_drift top_xchg_drawn top_xchg_drift_loss"` |
| The same with the block's control cells crossing in 800 to 1,200 cycles | the same, for any crossing up to the specification's 16 periods | 24 sets released, never more than 6 periods apart, every allocation taken within 12 periods, at most 31,221 of 31,232 applied | `make test T=top_xchg_slow` |
| The same at the fabric scheduler bench, 16 ports | the same | a newly backlogged VOQ applies a rate 5 periods after the snapshot that holds its backlog (8 with 10% of cells lost, 11 with cells crossing in 800 to 1,200 cycles, 18 with 3,840 to 4,096), at most 28,106 of 28,160 applied | `make test T="fabsched_drift fabsched_drift_loss fabsched_drift_slow fabsched_drift_slow16"` |
| Inputs fallen silent after swapping oversubscribed reservations, and a reservation raised in reports that are lost | no set and no sum of applied rates past capacity | every released set within capacity (largest 31,232 of 31,232, and 28,160 of 28,160 at the default build), and the block as an input falls back to its acknowledged base | `make test T="top_xchg_swap top_xchg_swap_default top_xchg_lost_raise fabsched_swap_silent fabsched_lost_raise"` |
| Live route, flow, filter and multicast updates under 10 Gb/s | old or new answer, never a mix | 14,611 packets checked in five tests, none refused | `make test T="top_upd_route top_upd_route_walks top_upd_class top_upd_barrier top_upd_route_default"` |
| Route lookup, IPv6 /128 tables, window busy | 1 per 6.4 cycles | 1 per 6.01 cycles | `make test T=route_rate` |
| Route lookup, IPv4 /32 tables, window busy | 1 per 4 cycles | 1 per 1.20 cycles | `make test T=route_rate` |
| Exact match, chain position 4 | 0.5 lookups per cycle | 0.665 | `make test T=exact_rate` |
| General filter, 256 rules | 1 lookup per cycle | 1.000, 1.026 with the window busy | `make test T=gfilter_rate` |
| Resolution, copies of 16-copy groups | 1 per cycle | 1.000 | `make test T=resolve_copyrate` |
| Queue manager, enqueues and dequeues | 1 each per cycle | 1.000 each per cycle | `make test T=qm_sustained` |
| Reassembly, line beats | 1 per cycle | 4,000 beats in 4,001 cycles | `make test T=reasm_line_rate` |
| Reassembly, fabric cells | 1 per cycle | 10,316 cells in 10,316 cycles | `make test T=reasm_cell_rate_long` |
| Memory port, chunk writes on both ports | 2 beats per cycle | 2.00 | `make test T=memport_throughput` |
| Output segmentation, line, 65-byte packets | 1 per 4.16 cycles | 1 per 3.00 to 3.06 cycles | `make test T=oseg_rate` |
| Output segmentation, fabric, four destinations | 1 cell per cycle under credits | 0.95 to 0.97 cells per cycle | `make test T=oseg_fabfour` |
| Line scheduler, one best-effort queue, dequeues answered in six cycles | 1 decision per 3 cycles | 1 per 2.77 cycles | `make test T=linesched_rate` |
| Line scheduler, every queue in use, weighted aggregates and reserved flows | 1 decision per 4.1 cycles | 1 per 8.05 cycles (missed) | `make test T=linesched_decision_weighted SIMULATORS=sim` |
| Line scheduler, one interface at 10 Gb/s: 64 reserved flows spread 1,000:1 with the aggregate, 63 equal light flows, one best-effort queue | 1 decision per 4.1 cycles | 1 per 7.42, 5.61 (both missed) and 2.78 cycles | `make test T="linesched_decision_one_if linesched_light63 linesched_be_one_queue" SIMULATORS=sim` |
| Fabric scheduler, one-packet bursts over 128 VOQs, dequeues answered in six cycles as the queue manager does | 1 burst per 4.1 cycles | 1 per 4.00 cycles (3.50 with a five-cycle answer) | `make test T="fabsched_spread6 fabsched_spread"` |
| Statistics, port-like load | no lost update | 2.2 updates per cycle, none lost | `make test T=ctrl_stats_burst` |
| Statistics, all 80 unit counters every cycle | no lost event | none lost | `make test T=ctrl_stats_events` |
| Scrub pass of a 65,536-word RAM | stated time | 4,194,309 cycles (52.4 ms) | `make test T=ctrl_scrub_cover` |
| Clock, each unit alone at the default build, slow corner | 80 MHz | met by every unit measured, by 0.01 to 0.80 ns | `make synth-unit-<unit>` |
| Clock, whole block at the default build, slow corner | 80 MHz | met by 0.070 ns (1,893,146 cells, 322,972 registers), checked from the reports, which fail the target on negative slack or a relaxed clock | `make synth` |
| Reassembly size | at most 30,000 registers | 480,071 cells, 76,126 registers (missed) | `make synth-unit-reasm` |
| Line and branch coverage of the RTL over the Verilator runs of `make ci` (every top but the default-build top and the unit benches at other sizes) | 90% each | lines 98.9% (8,325 of 8,421), branches 99.0% (7,726 of 7,804) | `make ci` |
| Cover points of the test plan, over the same runs | every point hit or excluded with a reason | 56 of 56 covered, two bins excluded | `make ci` |
| Mutants | every one killed, proved equivalent or waived with a reason | 41 killed, 3 proved equivalent, 2 waived of 46 | `make mutants` |
| Whole CI run (`.ci/run`, a clean clone with an empty `HOME`) on 8 cores | 30 minutes | 1,270 s (21.2 minutes), 6,733 s of CPU for 319 test runs, 21 Verilator builds and 12 proofs, on a machine shared with one other job for its first minutes | `make ci` through `.ci/run` |
| The same on two cores (`taskset -c 0,1`) | 100 minutes | 3,960 s (66 minutes) and 7,503 s of CPU on an earlier commit with 262 test runs and 21 Verilator builds; the present run's 6,733 s of CPU were not timed on two cores | `taskset -c 0,1 .ci/run` |
| Mutants stage time | about 8 minutes on 8 cores, 25 on 2 | 60 s with 8 jobs in the 8-core run above and 150 s with 2 in the earlier two-core run, with the decided proofs kept | `make mutants` |
| Formal proofs of the FIFOs, picker, codec, descriptor free list, buffer manager channel, queue order, route updates, allocator sets and fabric scheduler progress | every job passes | 12 of 12, bounded at 16 to 56 cycles but two, in 350 s of CPU one job at a time on a loaded machine | `make formal` |
| Longer formal proofs (allocator sets at two ports, queue order to 32 cycles) | every job passes | 2 of 2 before the allocator's backlogs moved to RAM, bounded at 50 and 32 cycles, 105 s and 190 s of CPU; the allocator job, now 64 cycles, not run since | `make formal-long`, also run by `make regress` |
| Routed netlist of each laid-out unit equal to its RTL | proved | proved for route, ctrl, bufmgr, stats, linesched, oseg, resolve, fabsched and memport: routed against synthesized netlist register by register in 4 to 17 s, synthesized netlist against RTL after reset in 38 to 595 s | `make pnr-equiv-<unit>` |
| Full-size netlist from X in the simulator, top-level register and initialization tests | pass, every control output known after reset | both passed, 105 s and 61 s wall on a loaded machine (1,893,146 cells, 322,972 registers) | `make synth`, then `make synth-sim` and `make synth-sim SYNTH_SIM_TEST=init` |

### Layout

Each unit is placed and routed alone at 80 MHz, at the slow (1.08 V, 125 C) and fast (1.32 V,
-40 C) corners, from the unit constraints and the one layout configuration in `syn/`. Every unit is
past 40,000 cells at the full size, so every run uses the reduced build (`MZP_BUILD_SMALL`: 16
interfaces, 4 fabric ports, 1,024 flows, 64 rules, 4,096 chunks and descriptors) behind a wrapper
in `syn/`, except statistics, which takes no build parameters and is laid out at its full size
(71,933 cells after synthesis). The targets are every net routed, no router DRC violation and no negative setup or
hold slack at either corner. Cells are the logic cells after layout (buffers and clock tree
included, fill and tap cells not), and areas are in mm². `make pnr-report` prints these rows from
the sign-off reports. Units without a row were not laid out (see `doc/known_issues.rst`).

| Unit | Size | Cells | Macros | Cell and macro area in die area, mm² | Setup slack, slow / fast, ns | Hold slack, slow / fast, ns | Measured by |
|---|---|---|---|---|---|---|---|
| route | reduced | 60,745 | 39 | 11.01 in 15.96 | +2.35 / +5.16 | +0.33 / +0.11 | `make pnr-route` |
| ctrl | reduced | 61,838 | 0 | 0.94 in 2.49 | +4.91 / +5.70 | +0.28 / +0.19 | `make pnr-ctrl` |
| bufmgr | reduced | 63,793 | 8 | 2.67 in 6.28 | +1.72 / +4.36 | +0.29 / +0.19 | `make pnr-bufmgr` |
| stats | full | 106,459 | 20 | 4.63 in 10.88 | +1.60 / +6.49 | +0.29 / +0.08 | `make pnr-stats` |
| linesched | reduced | 106,691 | 38 | 4.60 in 11.04 | +0.75 / +4.70 | +0.26 / +0.11 | `make pnr-linesched` |
| oseg | reduced | 141,574 | 10 | 2.69 in 5.75 | +0.49 / +3.92 | +0.14 / +0.15 | `make pnr-oseg` |
| resolve | reduced | 144,111 | 26 | 4.47 in 8.77 | +2.23 / +4.72 | +0.22 / +0.09 | `make pnr-resolve` |
| fabsched | reduced | 174,564 | 4 | 2.92 in 6.76 | +0.75 / +5.03 | +0.44 / +0.27 | `make pnr-fabsched` |
| memport | reduced | 199,291 | 34 | 6.17 in 19.36 | +0.34 / +4.17 | +0.20 / +0.08 | `make pnr-memport` |

Every unit laid out had every net routed and no router DRC violation.

See `tools/README.rst` for which tool runs each step.
