Verification
============

The block is checked against one transaction-level reference model written from the interface
specification. The model and the tests were written without reading the RTL bodies. Where the model
and the design disagree, the specification decides which one is changed.

Reference model
---------------

The model has two layers.

- ``rk_ref_decoder_pkg`` decodes one window of one type. It builds the graph of the window from its
  own lattice code, grows clusters in half-edge units, unites them by size, peels the forest and
  applies the region filter. It checks itself on every window: the parity of every merge, one root
  per cluster, an acyclic forest, and that every defect is covered an odd number of times by the
  corrections.
- ``rk_ref_model_pkg`` models everything around it: streams and reference rounds, round order,
  drops, windows and flushes, cut bitmaps, sequence numbers, update packets, resynchronisation,
  shadowed weights and configuration, the logical history, the frame bits the host reads and the
  counters. The predecoder is modelled and switchable per patch.

Some outcomes depend on timing that the specification leaves open. A test then takes them from what
the ports show:

- a failed window from the status in its header, after which the model folds it as the specification
  says,
- a ring overflow from the round that raised the ring-overflow interrupt while it was the only round
  in flight, because the ring sizes are left to the design,
- the reference round after a second failure from the first good window after the discard, from
  which the model replays the packets it kept,
- the start of a window's commit from the first cycle its header is shown at egress, which bounds
  the model's count of held windows from above,
- the status and toggles of a window whose incoming cut a failed window left, when a
  resynchronisation found that failed window closed. The specification leaves that cut free, so
  the model checks the header and takes the toggles into its frame. Only their sum goes into the
  logical history, at the window's last committed round, and the escalation counters are then
  checked from below.

Windows that had closed when a resynchronisation comes still commit, each with the cut of the one
before it. The discard packet clears the cut, and the frame turns invalid with it, not with the
packet that caused the resynchronisation. When the committed rounds of a new stream jump by 32 or
more, the model folds the held rounds and moves the committed-through round to the new stream, also
when it lies below the old one.

Testbench
---------

The top-level testbench (``dv/top/tb_top.sv``) contains:

- a seeded phenomenological plant with data flips, measurement flips and erasures, and directed
  error injection,
- a readout front end that formats packets, obeys TREADY and counts the rounds its 8-packet buffer
  cannot take,
- a frame consumer with random stalls that checks every update packet against the model (header
  fields exactly, toggle words as a set, order per patch and type) and keeps its own frame,
- an AXI4-Lite bus-functional model,
- a residual check after every commit, logical parity at every stream end, a cycle watchdog and the
  RTL assertions.

When a host write and the window close it meets are both seen, the testbench applies them to the
model in the order the specification gives and to a copy of the model in the other order. Where the
order is free, the copy that matches the design is kept. Every such case is logged with its distance
in cycles from the close, so a test also shows which cases the two orders tell apart.

A PATCH_CFG write to a patch without an open stream is placed by the model against the first beat
handshake of the patch's next packet, which the front end records, and a dropped packet moves it as
the specification gives. Where that order is free the model takes the write as in force and counts
the case. The tests that place such writes require the count to stay 0, and the configuration task
waits after a write to an idle patch so that the test's next packet cannot fall there. The frame
consumer judges a window late against the DEADLINE value in force in the cycle of its TLAST
handshake.
The model also takes LOGICAL_REQ, FRAME_CLEAR and DEADLINE writes at the port cycles of the
interface specification. A logical response is taken from the model's frame after the update
packets whose TLAST handshake is in cycle max(H + 1, t) or earlier, and a request with H before
V - 1 of the previous one is refused. A FRAME_CLEAR acts after the update packets up to cycle
H + 1. The late-window counter and every histogram bin are checked exactly, from each update
packet's latency and the DEADLINE in force in the cycle of its TLAST handshake, which is the value
written with H + 2 or earlier. The port assertions require every ready, ``o_frm_tvalid``,
``o_axil_bvalid``, ``o_axil_rvalid`` and ``o_irq`` to be low in every reset cycle, the first one
included.

A WEIGHT_CMD is refused while the pending entries and the entries sealed to closed windows fill
the 16 slots of the patch. The model counts a sealed entry as in use while a write still belongs to
the closing window (H <= T + 11), and as free from the header handshake of its lane's update packet
on. The specification leaves the response open between the two, so there the model takes the
design's response and the testbench prints it.

A round of a patch whose disable flush window has just closed is judged by the disable's H against
L, the cycle in which the round's first beat would leave the round buffer (interface specification,
Streams and round order). With T2 the round's TLAST handshake, the model takes L as T2 + 2 when the
round's first beat came in the cycle after the TLAST handshake of a fast close, and as T2 + 1
otherwise. It counts a close as fast when its round has no detection event and no erasure flag
inside the lattice, no packet came in the 300 cycles before it and the model holds fewer windows
than the 8 entries of the job list. The model holds the round and drops it uncounted for H <= L - 4,
and for H = L - 3 when the write response came at H + 4, which shows that the weight unit was awake.
Otherwise the round has passed the round buffer, so the model counts its detection events and
outside bits at the old distance before it drops it. The copy of the model that takes the disable
ahead of the closing round is given the write's real H for this.

The first round after a distance-change flush is placed in the same way, by the H of the write that
made the pending configuration differ from the one in force. When the change was pending in time
the round was held, and it is the reference of the new stream under the new configuration. Otherwise
it has passed the round buffer as a plain round, so the model counts its outside bits and detection
events at the old distance, and the round becomes the reference of the new stream without taking a
basis. At H = L - 3 the model keeps the round aside until the write response shows whether the
weight unit was awake. After a change to a larger distance the plaquettes that only the new lattice
has take 0 as their previous outcomes, because the round was stored inside the old lattice.

A run can dump errors and corrections (``+DUMP=<file>``), and ``dv/scripts/residual_check.py``
confirms zero residual syndrome and reports logical parity from the dump with NumPy.
``four_patch_d15`` writes its dump in every run, and ``make residual`` checks the dump of the last
passing run of the current build, so CI does not run the test twice.

The hardest units have testbenches of their own with their own models: ingress and compressor
(``tb_front``, ``tb_defect_compressor``), window manager (``tb_window_manager``), the decode lane
(``tb_decode_lane`` against ``rk_ref_decoder_pkg``, plus ``tb_cluster_engine`` and ``tb_peeler``),
the Pauli frame (``tb_pauli_frame``), the power controller (``tb_power_ctrl``), host registers
(``tb_host_regs``), the weight tables (``tb_weight_config``), the predecoder (``tb_predecoder``
against the model's predecoder class) and the RAM wrappers (``tb_sram``). Every unit test runs the
unit behind the real clock gate with the top's enable rule, so a unit that drops its busy flag too
early hangs or loses an event.

Top-level tests
---------------

Every test runs on a fixed seed (``dv/top/tests.list``) and is run by ``make test``. Each test
starts in a process of its own, because Verilator inlines every task into the process that calls it,
and one process that called every test grew into a C++ function that took over half an hour to
compile.

The stratified threshold run (``make threshold``, ``dv/top/tb_top_threshold.svh`` and
``dv/scripts/threshold.py``) runs memory experiments in a prepared basis with exactly k faults per
stratum on fixed seeds, compares the RTL's counts with the model's per stratum and basis, and
weights the strata by their binomial probability at p = 0.1%. A short d = 5 set (``threshold_d5``)
runs in ``make test``. The figures are given under Threshold run below.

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
   * - ``stream_restart_backwards_d3``, ``gap_half_range_d3``
     - a stream from reference 1000 and, after its windows have committed, one from reference 0, and
       an open stream followed by a packet 2^15 - 1 rounds beyond the expected one. Both must run to
       the end with every window matching the model and the assertions on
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
     - one d = 7 patch over 6 streams with the predecoder, beside a model of the patch without it on
       the same rounds. No stream may fail logically in the design and not in that model
   * - ``predecoder_dr1_d7``, ``predecoder_dr4_tie_d7``
     - design review cases DR-1 and DR-4 with the predecoder on, with the expected frame bits and
       escalation counts worked out by hand
   * - ``predecoder_weights_d3``
     - the predecoder runs while the X weights are all equal (also when weights outside the lattice
       differ) and escalates every X defect while one differs
   * - ``predecoder_entries_d15``
     - 16 pairs (32 defects) in one round at d = 15 with radius 1, then with a 33rd defect, and
       split over nearby rounds. Every pair is in reach of its neighbours, so every defect
       escalates in both of its windows whatever the entry count. The 32-entry limit is checked in
       ``tb_predecoder``
   * - ``time_weight_single_round_d5``
     - a time weight written to a single-round patch makes its X table unequal, so the predecoder
       escalates every X defect until the weight is written back. A weight outside the lattice and
       one of the Z table change nothing for X
   * - ``predecoder_cut_pairs_d5``
     - measurement errors that leave a time pair across the cut, in a first window and in later
       ones, for both types. Every pair goes into the cut bitmap, nothing escalates and both frames
       stay empty
   * - ``predecoder_switch``
     - predecoder enable and radius changed mid-stream on one patch while three others stream, the
       change taking effect from the patch's next window close. Every failed window must have run past
       the least limit that the ports allow (see Failures under backpressure in the interface
       specification)
   * - ``single_round_d5_exhaustive_predecoder``, ``weight7_d15_predecoder``
     - the two correction tests again with the predecoder on
   * - ``ring_overflow_d15``
     - a defect-ring and an erasure-ring overflow, the second while a closed window waits at egress
   * - ``resync_cut_gap_d3``, ``resync_cut_new_stream_d3``, ``resync_cut_overflow_d15``
     - a time pair across the cut of window 0, and a resynchronisation while windows 0 and 1 wait
       behind a dense d = 15 window of another patch in both engines: a gap in the same stream, a
       gap in the next stream after a final round, and an X defect-ring overflow at d = 15. Window 1
       must take the cut of window 0 and commit nothing, and in the first case a logical X request
       that it answers must read no flip. The engine must still hold the dense window when the
       resynchronisation comes
   * - ``burst_beside_quiet_d15``
     - a burst on one d = 15 patch beside three quiet ones, which must stay within 1,440 cycles
   * - ``commit_fold_refail_d15``
     - egress held over commits with a 300-cycle budget, one failed window folded into the next and
       a second failure that resynchronises the patch
   * - ``flush_behind_heavy_d15``, ``close_behind_buffer_d15``, ``quiet_after_touched_d15``
     - design review cases R4-2, R4-3 and R4-4, each with a heavy d = 15 window in the X engine and a
       later window of the lane behind it (see Budget cases below)
   * - ``long_wait_far_behind_d15``
     - design review case R5-2, a heavy window that starts 40,000 cycles after its close with a
       window behind that closed 35,000 cycles after it (see Long waits below)
   * - ``latency_histogram_d3``
     - every histogram bin and every counter, before and after STATS_CLEAR
   * - ``latency_over_stamp_d3``
     - one d = 3 window held at egress until 65,600 cycles after its close must count as late in both
       lanes and land in the last histogram bin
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
   * - ``disable_then_packet_d3``
     - a disable pending at a window close, and at a final round, with the next rounds of the patch
       back to back behind the closing one. They are dropped and counted, and a later enable opens a
       new stream
   * - ``disable_race_d3``, ``disable_race_d7``
     - a quiet closing round with a disable pending, and right behind it a round with a detection
       event, an outcome bit and an erasure flag outside the lattice. An enable is written at every H
       from T + 5 to T + 32. Up to T + 11 it cancels the flush, from T + 14 the round is dropped
       with none of its events or outside bits counted and the next round opens a new stream. Also
       with no enable, and with a distance change pending, where the round is the reference of the
       new stream at the new distance. Each case starts from reset and checks every counter
   * - ``late_disable_d3``, ``late_disable_d7``, ``late_disable_awake_d3``,
       ``late_disable_awake_d7``
     - the same two rounds with no change pending, and a disable written at every H from T + 5 to
       T + 11, which makes the closing window its flush window. Behind the fast close the round
       (TLAST at T2 = T + 8) would leave the round buffer at L = T + 10. It is held and dropped
       uncounted up to T + 6, and at T + 7 when the weight unit was awake. Later it has passed the
       round buffer, and its events and outside bits are counted before it is dropped. In the awake
       tests a 7-error chain of patch 1 (d = 15, single-round mode) keeps a growth engine busy, and
       every disable must be answered at H + 4. A later round is dropped and an enable opens a new
       stream. Each case starts from reset and checks every counter and every later window
   * - ``lost_behind_disable_d3``, ``lost_behind_disable_late_d3``
     - a disable pending in good time when round 106 closes window 0 of a d = 3 stream, and round
       109 behind it, back to back and 3,000 cycles later. The round skips two rounds but is
       dropped, so it counts no lost rounds, no event and no outside bit, and IRQ_STATUS holds the
       dropped-packet bit alone. Both update packets of the flush window must match the model
   * - ``lost_past_hold_disable_d3``
     - the same gap round behind a fast close of round 106, with the disable written at T + 9,
       after L - 3 of round 109 and before the close is taken. The round has passed the round
       buffer, so its outside bits are counted before the window manager drops it, and it counts
       no event and no lost rounds
   * - ``cfg_before_first_packet``
     - enable, disable, distance and mode written to an idle patch 7 and 2 cycles before the first
       beat of its next packet, and a dropped packet followed by the next one 1 and 3 cycles after
       its TLAST
   * - ``final_meets_pending_change``
     - a final round closes the window that a pending distance or mode change would make a flush
       window, which then has a closed top and the old configuration
   * - ``two_cfg_writes_one_close``
     - two PATCH_CFG writes before one close, the second restoring the configuration in force,
       changing the mode alone or changing the mode with the distance
   * - ``discard_keeps_pending``
     - a gap discards the stream while a distance change, a predecoder change and 16 weight updates
       are pending, and all of them wait for the new stream's first close
   * - ``deadline_write_meets_tlast``
     - DEADLINE written from 5 cycles before to 2 cycles after the TLAST handshake of an update
       packet held at egress, which is judged by the value in force in that cycle
   * - ``reset_with_outputs_held``
     - reset while a toggle word, a write response and a read response wait with their readies low
       and ``o_irq`` is high, with ``i_frm_tready`` high in reset. No frame word is handed over,
       the four outputs are low from the first reset cycle, no old response comes after reset and
       the first frame word is a header
   * - ``register_rw_cycles``
     - reads of IRQ_ENABLE, DEADLINE, FRAME_ADDR and FRAME_DATA with their AR handshake in H and
       H + 1 of a write, PATCH_CFG and PATCH_ACTIVE of an idle patch at their bounds, the first
       cycle of ``o_axil_rvalid`` of each read (A + 3 for FRAME_DATA, A + 2 otherwise), and the
       first cycle of ``o_axil_bvalid`` for every row of the write-response table
   * - ``irq_clear_meets_event``
     - a W1C of the late-window bit from H = T - 2 to T + 4 around a granted late TLAST, kept exactly
       when T >= H - 1, and refused WEIGHT_CMD writes (weight 0, full pending buffer) whose weight
       error and interrupt are set in the cycle in which ``o_axil_bvalid`` rises
   * - ``logical_req_spacing``
     - a second LOGICAL_REQ at H = V - 2 of a waiting request gets SLVERR and leaves the first
       response, one at V - 1 is taken, with LOGICAL_RESP read at V - 1 and V
   * - ``frame_clear_meets_read``, ``frame_clear_meets_logical``
     - FRAME_CLEAR from H = A - 3 to A + 1 around a FRAME_DATA read of a set word, which must
       return the cleared word exactly when A >= H + 2, and from H = T - 3 to T + 2 around the held
       TLAST of the window that completes a waiting request and flips its round. The result must
       keep only that window for H <= T - 2, nothing for H = T - 1, and everything for H >= T. The
       second sweep runs from a cleared frame and again after a window has flipped an earlier round
   * - ``distance_flush_round_order``
     - a distance-change flush followed by the next round in order, by a gap of three rounds, by
       copies of the closing round and the round before it, and by both. Copies are dropped, a gap
       counts lost rounds without a discard packet, and the next packet taken is the reference of
       the new stream
   * - ``weight_slots_at_header``
     - a WEIGHT_CMD that finds the 16 slots of a patch full, from T + 2 after the close that seals
       them to one cycle after the header handshake of a lane's update packet held at egress. It is
       refused while it belongs to the closing window and taken from the header handshake of a lane
       whose entries are sealed, and either response is accepted between the two
   * - ``budget_write_at_start``
     - BUDGET_X, BUDGET_Z and DEADLINE written from 3 cycles before to 40 cycles after the engine
       start S of a single-round d = 15 window with 112 defects, with the old and the new value on
       either side of its count. The window must run with the new value exactly when H <= S - 2
   * - ``limits_in_force_d15``
     - the same window, with one write landing at H = S - 2 or S - 1 and the lane's budget and
       DEADLINE written again while it counts. Two windows must commit where the last written
       values would let them fail, and two must fail where those values would not, so the failure
       check must take the values in force at S
   * - ``logical_resp_busy``
     - LOGICAL_RESP read from H + 1 of a request until its response, each time after a response
       with valid, result, invalid and expired set. Every read that returns busy must return 0 in
       bits [3:0]
   * - ``weight_time_alias_d5``, ``weight_time_alias_swapped_d5``
     - two WEIGHT_CMD writes of one X time edge before one close at d = 5, named as location 1
       and 129 in either order. The Z lane is held on an earlier window by dense Z rounds, so the
       second write takes a lower pending slot than the first once that lane frees a slot. The
       later write must hold, so every X weight is 2 again, the predecoder resolves an isolated X
       measurement error and the X escalations counter reads the model's 0
   * - ``weight_time_alias_dense_d5``
     - 24 periods of two closes at d = 5 with both lanes busy, each with two or three pairs of
       writes that name one time edge as L and L + 128 under random weights, and a space-edge write
       between the two names. Every window must match the model, and the model's tables must follow
       the writes in order
   * - ``first_window_x3_d7``, ``first_window_z3_d7``, ``first_window_min_d5``,
       ``first_window_min_d9``
     - the first-round fault sets of Threshold run below, each in one stream after a quiet reference
       and closed by a final round. Every window must match the model, and both logical parities
       must be unchanged after a perfect decode of the syndrome left at the end. All four fail on
       that check and are listed as known issues
   * - ``prepared_starts_d3``, ``prepared_starts_d7``
     - every stream start that the host causes (enable, final round, distance change) with basis
       none, X and Z. The basis is armed with the enable, with the disable before it and kept by a
       read-modify-write, mid-stream, just before a final round whose next reference follows back to
       back, and with the distance change. A basis armed before a gap must stay armed through the
       gap's reference and be taken after the next final round. PATCH_CFG and PATCH_ACTIVE are read
       when the basis is armed, pending, in force and taken, and a basis of 3 is refused
   * - ``prepared_fault_sets_d7``
     - the two d = 7 fault sets that failed at a stream's first window in the threshold run with a
       measured start, each under a prepared start of the failing type, which must correct them
   * - ``prepared_first_window_random``
     - 192 prepared streams at each of d = 5, 7 and 9 on four patches, the basis alternating, with 1
       to (d - 1)/2 random faults in the first window. No stream may end with a syndrome or a
       logical flip of its prepared type
   * - ``prepared_rmw_distance``
     - a prepared start with corrections, then a distance change by read-modify-write of PATCH_CFG,
       whose stream must take a measured reference
   * - ``prepared_single_round_d5``
     - prepared starts of both bases in single-round mode, then a mode change written with a basis,
       which keeps the stream and leaves the basis to the start after the next final round
   * - ``prepared_basis_meets_close``
     - a basis write at d = 5 placed from T - 2 to T + 30 and after the first update word around
       the close of a stream's first window (fast, and slowed by an erasure flag), and from T - 2
       to T + 14 around a final round whose next reference follows back to back (fast, and slowed).
       The copy of the model that matches is kept where the order is free, and the next start must
       take the basis (see Prepared start below)
   * - ``prepared_last_window_back_to_back``
     - design review case DR-15 at d = 7. A basis written after the last normal close or just
       before the final round must be taken by the reference that follows the final round back to
       back. Three of the five references carry a single measurement error on the prepared type,
       at Z (1,0) or X (1,1), which a closed bottom behind a measured reference would turn into a
       wrong readout
   * - ``prepared_reference_erasures_d7``
     - design review case DR-16. Four and six data qubits erased in the reference of a prepared
       start at d = 7, each with an error that the prepared type sees, once with one of them
       flagged again in round 0, for both bases. The prepared type must correct them
   * - ``prepared_resync_first_window``
     - a gap in the first window of five prepared streams at d = 5, started after an enable, a
       final round and a distance change, after 0 to 2d - 1 window rounds. The packet after the gap
       must be a measured reference whose measurement error and erasure flags count as measured,
       and a basis written before the gap must stay pending through it, come into force at the new
       stream's first close and be taken after the next final round
   * - ``late_distance_reference_d5``, ``late_distance_reference_d7``
     - a quiet closing round with nothing pending and the next round back to back, then a change
       from d to d - 2 written at every H from T + 5 to T + 11, which makes the closing window its
       flush window. The next round would leave the round buffer at L = T + 10. Up to T + 6, and at
       T + 7 with the weight unit awake, it is held and is the reference at d - 2. Later it has
       passed the round buffer and is judged as a plain round at d, takes no basis and leaves it
       armed. It flips an outcome and flags a qubit that only the lattice of d has, so its outside
       bits and events tell the two apart. Every H runs with no basis and with a basis in force from
       an earlier close, and three with the basis written with the change. A basis left armed must
       be taken by the start after the new stream's final round. Each case starts from reset and
       checks PATCH_CFG, PATCH_ACTIVE and every counter
   * - ``flush_gap_reference_d5``, ``flush_gap_reference_d7``
     - a change from d to d - 2 pending in good time, and a first packet after the flush that skips
       1 to 3 rounds, with no basis, a basis in force from an earlier close and a basis written
       with the change. It must count lost rounds with ``IRQ_LOST_ROUNDS``, send no discard packet,
       leave the frame valid (a logical response) and count its outside bits at d - 2. It takes no
       basis, PATCH_CFG and PATCH_ACTIVE must read an armed basis after it and after the new
       stream's first close, and the start after the new stream's final round must take the basis
   * - ``flush_reference_outside_d3``
     - every X and Z bit that only the d = 5 lattice has, set in the last six rounds of a d = 3
       stream whose closing window is the flush window of a change to d = 5. The d = 5 reference
       after it has all outcomes 0, so the defect counters must stay at 0 and the outside-bits
       counter must hold 96

Prepared start
~~~~~~~~~~~~~~

The model keeps the start basis as one more PATCH_CFG field, in force at a window close or at once
on an idle patch. The reference of a stream whose previous state was closed (by a final round, a
disable or a distance-change flush) is a start that the host caused and takes the basis in force,
which clears it in force and in PATCH_CFG unless a later write is still pending. The reference after
a gap, a ring overflow or a replay after a second failure takes none, and so does the first packet
after a distance-change flush that shows a gap. For the prepared type the model loads zero
reference outcomes, adds the reference's erasure flags to round 0 of the first window (each qubit
once) and closes that window's bottom, flush windows included. The predecoder's erasure rule then
sees the reference's flags in the prepared type's window only.

The reference after a distance change takes the basis only when the change held it at the round
buffer. A round that had already passed the round buffer when the change came into force was judged
as a plain round at the old distance, so it takes no basis and the basis stays armed for the next
start that the host causes (interface specification, Start basis). The model places it by the
change's H as described under Testbench above.

The first packet after a distance-change flush that shows a gap is the reference of the new stream
at the new distance and counts as a start after a resynchronisation (interface specification,
Prepared start). The model counts its lost rounds and its outside bits at the new distance, takes
no basis and leaves an armed basis in force. ``flush_gap_reference_d5`` and
``flush_gap_reference_d7`` check this with a basis in force from an earlier close and with a basis
written with the change. PATCH_CFG and PATCH_ACTIVE must read the basis after the reference and
after the new stream's first close. The reference carries a measurement error on the prepared
type's corner plaquette, so a taken basis would also change the defect counters, which are checked
after the reference and after that close. The start after the new stream's final round must take
the basis and end its stream with no syndrome and no logical flip of the prepared type.

The events of the reference after a distance-change flush, which the defect counters count, are
taken against its measured outcomes for a prepared type too (interface specification, Counters).
They are checked by the defect counters after every case of ``prepared_starts_d3`` and
``prepared_starts_d7``. The model first took those events against zero outcomes, both tests failed
on the counters, and the specification now states the measured outcomes, which the design counts.
Every window and every register read of both tests matches the model.

The four tests of a late distance change and of a gap after the flush (``late_distance_reference_d5``,
``late_distance_reference_d7``, ``flush_gap_reference_d5`` and ``flush_gap_reference_d7``) ran on
the top testbench built with coverage from the RTL of commit 9ae91a7, and all four pass. In both
late tests the reference was held for a change at T + 5 and T + 6 and had passed the round buffer
from T + 8, whatever the basis. At T + 7 the write response came at H + 5 with no basis and with
the basis written with the change, so the round had passed, and at H + 4 with a basis in force from
an earlier close, so it was held. Each test had 11 references past the hold, whose events and
outside bits were counted at the old distance, and the 6 bases they left armed were taken by the
start after the new stream's final round. Each gap test ran six cases, and no reference after the
gap took a basis. In the four cases with a basis PATCH_CFG and PATCH_ACTIVE read it armed after the
reference and after the new stream's first close, and the start after the final round took it and
ended its stream with no logical flip. On the same build the ten ``prepared`` tests,
``gap_late_short``, ``distance_change``, ``distance_flush_round_order``, ``disable_race_d3``,
``disable_race_d7``, the four ``late_disable`` tests, ``reconfigure_storm``, ``mixed_patches``,
``discard_keeps_pending``, ``final_meets_pending_change``, ``two_cfg_writes_one_close``,
``cfg_before_first_packet``, ``write_meets_close`` and ``distance_between_streams`` passed.
``make test`` and ``make coverage`` were not run on it. In the data of those runs every bin of
``flush_reference_cg`` was hit. Each gap test hit the gap bin without a basis 2 times and the gap
bin with a basis 4 times, and no other test that ran hit the latter.

These cases are not tested:

- a late change to a larger distance, whose round past the hold leaves 0 as the previous outcomes
  of the plaquettes that only the new lattice has,
- a late change behind a slow close, where L comes later than T2 + 2 and the order is free,
- a late change whose reference also shows a gap,
- a gap after a change to a larger distance with a basis armed. The gap tests change to d - 2,
- PATCH_CFG and PATCH_ACTIVE read near L of a late reference. The tests read them once the
  reference has settled.

A basis write that meets a window close is placed like any tracked write (see Testbench above). At
a close in mid-stream the copies differ in PATCH_ACTIVE, which shows the basis after the window's
first update word only when the closing window took the write, so the testbench reads PATCH_CFG
and PATCH_ACTIVE there and charges a mismatch to the copy that expects other values. Either way the
next start must take the basis. At a final round whose next reference follows back to back, the
copy that takes the write first lets that reference take the basis, and the other leaves it armed
for the start after. Which one is stated depends on L of the reference (Streams and round order in
the interface specification), not on the bounds of Writes near a close. Behind a fast close the
reference's TLAST is at T2 = T + 8 and L = T + 10, so the reference takes the basis for H <= T + 6,
and for H = T + 7 when the write response came at H + 4. Behind a slow close only H <= T + 5 is
stated. The copies are told apart by PATCH_CFG and PATCH_ACTIVE after the new stream's first close.

At a prepared start the plant clears the errors that the prepared type sees, and flips on the
reference's outcomes of that type stand for measurement noise that the block must ignore. The frame
is not cleared, so the logical check is relative. The frame checker and the model keep the frame as
it stood before the first window of each stream, and at the end of a prepared stream, whose final
round is measured perfectly, the errors since the start times the stream's corrections must leave
no syndrome and an even parity on the prepared type's logical support. Reference erasures are placed
so that the prepared type never holds more faults than it can correct, counting a flip twice and an
erasure once.

The two d = 7 sets of ``prepared_fault_sets_d7`` are those of Threshold run below, with the same
round numbers. With a measured start both leave the model's frame with a syndrome on the failing
type after the final round, and with the prepared start the model corrects both.

The six tests ran on the top testbench built with ``COVERAGE=0`` from the RTL of commit 7a0b6fc.
``prepared_fault_sets_d7``, ``prepared_first_window_random``, ``prepared_rmw_distance`` and
``prepared_single_round_d5`` pass. In ``prepared_first_window_random`` none of the 576 prepared
streams (192 at each distance) ended with a syndrome or a flip of its prepared type, and none of
their measured types flipped after a readout decode either, which the test counts but does not
require. ``prepared_starts_d3`` and ``prepared_starts_d7`` failed on the defect counters alone
before that change and pass after it, on the build of the meeting tests. The rest of the top-level suite passed on the same build, the four first-window tests
of a measured start failing as listed.

The four tests of meetings, back-to-back references, reference erasures and gaps
(``prepared_basis_meets_close``, ``prepared_last_window_back_to_back``,
``prepared_reference_erasures_d7`` and ``prepared_resync_first_window``) ran on the top testbench
built with coverage from the RTL of commit 61ab017, and all four pass. Every one of the 31 basis
writes of ``prepared_basis_meets_close`` was told apart by the two copies, 7 of them in a band
where the order is free. The write response came at H + 5 in every case, so the weight unit woke
for each write, and the write at T + 7 behind a fast close left the basis to the start after. A
write at T + 7 with the weight unit awake was not reached. On the same build the six earlier
prepared-start tests, ``write_meets_close``, ``smoke_d3``, ``distance_change``,
``gap_late_short`` and ``reset_traffic`` passed. ``make test`` and ``make coverage`` were not run
on it. In the data of those runs every bin of ``prepared_start_cg``, ``c_prepared_reference_erasures``
and ``c_basis_write_meets_close`` was hit, and the new tests alone hit every bin but a distance
change with basis none, which ``prepared_rmw_distance`` hits.

Budget cases
~~~~~~~~~~~~

Each of these tests runs its stimulus twice. Patch 0 (d = 15, no predecoder) opens a stream whose
window 0 holds measurement errors on the first X plaquettes in window round 3 (``+HEAVY`` of them),
so that window is slow in the X engine. A later X window closes while it works:

- ``flush_behind_heavy_d15``: the final round of patch 0 follows the closing round at once, so its
  flush window waits behind the heavy one. A window of patch 1 (d = 3, predecoder on, no defects)
  closes one budget later and commits without the engine while the flush window still waits.
- ``close_behind_buffer_d15``: 15 packets of patches 2 and 3 (d = 15, predecoder on, no defects)
  with ``+ERASURES`` erasure flags each follow the heavy closing round back to back, and the closing
  round of a patch 1 window (d = 3, no predecoder) comes after them. The erasures slow the
  compressor, so that round reaches the window manager long after its TLAST.
- ``quiet_after_touched_d15``: the closing round of a quiet patch 1 window (d = 3, no predecoder)
  follows the heavy closing round at once.

The first pass runs at the reset deadline, or at the largest deadline in ``quiet_after_touched_d15``,
and measures the heavy window's charged count (its count plus 45/16 cycles per touched entry) and its
age. The second pass writes a deadline from them. In
the first two tests the heavy window's formula, with the later window counted from its close, then
falls short of its charged count, so the heavy window must fail. In the second the heavy window must
still work when the late round reaches the window manager, which it does at ``+HEAVY=40``. In the
third the formula lies 20 cycles above the charged count, so the heavy window commits, and its peel
and clear must fit in the charge. A failed window must have run its count past its own deadline,
or its charged count past the least limit of the windows behind that the ports allow.

The Budget paragraph of the interface specification also says that the limit leaves each waiting
window a full budget within its deadline. We check that for the later window, as the time it was
left: the deadline less its latency, plus its own count. It must be at least the budget register.
This holds only while the limit of the window ahead is its formula and not the floor, so the test
fails as not built when the formula, with the later window counted from the ports, falls under the
budget register. The count, the touched list and the window ahead are read from the power and
deadline controller's inputs, as described under Failures under backpressure.

``discard_behind_heavy_d15`` runs the same heavy window, and the packet right behind its closing
round skips a round of patch 1 (d = 3, no predecoder), whose stream has closed no window yet. The
gap discards that stream, so a discard of patch 1 waits in the X lane while the heavy window counts.
A discard takes no engine time and is not counted among the windows behind the engine. The second
pass writes a deadline that puts the formula without the discard half a budget above the heavy
window's count, where the discard, counted from its close, would pull it about half a budget below.
The heavy window must commit, and a failure must have run past the least limit that the ports
allow, which leaves discards out. The test fails as not built when the discard closed outside the
heavy window's count, or when the formula with the discard would not have fallen below the count.
It failed on an earlier budget, which counted the discard (the heavy window failed at count 579,
where the least formula without the discard is 897), and passes on the current one.

The three tests failed on the earlier budget rule (R4-2 to R4-4 in the design review). In
``flush_behind_heavy_d15`` the window of patch 1 stays queued behind the heavy window until that
window ends, so the out-of-order commit of R4-2 does not arise there. ``tb_power_ctrl`` covers it
with a later window that commits first and with random commit starts in any order. With one cycle
charged per touched entry ``quiet_after_touched_d15`` still failed, because the peel and clear take
about three cycles per entry.

With the charge of 45/16 cycles per entry all three pass at ``+HEAVY=40``. The heavy window counts
727 with 80 touched entries (charged count 952). In ``quiet_after_touched_d15`` it commits, its peel
and clear take 251 cycles where 225 are charged, and the quiet window is left 403 of its 340. In
the other two it fails at its formula, and the later window is left 523 (flush) and 537 (behind the
buffer). Over the windows of ``four_patch_d15`` the peel and clear took about 12 cycles plus 2.2 to
2.8 per entry. The charge first counted against the engine window's own deadline as well, which
made ``predecoder_d7_seed107`` fail (R4-7 in the design review). It now counts only in the limit of
the windows behind.

``quiet_after_touched_d15`` runs at ``+HEAVY=112``, a measurement error on every X plaquette of the
patch, which is the heaviest window of this pattern. At the reset deadline the heavy window of
``+HEAVY=60`` and more fails its first pass. With the quiet window behind it its limit is 998, and it
overran at a charged count of 1,007 or 1,008 at every load from 60 to 112, so the calibration pass
runs at a deadline of 65,535. At ``+HEAVY=112`` the heavy window counts 2,179 with 224 touched entries
(charged count 2,809). Its peel and clear take 683 cycles where 630 are charged, 3.05 per entry, and
the quiet window is left 376 of its 340.

``held_round_listed_first_d15`` runs the heavy window with B = 100 and two X windows of d = 3
patches behind it. Patch 1 has a change to single-round mode pending, so the closing round of its
window 0 is held at the round buffer until the round before it has reached the window manager. Two
packets of patch 3 (d = 15, predecoder on) with ``+ERASURES`` erasure flags each keep the compressor
busy ahead of both, and the closing round of a patch 2 window arrives ``+SPACING`` cycles after the
held round and passes it. The patch 2 window then reaches the engine first, which shows that it was
listed first. With 90 erasures and a spacing of 120 the two closes are 118 cycles apart, so the limit
with the terms in listing order lies B = 100 cycles below the limit in close order. The first pass
runs at a deadline of 65,535, and the second writes the deadline that puts the heavy window's
charged count halfway between the two limits (902 and 1,002 for a charged count of 952). The heavy
window must then commit, and the test fails as not built when the charged count falls outside that
band or the held window reaches the engine first. It fails on a controller that takes the terms in
listing order (R8-13 in the design review), where the heavy window overran at a charged count of 912.

``+BUDGET_TRACE`` prints every engine start, change of the waiting windows and overrun of both lanes
with the controller's count, charge and limit and the windows that the ports show waiting, and the
length of every peel and clear with its touched list.

Long waits
~~~~~~~~~~

The Budget formula has plain differences of cycle counts. The stamps at the controller's ports have
32 bits, and the controller holds their differences where it narrows them to the 16-bit age and the
21-bit distance from the engine's start. We check the review cases R5-2, R5-3, R6-1 and R6-2 and
their neighbours on their own:

- ``tb_power_ctrl_long_waits`` runs the controller bench with 16 windows per lane, each started after
  a wait in real cycles. The engine windows wait 20,000 to 66,000 cycles, mostly with the deadline
  register at 65,535. The windows behind closed 32,767, 32,768, 32,769 and 35,000 cycles after the
  engine window, or 30,000 and 40,000 cycles before it, and one of them has waited 70,000 cycles.
  Two cases put the limit of the windows behind at its hold of 65,535, one with a charged count of
  65,536, and one puts the own limit at 65,355 with 8,000 touched entries and no window behind.
  Every window is checked at its limit and one cycle past it. The bench lists windows in close
  order, each about 20 cycles after its close, and its model keeps closes and ages as cycle counts
  from reset that never wrap. It takes about two million cycles, so it runs apart from
  ``tb_power_ctrl``.
- ``tb_power_ctrl_wrap_marks`` runs the same bench on R6-1 and R6-2. In the first, one window
  waits over 65,536 cycles and two more are listed behind it in turn, and a third starts at age 100
  with the reset deadline. In the second, two windows are listed 65,736 cycles after the first of
  them closed, and the second starts 65,664 cycles after its close. Both are checked at their
  formula limits (1,260 and the budget register of 340) and one cycle past them.
- ``long_wait_far_behind_d15`` builds R5-2 at the ports. The deadline register is 65,535 and egress
  is held from the start. Four windows of patch 1 (d = 3, no predecoder) close just before the
  heavy window of patch 0. Three of them fill the X lane's commit path and the held egress stops
  the peel of the fourth, so the heavy window waits for the engine. The next patch 1 window closes
  35,000 cycles after the heavy one, and egress is let go 40,000 cycles after it. The heavy
  window's own limit is then about 25,400 and the limit of the windows behind about 60,000, so it
  must commit. A failed window is checked against the port bound, and the test fails as not built
  when the heavy window started less than 40,000 cycles after its close, when the patch 1 window
  did not wait behind it from more than 32,767 cycles after its close, or when the heavy window
  committed with a charged count that the budget register alone allows.

``tb_power_ctrl_long_waits`` and ``long_wait_far_behind_d15`` pass on the controller as it stands.
Before the fix of R5-2 and R5-3 they failed, and in the unit bench 11 of the 16 windows per lane
overran at the wrong count:

- A window behind that closed 32,768 or more cycles after the engine window cut the limit to the
  budget register (R5-2). The window held at 65,535 overran as soon as that window was listed.
- A window behind that closed 40,000 cycles before the engine window raised the limit instead, and
  the count ran past it with no overrun.
- An age of 65,536 cycles or more wrapped, and the count ran past its own limit of 340 with no
  overrun (R5-3).

In ``long_wait_far_behind_d15`` the heavy window starts 40,011 cycles after its close, with the
patch 1 window behind it closed 35,008 cycles after it. It now commits at count 727 and charged count
952 against an own limit of 25,444. Before the fix it failed at count 124 and charged count 349.

Close order and the count's carry
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two more runs of the controller bench take the stamps of the windows behind from the close order
and cross the carry of the controller's cycle count. In both the model keeps a lane's waiting
windows in close order, ties in offer order, and counts every limit from the first seven of them
that are not in the engine.

- ``tb_power_ctrl_close_order`` offers closes out of stamp order. The directed cases run with the
  deadline register at 1,440 and a budget of 100. The first is the case of R8-13: the engine's
  window starts at age 101, and windows closed 20 and 50 cycles after it are offered as 50, then
  20. The formula gives 1,109, so the window must not overrun at counts of 1,080 and 1,109, and
  the counted cycle that reaches 1,110 must raise the overrun two cycles later, as the Budget rule
  gives. The other cases charge 450 cycles of touched entries, offer the engine's own window
  between or after the others, offer a late close in the cycle of an engine start, in the cycle of
  a commit start or during the count, and use equal stamps, a window that leaves from the middle
  and nine windows offered newest first. Three of them run again across the carry and the wrap of
  the count, with a late close whose stamp lies above the count's low bits. In the random traffic
  one close in three is offered without waiting for the later closes already listed, and the
  second half starts from a count forced 20,000 cycles below 2^32.
- ``tb_power_ctrl_count_carry`` places windows on both sides of the carry (2^32) and of the wrap
  (2^33) of the count, in close order. Per lane and crossing, the engine's window closes before and
  starts after it, counts across it while the list changes, closes after it behind a window that
  closed before it, and waits 40,000 cycles across it at a deadline of 65,535. The random traffic
  starts 20,000 cycles below 2^32 and leaves its mid-traffic reset 20,000 cycles below 2^33.

The testbench forces ``now_r`` of the controller and releases it in the same cycle, while the
lists are empty and both lanes are idle, or holds it over the last edge of a reset. Verilator keeps
the forced value until the next clock edge, and the testbench checks that and then all 33 bits of
the count in every cycle. The model adds the offset of the forced start to its cycles from reset.
The controller's assertions are turned off for the clock edge that sees each jump, because the
count's own assertion would fire there.

The two runs above pass on the controller as it stands. ``tb_power_ctrl_close_order`` failed on the
controller that took the windows behind in listing order: every out-of-order case overran at the
listing-order limit, for example at a count of 1,080 in the case of R8-13. With the model switched to listing
order, the same run agreed with that controller in every cycle, directed limits apart.

``tb_power_ctrl_past_limit`` runs the controller bench without its model. It lists three windows
with waits of 2^31 + 10 and 2^31 + 200 cycles between them, so that the first is older than the
third by more than the stamp limit, and checks that each lane lists each of them exactly once, that
their commit starts empty the lists, and that a window alone after them overruns exactly one count
past its own limit L0, as one before them does.
It failed on the first form of the close-order insert, which wrote the third window twice and lost
the second (R9-1 in the design review).

Requests that meet
~~~~~~~~~~~~~~~~~~

The interface specification places STATS_CLEAR, FRAME_CLEAR and LOGICAL_REQ against port
handshakes, either at an exact cycle or between two bounds with the order free between them. These
tests place the write at a range of offsets from the port event that leads to the meeting, and
every offset must give the outcome that the specification states there. Only inside a free range is
either outcome accepted, and every sweep must reach both stated outcomes. H is the cycle of the
write's AW and W handshake and T the TLAST handshake of the event, both seen at the ports. A
counter is loaded with a nonzero count before each probe, so that a clear that did nothing cannot
pass for an event counted after it. The first five tests below pass on the current design. In
``stats_clear_lane`` the design lost the defects from H = T + 9 or T + 10 and the escalations from
T + 36, inside the free ranges, and counted the overrun up to H = T + 444. In
``stats_clear_lost_rounds`` every gap reached the counters in T + 18, so it was counted up to
H = T + 16 and its bit was kept by a W1C up to H = T + 17, with F in T + 71.

- ``stats_clear_egress`` places STATS_CLEAR from H = T - 6 to T + 6 around the granted TLAST of a
  late update packet (committed windows, late windows, histogram bin) and of a discard (failed
  windows). The packet must be counted exactly when T >= H. With only the late-window or the
  failed-window interrupt enabled, ``o_irq`` must rise in T + 3. Each probe also reads total cycles
  with its AR handshake A from H + 1 to H + 13, and the read must return A - H - 1.
- ``stats_clear_lane`` places it from H = T + 1 to T + 100 after the TLAST of a round with one event
  of each type. Defects must be counted up to H = T + 6 and escalations up to T + 15, and both must
  be lost from H = F - 1, where F is the first header handshake of the window's update packets
  (either lane for defects, the counter's own lane for escalations). Each probe reads total cycles
  as above. The overrun of a d = 15 window with a 300-cycle budget is found by bisection. With only
  the overrun interrupt enabled, ``o_irq`` shows the cycle X in which the overrun bit is set. X must
  lie from T + 18 to F + 1, and the overrun must be counted exactly when X >= H + 3.
- ``stats_clear_lost_rounds`` sends a gap packet of 1 to 24 rounds in the open stream of a
  single-round d = 3 patch, followed back to back by the round that closes the next window, whose
  first header is F. STATS_CLEAR is placed from H = T - 24 to H = F + 3 around the gap packet's
  TLAST T. The gap must be counted up to H = T + 14 and lost from H = F - 1, and the count must
  equal the model's. A second sweep places a W1C of the lost-rounds bit over the same range, which
  must keep the bit up to H = T + 15 and clear it from H = F. With only that interrupt enabled,
  ``o_irq`` shows the cycle X in which the bit is set. X must lie from T + 17 to F + 1, the clear
  must count the gap exactly when X >= H + 3 and the W1C must keep the bit exactly when X >= H + 2.
  A bit that ends clear with no rise of ``o_irq`` is a lost event and fails.
- ``frame_clear_meets_commit`` places FRAME_CLEAR from H = T - 5 to T + 4 around the granted TLAST
  of a window with toggles and of a discard. The frame words and a logical response must match the
  model with the clear first exactly when T >= H + 2, and the model with the packet first
  otherwise. After a discard the invalid flag must be set exactly when the clear came first, and
  after a window it must stay clear.
- ``logical_meets_commit`` places a LOGICAL_REQ for the round that the window completes at
  k = H - t from -5 to 4, with t the granted TLAST. The window flips the parity of that round, so an
  answer taken before the commit would be wrong. With only IRQ_LOGICAL_DONE enabled, ``o_irq`` must
  rise in t + 4 for k <= -1 and in H + 5 for k >= 0. The sweep runs twice, once with a LOGICAL_RESP
  read whose AR handshake is in the cycle before that, which must return the response, and once
  with the read two cycles before, which must return busy.
- ``held_count`` compares the number of windows in the power controller's list of a lane, less the
  engine's own, with the model in every cycle. It may not exceed the model's count of
  the last three cycles, and it must be exactly 3 while a heavy d = 15 window is in the X engine
  and three other patches' windows wait, with egress free and with egress held. No port shows when
  a commit starts, so the count is checked from below only inside that interval.

The predecoder is also on in ``four_patch_d15`` and the long run, and on some patches of about half
of the other tests. ``+PREDECODER=<hex mask>`` turns it on for the patches in the mask in every
configuration a test writes.

``four_patch_d15_long``, the 2,000-round use-case run, is kept out of CI for its length. It fails
when the 99.9th-percentile latency is over 1,440 cycles, a window is more than one window late or a
lane's engine enable duty is over 25%. On a quiet chip nothing may fail either, so it also fails on
any failed or discarded header in either lane, and on a non-zero overrun, failed-window,
ring-overflow, dropped-packet, lost-round or late-window counter read over the host bus at the end.
It runs on the CI seed and on seed 104, where a window failed under the earlier budget rule.

Predecoder against the engine alone
-----------------------------------

``predecoder_d7`` failed on seeds 104 and 107 with the RTL equal to the model, so the rule was at
fault. Both seeds place the DR-1 pattern at d = 7 while a measurement error moves one of its defects
up a round. The window then holds a at (t, i, j) = (1, 3, 1), next to the left boundary, and c at
(2, 4, 4), three edges from the right boundary and four hops from a. With R = 3 both were isolated,
so a was resolved to the left boundary and the engine took c to the right one. The engine alone
grows c for three hops, and in that step c touches the cluster around a as well as its own boundary.
Peeling then joins c to a through data qubits (3,1), (4,2) and (4,3). Both matchings weigh 4 and
differ by a logical operator, and the engine's choice matched the injected error. Seed 107 is the
same window in another stream.

The reach rule escalates a pair or single that another defect c reaches within b(c) + 1 hops, so a
is escalated here and the window decodes as the engine alone decodes it. With equal weights and no
erasure near the resolved defects, a resolution that no other defect reaches forms a cluster that
no other cluster touches, so the engine's other clusters grow, merge and peel exactly as they would
with it. The two tests stay in the suite as ``predecoder_d7_seed104`` and ``predecoder_d7_seed107``.

The +1 is needed for singles, since the tie in the same step is what spoiled seed 104. A pair is
even after half an edge and would only need hop(c, m) <= b(c), but we keep one bound for both.

``predecoder_d7`` runs one patch (d = 7 unless ``+DISTANCE`` gives another) for 6 streams of 120
rounds, with the DR-1 pattern placed in every stream, and the predecoder on for the whole run or off
with ``+COMPARE=off``. The plant's
errors depend only on the seed, the distance and the noise, so a run with the predecoder and a run
without see the same detection events. A second instance of the reference model, configured without
the predecoder, takes the same rounds, and a stream end that fails logically in the design and not
in that model is an error of the run, so the CI runs on seeds 104 and 107 still catch the case
above within one run.

``make predecoder-compare`` runs ``predecoder_d7`` at d = 7 and d = 9, p = 0.5% and 0.1%, on seeds
1 to 40, once with the predecoder and once without, 320 runs in all. Every committed window is
checked against the model as in every top-level test. Each run prints the logical parity of every
stream end and type, and the target pairs the two runs of a seed and counts the stream ends that
fail with the predecoder and not without it (added) or the other way round (removed). A stream end
with a residual syndrome in either run (a match to the open bottom) is left out.

A window that fails by overrun in these runs is not taken as a mismatch at once. The model takes the
failed status from the header, and at the end of the run the window's count is checked against the
least limit allowed under Failures under backpressure in the interface specification, as in
``predecoder_switch``. A window that failed at a count within that limit is an error. A stream end
with a failed window in either run is left out of the pairing and counted apart, because the fold
into the cut bitmap changes the decoding that follows.

A second failed window in a row resynchronises the patch (Resynchronisation in the interface
specification) at a time the model cannot know. As in ``burst_beside_quiet_d15``, the frame checker
takes each lane's unexpected discard and the packets after it loosely until the first good window.
That window's first round names the reference of the new stream, and the model restarts from the
kept packet of that round and checks every later window exactly. The test checks each discard
against the packets around it:

- it follows a second failed window in a row in one of the lanes, and in that lane it is the next
  packet, because the next window closes d rounds (at least 2,688 cycles) later, after the failed
  window has stopped,
- both lanes send the same number of discards, and no more than there were second failures,
- its sequence number follows the window before it, and its first round is that window's first
  round plus 2d,
- the lane's next window follows its sequence number and starts at a later round.

A third failed window in a row, or a lane that sends no good window after its discard before the
stream is drained, is an error. A window that fails between a discard and the first good window has
no close time in the checker, so it cannot be checked against the bound and fails the run. Rounds
are lost in a discard, so a stream end with a discard in either run is left out of the pairing,
counted apart and named in the target's output.

``make predecoder-compare COMPARE_MODEL=1`` runs the same streams on the reference model alone
(``dv/unit/predecoder/predecoder_compare.sv``). Its two patches draw the same errors as the patch of
the top test and swap the predecoder between streams, and both are printed and paired as the top
runs are. It also decodes every window of the predecoder patch with and without the predecoder and
counts the windows whose committed toggles or cut differ.

The earlier form of ``predecoder_d7`` drove both settings in one run, on two patches with the same
errors half a round apart. Their windows met in the same engine, and at p = 0.5% two windows that each
take the X engine about 1,000 cycles cannot both meet a 1,440-cycle deadline. In 21 of 160 runs the
second window failed by overrun, as the Budget rule allows, so the target measured engine sharing
rather than the predecoder. Engine sharing under the budget is covered by the budget cases above, and
no two-patch run is kept here.

The table gives the counts of ``make predecoder-compare``, in which all 320 runs pass. Seed 26 at
d = 9 and p = 0.5% with the predecoder failed X windows 15 and 16 one after the other, at counts of
1,272 and 1,268 against least port limits of 1,265 and 1,258, and the patch resynchronised. Both
lanes sent their discard, the new stream matched the model, and the two stream ends of that stream
are left out. Seed 36 at the same size failed X window 16 in both runs, past the least port limit.
Every other window matched the model. Of the 1,920 paired stream ends, 96 are left out with a
residual syndrome, 1 with a failed window and 2 with a discard. The model alone
(``COMPARE_MODEL=1``) gives the same failure counts over all 480 stream ends of each configuration,
with no window decoded differently. A stream end is counted once per type.

.. list-table::
   :header-rows: 1

   * - d
     - p
     - Stream ends
     - Failures with
     - Failures without
     - Added
     - Removed
   * - 7
     - 0.5%
     - 480
     - 39
     - 39
     - 0
     - 0
   * - 7
     - 0.1%
     - 480
     - 10
     - 10
     - 0
     - 0
   * - 9
     - 0.5%
     - 480
     - 13
     - 13
     - 0
     - 0
   * - 9
     - 0.1%
     - 480
     - 1
     - 1
     - 0
     - 0

The same run on the model before the reach rule added 3 failures at d = 7 (1 at 0.5% and 2 at
0.1%), each from one window that decoded differently, and none at d = 9.

The comparison has no erasures. An erasure two or more rounds from a resolved defect can still give
another defect a path of weight 0 towards it, which neither the reach rule nor the erasure rule
covers. We have not measured how often this changes a decision.

Threshold run
-------------

``make threshold`` estimates the logical failure rate per round of use case 3 at p = 0.1% for
d = 5, 7 and 9, with the predecoder off. An experiment is a memory experiment in a prepared basis,
one stream of 3d rounds on a patch after a quiet reference round, closed by a final round that the
plant measures perfectly. Before the reference the host arms the basis in PATCH_CFG on the idle
patch, and the plant clears the errors that the prepared type sees (X errors for basis Z, Z errors
for basis X). The prepared type's reference outcomes are random, because the block must ignore them.
Experiment e is a Z-basis experiment when e + floor(e/4) is even and an X-basis experiment
otherwise, so every patch alternates between the bases. The basis follows from the index alone, and
the reference outcomes come from a generator of their own, so a seed places the same faults as it
did before the prepared start.

The fault locations are an X and a Z flip of every data qubit in every round and a flip of every
plaquette outcome in every round but the final one, 1,086 at d = 5, 3,018 at d = 7 and 6,454 at
d = 9. Stratum k places exactly k faults on locations drawn at random. A Z-basis experiment fails
when logical Z has flipped and an X-basis experiment when logical X has, after a perfect
single-round decode of the syndrome left at the end. The prepared type must end without a syndrome,
because its stream has a closed bottom and a closed top. The other type keeps a measured reference
and the open bottom, and its logical flips are counted and reported beside the rate, not in it.

The frame is not cleared between experiments. The testbench keeps, per patch and type, the frame at
that type's last prepared start and takes each parity from the plant's errors times the frame times
that base. Failures and flips are counted in the frame that the testbench builds from the update
packets and in the model's frame, and the two counts must be equal per stratum and basis. The model
must also have opened one prepared first window per experiment.

The rate pools both bases. It is the sum over the strata of the binomial weight of k faults times
the stratum's failure fraction, divided by 3d. The 95% interval comes from Jeffreys draws per
stratum (``dv/scripts/threshold.py``), and a stratum that was not run counts as always failing in
the upper bound. The script also gives each basis's point rate, the measured type's flips per round
by the same sum with no stratum taken as 0, and which of the three intervals overlap. A point rate
that rises with the distance is an error, while two distances without a failure are not.

The strata of 1 to (d - 1)/2 faults hold 57% of the weight at d = 5, 59% at d = 7 and 23% at d = 9.
No simulation can bound their failure fraction low enough, so the rates rest on the decoder's
guarantee that every fault set of weight up to (d - 1)/2 in a window is corrected. With the prepared
start it covers the prepared type's first window too. With ``--guarantee``, which ``make threshold``
passes, the script takes those strata as never failing in the rate and in both bounds. A failure of
the prepared type with at most (d - 1)/2 faults on its graph is an error in the testbench and in the
script. An X flip and a Z-plaquette outcome flip lie on the graph of the Z plaquettes, a Z flip and
an X-plaquette outcome flip on that of the X plaquettes. The guarantee is tested, not proved, and is
backed by:

- ``single_round_d5_exhaustive``, every X and Z error of weight 1 and 2 at d = 5 in single-round
  mode,
- ``weight7_d15``, random weight-7 errors at d = 15,
- ``prepared_fault_sets_d7``, the two d = 7 sets of the measured start below under a prepared start,
- ``prepared_first_window_random``, 1 to (d - 1)/2 random faults in the first window of a prepared
  start,
- the strata of this run below (d + 1)/2 faults, with data and measurement faults anywhere in the
  stream. With the measured start 6,000 experiments at d = 5, 6,500 at d = 7 and 7,000 at d = 9 did
  not fail, and none failed in the smoke or the full run of the prepared basis below.

Two plusargs of the testbench serve to check the run itself. ``+FROM=<e>`` starts a stratum at
experiment e and only draws the faults of the experiments before it, so a failure of a long stratum
can run again alone. ``+MEASURED_START`` arms no basis and so gives back the measured start, as a
control of the guarantee check.

Measured start
~~~~~~~~~~~~~~

Until the prepared start, every experiment started from a measured reference of both types and
failed when either logical parity changed. That run contradicted the guarantee at the start of a
stream, which is the reason for the prepared basis. Both d = 7 experiments that failed with 4 faults
come from seed 1 (experiment 16,237 on patch 1 and 8,619 on patch 3) and have three faults on one
graph in the first round of the stream. A run of the first 16,240 experiments of that stratum prints
both again, with rounds counted from 0 at the first round after the reference.

- X flips on data qubits (2,1), (4,3) and (6,3) in round 0, and a Z flip on (0,3) in round 16
- Z flips on (0,2), (0,4) and (1,5) in round 0, and a Z flip on (1,0) in round 8

The fourth fault is corrected by the flush window in both, and the three first-round faults fail
alone.

The model follows the decoding rules of the interface specification here, and the failure comes from
the open bottom. With a measured reference, data errors E in the first round give the same detection
events as data errors E' plus measurement errors of the reference on the ends of the chain
C = E + E'. Every first-round defect lies one time edge from the open bottom. With equal weights a
first-round cluster that is still odd after one edge of growth therefore reaches the boundary
through its down edges, in the same step as through any space edge of that length. It joins the
boundary through the down edge of its first defect in load order, because down comes before the
diagonals, and the peel explains its parity with that edge even where the data errors weigh the
same. The down edge is dropped at commit, so C stays in the patch with its syndrome held in the
reference and no later window sees it. The final decode then matches the ends of C to their nearest
boundaries or to each other. The stream fails when this completes a logical operator. That is the
case when C runs from one boundary past the middle of the patch, when C between two absorbed ends is
longer than their two boundary distances together, or when chains from both boundaries end closer to
each other than to their own boundaries.

``+REF_TRACE`` prints the defects, clusters, corrections and committed edges of every window that
the model decodes. In the X set, window 0 holds the plaquettes (2,1), (3,2), (4,3), (5,4) and (6,3),
which form one cluster in the first growth step. In the second step (2,1) joins the boundary
through its down edge. The peel commits (3,2) and (5,3) and drops that down edge, where both
explanations weigh 3. The chain from the lower boundary to (2,1) stays, and the final decode takes
(2,1) to the upper boundary, two qubits away, with (1,1) and (0,2). In the Z set window 0 commits
(0,3) and drops the down edges of (0,2) and (2,6), again 3 against 3, and the final decode adds
(0,1), (1,0) and (2,6).

A chain of m qubits from one boundary fails for m >= (d + 1)/2. With faults on every other qubit
counted from the absorbed end and on the qubit at the boundary, the engine absorbs it from
(m + 1)/2 faults rounded up, at equal weight when m is odd. The fewest faults on one graph are then
at or below (d - 1)/2 at every distance, so the guarantee does not hold in the first window of a
measured start.

.. list-table::
   :header-rows: 1

   * - d
     - Fewest faults
     - (d - 1)/2
     - Fault set in round 0
     - Test
   * - 5
     - 2
     - 2
     - X on (2,1), (4,3)
     - ``first_window_min_d5``
   * - 7
     - 3
     - 3
     - X on (2,1), (4,3), (6,3)
     - ``first_window_x3_d7``
   * - 9
     - 3
     - 4
     - X on (4,1), (6,3), (8,3)
     - ``first_window_min_d9``

``make first-window-search`` decodes every fault set of one size on one graph in the first rounds of
a stream with the model alone, each closed as an experiment of the measured start. Over the data and
outcome flips of rounds 0 to 2 (0 and 1 at d = 9) no single fault fails at d = 5 and no pair fails
at d = 7 or 9. At d = 5, 12 of the 6,105 pairs on the graph of Z flips and 16 of the 6,105 on the
graph of X flips fail, all of them data flips in round 0. At d = 7, 457 and 638 of the 62,196
triples of round 0 fail on the two graphs. The rates of the measured start took the strata up to (d
- 1)/2 faults as 0 and so left these sets out. The 28 pairs at d = 5 alone would have added about
6e-7 per round, a fifth of its d = 5 figure, and the triples at d = 7 about 3e-9. The three tests in
the table and ``first_window_z3_d7`` fail on their logical check and are listed as known issues.

A prepared start closes the bottom of the prepared type's first window, and the memory experiment in
the prepared basis is the experiment that the field quotes, so ``make threshold`` now runs it.
``prepared_fault_sets_d7`` runs both d = 7 sets under a prepared start of their failing type, which
corrects them. In the prepared-basis run experiment 16,237 is a Z-basis experiment and 8,619 an
X-basis one, so both sets lie on the graph of the prepared type.

The measured start was run in full on the top testbench built with ``COVERAGE=0`` from commit
834df6e, whose RTL is that of the release. Every entry of ``THRESHOLD_STRATA`` ran with the command
line of ``make threshold``, three at a time, in 2.5 hours of wall time and 6.8 hours of
simulation, 93,000 experiments at d = 5, 222,500 at d = 7 and 60,000 at d = 9. Every stratum had the
same failure count in the RTL and the model, 182 failures at d = 5, 16 at d = 7 and none at d = 9.

.. list-table::
   :header-rows: 1

   * - d
     - Failures per round, measured start
     - 95% interval
     - Without the guarantee
   * - 5
     - 2.9e-6
     - 2.3e-6 to 3.9e-6
     - 2.3e-6 to 1.3e-4
   * - 7
     - 3.8e-7
     - 2.0e-7 to 1.1e-6
     - 2.0e-7 to 6.8e-5
   * - 9
     - 0
     - 0 to 8.8e-6
     - 0 to 2.0e-5

With the guarantee the intervals of d = 5 and 7 separated and those of d = 7 and 9 did not.

Prepared basis
~~~~~~~~~~~~~~

The prepared-basis run was first run as a smoke, on the top testbench built with
``COVERAGE=0``. ``make threshold`` ran with ``THRESHOLD_STRATA="9:1:22:300 7:1:16:300 5:1:10:300"``
and ``JOBS=2``, 300 experiments in every stratum (150 per basis) on seed 1, in 9.9 minutes of wall
time. It passed, with the same counts in the RTL and the model in every stratum and basis.

.. list-table::
   :header-rows: 1

   * - d
     - Experiments
     - Failures
     - Flips of the measured type
     - Failures per round
     - 95% interval
   * - 5
     - 3,000
     - 10, in the strata of 5 to 10 faults
     - 9
     - 9.9e-7
     - 1.7e-7 to 4.4e-5
   * - 7
     - 4,800
     - 0
     - 2
     - 0
     - 0 to 8.9e-5
   * - 9
     - 6,600
     - 0
     - 0
     - 0
     - 0 to 1.1e-4

All three intervals overlap, as expected at this size. Both d = 7 fault sets above also ran alone
with ``+FROM``. Under the prepared start both are corrected. With ``+MEASURED_START`` both fail
again, and the first, with three faults on its graph, stops the run on the guarantee check.

The full run, ``make threshold TOP_BUILT=1 COVERAGE=0 JOBS=6`` on commit 2b0ca0d, ran every entry of
``THRESHOLD_STRATA``, 375,500 experiments with the strata and seeds of the measured start, in 88
minutes beside other work. It passed: RTL and model counts were equal in every stratum and basis,
and no experiment broke the guarantee.

.. list-table::
   :header-rows: 1

   * - d
     - Failures per round
     - 95% interval
     - Z basis alone
     - X basis alone
     - Measured type's flips per round
   * - 5
     - 1.3e-6
     - 8.9e-7 to 2.0e-6
     - 1.6e-6
     - 9.2e-7
     - 1.2e-6 (89 flips)
   * - 7
     - 3.6e-8
     - 3.9e-9 to 5.9e-7
     - 7.2e-8
     - 2.7e-11
     - 2.1e-7 (10 flips)
   * - 9
     - 0
     - 0 to 8.7e-6
     - 0
     - 0
     - 0

The point rates fall from d = 5 to 7 to 9. The intervals of d = 5 and 7 do not overlap, and those of
d = 5 and 9 and of d = 7 and 9 do.

Gate-level runs
---------------

The gate-level runs take the flattened netlist of the last ``make synth``, the installed ASAP7 cell
Verilog (RVT, typical corner) and the macro models in ``dv/macros``. They run outside CI, and
``make pnr`` calls them after the layouts.

.. list-table::
   :header-rows: 1

   * - Target
     - Simulator
     - Run
   * - ``make gls-reset``
     - Icarus Verilog 13
     - reset from X (``dv/gls/tb_gls_reset.sv``)
   * - ``make gls-top``
     - Verilator 5.052
     - ``gap_late_short`` from the top-level test list, with its VCD
   * - ``make power``
     - OpenSTA
     - ``report_power`` at the slow corner on the VCD of ``gap_late_short``
   * - ``make power-quiet``
     - Verilator 5.052, OpenSTA
     - ``four_patch_d15`` on the netlist and ``report_power`` on its VCD

In the reset run every flop starts at X, and the macro models are built with ``RK_GATE_LEVEL``, which
leaves their words at X instead of random values. ``i_rst_n`` is held low for the four cycles that the
specification asks for, with every valid input low. From the first cycle after reset, every control
output must be 0 or 1 in every cycle: ``o_syn_tready``, ``o_frm_tvalid``, ``o_frm_tlast``, the
AXI4-Lite ready, valid and response outputs and ``o_irq``, and ``o_frm_tdata`` while valid. The run
then polls STATUS until ``ready``, enables patch 0 at d = 3 with the predecoder, sends 13 rounds with a
data error and a measurement error, drains the update packets and reads the committed-window counter.
Flops that the RTL leaves without reset may stay at X inside.

``gap_late_short`` was chosen for the netlist because it runs both lanes of a d = 5 patch at p = 0.2%
with the predecoder, frame backpressure, a resynchronisation and a logical readout in about 80
rounds. It is checked against the model exactly as at RTL. The RTL's own assertions are not in the
netlist and are not checked there. Verilator has no X, so X propagation is covered by the reset run
only.

Three checks of the top-level testbench read signals inside the design: the waiting-window count of
``held_count``, and the engine-window and budget-margin monitors of ``predecoder_switch`` and the long
run. The netlist does not keep those signals, so with ``RK_GATE_LEVEL`` each of them reports an error
instead. Those tests cannot pass on the netlist. ``gap_late_short`` and ``four_patch_d15`` use none
of them.

The Verilator build takes the installed combinational cells, but the flop (``DFFHQx4``) and the clock
gate (``ICGx1``) come from ``dv/gls/asap7_seq_cells.sv``. The installed models build every flop from
UDPs with a notifier and delayed inputs, which Verilator schedules with several triggers per flop. A
synthetic netlist of 24,000 gates and 3,400 flops ran 60 cycles a second with the installed models
and 3,900 with ours. ``make gls-reset`` uses the installed models. The reset test also passes with
ours in Icarus, with the same figures.

Activity is dumped from the start of the test (after the testbench's own reset) to its end. The
Verilator build leaves the cell and macro models out of the trace (``dv/gls/gls_trace.vlt``), so the
VCD of the netlist carries its nets only, and it traces with ``--trace-underscore`` because Yosys
names most nets with a leading underscore. ``read_vcd``
annotates pins, not nets, so ``sta.tcl`` writes the net of every cell pin and port from the netlist
it has read, and ``dv/gls/vcd_pins.py`` rewrites the VCD with every pin on the variable of its net.
The activity is therefore the netlist's own, and every pin on a net takes the activity of its driver.
A net that is missing from the VCD leaves its pins unannotated.

The testbench clock period is 10 ns and the VCD ticks are 10 ps. The make rule rewrites the tick as
2.604 ps on the fly, so that one testbench cycle lasts the SDC period, because ``report_power`` takes
toggle rates per second of simulated time. ``vcd_pins.py`` measures the period of the clock port over
the dump. ``sta.tcl`` fails the run in these cases:

- the VCD clock period differs from the SDC period by more than 0.1%
- more than 1% of the pins that need an activity get none from the VCD
- the report has no total

The flattened netlist keeps unit names on flops and macros only, so ``sta.tcl`` finds the clock-gated
units from the clock gates. Their share is every flop and macro clocked by a gate, the gates, and the
logic that feeds only those endpoints. Logic that also feeds a free-running flop (the host registers,
the power controller and the port gating) is reported apart.

Coverage
--------

Every testbench is built once with Verilator line, branch and user coverage (``--coverage-line
--coverage-user``), and every test run writes its own data file (``build/coverage/<test>.dat``).
There is no second simulation pass for coverage. ``make coverage`` merges the files of the last
``make test`` with ``verilator_coverage`` and sums them per RTL file with
``dv/scripts/coverage.py``. It also leaves an lcov file (``build/coverage/merged.info``) and
annotated sources (``build/coverage/annotate``) for reading what was missed.

- A line counts as hit when any line or branch point that covers it was hit.
- Branches are the if, else and ``?:`` points that Verilator records, plus every case item.
- Only the files of ``rtl/rk_scd.f`` count. Testbenches, the RAM macro models and the cover monitors
  do not.
- The target fails when lines or branches of the shipped RTL are under 90%, when a cover point was
  never hit, when a test has no data file or wrote no points, when a module file has no points, when a
  line of a data file cannot be parsed, and when an exclusion matches no RTL line.

Exclusions are kept in ``dv/coverage_exclusions.txt``, one per line with its reason. Besides the
assertion section of every module, from ```ifndef SYNTHESIS`` to its ```endif``, they hold:

- case items and if branches that end in ``return`` inside a function (the neighbour, opposite and
  lowest-direction functions of ``rk_peeler`` and the neighbour function of ``rk_cluster_engine``).
  Verilator 5.052 places a branch counter after the branch's statements, and the return jumps past
  it, so these points never count although the lines run on every call. We saw this in the C++ that
  Verilator writes for ``tb_peeler``, where the counters of these items are never incremented.
- choices fixed by a parameter, where every instance takes one side (``TYPE`` in the isolation
  array, ``CLEAR_BY_LANE`` in the engine sequencer).
- the default items of reset state registers and the distance-class guard of the predecoder, which
  no legal job reaches.

No RTL is left out because a test does not reach it.

Cover points on internal signals are bound into the RTL from ``dv/cover/rk_cover_bind.sv``, so the
RTL files carry none. They sit on the union-find tracker, the predecoder and its isolation array,
the decode lane ports, the window commit ports and the top. The bind file is compiled into every
testbench, so a unit test counts wherever it instantiates a bound module. Cover points seen at the
ports (syndrome stream, frame updates, host bus and resets) are covergroups and cover properties in
``dv/top/tb_top_cover.svh``.

.. list-table::
   :header-rows: 1

   * - Plan item
     - Cover points
   * - design-review cases
     - ``c_dr1_escalate_partner_not_adjacent``, ``c_dr2_logical_request_waits``,
       ``c_dr3_mode_change_in_stream``, ``c_dr4_two_boundary_edges``, ``c_dr5_weight_zero_slverr``,
       ``c_dr6_resync_while_window_waits``, ``c_dr7_event_ring_overflow``, ``c_dr8_fold``,
       ``c_dr9_commit_stalled_budget_stopped``, ``c_dr11_union``, ``c_dr12_three_windows_queued``,
       ``c_r2_1_open_bottom_defect``, ``c_r2_2_second_failure_resync``,
       ``c_r2_3_budget_from_deadline``, ``c_r2_4_logical_request_after_restart``,
       ``c_r2_5_distance_of_idle_patch``, ``c_r2_6_unequal_weights_escalate``,
       ``c_r3_1_engine_runs_while_held``, ``c_r3_2_escalate_erasure``,
       ``c_r3_4_reset_after_weight_write``, ``c_r3_5_time_weight_single_round``,
       ``c_r3_6_same_edge_twice``, ``c_r3_7_frame_write_meets_read``
   * - windowing corner cases
     - ``c_pair_straddles_commit_boundary``, ``c_pre_pair_across_commit``,
       ``c_boundary_and_merge_same_step``,
       ``c_merge_through_erased_edge``, ``c_time_chain_crosses_cut``,
       ``c_distance_change_window_in_flight``
   * - predecoder outcomes
     - ``c_pre_pair``, ``c_pre_pair_second``, ``c_pre_single_space_boundary``,
       ``c_pre_single_top_boundary``, ``c_pre_single_bottom_boundary``, escalations
       ``c_pre_escalate_crowded``, ``c_pre_escalate_partner_crowded``,
       ``c_pre_escalate_interior_single``, ``c_pre_escalate_after_overflow``, DR-1, R2-6 and R3-2
       above, and ``c_pre_array_overflow``
   * - interrupts and counters
     - ``irq_cause_cg`` (one bin per IRQ_STATUS bit, read by the host with the interrupt high),
       ``c_event_*`` for every counter event, the overflow counters (dropped packets, ring overflows,
       lost rounds) among them
   * - prepared start
     - ``prepared_start_cg`` (the start cause, enable, final round or distance change, with the basis
       taken, none, X or Z, as the model judges each reference), ``c_prepared_reference_erasures``
       (a prepared start whose reference flags erased qubits), ``c_basis_write_meets_close`` (a
       PATCH_CFG write of a basis with H from T - 8 to T + 14 of a close of its patch)
   * - host, ports and resets
     - ``c_host_write_at_window_close``, ``frame_header_cg`` (status, flush, lane),
       ``c_syn_gap``, ``c_syn_late_or_duplicate``, ``c_syn_short_packet``, ``c_syn_long_packet``,
       ``c_syn_stall``, ``c_frame_read_meets_update_end``, ``c_reset_traffic_every_port`` and one
       point per port, ``c_first_cycle_syndrome``, ``c_first_cycle_host``

DR-10 (a sampling method), DR-13 (a synthesis figure), DR-14 (covered by DR-3 and DR-6), R3-3 (no
unit of the block uses the one-port RAM wrapper) and R3-8 (union-find with unit weights, no design
change) have no cover point. The cover monitors of the isolation array and the tracker read internal
signals by name (``oldest``, ``pair_first``, ``root_x_r``, ``cluster_x_r``), so a rename there must
be followed in the bind file.

Coverage costs build time and little run time. We timed ``make run-<test>`` with ``COVERAGE=0``
(plain) and with the default ``COVERAGE=1`` under ``/usr/bin/time``. The machine was loaded, so CPU
time is compared and not wall time.

.. list-table::
   :header-rows: 1

   * - Test
     - Build CPU, plain
     - Build CPU, coverage
     - Run CPU, plain and coverage
   * - ``tb_pauli_frame``
     - 56 s
     - 70 s (+24%)
     - 0.4 s and 0.4 s
   * - ``tb_host_regs``
     - 207 s
     - 229 s (+10%)
     - 0.2 s and 0.2 s

Verilator warns ``SIDEEFFECT`` on the case items of ``rk_host_regs`` in coverage builds only. The
items call a pure function, so the warning is harmless.

A bound cover point has one instance per instance of the module it is bound to (both lanes and the
unit tests), and it counts as hit when any instance was hit. A module of instances and assigns only
(``rk_decode_lane``) has no points and is reported as such. The tracker point for a cluster with
boundary contact that merges without the boundary node as its root was dropped, because the
boundary node always stays the root of such a cluster. The interrupt causes are sampled on every
read of IRQ_STATUS.

The figures below come from an earlier ``make test`` of ``.ci/run`` and its ``make coverage``,
before the coverage closure below. Lines were at 98.5% (3,022 of 3,069) and branches at 93.5% (4,614
of 4,934). Five files were under 90% of their branches: ``rk_engine_ports`` (89.2%),
``rk_cluster_engine`` (85.7%), ``rk_peeler`` (89.6%), ``rk_predecoder_array`` (84.1%) and
``rk_predecoder`` (86.9%). Of the 79 cover points 77 were hit. ``c_pre_pair_across_commit`` (a
resolved time pair across the cut) and ``c_r3_5_time_weight_single_round`` (a time-weight write to a
patch in single-round mode) were never hit in that run. Closing them is described under Coverage
closure below.

The hit counts of that run, summed over the instances of each point:

.. list-table::
   :header-rows: 1

   * - Cover point
     - Hits
   * - ``c_boundary_and_merge_same_step``
     - 38,717
   * - ``c_merge_through_erased_edge``
     - 16,440
   * - ``c_dr11_union``
     - 179,755
   * - ``c_r2_6_unequal_weights_escalate``
     - 532
   * - ``c_job_resolved_without_engine``
     - 2,630
   * - ``c_pre_pair``
     - 2,444
   * - ``c_pre_pair_second``
     - 2,441
   * - ``c_pre_pair_across_commit``
     - 0
   * - ``c_pre_single_space_boundary``
     - 834
   * - ``c_pre_single_top_boundary``
     - 156
   * - ``c_pre_single_bottom_boundary``
     - 8
   * - ``c_dr4_two_boundary_edges``
     - 6,083
   * - ``c_pre_escalate_crowded``
     - 15,543
   * - ``c_dr1_escalate_partner_not_adjacent``
     - 766
   * - ``c_pre_escalate_partner_crowded``
     - 553
   * - ``c_r3_2_escalate_erasure``
     - 1,053
   * - ``c_pre_escalate_interior_single``
     - 73
   * - ``c_pre_escalate_after_overflow``
     - 3,328
   * - ``c_pre_array_overflow``
     - 104
   * - ``c_pair_straddles_commit_boundary``
     - 1,921
   * - ``c_time_chain_crosses_cut``
     - 1,605
   * - ``c_r2_1_open_bottom_defect``
     - 1,034
   * - ``c_dr9_commit_stalled_budget_stopped``
     - 96,682
   * - ``c_r3_1_engine_runs_while_held``
     - 897
   * - ``c_lane_overrun``
     - 12,389
   * - ``c_dr6_resync_while_window_waits``
     - 17
   * - ``c_dr8_fold``
     - 97
   * - ``c_r2_2_second_failure_resync``
     - 46
   * - ``c_distance_change_window_in_flight``
     - 9
   * - ``c_r2_5_distance_of_idle_patch``
     - 108
   * - ``c_dr3_mode_change_in_stream``
     - 9
   * - ``c_host_write_at_window_close``
     - 5
   * - ``c_dr12_three_windows_queued``
     - 26,838
   * - ``c_r2_3_budget_from_deadline``
     - 7,057
   * - ``c_event_dropped_packet``
     - 58
   * - ``c_dr7_event_ring_overflow``
     - 3
   * - ``c_event_lost_rounds``
     - 32
   * - ``c_event_overrun_x``
     - 42
   * - ``c_event_overrun_z``
     - 4
   * - ``c_event_failed_window``
     - 126
   * - ``c_event_late_window``
     - 279
   * - ``c_event_escalation_x``
     - 24,203
   * - ``c_event_escalation_z``
     - 18,838
   * - ``c_event_weight_error``
     - 3
   * - ``c_event_logical_response``
     - 57
   * - ``irq_cause_cg.cause.dropped_packet``
     - 9
   * - ``irq_cause_cg.cause.lost_rounds``
     - 4
   * - ``irq_cause_cg.cause.ring_overflow``
     - 8
   * - ``irq_cause_cg.cause.overrun``
     - 8
   * - ``irq_cause_cg.cause.failed_window``
     - 14
   * - ``irq_cause_cg.cause.late_window``
     - 18
   * - ``irq_cause_cg.cause.weight_error``
     - 3
   * - ``irq_cause_cg.cause.logical_response``
     - 2
   * - ``frame_header_cg.status.ok``
     - 15,402
   * - ``frame_header_cg.status.failed``
     - 46
   * - ``frame_header_cg.status.discarded``
     - 80
   * - ``frame_header_cg.flush.auto_0``
     - 12,772
   * - ``frame_header_cg.flush.auto_1``
     - 2,756
   * - ``frame_header_cg.lane.auto_0``
     - 7,764
   * - ``frame_header_cg.lane.auto_1``
     - 7,764
   * - ``c_syn_gap``
     - 33
   * - ``c_syn_late_or_duplicate``
     - 5
   * - ``c_syn_short_packet``
     - 3
   * - ``c_syn_long_packet``
     - 3
   * - ``c_syn_stall``
     - 42,049
   * - ``c_dr2_logical_request_waits``
     - 18,930
   * - ``c_dr5_weight_zero_slverr``
     - 6
   * - ``c_r2_4_logical_request_after_restart``
     - 1
   * - ``c_r3_5_time_weight_single_round``
     - 0
   * - ``c_r3_6_same_edge_twice``
     - 20
   * - ``c_r3_7_frame_write_meets_read``
     - 1,280
   * - ``c_frame_read_meets_update_end``
     - 43
   * - ``c_reset_traffic_every_port``
     - 1
   * - ``c_reset_traffic_syndrome``
     - 1
   * - ``c_reset_traffic_frame``
     - 2
   * - ``c_reset_traffic_host``
     - 5
   * - ``c_r3_4_reset_after_weight_write``
     - 2
   * - ``c_first_cycle_syndrome``
     - 4
   * - ``c_first_cycle_host``
     - 5

Coverage closure
~~~~~~~~~~~~~~~~

After the run above we closed the five files under 90% and the two cover points without a full
``make test``. We built and ran ``make run-tb_cluster_engine``, ``make run-tb_peeler``,
``make run-tb_predecoder`` and ``make run-tb_decode_lane`` with ``COVERAGE=1``, built the top
testbench once and ran every test of ``make top``. All of them passed. The other unit tests and
``make coverage`` were not run then, so the totals above are those of the earlier full run. The
figures of the release code, from a full run with these tests and exclusions, are in the README's
results table.

The figures below are branches as ``dv/scripts/coverage.py`` counts them, summed over every instance
in the data of these tests. Before means the unit tests and top tests as they were, with the old
exclusions. These figures equal those of the full run. After means the tests and exclusions as they
are now.

.. list-table::
   :header-rows: 1

   * - File
     - Before
     - After
     - What changed
   * - ``rk_engine_ports``
     - 107 of 120 (89.2%)
     - 107 of 120 (89.2%)
     - nothing, see below
   * - ``rk_cluster_engine``
     - 288 of 336 (85.7%)
     - 258 of 276 (93.5%)
     - exclusions only
   * - ``rk_peeler``
     - 613 of 684 (89.6%)
     - 607 of 612 (99.2%)
     - exclusions only
   * - ``rk_predecoder_array``
     - 222 of 264 (84.1%)
     - 249 of 252 (98.8%)
     - tests (96.6% with the old exclusions), one exclusion
   * - ``rk_predecoder``
     - 537 of 618 (86.9%)
     - 568 of 594 (95.6%)
     - tests (92.9% with the old exclusions), three exclusions

The tests that were added:

- ``tb_predecoder`` has a case in which the order sink holds while three windows without defects
  pass, so the third finds the order FIFO full, and a case in which a held engine makes a handoff
  wait while a bypassed job arrives.
- ``tb_decode_lane`` has a phase of 300 random windows per type with the predecoder on wherever the
  model escalates every defect (238 X and 241 Z windows). The engine then sees the same window, so
  the expected corrections stay those of the engine alone. The lane agent's check that no load entry
  is taken while ``o_budget_run`` is low holds only without the predecoder, because the array takes
  the load before the engine starts, so the check now skips those windows.
- ``time_weight_single_round_d5`` and ``predecoder_cut_pairs_d5`` are top-level tests (see the
  test table).

``c_pre_pair_across_commit`` required ``pair_first`` and ``edge_cut`` together, which the isolation
array never produces. The array records the cut toggle of a time pair when the upper end leaves, with
``pair_second``, so the point now watches ``pair_second``. It counted 44 hits over 14 tests, 3 of
them in ``predecoder_cut_pairs_d5``. ``c_r3_5_time_weight_single_round`` counted 4 hits in
``time_weight_single_round_d5``, and that test's escalation counts match the ones worked out from
the specification. Both lines left the known-issues list.

Branches that stay missed:

- Every missed point of ``rk_engine_ports`` belongs to the engine's own clear (the touched-list
  read, the capture of a cleared node and the node mask of a clear). Both lanes instantiate the
  engine with ``CLEAR_BY_LANE`` set, so the engine never enters ``S_CLEAR`` there and only
  ``tb_cluster_engine`` reaches these lines. The capture is counted in three of the four lane
  instances only because the random state before the first reset takes it. We left these points in
  the figures rather than exclude lines that the unit test hits.
- In ``rk_cluster_engine`` the ``S_CLEAR`` item is missed in the lanes for the same reason. The
  growth pass that starts from ``S_STEP`` is missed everywhere. The sequencer enters ``S_STEP`` only
  when no pass could start at LOAD_END, and LOAD_END is taken only with the tracker idle, so nothing
  that the pass depends on changes in the step cycle. We believe it cannot be reached but have no
  proof.
- The wait of ``rk_peeler`` in ``ST_FINISH`` for room in its output queue is hit in one of the two
  lanes of ``tb_peeler`` only. It is reachable and was not chased further.
- The predecoder's resolved paths (``S_CONSUME``, cut records, unpaired lower ends) are missed in
  the decode-lane instances, because that test turns the predecoder on only where it resolves
  nothing. They are hit in ``tb_predecoder`` and at the top level.

Targets
-------

Figures are measured by the tests named in the README's results table. A target that is missed stays
in the suite as a failing test listed in ``dv/known_issues.txt``.

Not run yet
-----------

- A layout of the lane backend that finishes on a machine of 24 GiB without swap. The README gives
  the state of every unit.
