// HELPERS

function automatic qubit_bits_t dr1_pattern();
  return (256'(1) << qubit(3, 1)) | (256'(1) << qubit(3, 2)) | (256'(1) << qubit(3, 3));
endfunction

// Counter values worked out from the specification, which the model must reach as well.
task automatic expect_counter(bit [11:0] addr, longint expected, longint modelled, string name);
  bit [31:0] value;
  if (modelled != expected)
    error($sformatf("model %s counter %0d, expected %0d", name, modelled, expected));
  if (selfcheck) return;
  read_reg(addr, value);
  if (value != expected) error($sformatf("%s counter %0d, expected %0d", name, value, expected));
endtask

// Windows checked loosely are not modelled, so the escalation counters can only be bounded by the
// windows the model has decoded.
task automatic expect_escalations_at_least();
  bit [31:0] value;
  if (selfcheck) return;
  for (int s = 0; s < NUM_TYPES; s++) begin
    read_reg(s == 0 ? REG_CNT_ESCALATIONS_X : REG_CNT_ESCALATIONS_Z, value);
    if (value < model.cnt_escalations[s])
      error($sformatf(
            "escalations %0d on type %0d, fewer than the %0d of modelled windows",
            value,
            s,
            model.cnt_escalations[s]
            ));
  end
endtask

// PREDECODER COMPARISON

function automatic int status_count(int p, int s, int status, int from = 0);
  int count = 0;
  for (int k = from; k < frame_check.status_log[p][s].size(); k++)
    count += frame_check.status_log[p][s][k] == status;
  return count;
endfunction

function automatic int failed_windows(int p, int s);
  return status_count(p, s, STATUS_FAILED);
endfunction

// Packets of patch 0 from index first[s] on, one stream's worth. A discard must follow a second
// failed window in a row in one of the lanes, and in that lane it is the next packet, because the
// next window closes d rounds (at least 2,688 cycles) later, after a failed window has stopped.
task automatic check_resync(int first[NUM_TYPES], int distance);
  int doubles = 0;
  int discards[NUM_TYPES];
  for (int s = 0; s < NUM_TYPES; s++) begin
    int run = 0;
    discards[s] = status_count(0, s, STATUS_DISCARDED, first[s]);
    for (int k = first[s]; k < frame_check.status_log[0][s].size(); k++) begin
      bit [31:0] header = frame_check.header_log[0][s][k];
      int status = frame_check.status_log[0][s][k];
      run = (status == STATUS_FAILED) ? run + 1 : 0;
      if (run > 2) error($sformatf("type %0d header %h: a third failed window in a row", s, header));
      if (run == 2) begin
        doubles++;
        if (k + 1 >= frame_check.status_log[0][s].size() ||
            frame_check.status_log[0][s][k+1] != STATUS_DISCARDED)
          error($sformatf("type %0d header %h: a second failed window without a discard after it",
                          s, header));
      end
      if (status != STATUS_DISCARDED) continue;

      // Discard starts after the top of the last closed window, the new stream at or after it
      if (k == 0) begin
        error($sformatf("type %0d header %h: a discard without a window before it", s, header));
        continue;
      end
      begin
        bit [31:0] previous = frame_check.header_log[0][s][k-1];
        bit [15:0] expected_first = previous[15:0] + 16'(2 * distance);
        if (header[23:16] != previous[23:16] + 8'd1 || header[15:0] != expected_first || previous[29])
          error($sformatf("type %0d: discard %h after window %h, expected first round %0d",
                          s, header, previous, expected_first));
      end
      if (k + 1 < frame_check.status_log[0][s].size()) begin
        bit [31:0] after = frame_check.header_log[0][s][k+1];
        bit [15:0] step = after[15:0] - header[15:0];
        if (after[23:16] != header[23:16] + 8'd1 || step == 0 || step >= 16'h8000)
          error($sformatf("type %0d: window %h after discard %h", s, after, header));
      end
    end
  end
  if (discards[0] != discards[1] || discards[0] > doubles || (doubles > 0 && discards[0] == 0))
    error($sformatf("%0d and %0d discards after %0d second failures in a row", discards[0],
                    discards[1], doubles));
  for (int s = 0; s < NUM_TYPES; s++)
    if (frame_check.lane_loose[0][s])
      error($sformatf("type %0d sent no good window after its discard", s));
endtask

// Patch 0 runs streams of 120 rounds with the DR-1 pattern in each, with the predecoder on for the
// whole run, or off with +COMPARE=off. The errors depend on the seed, the distance and the noise
// only, so make predecoder-compare pairs the stream ends of a run with the predecoder and a run
// without. A stream end adds a logical failure when errors and frame end it with odd logical parity
// with the predecoder and even without. Between streams the plant errors are set to the frame, so
// every stream starts in the code space.
//
// A model of the patch without the predecoder takes the same rounds, and a stream end that the
// design flips and that model does not is an error here already. A window of the design may fail by
// overrun only past the bound of the specification, and its stream end is then left out. A second
// failed window in a row resynchronises the patch at a time the model cannot know, so the lanes are
// checked loosely from their discard to the first good window of the new stream, which the model
// restarts from. Rounds are lost in the discard, so that stream end is left out as well.
task automatic test_predecoder_d7();
  int radius = 0;
  int streams = 6;
  int distance = 7;
  int rounds = 120;
  real noise = 0.005;
  string setting = "on";
  bit predecoder;
  int flips = 0;
  int flips_alone = 0;
  int left_out = 0;
  rk_block_model alone = new();
  void'($value$plusargs("RADIUS=%d", radius));
  void'($value$plusargs("NOISE=%f", noise));
  void'($value$plusargs("STREAMS=%d", streams));
  void'($value$plusargs("DISTANCE=%d", distance));
  void'($value$plusargs("COMPARE=%s", setting));
  predecoder = setting != "off";
  wait_ready();

  configure(0, 1, 0, distance, predecoder, radius);
  void'(alone.write_patch_cfg(0, cfg_word(1, 0, distance)));
  set_noise(0, noise, noise);
  plants[0].set_distance(distance);
  model.failures_allowed[0] = 1;
  frame_check.resync_watch[0] = 1;
  fork
    watch_engine_windows();
  join_none

  for (int k = 0; k < streams; k++) begin
    qubit_bits_t start_errors[NUM_TYPES];
    qubit_bits_t start_alone[NUM_TYPES];
    int failed_before[NUM_TYPES];
    int first_packet[NUM_TYPES];
    for (int s = 0; s < NUM_TYPES; s++) begin
      start_errors[s] = (s == 0) ? plants[0].error_z : plants[0].error_x;
      start_alone[s] = alone.frame[0][s];
      failed_before[s] = failed_windows(0, s);
      first_packet[s] = frame_check.status_log[0][s].size();
    end

    plants[0].inject_z[plants[0].round+30] = dr1_pattern();

    for (int r = 0; r < rounds; r++) begin
      rk_syn_packet pkt = plants[0].next_round(r == 0, r == rounds - 1);

      // A restart of the model stops keeping packets, and another may follow in the same run
      model.keep_packets[0] = 1;
      offer(pkt);
      alone.accept_packet(pkt);
      for (int s = 0; s < NUM_TYPES; s++)
        while (alone.has_job(0, s)) void'(alone.next_update(0, s, STATUS_OK));
      wait_cycles(ROUND_CYCLES);
    end
    drain();
    check_resync(first_packet, distance);

    // Logical parity of errors and frame, in the design and in the model without the predecoder
    for (int s = 0; s < NUM_TYPES; s++) begin
      qubit_bits_t errors = (s == 0) ? plants[0].error_z : plants[0].error_x;
      qubit_bits_t net = errors ^ frame_check.frame[0][s];
      qubit_bits_t net_alone = errors ^ start_errors[s] ^ alone.frame[0][s] ^ start_alone[s];
      qubit_bits_t support = logical_support(s, distance);
      bit clean = syndrome(s, distance, net) == 0;
      bit clean_alone = syndrome(s, distance, net_alone) == 0;
      bit flipped = clean && ^(net & support);
      bit flipped_alone = clean_alone && ^(net_alone & support);
      int failed = failed_windows(0, s) - failed_before[s];
      int discarded = status_count(0, s, STATUS_DISCARDED, first_packet[s]);
      $display(
          "FIGURE compare d %0d noise %0.4f seed %0d stream %0d type %0d predecoder %0d clean %0d flipped %0d failed %0d discarded %0d",
          distance, noise, seed, k, s, predecoder, clean, flipped, failed, discarded);
      if (failed != 0 || discarded != 0 || !clean || !clean_alone) begin
        left_out++;
        continue;
      end
      flips += flipped;
      flips_alone += flipped_alone;
      if (flipped && !flipped_alone)
        error($sformatf(
              "stream %0d type %0d: a logical failure that the model without the predecoder avoids",
              k, s));
    end

    // Prepare the next stream
    plants[0].error_z = frame_check.frame[0][0];
    plants[0].error_x = frame_check.frame[0][1];
  end
  check_failures_against_limit();

  $display("FIGURE %0d streams, logical failures %0d, %0d in the model without the predecoder",
           streams, flips, flips_alone);
  $display("FIGURE %0d of %0d stream ends left out with a residual syndrome, a failed window or a discard",
           left_out, streams * NUM_TYPES);
  $display("FIGURE defects %0d/%0d, escalated %0d/%0d", model.cnt_defects[0], model.cnt_defects[1],
           model.cnt_escalations[0], model.cnt_escalations[1]);
endtask

// DESIGN REVIEW CASES

// Z errors on data (3,1), (3,2) and (3,3) leave X defects (3,1) and (4,4), three hops apart. With
// the radius at its reset value on patch 0 and written as 3 on patch 1, neither defect is isolated,
// so both go to the engine in the two windows that hold them.
task automatic test_dr1_d7();
  configure(0, 1, 0, 7, 1, 0);
  configure(1, 1, 0, 7, 1, 3);
  wait_ready();
  frame_check.require_corrected = 1;
  for (int p = 0; p < 2; p++) begin
    plants[p].set_distance(7);
    plants[p].inject_z[stream_round(p, 10)] = dr1_pattern();
  end
  fork
    run_patch(0, 30);
    run_patch(1, 30, 1, ROUND_CYCLES / 2);
  join
  drain();

  // Round 10 is in the buffer region of window 0 and the commit region of window 1
  expect_counter(REG_CNT_DEFECTS_X, 4, model.cnt_defects[0], "defects X");
  expect_counter(REG_CNT_DEFECTS_Z, 0, model.cnt_defects[1], "defects Z");
  expect_counter(REG_CNT_ESCALATIONS_X, 8, model.cnt_escalations[0], "escalations X");
  expect_counter(REG_CNT_ESCALATIONS_Z, 0, model.cnt_escalations[1], "escalations Z");
  if (frame_check.stream_ends != 4 || frame_check.logical_failures != 0)
    error($sformatf(
          "%0d stream ends, %0d logical failures",
          frame_check.stream_ends,
          frame_check.logical_failures
          ));
endtask

// A defect with two boundary edges of equal weight is resolved to the first of them in direction
// order. Each single lies in window rounds 10 to 24, so it is resolved in a buffer region first and
// committed by the next window.
//   Z on (0,0): X defect (1,1), boundary edges (+1,-1) on (1,0) and (-1,-1) on (0,0), takes (1,0)
//   Z on (1,6): X defect (2,6), boundary edges (+1,+1) on (2,6) and (-1,+1) on (1,6), takes (2,6)
//   X on (0,1): Z defect (1,2), boundary edges (-1,+1) on (0,2) and (-1,-1) on (0,1), takes (0,2)
// A measurement error on X plaquette (3,3) in window round 20 is a time pair across the cut of
// window 2, which goes into the cut bitmap and cancels in window 3.
task automatic test_dr4_tie_d7();
  qubit_bits_t z_frame;
  qubit_bits_t x_frame;
  configure(0, 1, 0, 7, 1, 0);
  wait_ready();
  frame_check.require_corrected = 1;
  plants[0].set_distance(7);
  plants[0].inject_z[stream_round(0, 10)] = 256'(1) << qubit(0, 0);
  plants[0].inject_x[stream_round(0, 10)] = 256'(1) << qubit(0, 1);
  plants[0].inject_z[stream_round(0, 17)] = 256'(1) << qubit(1, 6);
  plants[0].inject_meas[0][stream_round(0, 20)] = 128'(1) << stab(3, 3);
  run_patch(0, 40);
  drain();

  z_frame = (256'(1) << qubit(1, 0)) | (256'(1) << qubit(2, 6));
  x_frame = 256'(1) << qubit(0, 2);
  if (frame_check.frame[0][0] != z_frame)
    error($sformatf(
          "Z frame %s, expected { 16 38 }", frame_check.qubit_list(frame_check.frame[0][0])));
  if (frame_check.frame[0][1] != x_frame)
    error($sformatf("X frame %s, expected { 2 }", frame_check.qubit_list(frame_check.frame[0][1])));
  expect_counter(REG_CNT_DEFECTS_X, 4, model.cnt_defects[0], "defects X");
  expect_counter(REG_CNT_DEFECTS_Z, 1, model.cnt_defects[1], "defects Z");
  expect_counter(REG_CNT_ESCALATIONS_X, 0, model.cnt_escalations[0], "escalations X");
  expect_counter(REG_CNT_ESCALATIONS_Z, 0, model.cnt_escalations[1], "escalations Z");
endtask

// EQUAL WEIGHTS

// Sets every X-graph weight of patch 0 that exists at d = 3, and two outside the lattice.
task automatic write_x_weights_d3(int weight);
  int plaquettes[4] = '{stab(0, 2), stab(1, 1), stab(2, 2), stab(3, 1)};
  for (int q = 0; q < 9; q++)
    write_reg(REG_WEIGHT_CMD, weight_word(0, 0, 0, qubit(q / 3, q % 3), weight));
  foreach (plaquettes[k]) write_reg(REG_WEIGHT_CMD, weight_word(0, 0, 1, plaquettes[k], weight));
  write_reg(REG_WEIGHT_CMD, weight_word(0, 0, 0, qubit(4, 4), 7));
  write_reg(REG_WEIGHT_CMD, weight_word(0, 0, 1, stab(4, 2), 1));
endtask

// The X graph of a d = 3 patch goes from the reset weights to all 5 (with other values outside the
// lattice), then one edge at 3, then all 5 again. Each weight change is sealed by the close at
// window round 11, 20 or 29. A single X defect at (1,1) from Z on data (0,0) sits in window rounds
// 4, 13, 22 and 31, so it lies in two windows under one table each time, and a single Z defect at
// (1,2) from X on data (0,1) sits beside it. Only the third is escalated, in both of its windows.
task automatic test_predecoder_weights_d3();
  int rounds[4] = '{4, 13, 22, 31};
  configure(0, 1, 0, 3, 1, 0);
  wait_ready();
  frame_check.require_corrected = 1;
  plants[0].set_distance(3);
  foreach (rounds[k]) begin
    plants[0].inject_z[stream_round(0, rounds[k])] = 256'(1) << qubit(0, 0);
    plants[0].inject_x[stream_round(0, rounds[k])] = 256'(1) << qubit(0, 1);
  end

  run_patch(0, 11, 0);
  write_x_weights_d3(5);
  run_patch(0, 9, 0, 0, 0);
  write_reg(REG_WEIGHT_CMD, weight_word(0, 0, 0, qubit(1, 1), 3));
  run_patch(0, 9, 0, 0, 0);
  write_reg(REG_WEIGHT_CMD, weight_word(0, 0, 0, qubit(1, 1), 5));
  run_patch(0, 11, 1, 0, 0);
  drain();

  expect_counter(REG_CNT_DEFECTS_X, 4, model.cnt_defects[0], "defects X");
  expect_counter(REG_CNT_DEFECTS_Z, 4, model.cnt_defects[1], "defects Z");
  expect_counter(REG_CNT_ESCALATIONS_X, 2, model.cnt_escalations[0], "escalations X");
  expect_counter(REG_CNT_ESCALATIONS_Z, 0, model.cnt_escalations[1], "escalations Z");
endtask

// Single-round patch 0 at d = 5 takes Z on data (0,0) in window rounds 1, 3, 6, 8, 11 and 13, each
// a lone X defect at (1,1) next to the boundary. A time weight of 3 on that plaquette, written after
// round 4, makes the X table unequal although single-round windows have no time edges, so the
// defects of rounds 6 and 8 escalate. Writing 2 back after round 9 makes it equal again. The time
// weight of X plaquette (6,6), outside the lattice at d = 5, and a Z time weight written with it
// leave the X lane resolving.
task automatic test_time_weight_single_round_d5();
  int rounds[6] = '{1, 3, 6, 8, 11, 13};
  configure(0, 1, 1, 5, 1, 0);
  wait_ready();
  frame_check.require_corrected = 1;
  plants[0].set_distance(5);
  foreach (rounds[k]) plants[0].inject_z[stream_round(0, rounds[k])] = 256'(1) << qubit(0, 0);

  run_patch(0, 6, 0);
  write_reg(REG_WEIGHT_CMD, weight_word(0, 0, 1, stab(1, 1), 3));
  run_patch(0, 5, 0, 0, 0);
  write_reg(REG_WEIGHT_CMD, weight_word(0, 0, 1, stab(1, 1), 2));
  write_reg(REG_WEIGHT_CMD, weight_word(0, 0, 1, stab(6, 6), 5));
  write_reg(REG_WEIGHT_CMD, weight_word(0, 1, 1, stab(2, 1), 4));
  run_patch(0, 5, 1, 0, 0);
  drain();

  expect_counter(REG_CNT_DEFECTS_X, 6, model.cnt_defects[0], "defects X");
  expect_counter(REG_CNT_DEFECTS_Z, 0, model.cnt_defects[1], "defects Z");
  expect_counter(REG_CNT_ESCALATIONS_X, 2, model.cnt_escalations[0], "escalations X");
  expect_counter(REG_CNT_ESCALATIONS_Z, 0, model.cnt_escalations[1], "escalations Z");
endtask

// TIME PAIRS AT THE CUT

// Measurement errors at d = 5 on X plaquette (2,2) in window rounds 4 and 14 and on Z plaquette
// (2,1) in window round 9 each leave a time pair across the cut of window 0, 2 or 1 (commit regions
// 0 to 4, 10 to 14 and 5 to 9). The first has an open bottom and the others a closed one. Every
// pair is resolved by the predecoder into the cut bitmap, and the next window sees no defect, so
// nothing escalates and both frames stay empty.
task automatic test_predecoder_cut_pairs_d5();
  configure(0, 1, 0, 5, 1, 0);
  wait_ready();
  frame_check.require_corrected = 1;
  plants[0].set_distance(5);
  plants[0].inject_meas[0][stream_round(0, 4)]  = 128'(1) << stab(2, 2);
  plants[0].inject_meas[0][stream_round(0, 14)] = 128'(1) << stab(2, 2);
  plants[0].inject_meas[1][stream_round(0, 9)]  = 128'(1) << stab(2, 1);
  run_patch(0, 26);
  drain();

  for (int s = 0; s < NUM_TYPES; s++)
  if (frame_check.frame[0][s] != '0)
    error($sformatf(
          "frame of type %0d holds %s, expected nothing",
          s,
          frame_check.qubit_list(frame_check.frame[0][s])
          ));
  expect_counter(REG_CNT_DEFECTS_X, 4, model.cnt_defects[0], "defects X");
  expect_counter(REG_CNT_DEFECTS_Z, 2, model.cnt_defects[1], "defects Z");
  expect_counter(REG_CNT_ESCALATIONS_X, 0, model.cnt_escalations[0], "escalations X");
  expect_counter(REG_CNT_ESCALATIONS_Z, 0, model.cnt_escalations[1], "escalations Z");
endtask

// ENTRY LIMIT

// Radius written as 1 at d = 15. Z errors on data (r,c) with r and c in 3, 6, 9 and 12 leave 16
// pairs, 32 defects in one round (window round 20). Z on data (0,0) adds a 33rd defect (window round
// 50), and the groups split over window rounds 80 and 82 and over 110 and 113 follow. Each group lies
// in two windows and in no window with another group. The horizon stays (d-1)/2 = 7 with this radius,
// and every pair is in reach of its neighbours (3 hops apart, boundary distances 3 to 7), so every
// defect escalates in both of its windows whatever the entry count. The test checks the counts, and
// the 32-entry limit itself is checked in tb_predecoder.
task automatic test_predecoder_entries_d15();
  qubit_bits_t pairs = '0;
  qubit_bits_t upper = '0;
  qubit_bits_t corner = 256'(1) << qubit(0, 0);
  configure(0, 1, 0, 15, 1, 1);
  wait_ready();
  frame_check.require_corrected = 1;
  plants[0].set_distance(15);
  for (int r = 3; r <= 12; r += 3)
    for (int c = 3; c <= 12; c += 3) begin
      pairs[qubit(r, c)] = 1;
      if (r <= 6) upper[qubit(r, c)] = 1;
    end
  if (count_bits(syndrome(0, 15, pairs)) != 32) error("the pairs do not leave 32 defects");
  plants[0].inject_z[stream_round(0, 20)]  = pairs;
  plants[0].inject_z[stream_round(0, 50)]  = pairs | corner;
  plants[0].inject_z[stream_round(0, 80)]  = upper;
  plants[0].inject_z[stream_round(0, 82)]  = (pairs & ~upper) | corner;
  plants[0].inject_z[stream_round(0, 110)] = upper;
  plants[0].inject_z[stream_round(0, 113)] = (pairs & ~upper) | corner;
  run_patch(0, 140);
  drain();

  expect_counter(REG_CNT_DEFECTS_X, 131, model.cnt_defects[0], "defects X");
  expect_counter(REG_CNT_ESCALATIONS_X, 262, model.cnt_escalations[0], "escalations X");
  expect_counter(REG_CNT_ESCALATIONS_Z, 0, model.cnt_escalations[1], "escalations Z");
endtask

// MID-STREAM CHANGES

// One predecoder setting of patch 0 and how it is written relative to the patch's window closes.
typedef enum {
  WRITE_BETWEEN,
  WRITE_AFTER_CLOSE,
  WRITE_BEFORE_CLOSE,
  WRITE_TWICE,
  WRITE_HELD
} write_timing_e;

// Sends rounds of patch 0 until its model has closed one more window.
task automatic run_to_close(int limit = 40);
  int closes = model.seq[0];
  for (int k = 0; k < limit && model.seq[0] == closes; k++) begin
    send_round(0);
    while (model.seq[0] == closes && !front_end_idle()) @(negedge clk);
    if (model.seq[0] == closes) wait_cycles(ROUND_CYCLES);
  end
endtask

// Waits for the handshake of the first header of a window's update packets, after which a write
// belongs to the next window whatever the round buffer and job list hold. The shadow model of a
// self-check run has no egress, so there the wait is for the window to be checked.
task automatic wait_update_started(int p, int seq_closed, int limit = 20000);
  for (int k = 0; k < limit; k++) begin
    @(negedge clk);
    if (selfcheck) begin
      bit waiting = 0;
      for (int s = 0; s < NUM_TYPES; s++)
      foreach (model.jobs[p][s][m]) waiting |= model.jobs[p][s][m].seq == seq_closed;
      if (!waiting) return;
      continue;
    end
    sample_point();
    if (frm_tvalid && frm_tready && frm_tdata[31] && frm_tdata[25:24] == p[1:0] &&
        frm_tdata[23:16] == seq_closed[7:0])
      return;
  end
  error($sformatf("no update packet of patch %0d window %0d", p, seq_closed));
endtask

// ENGINE WINDOWS
// The count, the touched list and the engine start are not at the ports, so they are read from the
// power and deadline controller's inputs. The close is found from the age, which needs no offset
// between the clocks. A window holds the budget and deadline in force at its engine start.
typedef struct {
  longint start;
  longint close;
  int count;
  longint finish;  // last cycle in which the count moved
  int touched;  // touched-list length in that cycle
  int budget;
  int deadline;
} engine_window_t;

// Charged count: the count plus 45/16 cycles per touched entry, rounded down
function automatic int charged_count(engine_window_t window);
  return window.count + window.touched * 45 / 16;
endfunction

engine_window_t engine_windows[NUM_TYPES][$];

task automatic watch_engine_windows();
`ifdef RK_GATE_LEVEL
  error("engine windows are read inside the design, which the netlist does not keep");
`else
  forever begin
    @(posedge clk);
    sample_point();
    for (int s = 0; s < NUM_TYPES; s++) begin
      int size = engine_windows[s].size();
      if (!rst_n) continue;
      if (dut.u_power.i_job_start[s]) begin
        stamp_t age = dut.u_power.o_now - dut.u_power.i_job_close_time[s];
        int budget = limit_in_force(s == 0 ? REG_BUDGET_X : REG_BUDGET_Z, cycle);
        int deadline = limit_in_force(REG_DEADLINE, cycle);
        engine_windows[s].push_back('{cycle, cycle - longint'(age), 0, cycle, 0, budget, deadline});
      end else if (size > 0 && dut.u_power.i_budget_run[s]) begin
        engine_windows[s][size-1].count++;
        engine_windows[s][size-1].finish = cycle;
        engine_windows[s][size-1].touched = int'(dut.u_power.i_touched[s]);
      end
    end
  end
`endif
endtask

// A window's limit for the charged count before the floor of the budget register, with the lane's
// other windows that the ports show waiting at cycle t (closed and their update packet not
// finished), oldest first. With none waiting there is no such limit. Every term takes the budget
// that the engine window holds, not the one the window behind will start with.
function automatic longint port_formula(int s, engine_window_t window, longint t);
  longint queued[$];
  longint tightest = longint'(1) << 40;
  for (int p = 0; p < NUM_PATCHES; p++)
  foreach (frame_check.cycle_log[p][s][k]) begin
    longint latency = frame_check.latency_log[p][s][k];
    longint close = frame_check.cycle_log[p][s][k] - latency;
    if (latency < 0 || close == window.close) continue;
    if (close <= t && frame_check.cycle_log[p][s][k] > t) queued.push_back(close);
  end
  queued.sort();
  if (queued.size() == 0) return tightest;
  foreach (queued[k]) begin
    longint term = queued[k] - window.close - (k + 1) * window.budget;
    if (term < tightest) tightest = term;
  end
  return window.deadline - (window.start - window.close) - 80 + tightest;
endfunction

// Limit of the count alone, the window's own deadline
function automatic longint own_port_limit(engine_window_t window);
  longint limit = window.deadline - (window.start - window.close) - 80;
  return (limit < window.budget) ? window.budget : limit;
endfunction

// Least limit of the charged count that the ports allow over the window's time
function automatic longint least_port_limit(int s, engine_window_t window, longint update_tlast);
  longint least = longint'(1) << 40;
  for (longint t = window.start - 5; t <= update_tlast; t++) begin
    longint limit = port_formula(s, window, t);
    if (limit < window.budget) limit = window.budget;
    if (limit < least) least = limit;
  end
  return least;
endfunction

// Every failed window must have run its count past its own deadline, or its charged count past
// the least limit of the windows behind that the ports allow.
task automatic check_failures_against_limit();
  for (int p = 0; p < NUM_PATCHES; p++)
  for (int s = 0; s < NUM_TYPES; s++)
  foreach (frame_check.status_log[p][s][k]) begin
    longint update_tlast = frame_check.cycle_log[p][s][k];
    longint close = update_tlast - frame_check.latency_log[p][s][k];
    int found = -1;
    longint least;
    longint own;
    if (frame_check.status_log[p][s][k] != STATUS_FAILED) continue;
    foreach (engine_windows[s][w])
      if (engine_windows[s][w].close >= close - 1 && engine_windows[s][w].close <= close + 1) found = w;
    if (found < 0) begin
      error($sformatf("patch %0d type %0d header %h failed without an engine start", p, s,
                      frame_check.header_log[p][s][k]));
      continue;
    end
    least = least_port_limit(s, engine_windows[s][found], update_tlast);
    own = own_port_limit(engine_windows[s][found]);
    $display("FIGURE patch %0d type %0d header %h failed at count %0d, charged %0d, own limit %0d, least port limit %0d, budget %0d, deadline %0d",
             p, s, frame_check.header_log[p][s][k], engine_windows[s][found].count,
             charged_count(engine_windows[s][found]), own, least, engine_windows[s][found].budget,
             engine_windows[s][found].deadline);
    if (engine_windows[s][found].count <= own && charged_count(engine_windows[s][found]) <= least)
      error($sformatf("patch %0d type %0d header %h failed at count %0d and charged count %0d within the limits %0d and %0d",
                      p, s, frame_check.header_log[p][s][k], engine_windows[s][found].count,
                      charged_count(engine_windows[s][found]), own, least));
  end
endtask

// Patch 0 (d = 7) goes through predecoder enables and radii while patches 1 to 3 stream with fixed
// settings. The DR-1 pattern in every commit region of patch 0 is resolved differently at radius 1
// or 2 than by the engine, so a setting taken one window early or late changes the toggles. Writes
// land as the update of the last window starts, just before the closing round is sent, twice
// between two closes, and while the update of the last window is held at egress. No write falls
// between a closing round and the start of its update, where the specification leaves the order
// free. Egress is held for 200 cycles only, because a longer hold overruns the windows that finish
// decoding behind it.
task automatic test_predecoder_switch();
  int enables[$] = '{1, 1, 1, 0, 1, 1, 0, 1, 0};
  int radii[$] = '{1, 0, 2, 2, 3, 1, 0, 2, 1};
  write_timing_e timings[$] = '{
      WRITE_BETWEEN,
      WRITE_AFTER_CLOSE,
      WRITE_BEFORE_CLOSE,
      WRITE_TWICE,
      WRITE_HELD,
      WRITE_AFTER_CLOSE,
      WRITE_BEFORE_CLOSE,
      WRITE_HELD,
      WRITE_BETWEEN
  };
  int rounds_other = 40 + 14 * enables.size();
  configure(0, 1, 0, 7, 0, 0);
  configure(1, 1, 0, 7, 1, 0);
  configure(2, 1, 0, 9, 1, 2);
  configure(3, 1, 1, 5, 1, 0);
  wait_ready();
  egress_stall_percent = 20;

  // Egress stalls make windows queue, and a slow window (a lone defect matched across three space
  // edges) may then overrun under the budget that the windows behind it leave. The model takes a
  // failed status from the header, and every failure is checked against the limit afterwards.
  for (int p = 0; p < NUM_PATCHES; p++) model.failures_allowed[p] = 1;
  fork
    watch_engine_windows();
  join_none
  set_noise(0, 0.001, 0.001);
  set_noise(1, 0.002, 0.002);
  set_noise(2, 0.002, 0.002);
  set_noise(3, 0.002, 0);
  plants[0].set_distance(7);
  for (int k = 1; k <= 2 * enables.size() + 4; k++)
    plants[0].inject_z[stream_round(0, 7*k+3)] = dr1_pattern();

  fork
    run_patch(1, rounds_other, 1, ROUND_CYCLES / 4);
    run_patch(2, rounds_other, 1, ROUND_CYCLES / 2);
    run_patch(3, rounds_other, 1, 3 * ROUND_CYCLES / 4);
    begin
      run_patch(0, 10, 0);
      foreach (enables[k]) begin
        case (timings[k])
          WRITE_BETWEEN: begin
            run_patch(0, 3, 0, 0, 0);
            configure(0, 1, 0, 7, enables[k], radii[k]);
          end
          WRITE_AFTER_CLOSE: begin
            run_to_close();
            wait_update_started(0, model.seq[0] - 1);
            configure(0, 1, 0, 7, enables[k], radii[k]);
          end
          WRITE_BEFORE_CLOSE: begin
            run_to_close();
            run_patch(0, 6, 0, 0, 0);
            configure(0, 1, 0, 7, enables[k], radii[k]);
          end
          WRITE_TWICE: begin
            run_to_close();
            wait_update_started(0, model.seq[0] - 1);
            configure(0, 1, 0, 7, !enables[k], 1);
            run_patch(0, 3, 0, 0, 0);
            configure(0, 1, 0, 7, enables[k], radii[k]);
          end
          default: begin
            run_to_close();
            wait_update_started(0, model.seq[0] - 1);
            egress_hold = 1;
            configure(0, 1, 0, 7, enables[k], radii[k]);
            wait_cycles(200);
            egress_hold = 0;
          end
        endcase
        run_to_close();
      end
      run_patch(0, 12, 1, 0, 0);
    end
  join
  drain();
  check_failures_against_limit();
  $display("FIGURE patch 0 closed %0d windows over %0d settings", model.seq[0], enables.size());
endtask

// LONG RUN

int least_margin[NUM_TYPES] = '{65535, 65535};  // least of the two limits less their counts

task automatic watch_limit_margin();
`ifdef RK_GATE_LEVEL
  error("the budget margin is read inside the design, which the netlist does not keep");
`else
  forever begin
    @(posedge clk);
    sample_point();
    for (int s = 0; s < NUM_TYPES; s++)
    if (rst_n && dut.u_power.limit_valid_r[s]) begin
      int margin = int'(dut.u_power.own_limit_r[s]) - int'(dut.u_power.count_r[s]);
      if (dut.u_power.limit_behind_r[s] &&
          int'(dut.u_power.limit_r[s]) - int'(dut.u_power.spent[s]) < margin)
        margin = int'(dut.u_power.limit_r[s]) - int'(dut.u_power.spent[s]);
      if (margin < least_margin[s]) least_margin[s] = margin;
    end
  end
`endif
endtask

// The use-case run, checked against the targets of the requirements. On a quiet chip every error
// count must stay at zero as well.
task automatic test_four_patch_long();
  bit [31:0] engine[NUM_TYPES];
  int largest_count[NUM_TYPES] = '{0, 0};
  int largest_charged[NUM_TYPES] = '{0, 0};
  bit [31:0] total;
  bit [31:0] counter;
  int failed[NUM_TYPES];
  int discarded[NUM_TYPES];
  real mean;
  longint max;
  longint p999;
  string lane_name[NUM_TYPES] = '{"X", "Z"};
  bit [11:0] counter_addr[6] = '{
      REG_CNT_OVERRUNS,
      REG_CNT_FAILED_WINDOWS,
      REG_CNT_RING_OVERFLOWS,
      REG_CNT_DROPPED_PACKETS,
      REG_CNT_LOST_ROUNDS,
      REG_CNT_LATE_WINDOWS
  };
  string counter_name[6] = '{
      "overruns",
      "failed windows",
      "ring overflows",
      "dropped packets",
      "lost rounds",
      "late windows"
  };

  fork
    watch_engine_windows();
    watch_limit_margin();
  join_none
  test_four_patch(2000);
  latency_figures(frame_check.latencies, mean, max, p999);
  if (p999 > 1440) error($sformatf("99.9th-percentile latency %0d cycles, target 1440", p999));
  if (frame_check.windows_late_one != 0)
    error($sformatf("%0d windows started more than one window late", frame_check.windows_late_one));

  // Per-lane status from the headers
  for (int s = 0; s < NUM_TYPES; s++) begin
    failed[s] = 0;
    discarded[s] = 0;
    for (int p = 0; p < NUM_PATCHES; p++)
      foreach (frame_check.status_log[p][s][k]) begin
        if (frame_check.status_log[p][s][k] == STATUS_FAILED) failed[s]++;
        if (frame_check.status_log[p][s][k] == STATUS_DISCARDED) discarded[s]++;
      end
    foreach (engine_windows[s][w]) begin
      if (engine_windows[s][w].count > largest_count[s]) largest_count[s] = engine_windows[s][w].count;
      if (charged_count(engine_windows[s][w]) > largest_charged[s])
        largest_charged[s] = charged_count(engine_windows[s][w]);
    end
    $display("FIGURE lane %s: %0d failed (overrun) windows, %0d discarded windows", lane_name[s],
             failed[s], discarded[s]);
    $display("FIGURE lane %s: %0d engine windows, largest count %0d, largest charged count %0d, least margin to the limit %0d",
             lane_name[s], engine_windows[s].size(), largest_count[s], largest_charged[s],
             least_margin[s]);
  end
  if (selfcheck) return;

  // Statistics registers
  foreach (counter_addr[k]) begin
    read_reg(counter_addr[k], counter);
    $display("FIGURE register %s %0d", counter_name[k], counter);
    if (counter != 0) error($sformatf("%s counter %0d on a quiet chip", counter_name[k], counter));
  end

  // Share of defects that reach the engine. A defect is loaded by the two windows that hold it, so
  // the ratio runs from 0 to 2.
  begin
    bit [31:0] defects[NUM_TYPES];
    bit [31:0] escalations[NUM_TYPES];
    read_reg(REG_CNT_DEFECTS_X, defects[0]);
    read_reg(REG_CNT_DEFECTS_Z, defects[1]);
    read_reg(REG_CNT_ESCALATIONS_X, escalations[0]);
    read_reg(REG_CNT_ESCALATIONS_Z, escalations[1]);
    for (int s = 0; s < NUM_TYPES; s++)
    $display("FIGURE escalations lane %s %0d for %0d detection events, %0.3f per event",
             lane_name[s], escalations[s], defects[s],
             real'(escalations[s]) / ((defects[s] == 0) ? 1 : defects[s]));
  end

  // Engine enable duty
  read_reg(REG_CNT_ENGINE_CYCLES_X, engine[0]);
  read_reg(REG_CNT_ENGINE_CYCLES_Z, engine[1]);
  read_reg(REG_CNT_TOTAL_CYCLES, total);
  for (int s = 0; s < NUM_TYPES; s++) begin
    $display("FIGURE engine enable duty lane %s %0.2f%% (%0d of %0d cycles)", lane_name[s],
             100.0 * engine[s] / total, engine[s], total);
    if (100.0 * engine[s] > 25.0 * total)
      error($sformatf("engine enable duty %0.1f%% on lane %s, target 25%%",
                      100.0 * engine[s] / total, lane_name[s]));
  end
endtask

// DISPATCH

`RK_TEST("predecoder_d7", test_predecoder_d7())
`RK_TEST("predecoder_dr1_d7", test_dr1_d7())
`RK_TEST("predecoder_dr4_tie_d7", test_dr4_tie_d7())
`RK_TEST("predecoder_switch", test_predecoder_switch())
`RK_TEST("predecoder_weights_d3", test_predecoder_weights_d3())
`RK_TEST("predecoder_entries_d15", test_predecoder_entries_d15())
`RK_TEST("time_weight_single_round_d5", test_time_weight_single_round_d5())
`RK_TEST("predecoder_cut_pairs_d5", test_predecoder_cut_pairs_d5())
