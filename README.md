# Rockledge-SCD

Version 1.0. The VERSION register reads 0x00010000.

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
- Prepared start: a one-shot start basis in PATCH_CFG tells the block that the next stream starts on
  freshly prepared qubits. The prepared type takes a zero reference, its reference erasures and a
  closed bottom in its first window, so it keeps the decoder's guarantee from the first round.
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
| `make lint` | Verilator -Wall and slang on the shipped builds, and the register header against the RTL package |
| `make elab` | Yosys elaboration: no latch, loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs and the simulations of their harnesses |
| `make mutants` | planted one-line faults, each against its test |
| `make long` | the 2,000-round four-patch runs of use case 1, outside CI |
| `make threshold` | the stratified threshold run of use case 3, outside CI |
| `make predecoder-compare` | the same streams with the predecoder on and off, outside CI |
| `make first-window-search` | every fault set of one size in the first rounds of a stream, on the reference model alone, outside CI |
| `make synth`, `make pnr`, `make pnr-sta` | synthesis with timing and the per-unit table, unit layouts, and the signoff STA of routed units against the current SDC, outside CI |
| `make gls-reset` | reset of the synthesized netlist from X in Icarus, outside CI |
| `make gls-top`, `make power`, `make power-quiet` | a top-level test on the netlist in Verilator and `report_power` on its activity, outside CI |
| `.ci/run` | everything CI runs, from a clean clone |

The register header for software is `sw/include/rk_scd_regs.h`. The specification is
`doc/interface.rst`.

`rtl/lib/rk_sram_1rw.sv` is a spare single-port RAM wrapper, not used by the top, whose read data
is valid in the cycle after the read.

## Measured results

Every figure below names the make target that measured it. The targets are the requirements' figures.
The long run and the top-level figures were measured with the predecoder on, as a user would run it.
The long runs and the burst beside quiet patches were run on commit 8a96404 (the top testbench of
its CI run), each with two arrival patterns. Staggered sends patch p's packet a quarter of a round
after patch p - 1's, and together sends the four packets of a round back to back (`+ARRIVAL=together`).
Both predecoder comparisons and the predecoder throughput were run on commit 834df6e, with the top
testbench built without coverage. The prepared start, the port budgets and the mends of R12-3 to
R12-6 have since changed the RTL of every unit but the lanes and the predecoder, and those runs have
not been made again on the present RTL.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| 99.9th-percentile latency, four d = 15 patches, p = 0.1%, 2,000 rounds | <= 1,440 cycles | staggered 678 cycles (mean 276, max 714, 1,064 windows), seed 104: 708 (mean 273, max 776). Together 942 (mean 400, max 978), seed 104: 972 (mean 394, max 1,040) | `make long` (`four_patch_d15_long`, `four_patch_d15_long_seed104` and their `_together` runs) |
| Failed windows, overruns, ring overflows, dropped packets, lost rounds, same runs | none | none in either lane in any of the four runs, largest engine count 235 (X) and 227 (Z), largest charged count 358 and 370, least margin to the limit 580 and 609 cycles staggered, 316 and 339 together (seed 104: counts 247 and 350, charged 393 and 490, margins 587 and 479 staggered, 323 and 215 together) | `make long` |
| Windows started more than one window late, same runs | none | none | `make long` |
| Growth-engine enable duty, same runs | <= 25% | staggered 8.7% (X), 8.6% (Z), seed 104: 8.5%, 8.6%. Together 9.1%, 8.9%, seed 104: 8.8%, 8.9% | `make long` |
| Defects passed to the engine per detection event, same runs (a defect lies in two windows, so at most 2) | | 1.53 (X), 1.49 (Z), seed 104: 1.47, 1.48, with either arrival pattern | `make long` |
| Latency of three quiet d = 15 patches beside a burst on a fourth | <= 1,440 cycles | staggered 698, 795 and 906 cycles at most, together 647, 810 and 1,009 | `make top-burst_beside_quiet_d15`, `make top-burst_beside_quiet_d15_together` |
| Failed windows of four quiet d = 15 patches, 150 rounds | none | none with either arrival pattern, together p99.9 latency 757 cycles over 72 windows | `make top-four_patch_d15`, `make top-four_patch_d15_together` |
| Committed windows matching the model bit for bit | all | all, in every top-level test | `make test` |
| Residual syndrome after corrections (NumPy) | zero | 72 checks, 0 mismatches, 0 logical flips | `make residual` |
| d = 5 single-round, every X and Z error of weight <= 2 | corrected | corrected, with and without the predecoder | `make top-single_round_d5_exhaustive`, `make top-single_round_d5_exhaustive_predecoder` |
| Random weight-7 errors at d = 15 | corrected | corrected, with and without the predecoder | `make top-weight7_d15`, `make top-weight7_d15_predecoder` |
| Up to 6 erased data qubits at d = 7 | corrected | corrected | `make top-erasure_d7` |
| Predecoder adds no logical failure, same errors on and off | none added | none added: 320 of 320 runs pass (d = 7 and 9 at p = 0.5% and 0.1%, 40 seeds each, one patch per run with and without the predecoder). Over 1,920 paired stream ends 0 added, 0 removed, failures with and without 39 and 39, 10 and 10, 13 and 13, 1 and 1. Left out are 96 stream ends with a residual syndrome, 1 with a failed window and 2 with a discard. Seed 26 at d = 9, p = 0.5% with the predecoder failed two X windows in a row past the bound (counts 1,272 and 1,268 against 1,265 and 1,258) and resynchronised, and the new stream matched the model. Same figures as on the lane before the budget change | `make predecoder-compare` |
| Same, on the reference model alone, also counting windows that decode differently | none added | 1,920 stream ends, 0 added, 0 removed, the same failure counts, no window decoded differently | `make predecoder-compare COMPARE_MODEL=1` |
| Predecoder throughput, heavy d = 15 windows (p = 0.3%) | <= 2 cycles per defect | 1.68 (X), 1.62 (Z) | `make run-tb_predecoder` |
| Logical failures per round at p = 0.1%, d = 5, 7, 9 | falling with d, RTL equal to the model | memory experiments in a prepared basis, half X and half Z: 1.3e-6, 3.6e-8 and 0 (95% intervals 8.9e-7 to 2.0e-6, 3.9e-9 to 5.9e-7 and 0 to 8.7e-6), RTL equal to the model in every stratum and basis, predecoder off, 375,500 experiments in 88 minutes at 6 jobs on commit 2b0ca0d. The lanes and the predecoder are unchanged since, while the ingress, the weight unit, the power controller, the Pauli frame, the host registers and the top have changed for the port budgets, the ingress, the window manager and the top for the lost-round count, and the run has not been made again. The point rates fall with d. The intervals of d = 5 and 7 do not overlap, those of d = 5 and 9 and of d = 7 and 9 overlap. The rates rest on the decoder's guarantee of (d - 1)/2 faults, now including the prepared type's first window, and no experiment broke it. Flips of the measured type are reported beside the rate (verification document, Threshold run) | `make threshold` |
| Lane window time at d = 15, p = 0.1%, mean | <= 150 cycles | 181 (X), 182 (Z), in the CI run of the paragraph below | `make run-tb_lane_targets` |
| Lane window time, 99.9th percentile | <= 340 cycles | 429 (X), 460 (Z), same run | `make run-tb_lane_targets` |
| Line and branch coverage of the shipped RTL | >= 90% each | 99.0% of lines (3,298 of 3,331), 96.5% of branches (5,261 of 5,450), in the CI run of the paragraph below. Every file is above 90% but `rk_engine_ports`, `rk_host_stats` (86.7% of branches) and `rk_host_regs` (86.1% of branches) (see known issues) | `make coverage` |
| Cover points of the test plan hit | all | 96 of 96 | `make coverage` |
| Planted faults killed | all, at most 2 waived | 33 of 35 killed, 2 waived as equivalent (lane, row 22, and power, row 36), in the CI run of the paragraph below | `make mutants` |
| Window order, union-find roots and merges, ingress order and drop counts, predecoder leave order and pairs | proved | every proof, cover and harness simulation passes, bounded at the depths given in `formal/README.rst` and `formal/predecoder/README.rst`, in the run of the paragraph below | `make formal` |
| Cells and area of the full design, ASAP7 | | 265,623 cells, 73,943 µm² of which macros 38,802 µm², 141 macros, 38,197 flops, 17 clock gates, commit 6a47c11 | `make synth` |
| Setup slack at 384 MHz, slow corner, before placement | >= 0 | +169.8 ps (to `o_axil_bvalid` and `o_irq`, +170.0 ps to the other AXI4-Lite readies and valids and `o_frm_tvalid`, +192.9 ps to `o_syn_tready`), +529.4 ps between registers, and +169.8 ps with every net timed, commit 6a47c11. Paths through the 60 RAM write-mask nets over the slew limit are left to the layouts, and the other 29 nets over it (RAM read addresses and a read index of the peeler's stack) stay timed | `make synth` |
| Hold slack, fast corner, before clock-tree synthesis | >= 0 | -10.3 ps from `i_axil_arvalid` into the host registers, -9.3 ps at their other AXI4-Lite inputs, -2.3 ps between registers, total -3,035 ps, and -10.3 ps with every net timed, commit 6a47c11 | `make synth` |
| Control outputs of the netlist known after reset from X (Icarus) | every cycle after reset | all, in each of the 5,723 cycles checked after a 4-cycle reset, STATUS.ready at cycle 2,056, 6 windows committed, 95 s and 0.97 GB, netlist of commit 6a47c11 | `make gls-reset` |
| Top-level tests on the netlist (Verilator), self-checking against the model | pass | `gap_late_short` passes (31,473 cycles, both lanes, the predecoder, egress stalls and a logical readout, 117 s with its dump), `four_patch_d15` passes (60,134 cycles, four d = 15 patches at p = 0.1%, 72 windows, p99.9 latency 495 cycles, engine duty 9.6% (X) and 10.4% (Z), 283 s with its dump), netlist build 3,043 s and 5.5 GB beside a CI run, netlist of commit 6a47c11 | `make gls-top`, `make power-quiet` |
| Power at the slow corner before placement, `gap_late_short` on the netlist, 31,475 cycles | | 36.59 mW (internal 17.57, switching 0.21, leakage 18.82), macros 33.79 mW (92.3%), clock-gated units 35.29 mW (96.4%), logic shared with free-running flops 0.004 mW, netlist of commit 6a47c11 | `make power` |
| Quiet-chip power, same corner, four d = 15 patches at p = 0.1% (`four_patch_d15`), 60,136 cycles | | 48.52 mW (internal 29.35, switching 0.37, leakage 18.80), macros 45.18 mW (93.1%), clock-gated units 47.22 mW (97.3%), logic shared with free-running flops 0.004 mW, netlist of commit 6a47c11 | `make power-quiet` |
| Unit layouts on the current SDC | routed, no DRC, slack >= 0 | every unit routed on the SDC with the block-port routes (R12-1) with no DRC violation, and every unit meets setup and hold at both corners, the ingress at commit b0c493d with +79.7 ps and +0.5 ps. The lane backend's router needs more than the 24 GiB of an 8-core machine without swap, so `make pnr` does not finish there (known issues) | `make pnr` |

The lint, test, coverage, residual, formal and planted-fault figures come from one `.ci/run` on a
clean clone of commit 7073f8e, with an empty HOME, `TOP_JOBS=4` (half the default, to leave memory
for other builds) and the other job counts at their defaults, on the 8-core machine with `make
synth` and the netlist build beside it. It passed: lint 16 s, elab 15 s, `make test` 3,187 s (135
tests passing, `tb_lane_targets` and the four `first_window_*` tests failing as listed), coverage
10 s, residual 1 s and mutants 492 s (35 run, 33 killed, rows 22 and 36 surviving as waived), with
formal (465 s at 2 jobs) running beside lint, elab and the tests. Later commits change documents.

The full design is over 40,000 cells, so `make pnr` lays it out unit by unit from one config and
SDC (`syn/flow/config.mk`, `syn/constraints.sdc`), and the top is timed whole by `make synth` only.
The units are the ingress, the defect compressor, the window manager, the local predecoder
(`rk_predecoder` with its array and stores), the lane backend (`rk_lane_backend`: the growth engine
with the union-find tracker and the touched list, the peeler with the node RAM and the edge banks,
and the commit merge), the Pauli frame, the weight table and configuration, the host registers and
the power controller, each at full size. The top (clock gates of the other units and port gating)
and the decode lane (`rk_decode_lane`: the predecoder's clock gate and the masking of its job
ready) are not laid out on their own.

The SDC budgets every port of a unit so that the budgets add up at the top. What the integrator
owes:

| Term | Value |
| --- | --- |
| Clock | 2,604 ps (384 MHz), one domain |
| Balanced tree | every unit's reference flop, and the integrator's flops at the block's ports, clocked within 50 ps of one common edge at every corner |
| Route between two unit pins | 150 ps, buffers and the top's gates included |
| Outside the block, every block port | 1,000 ps, route included, from or to the common edge |
| Route between a block pin and a unit pin | 150 ps, the top's gates and wire included |
| Reset route | 300 ps from the `i_rst_n` pin to the reset input of every unit |
| Between two units | the sender's share, the route and the receiver's share make one cycle, split evenly (1,227 ps each) unless a row of the SDC names another split and its reason |

Ports are timed against the propagated clock at a reference flop of the unit, so a neighbour is
clocked at the unit's own insertion delay at each corner. Each side of a port charges half of the
skew, so a path that passes through a unit from an input to an output counts it once. The SDC stops
on a row whose shares do not fit in a cycle or that names a missing port. Every port path is timed
to or from its own flop on the unit's propagated tree, so the spread of a unit's tree is paid in its
own slack, and only the reference flops need to be balanced at the top. `sta.tcl` reports each
routed unit's tree and its reference's insertion delay, which the layout table gives for the
integrator, and fails a unit whose reference has no clock arrival. `make pnr-sta` times routed units
again against the SDC of the working tree.

A unit behind a block port takes what is left of the cycle after the integrator's 1,000 ps and the
route (1,454 ps, or 1,304 ps behind `i_rst_n`), and charges its half of the skew in it. The SDC stops
if a route term would leave a unit less than 1,000 ps after the whole skew. The top's reset
gates on `o_syn_tready`, the AXI4-Lite readies and valids, `o_frm_tvalid` and `o_irq` take `i_rst_n`
at its pin. A path from `i_rst_n` to one of these outputs lies inside the top and has 554 ps after
both 1,000 ps terms and the skew. When `make synth` times the top whole, its gates and wire are part
of the design and the route terms are 0.

Every unit was laid out on the SDC with the block-port routes of R12-1 and `syn/flow/config.mk` as
committed, each from RTL that the unit still has: the defect compressor, the local predecoder and
the lane backend at commit 60721cb, the host registers and the power controller at commit b1856a7,
the Pauli frame at commit 69e38a2, the window manager at commit 3afd1c2, the weight unit at commit
1c8280a and the ingress at commit b0c493d. The SDC and `sta.tcl` are those of commit 69e38a2 for every unit, and
`make pnr-sta` with them gives the five units laid out before that commit the slacks of their `make
pnr`. Setup is the worse of the two corners' worst slack,
hold the worse of the two, both from the signoff STA of `make pnr` on the routed design with
extracted parasitics. The reference delay is the clock arrival at the unit's reference flop at the
slow and the fast corner, which the top must balance across units, and the spread is that of every
flop and macro clock pin of the unit at the fast corner.

| Unit | Cells | Area (µm²) | Utilization | Setup WNS | Hold WNS | Router DRC | Reference delay, slow / fast | Spread, fast | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| Lane backend | 42,538 (58 macros) | 21,229 (macros 15,961) | 27% | +43.7 ps (slow) | +7.2 ps (fast) | 0 | 527.0 to 554.8 / 288.4 to 303.6 ps | 122.7 ps | met |
| Defect compressor | 3,189 | 414 | 44% | +324.5 ps (slow) | +15.6 ps (fast) | 0 | 132.1 to 146.5 / 72.0 to 78.3 ps | 12.0 ps | met |
| Host registers and statistics | 9,312 | 1,249 | 42% | +265.3 ps (slow) | +20.5 ps (fast) | 0 | 151.5 to 163.2 / 89.0 to 95.2 ps | 15.1 ps | met |
| Ingress | 29,367 (1 macro) | 4,464 (macros 275) | 41% | +79.7 ps (slow) | +0.5 ps (fast) | 0 | 243.1 to 257.5 / 148.2 to 156.8 ps | 21.0 ps | met |
| Local predecoder | 23,969 (4 macros) | 4,252 (macros 1,101) | 26% | +234.2 ps (slow) | +11.8 ps (fast) | 0 | 222.7 to 238.6 / 146.1 to 157.2 ps | 56.8 ps | met |
| Window manager | 39,943 (12 macros) | 9,050 (macros 3,302) | 41% | +178.2 ps (slow) | +26.7 ps (fast) | 0 | 260.1 to 277.4 / 162.4 to 173.3 ps | 68.1 ps | met |
| Pauli frame | 28,429 | 4,050 | 39% | +209.5 ps (slow) | +14.9 ps (fast) | 0 | 206.0 to 218.4 / 128.5 to 136.5 ps | 19.4 ps | met |
| Weight table and configuration | 34,288 (4 macros) | 5,829 (macros 1,101) | 42% | +67.2 ps (slow) | +8.9 ps (fast) | 0 | 246.2 to 259.8 / 152.0 to 160.5 ps | 49.3 ps | met |
| Power and deadline controller | 22,378 | 3,023 | 41% | +52.2 ps (slow) | +16.0 ps (fast) | 0 | 178.6 to 190.1 / 111.3 to 118.1 ps | 16.8 ps | met |

The lane backend takes a hold margin of 40 ps in `syn/flow/config.mk`, because the extracted wires
of its inputs from the predecoder used up the flow's 20 ps (R8-5). Its detailed router took 2 h 49
min with four threads beside a testbench build and `make synth`, with a resident peak of 23.5 GB
and 6.5 GB more in swap at one reading, on a machine of 23 GiB with 24 GiB of swap. On the same
machine without swap, with the eight threads of a plain `make pnr` and nothing else running, its
router held 11.8 GB at a tenth of its first pass and 21.5 GB a few minutes later, with 1 GB left, and was stopped before
the kernel would have ended it (same RTL, commit 18ab462). The router run alone on that global route,
without its maze log, held 11.1 GB at a tenth of the first pass. The memory grows with the share of
the pass done, and we found no router option that bounds it (known issues).
The window manager's router took 1 h 31 min and 14.3 GB and the Pauli frame's 1 h 13 min and 9.3 GB,
each with three threads, the weight unit's 34 min and 12.2 GB with four, and the ingress's 25 min and
11.7 GB with eight (the default of `make pnr` on this machine, 2,916 s for the whole unit). The
earlier layouts ran with fewer threads than a plain `make pnr` gives. The defect compressor, laid out
again with eight threads (commit 18ab462), gave the figures of its table row to the last digit, and
the other units were not laid out again with eight. Each unit ran as its own
`make pnr PNR_UNITS=...` in its own clone, so the gate-level and power steps at the end of each
call stopped for want of a netlist, and they were run from the `make synth` of commit 6a47c11
instead (results table).

The gate-level runs take the flattened netlist of `make synth`, of the commits that the results
table names. Icarus runs the reset from X (`make gls-reset`) with the installed ASAP7 cell models,
and every control output is known in every cycle after reset. Verilator runs the top-level tests on
the netlist, self-checking against the model as at RTL (`make gls-top`, and `make power-quiet` for
`four_patch_d15`), and dumps their activity for OpenSTA's `report_power` at the slow corner (`make
power`, `make power-quiet`). The Verilator build takes the installed combinational cells and our own
models of the flop and the clock gate (`dv/gls/asap7_seq_cells.sv`), because the installed UDP flops
cost it several triggers per flop. Its flops therefore start from the simulator's random initial
values, and the start from X is covered by the Icarus run.

The Verilator build leaves the cell models out of the trace, so the VCD carries the nets of the
netlist only. The installed OpenSTA's `read_vcd` takes pin names, so the power step writes the net
of every pin from the netlist it has read and rewrites the VCD with every pin on its net's variable
(`dv/gls/vcd_pins.py`). The activity is the netlist's own. In both dumps every one of the netlist's
944,182 pins was annotated, and the clock period measured from the dump was the SDC period of 2,604
ps. Each dump runs from the start of the test at cycle 9 to its end, so `make power` covers cycles 9
to 31,484 and `make power-quiet` cycles 9 to 60,145.

The power figures are taken before placement, so they have no clock tree and no wire capacitance,
and the switching part counts pin capacitance only. The clock-gated units' share counts every flop
and macro behind a clock gate, the gates and the logic that feeds only those endpoints. Nearly all
of both totals is the fake macros' own figures (known issues).

Cells and area per unit from `make synth` on commit 6a47c11 (units mapped again with their hierarchy
kept):

| Unit | Cells | Area (µm²) |
| --- | --- | --- |
| Decode lane 0 (with predecoder 18,418, backend 34,015: engine unit 15,499, peel unit 17,347, commit unit 1,169) | 52,439 | 24,446 |
| Window manager | 35,871 | 8,824 |
| Weight table and configuration | 29,665 | 5,595 |
| Pauli frame | 22,714 | 3,558 |
| Ingress | 23,372 | 3,926 |
| Power and deadline controller | 20,164 | 2,624 |
| Host registers and statistics | 6,109 | 1,000 |
| Defect compressor | 1,901 | 281 |

The power controller grew from 11,944 cells with the close-order list of R8-13. Lane 1 is within 2%
of lane 0. The sums differ a little from the flat netlist. Units whose RTL did not change between
two runs came out up to 5% apart (the power controller 19,700 and 20,513 cells at commits 69e38a2
and 4b51701, the defect compressor 1,804 and 1,901 cells at commits 1c8280a and 6a47c11), which we
have not looked into. The setup slack between registers likewise came out +358.5 ps at commit
4b51701, +618.5 ps at commit 1c8280a and +529.4 ps at commit 6a47c11, whose RTL differs in the
weight unit and then in the ingress alone, and we have not traced which path moved.

## Known issues

Failing tests that stay in the suite, and cover points never hit, are listed in `dv/known_issues.txt`.
The rest of the list is here.

- The lane misses its window-time targets (figures above) after two rounds of work on its schedule.
  Results are bit-exact and the block-level latency target is met with room, but the budget had to
  follow. At the fair share of 340 cycles for BUDGET_X and BUDGET_Z, the first of four windows that
  close together is held to 340 charged cycles, below the lane's 99.9th percentile, and quiet
  windows failed when the four patches' rounds arrived together (R12-4 in the design review). The
  reset value is therefore 200, which costs the quiet patches beside a burst some latency (results
  table). What is left: the peeler's scan still spends a cycle on every visited entry, the next
  frontier is not prefetched during the fuse, and a union takes 3 cycles on the one node-RAM read port.
- `make pnr` does not pass on a machine of 24 GiB without swap, because the lane backend's detailed
  router needs more memory than that (layout paragraph above). Every unit has been laid out on the
  present SDC and meets it, the lane backend on the same machine with 24 GiB of swap, where its
  router peaked near 30 GB with four threads. What is left is a lane layout that fits: a smaller die
  (its utilization is held at 25% by the channels between its 58 macros) or the three units of the
  backend laid out apart, with port budgets between them and the clock balance done at the top.
  Neither has been tried, because one lane layout takes about three hours.
- The branch coverage of `rk_host_regs` (86.1%, 279 of 324) and `rk_host_stats` (86.7%, 26 of 30) is
  still below 90% in `make coverage`, which counts a branch once for every instance of its file, in
  the CI run of the results table. `tb_host_regs` takes every branch of both files (108 of 108 and 10
  of 10), so counted once per file both are at 100%. The branches left (45 and 4) belong to two
  other instances and cannot be taken there. The register file of `tb_weight_config` has its write
  channel, events and logical response tied off (42 and 3). In the top the weight unit and the
  Pauli frame never hold off a host request (3 in `rk_host_regs`), and no counter reaches 2^32 in a
  simulation (1 in `rk_host_stats`). No exclusion was added, because an exclusion covers every
  instance of the file and would also hide these branches in `tb_host_regs`.
- A PATCH_CFG change that meets a late close with two later rounds of the patch past the round
  buffer now waits for a later close (R11-1 in the design review). The unit testbenches of the
  ingress, the weight unit and the window manager check it, but the reference model does not defer
  the change and no top-level test reaches the case yet.
- The weight unit stays clocked while a start basis is armed, from the write until the stream start
  that takes it, because the basis-taken pulse from the ingress would otherwise be lost while its
  clock is gated. A stream that runs with the next start's basis armed keeps the weight unit and its
  table macros clocked throughout.
- The touched-list charge of 45/16 cycles per entry is below the peel and clear of a worst-shaped
  window, which takes up to 5 cycles per entry and 11 per window (R4-8 and R8-12 in the design
  review). A charge that covers it made two Z windows of `four_patch_d15_long_seed104` overrun and
  the first pass of three budget tests fail, because the limit counts a full budget for every window
  behind, so the charge was left as it is. Windows behind a worst-shaped window can be delayed by up
  to about 2 cycles per touched entry of it and 11 cycles, less the 80-cycle reserve, which can make
  them late and lowers the own limit of one that needs more than the budget register.
- The reference model judges a fast close, after which the next round leaves the round buffer a
  cycle later (interface specification, Streams and round order), only when no packet came in the
  300 cycles before the closing one and fewer than 8 windows are held. A fast close after a shorter
  quiet span is judged slow, so a disable written 3 or 4 cycles before that later cycle would be
  predicted wrongly. No test places one there.
- The reference model takes a round that arrives behind a disable too late to hold it (a round past
  the hold) before it judges the round order, so for a late or duplicate round there it counts the
  round's detection events and outside bits, while the block drops such a packet at the write side
  and counts it only as a dropped packet. No test sends one.
- The power figures come from the netlist before placement (gate-level paragraph above). A figure
  with the clock trees and wire parasitics needs a routed layout of the whole design, which
  `make pnr` does not make, so the power of the laid-out chip is not known.
- The netlist build spends most of its verilation in module inlining. Verilator 5.052 counts the
  instances of a cell's type once for every instance (`inEdges().size()` in the inlining decision),
  which for the netlist's tens of thousands of flops and AO21 cells is billions of list steps,
  whatever is traced. On a loaded machine this took 20 to 50 minutes of CPU time (the last build's
  time and memory are in the results table). Verilator skips the build when its sources and options
  are unchanged, so `make power` and `make power-quiet` reuse the build of `make gls-top` if they
  are given the same `GLS_JOBS`.
- The 141 register-file macros are the platform's fake macros (no layout, empty GDS). Their
  Liberty file gives each a fixed leakage of 128.9 µW (18.2 mW in all) and 1.345 pJ for every edge
  at either clock pin, whatever is read or written. These made-up figures are over 90% of both power
  totals, so the totals and the macro share say little about a real memory. The clock energy does
  follow the activity, because every macro takes both its clocks from a clock gate.
- Three checks of the top-level testbench and the budget trace (`+BUDGET_TRACE`) read signals inside
  the design, so `held_count`, `predecoder_switch`, the long run and a traced budget test fail on the
  netlist by design. The gate-level runs use `gap_late_short` and `four_patch_d15`, which have none of
  them.
- Hold before clock-tree synthesis misses in `make synth` by 10.3 ps at AXI4-Lite inputs of the
  host registers and by 2.3 ps between registers (results table). The
  layouts repair hold after clock-tree synthesis, and every unit laid out on the present SDC reached
  positive hold, the lane backend with a 40 ps margin and the others with the flow's 20 ps.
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
- A stream with a measured reference does not keep the decoder's guarantee in its first window. The
  open bottom takes the ends of a first-round data chain as measurement errors of the reference
  when that weighs no more, and the chain then stays in the patch (verification document, Threshold
  run). With a measured reference 2, 3 and 3 first-round faults give a logical failure at d = 5, 7
  and 9, and the four `first_window_*` tests fail on it. A stream started with a basis in PATCH_CFG
  (prepared start) keeps the guarantee for its prepared type, and the other type keeps the measured
  reference's weakness.
- `rk_engine_ports` stays at 89.2% of its branches over the unit and top tests that reach it. The
  points it misses belong to the engine's own clear, which the lane never runs because it sets
  `CLEAR_BY_LANE` (see Coverage closure in Verification).
- The tests of STATS_CLEAR, FRAME_CLEAR and LOGICAL_REQ against a commit or a counted event still
  sweep the write over a range of cycles, but every offset must now give the outcome that the
  interface specification states under Host registers, and either outcome is accepted only between
  the two bounds it gives. The commit start shows at no port, so the lane's waiting-window count is
  checked against the model from below only.
