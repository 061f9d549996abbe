Design review
=============

The plan was read by reviewers who had no part in it. They worked concrete cases through it and
reported faults they could show. Each row below is one such case, the change it caused, and the test or
run that covers it now. A second reading of the plan, done later on the same terms, added the rows from
R2-1 on, and a third reading of the predecoder, the split lane enables, the registered RAM writes and
the frame read path added the rows from R3-1 on. A fourth reading of the predecoder's reach rule and
of the per-window deadlines in the lane budget added the rows from R4-1 on. Rows R4-5 to R4-8 were
found on the fix of R4-2 to R4-4, and R4-8 is open. A fifth reading, of that fix and of the lane
backend's split into three layout units, added the rows from R5-1 on. R5-2 and R5-3 were worked on
the fix before R4-7 changed it. A sixth reading, of the long-wait fix, added the rows from R6-1 on. A seventh reading, of the
interface specification against the ports wherever two requests meet, added the rows from R7-1 on.
The rows from R8-1 on come from the unit layouts' timing reports, from the release tests of the
stamps, the disable race and the model, and from a reading of the 32-bit stamp change by a reviewer
who had not worked on the controller (R8-13 and R8-14). A reading of the close-order list of
R8-13 and of the registered close entry of R8-15, by a reviewer who had no part in either, added
R9-1. A reading of the prepared start and of the layout timing budget, by a reviewer who had no part
in either, added DR-15 to DR-19, and a reading of the SDC's port budgets added R10-1 and R10-2. A reading of the ingress and the window
manager for a change of distance that comes into force late added R11-1. A reading of the laid-out
block, its block ports' budget, the timing in ``make synth`` and the top tests against the ports
added R12-1 to R12-6. A top test of a gap packet behind the flush window of a pending disable added
R13-1. A run with two WEIGHT_CMD writes that name one time edge by two locations added R14-1. A
``make pnr`` from a clean checkout added R15-1.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - DR-1
     - At d = 7, Z errors on data (3,1), (3,2), (3,3) leave defects (3,1) and (4,4). A predecoder that
       resolves (3,1) alone to the left boundary leaves (4,4) to the right one, a logical Z.
     - high
     - Isolation radius R per patch with reset value (d-1)/2 for pairs and singles.
     - ``tb_predecoder`` (DR-1 case), top ``predecoder_dr1_d7``, ``predecoder_d7``,
       ``single_round_d5_exhaustive_predecoder``, ``weight7_d15_predecoder``
   * - DR-2
     - A logical request is answered while the final round still waits in the round buffer, so a late
       error flips the answer.
     - high
     - The request names the round of its raw outcome and waits until the patch has committed through
       it.
     - ``tb_pauli_frame``, top ``logical_request_held``
   * - DR-3
     - A reference zeroed at a restart or mode change shows every corrected error again at round 0.
     - high
     - The first packet of a stream is its reference. A mode change keeps the reference and passes the
       open-top crossings through the cut bitmap.
     - top ``mode_change`` and ``reset_traffic``, ``tb_front`` (reference rounds)
   * - DR-4
     - A node with two boundary edges of equal weight gives the predecoder two answers.
     - medium
     - Ties go to the first edge in direction order.
     - ``tb_predecoder`` (two-boundary node), top ``predecoder_dr4_tie_d7``
   * - DR-5
     - A table weight of 0 starts full, but only erasures are fused at load, so the engine takes a
       detour.
     - low
     - Table weights are 1 to 7 and a write of 0 gets SLVERR. Weight 0 is the per-window erasure
       override.
     - ``tb_host_regs``, ``tb_weight_config``, top ``registers``
   * - DR-6
     - A gap arrives while a window of the patch waits at commit. Discarding every uncommitted round
       removes rounds that window still needs, and its cut toggles leak into the new stream.
     - high
     - Closed windows drain and commit, each with the cut of the window before it, and the discard
       behind them clears the cut. Only rounds in no closed window are discarded, and the frame is
       flagged invalid.
     - ``tb_window_manager`` (gap while a window waits), top ``gap_late_short``
   * - DR-7
     - A ring overflow fails one window, but the lost round also lies in the next window, which commits
       with a good header.
     - high
     - A ring overflow resynchronises the patch as a gap does.
     - ``tb_window_manager`` (ring overflow), top ``ring_overflow_d15`` and ``irq_causes``
   * - DR-8
     - Two overrun windows drop their commit regions, and data errors whose only events lay there are
       never corrected.
     - high
     - A failed window folds the incoming cut and every defect of its commit region into the outgoing
       cut.
     - ``tb_window_manager`` (fold), top ``overload_burst`` and ``commit_fold_refail_d15``
   * - DR-9
     - The egress stalls in a commit, the budget passes, and an overrun would fail a half-committed
       window.
     - medium
     - The budget counter stops when commit starts.
     - ``tb_power_ctrl`` (counter stops at commit start), top ``commit_fold_refail_d15``
   * - DR-10
     - Direct sampling at p = 0.1% needs days of simulation to see a failure at d = 7 or 9.
     - high
     - Stratified sampling by fault count on fixed seeds, weighted at p = 0.1%.
     - ``make threshold``, and top ``threshold_d5``, a short d = 5 stratum set in ``make test``
   * - DR-11
     - With a one-port node RAM a find and its root state take two accesses per frontier node, and a
       union five to eight.
     - medium
     - Node RAM is 1R1W, the fusion list holds one entry per node with a direction mask, and unions are
       budgeted at six cycles.
     - ``tb_decode_lane`` cycle report
   * - DR-12
     - With a budget of 1,440 one slow window pushes the last of four queued windows to about 1,930
       cycles.
     - medium
     - Budget register, first with a reset value of 340 and now 200 (R12-4). See R2-3, R3-1 and R4-2
       to R4-4 for how a window's budget is now set.
     - ``tb_power_ctrl`` (budget formula), top ``burst_beside_quiet_d15`` (quiet patches at most 784
       cycles)
   * - DR-13
     - Weight tables in flops cost about 37,000 cells with two read sets per lane.
     - low
     - Node-indexed weight table in a 1R1W register file, one copy per reader.
     - ``make synth`` cell count
   * - DR-14
     - The plan gave two rules for the reference of a new stream.
     - medium
     - One rule, in the interface specification under Streams and round order.
     - as DR-3 and DR-6
   * - R2-1
     - A measurement error in the first packet of a d = 15 stream leaves one event at round 0 with no
       down edge. It is matched across three data qubits to the left boundary, a logical X after one
       fault.
     - high
     - The first window of a windowed stream has an open bottom, so round 0 has a down boundary edge.
       Data errors before the first packet are part of the prepared state and are left alone.
     - top ``first_packet_error_d15``, ``tb_decode_lane`` (open bottom)
   * - R2-2
     - A burst of 56 X events in one commit region fails a window, the fold passes 56 defects to the
       next window, which fails the same way, forever.
     - high
     - A second failed window of a patch and type in a row resynchronises the patch instead of folding.
     - top ``burst_refail_d15``, ``burst_refail_first_window_d15`` and ``commit_fold_refail_d15``,
       ``tb_window_manager``
   * - R2-3
     - At d = 15 in single-round mode a weight-7 chain needs about 470 cycles on an idle lane, the flat
       budget of 340 trips, and nothing is committed.
     - high
     - A window's budget is the larger of the register and the time left to its deadline less 80 cycles
       and a budget's share for every job queued behind it.
     - top ``chain7_single_round_d15``, ``tb_power_ctrl``
   * - R2-4
     - A logical request for the final round of a stream is answered with a frame that already holds
       corrections of the next stream.
     - high
     - The frame keeps the logical parity per round for the 32 rounds up to the committed-through round
       and answers with the corrections up to the named round. An older round is answered with the
       expired flag.
     - top ``logical_after_restart_d3``, ``tb_pauli_frame``
   * - R2-5
     - A distance written between two streams waits for a window close, so the first window of the new
       stream is decoded at the old distance.
     - high
     - A patch with no open stream anywhere in the block takes its pending configuration at once.
     - top ``distance_between_streams``, ``tb_weight_config`` (idle patch)
   * - R2-6
     - With calibrated weights at d = 7 and R = 3, a defect that looks isolated by hops is resolved to a
       boundary that union-find would not choose, a logical Z.
     - high
     - A patch whose table weights are not all equal has every defect escalated until a radius in
       weight units is proved.
     - ``tb_predecoder`` (unequal weights), ``tb_weight_config`` (equal-weight flags), top
       ``predecoder_weights_d3``
   * - R3-1
     - With the predecoder holding jobs, the budget was set when the lane took a job. A slow window in
       the engine used up the budget of the next patch's window while the predecoder held it, so a
       window the burst never touched failed.
     - medium
     - The count starts when the growth engine takes the window, and its limit is taken in every
       cycle from the windows behind it, wherever they wait. A window committed without the engine
       has no budget.
     - ``tb_power_ctrl``, top ``burst_beside_quiet_d15``
   * - R3-2
     - The erasures of a window reach the lane after its defects, so the predecoder could not test
       rounds t-1 to t+1 when a defect arrives.
     - medium
     - None needed. The job record already carries the rounds that hold erasures, and the predecoder
       tests them.
     - ``tb_predecoder`` (erasure one and two rounds away)
   * - R3-3
     - A one-port macro cannot take a registered write and a read of another address in the same
       cycle.
     - medium
     - The one-port wrapper gives the port to the read and holds the write, and no unit uses a
       one-port RAM today.
     - ``tb_sram``
   * - R3-4
     - Weights written before a reset stay in the table macros while the equal-weight counts restart.
     - high
     - None needed. Both table copies are scrubbed to weight 2 after reset and the counts start from
       the all-2 totals. The specification now says so.
     - ``tb_weight_config`` (scrub, reset in traffic)
   * - R3-5
     - Single-round windows have no time edges, but the equal-weight flag counts time weights.
     - low
     - The specification states that time weights count in every mode, as the flag and the model do.
     - ``tb_weight_config``, ``time_weight_single_round_d5``
   * - R3-6
     - Two updates of one edge in one window, back to back, could read a stale old weight, and the
       equal-weight counts would drift.
     - low
     - Each update reads its old weight after the previous write has reached the table.
     - ``tb_weight_config`` (same edge twice)
   * - R3-7
     - FRAME_ADDR or FRAME_CLEAR meeting a FRAME_DATA read, and FRAME_CLEAR meeting the commit that
       completes a logical request, had no stated outcome.
     - low
     - Three rows in the specification's table of requests that meet, each with the order free. The
       frame unit now wakes when the host decodes the clear, so the two FRAME_CLEAR meetings are
       given exactly under Frame clear. The FRAME_ADDR meeting is now given exactly under Host
       registers as well.
     - ``frame_clear_meets_read`` (a clear at every H from A - 3 to A + 1 around a FRAME_DATA read
       at A) and ``frame_clear_meets_logical`` (a clear at every H from T - 3 to T + 2 around the
       update packet that completes a waiting request). ``register_rw_cycles`` checks a FRAME_DATA
       read at H and at H + 1 after a FRAME_ADDR write
   * - R3-8
     - With every table weight at 1, growth has no half step, and union-find alone fails some weight-2
       errors at d = 5 in single-round mode (Z on (1, 1) and (2, 3)).
     - low
     - None in the design. The exhaustive weight-2 acceptance run uses the reset weight of 2.
     - ``single_round_d5_exhaustive``
   * - R4-1
     - At d = 7 with all weights 2, Z on data (3,0) in round 4, measurement errors of X plaquette (2,2)
       in rounds 4 and 5, and data (2,2), (3,3) and (4,4) erased with a Z each in round 6 leave defects
       (4,2,2), (4,3,1) and (6,5,5). The pair passes the reach rule, because the third defect is 5 and
       6 hops away and the erasures are two rounds above it. The engine alone joins the third defect to
       the pair through the erased chain and corrects the error, and with the pair resolved the result
       differs by a logical Z.
     - high
     - An erasure now blocks every resolution within the predecoder's horizon plus one round. A
       cluster that starts on an erasure further away touches its own boundary before it can reach the
       defect.
     - ``tb_predecoder`` (this window as ``erased_chain_above_pair``, and erasures up to five rounds
       from a pair at d = 7)
   * - R4-2
     - The budget drops the oldest stamp when a window starts its commit, but windows can start commit
       out of close order. A flush window of patch 0 blocked behind a heavy window of the same patch
       loses its stamp when a later window of patch 1 commits without the engine, and is left 48
       cycles of engine time where 340 were meant.
     - medium
     - Every window is listed in each lane with its patch and sequence number, and the commit start
       of the lane's merge names the window that leaves. The engine's own window is marked at its
       start and skipped.
     - top ``flush_behind_heavy_d15``, ``tb_power_ctrl`` (the later window leaves first, random
       commit starts in any order). The overruns of the earlier two-patch
       ``make predecoder-compare`` were not this case but windows cut by the formula itself.
   * - R4-3
     - A stamp is taken when the window is first counted as queued, less 12 cycles, which can be long
       after its closing TLAST when packets wait in the round buffer. Behind 15 buffered packets a
       window is left 232 cycles instead of 340.
     - medium
     - The stamp is the close time of the job list entry, the TLAST handshake of the closing round,
       however late the window is listed.
     - top ``close_behind_buffer_d15``, ``tb_power_ctrl`` (a window listed long after its close)
   * - R4-4
     - The per-window deadlines do not count the clear and commit that follow the count. A heavy window
       with 300 touched nodes leaves a quiet window behind it 300 cycles instead of 340.
     - low
     - The touched list is charged at 45/16 cycles per entry on top of the count, in the limit of the
       windows behind only (R4-7). One cycle per entry was tried first and left the quiet window
       short. The peel and clear measured about 12 cycles per window plus 2.2 to 3.1 per entry, and
       at ``+HEAVY=40`` the quiet window was left 403 of its 340. R4-8 gives the figures of the test
       as it runs now.
     - top ``quiet_after_touched_d15``, ``tb_power_ctrl`` (charged cases)
   * - R4-5
     - A window is listed when its closing round reaches the window manager. If the window ahead stops
       counting between that window's closing TLAST and its listing, as it can behind a full round
       buffer, the limit never counted it, and it may be left less than its budget.
     - low
     - None in the design. The ingress does not know which round closes a window. The specification
       states it, and the bound from the ports counts the window from its TLAST, so it stays below
       the design's limit.
     - ``close_behind_buffer_d15`` lists the window while the heavy one counts. The case after the
       count is not tested.
   * - R4-6
     - Only the seven oldest waiting windows are counted. An eighth closed with a small budget
       register can be left short.
     - low
     - None. With the reset registers the seventh term holds the limit at the budget register unless
       the seventh window closed more than 1,360 cycles after the engine's. Every waiting window
       keeps its stamp, so the eighth counts as soon as one ahead leaves.
     - ``tb_power_ctrl`` (eight waiting)
   * - R4-7
     - The charge also counts against the window's own deadline. At d = 7 (``predecoder_d7``, seed
       107) an X window of patch 1 starts 630 cycles after its close, behind the same errors on patch
       0, and overruns at count 536 and charge 196 against its limit of 730 with no window behind it.
       Past its own deadline it would only have been late, so it fails where it used to commit.
     - medium
     - The count alone is compared with max(B, D - A - 80), and the charged count with max(B,
       D - A - 80 + min(...)) over the terms of the windows behind only, and only while one waits.
       That keeps every overrun of the rule before the charge and adds only those that protect a
       window behind.
     - top ``predecoder_d7_seed107``, ``tb_power_ctrl`` (charged alone and behind, random traffic
       with charged counts past the own deadline and no window behind)
   * - R4-8
     - The heavy window of the budget tests took 251 cycles of peel and clear for 80 touched entries,
       3.1 per entry and 26 more than charged. The 80-cycle reserve covered it, but a window with a
       few hundred entries of that shape would leave the window behind short.
     - medium
     - Open. Measured since on shaped windows at d = 15 with the lane bench and the model: up to 5
       cycles per entry and 11 per window, where a chain peeled from its far end to its boundary
       edge takes 4 per node and 14 per window, and the clear's reread (R8-12) adds up to 1 per
       entry. A charge of 5 per entry and 11 per window was built and run. It made the first pass
       of ``quiet_after_touched_d15``, ``flush_behind_heavy_d15`` and ``close_behind_buffer_d15`` at
       ``+HEAVY=40`` overrun at the reset deadline, and two Z windows of
       ``four_patch_d15_long_seed104`` overran with three quiet windows behind (charged 551 against
       a limit of 549). A charge of 4 per entry and 14 per window still overran seed 104 by 12
       cycles. Both were left out, because the limit counts a full budget for every window behind
       and cannot pay the worst peel of a window ahead on that run. The charge stays at 45/16.
     - ``quiet_after_touched_d15``, now at ``+HEAVY=112`` (224 entries) with its first pass at
       deadline 65,535: peel and clear 683 cycles against 630 charged, and the quiet window behind
       was left 376 cycles against its 340
   * - R5-1
     - The engine unit reads the node and edge RAMs, which the split places in the peel unit, and its
       root lookup runs from the read data at its inputs to the next read address at its outputs.
       With 1,000 ps budgeted outside the unit on each side the path has 604 ps, and it takes
       1,017 ps at floorplan (764 ps after repair, before wiring).
     - high
     - The SDC shares this cycle between the two units by what lies on each side. The read share
       holds the macros' clock insertion delay as well as their clock-to-output and the row
       multiplexer, and the write share gains that delay at the macro pins. The peel unit's layouts
       needed 1,120 ps and then 1,320 ps of read share, so the shares became 1,350 ps read,
       1,154 ps engine and 100 ps write. The shares were dropped from the SDC when the lane backend
       was laid out whole, so the path lies inside that unit. Closed: in the routed backend the
       worst register path has +354.0 ps of setup at the slow corner.
     - ``make pnr PNR_UNITS=rk_lane_backend`` (second layout on the SDC of R10-2, setup between
       registers +354.0 ps slow), and earlier ``make pnr`` of ``rk_lane_engine`` (+192.9 ps against
       the shares of that time)
   * - R5-2
     - With DEADLINE at 65,535, a window that waits 40,000 cycles before its engine start and a
       window behind it that closed 35,000 cycles after it give a stamp difference that is read as a
       signed 16-bit number (-30,536). The limit of the windows behind falls to the budget register
       where the formula gives 60,115, so a correctable window overruns far below its own limit of
       25,455.
     - medium
     - The terms are taken from the engine's start, as D - 80 + (Sk - start) - kB, in which the age of
       the engine's window cancels. Every waiting window carries a flag that it closed at or after
       the start, set at its listing from its wait and the cycles since the start. The 16-bit
       difference and that sign give the exact difference. A window that had waited 65,536 cycles
       at the start gives a term below B (R5-3). The 32-bit close stamp of R6-1 has since replaced
       the 16-bit difference and the flag.
     - ``tb_power_ctrl_long_waits`` (windows behind from 40,000 before to 35,000 after the engine
       window), top ``long_wait_far_behind_d15``, and ``tb_power_ctrl``
   * - R5-3
     - A window that waits 65,736 cycles before its engine start has its age wrap to 200, so its
       limit is 1,160 instead of the budget register of 340.
     - low
     - Every waiting window is marked in the cycle in which the cycle stamp comes round to its own
       stamp, when it has waited 65,536 cycles. A marked window is held to B at its engine start. A
       window listed while every waiting window of both lanes is marked is marked as well, because
       its stamp cannot show whether it has waited as long. The 32-bit close stamp of R6-1 has
       since replaced the marks, and the specification (Budget) now states the one limit of the
       stamps.
     - ``tb_power_ctrl_long_waits`` (ages from 65,000 to 66,000 cycles) and ``tb_power_ctrl``
   * - R6-1
     - A close listed while every waiting window of both lanes is marked is marked as well, and a
       window marked that way counts as marked for the next close. The mark therefore passes from
       window to window for as long as a marked window waits in either lane, whatever the windows
       have waited, where the specification allows it only while every waiting window has waited
       65,536 cycles. With the reset deadline, one window waits 65,536 cycles, the next is listed
       and marked, and a third is listed after the old one has left both lanes, while only windows
       of a few dozen cycles wait. It starts at age 100 and overruns at count 341, where its own
       limit is 1,260. A marked window behind the engine also holds the limit of the windows behind
       to B. After a 65,536-cycle stall this can last as long as the backlog keeps a window waiting.
     - medium
     - Fixed. The close stamp is 32 bits from the ingress TLAST handshake to the controller's lists,
       and the marks and flags are gone. The limits equal the formulas while every commit starts
       within 2^32 cycles of its close (interface specification, Budget).
     - ``tb_power_ctrl_wrap_marks`` (mark passed on to a window of age 100), passes
   * - R6-2
     - The third case under Budget covers a window listed 65,536 cycles or more after its close
       while no window waits. A second window listed as late behind it is not marked either,
       because the first is not marked. With DEADLINE at 65,535, a window that closes 100 cycles
       after the first and starts 65,664 cycles after its close reads an age of 128, so its own
       limit is 65,327 where the formula gives the budget register of 340.
     - low
     - Fixed by the 32-bit close stamp of R6-1.
     - ``tb_power_ctrl_wrap_marks`` (listed late behind a window listed late), passes
   * - R7-1
     - At d = 3 a disable is pending when the closing round of a window has its TLAST handshake at
       T0, and the next round of the patch follows back to back (TLAST at T0 + 8 to T0 + 16). That
       round leaves the round buffer before the disable takes effect at the close and opens a stream
       in the window manager on the disabled patch. The patch never becomes idle again, a later
       enable never takes effect, and every later packet of the patch is dropped until reset. A
       final round with a disable pending fails the same way.
     - high
     - The window manager opens a stream on a reference round only when the patch is enabled in the
       configuration in force, and otherwise takes the round and counts it as a dropped packet.
     - ``disable_then_packet_d3`` (both cases), ``tb_window_manager``
   * - R7-2
     - An update word waits on ``o_frm_tvalid`` with ``i_frm_tready`` high when reset comes. In the
       first reset cycle the word is handed over, and ``o_axil_bvalid``, ``o_axil_rvalid`` and
       ``o_irq`` stay high, because the registers behind them clear only at the end of that cycle.
     - medium
     - The four outputs are gated by ``i_rst_n`` at the top, as the readies are, and the
       specification (Reset) says so.
     - ``reset_with_outputs_held``, and the reset assertion of the top testbench from the first
       reset cycle
   * - R8-1
     - In the window manager's second layout the event at ``i_evt`` decided ``o_evt_ready`` in the
       same cycle through about 730 ps of ring-full compares, stream state and seal and resync
       decisions. With 1,000 ps outside the unit on each port the path missed by 142.7 ps after
       global routing.
     - high
     - A two-entry skid buffer in front of the intake drives ``o_evt_ready`` from its count flops.
       The intake offers the seal in the cycle in which the closing round's end reaches it, which
       takes back the buffer's cycle, so the close is still taken 15 cycles after the closing TLAST
       and no port timing of the specification moved.
     - ``tb_window_manager``, ``write_meets_close``, ``stats_clear_egress``, ``stats_clear_lane``,
       ``syn/comb_outputs.sh``. The third layout no longer shows the path, but it shows R8-15
   * - R8-2
     - In the Pauli frame's second layout the host's frame-bit read ran from ``i_frame_rd_addr``
       through the frame-bit select to ``o_frame_rd_data`` in one cycle and missed by 4.6 ps after
       global routing.
     - medium
     - The frame registers the selected word, the host wakes the frame's clock on the FRAME_DATA AR
       handshake, and FRAME_DATA data is valid from A + 3. The read still takes its bits in A + 1, so
       every rule that places it against a clear or an update packet is unchanged.
     - ``tb_pauli_frame``, ``tb_host_regs``, ``register_rw_cycles``, ``frame_read_race``,
       ``frame_readout``, ``make pnr`` of ``rk_pauli_frame`` (third layout, routed clean, +255.0 ps
       setup, +49.7 ps hold at the credit of R8-4), and ``make pnr`` and ``make pnr-sta`` of
       ``rk_pauli_frame`` on the SDC of R10-2 (+204.2 ps, +17.9 ps)
   * - R8-3
     - In the peel unit's fourth layout ``o_touched_rd_en`` missed the generic 1,000 ps output
       budget by 11.5 ps after global routing. The peeler's scan drives it about 1,620 ps after the
       edge, and on the engine's side it passes only a multiplexer to the touched-list macros.
     - medium
     - The SDC split the cycle of the touched-list read ports 1,800 ps to the peel unit and 804 ps
       to the engine unit, with its reason. The split was dropped from the SDC when the lane backend
       was laid out whole, so the path lies inside that unit. Closed: the routed backend meets setup
       between registers with +354.0 ps at the slow corner.
     - ``make pnr PNR_UNITS=rk_lane_backend`` (second layout on the SDC of R10-2). Neither
       ``rk_lane_peel`` nor ``rk_lane_engine`` was laid out with the split
   * - R8-4
     - The SDC credited a neighbouring unit with 500 ps of clock latency on min paths at both corners,
       taken from the lane's tree. The defect compressor's tree reaches its earliest flop after
       59.8 ps at the fast corner (111.8 ps at the slow corner), so a unit fed by it could pass hold
       alone and fail it beside the compressor.
     - high
     - The credit is the least, over the routed units, of a tree's earliest flop less its skew at the
       fast corner, rounded down: 40 ps from the weight table unit (144.2 ps less 104.1 ps), where
       the compressor gives 52.5 ps and the commit unit 71.5 ps. An SDC has no input delay per
       corner, so the fast corner's figure serves both. ``sta.tcl`` reports every routed unit's tree
       at both corners and fails a unit whose earliest flop less its skew is below the credit. The
       SDC of R10-2 has since replaced the credit with a port clock taken at a reference flop of the
       unit, and ``sta.tcl`` now reports the unit's tree and fails a unit whose reference has no
       clock arrival (R10-2).
     - ``make pnr`` and ``make pnr-sta`` at 40 ps: the compressor timed again passes (hold +0.3 ps
       slow), the lane commit unit went to -36.5 ps at 50 ps and passes laid out again (+23.9 ps),
       the weight table's third layout passes (+24.5 ps), and the Pauli frame (+49.7 ps) and the host
       registers (+38.4 ps) laid out again pass. Every other unit but the lane backend has since
       routed clean at 40 ps, and the lane backend failed in clock-tree synthesis (R8-5)
   * - R8-5
     - With the credit of R8-4 the peel unit's fifth layout cannot close hold on the lane RAM write
       ports. The engine's writes reach the RAM wrappers' write registers with at most 100 ps left
       (write share) and at least 100 ps after the edge, while those registers' clock arrives 400 to
       700 ps late. After global routing hold was -404.4 ps at 2,408 endpoints (TNS -452,751 ps),
       the buffers that fixed part of it pushed setup to -36.1 ps on ``i_engine_node_wr_mask``, and
       repair stopped.
     - high
     - The lane backend is laid out whole, so the engine-to-peel writes are internal and one
       clock-tree synthesis places both ends. Two layouts at full size on the previous SDC failed in
       clock-tree synthesis, where hold repair left 3,015 and 2,805 endpoints short and detailed
       placement could not place 78 and 52 of the hold buffers. Most endpoints were inputs timed with
       the 40 ps neighbour credit against flops clocked 270 to 540 ps after the edge, and the rest
       were the edge banks' write data, whose macro clocks arrived up to 962 ps after the edge behind
       a leaf that drove two macros over a long wire. On the SDC of R10-2 the first layout failed in
       clock-tree synthesis again (82 of 6,327 hold buffers not placed), because the macros sat
       10 um apart with no rows between them. The second has rows in 14 um channels between the
       macros, four macros to a clock leaf and a tree buffer every 50 um. It placed every hold
       buffer, routed with no DRC violation and meets setup (+106.7 ps slow, +237.2 ps fast), and
       its latest macro clock comes 633.6 ps after the edge at the slow corner, within the flops'
       spread. Hold misses by 6.2 ps at the fast corner on three endpoints (total -12.9 ps), inputs
       from the predecoder (``i_pre_job``, ``i_pre_load``) into engine flops clocked 40 to 60 ps after
       the reference. The flow repairs hold on estimated parasitics with a 20 ps margin, which the
       extracted wires of these three paths used up. On the SDC of R12-1 the unit takes a 40 ps
       hold margin, and its layout routed with no DRC violation and meets setup (+43.7 ps slow) and
       hold (+7.2 ps fast). Closed.
     - ``make pnr PNR_UNITS=rk_lane_backend`` on the SDC of R12-1 (routed, met), on the SDC of R10-2
       (first layout failed in clock-tree synthesis, second routed, hold -6.2 ps), and on the
       previous SDC two layouts failed in clock-tree synthesis and the peel unit's fifth layout was
       stopped in detailed routing
   * - R8-6
     - A LOGICAL_RESP read while a request was outstanding showed the previous response's result,
       invalid and expired bits beside busy, so a host that skipped bit 4 took an old result. The
       specification gave no value for them.
     - medium
     - Bits [3:0] read 0 while busy is 1, and the specification says so.
     - ``logical_resp_busy`` (111 busy reads), ``logical_req_spacing``, ``tb_host_regs``
   * - R8-7
     - The reference model closed a patch's stream at a distance-change flush, where the
       specification keeps the round-order check, so a late, duplicate or gapped packet after such a
       flush was judged as the first packet of a closed stream.
     - medium
     - The model keeps the old stream's next round after the flush (testbench fix).
     - ``distance_flush_round_order`` (in order, a gap of 3, two resent rounds, resent rounds then a
       gap of 2)
   * - R8-8
     - The reference model freed sealed weight slots at the close, where the specification holds them
       until the lane of their type takes the window, so a WEIGHT_CMD with H up to T + 11 that finds
       the slots full was expected to get OKAY.
     - medium
     - The model holds a sealed slot until the header handshake of its lane's update packet, and
       takes either response between the two bounds the specification gives (testbench fix).
     - ``weight_slots_at_header`` (SLVERR at T + 2 and T + 11, OKAY at the header handshake and the
       cycle after)
   * - R8-9
     - A round right behind the closing round of a flush window with a disable pending left the round
       buffer before the close. Its detection events and outside bits were counted before the window
       manager dropped it, an enable that came into force while it was in the compressor let it open
       a stream that the next packet discarded, and after a distance change it was taken at the old
       distance.
     - high
     - While a change of enable, distance or mode is pending, a round of the patch leaves the round
       buffer only after the window manager has taken the patch's previous round, and a patch is not
       idle while one of its rounds is on its way there. Rounds of other patches pass the held one.
     - ``disable_race_d3`` and ``disable_race_d7`` (enable at every H from T + 5 to T + 32, no enable,
       a distance change), ``tb_front`` (hold assertions)
   * - R8-10
     - The hold of R8-9 sees a write from H + 3. With the next round back to back (TLAST at T + 8) a
       disable written from about T + 6 to T + 11 still belongs to the closing window but finds the
       round past the round buffer, so its events and outside bits are counted before it is dropped.
     - low
     - Closed. The specification (Streams and round order) states the hold against L, the cycle in
       which the round's first beat would leave the round buffer. Behind a fast close L is T2 + 2, so
       a disable at T + 6 holds the round whatever the weight unit does, and one at T + 7 only with
       the unit awake. The model and the tests follow it (testbench fix). Holding every round of a
       patch behind its previous round would remove the race, at one round per about 15 cycles for a
       patch sending back to back instead of one per 8.
     - ``late_disable_d3`` and ``late_disable_d7`` (a disable at every H from T + 5 to T + 11 with
       no change pending and the next round back to back, each case from reset, every counter and
       every later window checked against the model), ``late_disable_awake_d3`` and
       ``late_disable_awake_d7`` (the same with a window of patch 1 keeping the weight unit awake,
       every response at H + 4), ``disable_race_d3``, ``disable_race_d7``
   * - R8-11
     - The frame took a window's latency as a 16-bit difference of stamps. A window committed 65,601
       cycles after its close read as 65 cycles, was not counted late and landed in histogram bin 0.
     - medium
     - The latency is a 32-bit difference, held at 65,535 for the histogram and late whenever it
       needs more than 16 bits.
     - ``latency_over_stamp_d3``, ``tb_pauli_frame`` (one window in 40 over 65,535)
   * - R8-12
     - A run of two-node trees makes the peeler write a visited mark in every cycle. The clear shares
       that write port, its 16-entry FIFO fills, and it reads the rest of the touched list again
       after the scan, one entry a cycle, up to 1 cycle per entry more than the peel (267 of 1,326
       cycles on a window of pairs followed by chains).
     - medium
     - Open. Let the clear keep up with the scan. It shares the touched list's read port with the
       scan, whose enable is the path of R8-3, so it waits for a routed layout of the lane backend
       (R8-5).
     - Shaped windows on the lane bench and the model (R4-8), no test in the suite
   * - R8-13
     - A round held under R8-9 can be passed by a round of another patch, whose window is then listed
       before the held round's window although it closed later. The controller takes the terms of L
       in listing order. With D = 1,440, B = 100 and the engine's window aged 101, closes 20 and 50
       cycles after its own listed in the order 50, 20 give L = 1,079 where the formula in close
       order gives 1,109, and a window that counts 1,080 to 1,109 overruns.
     - medium
     - The controller places each close in the lane's list by its stamp. It compares the close with
       every listed entry in parallel by the sign of the 33-bit difference of placed stamps, places
       it after equal or earlier stamps and moves the later entries up one place, in the same cycle
       as a leaving entry and a job start mark. The specification takes the terms in close order
       (Budget), and the port bound of Failures under backpressure no longer depends on the listing
       order.
     - Assertions ``a_list_sorted`` and ``a_list_whole``. ``tb_power_ctrl_close_order``: this case,
       with no overrun at counts of 1,080 and 1,109 and the overrun two cycles after the counted
       cycle that reaches 1,110, the same charged, the engine's window offered between or after the
       others, late closes in the cycle of an engine start, of a commit start and during the count,
       equal stamps, a window leaving from the middle, nine windows offered newest first, three of
       them across the carry and the wrap of the count, and random traffic with one close in three
       out of order. Top ``held_round_listed_first_d15`` (charged count 952 between the
       listing-order limit 902 and the close-order limit 1,002, closes 118 cycles apart). Both failed
       on the listing-order controller and pass.
   * - R8-14
     - No bench runs longer than 2^32 cycles, so the carry bit of the controller's cycle count is
       always 0 and a stamp is never placed above the count's low bits. A fault that always places
       a stamp below them passes every bench, and the count's assertion checks only its low 32 bits.
     - low
     - ``a_now_counts`` checks every bit of the 33-bit count. The bench forces the count from
       outside the RTL to just below 2^32 and 2^33.
     - ``tb_power_ctrl_count_carry``: per lane and crossing, windows close and start on both sides
       of it, the count runs across it while the list changes, and one window waits 40,000 cycles
       across it at a deadline of 65,535. Each is checked at its limit and one past, random traffic
       crosses both, and all 33 bits of the count are checked in every cycle.
       ``tb_power_ctrl_close_order`` also crosses both with closes out of order.
   * - R8-15
     - The window manager's third layout, with R8-1, shows a new same-cycle path after global
       routing: the patch configuration at ``i_active_cfg`` decides the close and the list entry
       that leaves on ``o_stamp_id`` in the cycle in which the closing round's end arrives, because
       the seal is now offered in that cycle. It takes about 718 ps between the two generic
       1,000 ps port budgets and misses by 114.5 ps (TNS -4,575.7 ps).
     - high
     - The window manager registers the close entry towards the power controller, so
       ``o_stamp_valid``, ``o_stamp_id`` and ``o_stamp_time`` leave flops loaded at the job list
       insert, and the controller lists the close one cycle later. The controller takes a stamp only
       in a cycle in which the window manager's clock runs, and an insert comes only while the unit
       is busy, so each stamp is listed once and never late. The specification lists a close in the
       cycle after it is taken (Budget), and the port bound of Failures under backpressure is
       unchanged. ``o_seal_valid`` and ``o_round_taken`` still follow the configuration in the same
       cycle, as the architecture's timing table states. Closed by the fifth layout, on the SDC of
       R8-4. On the SDC of R10-2 the window manager routed and met (+200.2 ps setup, +19.5 ps hold,
       R10-1).
     - Assertions ``a_stamp_after_insert``, ``a_stamp_one_cycle`` and ``a_busy_at_insert``,
       ``tb_window_manager``, the ``window_order`` proofs and every top test.
       ``make pnr PNR_UNITS=rk_window_manager`` (fifth layout, on the SDC of R8-4, routed with no
       router DRC violation): worst setup slack +21.0 ps at ``o_round_taken``, +22.9 ps at
       ``o_seal_valid``, worst hold +33.4 ps at the fast corner, timing met at both corners
   * - R9-1
     - A window that waits more than 2^32 cycles, past the stamp limit, makes the compare of the
       close-order insert of R8-13 non-transitive. With A listed, the count moved on 2^31 + 10
       cycles, B listed, the count moved on 2^31 + 200 and C listed, A counts as later than C and B
       as earlier, so the insert writes C twice and drops B. The lost and doubled entries stay until
       reset, and the doubled one holds L at B for every later window of the lane.
     - low
     - An entry counts as earlier than the new close only when every entry below it does, so the
       close has one place and no entry is lost or held twice. Past the limit the waiting windows
       may be taken out of close order, as the specification now states (Budget), and the limits
       follow the formulas again once the lane has no window waiting. The sortedness assertion
       skips a list that has held a window past the limit since it was last empty.
     - ``tb_power_ctrl_past_limit`` (this case, the list checked after each step, the commits
       empty it, and the next window meets its own limit exactly). It failed on the first form of
       the insert.
   * - DR-15
     - Basis Z written in a stream's last window comes into force at the final close, after the next
       stream's reference has left the round buffer. The ingress takes a measured reference while
       the window manager closes the Z bottom, so at d = 7 one reference measurement error at Z
       plaquette (1,0) is matched through data (0,0) and the Z readout is wrong. A basis write that
       meets a close splits the same way.
     - high
     - The ingress judges the basis once, with the reference, from the configuration in force, and
       carries a prepared flag per type to the job descriptor. A pending basis write holds the
       patch's rounds as a pending enable does.
     - ``prepared_last_window_back_to_back``, ``prepared_basis_meets_close``, ``tb_front``,
       ``tb_weight_config``
   * - DR-16
     - Prepared Z at d = 7, data (0,3) to (3,3) erased in the reference round with X errors. Round 0
       shows one defect at (4,3) and no erased edge. With the bottom closed it is matched three
       edges down instead of along the erased edges, and the result is a logical X.
     - high
     - For the prepared type the reference round's erasure flags join round 0, each edge once. The
       other type still ignores them.
     - ``prepared_reference_erasures_d7``, ``tb_front``, ``tb_defect_compressor``,
       ``tb_window_manager``
   * - DR-17
     - The basis stays set. After a prepared start and a committed correction, a read-modify-write of
       PATCH_CFG that changes the distance keeps basis Z, the new stream zeroes the reference of
       qubits that were not prepared again, and every corrected error shows again (DR-3).
     - high
     - The basis is one-shot. The start that takes it clears it in force and in PATCH_CFG, unless a
       later write is still pending.
     - ``prepared_rmw_distance``, ``prepared_starts_d3``, ``prepared_starts_d7``,
       ``tb_weight_config``
   * - DR-18
     - Block ports (the syndrome and frame streams, AXI4-Lite, the interrupt, the reset) connect to
       flops outside the block. Timing them against a neighbour at the unit's own latency assumes
       those flops hang on the same balanced tree.
     - medium
     - The block is delivered as RTL, so the integrator's flops hang on the same balanced tree. The
       interface specification (Ports), the SDC and the README say so, with 1,000 ps outside the
       block on every block port. Closed for the ports. The host registers (AXI4-Lite, the
       interrupt), the Pauli frame (the frame stream) and the ingress (the syndrome stream) are
       routed on this SDC and meet at every block port.
     - The SDC's block-port rule, ``make pnr`` of ``rk_host_regs`` (setup +261.9 ps, hold
       +18.2 ps), ``rk_pauli_frame`` (+204.2 ps, +17.9 ps, timed by ``make pnr-sta``) and
       ``rk_ingress`` (worst block-port paths met, hold +12.7 ps) on this SDC
   * - DR-19
     - A combinational ready that passes through a unit gets the cycle less both neighbours' shares,
       negative by construction under an even split. A plain register on a ready loses the beat sent
       in the cycle after the receiver fills.
     - medium
     - A path from an input to an output of one unit is timed as one path, each side charging half
       the skew, so the skew counts once. Such connections carry rows with their reasons in the
       SDC, and the reset terms that made several readies pass through were moved out of the units.
       The lane backend's pass-through paths (its engine wake and the readies it passes to the
       predecoder) meet setup in its routed layout, and so do the predecoder's. The ingress's
       ``o_basis_taken`` came out of the round pick and the picked descriptor through about
       1,670 ps of logic and missed by 461.5 ps. The ingress now judges every queue head's start
       basis beside the pick, and registers each queue head's slot and age from their next values,
       so the pulse leaves the pick from flops in the same cycle as before (R15-1). Closed.
     - Port timing of every unit before placement against the SDC (not a make target), and
       ``make pnr`` of ``rk_lane_backend``, ``rk_predecoder``, ``rk_defect_compressor``,
       ``rk_host_regs`` and ``rk_ingress`` on this SDC
   * - R10-1
     - The SDC gave every input 1,000 ps and every output 1,000 ps outside the unit. A unit could
       spend 1,604 ps from its flops to an output and the next unit 1,604 ps from its input to its
       flops, so a path through both took 3,208 ps of the 2,604 ps cycle before the wire between
       them, and ``make synth`` times the top only before placement.
     - high
     - For every connection the sender's share, a 150 ps top route and the receiver's share add up to
       one cycle, split evenly unless a row of the SDC names another split with its reason. A port
       named by several rows meets every row, and the SDC stops on a row that does not fit or names
       a missing port. Open. Every unit is routed on this SDC, on the RTL of commit 9ae91a7. The
       defect compressor, the host registers, the local predecoder, the Pauli frame, the window
       manager, the weight unit and the power controller meet every port share. The lane backend
       meets setup on every share and misses hold on three inputs (R8-5), and the ingress misses
       setup on ``o_basis_taken`` (DR-19, since closed). The layouts on the SDC of R12-1, which adds the
       block-port routes to these shares, are given there.
     - The SDC's read check, ``make pnr`` of every unit on this SDC and on that of R12-1 (README,
       Measured results)
   * - R10-2
     - Inputs and outputs were timed from the ideal edge while the unit's own flops see the
       propagated tree, so max input paths were optimistic by the unit's insertion delay (270 to
       540 ps in the lane backend), and min input paths assumed a neighbour clocked at 40 ps, which
       cost the backend up to 450 ps of hold buffers on every input.
     - high
     - Ports are timed against the propagated clock at a reference flop of the unit, so a neighbour
       is clocked at the unit's own insertion delay at each corner, and the top balances the
       reference flops within the skew allowance of 50 ps. The check first planned, that every flop
       of a unit lies within the allowance of its reference, was dropped. Every port path is timed
       to or from its own flop on the propagated tree, so a flop far from the reference costs that
       unit slack and hides nothing, and the routed backend spreads 123 ps at the fast corner and
       185 ps at the slow one, mostly in its flops. ``sta.tcl`` reports each tree and fails a unit
       whose reference has no clock arrival, and the README gives each reference's insertion delay
       for the integrator. The backend's three hold misses (R8-5) were such a case, inputs caught by
       flops 40 to 60 ps after the reference. Closed for the port clock, which every routed unit
       uses. Their timing is in R10-1.
     - ``make pnr`` of every unit on this SDC and on that of R12-1 (README, Measured results), with
       the tree of each in its ``sta.tcl`` report
   * - R11-1
     - The job list is full, so a window close of a patch comes late, and the next two rounds of the
       patch leave the round buffer before a PATCH_CFG write that changes the distance. The close
       still takes the change, so the second round, judged at the old distance, becomes window round
       0 of the new stream. At a smaller distance its defects and erasures lie outside the new
       lattice, and at a larger one the new plaquettes lose its events.
     - high
     - A close takes a change of enable, distance or mode only when at most one round after the
       closing round has left the round buffer. Otherwise the write stays pending, the patch's rounds
       stay held, and a later close takes it (interface specification, Streams and round order).
       The ingress flags the case, and the window manager and the weight unit decide each close from
       the same two signals, which an assertion at the top checks.
     - ``tb_front``, ``tb_weight_config``, ``tb_window_manager``, the assertions
       ``a_distance_change_one_passed``, ``a_deferred_stays_pending`` and
       ``a_close_promotion_agree``. No top test reaches a late close yet, and the reference model
       does not defer the change
   * - R12-1
     - Every block port took the integrator's 1,000 ps with a route of 0, so the unit behind it could
       use the rest of the cycle to its own pin. The top's gates and wire between that pin and the
       block pin had no budget (the ingress enable and the reset on ``o_syn_tready``, the reset on
       the AXI4-Lite readies and valids, ``o_frm_tvalid`` and ``o_irq``, and the fan-out of
       ``i_rst_n`` to the reset trees of every unit). Each unit passed its own STA while the
       assembled block could miss the integrator's 1,000 ps.
     - high
     - A block port takes a route between the block pin and the unit pin, 150 ps for the top's gates
       and wire and 300 ps for ``i_rst_n`` from its one pin to the reset input of every unit, and
       the unit takes the rest of the cycle. The SDC stops if a route would leave a unit less than
       1,000 ps after the whole skew. When the top is timed whole its gates and wire are part of
       the design and the route is 0. Every unit is laid out on this SDC and meets it at both
       corners, the ingress since R15-1. ``make synth`` meets setup on every block port
       (+178.3 ps to the AXI4-Lite readies and valids and ``o_irq``, commit 69e38a2). Closed for
       the budget.
     - The SDC's read check, ``make pnr`` of every unit on this SDC, and ``make synth`` of the top
       whole
   * - R12-2
     - ``make synth`` set a false path through the net of every driver over the slew limit at the
       slow corner, which removed setup and hold at both corners on those paths before the slack
       was read. The comment named tie cells, resets and the RAM write masks, but any net
       qualified, and the top is timed only there. On commit 60721cb it removed 79 nets, 19 of them
       RAM read addresses.
     - medium
     - The exception takes only a net over the slew limit whose driver is a tie cell, that lies in
       the fan-out of ``i_rst_n`` through inverters and buffers, or that drives macro write-mask
       pins. Every other net over the limit stays timed. ``sta.tcl`` prints the worst slacks with
       every net timed beside those with the exception, the count of nets removed in each class
       and the name and class of every net over the limit. On commit 69e38a2 it removes 60
       write-mask nets and keeps 32 read-address nets timed, and the worst slacks are the same
       either way (setup +178.3 ps, hold -13.0 ps).
     - ``make synth`` (README, Measured results)
   * - R12-3
     - Patch 0 at d = 3 sends a time pair across the cut of window 0, and windows 0 and 1 both close
       while the lanes are busy with a dense d = 15 window of patch 1. A gap then resynchronises
       patch 0. Its cut bitmaps were zeroed in the cycle of the resynchronisation, and a window that
       had closed before it neither wrote its cut nor found the cut of the window before it, so
       window 1 committed data (1,0) with status ok. The same happens after a final round (the
       flush window of the old stream) and after a ring overflow.
     - high
     - Windows that closed before a resynchronisation keep the cut chain, each starting with the cut
       that the window before it leaves, and the discard behind them clears the cut for the new
       stream (interface specification, Resynchronisation). A failed window among them folds
       nothing, because its failure has already flagged the frame invalid.
     - ``tb_window_manager`` (cuts carried across a resynchronisation), top ``resync_cut_gap_d3``,
       ``resync_cut_new_stream_d3``, ``resync_cut_overflow_d15``, the assertion
       ``a_stream_starts_uncut``
   * - R12-4
     - Four d = 15 patches at p = 0.1% whose packets arrive back to back in the same microsecond. The
       four windows of one close wait together, so the first one is held to L = B = 340 charged
       cycles, below the lane's 99.9th percentile, and quiet windows failed by overrun (2 of 12
       150-round runs, and both 2,000-round runs, in which a patch failed twice in a row and
       resynchronised). The windows behind would have met their deadlines with room.
     - high
     - BUDGET_X and BUDGET_Z reset to 200. The first of four windows that close together is then
       held to 760 charged cycles, and every window behind still gets at least 200. Quiet patches
       beside a burst wait longer, because the burst window runs longer before it overruns, and stay
       within 1,440 cycles (README, Measured results).
     - top ``four_patch_d15_together``, ``burst_beside_quiet_d15_together``, ``make long`` with both
       arrival patterns
   * - R12-5
     - Patch 0 at d = 3 runs a stream from reference 1000, and after its windows have committed, a
       stream from reference 0. ``a_first_round_rises`` compared the first round of each job with
       that of the previous job of the patch and type across streams and stopped the simulation,
       although the specification lets a new stream start at any round. A gap of 2^15 - 1 rounds
       fired it too.
     - low
     - The property holds within one stream. A discard and a window that ends its stream are the
       last job of the stream, in the RTL and in the formal window-order harness.
     - top ``stream_restart_backwards_d3``, ``gap_half_range_d3``, ``make formal`` (window order)
   * - R12-6
     - Patch 0 at d = 3 sends five rounds with every X and Z bit that only the d = 5 lattice has,
       and a change to d = 5 is then written. The ingress stored the raw outcomes as the previous
       outcomes, so the d = 5 reference after the flush counted 8 X and 8 Z events on bits that had
       been ignored.
     - low
     - The previous outcomes are stored masked with the lattice in force.
     - ``tb_front``, top ``flush_reference_outside_d3``
   * - R13-1
     - Patch 0 at d = 3 has a disable pending. Round 106 closes the flush window, and round 109
       follows at once, before the window manager has taken the close. The ingress judged round 109
       a gap of 2 in an open stream and counted its lost rounds with ``IRQ_LOST_ROUNDS`` when it
       wrote the packet to the round buffer, and the read side then dropped it for the disabled
       patch. The lost-round counter read 2, or 0 when round 109 came later. A round that passed
       the round buffer before the disable came into force was counted the same way and then
       dropped by the window manager.
     - medium
     - The window manager counts a gap's lost rounds when it takes the end of the gap round and
       the round opens a stream, so a round dropped anywhere in the block counts none. The gap size
       travels with the round. The lost-round row of the statistics-clear table gives the bounds
       of the later count (interface specification, Statistics clear).
     - top ``lost_behind_disable_d3``, ``lost_behind_disable_late_d3``,
       ``lost_past_hold_disable_d3``, ``stats_clear_lost_rounds``, ``tb_window_manager``, the
       ingress proof's ``a_gap_carried`` and the assertion ``a_lost_opens``
   * - R14-1
     - Patch 0 at d = 5. An X WEIGHT_CMD to time-edge location 1 is taken while an older entry,
       sealed to the window before, holds the lowest pending slot. The Z lane then takes that
       window and frees the slot, and a second write to location 129 (the same edge, bit 15
       ignored) takes it. The pending buffer compared the locations whole, so both writes stayed
       live, and the lane applied them lowest slot first. The earlier write held, the X weights
       were not all equal and the predecoder escalated both defects of an isolated pair.
     - high
     - A time edge's pending entry is keyed by the plaquette bits that the table uses, so the later
       write marks the earlier one stale whatever their slots. The assertion
       ``a_one_open_entry_per_edge`` checks that no two unsealed live entries name one edge.
     - ``tb_weight_config`` (L and L + 128 in both orders, space rows r and r + 8, random pairs),
       top ``weight_time_alias_d5``, ``weight_time_alias_swapped_d5`` and
       ``weight_time_alias_dense_d5``
   * - R15-1
     - ``make synth`` and then ``make pnr`` from a clean checkout, on 8 cores and 24 GiB. The ingress
       missed setup on ``o_basis_taken`` by 461.5 ps at the slow corner (DR-19). The lane
       backend's detailed router, with the 8 threads that a plain call gives it, grew past 21 GB
       within its first pass, and the machine has no swap.
     - high
     - The ingress judges the start basis of every queue head beside the round pick, so the pulse
       no longer waits for the picked descriptor, and the slot and age of every queue head are
       registered from their next values, so the pick starts from flops. The pulse keeps its cycle.
       The assertions ``a_queue_own_patch``, ``a_queue_head_registered`` and
       ``a_basis_taken_head`` (the pulse against the picked descriptor, as before) check it. The
       lane backend's router memory is open (README, known issues).
     - ``make pnr`` of ``rk_ingress`` (setup +79.7 ps, hold +0.5 ps), ``tb_front``, the top tests,
       and a one-off SymbiYosys comparison of every output of the old and new ingress (two slots,
       free start basis, BMC depth 23, passed with the unreset storage of both starting at zero,
       undecided after 45 minutes from an arbitrary start, not a make target)
