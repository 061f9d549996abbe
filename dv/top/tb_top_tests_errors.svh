// HELPERS

// IRQ_STATUS bits
localparam int LATE_WINDOW_BIT = 5;
localparam int WEIGHT_ERROR_BIT = 6;
localparam int LOGICAL_DONE_BIT = 7;

longint irq_high_cycles;

always @(posedge clk) if (rst_n && irq) irq_high_cycles++;

// Z errors that change every X plaquette of a d = 15 patch, so a round that applies them has 112
// X events.
function automatic qubit_bits_t every_x_plaquette_d15();
  qubit_bits_t pattern = errors_for_syndrome(15, plaq_mask(0, 15));
  if (syndrome(0, 15, pattern) != plaq_mask(0, 15))
    error("the pattern does not change every X plaquette");
  return pattern;
endfunction

task automatic send_and_wait(rk_syn_packet pkt);
  offer(pkt);
  while (pkt.accept_cycle == 0) @(negedge clk);
endtask

function automatic rk_syn_packet plant_round(int p, bit final_round = 0);
  plants[p].set_distance(model.cfg_active[p].distance);
  return plants[p].next_round(0, final_round);
endfunction

task automatic clear_irq(bit [31:0] bits = 32'hFF);
  write_reg(REG_IRQ_STATUS, bits);
endtask

// Write with the AW and W handshake placed at a chosen cycle. The slave is idle, so both channels
// are ready when presented. A modelled write reaches the model in its handshake cycle.
task automatic axil_write_at(bit [11:0] addr, bit [31:0] data, longint at, output longint taken,
                             input bit modelled = 0);
  int expected = RESP_OKAY;
  while (cycle < at) @(negedge clk);
  axil_awvalid = 1;
  axil_awaddr  = addr;
  axil_wvalid  = 1;
  axil_wdata   = data;
  axil_wstrb   = 4'hF;
  taken        = -1;
  forever begin
    sample_point();
    if (axil_awready && axil_wready) begin
      taken = cycle;
      if (modelled) expected = host_write_effect(addr, data, 4'hF);
    end
    @(negedge clk);
    if (taken >= 0) break;
  end
  axil_awvalid = 0;
  axil_wvalid  = 0;
  axil_bready  = 1;
  forever begin
    sample_point();
    if (axil_bvalid) break;
    @(negedge clk);
  end
  expected = response_expected(expected, axil_bresp);
  if (axil_bresp != expected)
    error($sformatf("write %03h answered %0d, expected %0d", addr, axil_bresp, expected));
  @(negedge clk);
  axil_bready = 0;
  if (taken != at)
    error($sformatf("write %03h taken at cycle %0d, presented at %0d", addr, taken, at));
endtask

// Write with its AW and W handshakes placed in a chosen cycle and B taken as soon as it is valid.
// The model takes the write at its handshake. Returns H, the first cycle of o_axil_bvalid and the
// response, which must be the model's.
task automatic place_write(input bit [11:0] addr, input bit [31:0] data, input longint at,
                           output longint taken, output longint bvalid_at, output int resp,
                           input bit [3:0] strb = 4'hF);
  int expected = -1;
  if (cycle >= at)
    error($sformatf("no time left to place the write of %03h at cycle %0d", addr, at));
  while (cycle < at) @(negedge clk);
  axil_awvalid = 1;
  axil_awaddr  = addr;
  axil_wvalid  = 1;
  axil_wdata   = data;
  axil_wstrb   = strb;
  taken        = -1;
  forever begin
    sample_point();
    if (axil_awready && axil_wready) begin
      taken = cycle;
      expected = host_write_effect(addr, data, strb);
    end
    @(negedge clk);
    if (taken >= 0) break;
  end
  axil_awvalid = 0;
  axil_wvalid  = 0;
  axil_bready  = 1;
  forever begin
    sample_point();
    if (axil_bvalid) break;
    @(negedge clk);
  end
  bvalid_at = cycle;
  resp = axil_bresp;
  @(negedge clk);
  axil_bready = 0;
  if (taken != at)
    error($sformatf("write %03h taken at cycle %0d, presented at %0d", addr, taken, at));
  expected = response_expected(expected, resp);
  if (resp != expected)
    error($sformatf("write %03h = %08h: response %0d, expected %0d", addr, data, resp, expected));
endtask

// Sends dense rounds one at a time until IRQ_STATUS shows a ring overflow, and returns the round
// that raised it. The ring sizes are left to the design, so the round that did not fit is named
// from the interrupt. Each round is sent only after the previous one has had two round periods to
// pass the compressor. Egress is held meanwhile so that the discard packets cannot reach the
// checker before the model has been told.
task automatic burst_until_overflow(int p, int max_rounds, bit erasures,
                                    output rk_syn_packet overflowed);
  qubit_bits_t pattern = every_x_plaquette_d15();
  bit [31:0] value;
  bit hold_before = egress_hold;
  egress_hold = 1;
  overflowed  = null;
  for (int k = 0; k < max_rounds && overflowed == null; k++) begin
    rk_syn_packet pkt;
    if (!erasures) plants[p].inject_z[plants[p].round] = pattern;
    pkt = plant_round(p);
    if (erasures) pkt.erasures = qubit_mask(15);
    send_and_wait(pkt);
    wait_cycles(2 * ROUND_CYCLES);
    read_reg(REG_IRQ_STATUS, value);
    if (value[IRQ_RING_OVERFLOW]) overflowed = pkt;
  end
  if (overflowed == null) begin
    error($sformatf("patch %0d: no ring overflow after %0d dense rounds", p, max_rounds));
  end else begin
    $display("FIGURE patch %0d %s ring overflow at round %0d", p, erasures ? "erasure" : "defect",
             overflowed.round);
    model.ring_overflow(p, overflowed);
  end
  egress_hold = hold_before;
endtask

// STATUS SEQUENCES

function automatic int longest_failed_run(int p, int s);
  int run = 0;
  int worst = 0;
  foreach (frame_check.status_log[p][s][k]) begin
    run = (frame_check.status_log[p][s][k] == STATUS_FAILED) ? run + 1 : 0;
    if (run > worst) worst = run;
  end
  return worst;
endfunction

function automatic int first_status(int p, int s, int status, int from = 0);
  for (int k = from; k < frame_check.status_log[p][s].size(); k++)
  if (frame_check.status_log[p][s][k] == status) return k;
  return -1;
endfunction

// RING OVERFLOW

// Patch 0 (d = 15) overflows its X defect ring in the buffer region of window 2, then its erasure
// ring while a closed window waits at the held egress. Patch 1 runs alongside. The model takes each
// overflow at the round that raised the interrupt and checks the discard packets and every window
// after them.
task automatic test_ring_overflow();
  rk_syn_packet defect_overflow;
  rk_syn_packet erasure_overflow;
  bit [31:0] value;
  configure(0, 1, 0, 15);
  configure(1, 1, 0, 15);
  wait_ready();
  write_reg(REG_IRQ_ENABLE, 32'h1 << IRQ_RING_OVERFLOW);
  set_noise(0, 0.001, 0.001);
  set_noise(1, 0.001, 0.001);
  fork
    run_patch(1, 230, 1, ROUND_CYCLES / 2);
    begin

      // Defect ring, burst from window round 45 so that no window closes before the overflow
      run_patch(0, 46, 0);
      burst_until_overflow(0, 14, 0, defect_overflow);
      if (!irq) error("o_irq low with the ring-overflow bit set and enabled");
      read_reg(REG_IRQ_STATUS, value);
      $display("FIGURE IRQ_STATUS %02h after the defect-ring overflow", value);
      expect_reg(REG_IRQ_STATUS, 32'h04, 32'h0F);
      expect_reg(REG_CNT_RING_OVERFLOWS, 1);
      clear_irq();
      wait_cycles(4);
      if (irq) error("o_irq still high after the ring-overflow bit was cleared");

      // Erasure ring, while window 2 of the new stream waits at egress
      run_patch(0, 59, 0, 0, 0);
      egress_hold = 1;
      send_and_wait(plant_round(0));
      wait_cycles(1500);
      burst_until_overflow(0, 6, 1, erasure_overflow);
      wait_cycles(1000);
      egress_hold = 0;
      if (!irq) error("o_irq low with the ring-overflow bit set and enabled");
      expect_reg(REG_IRQ_STATUS, 32'h04, 32'h0F);
      expect_reg(REG_CNT_RING_OVERFLOWS, 2);

      run_patch(0, 70, 1, 0, 0);
    end
  join
  drain();

  // Each lane of patch 0 sent two discards, each followed by good windows only
  for (int s = 0; s < NUM_TYPES; s++) begin
    int first = first_status(0, s, STATUS_DISCARDED);
    int second = first_status(0, s, STATUS_DISCARDED, first + 1);
    if (first < 0 || second < 0 || first_status(0, s, STATUS_DISCARDED, second + 1) >= 0)
      error($sformatf(
            "type %0d: discards at packets %0d and %0d, expected exactly two", s, first, second));
    if (first_status(0, s, STATUS_FAILED) >= 0) error($sformatf("type %0d: a window failed", s));
  end
  read_reg(REG_CNT_RING_OVERFLOWS, value);
  $display("FIGURE ring overflows counted %0d", value);
endtask

// BURST BESIDE QUIET PATCHES

// Four d = 15 patches at p = 0.1%. Half of the stabilizers of patch 0 fire for three rounds in the
// buffer region of window 1, so windows 1 and 2 are heavy. The model takes a failed status of patch
// 0 from the design and folds it. The second failure resynchronises the patch at a time the model
// cannot know, so its lanes are checked loosely from their discard until the first good window,
// which names the reference that the model restarts from.
task automatic test_burst_beside_quiet();
  int base;
  for (int p = 0; p < NUM_PATCHES; p++) configure(p, 1, 0, 15);
  wait_ready();
  write_reg(REG_IRQ_ENABLE, 32'hFF);
  for (int p = 0; p < NUM_PATCHES; p++) set_noise(p, 0.001, 0.001);
  model.failures_allowed[0] = 1;
  model.keep_packets[0] = 1;
  frame_check.resync_watch[0] = 1;
  base = plants[0].round;
  for (int s = 40; s < 43; s++) plants[0].burst[base+1+s] = 1;
  experiment_settings();
  run_four_patches(150);
  drain();

  // Quiet patches
  void'(list_bad_windows(1));
  for (int p = 1; p < NUM_PATCHES; p++) begin
    for (int s = 0; s < NUM_TYPES; s++)
    foreach (frame_check.latency_log[p][s][k])
    if (frame_check.latency_log[p][s][k] > 1440)
      $display(
          "FIGURE patch %0d type %0d header %h latency %0d, TLAST at cycle %0d",
          p,
          s,
          frame_check.header_log[p][s][k],
          frame_check.latency_log[p][s][k],
          frame_check.cycle_log[p][s][k]
      );
    $display("FIGURE patch %0d maximum latency %0d cycles", p, frame_check.max_latency[p]);
    if (frame_check.max_latency[p] > 1440)
      error($sformatf("patch %0d: latency %0d over 1,440 cycles", p, frame_check.max_latency[p]));
    for (int s = 0; s < NUM_TYPES; s++) begin
      bit all_good = first_status(p, s, STATUS_OK) == 0;
      all_good &= first_status(p, s, STATUS_FAILED) < 0;
      all_good &= first_status(p, s, STATUS_DISCARDED) < 0;
      if (!all_good)
        error($sformatf("patch %0d type %0d: statuses %p", p, s, frame_check.status_log[p][s]));
    end
  end

  // Burst patch: the first failure is followed by at most one more window before the discard
  for (int s = 0; s < NUM_TYPES; s++) begin
    int failed = first_status(0, s, STATUS_FAILED);
    int discarded = first_status(0, s, STATUS_DISCARDED);
    $display("FIGURE patch 0 type %0d statuses %p", s, frame_check.status_log[0][s]);
    foreach (frame_check.status_log[0][s][k])
    if (frame_check.status_log[0][s][k] == STATUS_FAILED)
      $display(
          "FIGURE patch 0 type %0d failed header %h latency %0d, TLAST at cycle %0d",
          s,
          frame_check.header_log[0][s][k],
          frame_check.latency_log[0][s][k],
          frame_check.cycle_log[0][s][k]
      );
    if (longest_failed_run(0, s) > 2)
      error($sformatf("type %0d: %0d failed windows in a row", s, longest_failed_run(0, s)));
    if (failed < 0) continue;
    if (longest_failed_run(0, s) == 2 && (discarded < 0 || discarded > failed + 2))
      error($sformatf("type %0d: two failures without a discard after them", s));
    if (discarded >= 0 && discarded > failed + 2)
      error($sformatf("type %0d: discard %0d windows after the first failure", s, discarded - failed
            ));
  end
  if (first_status(0, 0, STATUS_FAILED) < 0 && first_status(0, 1, STATUS_FAILED) < 0)
    error("the burst failed no window");
  if (frame_check.lane_loose[0][0] || frame_check.lane_loose[0][1])
    error("patch 0 sent no good window after its discard");
  expect_reg(REG_IRQ_STATUS, 32'h18, 32'h1F);
  if (!irq) error("o_irq low after the overrun");
endtask

// OVERRUN DURING COMMIT, FOLD AND SECOND FAILURE

// Single-round d = 15 with a budget and deadline of 300 cycles. The heavy rounds apply Z errors on
// every X plaquette, which no lane decodes in 300 cycles, while a round with one or two defects
// decodes well within it. Which window fails is taken from the design, and the model checks what
// the next window then sees.
task automatic test_commit_fold_refail();
  qubit_bits_t pattern = every_x_plaquette_d15();
  longint held_from;
  int fail_round;
  int discard_index;
  int failed_index;
  int phase_start;
  bit sequence_ok;
  bit [31:0] value;
  configure(0, 1, 1, 15);
  wait_ready();
  write_reg(REG_DEADLINE, 300);
  write_reg(REG_BUDGET_X, 300);
  write_reg(REG_BUDGET_Z, 300);
  write_reg(REG_IRQ_ENABLE, 32'h18);
  set_noise(0, 0.0005, 0);
  model.keep_packets[0] = 1;
  frame_check.resync_watch[0] = 1;
  run_patch(0, 10, 0);

  // Egress held across three closes with toggles to commit, for much longer than the budget
  plants[0].inject_z[plants[0].round] = 256'(1) << qubit(7, 7);
  plants[0].inject_x[plants[0].round+1] = 256'(1) << qubit(3, 9);
  plants[0].inject_z[plants[0].round+2] = 256'(1) << qubit(0, 4);
  egress_hold = 1;
  held_from = cycle;
  run_patch(0, 3, 0, 0, 0);
  wait_cycles(2000);
  egress_hold = 0;
  $display("FIGURE egress held %0d cycles over three commits", cycle - held_from);
  run_patch(0, 3, 0, 0, 0);
  wait_quiet(600);
  expect_reg(REG_CNT_OVERRUNS, 0);
  expect_reg(REG_CNT_FAILED_WINDOWS, 0);
  expect_reg(REG_IRQ_STATUS, 0, 32'h18);
  if (irq) error("o_irq high after commits with held egress");

  // Fold: the heavy pattern is undone in the next round, so only the single error on (7,7) is left
  // in the net syndrome of the two rounds
  model.failures_allowed[0] = 1;
  fail_round = plants[0].round;
  plants[0].inject_z[fail_round] = pattern ^ (256'(1) << qubit(7, 7));
  plants[0].inject_z[fail_round+1] = pattern;
  run_patch(0, 4, 0, 0, 0);
  wait_quiet(600);
  begin
    int statuses[$] = frame_check.status_log[0][0];
    int n = statuses.size();
    if (n < 4 || statuses[n-4] != STATUS_FAILED || statuses[n-3] != STATUS_OK)
      error($sformatf("type 0: statuses %p, expected a failure then a good window", statuses));
  end
  expect_reg(REG_CNT_OVERRUNS, 1);
  expect_reg(REG_CNT_FAILED_WINDOWS, 1);
  expect_reg(REG_IRQ_STATUS, 32'h18, 32'h1F);
  if (!irq) error("o_irq low after the overrun");
  clear_irq(32'h18);
  wait_cycles(4);
  if (irq) error("o_irq high after the overrun bits were cleared");

  // Second failure: the pattern stays, so the fold hands the next round the same load
  phase_start = frame_check.status_log[0][0].size();
  fail_round = plants[0].round;
  plants[0].inject_z[fail_round] = pattern;
  run_patch(0, 12, 0, 0, 0);
  wait_quiet(600);
  run_patch(0, 6, 1, 0, 0);
  drain();

  // Two failed windows of type 0, then the windows that had already closed, then a discard
  failed_index  = first_status(0, 0, STATUS_FAILED, phase_start);
  discard_index = first_status(0, 0, STATUS_DISCARDED, phase_start);
  $display("FIGURE type 0 statuses from the second burst %p",
           frame_check.status_log[0][0][phase_start:$]);
  sequence_ok = failed_index >= 0 && discard_index >= failed_index + 2;
  if (sequence_ok) sequence_ok = frame_check.status_log[0][0][failed_index+1] == STATUS_FAILED;
  if (sequence_ok) sequence_ok = first_status(0, 0, STATUS_FAILED, failed_index + 2) < 0;
  if (!sequence_ok)
    error($sformatf(
          "type 0: statuses %p, expected two failures then a discard", frame_check.status_log[0][0]
          ));
  else begin
    bit [15:0] second_first = frame_check.header_log[0][0][failed_index+1][15:0];
    bit [15:0] discard_first = frame_check.header_log[0][0][discard_index][15:0];
    bit [15:0] reference = 16'(frame_check.anchor_round[0]);
    longint second_seen = frame_check.cycle_log[0][0][failed_index+1];
    $display("FIGURE second failure at round %0d, discard from %0d, reference %0d", second_first,
             discard_first, reference);
    if (second_first != fail_round + 1)
      error($sformatf("second failure at round %0d, expected %0d", second_first, fail_round + 1));

    // Every round before the reference is in a closed window in single-round mode. Windows
    // closed before the failure was known still commit.
    if (discard_first != reference)
      error($sformatf("discard from round %0d, reference %0d", discard_first, reference));
    if (16'(reference - second_first) == 0 || 16'(reference - second_first) > 3)
      error($sformatf("reference %0d is not just after the failure at %0d", reference, second_first
            ));

    // The round before the reference must have reached the block before the failure was reported
    foreach (model.accepted[0][k])
    if (model.accepted[0][k].round == reference - 16'd1 &&
        model.accepted[0][k].accept_cycle > second_seen)
      error($sformatf(
            "round %0d arrived after the failure but was not the reference", reference - 16'd1));
  end
  if (frame_check.lane_loose[0][0] || frame_check.lane_loose[0][1])
    error("patch 0 sent no good window after its discard");
  if (first_status(0, 1, STATUS_FAILED) >= 0)
    error($sformatf("type 1: statuses %p", frame_check.status_log[0][1]));
  expect_reg(REG_IRQ_STATUS, 32'h18, 32'h1F);
  read_reg(REG_CNT_OVERRUNS, value);
  $display("FIGURE overruns %0d", value);
endtask

// LATENCY HISTOGRAM

// Single-round d = 3 windows are held at egress so that their latency lands in the middle of every
// bin, then past 1,920 cycles. Around them the patch sees a short packet, outside bits, a gap and
// data errors, so that every counter moves. Counters are checked, cleared and checked again.
task automatic test_latency_histogram();
  int targets[$];
  rk_syn_packet pkt;
  rk_syn_packet twin;
  bit [31:0] value;
  configure(0, 1, 1, 3);
  wait_ready();
  set_noise(0, 0.02, 0);
  targets.push_back(0);
  for (int bin = 1; bin < HIST_BINS; bin++) targets.push_back(bin * 128 + 64);
  targets.push_back(2100);
  targets.push_back(3000);
  run_patch(0, 3, 0);
  foreach (targets[k]) begin
    pkt = plant_round(0);
    if (targets[k] != 0) egress_hold = 1;
    send_and_wait(pkt);
    while (cycle < pkt.accept_cycle + targets[k]) @(negedge clk);
    egress_hold = 0;
    while (model.total_pending_jobs() != 0) @(negedge clk);
    wait_cycles(40);
  end

  // Counter events
  pkt = plant_round(0);
  twin = copy_packet(pkt);
  twin.beats = 6;
  send_and_wait(twin);
  pkt.outcomes[0][127] = 1;
  pkt.erasures[qubit(5, 5)] = 1;
  send_and_wait(pkt);
  wait_cycles(ROUND_CYCLES);
  repeat (2) void'(plants[0].next_round());
  run_patch(0, 6, 0, 0, 0);
  drain();
  check_counters();
  for (int bin = 0; bin < HIST_BINS; bin++) begin
    read_reg(REG_HIST_BASE + 12'(4 * bin), value);
    if (value == 0) error($sformatf("histogram bin %0d is empty", bin));
  end

  // Clear, then more traffic to a final round
  write_reg(REG_STATS_CLEAR, 1);
  for (int k = 0; k <= REG_CNT_OUTSIDE_BITS - REG_CNT_DEFECTS_X; k += 4) begin
    bit [11:0] address = REG_CNT_DEFECTS_X + 12'(k);
    if (address inside {REG_CNT_TOTAL_CYCLES, REG_CNT_ENGINE_CYCLES_X, REG_CNT_ENGINE_CYCLES_Z})
      continue;
    expect_reg(address, 0);
  end
  for (int bin = 0; bin < HIST_BINS; bin++) expect_reg(REG_HIST_BASE + 12'(4 * bin), 0);
  run_patch(0, 10, 1, 0, 0);
  drain();
endtask

// LATENCY OVER THE STAMP

localparam longint STAMP_HOLD = 65_600;

// One windowed d = 3 window with a toggle in each lane is held at egress from before its close until
// 65,600 cycles after it, so both update packets take a latency over 65,535 cycles. No later round
// closes a window. The late-window counter and every bin must follow the latencies seen at the ports.
task automatic test_latency_over_stamp();
  rk_syn_packet closing;
  longint close;
  int expected_late = 0;
  int expected_bins[HIST_BINS];
  bit [31:0] value;
  configure(0, 1, 0, 3);
  wait_ready();
  plants[0].inject_x[stream_round(0, 1)] = 256'(1) << qubit(1, 1);
  plants[0].inject_z[stream_round(0, 1)] = 256'(1) << qubit(1, 2);

  // Reference and window rounds 0 to 4, then the close of window 0 with egress held
  run_patch(0, 6, 0);
  closing = plant_round(0);
  egress_hold = 1;
  send_and_wait(closing);
  close = closing.accept_cycle;
  while (cycle < close + STAMP_HOLD) @(negedge clk);
  egress_hold = 0;
  drain();

  // Expected from the port latencies
  foreach (expected_bins[bin]) expected_bins[bin] = 0;
  for (int s = 0; s < NUM_TYPES; s++) begin
    if (frame_check.cycle_log[0][s].size() != 1) begin
      error($sformatf(
            "latency_over_stamp: lane %0d sent %0d update packets, expected 1",
            s,
            frame_check.cycle_log[0][s].size()
            ));
      continue;
    end
    if (frame_check.status_log[0][s][0] == STATUS_DISCARDED) begin
      error($sformatf("latency_over_stamp: lane %0d discarded the window", s));
      continue;
    end
    begin
      longint latency = frame_check.cycle_log[0][s][0] - close;
      int bin = (latency >= 128 * (HIST_BINS - 1)) ? HIST_BINS - 1 : int'(latency / 128);
      $display("FIGURE latency_over_stamp: lane %0d latency %0d cycles", s, latency);
      if (latency <= 65_535)
        error($sformatf("latency_over_stamp: case not built, lane %0d latency %0d", s, latency));
      if (latency > frame_check.deadline) expected_late++;
      expected_bins[bin]++;
    end
  end

  // Host statistics
  read_reg(REG_CNT_LATE_WINDOWS, value);
  $display("FIGURE latency_over_stamp: late windows %0d, expected %0d", value, expected_late);
  if (value != expected_late)
    error($sformatf("latency_over_stamp: late windows %0d, expected %0d", value, expected_late));
  for (int bin = 0; bin < HIST_BINS; bin++) begin
    read_reg(REG_HIST_BASE + 12'(4 * bin), value);
    if (value != 0 || expected_bins[bin] != 0)
      $display(
          "FIGURE latency_over_stamp: bin %0d holds %0d, expected %0d",
          bin,
          value,
          expected_bins[bin]
      );
    if (value != expected_bins[bin])
      error($sformatf(
            "latency_over_stamp: histogram bin %0d holds %0d, expected %0d",
            bin,
            value,
            expected_bins[bin]
            ));
  end
  read_reg(REG_IRQ_STATUS, value);
  if (value[IRQ_LATE_WINDOW] != (expected_late != 0))
    error($sformatf(
          "latency_over_stamp: IRQ_STATUS %08h, late-window bit expected %0d",
          value,
          expected_late != 0
          ));
endtask

// INTERRUPT CAUSES

// Checks one cause with IRQ_ENABLE clear (o_irq stays low, the status bit is set), then enabled,
// masked again and cleared. Bits in ignore may be set alongside.
task automatic check_cause(string name, bit [31:0] expected, bit [31:0] ignore = 0);
  bit [31:0] value;
  read_reg(REG_IRQ_STATUS, value);
  if ((value & ~ignore & 32'hFF) != expected)
    error($sformatf("%s: IRQ_STATUS %02h, expected %02h", name, value, expected));
  if (irq_high_cycles != 0)
    error($sformatf("%s: o_irq high for %0d cycles with IRQ_ENABLE clear", name, irq_high_cycles));
  write_reg(REG_IRQ_ENABLE, expected);
  wait_cycles(2);
  if (!irq) error($sformatf("%s: o_irq low with the cause enabled", name));
  write_reg(REG_IRQ_ENABLE, 0);
  wait_cycles(2);
  if (irq) error($sformatf("%s: o_irq high after the cause was masked", name));
  expect_reg(REG_IRQ_STATUS, expected, expected);
  clear_irq(expected | ignore);
  expect_reg(REG_IRQ_STATUS, 0, 32'hFF);
  write_reg(REG_IRQ_ENABLE, 32'hFF);
  wait_cycles(2);
  if (irq) error($sformatf("%s: o_irq high after the status was cleared", name));
  write_reg(REG_IRQ_ENABLE, 0);
  irq_high_cycles = 0;
endtask

// A late window whose TLAST is taken in one granted cycle, against a W1C of the late bit placed
// at offsets around it. A clear that meets the event must leave the bit set. The internal delays
// are not visible, so an event counts as lost only when the bit ends clear and o_irq (enabled for
// that bit) never rose.
task automatic clear_meets_late(int offset, output bit ended_set);
  longint grant;
  longint taken;
  bit [31:0] value;
  while (!model.has_job(
      0, 0
  ) || !model.has_job(
      0, 1
  )) begin
    send_and_wait(plant_round(0));
    wait_cycles(8);
  end
  wait_cycles(1200);
  sample_point();
  if (!frm_tvalid || !frm_tlast) begin
    error("no header-only packet waiting at egress");
    ended_set = 1;
    return;
  end
  @(negedge clk);
  grant = cycle + 8;
  egress_grant_cycle = grant;
  irq_high_cycles = 0;
  axil_write_at(REG_IRQ_STATUS, 32'h1 << IRQ_LATE_WINDOW, grant + offset, taken);
  wait_cycles(20);
  read_reg(REG_IRQ_STATUS, value);
  ended_set = value[IRQ_LATE_WINDOW];
  if (!ended_set && irq_high_cycles == 0)
    error($sformatf("W1C at offset %0d from the late TLAST lost the event", offset));
  egress_hold = 0;
  while (model.total_pending_jobs() != 0) @(negedge clk);
  wait_cycles(40);
  egress_hold = 1;
  clear_irq();
endtask

task automatic test_irq_causes();
  qubit_bits_t pattern = every_x_plaquette_d15();
  rk_syn_packet pkt;
  rk_syn_packet overflowed;
  bit [31:0] value;
  configure(0, 1, 0, 3);
  configure(1, 1, 0, 15);
  configure(2, 1, 1, 15);
  wait_ready();
  plants[0].set_distance(3);
  run_patch(0, 7, 0);
  wait_quiet(600);
  expect_reg(REG_IRQ_STATUS, 0, 32'hFF);
  irq_high_cycles = 0;

  // Dropped packet
  pkt = copy_packet(plant_round(0));
  plants[0].round--;
  pkt.beats = 3;
  send_and_wait(pkt);
  wait_cycles(200);
  check_cause("dropped packet", 32'h01);

  // Lost rounds, which also discards
  void'(plants[0].next_round());
  run_patch(0, 4, 0, 0, 0);
  wait_quiet(600);
  check_cause("lost rounds", 32'h02, 32'h10);

  // Ring overflow on the erasure ring of patch 1, inside its first window
  run_patch(1, 3, 0);
  burst_until_overflow(1, 4, 1, overflowed);
  wait_cycles(200);
  check_cause("ring overflow", 32'h04, 32'h10);
  run_patch(1, 32, 1, 0, 0);
  wait_quiet(2000);
  expect_reg(REG_IRQ_STATUS, 0, 32'hFF);

  // Overrun and failed window on the single-round patch, folded into a good window
  write_reg(REG_DEADLINE, 300);
  write_reg(REG_BUDGET_X, 300);
  write_reg(REG_BUDGET_Z, 300);
  model.failures_allowed[2] = 1;
  plants[2].set_distance(15);
  plants[2].inject_z[plants[2].round+1] = pattern;
  plants[2].inject_z[plants[2].round+2] = pattern;
  run_patch(2, 4, 0);
  wait_quiet(600);
  check_cause("overrun", 32'h18, 32'h20);
  write_reg(REG_DEADLINE, 1440);
  write_reg(REG_BUDGET_X, 340);
  write_reg(REG_BUDGET_Z, 340);
  clear_irq();
  irq_high_cycles = 0;

  // Late window, then W1C writes that meet late events
  write_reg(REG_DEADLINE, 20);
  run_patch(0, 3, 0, 0, 0);
  wait_quiet(600);
  check_cause("late window", 32'h20);
  begin
    bit ended_set;
    string kept = "";
    write_reg(REG_IRQ_ENABLE, 32'h1 << IRQ_LATE_WINDOW);
    egress_hold = 1;
    for (int offset = -4; offset <= 4; offset++) begin
      clear_meets_late(offset, ended_set);
      kept = {kept, $sformatf(" %0d:%0d", offset, ended_set)};
    end
    egress_hold = 0;
    $display("FIGURE late bit after a W1C at offsets from the TLAST (offset:set)%s", kept);
    write_reg(REG_IRQ_ENABLE, 0);
  end
  write_reg(REG_DEADLINE, 1440);
  wait_quiet(600);
  clear_irq();
  irq_high_cycles = 0;

  // Weight error
  begin
    int resp;
    axil_write(REG_WEIGHT_CMD, weight_word(0, 0, 0, qubit(1, 1), 0), resp);
  end
  check_cause("weight error", 32'h40);
  expect_reg(REG_STATUS, 32'h100, 32'h100);
  write_reg(REG_STATUS, 32'h100);

  // Logical response ready
  logical_request(0, 0, 1, plants[0].round - 7);
  check_cause("logical response", 32'h80);

  run_patch(0, 3, 1, 0, 0);
  run_patch(2, 2, 1, 0, 0);
  drain();
endtask

// CUT CHAIN THROUGH A RESYNCHRONISATION

localparam int DENSE_DISTANCE = 15;
localparam real DENSE_FLIPS = 0.06;
localparam int RESYNC_MARGIN = 64;  // cycles from a packet's TLAST to its resynchronisation, with room

// One window of patch p at d = 15 from random data errors and 6% measurement flips in every round,
// sent back to back and closed by a final round, which is returned. It holds both growth engines
// for thousands of cycles. Its status is taken from the design, because an internal list of the
// lane may overflow.
task automatic dense_window(int p, output rk_syn_packet closing);
  qubit_bits_t exists = qubit_mask(DENSE_DISTANCE);
  plants[p].set_distance(DENSE_DISTANCE);
  for (int q = 0; q < 256; q++) begin
    plants[p].error_x[q] = exists[q] && test_rng.below(2);
    plants[p].error_z[q] = exists[q] && test_rng.below(2);
  end
  set_noise(p, 0, DENSE_FLIPS);
  for (int t = -1; t < 2 * DENSE_DISTANCE - 1; t++) offer(plant_round(p));
  set_noise(p, 0, 0);
  closing = plant_round(p, 1);
  offer(closing);
endtask

// Patch 0 at d (no predecoder) beside patch 1 with the dense window, reset weights and limits
// raised so that the dense window is not cut short by its budget.
task automatic resync_cut_setup(int d);
  configure(0, 1, 0, d);
  configure(1, 1, 0, DENSE_DISTANCE);
  wait_ready();
  write_reg(REG_BUDGET_X, 65535);
  write_reg(REG_BUDGET_Z, 65535);
  write_reg(REG_DEADLINE, 65535);
  model.failures_allowed[1] = 1;
  back_to_back = 1;
  fork
    watch_engine_windows();
  join_none
endtask

// Waits until the X defect counter holds every event the model has taken, so that the last round
// has left the compressor, and then for the counters and interrupt bits behind it.
task automatic wait_x_defects_counted(string name);
  bit [31:0] value;
  repeat (500) begin
    read_reg(REG_CNT_DEFECTS_X, value);
    if (value == model.cnt_defects[0]) begin
      wait_cycles(RESYNC_MARGIN);
      return;
    end
    wait_cycles(4);
  end
  error($sformatf("%s: the X defect counter stays at %0d, the model has %0d", name, value,
                  model.cnt_defects[0]));
endtask

// The case needs the dense window in the lane's engine until after the resynchronisation that the
// packet last caused, so that the closed windows of patch 0 start after it.
task automatic check_dense_held(string name, int s, rk_syn_packet closing, rk_syn_packet last);
  int w = engine_window_closed_at(s, closing.accept_cycle);
  if (w < 0) begin
    error($sformatf("%s: case not built, the dense window never reached engine %0d", name, s));
    return;
  end
  $display("FIGURE %s: dense window in engine %0d from %0d to %0d, count %0d, resynchronising packet at %0d",
           name, s, engine_windows[s][w].start, engine_windows[s][w].finish,
           engine_windows[s][w].count, last.accept_cycle);
  if (engine_windows[s][w].finish < last.accept_cycle + RESYNC_MARGIN)
    error($sformatf("%s: case not built, engine %0d finished the dense window at %0d, before %0d",
                    name, s, engine_windows[s][w].finish, last.accept_cycle + RESYNC_MARGIN));
endtask

// Patch 0 at d = 3, right behind the dense window: reference 10 with all outcomes 0 and rounds 11
// to 19 with a measurement error of X (1,1) in round 13, window round 2. Window 0 pairs its two
// events across the cut, and window 1 must take that cut and commit nothing. Both have closed and
// wait behind the dense window when round 23 skips three rounds. A logical X request for round 16
// is answered by window 1 of the X lane.
task automatic test_resync_cut_gap();
  rk_syn_packet closing;
  rk_syn_packet gap;
  bit [31:0] resp;
  resync_cut_setup(3);
  plants[0].set_distance(3);
  plants[0].round = 10;
  plants[0].inject_meas[0][13] = 128'(1) << stab(1, 1);
  dense_window(1, closing);
  repeat (10) offer(plant_round(0));
  plants[0].round = 23;
  gap = plant_round(0);
  offer(gap);
  offer(plant_round(0, 1));

  write_reg(REG_LOGICAL_REQ, logical_word(0, 1, 0, 16));
  poll_logical(resp, 400_000);
  void'(check_logical_resp(resp, "patch 0 basis X round 16"));
  drain();
  check_dense_held("resync_cut_gap", 0, closing, gap);
  expect_reg(REG_IRQ_STATUS, 32'h2, 32'h3);
endtask

// As above, but window 0 (rounds 11 to 16) commits before the dense window is sent, and round 17
// ends the stream behind it with flush window 1 over rounds 14 to 17. A new stream (reference 40,
// round 41) then skips rounds 42 and 43 while window 1 still waits, which must take the cut of
// window 0 although its own stream had ended.
task automatic test_resync_cut_new_stream();
  rk_syn_packet closing;
  rk_syn_packet gap;
  resync_cut_setup(3);
  plants[0].set_distance(3);
  plants[0].round = 10;
  plants[0].inject_meas[0][13] = 128'(1) << stab(1, 1);
  repeat (7) offer(plant_round(0));
  drain();
  dense_window(1, closing);
  offer(plant_round(0, 1));
  plants[0].round = 40;
  repeat (2) offer(plant_round(0));
  plants[0].round = 44;
  gap = plant_round(0);
  offer(gap);
  offer(plant_round(0, 1));
  drain();
  check_dense_held("resync_cut_new_stream", 0, closing, gap);
  expect_reg(REG_IRQ_STATUS, 32'h2, 32'h3);
endtask

// Patch 0 at d = 15 behind the dense window. A measurement error of Z (6,15) in window round 14
// pairs across the cut of window 0, and window 1 must take that cut. After window 1 has closed,
// rounds that change every X plaquette follow one at a time until the X defect ring of the patch
// overflows, while both windows still wait in the Z lane. The round that did not fit is the
// reference of a new stream, which ends ten rounds later.
task automatic test_resync_cut_overflow();
  qubit_bits_t pattern = every_x_plaquette_d15();
  rk_syn_packet closing;
  rk_syn_packet overflowed = null;
  bit [31:0] value;
  resync_cut_setup(DENSE_DISTANCE);
  write_reg(REG_IRQ_ENABLE, 32'h1 << IRQ_RING_OVERFLOW);
  plants[0].set_distance(DENSE_DISTANCE);
  plants[0].inject_meas[1][stream_round(0, DENSE_DISTANCE - 1)] = 128'(1) << stab(6, 15);
  dense_window(1, closing);
  repeat (3 * DENSE_DISTANCE + 1) offer(plant_round(0));

  // Dense X rounds until the ring overflows, each one through the compressor before the next
  for (int k = 0; k < 8 && overflowed == null; k++) begin
    rk_syn_packet pkt;
    plants[0].inject_z[plants[0].round] = pattern;
    pkt = plant_round(0);
    send_and_wait(pkt);
    wait_x_defects_counted("resync_cut_overflow");
    read_reg(REG_IRQ_STATUS, value);
    if (value[IRQ_RING_OVERFLOW]) overflowed = pkt;
  end
  if (overflowed == null) begin
    error("resync_cut_overflow: no ring overflow after 8 dense X rounds");
    return;
  end
  $display("FIGURE resync_cut_overflow: X defect ring overflow at round %0d", overflowed.round);
  model.ring_overflow(0, overflowed);

  for (int t = 0; t < 10; t++) offer(plant_round(0, t == 9));
  drain();
  check_dense_held("resync_cut_overflow", 1, closing, overflowed);
  expect_reg(REG_CNT_RING_OVERFLOWS, 1);
endtask

// DISPATCH

`RK_TEST("ring_overflow_d15", test_ring_overflow())
`RK_TEST("burst_beside_quiet_d15", test_burst_beside_quiet())
`RK_TEST("commit_fold_refail_d15", test_commit_fold_refail())
`RK_TEST("latency_histogram_d3", test_latency_histogram())
`RK_TEST("latency_over_stamp_d3", test_latency_over_stamp())
`RK_TEST("irq_causes", test_irq_causes())
`RK_TEST("resync_cut_gap_d3", test_resync_cut_gap())
`RK_TEST("resync_cut_new_stream_d3", test_resync_cut_new_stream())
`RK_TEST("resync_cut_overflow_d15", test_resync_cut_overflow())
