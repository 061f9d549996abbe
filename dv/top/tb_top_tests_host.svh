// HOST HELPERS

localparam int FRAME_WORDS = 8;
localparam bit [31:0] FRAME_ADDR_MASK = 32'h3F;

function automatic bit [31:0] frame_addr_word(int p, int frame_select, int word);
  bit [31:0] value = '0;
  value[1:0] = p[1:0];
  value[2]   = frame_select[0];
  value[5:3] = word[2:0];
  return value;
endfunction

function automatic bit [31:0] logical_word(int p, int basis, bit raw, bit [15:0] round);
  bit [31:0] value = '0;
  value[LREQ_PATCH_LSB+:2] = p[1:0];
  value[LREQ_BASIS_BIT] = basis[0];
  value[LREQ_RAW_BIT] = raw;
  value[LREQ_ROUND_LSB+:16] = round;
  return value;
endfunction


// Reads both frames of every patch through FRAME_ADDR and FRAME_DATA.
task automatic check_frames(string when);
  bit [31:0] data;
  int wrong = 0;
  if (selfcheck) return;
  for (int p = 0; p < NUM_PATCHES; p++)
    for (int f = 0; f < NUM_TYPES; f++)
      for (int w = 0; w < FRAME_WORDS; w++) begin
        bit [31:0] expected = model.frame_word(p, f, w);
        write_reg(REG_FRAME_ADDR, frame_addr_word(p, f, w));
        read_reg(REG_FRAME_DATA, data);
        if (data == expected) continue;
        wrong++;
        if (wrong <= 4)
          error($sformatf(
                "%s: patch %0d frame %0d word %0d reads %08h, expected %08h",
                when,
                p,
                f,
                w,
                data,
                expected
                ));
      end
  if (wrong > 4) error($sformatf("%s: %0d frame words differ in all", when, wrong));
endtask

// Polls until valid and compares with the model.
task automatic expect_logical(int p, int basis, bit [15:0] round);
  bit [31:0] resp;
  poll_logical(resp, 40000);
  void'(check_logical_resp(resp, $sformatf("patch %0d basis %0d round %0d", p, basis, round)));
endtask

// RESET WITH FIRST-CYCLE ACCESSES

// Starts a syndrome packet, a host write and a host read in the first cycle after reset. The drives
// go out one unit after the falling edge, once the ingress and frame drivers have seen reset for
// that cycle, so the packet is taken over by the ingress driver from its second beat.
task automatic reset_with_accesses(input int cycles, input rk_syn_packet packet,
                                   input bit [11:0] write_addr, input bit [31:0] write_data,
                                   input bit [11:0] read_addr, output int write_resp,
                                   output bit [31:0] read_data, output int read_resp);
  bit aw_done = 0;
  bit w_done = 0;
  bit ar_done = 0;
  bit b_done = 0;
  bit r_done = 0;
  int expected = -1;
  int waited = 0;

  @(negedge clk);
  rst_n = 0;
  repeat (cycles) @(negedge clk);
  model.reset();
  shadow.reset();
  frame_check.reset_latencies();

  #1;
  rst_n = 1;
  stats_clear_cycle = cycle;
  packet.id = packet_count++;
  in_flight = packet;
  in_flight_beat = 0;
  syn_tvalid = 1;
  syn_tdata = packet.beat_data(0);
  syn_tlast = 0;
  syn_tuser = packet.user();
  axil_awvalid = 1;
  axil_awaddr = write_addr;
  axil_wvalid = 1;
  axil_wdata = write_data;
  axil_wstrb = 4'hF;
  axil_arvalid = 1;
  axil_araddr = read_addr;

  #3;
  if (!syn_tready) error("o_syn_tready low in the first cycle after reset");
  if (!axil_awready || !axil_wready)
    error("AW or W channel not ready in the first cycle after reset");
  if (!axil_arready) error("AR channel not ready in the first cycle after reset");

  // Both transfers run to their responses
  forever begin
    if (axil_awvalid && axil_awready) aw_done = 1;
    if (axil_wvalid && axil_wready) w_done = 1;
    if (axil_arvalid && axil_arready) ar_done = 1;
    if (aw_done && w_done && expected < 0)
      expected = host_write_effect(write_addr, write_data, 4'hF);
    if (axil_bvalid && axil_bready) begin
      b_done = 1;
      write_resp = axil_bresp;
    end
    if (axil_rvalid && axil_rready) begin
      r_done = 1;
      read_data = axil_rdata;
      read_resp = axil_rresp;
    end
    if ((b_done && r_done) || waited++ > 200) break;
    @(negedge clk);
    if (aw_done) axil_awvalid = 0;
    if (w_done) axil_wvalid = 0;
    if (ar_done) axil_arvalid = 0;
    axil_bready = aw_done && w_done && !b_done;
    axil_rready = ar_done && !r_done;
    sample_point();
  end
  @(negedge clk);
  axil_awvalid = 0;
  axil_wvalid  = 0;
  axil_arvalid = 0;
  axil_bready  = 0;
  axil_rready  = 0;
  if (!b_done || !r_done) error("first-cycle host accesses got no response");
  else if (write_resp != expected)
    error($sformatf(
          "first-cycle write %03h = %08h: response %0d, expected %0d",
          write_addr,
          write_data,
          write_resp,
          expected
          ));
endtask

// Registers that reset and the writes of the first cycle leave alone. Counters must have restarted.
task automatic check_reset_registers(bit [3:0] cfg_written, bit logical_busy);
  bit [31:0] value;
  expect_reg(REG_ID, ID_VALUE);
  expect_reg(REG_IRQ_ENABLE, 0);
  expect_reg(REG_BUDGET_X, 200, 32'hFFFF);
  expect_reg(REG_BUDGET_Z, 200, 32'hFFFF);
  expect_reg(REG_DEADLINE, 1440, 32'hFFFF);
  for (int p = 0; p < NUM_PATCHES; p++) begin
    if (cfg_written[p]) continue;
    expect_reg(REG_PATCH_CFG + 12'(4 * p), cfg_word(0, 0, 3), 32'hFFF);
    expect_reg(REG_PATCH_ACTIVE + 12'(4 * p), cfg_word(0, 0, 3), 32'hFFF);
  end
  expect_reg(REG_STATUS, 0, 32'h100);
  expect_reg(REG_IRQ_STATUS, 0, 32'hFE);
  expect_reg(REG_LOGICAL_RESP, {27'b0, logical_busy, 4'b0}, 32'h1F);
  expect_reg(REG_FRAME_ADDR, 0);
  expect_reg(REG_CNT_LOST_ROUNDS, 0);
  expect_reg(REG_CNT_COMMITTED_WINDOWS, 0);
  expect_reg(REG_CNT_FAILED_WINDOWS, 0);
  expect_reg(REG_CNT_LATE_WINDOWS, 0);
  read_reg(REG_CNT_TOTAL_CYCLES, value);
  if (value > cycle - stats_clear_cycle + 16)
    error($sformatf("total cycles %0d only %0d cycles after reset", value, cycle - stats_clear_cycle
          ));
  check_frames("after reset");
endtask

task automatic wait_accepted(rk_syn_packet packet);
  repeat (400) begin
    if (packet.accept_cycle != 0) return;
    @(negedge clk);
  end
  error($sformatf("first-cycle packet of patch %0d was never taken", packet.patch));
endtask

// Non-reset values in the registers that reset must restore.
task automatic scramble_registers();
  write_reg(REG_IRQ_ENABLE, 32'hFF);
  write_reg(REG_BUDGET_X, 700);
  write_reg(REG_BUDGET_Z, 900);
  write_reg(REG_DEADLINE, 3000);
  write_reg(REG_FRAME_ADDR, frame_addr_word(3, 1, 6));
  write_reg(REG_WEIGHT_CMD, weight_word(0, 0, 0, qubit(1, 1), 0));
endtask

// From idle: a stream leaves frame bits, weights fill a pending buffer and registers hold other
// values. The first reset starts with a logical request, the second with a write and a read of the
// same PATCH_CFG, whose read may return the old or the new value.
task automatic test_reset_first_cycle_idle();
  rk_syn_packet packet;
  int write_resp;
  int read_resp;
  int resp;
  bit [31:0] read_data;
  bit [15:0] round;
  bit raw = test_rng.below(2);

  configure(0, 1, 0, 3);
  configure(2, 1, 1, 9, 1, 2);
  wait_ready();
  set_noise(0, 0.01, 0.005);
  run_patch(0, 24);
  drain();
  check_frames("after the first stream");
  scramble_registers();
  write_random_weights(1, 7, 16);

  // Logical request first
  packet = plants[1].next_round();
  round  = plants[0].round + 16'd5;
  reset_with_accesses(6, packet, REG_LOGICAL_REQ, logical_word(0, 0, raw, round), REG_STATUS,
                      write_resp, read_data, read_resp);
  if (read_resp != RESP_OKAY || (read_data & 32'h101) != 0)
    error($sformatf(
          "first-cycle STATUS read %08h resp %0d, expected ready and weight error low",
          read_data,
          read_resp
          ));
  wait_accepted(packet);
  check_reset_registers(4'b0000, 1);
  expect_reg(REG_IRQ_STATUS, 32'h1, 32'h1);
  axil_write(REG_LOGICAL_REQ, logical_word(1, 1, 0, 16'd9), resp);
  write_random_weights(1, 7, 16);
  axil_write(REG_WEIGHT_CMD, weight_word(1, 1, 0, qubit(2, 2), 4), resp);
  write_reg(REG_STATUS, 32'h100);

  // Configuration first
  packet = plants[2].next_round();
  reset_with_accesses(4, packet, REG_PATCH_CFG, cfg_word(1, 0, 3), REG_PATCH_CFG, write_resp,
                      read_data, read_resp);
  if (read_resp != RESP_OKAY || !((read_data & 32'hFFF) inside {cfg_word(
          0, 0, 3
      ), cfg_word(
          1, 0, 3
      )}))
    error($sformatf("first-cycle PATCH_CFG read %08h resp %0d", read_data, read_resp));
  wait_accepted(packet);
  check_reset_registers(4'b0001, 0);
  expect_reg(REG_PATCH_ACTIVE, cfg_word(1, 0, 3), 32'hFFF);
  write_reg(REG_LOGICAL_REQ, logical_word(0, 0, raw, round));
  wait_ready();

  // The next stream answers the request
  run_patch(0, 20);
  expect_logical(0, 0, round);
  drain();
  check_frames("after the stream that followed reset");
endtask

// In mid-traffic, with a logical request outstanding and windows on their way out. Patch 0 comes
// back with a round that the old stream would have dropped as late and patch 1 with one that would
// have been a gap, so both are accepted only as the reference of a closed stream.
task automatic test_reset_first_cycle_traffic();
  rk_syn_packet packet;
  int write_resp;
  int read_resp;
  bit [31:0] read_data;
  bit [15:0] round;
  bit raw;

  configure(0, 1, 0, 5);
  configure(1, 1, 0, 7);
  wait_ready();
  egress_stall_percent = 20;
  set_noise(0, 0.003, 0.002);
  set_noise(1, 0.003, 0.002);
  fork
    run_patch(0, 110, 1, 0);
    run_patch(1, 110, 1, ROUND_CYCLES / 3);
    begin
      // Logical request first, with an old one outstanding
      wait_cycles(24 * ROUND_CYCLES + test_rng.below(ROUND_CYCLES));
      write_reg(REG_LOGICAL_REQ, logical_word(0, 0, 0, plants[0].round + 16'd300));
      scramble_registers();
      wait_cycles(test_rng.below(ROUND_CYCLES));
      packet = plants[3].next_round();
      raw = test_rng.below(2);
      round = plants[0].round + 16'd12;
      reset_with_accesses(6, packet, REG_LOGICAL_REQ, logical_word(0, 1, raw, round),
                          REG_PATCH_ACTIVE, write_resp, read_data, read_resp);
      plants[0].round -= 16'd8;
      plants[1].round += 16'd5;
      if (read_resp != RESP_OKAY || (read_data & 32'hFFF) != cfg_word(0, 0, 3))
        error($sformatf("first-cycle PATCH_ACTIVE read %08h resp %0d", read_data, read_resp));
      wait_accepted(packet);
      check_reset_registers(4'b0000, 1);
      expect_reg(REG_IRQ_STATUS, 32'h1, 32'h1);
      configure(0, 1, 0, 5);
      configure(1, 1, 0, 7);
      expect_logical(0, 1, round);

      // Configuration first, with a request outstanding again
      wait_cycles(6 * ROUND_CYCLES + test_rng.below(ROUND_CYCLES));
      write_reg(REG_LOGICAL_REQ, logical_word(1, 0, 0, plants[1].round + 16'd300));
      scramble_registers();
      packet = plants[3].next_round();
      reset_with_accesses(5, packet, REG_PATCH_CFG + 12'd4, cfg_word(1, 0, 7), REG_LOGICAL_RESP,
                          write_resp, read_data, read_resp);
      plants[0].round -= 16'd8;
      plants[1].round += 16'd5;
      if (read_resp != RESP_OKAY || read_data[4:0] != 0)
        error($sformatf("first-cycle LOGICAL_RESP read %08h resp %0d", read_data, read_resp));
      raw   = test_rng.below(2);
      round = plants[1].round + 16'd9;
      write_reg(REG_LOGICAL_REQ, logical_word(1, 0, raw, round));
      wait_accepted(packet);
      check_reset_registers(4'b0010, 1);
      configure(0, 1, 0, 5);
      expect_logical(1, 0, round);
    end
  join
  drain();
  check_frames("after the streams");
endtask

// FRAME READOUT

// Four patches at different distances and modes. The frames are read after the streams, after
// a clear of idle patches while the others stream, after a clear between windows of an open
// stream, after a resynchronisation and after a reset.
task automatic test_frame_readout();
  configure(0, 1, 0, 3);
  configure(1, 1, 0, 7);
  configure(2, 1, 1, 5);
  configure(3, 1, 0, 15);
  wait_ready();
  egress_stall_percent = 30;
  set_noise(0, 0.01, 0.005);
  set_noise(1, 0.004, 0.003);
  set_noise(2, 0.004, 0);
  set_noise(3, 0.001, 0.001);
  fork
    run_patch(0, 60, 1, 0);
    run_patch(1, 60, 1, ROUND_CYCLES / 4);
    run_patch(2, 60, 1, ROUND_CYCLES / 2);
    run_patch(3, 45, 1, 3 * ROUND_CYCLES / 4);
  join
  drain();
  check_frames("after four streams");

  // FRAME_ADDR reads back
  repeat (4) begin
    bit [31:0] value = 32'(test_rng.below(64));
    write_reg(REG_FRAME_ADDR, value);
    expect_reg(REG_FRAME_ADDR, value, FRAME_ADDR_MASK);
  end

  // Clear of idle patches while patch 0 streams
  fork
    run_patch(0, 30, 1, 0);
    begin
      wait_cycles(7 * ROUND_CYCLES + 100);
      write_reg(REG_FRAME_CLEAR, 32'b0110);
    end
  join
  drain();
  check_frames("after a clear of patches 1 and 2");

  // Clear between two windows of an open stream
  run_patch(1, 30, 0);
  drain();
  write_reg(REG_FRAME_CLEAR, 32'b0010);
  run_patch(1, 20, 1, 0, 0);
  drain();
  check_frames("after a clear inside a stream");

  // Resynchronisation by a gap of four rounds on patch 2
  fork
    begin
      run_patch(2, 20, 0);
      repeat (4) void'(plants[2].next_round());
      run_patch(2, 20, 1, 0, 0);
    end
    run_patch(0, 40, 1, ROUND_CYCLES / 2);
  join
  drain();
  check_frames("after a resynchronisation of patch 2");

  // Reset, then a stream on patch 3
  apply_reset();
  check_frames("after reset");
  configure(3, 1, 0, 9);
  wait_ready();
  run_patch(3, 40);
  drain();
  check_frames("after the stream that followed reset");
endtask

// LOGICAL ORDERING

// A logical result may only be seen once the frame consumer has taken the TLAST of the window that
// commits the named round. LOGICAL_RESP is polled back to back, so the model, which commits at that
// TLAST, must already hold the round when valid is read.
int ordering_requests;
int answered_while_held;

task automatic ordered_logical_request(int p, int basis, bit raw, bit [15:0] round);
  bit [31:0] resp;
  int resp_code;
  bit result;
  bit invalid;
  bit expired;
  bit held;
  longint issued;
  longint valid_from;

  write_reg(REG_LOGICAL_REQ, logical_word(p, basis, raw, round));
  issued = cycle;
  forever begin
    axil_read(REG_LOGICAL_RESP, resp, resp_code);
    held = egress_hold;
    if (resp[LRESP_VALID_BIT]) break;
    if (cycle > issued + 200_000) begin
      error($sformatf("logical request for patch %0d round %0d never answered", p, round));
      return;
    end
  end
  ordering_requests++;
  answered_while_held += held;
  if (!model.logical_response(result, invalid, expired, valid_from)) begin
    longint seen = cycle;
    while (!model.logical_response(
        result, invalid, expired, valid_from
    ) && cycle < seen + 50_000)
    @(negedge clk);
    error($sformatf(
          "LOGICAL_RESP valid at cycle %0d for patch %0d basis %0d round %0d, %0d cycles before the frame consumer took the update packet that commits it",
          seen,
          p,
          basis,
          round,
          cycle - seen
          ));
  end
  if (resp[LRESP_RESULT_BIT] != result || resp[LRESP_INVALID_BIT] != invalid ||
      resp[LRESP_EXPIRED_BIT] != expired)
    error($sformatf(
          "logical response %h for patch %0d basis %0d round %0d, expected result %0d invalid %0d expired %0d",
          resp,
          p,
          basis,
          round,
          result,
          invalid,
          expired
          ));
endtask

task automatic test_logical_ordering();
  bit requests_done = 0;
  int last_round[2];
  configure(0, 1, 0, 5);
  configure(1, 1, 0, 3);
  wait_ready();
  egress_stall_percent = 30;
  set_noise(0, 0.004, 0.003);
  set_noise(1, 0.004, 0.003);
  for (int p = 0; p < 2; p++) last_round[p] = plants[p].round + 200;
  fork
    run_patch(0, 200, 1, 0);
    run_patch(1, 200, 1, ROUND_CYCLES / 2);

    // Frame consumer stalls in long stretches
    begin
      wait_cycles(6 * ROUND_CYCLES);
      while (!requests_done) begin
        egress_hold = 1;
        wait_cycles(800 + test_rng.below(1600));
        egress_hold = 0;
        wait_cycles(50 + test_rng.below(300));
      end
    end

    begin
      wait_cycles(8 * ROUND_CYCLES);
      for (int k = 0; k < 16; k++) begin
        int p = k % 2;
        bit [15:0] round = plants[p].round + 16'(test_rng.below(6));
        if (16'(last_round[p] - 1 - round) >= 16'h8000) continue;
        ordered_logical_request(p, test_rng.below(2), test_rng.below(2), round);
      end
      requests_done = 1;
    end
  join
  drain();
  $display("FIGURE logical requests %0d, answered while the consumer stalled %0d",
           ordering_requests, answered_while_held);
  if (ordering_requests < 10)
    error($sformatf("only %0d logical requests answered", ordering_requests));
endtask

// WRITES THAT MEET A WINDOW CLOSE

typedef enum {
  ORDER_WRITE_FIRST,
  ORDER_CLOSE_FIRST,
  ORDER_FREE
} meet_order_e;

localparam int MEET_LAST_EARLY = 11;  // H - T up to which a write belongs to the closing window
localparam int MEET_FIRST_LATE = 14;  // H - T from which it belongs to the next, on a fast close
localparam int MEET_QUIET_CYCLES = FAST_CLOSE_QUIET;  // no other packet this long before a fast close
localparam int OFFSET_AFTER_HEADER = 100_000;

// First words of update packets, for writes placed after a window's packet has started
int header_patch[$];
int header_seq[$];
int header_lane[$];
longint header_cycle[$];

initial begin : header_monitor
  bit inside_packet = 0;
  forever begin
    @(negedge clk);
    sample_point();
    if (!rst_n) begin
      inside_packet = 0;
      continue;
    end
    if (frm_tvalid && frm_tready) begin
      if (!inside_packet) begin
        header_patch.push_back(frm_tdata[25:24]);
        header_seq.push_back(frm_tdata[23:16]);
        header_lane.push_back(frm_tdata[26]);
        header_cycle.push_back(cycle);
        if (header_cycle.size() > 64) begin
          void'(header_patch.pop_front());
          void'(header_seq.pop_front());
          void'(header_lane.pop_front());
          void'(header_cycle.pop_front());
        end
      end
      inside_packet = !frm_tlast;
    end
  end
end

// Either lane's header, or that of one lane when lane is 0 (X) or 1 (Z)
function automatic longint first_header_after(int p, int seq, longint since, int lane = -1);
  foreach (header_cycle[k])
  if (header_patch[k] == p && header_seq[k] == seq && header_cycle[k] >= since &&
      (lane < 0 || header_lane[k] == lane))
    return header_cycle[k];
  return -1;
endfunction

// A tracked write and the packet that closes a window reach the model in the order they happen.
// The first of the two copies the model, and the copy takes them in the other order. Once both are
// seen, the specification decides which copy must match, or lets either match where it leaves the
// order free.
rk_block_model alt_model;
rk_frame_checker alt_check;
int alt_base_mismatches;
int alt_base_errors;
rk_syn_packet tracked_packet;
bit tracked_armed;
bit tracked_packet_seen;
bit tracked_write_seen;
bit tracked_write_first;
bit tracked_fast;
bit tracked_after_header;
bit [11:0] tracked_addr;
bit [31:0] tracked_data;
int tracked_seq;
longint tracked_write_cycle;
longint tracked_offset;
bit tracked_aimed;  // the write is aimed at T + tracked_aim
longint tracked_aim;
meet_order_e tracked_order;
longint last_accept_cycle = -1_000_000;

function automatic meet_order_e meet_order(longint offset, bit fast, bit after_header);
  if (offset <= MEET_LAST_EARLY) return ORDER_WRITE_FIRST;
  if (after_header) return ORDER_CLOSE_FIRST;
  if (fast && offset >= MEET_FIRST_LATE) return ORDER_CLOSE_FIRST;
  return ORDER_FREE;
endfunction

// The round buffer, compressor and window manager are idle when no packet came for a while, and
// the job list has room when every closed window has left.
function automatic bit closes_fast(rk_syn_packet pkt);
  int p = pkt.patch;
  int d = model.cfg_active[p].distance;
  if (last_accept_cycle > pkt.accept_cycle - MEET_QUIET_CYCLES) return 0;
  if (model.total_pending_jobs() != 0) return 0;
  if ((pkt.erasures & qubit_mask(d)) != 0) return 0;
  for (int s = 0; s < NUM_TYPES; s++)
  if (((pkt.outcomes[s] & plaq_mask(s, d)) ^ model.previous[p][s]) != 0) return 0;
  return 1;
endfunction

function automatic void start_alternate();
  alt_model = model.clone();
  alt_check = frame_check.clone(alt_model);
  alt_base_mismatches = frame_check.mismatches;
  alt_base_errors = model.errors.size();
  frame_check.silent = 1;
  alt_check.silent = 1;
endfunction

function automatic void settle_tracked();
  longint header = first_header_after(
      tracked_packet.patch, tracked_seq, tracked_packet.accept_cycle
  );
  tracked_armed = 0;
  tracked_aimed = 0;
  tracked_offset = tracked_write_cycle - tracked_packet.accept_cycle;
  tracked_after_header = header >= 0 && header < tracked_write_cycle;
  tracked_order = meet_order(tracked_offset, tracked_fast, tracked_after_header);
endfunction

function automatic void deliver_packet(rk_syn_packet pkt);
  if (tracked_armed && pkt == tracked_packet) begin
    tracked_packet_seen = 1;
    tracked_fast = closes_fast(pkt);
    tracked_seq = model.seq[pkt.patch] & 255;
    if (!next_round_closes(pkt.patch))
      error(
          $sformatf(
          "round %0d of patch %0d was placed at a close but closes no window", pkt.round, pkt.patch
          ));
    if (tracked_write_seen) begin
      model.accept_packet(pkt);
      alt_model.accept_packet(pkt);
      void'(apply_write(alt_model, tracked_addr, tracked_data, 4'hF));
      settle_tracked();
    end else begin
      start_alternate();
      tracked_write_first = 0;
      void'(apply_write(alt_model, tracked_addr, tracked_data, 4'hF,
                        tracked_aimed ? pkt.accept_cycle + tracked_aim : -1));
      alt_model.accept_packet(pkt);
      model.accept_packet(pkt);
    end
  end else begin
    model.accept_packet(pkt);
    if (alt_model != null) alt_model.accept_packet(pkt);
  end
  last_accept_cycle = pkt.accept_cycle;
endfunction

function automatic void alternate_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
  if (alt_model != null) void'(apply_write(alt_model, addr, data, strb));
endfunction

function automatic void alternate_tick(longint at);
  if (alt_model != null) alt_model.frame_tick(at);
endfunction

// The header handshake of an update packet frees the weight slots that its window sealed.
function automatic void note_header_handshake(bit [31:0] header, longint at);
  model.note_header(header[25:24], header[26], header[23:16], at);
  if (alt_model != null) alt_model.note_header(header[25:24], header[26], header[23:16], at);
endfunction

int weight_either_writes;
int weight_either_refused;

// A WEIGHT_CMD whose slots may or may not have been freed takes the design's response, once every
// header handshake up to its H has been seen. Other writes keep their expected response.
function automatic int response_expected(int expected, int resp);
  int settled;
  if (expected != RESP_EITHER) return expected;
  settled = model.settle_weight(resp);
  if (alt_model != null) void'(alt_model.settle_weight(resp));
  if (selfcheck) void'(shadow.settle_weight(resp));
  if (settled != RESP_EITHER) return settled;
  weight_either_writes++;
  weight_either_refused += resp == RESP_SLVERR;
  $display("[%0d] WEIGHT_CMD where a sealed window may hold the slots: response %0d", cycle, resp);
  return resp;
endfunction

// Called after the frame checker has taken an update packet.
function automatic void note_update(bit [31:0] words[$], longint tlast_cycle);
  if (alt_check != null) void'(alt_check.check_packet(words, tlast_cycle));
  note_frame_commit(words, tlast_cycle);
endfunction

// The response comes from the model that takes the write as it happens. The placed cases cannot
// make it depend on the order.
function automatic bit hold_tracked_write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb,
                                          output int resp);
  if (!tracked_armed || tracked_write_seen || addr != tracked_addr || data != tracked_data ||
      strb != 4'hF)
    return 0;
  tracked_write_seen  = 1;
  tracked_write_cycle = cycle;
  if (!tracked_packet_seen) begin
    start_alternate();
    tracked_write_first = 1;
  end
  resp = apply_write(model, addr, data, strb);
  if (tracked_packet_seen) settle_tracked();
  return 1;
endfunction

function automatic string offset_text(longint offset);
  return (offset < 0) ? $sformatf("T%0d", offset) : $sformatf("T+%0d", offset);
endfunction

int meet_cases;
int meet_cases_told_apart;
int meet_cases_free;

// Keeps the copy whose order the specification gives, or the one that matches where it is free.
function automatic void resolve_alternate();
  bit primary_clean;
  bit other_clean;
  bit primary_specified;
  bit keep_other;
  string outcome;
  string where;
  if (alt_model == null) return;
  primary_clean = frame_check.mismatches == alt_base_mismatches &&
      model.errors.size() == alt_base_errors;
  other_clean = alt_check.mismatches == alt_base_mismatches &&
      alt_model.errors.size() == alt_base_errors;
  primary_specified = tracked_order == ORDER_FREE ||
      (tracked_order == ORDER_WRITE_FIRST) == tracked_write_first;
  meet_cases++;
  meet_cases_told_apart += primary_clean != other_clean;
  meet_cases_free += tracked_order == ORDER_FREE;
  if (primary_clean && other_clean) outcome = "both orders match";
  else if (!primary_clean && !other_clean) outcome = "neither order matches";
  else if (primary_clean == tracked_write_first) outcome = "the closing window took it";
  else outcome = "the next window took it";
  where = offset_text(tracked_offset);
  if (tracked_fast) where = {where, ", fast close"};
  if (tracked_after_header) where = {where, ", after the first update word"};
  $display("[%0d] MEET write %03h = %08h at %s, %s: %s", cycle, tracked_addr, tracked_data, where,
           tracked_order.name(), outcome);

  if (primary_specified) keep_other = !primary_clean && other_clean;
  else keep_other = other_clean || !primary_clean;
  if (tracked_order != ORDER_FREE && !(primary_specified ? primary_clean : other_clean)) begin
    rk_frame_checker specified = primary_specified ? frame_check : alt_check;
    string specified_window = "next";
    if (tracked_order == ORDER_WRITE_FIRST) specified_window = "closing";
    error($sformatf(
          "write %03h = %08h at %s must belong to the %s window (%s)",
          tracked_addr,
          tracked_data,
          offset_text(
              tracked_offset
          ),
          specified_window,
          outcome
          ));
    for (int k = alt_base_mismatches; k < specified.failures.size(); k++)
    $display("  expected by the specified order: %s", specified.failures[k]);
  end
  if (keep_other) begin
    model = alt_model;
    frame_check = alt_check;
  end
  frame_check.silent = 0;
  if (tracked_order == ORDER_FREE && !primary_clean && !other_clean)
    for (int k = alt_base_mismatches; k < frame_check.failures.size(); k++)
    $display("[%0t] MISMATCH %s", $time, frame_check.failures[k]);
  alt_model = null;
  alt_check = null;
endfunction

// Starts the AW and W channels in the current cycle, which must be past the falling edge and
// before the sample point.
task automatic present_write(bit [11:0] addr, bit [31:0] data);
  bit aw_done = 0;
  bit w_done = 0;
  int expected = -1;
  axil_awvalid = 1;
  axil_awaddr  = addr;
  axil_wvalid  = 1;
  axil_wdata   = data;
  axil_wstrb   = 4'hF;
  forever begin
    #2;
    if (axil_awvalid && axil_awready) aw_done = 1;
    if (axil_wvalid && axil_wready) w_done = 1;
    if (aw_done && w_done) expected = host_write_effect(addr, data, 4'hF);
    @(negedge clk);
    if (aw_done) axil_awvalid = 0;
    if (w_done) axil_wvalid = 0;
    if (aw_done && w_done) break;
    #2;
  end
  axil_bready = 1;
  forever begin
    sample_point();
    if (axil_bvalid) break;
    @(negedge clk);
  end
  expected = response_expected(expected, axil_bresp);
  if (axil_bresp != expected)
    error($sformatf(
          "write %03h = %08h: response %0d, expected %0d", addr, data, axil_bresp, expected));
  @(negedge clk);
  axil_bready = 0;
endtask

function automatic bit next_round_closes(int p);
  int d = model.cfg_active[p].distance;
  if (!model.stream_open[p]) return 0;
  if (model.cfg_active[p].single_round) return 1;
  return model.buffered_tags[p].size() == 2 * d - 1;
endfunction

task automatic advance_to_close(int p);
  while (!next_round_closes(
      p
  )) begin
    send_round(p);
    wait_cycles(ROUND_CYCLES);
  end
endtask

// Sends the next round of a patch and places the write at the given number of cycles from the TLAST
// handshake of that round. From -7 to 0 the write is aimed at a beat of the packet, and earlier it
// goes out before the packet is offered.
task automatic send_round_with_write(int p, bit [11:0] addr, bit [31:0] data, int offset);
  rk_syn_packet pkt;
  plants[p].set_distance(model.cfg_active[p].distance);
  pkt = plants[p].next_round();
  tracked_packet = pkt;
  tracked_addr = addr;
  tracked_data = data;
  tracked_packet_seen = 0;
  tracked_write_seen = 0;
  tracked_armed = 1;
  if (offset < -7) begin
    @(negedge clk);
    #2;
    present_write(addr, data);
    wait_cycles(-offset - 12);
    offer(pkt);
  end else begin
    offer(pkt);
    forever begin
      @(negedge clk);
      #2;
      if (offset <= 0 && in_flight == pkt && in_flight_beat == 7 + offset) break;
      if (offset > 0 && offset < OFFSET_AFTER_HEADER && pkt.accept_cycle != 0 &&
          cycle >= pkt.accept_cycle + offset)
        break;
      if (offset == OFFSET_AFTER_HEADER && tracked_packet_seen && first_header_after(
              p, tracked_seq, pkt.accept_cycle
          ) >= 0)
        break;
    end
    present_write(addr, data);
  end
  while (pkt.accept_cycle == 0) @(negedge clk);
endtask

bit meet_done;
bit meet_paused;

task automatic stream_until_done(int p, int phase);
  wait_cycles(phase);
  send_round(p, 1);
  wait_cycles(ROUND_CYCLES);
  while (!meet_done) begin
    if (meet_paused) begin
      @(negedge clk);
      continue;
    end
    send_round(p);
    wait_cycles(ROUND_CYCLES);
  end
  send_round(p, 0, 1);
endtask

// A Z error on data (2, 1) goes into the first commit round of the window two closes ahead, and the
// write moves that edge between weight 2 and 7, which changes its correction.
// Both copies must have sent every window of patch 0 before the outcome is judged, and the next
// case is placed from the copy that is kept.
task automatic settle_patch_zero();
  int waited = 0;
  while (
  waited++
  < 20_000 && (model.jobs[0][0].size() != 0 || model.jobs[0][1].size() != 0 ||
               (alt_model != null &&
                (alt_model.jobs[0][0].size() != 0 || alt_model.jobs[0][1].size() != 0))))
    @(negedge clk);
  resolve_alternate();
endtask

task automatic weight_meets_close(int offset, bit quiet, bit busy, inout int weight);
  settle_patch_zero();
  advance_to_close(0);
  plants[0].inject_z[plants[0].round+1] = 256'(1) << qubit(2, 1);
  repeat (2) begin
    send_round(0);
    wait_cycles(ROUND_CYCLES);
    advance_to_close(0);
  end
  weight = (weight == 2) ? 7 : 2;
  if (quiet) quiet_before_close();
  if (busy) busy_before_close();
  send_round_with_write(0, REG_WEIGHT_CMD, weight_word(0, 0, 0, qubit(2, 1), weight), offset);
  meet_paused = 0;
  wait_cycles(ROUND_CYCLES);
  repeat (7) begin
    send_round(0);
    wait_cycles(ROUND_CYCLES);
  end
endtask

// A mode write makes either the closing window or the next one a flush window.
task automatic mode_meets_close(int offset, bit quiet, inout bit single);
  settle_patch_zero();
  advance_to_close(0);
  single = !single;
  if (quiet) quiet_before_close();
  send_round_with_write(0, REG_PATCH_CFG, cfg_word(1, single, 5), offset);
  meet_paused = 0;
  wait_cycles(ROUND_CYCLES);
  repeat (12) begin
    send_round(0);
    wait_cycles(ROUND_CYCLES);
  end
endtask

// The closing round carries detection events and an erasure flag and queues behind one round of
// every other patch, so its close comes late.
task automatic busy_before_close();
  bit [15:0] closing = plants[0].round;
  plants[0].inject_meas[0][closing] = (128'(1) << stab(1, 1)) | (128'(1) << stab(3, 3)) |
      (128'(1) << stab(4, 2));
  plants[0].inject_meas[1][closing] = (128'(1) << stab(2, 1)) | (128'(1) << stab(3, 0));
  plants[0].inject_erasure[closing] = 256'(1) << qubit(4, 4);
  for (int p = 1; p < NUM_PATCHES; p++) send_round(p);
endtask

// The other patches hold their next rounds until every closed window has left.
task automatic quiet_before_close();
  int waited = 0;
  meet_paused = 1;
  wait_cycles(ROUND_CYCLES);
  while (model.total_pending_jobs() != 0 && waited++ < 20_000) @(negedge clk);
endtask

// Patch 0 takes weight and mode writes on, just before and just after the cycles the specification
// gives for its window close while the other patches stream. Some closing rounds are made slow, and
// the last cases pause the other patches so that the close is fast and the order is fixed from
// T + 14.
task automatic test_write_meets_close();
  int weight_offsets[] = '{-2, 0, 6, 11, 12, 13, 14, 20, 80, OFFSET_AFTER_HEADER};
  int mode_offsets  [] = '{11, 12, 30, OFFSET_AFTER_HEADER};
  int quiet_offsets [] = '{11, 12, 13, 14, 15};
  int busy_offsets  [] = '{-1, 11, 12, 16, 40};
  int weight = 2;
  bit single = 0;
  configure(0, 1, 0, 5);
  configure(1, 1, 0, 7);
  configure(2, 1, 1, 5);
  configure(3, 1, 0, 3);
  wait_ready();
  egress_stall_percent = 20;
  set_noise(1, 0.002, 0.002);
  set_noise(2, 0.002, 0);
  set_noise(3, 0.002, 0.002);
  fork
    stream_until_done(1, ROUND_CYCLES / 4);
    stream_until_done(2, ROUND_CYCLES / 2);
    stream_until_done(3, 3 * ROUND_CYCLES / 4);
    begin
      send_round(0, 1);
      wait_cycles(ROUND_CYCLES);
      foreach (weight_offsets[k]) weight_meets_close(weight_offsets[k], 0, 0, weight);
      foreach (busy_offsets[k]) weight_meets_close(busy_offsets[k], 0, 1, weight);
      foreach (mode_offsets[k]) mode_meets_close(mode_offsets[k], 0, single);
      egress_stall_percent = 0;
      foreach (quiet_offsets[k]) weight_meets_close(quiet_offsets[k], 1, 0, weight);
      mode_meets_close(MEET_FIRST_LATE, 1, single);
      send_round(0, 0, 1);
      settle_patch_zero();
      meet_done = 1;
    end
  join
  drain();
  for (int p = 1; p < NUM_PATCHES; p++)
    expect_reg(REG_PATCH_ACTIVE + 12'(4 * p), model.cfg_active[p].pack(), 32'hFFF);
  $display("FIGURE writes meeting a close %0d, order free %0d, told apart by their outcome %0d",
           meet_cases, meet_cases_free, meet_cases_told_apart);
endtask

// FRAME READS AGAINST COMMITS

// Frame bits after every update packet, by the cycle of its TLAST handshake. A FRAME_DATA read
// includes a window only when its AR handshake is at least one cycle after that TLAST.
bit frame_history_on;
qubit_bits_t frame_start[NUM_PATCHES][NUM_TYPES];
longint frame_commit_cycle[NUM_PATCHES][NUM_TYPES][$];
qubit_bits_t frame_commit_bits[NUM_PATCHES][NUM_TYPES][$];

function automatic void note_frame_commit(bit [31:0] words[$], longint tlast_cycle);
  int p = words[0][25:24];
  int s = words[0][26];
  if (!frame_history_on) return;
  frame_commit_cycle[p][s].push_back(tlast_cycle);
  frame_commit_bits[p][s].push_back(model.frame_bits[p][s]);
endfunction

function automatic bit [31:0] frame_word_at(int p, int frame_select, int word, longint ar_cycle);
  int s = (frame_select == 0) ? 1 : 0;
  qubit_bits_t bits = frame_start[p][s];
  foreach (frame_commit_cycle[p][s][k])
  if (frame_commit_cycle[p][s][k] <= ar_cycle - 1) bits = frame_commit_bits[p][s][k];
  bits &= qubit_mask(15);
  return bits[word*32+:32];
endfunction

longint read_valid_cycle;  // first cycle of o_axil_rvalid of the last placed read

// Starts the AR channel in the current cycle, past the falling edge and before the sample point.
task automatic present_read(input bit [11:0] addr, output bit [31:0] data, output int resp,
                            output longint ar_cycle);
  axil_arvalid = 1;
  axil_araddr  = addr;
  #2;
  while (!axil_arready) begin
    @(negedge clk);
    sample_point();
  end
  ar_cycle = cycle;
  @(negedge clk);
  axil_arvalid = 0;
  axil_rready  = 1;
  forever begin
    sample_point();
    if (axil_rvalid) break;
    @(negedge clk);
  end
  read_valid_cycle = cycle;
  data = axil_rdata;
  resp = axil_rresp;
  @(negedge clk);
  axil_rready = 0;
endtask

// Read data is valid from A + 2, A being the AR handshake. FRAME_DATA takes one cycle more,
// because the frame registers the bits before they reach the host block.
function automatic void check_read_valid(string name, bit [11:0] addr, longint ar_cycle);
  int latency = ({addr[11:2], 2'b00} == REG_FRAME_DATA) ? 3 : 2;
  if (read_valid_cycle != ar_cycle + latency)
    error($sformatf(
          "%s: o_axil_rvalid rose in A + %0d, expected A + %0d",
          name,
          read_valid_cycle - ar_cycle,
          latency
          ));
endfunction

// True in a cycle whose frame word is the TLAST of an update packet of the patch and type.
function automatic bit frame_tlast_now(int p, int s);
  bit [31:0] header = (egress_words.size() != 0) ? egress_words[0] : frm_tdata;
  return frm_tvalid && frm_tready && frm_tlast && header[25:24] == p && header[26] == s;
endfunction

// FRAME_DATA is read in the cycle of an update packet's TLAST handshake and in the cycle after it,
// on a patch and frame that change every few windows. Reads go on while four patches stream.
task automatic test_frame_read_race();
  bit streams_done = 0;
  int aimed[2];
  int told_apart = 0;
  int background = 0;
  configure(0, 1, 0, 3);
  configure(1, 1, 0, 3);
  configure(2, 1, 0, 5);
  configure(3, 1, 1, 5);
  wait_ready();
  egress_stall_percent = 30;
  set_noise(0, 0.03, 0.01);
  set_noise(1, 0.03, 0.01);
  set_noise(2, 0.004, 0.003);
  set_noise(3, 0.004, 0);
  for (int p = 0; p < NUM_PATCHES; p++)
    for (int s = 0; s < NUM_TYPES; s++) frame_start[p][s] = model.frame_bits[p][s];
  frame_history_on = 1;
  fork
    begin
      fork
        run_patch(0, 240, 1, 0);
        run_patch(1, 240, 1, ROUND_CYCLES / 4);
        run_patch(2, 240, 1, ROUND_CYCLES / 2);
        run_patch(3, 240, 1, 3 * ROUND_CYCLES / 4);
      join
      streams_done = 1;
    end
    for (int k = 0; !streams_done; k++) begin
      int p = (k / 8) % 2;
      int f = (k / 16) % 2;
      int s = (f == 0) ? 1 : 0;
      int offset = k % 2;
      int waited = 0;
      bit [31:0] data;
      bit [31:0] expected;
      bit [31:0] other_word;
      int resp;
      longint ar_cycle;
      if (k % 8 == 0) write_reg(REG_FRAME_ADDR, frame_addr_word(p, f, 0));
      forever begin
        @(negedge clk);
        #2;
        if (frame_tlast_now(p, s) || waited++ > 3000) break;
      end
      if (waited > 3000) begin
        offset = -1;
        background++;
      end
      if (offset == 1) begin
        @(negedge clk);
        #2;
      end
      present_read(REG_FRAME_DATA, data, resp, ar_cycle);
      check_read_valid("FRAME_DATA", REG_FRAME_DATA, ar_cycle);
      expected   = frame_word_at(p, f, 0, ar_cycle);
      other_word = frame_word_at(p, f, 0, (offset == 0) ? ar_cycle + 1 : ar_cycle - 1);
      if (offset >= 0) aimed[offset]++;
      if (offset >= 0 && other_word != expected) told_apart++;
      if (resp != RESP_OKAY || data != expected)
        error($sformatf(
              "FRAME_DATA of patch %0d frame %0d word 0 with AR at cycle %0d reads %08h resp %0d, expected %08h",
              p,
              f,
              ar_cycle,
              data,
              resp,
              expected
              ));
    end
  join
  drain();
  frame_history_on = 0;
  check_frames("after the streams");
  $display(
      "FIGURE frame reads at the TLAST cycle %0d, one cycle after %0d, %0d of them next to a change, unaimed %0d",
      aimed[0], aimed[1], told_apart, background);
endtask

// RESET WITH OUTPUTS HELD

// Grants egress words one at a time until a word after the header of an update packet waits at
// the port with TREADY low.
task automatic hold_inside_packet(output bit found);
  int waited = 0;
  found = 0;
  while (
  waited++
  < 20_000) begin
    @(negedge clk);
    sample_point();
    if (!frm_tvalid || frm_tready) continue;
    if (egress_words.size() != 0) begin
      found = 1;
      return;
    end
    egress_grant_cycle = cycle + 1;
  end
  error("no update packet with a toggle word reached egress");
endtask

// Takes the AW and W handshakes of a write and leaves its response waiting with BREADY low.
task automatic leave_write_response(bit [11:0] addr, bit [31:0] data);
  bit aw_done = 0;
  bit w_done = 0;
  @(negedge clk);
  axil_bready  = 0;
  axil_awvalid = 1;
  axil_awaddr  = addr;
  axil_wvalid  = 1;
  axil_wdata   = data;
  axil_wstrb   = 4'hF;
  forever begin
    sample_point();
    if (axil_awvalid && axil_awready) aw_done = 1;
    if (axil_wvalid && axil_wready) w_done = 1;
    @(negedge clk);
    if (aw_done) axil_awvalid = 0;
    if (w_done) axil_wvalid = 0;
    if (aw_done && w_done) break;
  end
  while (!axil_bvalid) @(negedge clk);
endtask

// Takes the AR handshake of a read and leaves its data waiting with RREADY low.
task automatic leave_read_response(bit [11:0] addr);
  @(negedge clk);
  axil_rready  = 0;
  axil_arvalid = 1;
  axil_araddr  = addr;
  forever begin
    sample_point();
    if (axil_arready) break;
    @(negedge clk);
  end
  @(negedge clk);
  axil_arvalid = 0;
  while (!axil_rvalid) @(negedge clk);
endtask

// A toggle word waits at egress, a write response and a read response wait with their readies low
// and o_irq is high when i_rst_n falls, with i_frm_tready high from that cycle on. No frame word
// may be handed over during reset, and the four outputs must be low from its first cycle. After
// reset no response is given for the old requests, the first frame word is a header and the
// traffic that follows is checked against the model.
task automatic test_reset_with_outputs_held();
  localparam int RESET_CYCLES = 6;
  bit found;
  bit first_is_header = 0;
  bit first_seen = 0;
  int resp;
  configure(0, 1, 1, 3);
  wait_ready();
  run_patch(0, 3, 0);
  drain();

  // Interrupt from a refused weight write
  write_reg(REG_IRQ_ENABLE, 32'(1) << WEIGHT_ERROR_BIT);
  axil_write(REG_WEIGHT_CMD, weight_word(0, 0, 0, qubit(1, 1), 0), resp);
  wait_cycles(2);
  if (irq !== 1'b1) error("o_irq low after a refused weight write with its bit enabled");

  // A window with a toggle word, held after its header
  egress_hold = 1;
  plants[0].inject_x[plants[0].round] = 256'(1) << qubit(1, 1);
  plants[0].inject_z[plants[0].round] = 256'(1) << qubit(1, 1);
  send_and_wait(plant_round(0));
  hold_inside_packet(found);
  if (!found) return;

  // Write and read responses left waiting
  leave_write_response(REG_BUDGET_X, 32'd500);
  leave_read_response(REG_ID);
  @(negedge clk);
  sample_point();
  if (!frm_tvalid || frm_tready || egress_words.size() == 0)
    error("no toggle word held at egress before reset");
  if (axil_bvalid !== 1'b1 || axil_rvalid !== 1'b1 || irq !== 1'b1)
    error($sformatf(
          "before reset: bvalid %0d rvalid %0d o_irq %0d, expected all high",
          axil_bvalid,
          axil_rvalid,
          irq
          ));

  // Reset, with TREADY high from its first cycle. The drives go out one unit after the falling
  // edge, once the frame consumer has driven TREADY low for the hold.
  @(negedge clk);
  #1;
  rst_n = 0;
  egress_ready_in_reset = 1;
  frm_tready = 1;
  #3;
  for (int k = 0; k < RESET_CYCLES; k++) begin
    if (k != 0) begin
      @(negedge clk);
      sample_point();
    end
    if (frm_tvalid !== 1'b0) error($sformatf("o_frm_tvalid high in reset cycle %0d", cycle));
    if (axil_bvalid !== 1'b0 || axil_rvalid !== 1'b0 || irq !== 1'b0)
      error($sformatf(
            "reset cycle %0d: bvalid %0d rvalid %0d o_irq %0d, expected all low",
            cycle,
            axil_bvalid,
            axil_rvalid,
            irq
            ));
    if (syn_tready || axil_awready || axil_wready || axil_arready)
      error($sformatf("a ready is high in reset cycle %0d", cycle));
  end
  @(negedge clk);
  model.reset();
  shadow.reset();
  frame_check.reset_latencies();
  rst_n = 1;
  egress_ready_in_reset = 0;
  egress_hold = 0;
  stats_clear_cycle = cycle;

  // Nothing left of the old requests, and the first word is a header
  fork
    begin
      repeat (64) begin
        sample_point();
        if (axil_bvalid || axil_rvalid)
          error($sformatf("a response after reset for a request made before it, cycle %0d", cycle));
        @(negedge clk);
      end
    end
    begin
      forever begin
        sample_point();
        if (frm_tvalid && frm_tready) break;
        @(negedge clk);
      end
      first_seen = 1;
      first_is_header = frm_tdata[31];
    end
  join_any
  check_reset_registers(4'b0000, 0);
  configure(0, 1, 1, 3);
  wait_ready();
  set_noise(0, 0.01, 0.005);
  run_patch(0, 12, 1, 0, 0);
  drain();
  if (!first_seen) error("no frame word after reset");
  else if (!first_is_header) error("the first frame word after reset is not a header");
  check_frames("after the stream that followed reset");
endtask

// REGISTER READS AND WRITES BY THE CYCLE

function automatic void check_bvalid(string what, longint taken, longint bvalid_at, int earliest,
                                     int latest);
  if (bvalid_at >= taken + earliest && bvalid_at <= taken + latest) return;
  if (earliest == latest)
    error($sformatf(
          "%s: o_axil_bvalid from H + %0d, expected H + %0d", what, bvalid_at - taken, earliest));
  else
    error($sformatf(
          "%s: o_axil_bvalid from H + %0d, expected H + %0d to H + %0d",
          what,
          bvalid_at - taken,
          earliest,
          latest
          ));
endfunction

// Writes new_value over old_value and reads with its AR handshake at H + offset. The read must
// return expected (under mask) and the response must come in the cycles given.
task automatic rw_probe(string name, bit [11:0] write_addr, bit [31:0] old_value,
                        bit [31:0] new_value, bit [11:0] read_addr, int offset, bit [31:0] expected,
                        bit [31:0] mask, int bvalid_first, int bvalid_last);
  longint at;
  longint taken;
  longint bvalid_at;
  longint ar_cycle;
  int resp;
  bit [31:0] data;
  write_reg(write_addr, old_value);
  @(negedge clk);
  at = cycle + 4;
  fork
    place_write(write_addr, new_value, at, taken, bvalid_at, resp);
    read_reg_at(read_addr, at + offset, data, ar_cycle);
  join
  check_read_valid(name, read_addr, ar_cycle);
  if ((data & mask) != (expected & mask))
    error($sformatf(
          "%s: read with AR at H + %0d returns %08h, expected %08h",
          name,
          ar_cycle - taken,
          data & mask,
          expected & mask
          ));
  check_bvalid(name, taken, bvalid_at, bvalid_first, bvalid_last);
endtask

// A write on its own, checked for its response and the cycle it comes in.
task automatic response_probe(string name, bit [11:0] addr, bit [31:0] data, int expected,
                              int bvalid_first, int bvalid_last, input bit [3:0] strb = 4'hF);
  longint taken;
  longint bvalid_at;
  int resp;
  @(negedge clk);
  place_write(addr, data, cycle + 2, taken, bvalid_at, resp, strb);
  if (resp != expected) error($sformatf("%s: response %0d, expected %0d", name, resp, expected));
  check_bvalid(name, taken, bvalid_at, bvalid_first, bvalid_last);
endtask

// Reads of IRQ_ENABLE, DEADLINE, FRAME_ADDR and FRAME_DATA around a write return the old value with
// their AR handshake in H and the new value in H + 1, PATCH_CFG and PATCH_ACTIVE of an idle patch
// at their own bounds. Every row of the write-response table is checked for its first cycle.
task automatic test_register_rw_cycles();
  bit [31:0] frame_old;
  bit [31:0] frame_new;
  bit [15:0] round;
  bit [31:0] resp_value;
  configure(0, 1, 1, 3);
  wait_ready();
  plants[0].inject_x[plants[0].round+2] = 256'(1) << qubit(0, 1);
  run_patch(0, 4, 0);
  drain();
  frame_old = model.frame_word(0, 0, 0);
  frame_new = model.frame_word(1, 1, 5);
  if (frame_old == frame_new) error("the two FRAME_DATA words do not differ");

  // Same register, old at A = H and new from A = H + 1
  for (int offset = 0; offset <= 1; offset++) begin
    string at_text = $sformatf(" at H + %0d", offset);
    rw_probe({"IRQ_ENABLE", at_text}, REG_IRQ_ENABLE, 32'h5A, 32'hA5, REG_IRQ_ENABLE, offset,
             offset ? 32'hA5 : 32'h5A, 32'hFF, 2, 2);
    rw_probe({"DEADLINE", at_text}, REG_DEADLINE, 1440, 777, REG_DEADLINE, offset,
             offset ? 777 : 1440, 32'hFFFF, 2, 2);
    rw_probe({"FRAME_ADDR", at_text}, REG_FRAME_ADDR, frame_addr_word(0, 0, 0), frame_addr_word(
             1, 1, 5), REG_FRAME_ADDR, offset, offset ? frame_addr_word(1, 1, 5) : frame_addr_word(
             0, 0, 0), FRAME_ADDR_MASK, 2, 2);
    rw_probe({"FRAME_DATA after FRAME_ADDR", at_text}, REG_FRAME_ADDR, frame_addr_word(0, 0, 0),
             frame_addr_word(1, 1, 5), REG_FRAME_DATA, offset, offset ? frame_new : frame_old, '1,
             2, 2);
  end
  write_reg(REG_IRQ_ENABLE, 0);
  write_reg(REG_DEADLINE, 1440);

  // PATCH_CFG and PATCH_ACTIVE of the idle patch 3
  rw_probe("PATCH_CFG at H + 1", REG_PATCH_CFG + 12, cfg_word(0, 0, 3), cfg_word(0, 0, 5),
           REG_PATCH_CFG + 12, 1, cfg_word(0, 0, 3), 32'hFFF, 4, 5);
  rw_probe("PATCH_CFG at H + 3", REG_PATCH_CFG + 12, cfg_word(0, 0, 3), cfg_word(0, 0, 5),
           REG_PATCH_CFG + 12, 3, cfg_word(0, 0, 5), 32'hFFF, 4, 5);
  rw_probe("PATCH_ACTIVE at H + 2", REG_PATCH_CFG + 12, cfg_word(0, 0, 3), cfg_word(0, 0, 7),
           REG_PATCH_ACTIVE + 12, 2, cfg_word(0, 0, 3), 32'hFFF, 4, 5);
  rw_probe("PATCH_ACTIVE at H + 4", REG_PATCH_CFG + 12, cfg_word(0, 0, 3), cfg_word(0, 0, 7),
           REG_PATCH_ACTIVE + 12, 4, cfg_word(0, 0, 7), 32'hFFF, 4, 5);
  write_reg(REG_PATCH_CFG + 12, cfg_word(0, 0, 3));

  // Write responses
  response_probe("FRAME_CLEAR", REG_FRAME_CLEAR, 32'b0010, RESP_OKAY, 3, 3);
  round = plants[0].round - 16'd2;
  response_probe("LOGICAL_REQ taken", REG_LOGICAL_REQ, logical_word(0, 0, 1, round), RESP_OKAY, 3,
                 3);
  poll_logical(resp_value);
  void'(check_logical_resp(resp_value, "request for a committed round"));
  round = plants[0].round + 16'd1;
  response_probe("LOGICAL_REQ for a later round", REG_LOGICAL_REQ, logical_word(0, 1, 0, round),
                 RESP_OKAY, 3, 3);
  response_probe("LOGICAL_REQ while one is outstanding", REG_LOGICAL_REQ, logical_word(
                 0, 0, 0, round), RESP_SLVERR, 2, 2);
  response_probe("WEIGHT_CMD", REG_WEIGHT_CMD, weight_word(3, 0, 0, qubit(1, 1), 2), RESP_OKAY, 4,
                 5);
  response_probe("WEIGHT_CMD with weight 0", REG_WEIGHT_CMD, weight_word(3, 0, 0, qubit(1, 1), 0),
                 RESP_SLVERR, 2, 2);
  response_probe("PATCH_CFG with distance 4", REG_PATCH_CFG + 12, cfg_word(0, 0, 4), RESP_SLVERR, 2,
                 2);
  response_probe("PATCH_CFG with a partial strobe", REG_PATCH_CFG + 12, cfg_word(0, 0, 9),
                 RESP_OKAY, 2, 2, 4'b0011);
  response_probe("unmapped write", 12'h200, 32'h1234, RESP_SLVERR, 2, 2);
  write_reg(REG_STATUS, 32'h100);
  write_reg(REG_IRQ_STATUS, 32'hFF);

  // The outstanding request completes with the stream
  run_patch(0, 3, 1, 0, 0);
  poll_logical(resp_value);
  void'(check_logical_resp(resp_value, "request for a later round"));
  drain();
  expect_reg(REG_PATCH_ACTIVE + 12, cfg_word(0, 0, 3), 32'hFFF);
  check_frames("after the probes");
endtask

// DISPATCH

`RK_TEST("reset_first_cycle_idle", test_reset_first_cycle_idle())
`RK_TEST("reset_first_cycle_traffic", test_reset_first_cycle_traffic())
`RK_TEST("frame_readout", test_frame_readout())
`RK_TEST("logical_ordering", test_logical_ordering())
`RK_TEST("write_meets_close", test_write_meets_close())
`RK_TEST("frame_read_race", test_frame_read_race())
`RK_TEST("reset_with_outputs_held", test_reset_with_outputs_held())
`RK_TEST("register_rw_cycles", test_register_rw_cycles())
