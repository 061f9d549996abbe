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
| `make synth`, `make pnr` | synthesis with timing and the per-unit table, unit layouts, outside CI |
| `make gls-reset` | reset of the synthesized netlist from X in Icarus, outside CI |
| `make gls-top`, `make power`, `make power-quiet` | a top-level test on the netlist in Verilator and `report_power` on its activity, outside CI |
| `.ci/run` | everything CI runs, from a clean clone |

The register header for software is `sw/include/rk_scd_regs.h`. The specification is
`doc/interface.rst`.

## Measured results

Every figure below names the make target that measured it. The targets are the requirements' figures.
The long run and the top-level figures were measured with the predecoder on, as a user would run it.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| 99.9th-percentile latency, four d = 15 patches, p = 0.1%, 2,000 rounds | <= 1,440 cycles | 665 cycles (mean 272, max 714, 1,064 windows), seed 104: 708 (mean 269, max 776) | `make long` (`four_patch_d15_long`) |
| Failed windows, overruns, ring overflows, dropped packets, lost rounds, same runs | none | none in either lane, largest engine count 235 (X) and 227 (Z), least margin to the limit 316 cycles (seed 104: 350, 205) | `make long` |
| Windows started more than one window late, same run | none | none | `make long` |
| Growth-engine enable duty, same run | <= 25% | 8.6% (X), 8.4% (Z), seed 104: 8.4%, 8.5% | `make long` |
| Latency of three quiet d = 15 patches beside a burst on a fourth | <= 1,440 cycles | 1,153 cycles at most | `make top-burst_beside_quiet_d15` |
| Committed windows matching the model bit for bit | all | all, in every top-level test | `make test` |
| Residual syndrome after corrections (NumPy) | zero | 72 checks, 0 mismatches, 0 logical flips | `make residual` |
| d = 5 single-round, every X and Z error of weight <= 2 | corrected | corrected, with and without the predecoder | `make top-single_round_d5_exhaustive`, `make top-single_round_d5_exhaustive_predecoder` |
| Random weight-7 errors at d = 15 | corrected | corrected, with and without the predecoder | `make top-weight7_d15`, `make top-weight7_d15_predecoder` |
| Up to 6 erased data qubits at d = 7 | corrected | corrected | `make top-erasure_d7` |
| Predecoder adds no logical failure, d = 7, same errors on and off | none added | 1 failure in 6 streams both ways | `make top-predecoder_d7` |
| Predecoder throughput, heavy d = 15 windows (p = 0.3%) | <= 2 cycles per defect | 1.62 (X), 1.62 (Z) | `make run-tb_predecoder` |
| Logical failures per round at p = 0.1%, d = 5, 7, 9 | falling with d, RTL equal to the model | 1.6e-6, 1.2e-8, 0 (95% intervals 7.2e-7 to 1.7e-4, 3.1e-9 to 1.5e-5, 0 to 3.9e-4, which overlap), RTL equal to the model in every stratum, predecoder off | `make threshold` |
| Lane window time at d = 15, p = 0.1%, mean | <= 150 cycles | 181 (X), 183 (Z) | `make run-tb_lane_targets` |
| Lane window time, 99.9th percentile | <= 340 cycles | 427 (X), 460 (Z) | `make run-tb_lane_targets` |
| Planted faults killed | all, at most 2 waived | 33 of 34 killed, 1 waived as equivalent (lane, row 22) | `make mutants` |
| Window manager commits in order, union-find keeps one root and every merge | proved | bounded proofs pass, the tracker's idle checked without the extra cycle | `make formal` |
| Cells and area of the full design, ASAP7 | | 222,101 cells, 68,199 µm² of which macros 38,802 µm², 141 macros, 32,334 flops | `make synth` |
| Setup slack at 384 MHz, slow corner, before placement | >= 0 | +177 ps (to `o_syn_tready`), +1,018 ps between registers | `make synth` |
| Hold slack, fast corner, before clock-tree synthesis | >= 0 | -2.3 ps at macro write-enable pins | `make synth` |
| Control outputs of the netlist known after reset from X (Icarus) | every cycle after reset | all but `o_frm_tlast` (X for 2,410 cycles, until the first frame word, see known issues), STATUS.ready at cycle 2,056, 6 windows committed, 3.5 min and 0.8 GB | `make gls-reset` |
| Top-level test on the netlist (Verilator), power at the slow corner, quiet-chip power | | not run (see known issues) | `make gls-top`, `make power`, `make power-quiet` |
| Lane layout (`rk_decode_lane`) | routed, no DRC, slack >= 0 | not routed (see known issues) | `make pnr` |

Cells and area per unit from `make synth` (units mapped again with their hierarchy kept):

| Unit | Cells | Area (µm²) |
| --- | --- | --- |
| Decode lane, each (with predecoder 16,024, engine 11,325, peeler 4,528) | 46,866 | 23,775 |
| Window manager | 33,167 | 8,394 |
| Weight table and configuration | 29,747 | 5,591 |
| Pauli frame | 22,318 | 3,493 |
| Ingress | 12,859 | 2,335 |
| Host registers and statistics | 6,226 | 1,020 |
| Power and deadline controller | 1,608 | 220 |
| Defect compressor | 1,301 | 188 |

## Known issues

Failing tests that stay in the suite are listed in `dv/known_issues.txt`. The rest of the list is here.

- The lane misses its window-time targets (figures above) after two rounds of work on its schedule.
  Results are bit-exact, so only the schedule is affected, and the block-level latency target is met
  with room. What is left: the peeler's scan still spends a cycle on every visited entry, the next
  frontier is not prefetched during the fuse, and a union takes 3 cycles on the one node-RAM read port.
- `make pnr` does not pass. The lane (`rk_decode_lane`, 58 `fakeregfile_128x64` macros, about 30,000
  cells) was laid out three times and never finished detailed routing. Every macro has its 212 pins
  on one 33.6 µm edge in M4. With a 2 µm halo at 40% utilization, global routing needed 10 extra
  iterations to clear its overflow at those edges, and the detailed router was stopped in its first
  pass to free memory. A 10 µm halo does not fit the macros (MPL-0065). A 5 µm halo at 20%
  utilization placed, built the clock tree and routed globally with no overflow, but the detailed
  router ran out of memory (10.5 GB at 10% of its first pass) on this shared machine. We take macro
  pin access as the cause. The next step is fewer, wider macros in the lane, so that the pin edges
  face channels. The same runs show a clock tree of about 630 ps to the flops and 830 ps to the macro
  clock pins, and setup at -428 ps after clock-tree synthesis. The SDC now credits the neighbouring
  block with 500 ps of latency on input min delays, after 100 ps left 4,036 hold violations. No
  other unit was laid out this time.
- `make gls-reset` fails on one output. `o_frm_tlast` comes from a data register of the frame output
  stage (`out_last_r` in `rk_pauli_frame`) that has no reset, so it is X from reset until the first
  update word leaves the block (the first 2,410 cycles after reset in the run). `o_frm_tvalid` is
  low meanwhile, and every other control output is known from the first cycle after reset. Resetting
  that register is a one-line RTL change that we have not made.
- The top-level test on the netlist (`gap_late_short`) and both power figures have not been measured.
  The targets are in place, but the Verilator build of the 222,000-cell netlist was never started,
  because the shared machine had under 2 GB free from the time the netlist was ready. `read_vcd` on
  a Verilator VCD, `report_power` and the per-instance sums were tried on a small netlist only, and
  the split into clock-gated and free-running logic has not run. The quiet-chip power of use case 1
  is therefore still open.
- Hold before clock-tree synthesis misses by 2.3 ps at macro write-enable pins, which the layout flow's
  hold repair would fix.
- The lane budget now gives every window behind the engine its own deadline, from a stamp taken when
  it is queued (interface specification, Budget). Under the earlier rule, which charged every queued
  window a full budget against the engine window's own deadline, a quiet-chip window with three others
  queued was held to the 340-cycle register. Seed 104 of the long run failed a window that way (its
  largest engine count is 350) and then resynchronised patch 0, and so did one window of the d = 7,
  k = 14 threshold stratum. Both pass with the new rule, as do the other long-run seeds we tried (6
  and 101 to 108). The new rule lets the folded window after a burst in the first window of a stream
  commit late (1,603 cycles) instead of failing again, so `burst_refail_first_window_d15` fails (see
  `dv/known_issues.txt`).
- Under backpressure a correctable window can still fail by overrun, but only as stated under
  Failures under backpressure in the interface specification. `predecoder_switch` checks every
  failed window against that bound.
- The predecoder rule can add a logical failure with more than (d-1)/2 faults. At d = 7 on seeds 104
  and 107 of `predecoder_d7`, a DR-1-like pattern whose two defects are 4 hops apart (R = 3) is
  resolved to opposite boundaries, where the engine alone corrects it. The RTL matches the model
  there. The CI seed passes.
- The threshold run cannot separate d = 5, 7 and 9 at p = 0.1%. RTL and model counts are equal in
  every stratum and the point estimates fall with d, but d = 9 saw no failure at all and the upper
  bounds come from the strata with none. The run behind the figures has 26,540 experiments at d = 7
  (all strata), 10,000 at d = 5 and 1,720 at d = 9, fewer than the strata in the Makefile at d = 5 and
  9. It used the testbench built before the budget change, except the d = 7, k = 14 stratum, which was
  run again after it. Separating d = 5 from d = 7 needs about 16 times as many, 160,000 experiments at
  d = 5 and 425,000 at d = 7, if the failure fractions hold.
- Coverage and the gate-level run from X in Icarus have not been run, and the formal proofs are not in
  CI yet. `make formal` passes, with proofs bounded at depths of 11 to 17 cycles.
- A STATS_CLEAR that meets a counted event, and a FRAME_CLEAR in the exact cycle a window commits, are
  not tested at the top level. The lane's held-job count that feeds the budget is checked by RTL
  assertions only.
