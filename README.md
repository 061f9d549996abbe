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

Results are filled in from the runs named in each row.

## Known issues

The list is kept in `dv/known_issues.txt` for failing tests and below for missed targets and features
not built yet.
