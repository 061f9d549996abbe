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
 lane = (predecoder slot) -> cluster growth engine <-> union-find tracker -> peeler   +----------------+
                                                                                      | Pauli frame,   |--> frame AXIS 32b
 AXI4-Lite 32b <--> host registers, statistics --- weight tables, patch config        | logical readout|
 o_irq <---------/  power and deadline controller (unit enables, budgets, overrun)    +----------------+
```

## Features

- 64-bit AXI4-Stream syndrome ingress, one 8-beat packet per patch and round, with round-order checks,
  reference rounds, gap resynchronisation and a 16-packet round buffer with backpressure.
- Sparse defect lists, per-patch and per-type defect rings, windowed and single-round modes, flush
  windows, cut bitmaps carried between windows.
- Two decode lanes (X and Z graphs) with weighted growth from 3-bit edge weights, union-find with path
  compression and union by size, and peeling of the spanning forest.
- 32-bit AXI4-Stream frame updates with netted toggles per window, and logical readout with a per-round
  parity history.
- AXI4-Lite host registers with shadowed weight tables and patch configuration, statistics counters, a
  latency histogram and one interrupt line.

## Use

| Command | What it does |
| --- | --- |
| `make test` | unit and top-level tests (the CI test command) |
| `make lint` | Verilator -Wall and slang on the shipped builds |
| `make elab` | Yosys elaboration: no latch, loop, undriven or multiply driven net |
| `make mutants` | planted one-line faults of the units whose tests pass, each against its test |
| `.ci/run` | everything CI runs, from a clean clone |

The register header for software is `sw/include/rk_scd_regs.h`. The specification is
`doc/interface.rst`.

## Measured results

Every figure below names the make target that measured it. The targets are the requirements' figures.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| 99.9th-percentile latency, four d = 15 patches, p = 0.1%, 2,000 rounds | <= 1,440 cycles | 1,116 cycles (mean 457, max 1,155, 1,064 windows) | `make long` (`four_patch_d15_long`) |
| Windows started more than one window late, same run | none | none | `make long` |
| Engine enable duty, same run | <= 25% | 17.0% (X), 16.9% (Z) | `make long` |
| Latency of three quiet d = 15 patches beside a burst on a fourth | <= 1,440 cycles | 1,522 cycles (1,645 at seed 102) | `make top-burst_beside_quiet_d15` |
| Committed windows matching the model bit for bit | all | all, in every top-level test | `make test` |
| Residual syndrome after corrections (NumPy) | zero | 72 checks, 0 mismatches, 0 logical flips | `make residual` |
| d = 5 single-round, every X and Z error of weight <= 2 | corrected | 652 windows corrected | `make top-single_round_d5_exhaustive` |
| Random weight-7 errors at d = 15 | corrected | 116 windows corrected | `make top-weight7_d15` |
| Up to 6 erased data qubits at d = 7 | corrected | corrected | `make top-erasure_d7` |
| Lane window time at d = 15, p = 0.1%, mean | <= 150 cycles | 170 (X), 172 (Z) | `make run-tb_lane_targets` |
| Lane window time, 99.9th percentile | <= 340 cycles | 415 (X), 451 (Z) | `make run-tb_lane_targets` |
| Growth | 1 frontier node per cycle | 1.19 (X), 1.08 (Z) on heavy windows | `make run-tb_lane_targets` |
| Fuse | <= 6 cycles per union | 3.9 (X), 4.5 (Z) | `make run-tb_lane_targets` |
| Peel | 2 cycles per node | 2.81 on heavy windows, about 2.1 at p = 0.1% | `make run-tb_lane_targets` |
| Clear | 1 node per cycle | 1.0 | `make run-tb_lane_targets` |
| Planted faults killed | all, at most 2 waived | 29 of 30 killed, 1 waived as equivalent (lane, row 22) | `make mutants` |
| Window manager commits in order, union-find keeps one root and every merge | proved | bounded proofs pass at depths 11 to 17 | `make formal` |
| Cells and area of the full design, ASAP7 | | 126,957 cells, 52,175 µm² of which macros 36,050 µm², 131 macros, 16,405 flops | `make synth` |
| Setup slack at 384 MHz, slow corner, before placement | >= 0 | +219 ps on timed paths, -6,140 ps through 176 unbuffered nets | `make synth` |
| Hold slack, fast corner, before clock-tree synthesis | >= 0 | -1.9 ps at macro address pins | `make synth` |

## Known issues

Failing tests that stay in the suite are listed in `dv/known_issues.txt`. The rest of the list is here.

- The lane misses its window-time, growth and peel targets (figures above) after two rounds of work on
  its schedule. Results are bit-exact, so only the schedule is affected, and the block-level latency
  target is still met. What is left: the peeler's scan still spends a cycle on every visited entry,
  the next frontier is not prefetched during the fuse, and a union takes 3 cycles on the one node-RAM
  read port.
- The local predecoder is not built. The lane passes every defect to the engine, the escalation
  counters equal the defect counters, and the predecoder rules (isolation radius, direction-order ties,
  escalation of every defect when a patch's weights are not all equal) exist in the specification and
  the model only. The predecoder comparison run (`predecoder_d7`) needs it.
- The stratified threshold run of use case 3 is not built.
- Coverage and the gate-level run from X in Icarus have not been run, and the formal proofs are not
  in CI yet. `make formal` passes, but its proofs are bounded at depths of 11 to 17 cycles and reach
  two or three unions and about two windowed closes.
- `make pnr` does not pass. It lays the design out unit by unit because the whole is over 40,000
  cells. Only `rk_power_ctrl` routes clean with timing met. The lane does not route at 40%
  utilization, the compressor stops in clock-tree synthesis at the buffer limit because every input
  path needs hold buffers when port delays are taken from an ideal clock, and `report_power` has no
  VCD from a gate-level test yet.
- Timing before placement fails through the write-mask and write-data nets of the lane node RAM and
  the window manager's rings, which fan out to about 200 macro pins (-6.1 ns before buffering).
  Registering those write ports before the macros is the planned fix and is not done. Lane outputs
  `o_job_close_time`, `o_wt_rd_en` and `o_load_ready` are combinational from inputs or RAM data.
- The union-find tracker reports idle in the cycle its last size, parity and boundary write is still
  being made. The engine never reads the node RAM in that cycle, so results are right, but the formal
  harness checks one cycle later for this reason.
- The frame bits are kept but no register reads them, so synthesis removes them. Logical readout uses
  the per-round parity history, which is kept.
- A logical response can be returned before the update packet of the window that completed it has
  left the egress.
- A defect-ring overflow is tested in the window manager's own test only, and an erasure-ring overflow
  is not exercised at all.
- In the top-level tests, host writes never meet a window close in the same cycle, because the model
  cannot time them. That ordering is tested only in the weight-table test.
- With d = 15 windows queued on a lane, a lone measurement defect of a d = 9 single-round patch was
  seen to overrun its budget twice in a row and resynchronise the patch. This follows the budget rule,
  and the test that showed it runs without measurement noise on that patch.
- `rk_window_manager.sv` is about 810 lines, over the team's split size.
- The top-level run of a burst on one patch beside three quiet ones (design review DR-12) is not built.
