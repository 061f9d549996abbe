// GAP ROUNDS BEHIND A DISABLE

localparam bit [15:0] LOST_REFERENCE_ROUND = 100;
localparam int LOST_SKIPPED = 2;  // rounds 107 and 108
localparam int LOST_DISABLE_DELAY = 200;  // from the TLAST of round 104
localparam int LOST_CLOSE_DELAY = 50;  // from the disable's response to round 105
localparam int LOST_LATE_GAP = 3000;  // from the closing TLAST to the late gap round
localparam int LOST_PAST_HOLD_OFFSET = 9;  // H - T, from L - 2 = T + 8 up to T + 11

// Patch 0 at d = 3 from reference round 100, with window rounds up to 104 or 105 back to back. A
// data error from round 102 on and a measurement error in round 103 give the window some work and
// leave round 105 with no detection event, so a quiet round 106 can close fast.
task automatic lost_stream_start(bit through_105);
  rk_syn_packet packets[$];
  configure(0, 1, 0, 3);
  wait_ready();
  plants[0].round = LOST_REFERENCE_ROUND;
  plants[0].inject_x[LOST_REFERENCE_ROUND+2] = 256'(1) << qubit(1, 1);
  plants[0].inject_meas[0][LOST_REFERENCE_ROUND+3] = 128'(1) << stab(1, 1);
  repeat (through_105 ? 6 : 5) packets.push_back(round_at(0, 3));
  foreach (packets[k]) offer(packets[k]);
  wait_accepted_packet(packets[$]);
endtask

// Round 109, which skips two rounds behind round 106. A Z error on data (0, 1) changes two of its
// X outcomes, and it sets an X outcome and an erasure flag outside the lattice, so that events or
// outside bits counted for it show in the counters.
function automatic rk_syn_packet lost_gap_round();
  rk_syn_packet pkt;
  plants[0].round += 16'(LOST_SKIPPED);
  plants[0].inject_z[plants[0].round] = 256'(1) << qubit(0, 1);
  pkt = round_at(0, 3);
  pkt.outcomes[0][4*8] = 1'b1;
  pkt.erasures[qubit(3, 0)] = 1'b1;
  return pkt;
endfunction

// Interrupt bits of the events the model has counted since reset
function automatic bit [7:0] irq_from_model();
  bit [7:0] bits = '0;
  int late = 0;
  foreach (frame_check.latencies[k])
  late += frame_check.latencies[k] > frame_check.latency_deadlines[k];
  bits[IRQ_DROPPED_PACKET] = model.cnt_dropped != 0;
  bits[IRQ_LOST_ROUNDS] = model.cnt_lost_rounds != 0;
  bits[IRQ_RING_OVERFLOW] = model.cnt_ring_overflows != 0;
  bits[IRQ_OVERRUN] = model.cnt_overruns != 0;
  bits[IRQ_FAILED_WINDOW] = model.cnt_failed != 0;
  bits[IRQ_LATE_WINDOW] = late != 0;
  return bits;
endfunction

// Window 0 of the stream (rounds 101 to 106) as the flush window of the disable, with an open top
function automatic void lost_expect_flush(string name, rk_block_model copy);
  for (int s = 0; s < NUM_TYPES; s++) begin
    rk_job job;
    if (!copy.has_job(0, s)) begin
      error($sformatf("%s: the model closed no window of lane %0d", name, s));
      continue;
    end
    job = copy.jobs[0][s][$];
    if (!job.flush || !job.top_open || job.distance != 3 ||
        job.first_round != LOST_REFERENCE_ROUND + 1 || job.length != 6)
      error($sformatf(
            "%s: the model closed lane %0d's window from round %0d, %0d rounds, flush %0d, open top %0d",
            name,
            s,
            job.first_round,
            job.length,
            job.flush,
            job.top_open
            ));
  end
endfunction

function automatic void lost_expect_back_to_back(string name, rk_syn_packet closing,
                                                 rk_syn_packet gap);
  if (gap.first_cycle != closing.accept_cycle + 1 || gap.accept_cycle != closing.accept_cycle + 8)
    error($sformatf(
          "%s: case not built, round 109's beats came from T+%0d to T+%0d, not T+1 to T+8",
          name,
          gap.first_cycle - closing.accept_cycle,
          gap.accept_cycle - closing.accept_cycle
          ));
endfunction

// Both lanes answer the flush window with status ok, each packet checked against the model
function automatic void lost_expect_flush_packets(string name, rk_frame_checker check_copy,
                                                  longint close, int windows_before);
  if (check_copy.windows_checked - windows_before != 2)
    error($sformatf(
          "%s: %0d update packets checked since the close, expected the 2 of the flush window",
          name,
          check_copy.windows_checked - windows_before
          ));
  for (int s = 0; s < NUM_TYPES; s++) begin
    int k = update_after(0, s, close, 1);
    if (k < 0) error($sformatf("%s: lane %0d sent no update packet after the close", name, s));
    else if (port_updates[k].status != STATUS_OK)
      error($sformatf("%s: lane %0d's flush window has status %0d", name, s, port_updates[k].status
            ));
  end
endfunction

// The model must count the case as specified before the design is held to it. Round 109 counts no
// lost rounds and no event, and it is the one dropped packet. Its outside bits count only when it
// has passed the round buffer before the disable held it.
task automatic lost_verdict(string name, longint defects_before[NUM_TYPES], longint outside_before,
                            int outside_needed);
  bit [31:0] lost;
  bit [31:0] dropped;
  bit [31:0] status;
  bit [ 7:0] irq_needed = irq_from_model();

  if (model.cnt_lost_rounds != 0 || model.cnt_dropped != 1)
    error($sformatf(
          "%s: the model counted %0d lost rounds and %0d dropped packets, the case needs 0 and 1",
          name,
          model.cnt_lost_rounds,
          model.cnt_dropped
          ));
  for (int s = 0; s < NUM_TYPES; s++)
    if (model.cnt_defects[s] != defects_before[s])
      error($sformatf(
            "%s: the model counted %0d events of type %0d for round 109",
            name,
            model.cnt_defects[s] - defects_before[s],
            s
            ));
  if (model.cnt_outside_bits - outside_before != outside_needed)
    error($sformatf(
          "%s: the model counted %0d outside bits for round 109, the case needs %0d",
          name,
          model.cnt_outside_bits - outside_before,
          outside_needed
          ));
  if (irq_needed != 8'h01)
    error($sformatf(
          "%s: the model's events set IRQ_STATUS %02h, the case needs 01", name, irq_needed));

  read_reg(REG_CNT_LOST_ROUNDS, lost);
  read_reg(REG_CNT_DROPPED_PACKETS, dropped);
  read_reg(REG_IRQ_STATUS, status);
  $display(
      "FIGURE %s: lost rounds %0d, dropped packets %0d, IRQ_STATUS %02h, expected %0d, %0d, %02h",
      name, lost, dropped, status[7:0], model.cnt_lost_rounds, model.cnt_dropped, irq_needed);
  if (status[7:0] != irq_needed)
    error($sformatf("%s: IRQ_STATUS %02h, expected %02h", name, status[7:0], irq_needed));
  expect_active(0);
endtask

// A disable is pending in good time when round 106 closes window 0, and round 109 follows either
// back to back (first beat at T + 1) or 3,000 cycles later. Round 109 is held behind the close, or
// reaches a disabled patch, and is dropped.
task automatic test_lost_behind_disable(bit late);
  string name = late ? "gap round long after the flush close" : "gap round behind the flush close";
  rk_syn_packet packets[$];
  rk_syn_packet closing;
  rk_syn_packet gap;
  longint defects_before[NUM_TYPES];
  longint outside_before;
  int windows_before;

  lost_stream_start(0);
  wait_cycles(LOST_DISABLE_DELAY);
  configure(0, 0, 0, 3);
  if (!model.cfg_pending[0] || model.cfg_written[0].enable)
    error($sformatf("%s: case not built, the model holds no pending disable", name));
  wait_cycles(LOST_CLOSE_DELAY);

  packets.push_back(round_at(0, 3));
  closing = round_at(0, 3);
  packets.push_back(closing);
  gap = lost_gap_round();
  if (!late) packets.push_back(gap);
  foreach (packets[k]) offer(packets[k]);
  wait_accepted_packet(closing);
  lost_expect_flush(name, model);
  windows_before = frame_check.windows_checked;
  defects_before = model.cnt_defects;
  outside_before = model.cnt_outside_bits;

  if (late) begin
    while (cycle < closing.accept_cycle + LOST_LATE_GAP) @(negedge clk);
    offer(gap);
  end
  wait_accepted_packet(gap);
  if (!late) lost_expect_back_to_back(name, closing, gap);
  wait_patch_windows(0);
  lost_expect_flush_packets(name, frame_check, closing.accept_cycle, windows_before);
  wait_cycles(ROUND_CYCLES);
  lost_verdict(name, defects_before, outside_before, 0);
endtask

// No change is pending when the quiet round 106 closes window 0 fast, and round 109 follows back to
// back (T2 = T + 8), so it would leave the round buffer at L = T2 + 2. The disable is written at
// H = T + 9, after L - 3 and early enough to make window 0 its flush window. Round 109 has then
// passed the round buffer, and the window manager drops it after its outside bits are counted.
task automatic test_lost_past_hold_disable();
  string name = "gap round past the hold of a disable";
  bit [31:0] disable_word = cfg_word(0, 0, 3, predecoder_patches[0]);
  rk_syn_packet closing;
  rk_syn_packet gap;
  rk_block_model specified;
  rk_frame_checker specified_check;
  longint defects_before[NUM_TYPES];
  longint outside_before;
  int windows_before;
  int past_before;
  longint taken;
  longint lead;  // L - H
  int waited = 0;

  lost_stream_start(1);
  wait_cycles(MEET_QUIET_CYCLES);

  closing = round_at(0, 3, 1);
  gap = lost_gap_round();
  if (!race_close_fast(closing))
    error($sformatf("%s: case not built, round 106 does not close fast", name));
  tracked_packet = closing;
  tracked_addr = REG_PATCH_CFG;
  tracked_data = disable_word;
  tracked_packet_seen = 0;
  tracked_write_seen = 0;
  tracked_armed = 1;
  tracked_aim = LOST_PAST_HOLD_OFFSET;
  tracked_aimed = 1;
  offer(closing);
  offer(gap);
  wait_accepted_packet(closing);

  // The copy that took the disable ahead of the closing round is the one the specification gives
  specified = alt_model;
  specified_check = alt_check;
  lost_expect_flush(name, specified);
  windows_before = specified_check.windows_checked;
  past_before = specified.rounds_past_hold;
  defects_before = specified.cnt_defects;
  outside_before = specified.cnt_outside_bits;
  axil_write_at(REG_PATCH_CFG, disable_word, closing.accept_cycle + LOST_PAST_HOLD_OFFSET, taken,
                1);
  wait_accepted_packet(gap);
  lost_expect_back_to_back(name, closing, gap);
  lead = gap.accept_cycle + 2 - taken;
  if (lead > 2) error($sformatf("%s: case not built, the disable came at L - %0d", name, lead));

  // The flush window leaves, then the copy in the other order is let go
  while (waited++ < 20_000 && (specified.has_job(0, 0) || specified.has_job(0, 1))) @(negedge clk);
  resolve_alternate();
  if (model != specified) begin
    model = specified;
    frame_check = specified_check;
    frame_check.silent = 0;
  end
  if (model.rounds_past_hold - past_before != 1)
    error($sformatf(
          "%s: the model put %0d rounds past the hold, the case needs 1",
          name,
          model.rounds_past_hold - past_before
          ));
  lost_expect_flush_packets(name, frame_check, closing.accept_cycle, windows_before);
  wait_cycles(ROUND_CYCLES);
  lost_verdict(name, defects_before, outside_before, model.outside_bits(gap, 3));
endtask

`RK_TEST("lost_behind_disable_d3", test_lost_behind_disable(0))
`RK_TEST("lost_behind_disable_late_d3", test_lost_behind_disable(1))
`RK_TEST("lost_past_hold_disable_d3", test_lost_past_hold_disable())
