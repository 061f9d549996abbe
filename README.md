# Rockledge-SCD

Rockledge-SCD is a streaming surface-code decoder for four rotated-surface-code patches of odd distance
3 to 15. It turns 1 µs syndrome rounds into Pauli-frame updates by weighted union-find over sliding
windows of 2d rounds, in one 384 MHz clock domain on ASAP7. Work follows the detection events: every
unit has its own clock gate, and nothing sweeps the lattice per round.

```
 syndrome AXIS 64b     +---------+   +------------+   +----------------+
 --------------------->| ingress |-->| defect     |-->| window manager |--- X jobs --> [ lane X ] --+
   TUSER patch, round  | round   |   | compressor |   | rings, cuts,   |--- Z jobs --> [ lane Z ] --+
                       | buffer  |   +------------+   | job lists      |<-- cut toggles -----------+
                       +---------+                    +----------------+                           |
                                                                                                   v
 lane = predecoder -> cluster growth engine <-> union-find tracker -> peeler, merge   +----------------+
                                                                                      | Pauli frame,   |--> frame AXIS 32b
 AXI4-Lite 32b <--> host registers, statistics --- weight tables, patch config        | logical readout|
 o_irq <---------/  power and deadline controller (unit enables, budgets, overrun)    +----------------+
```

## Features

- 64-bit AXI4-Stream syndrome ingress, one 8-beat packet per patch and round, with round-order checks,
  reference rounds, gap resynchronisation and a 16-packet round buffer with backpressure.
- Sparse defect lists, per-patch and per-type defect rings, windowed and single-round modes, flush
  windows, cut bitmaps carried between windows.
- Two decode lanes (X and Z graphs). A local predecoder resolves isolated pairs and boundary singles at
  the patch's isolation radius, escalates every defect that another defect's cluster could reach
  before its own boundary, and runs ahead on the next window. The rest goes to weighted growth from
  3-bit edge weights, union-find with path compression and union by size, and peeling of the spanning
  forest. A window that the predecoder resolves whole never wakes the engine or the peeler.
- 32-bit AXI4-Stream frame updates with netted toggles per window, a host read path into the frame
  bits, and logical readout with a per-round parity history that answers only after the frame
  consumer has taken the update it depends on.
- AXI4-Lite host registers with shadowed weight tables and patch configuration, statistics counters, a
  latency histogram and one interrupt line.

## Use

| Command | What it does |
| --- | --- |
| `make test` | unit and top-level tests, built once with coverage on (the CI test command) |
| `make coverage` | line, branch and cover-point figures from the data of the last `make test` |
| `make lint` | Verilator -Wall and slang on the shipped builds |
| `make elab` | Yosys elaboration: no latch, loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs and the simulations of their harnesses |
| `make mutants` | planted one-line faults, each against its test |
| `make long` | the 2,000-round four-patch runs of use case 1, outside CI |
| `make threshold` | the stratified threshold run of use case 3, outside CI |
| `make predecoder-compare` | the same streams with the predecoder on and off, outside CI |
| `make synth`, `make pnr`, `make pnr-sta` | synthesis with timing and the per-unit table, unit layouts, and the signoff STA of routed units against the current SDC, outside CI |
| `make gls-reset` | reset of the synthesized netlist from X in Icarus, outside CI |
| `make gls-top`, `make power`, `make power-quiet` | a top-level test on the netlist in Verilator and `report_power` on its activity, outside CI |
| `.ci/run` | everything CI runs, from a clean clone |

The register header for software is `sw/include/rk_scd_regs.h`. The specification is
`doc/interface.rst`.

## Measured results

Every figure below names the make target that measured it. The targets are the requirements' figures.
The long run and the top-level figures were measured with the predecoder on, as a user would run it.
Both long runs and the burst beside quiet patches were run again on commit 3851ee2, with the
32-bit close stamps, the round hold and the skid buffer, and gave the same figures.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| 99.9th-percentile latency, four d = 15 patches, p = 0.1%, 2,000 rounds | <= 1,440 cycles | 678 cycles (mean 276, max 714, 1,064 windows), seed 104: 708 (mean 273, max 776) | `make long` (`four_patch_d15_long`, `four_patch_d15_long_seed104`) |
| Failed windows, overruns, ring overflows, dropped packets, lost rounds, same runs | none | none in either lane, largest engine count 235 (X) and 227 (Z), largest charged count 358 and 370, least margin to the limits (the own deadline over the count, the limit of the windows behind over the charged count) 188 and 329 cycles (seed 104: counts 247 and 350, charged 393 and 490, margins 371 and 59) | `make long` |
| Windows started more than one window late, same run | none | none | `make long` |
| Growth-engine enable duty, same run | <= 25% | 8.7% (X), 8.6% (Z), seed 104: 8.5%, 8.6% (8.6% and 8.4% on seed 6 before the reach rule) | `make long` |
| Defects passed to the engine per detection event, same run (a defect lies in two windows, so at most 2) | | 1.53 (X), 1.49 (Z), seed 104: 1.47, 1.48 (not measured before the reach rule) | `make long` |
| Latency of three quiet d = 15 patches beside a burst on a fourth | <= 1,440 cycles | 582, 657 and 784 cycles at most | `make top-burst_beside_quiet_d15` |
| Committed windows matching the model bit for bit | all | all, in every top-level test | `make test` |
| Residual syndrome after corrections (NumPy) | zero | 72 checks, 0 mismatches, 0 logical flips | `make residual` |
| d = 5 single-round, every X and Z error of weight <= 2 | corrected | corrected, with and without the predecoder | `make top-single_round_d5_exhaustive`, `make top-single_round_d5_exhaustive_predecoder` |
| Random weight-7 errors at d = 15 | corrected | corrected, with and without the predecoder | `make top-weight7_d15`, `make top-weight7_d15_predecoder` |
| Up to 6 erased data qubits at d = 7 | corrected | corrected | `make top-erasure_d7` |
| Predecoder adds no logical failure, same errors on and off | none added | none added: 320 of 320 runs pass (d = 7 and 9 at p = 0.5% and 0.1%, 40 seeds each, one patch per run with and without the predecoder). Over 1,920 paired stream ends 0 added, 0 removed, failures with and without 39 and 39, 10 and 10, 13 and 13, 1 and 1. Left out are 96 stream ends with a residual syndrome, 1 with a failed window and 2 with a discard. Seed 26 at d = 9, p = 0.5% with the predecoder failed two X windows in a row past the bound (counts 1,272 and 1,268 against 1,265 and 1,258) and resynchronised, and the new stream matched the model. Run again on commit 3851ee2, with the same figures | `make predecoder-compare` |
| Same, on the reference model alone, also counting windows that decode differently | none added | 1,920 stream ends, 0 added, 0 removed, the same failure counts, no window decoded differently | `make predecoder-compare COMPARE_MODEL=1` |
| Predecoder throughput, heavy d = 15 windows (p = 0.3%) | <= 2 cycles per defect | 1.63 (X), 1.61 (Z) | `make run-tb_predecoder` |
| Logical failures per round at p = 0.1%, d = 5, 7, 9 | falling with d, RTL equal to the model | 1.6e-6, 1.2e-8, 0 (95% intervals 7.2e-7 to 1.7e-4, 3.1e-9 to 1.5e-5, 0 to 3.9e-4, which overlap), RTL equal to the model in every stratum, predecoder off | `make threshold` |
| Lane window time at d = 15, p = 0.1%, mean | <= 150 cycles | 181 (X), 183 (Z) | `make run-tb_lane_targets` |
| Lane window time, 99.9th percentile | <= 340 cycles | 427 (X), 460 (Z) | `make run-tb_lane_targets` |
| Line and branch coverage of the shipped RTL | >= 90% each | 99.0% of lines (3,120 of 3,153), 97.3% of branches (4,860 of 4,994), every file above 90% but `rk_engine_ports` (see known issues) | `make coverage` |
| Cover points of the test plan hit | all | 79 of 79 | `make coverage` |
| Planted faults killed | all, at most 2 waived | 32 of 34 killed, 2 waived as equivalent (lane, row 22, and power, row 36), in the CI run of the paragraph below | `make mutants` |
| Window order, union-find roots and merges, ingress order and drop counts, predecoder leave order and pairs | proved | every proof, cover and harness simulation passes, bounded at the depths given in `formal/README.rst` and `formal/predecoder/README.rst`, 196 s at 5 jobs in the CI run of the paragraph below | `make formal` |
| Cells and area of the full design, ASAP7 | | 253,726 cells, 72,359 µm² of which macros 38,802 µm², 141 macros, 36,214 flops, 17 clock gates, commit 00e8902 | `make synth` |
| Setup slack at 384 MHz, slow corner, before placement | >= 0 | +161 ps (to `o_syn_tready`), +520 ps between registers, commit 00e8902 | `make synth` |
| Hold slack, fast corner, before clock-tree synthesis | >= 0 | -2.3 ps at macro write-enable pins, total -2,062 ps, commit 00e8902 | `make synth` |
| Control outputs of the netlist known after reset from X (Icarus) | every cycle after reset | all, in each of the 5,723 cycles checked after a 4-cycle reset, STATUS.ready at cycle 2,056, 6 windows committed, 147 s and 0.93 GB, commit 00e8902 | `make gls-reset` |
| Top-level tests on the netlist (Verilator), self-checking against the model | pass | `gap_late_short` passes (31,470 cycles, both lanes, the predecoder, egress stalls and a logical readout, 383 s with its dump), `four_patch_d15` passes (60,132 cycles, four d = 15 patches at p = 0.1%, 72 windows, p99.9 latency 495 cycles, engine duty 9.6% (X) and 10.4% (Z), 781 s with its dump), netlist of commit 13644e7 | `make gls-top`, `make power-quiet` |
| Power at the slow corner before placement, `gap_late_short` on the netlist, 31,471 cycles | | 36.11 mW (internal 17.17, switching 0.19, leakage 18.75), macros 33.71 mW (93.4%), clock-gated units 35.06 mW (97.1%), logic shared with free-running flops 0.006 mW, netlist of commit 13644e7 | `make power` |
| Quiet-chip power, same corner, four d = 15 patches at p = 0.1% (`four_patch_d15`), 60,134 cycles | | 47.88 mW (internal 28.79, switching 0.35, leakage 18.73), macros 44.94 mW (93.9%), clock-gated units 46.82 mW (97.8%), logic shared with free-running flops 0.007 mW, netlist of commit 13644e7 | `make power-quiet` |
| Unit layouts | routed, no DRC, slack >= 0 | at the SDC's current credit of 40 ps the ingress, the weight table, the Pauli frame, the host registers, the power controller and the lane commit unit routed clean, and the defect compressor's earlier layout passes; the local predecoder and the lane engine unit routed clean at the earlier credit of 500 ps and need new layouts; the lane peel unit (hold, R8-5) and the window manager (setup, R8-15) not (table below) | `make pnr`, `make pnr-sta` |

The test, coverage, residual, formal and mutant figures come from `.ci/run` on a clean clone of
commit 3851ee2 with an empty HOME, run with `TEST_JOBS=5 TOP_JOBS=5 FORMAL_JOBS=5 MUTANT_JOBS=4`
beside one layout: `make test` took 677 s (95 tests passing, `tb_lane_targets` failing as listed),
`make formal` 196 s and `make mutants` 529 s, 23 min 46 s in all. Only the SDC and the documents
have changed since.

The full design is over 40,000 cells, so `make pnr` lays it out unit by unit from one config and
SDC (`syn/flow/config.mk`, `syn/constraints.sdc`), and the top is timed whole by `make synth` only.
The units are the ingress, the defect compressor, the window manager, the local predecoder
(`rk_predecoder` with its array and stores), the three units of the lane backend, the Pauli frame,
the weight table and configuration, the host registers and the power controller, each at full size.
The lane backend is split along its own structure:

- the engine unit (`rk_lane_engine`), the growth engine with the union-find tracker and the touched
  list,
- the peel unit (`rk_lane_peel`), the peeler, the clear behind it, the node RAM and the edge banks,
- the commit unit (`rk_lane_commit`), the commit merge, the commit start for the budget and the
  lane ready.

The node RAM and the edge banks sit with the peeler, because its walk runs from the RAM output to
the next read address in the same cycle through more logic than the engine's root lookups. The
touched list sits with the engine, which writes it, because the peeler and the clear read it from
counters and take its output into registers. Every signal between the three units is registered on
one side at least. It leaves a flop or the read output of a RAM wrapper, or it reaches a flop or a
macro pin through little more than a multiplexer. The engine's root lookups still run from the read
data at its inputs to the next read address at its outputs. The SDC therefore gives the RAM ports
of the engine and peel units budgets of their own that share this one cycle (R5-1 in the design
review), and the generic 1,000 ps on the other ports. Every unit has one clock port, on which the SDC
creates the clock. The lane units take the ungated clock and their enables and gate their clocks
inside, so each clock tree has one root. The top (clock gates of the other units and port gating),
the decode lane (`rk_decode_lane`: the predecoder's clock gate and the masking of its job ready) and
the lane backend (`rk_lane_backend`: wiring between its units) are not laid out on their own. Layout
figures at 384 MHz, slow corner for setup and the worse corner for hold, with the neighbour credit
of the SDC that each row was timed with (below the table):

| Unit | Cells | Area (µm²) | Utilization | Setup WNS | Setup TNS | Hold WNS | Router DRC | Routed | Credit |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| Defect compressor | 1,493 | 207 | 44% | +556.2 ps | 0 | +0.3 ps (slow) | 0 | yes, on earlier RTL | 40 ps (`make pnr-sta`) |
| Host registers and statistics | 9,361 | 1,259 | 43% | +170.0 ps | 0 | +38.4 ps (slow) | 0 | yes | 40 ps |
| Ingress | 22,050 (1 macro) | 3,395 (macros 275) | 42% | +28.1 ps | 0 | +9.8 ps (fast) | 0 | yes, on this release's RTL | 40 ps |
| Local predecoder (`rk_predecoder`), 5 µm macro halo, 25% | 22,698 (4 macros) | 4,113 (macros 1,101) | 26% | +544.8 ps | 0 | +35.5 ps | 0 | yes | 500 ps |
| Lane engine unit (`rk_lane_engine`) | 18,522 (28 macros) | 9,795 (macros 7,705) | 42% | +192.9 ps | 0 | +22.2 ps | 0 | yes | 500 ps |
| Lane peel unit (`rk_lane_peel`), 5 µm halo, 30% | 30,923 after global routing (30 macros) | | 33% | -36.1 ps at `i_engine_node_wr_mask` to the node RAM's write register, flow estimate after global routing | -1,315 ps | -404.4 ps at 2,408 endpoints, flow estimate after global routing | | stopped in detailed routing (fifth layout, R8-5) | 50 ps |
| Lane commit unit (`rk_lane_commit`) | 1,610 | 204 | 51% | +221.1 ps | 0 | +23.9 ps (slow) | 0 | yes | 40 ps (50 ps in the layout) |
| Power and deadline controller | 21,149 | 2,788 | 41% | +218.3 ps | 0 | +48.9 ps (slow) | 0 | yes, on this release's RTL | 40 ps |
| Pauli frame | 29,709 | 4,147 | 40% | +255.0 ps | 0 | +49.7 ps (fast) | 0 | yes, third layout | 40 ps (50 ps in the layout) |
| Window manager | 43,570 after global routing (12 macros) | | 42% | -114.5 ps at `o_stamp_id` from `i_active_cfg`, flow estimate after global routing (R8-15) | -4,575.7 ps | +20.4 ps, flow estimate after global routing | | stopped after global routing (third layout) | 40 ps |
| Weight table and configuration | 36,386 (4 macros) | 5,969 (macros 1,101) | 43% | +199.3 ps | 0 | +24.5 ps (fast) | 0 | yes, third layout | 40 ps (50 ps in the layout) |

Figures without a stage are the signoff STA of `make pnr` on the routed design with extracted
parasitics. The default macro halo is 2 µm and the default utilization 40%. The compressor ran
before the TNS lines were added to the STA script, and its TNS is given as 0 because its worst slack
is positive at both corners. The compressor and the ingress were laid out on earlier code, and
their own RTL has not changed since. The lane units, the predecoder, the power controller and the
host registers ran on the code as it stands. The engine unit was laid out with the lane RAM shares
of an earlier SDC (1,200 ps read, 1,304 ps engine) and timed again against the current one with `make pnr-sta`, which gives its
setup figure. With the SDC it was laid out with, its setup slack was +342.9 ps.

The SDC credited a neighbouring unit with 500 ps of clock latency on min paths when the rows marked
500 ps were laid out. It now credits 40 ps, the least over the routed units of a tree's earliest
flop less its skew (R8-4 in the design review), and `make pnr` fails a unit whose own tree is below
it. The routed designs of the 500 ps rows are not kept, so they have not been timed against 40 ps,
and each needs a new layout. The weight table, the Pauli frame and the commit unit were laid out
with a credit of 50 ps and timed again at 40 ps with `make pnr-sta`, which gives their figures. The
host registers were laid out at 40 ps on this release's RTL (busy LOGICAL_RESP and the frame read
wake), in 903 s at 3 router threads. The compressor's row is its layout with 500 ps timed again at
40 ps, and its RTL has gained the 32-bit close stamp since.

The predecoder's first layout routed with no DRC violation but stopped on the final power-grid
check, because rows that started 2 µm past a macro (the platform's row halo) left a 3 µm sliver at
the core edge that no power strap crossed. The config now starts the rows at the placement halo, and
the second layout passed every step of the flow (8,099 s at 3 router threads).

The weight table's third layout, on the code as it stands, routed clean in 7,466 s at 3 router
threads. Its first two were stopped in detailed routing, the second in its first iteration at 8 GB
beside two other routes. The window manager's second layout ran on the code before the drop of a
disabled patch's round (R7-1) and was stopped when its detailed route began, because it could not
have finished before the figures were recorded. Its global-routing stage showed the event at
`i_evt` deciding `o_evt_ready` in the same cycle through about 730 ps of logic, which the skid buffer
of R8-1 has since taken out. Its third layout, on this release's RTL at 5 router threads, showed
after global routing a new same-cycle path from `i_active_cfg` to `o_stamp_id` at -114.5 ps (R8-15),
which the seal offer in the cycle of the round's end made, and it was stopped there because it could
not pass.

The Pauli frame's third layout, with the registered frame read of R8-2, routed clean in 2,789 s at 3
router threads. Its second layout had shown -4.6 ps after global routing on the read from
`i_frame_rd_addr` to `o_frame_rd_data`, a same-cycle path between two registers of the host block.

Before the split the lane backend was laid out whole, twice, and neither run reached detailed
routing (clock skew between four clock roots, then memory). Since the split each lane unit has one
clock root, and we record the layouts of the engine and peel units below, one line each.

- Engine unit, first layout: default halo and utilization, stopped in detailed routing to leave
  memory to the tests (setup +350.7 ps and hold +19.7 ps estimated after global routing).
- Engine unit with a 6 µm halo on the pin edge and 1 µm on the other: macro placement failed,
  because the macros with their halos took 20,295 of the 23,977 µm² of the floorplan.
- Engine unit, default halo and utilization, macros clustered two to a clock leaf: routed clean in
  5,910 s at 3 threads, 630 hold buffers, 9.5 GB at the peak of detailed routing.
- Peel unit, first layout (default halo and utilization, read share 600 ps): stopped in clock-tree
  synthesis. The read data missed its share by 520.1 ps, because the share holds the macros' clock
  latency, and hold repair stopped at the flow's cap of 20% of the instances in buffers.
- Peel unit, 6/1 µm halo, one macro to a clock leaf: OpenROAD's clock-tree synthesis crashed (a
  clustering of one macro left no sinks).
- Peel unit, 6/1 µm halo, two macros to a clock leaf, read share 1,200 ps: stopped in clock-tree
  synthesis, -85.0 ps at the read data and hold at the buffer cap (1,440 endpoints, -167.5 ps). The
  bottom row of node RAM macros had their clock leaves up to 69 µm away, because no free sites lay
  next to them, and their clock arrived 387 to 695 ps after the edge.
- Peel unit, 5 µm halo, 30% utilization, two macros to a clock leaf, read share 1,200 ps: stopped in
  clock-tree synthesis, -119.9 ps at the read data, and hold left at -30.1 ps when repair reached
  the buffer cap after 4,649 buffers.
- Peel unit, 5 µm halo, 30% utilization, two macros to a clock leaf, read share 1,350 ps, buffer
  cap 40%: hold repaired at clock-tree synthesis with 5,560 buffers, and global routing left one
  endpoint short, `o_touched_rd_en` at -11.5 ps against the generic 1,000 ps output budget. Its
  detailed route, at 2 threads on a shared machine, had finished its first iteration (10,448
  violations, 10 GB) when this was written, so it has no signoff figures.
- Peel unit, fifth layout, as the fourth with a credit of 50 ps and the touched-list read ports on
  the write side's shares (split since as in R8-3):
  the hold repair at clock-tree synthesis found 5,204 endpoints and could not fix the RAM write
  registers, and global routing left hold at -404.4 ps and setup at -36.1 ps (R8-5). It was stopped
  in detailed routing, because it could not pass.

The read share of the lane RAM ports was therefore raised from 600 to 1,350 ps and taken from the
engine's share (R5-1 in the design review), and the config lets a run raise the flow's cap on
repair buffers (`REPAIR_BUFFER_PERCENT`) and set the macros per clock leaf
(`CTS_MACRO_CLUSTER_SIZE`). A layout resumes from its last finished step when its sources have not
changed.

The gate-level runs take the flattened netlist of `make synth`. The synthesis and reset figures above
come from the netlist of commit 00e8902, which has the close-order list of the power controller and
the registered close entry of the window manager. The power controller has changed since (known
issues). The netlist test and power figures come from the netlist of commit 13644e7, because the
netlist build of 00e8902 was stopped to leave the machine to the layouts and the CI run. Icarus runs the reset from X
(`make gls-reset`) with the installed ASAP7 cell models, and every control output is known in every
cycle after reset.
Verilator runs the top-level tests on the netlist, self-checking against the model as at RTL
(`make gls-top`, and `make power-quiet` for `four_patch_d15`), and dumps their activity for OpenSTA's
`report_power` at the slow corner (`make power`, `make power-quiet`). The Verilator build takes the
installed combinational cells and our own models of the flop and the clock gate
(`dv/gls/asap7_seq_cells.sv`), because the installed UDP flops cost it several triggers per flop.
Its flops therefore start from the simulator's random initial values, and the start from X is
covered by the Icarus run.

The Verilator build leaves the cell models out of the trace, so the VCD carries the nets of the
netlist only. The installed OpenSTA's `read_vcd` takes
pin names, so the power step writes the net of every pin from the netlist it has read and rewrites
the VCD with every pin on its net's variable (`dv/gls/vcd_pins.py`). The activity is the netlist's
own. In both dumps every one of the netlist's 869,038 pins was annotated, and the clock period
measured from the dump was the SDC period of 2,604 ps. Each dump runs from the start of the test at
cycle 9 to its end, so `make power` covers cycles 9 to 31,480 and `make power-quiet` cycles 9 to
60,143. The netlist build took 4,139 s and 4.5 GB at `GLS_JOBS=2` on a machine shared with two
layouts.

The power figures are taken before placement, so they have no clock tree and no wire capacitance,
and the switching part counts pin capacitance only. The clock-gated units' share counts every flop
and macro behind a clock gate, the gates and the logic that feeds only those endpoints. Nearly all
of both totals is the fake macros' own figures (known issues). Without the macros the design draws
2.40 mW on `gap_late_short` and 2.94 mW on the quiet chip.

Cells and area per unit from `make synth` on commit 00e8902 (units mapped again with their hierarchy
kept):

| Unit | Cells | Area (µm²) |
| --- | --- | --- |
| Decode lane 0 (with predecoder 18,492, backend 34,188: engine unit 15,322, peel unit 17,697, commit unit 1,169) | 52,686 | 24,461 |
| Window manager | 34,900 | 8,693 |
| Weight table and configuration | 29,918 | 5,608 |
| Pauli frame | 22,677 | 3,556 |
| Power and deadline controller | 20,201 | 2,638 |
| Ingress | 16,946 | 2,947 |
| Host registers and statistics | 6,098 | 999 |
| Defect compressor | 1,478 | 217 |

The power controller grew from 11,944 cells with the close-order list of R8-13. Lane 1 is within 3%
of lane 0. The sums differ a little from the flat netlist.

## Known issues

Failing tests that stay in the suite, and cover points never hit, are listed in `dv/known_issues.txt`.
The rest of the list is here.

- The lane misses its window-time targets (figures above) after two rounds of work on its schedule.
  Results are bit-exact, so only the schedule is affected, and the block-level latency target is met
  with room. What is left: the peeler's scan still spends a cycle on every visited entry, the next
  frontier is not prefetched during the fuse, and a union takes 3 cycles on the one node-RAM read port.
- `make pnr` does not pass. The SDC now credits a neighbouring unit with 40 ps of clock latency on
  min paths, from the smallest routed clock tree (R8-4 in the design review), where the earlier
  layouts had 500 ps. The ingress, the weight table, the Pauli frame, the host registers, the power
  controller and the lane commit unit have been laid out since and pass at 40 ps. The defect compressor, timed again at 40 ps with
  `make pnr-sta`, passes, but its RTL has gained the 32-bit close stamp since its layout. The local
  predecoder and the lane engine unit routed clean with 500 ps, their routed designs are not kept,
  and each needs a new layout, as does the compressor.
- The ingress and the power controller were laid out again on this release's RTL at 40 ps and
  routed clean (2,473 s at 3 and 1,615 s at 4 router threads). The ingress grew from 15,824 to 22,050
  cells with the per-patch queues of the round hold (R8-9), and its setup slack fell from +252.5 ps
  to +28.1 ps.
- The window manager's third layout, with the skid buffer of R8-1, no longer shows the path from
  `i_evt` to `o_evt_ready`, but it shows a new one from `i_active_cfg` to `o_stamp_id` at -114.5 ps
  after global routing (R8-15). It was stopped there. A budget on `i_active_cfg` that follows from
  its registered source in the weight unit, or a register on the close entry, is needed before a
  fourth layout.
- The lane peel unit cannot close hold on the lane RAM write ports with the new credit (R8-5).
  Its fifth layout, with a credit of 50 ps, reached -404.4 ps of hold at 2,408 endpoints
  after global routing, where the engine's writes reach the RAM wrappers' write registers with 100 ps
  of write share and a clock that arrives 400 to 700 ps late, and the repair pushed setup to
  -36.1 ps. It was stopped in detailed routing. A per-port min delay from the engine unit's own
  tree, or one layout of the lane backend with balanced trees, is needed before another attempt.
- The touched-list charge of 45/16 cycles per entry is below the peel and clear of a worst-shaped
  window, which takes up to 5 cycles per entry and 11 per window (R4-8 and R8-12 in the design
  review). A charge that covers it made two Z windows of `four_patch_d15_long_seed104` overrun and
  the first pass of three budget tests fail, because the limit counts a full budget for every window
  behind, so the charge was left as it is. Windows behind a worst-shaped window can be delayed by up
  to about 2 cycles per touched entry of it and 11 cycles, less the 80-cycle reserve, which can make
  them late and lowers the own limit of one that needs more than the budget register.
- A disable written from 2 cycles before the next round's TLAST to the last cycle that still belongs
  to the closing window (T + 6 to T + 11 when the rounds come back to back) can find that round past
  the round buffer. It is dropped and counted, but its detection events and outside bits
  are counted too, as the interface specification states (R8-10). No test places a disable there.
- A round held for a pending change can let a window of another patch that closed later be listed
  first, and the lane budget takes its terms in listing order, so such a pair can lower the limit
  by up to the smaller of the budget register and the distance between the two closes. The
  interface specification states it (Budget), and no test drives it (R8-13).
- No bench runs the power controller past 2^32 cycles, so the carry bit of its cycle count and the
  placement of a stamp that is above the count's low bits are exercised by no test (R8-14).
- `check_failures_against_limit`, `port_formula` and `own_port_limit` in the top testbench take the
  DEADLINE and budget registers last written, not the ones in force at the engine's start. A test
  that writes them between a window's start and its check can report a wrong bound.
- The power figures come from the netlist before placement (gate-level paragraph above). A figure
  with the clock trees and wire parasitics needs a routed layout of the whole design, which
  `make pnr` does not make, so the power of the laid-out chip is not known.
- The netlist build spends most of its verilation in module inlining. Verilator 5.052 counts the
  instances of a cell's type once for every instance (`inEdges().size()` in the inlining decision),
  about 4.7 billion list steps for the 34,000 flops, 33,000 AO21 cells and the rest, whatever is
  traced. On a loaded machine this took 20 to 50 minutes of CPU time, and the build needs about
  4.5 GB. Verilator skips the build when its sources and options are unchanged, so `make power`
  and `make power-quiet` reuse the build of `make gls-top` if they are given the same `GLS_JOBS`.
- The 141 register-file macros are the platform's fake macros (no layout, empty GDS). Their
  Liberty file gives each a fixed leakage of 128.9 µW (18.2 mW in all) and 1.345 pJ for every edge
  at either clock pin, whatever is read or written. These made-up figures are over 90% of both power
  totals, so the totals and the macro share say little about a real memory. The clock energy does
  follow the activity, because every macro takes both its clocks from a clock gate.
- Three checks of the top-level testbench and the budget trace (`+BUDGET_TRACE`) read signals inside
  the design, so `held_count`, `predecoder_switch`, the long run and a traced budget test fail on the
  netlist by design. The gate-level runs use `gap_late_short` and `four_patch_d15`, which have none of
  them.
- Hold before clock-tree synthesis misses by 2.3 ps at macro write-enable pins in `make synth`. The
  layouts repair hold after clock-tree synthesis (the predecoder and the lane backend both reached
  +20 ps with the flow's 20 ps margin).
- The lane budget gives every window behind the engine its own deadline (interface specification,
  Budget). A window counts from the cycle the window manager lists its close, so a window whose
  closing round is still in the round buffer when the count of the window ahead stops is not
  protected by it, and only the seven oldest waiting windows count (R4-5 and R4-6 in the design
  review).
- Under backpressure a correctable window can still fail by overrun, but only as stated under
  Failures under backpressure in the interface specification, and `predecoder_switch` checks every
  failed window against that bound.
- `burst_refail_first_window_d15` now writes a deadline of 900 cycles, because under the new budget
  the folded window after a first-window burst no longer fails at the default deadline and the
  resynchronisation it checks would not happen.
- With the reach rule every defect of `predecoder_entries_d15` escalates, so that test no longer
  reaches the predecoder's 32-entry limit at the top level. The limit is checked in `tb_predecoder`.
- The threshold run cannot separate d = 5, 7 and 9 at p = 0.1%. RTL and model counts are equal in
  every stratum and the point estimates fall with d, but d = 9 saw no failure at all and the upper
  bounds come from the strata with none. The run behind the figures has 26,540 experiments at d = 7
  (all strata), 10,000 at d = 5 and 1,720 at d = 9, fewer than the strata in the Makefile at d = 5 and
  9, with the predecoder off. Separating d = 5 from d = 7 needs about 160,000 experiments at d = 5 and
  425,000 at d = 7, if the failure fractions hold.
- `rk_engine_ports` stays at 89.2% of its branches over the unit and top tests that reach it. The
  points it misses belong to the engine's own clear, which the lane never runs because it sets
  `CLEAR_BY_LANE` (see Coverage closure in Verification).
- The tests of STATS_CLEAR, FRAME_CLEAR and LOGICAL_REQ against a commit or a counted event still
  sweep the write over a range of cycles, but every offset must now give the outcome that the
  interface specification states under Host registers, and either outcome is accepted only between
  the two bounds it gives. The commit start shows at no port, so the lane's waiting-window count is
  checked against the model from below only.
