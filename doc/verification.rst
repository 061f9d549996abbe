Verification
============

The block is checked against one transaction-level reference model written from the interface
specification. The model and the tests were written without reading the RTL bodies. Where the model and
the design disagree, the specification decides which one is changed.

Reference model
---------------

The model has two layers.

- ``rk_ref_decoder_pkg`` decodes one window of one type. It builds the graph of the window from its own
  lattice code, grows clusters in half-edge units, unites them by size, peels the forest and applies the
  region filter. It checks itself on every window: the parity of every merge, one root per cluster, an
  acyclic forest, and that every defect is covered an odd number of times by the corrections.
- ``rk_ref_model_pkg`` models everything around it: streams and reference rounds, round order, drops,
  windows and flushes, cut bitmaps, sequence numbers, update packets, resynchronisation, shadowed
  weights and configuration, the logical history, the frame bits the host reads and the counters. The
  predecoder is modelled and switchable per patch.

Some outcomes depend on timing that the specification leaves open. A test then takes them from what the
ports show:

- a failed window from the status in its header, after which the model folds it as the specification
  says,
- a ring overflow from the round that raised the ring-overflow interrupt while it was the only round in
  flight, because the ring sizes are left to the design,
- the reference round after a second failure from the first good window after the discard, from which
  the model replays the packets it kept.

Testbench
---------

The top-level testbench (``dv/top/tb_top.sv``) contains:

- a seeded phenomenological plant with data flips, measurement flips and erasures, and directed error
  injection,
- a readout front end that formats packets, obeys TREADY and counts the rounds its 8-packet buffer
  cannot take,
- a frame consumer with random stalls that checks every update packet against the model (header fields
  exactly, toggle words as a set, order per patch and type) and keeps its own frame,
- an AXI4-Lite bus-functional model,
- a residual check after every commit, logical parity at every stream end, a cycle watchdog and the RTL
  assertions.

When a host write and the window close it meets are both seen, the testbench applies them to the
model in the order the specification gives and to a copy of the model in the other order. Where the
order is free, the copy that matches the design is kept. Every such case is logged with its distance
in cycles from the close, so a test also shows which cases the two orders tell apart.

A run can dump errors and corrections (``+DUMP=<file>``), and ``dv/scripts/residual_check.py`` confirms
zero residual syndrome and reports logical parity from the dump with NumPy.

The hardest units have testbenches of their own with their own models: ingress and compressor
(``tb_front``, ``tb_defect_compressor``), window manager (``tb_window_manager``), the decode lane
(``tb_decode_lane`` against ``rk_ref_decoder_pkg``, plus ``tb_cluster_engine`` and ``tb_peeler``), the
Pauli frame (``tb_pauli_frame``), the power controller (``tb_power_ctrl``), host registers
(``tb_host_regs``), the weight tables (``tb_weight_config``), the predecoder (``tb_predecoder``
against the model's predecoder class) and the RAM wrappers (``tb_sram``). Every unit test runs the unit behind the
real clock gate with the top's enable rule, so a unit that drops its busy flag too early hangs or loses
an event.

Top-level tests
---------------

Every test runs on a fixed seed (``dv/top/tests.list``) and is run by ``make test``. Each test starts
in a process of its own, because Verilator inlines every task into the process that calls it, and one
process that called every test grew into a C++ function that took over half an hour to compile.

The stratified threshold run (``make threshold``, ``dv/top/tb_top_threshold.svh`` and
``dv/scripts/threshold.py``) runs experiments with exactly k faults per stratum on fixed seeds,
compares the RTL's failure count with the model's per stratum, and weights the strata by their
binomial probability at p = 0.1%. A short d = 5 set (``threshold_d5``) runs in ``make test``.

.. list-table::
   :header-rows: 1

   * - Test
     - What it covers
   * - ``smoke_d3``
     - one patch at d = 3, windowed, a few single errors and a final round
   * - ``registers``
     - register map, reset values, SLVERR, interrupt
   * - ``window_d5``, ``window_d15``
     - one patch windowed at p = 0.1% with a pair across the commit boundary and a time-like chain
       across the cut
   * - ``single_round_d5_exhaustive``
     - every X and Z error of weight 1 and 2 at d = 5 in single-round mode
   * - ``weight7_d15``
     - random weight-7 errors at d = 15
   * - ``four_patch_d15``
     - four d = 15 patches at p = 0.1% for 150 rounds with egress stalls
   * - ``erasure_d7``
     - up to 6 erased data qubits with their errors at d = 7
   * - ``reset_traffic``
     - reset in mid-traffic and an access in the first cycle after it
   * - ``backpressure``
     - full-rate ingress with 70% egress stalls
   * - ``gap_late_short``
     - gaps, late and duplicate rounds, short and long packets
   * - ``weight_update``
     - a weight written mid-stream takes effect at that patch's next window close only
   * - ``distance_change``, ``disable_enable``, ``mode_change``
     - reconfiguration between windows
   * - ``logical_readout``
     - logical requests before and after their round commits
   * - ``overload_burst``
     - half of the stabilizers fire for 3 rounds: overrun, failed window, interrupt, resynchronisation
   * - ``mixed_patches``, ``random_weights_d9``, ``reconfigure_storm``
     - four patches at mixed distances and modes, calibrated weights, repeated reconfiguration
   * - ``first_packet_error_d15``
     - a measurement error in the first packet of a stream is absorbed by the open bottom
   * - ``burst_refail_d15``, ``burst_refail_first_window_d15``
     - a second failed window in a row resynchronises the patch instead of folding again
   * - ``chain7_single_round_d15``
     - a weight-7 chain on an idle lane commits within the budget set from its deadline
   * - ``logical_after_restart_d3``, ``logical_request_held``
     - logical readout excludes corrections of later rounds and waits for a final round held by
       backpressure
   * - ``distance_between_streams``, ``idle_weight_buffer``
     - configuration of an idle patch takes effect at once, its weight updates wait for the next close
   * - ``ingress_backpressure``
     - egress held until the round buffer fills and TREADY stays low, nothing accepted is lost
   * - ``predecoder_d7``
     - two d = 7 patches see the same errors, one with the predecoder and one without, swapping roles
       over 6 streams. No stream may fail logically with the predecoder and not without it
   * - ``predecoder_dr1_d7``, ``predecoder_dr4_tie_d7``
     - design review cases DR-1 and DR-4 with the predecoder on, with the expected frame bits and
       escalation counts worked out by hand
   * - ``predecoder_weights_d3``
     - the predecoder runs while the X weights are all equal (also when weights outside the lattice
       differ) and escalates every X defect while one differs
   * - ``predecoder_entries_d15``
     - 32 defects held at once are resolved and a 33rd escalates the window, also when the 33 are
       spread over rounds t-R-1 to t, and not when they are further apart
   * - ``predecoder_switch``
     - predecoder enable and radius changed mid-stream on one patch while three others stream, the
       change taking effect from the patch's next window close. Every failed window must have run past
       the least limit that the ports allow (see Failures under backpressure in the interface
       specification)
   * - ``single_round_d5_exhaustive_predecoder``, ``weight7_d15_predecoder``
     - the two correction tests again with the predecoder on
   * - ``ring_overflow_d15``
     - a defect-ring and an erasure-ring overflow, the second while a closed window waits at egress
   * - ``burst_beside_quiet_d15``
     - a burst on one d = 15 patch beside three quiet ones, which must stay within 1,440 cycles
   * - ``commit_fold_refail_d15``
     - egress held over commits with a 300-cycle budget, one failed window folded into the next and
       a second failure that resynchronises the patch
   * - ``latency_histogram_d3``
     - every histogram bin and every counter, before and after STATS_CLEAR
   * - ``irq_causes``
     - every interrupt cause set, masked and cleared, and W1C writes placed around a late window
   * - ``reset_first_cycle_idle``, ``reset_first_cycle_traffic``
     - a syndrome packet, a host write, a host read and a logical request in the first cycle after
       reset, from idle and in mid-traffic, then reset values, closed streams and cleared frames
   * - ``frame_readout``
     - every frame word of every patch read through FRAME_DATA after streams, clears, a
       resynchronisation and a reset
   * - ``frame_read_race``
     - FRAME_DATA read in the cycle of an update packet's TLAST handshake and in the cycle after it
   * - ``logical_ordering``
     - LOGICAL_RESP polled back to back while the frame consumer stalls for long stretches
   * - ``write_meets_close``
     - weight and mode writes on, just before and just after a window close of one patch while the
       other patches stream

The predecoder is also on in ``four_patch_d15`` and the long run, and on some patches of about half of
the other tests. ``+PREDECODER=<hex mask>`` turns it on for the patches in the mask in every
configuration a test writes.

``four_patch_d15_long``, the 2,000-round use-case run, is kept out of CI for its length. It fails when
the 99.9th-percentile latency is over 1,440 cycles, a window is more than one window late or a lane's
engine enable duty is over 25%. On a quiet chip nothing may fail either, so it also fails on any
failed or discarded header in either lane, and on a non-zero overrun, failed-window, ring-overflow,
dropped-packet, lost-round or late-window counter read over the host bus at the end. It runs on the
CI seed and on seed 104, where a window failed under the earlier budget rule.

Targets
-------

Figures are measured by the tests named in the README's results table. A target that is missed stays
in the suite as a failing test listed in ``dv/known_issues.txt``.

Not run yet
-----------

- Coverage collection, gate-level simulation and ``make pnr`` with power. The SymbiYosys proofs run
  with ``make formal`` (see ``formal/README.rst``) and are not in CI yet.
