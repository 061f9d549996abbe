// HELPERS

function automatic int qubit(int r, int c);
  return r * 16 + c;
endfunction

function automatic int stab(int i, int j);
  return i * 8 + (j >> 1);
endfunction

function automatic rk_syn_packet copy_packet(rk_syn_packet pkt);
  rk_syn_packet twin = new();
  twin.patch = pkt.patch;
  twin.round = pkt.round;
  twin.final_round = pkt.final_round;
  twin.beats = pkt.beats;
  twin.outcomes = pkt.outcomes;
  twin.erasures = pkt.erasures;
  twin.tag = pkt.tag;
  return twin;
endfunction

function automatic void set_noise(int p, real p_data, real p_meas, real p_erase = 0);
  plants[p].p_data  = p_data;
  plants[p].p_meas  = p_meas;
  plants[p].p_erase = p_erase;
endfunction

// Stream round of window round s, counted from the reference.
function automatic int stream_round(int p, int s);
  return plants[p].round + 1 + s;
endfunction

task automatic poll_logical(output bit [31:0] resp, input int limit = 20000);
  repeat (limit / 16) begin
    read_reg(REG_LOGICAL_RESP, resp);
    if (resp[LRESP_VALID_BIT]) return;
    wait_cycles(8);
  end
  error("logical response never became valid");
endtask

bit [31:0] last_logical_resp;

// Compares a valid LOGICAL_RESP with the model's answer to the last request taken. Returns 0 when
// the model has not answered it yet.
function automatic bit check_logical_resp(bit [31:0] resp, string what);
  bit result;
  bit invalid;
  bit expired;
  longint valid_from;
  if (!model.logical_response(result, invalid, expired, valid_from)) begin
    error($sformatf("%s: response %h before the model committed the round", what, resp));
    return 0;
  end
  if (resp[LRESP_RESULT_BIT] != result || resp[LRESP_INVALID_BIT] != invalid ||
      resp[LRESP_EXPIRED_BIT] != expired || resp[LRESP_BUSY_BIT])
    error($sformatf(
          "%s: logical response %h, expected result %0d invalid %0d expired %0d",
          what,
          resp,
          result,
          invalid,
          expired
          ));
  return 1;
endfunction

// Checks a logical response against the model once the design reports it.
task automatic logical_request(int p, int basis, bit raw, bit [15:0] round);
  bit [31:0] value = '0;
  bit [31:0] resp;
  value[LREQ_PATCH_LSB+:2] = p[1:0];
  value[LREQ_BASIS_BIT] = basis[0];
  value[LREQ_RAW_BIT] = raw;
  value[LREQ_ROUND_LSB+:16] = round;
  write_reg(REG_LOGICAL_REQ, value);
  poll_logical(resp);
  last_logical_resp = resp;
  void'(check_logical_resp(resp, $sformatf("patch %0d basis %0d round %0d", p, basis, round)));
endtask

// SMOKE

task automatic test_smoke_d3();
  int base;
  configure(0, 1, 0, 3);
  wait_ready();
  base = plants[0].round;
  plants[0].inject_x[base+5] = 256'(1) << qubit(1, 1);
  plants[0].inject_z[base+12] = 256'(1) << qubit(0, 2);
  plants[0].inject_meas[0][base+20] = 128'(1) << stab(1, 1);
  plants[0].inject_x[base+27] = 256'(1) << qubit(2, 0);
  plants[0].inject_z[base+31] = 256'(1) << qubit(2, 2);
  run_patch(0, 40);
  drain();
endtask

// WINDOWED

task automatic test_window(int d, int rounds);
  int q;
  configure(0, 1, 0, d);
  wait_ready();
  set_noise(0, 0.001, 0.001);

  // Round numbers wrap in the middle of the stream
  plants[0].round = 16'hFFFF - 16'(2 * d);

  // Measurement error on the last commit round of window 1, so the pair straddles the boundary
  plants[0].inject_meas[1][stream_round(0, 2*d-1)] = 128'(1) << stab(2, 1);

  // Time-like chain across the cut of window 2
  for (int s = 3 * d - 2; s <= 3 * d; s++)
    plants[0].inject_meas[0][stream_round(0, s)] = 128'(1) << stab(1, 1);

  // Data error on the last commit round of window 3, on a qubit between two buffers
  q = qubit(d / 2, d / 2);
  plants[0].inject_x[stream_round(0, 4*d-1)] = 256'(1) << q;
  plants[0].inject_z[stream_round(0, 4*d-1)] = 256'(1) << q;
  run_patch(0, rounds);
  drain();
endtask

// Every X and every Z error of weight 1 and 2 at d = 5, one case of each type per round.
task automatic test_exhaustive_d5();
  qubit_bits_t cases[$];
  int base;
  configure(0, 1, 1, 5);
  wait_ready();
  frame_check.require_corrected = 1;
  for (int a = 0; a < 25; a++) cases.push_back(256'(1) << qubit(a / 5, a % 5));
  for (int a = 0; a < 25; a++)
    for (int b = a + 1; b < 25; b++)
      cases.push_back((256'(1) << qubit(a / 5, a % 5)) | (256'(1) << qubit(b / 5, b % 5)));
  base = plants[0].round;
  foreach (cases[k]) begin
    plants[0].inject_x[base+1+k] = cases[k];
    plants[0].inject_z[base+1+k] = cases[(k+37)%cases.size()];
  end
  run_patch(0, cases.size() + 2);
  drain();
  if (frame_check.clean_points < 2 * cases.size())
    error($sformatf("only %0d clean commits for %0d cases", frame_check.clean_points, cases.size()
          ));
endtask

// Random weight-7 errors at d = 15, single-round on patch 0 and windowed on patch 1.
task automatic test_weight7();
  int base;
  configure(0, 1, 1, 15);
  configure(1, 1, 0, 15);
  wait_ready();
  frame_check.require_corrected = 1;
  plants[0].set_distance(15);
  plants[1].set_distance(15);
  base = plants[0].round;
  for (int k = 1; k <= 40; k++) begin
    plants[0].inject_x[base+k] = plants[0].random_qubits(7);
    plants[0].inject_z[base+k] = plants[0].random_qubits(7);
  end
  base = plants[1].round;
  for (int k = 0; k < 5; k++) begin
    int s = 2 * 15 + k * 45 + plants[1].rng.below(15);
    plants[1].inject_x[base+1+s] = plants[1].random_qubits(7);
    plants[1].inject_z[base+1+s] = plants[1].random_qubits(7);
  end
  fork
    run_patch(0, 42);
    run_patch(1, 2 * 15 + 5 * 45 + 2, 1, ROUND_CYCLES / 2);
  join
  drain();
endtask

// BUDGET EXPERIMENTS

// +BUDGET=<cycles> writes BUDGET_X and BUDGET_Z before the first round and +EGRESS_STALL=<percent>
// sets the egress stall. Neither appears in the test list, where every limit keeps its reset value.
task automatic experiment_settings();
  int budget;
  void'($value$plusargs("EGRESS_STALL=%d", egress_stall_percent));
  if ($value$plusargs("BUDGET=%d", budget)) begin
    write_reg(REG_BUDGET_X, budget);
    write_reg(REG_BUDGET_Z, budget);
  end
endtask

// Lists every window of the patches from first_patch up whose header is not good, and gives their
// latency figures with the windows past the deadline in force. Returns the number of such headers.
function automatic int list_bad_windows(int first_patch);
  int bad = 0;
  int late = 0;
  longint latencies[$];
  real mean;
  longint max;
  longint p999;
  string status_name[3] = '{"good", "failed", "discarded"};
  for (int p = first_patch; p < NUM_PATCHES; p++)
  for (int s = 0; s < NUM_TYPES; s++)
  foreach (frame_check.status_log[p][s][k])
  if (frame_check.status_log[p][s][k] != STATUS_OK) begin
    bad++;
    $display("FIGURE patch %0d type %0d %s window, header %h latency %0d, TLAST at cycle %0d", p,
             s, status_name[frame_check.status_log[p][s][k]], frame_check.header_log[p][s][k],
             frame_check.latency_log[p][s][k], frame_check.cycle_log[p][s][k]);
  end
  for (int p = first_patch; p < NUM_PATCHES; p++)
  for (int s = 0; s < NUM_TYPES; s++)
  foreach (frame_check.latency_log[p][s][k]) begin
    longint tlast = frame_check.cycle_log[p][s][k];
    if (frame_check.latency_log[p][s][k] < 0) continue;
    latencies.push_back(frame_check.latency_log[p][s][k]);
    late += frame_check.latency_log[p][s][k] > frame_check.deadline_at(tlast);
  end
  latency_figures(latencies, mean, max, p999);
  $display(
      "FIGURE patches %0d to %0d: latency mean %0.1f max %0d p99.9 %0d cycles over %0d windows, %0d past the deadline",
      first_patch, NUM_PATCHES - 1, mean, max, p999, latencies.size(), late);
  return bad;
endfunction

// Four d = 15 patches at p = 0.1 %, with the predecoder on as a user would run them. On a quiet chip
// every window must be good. The model takes a failed status from the design all the same, so
// that the windows after a failure are still checked and counted.
task automatic test_four_patch(int rounds);
  int bad;
  for (int p = 0; p < NUM_PATCHES; p++) configure(p, 1, 0, 15, 1);
  wait_ready();
  egress_stall_percent = 30;
  experiment_settings();
  for (int p = 0; p < NUM_PATCHES; p++) begin
    set_noise(p, 0.001, 0.001);
    model.failures_allowed[p] = 1;
    model.keep_packets[p] = 1;
    frame_check.resync_watch[p] = 1;
  end
  run_four_patches(rounds);
  drain();

  bad = list_bad_windows(0);
  if (bad != 0) error($sformatf("%0d failed or discarded windows on a quiet chip", bad));
endtask

// Erased data qubits with random errors, at most six in one round, d = 7.
task automatic test_erasure_d7();
  int base;
  configure(0, 1, 0, 7);
  wait_ready();
  frame_check.require_corrected = 1;
  plants[0].set_distance(7);
  base = plants[0].round;
  for (int k = 0; k < 8; k++) begin
    int s = 14 + 21 * k + plants[0].rng.below(7);
    plants[0].inject_erasure[base+1+s] = plants[0].random_qubits(1 + plants[0].rng.below(6));
  end
  run_patch(0, 14 + 21 * 8 + 2);
  drain();
endtask

// MIXED PATCHES

task automatic run_short_streams(int p, int count, int d);
  for (int k = 0; k < count; k++) run_patch(p, 2 + plants[p].rng.below(2 * d + 3), 1, 0, 0);
endtask

// Four configurations side by side, with streams on patch 3 that end inside their first window.
task automatic test_mixed_patches();
  configure(0, 1, 0, 3);
  configure(1, 1, 0, 15);
  configure(2, 1, 1, 9);
  configure(3, 1, 0, 7);
  wait_ready();
  egress_stall_percent = 20;
  for (int p = 0; p < NUM_PATCHES; p++) set_noise(p, 0.002, 0.002);

  // A measurement error alone in a single-round window is matched across the lattice, which can
  // overrun the lane budget, so the single-round patch sees data errors only.
  set_noise(2, 0.002, 0);
  fork
    run_patch(0, 200, 1, 0);
    run_patch(1, 200, 1, ROUND_CYCLES / 4);
    run_patch(2, 200, 1, ROUND_CYCLES / 2);
    begin
      wait_cycles(3 * ROUND_CYCLES / 4);
      run_short_streams(3, 12, 7);
    end
  join
  drain();
endtask

// RANDOM WEIGHTS

// Writes up to sixteen random weights of one patch, the size of its pending buffer.
task automatic write_random_weights(int p, int d, int count);
  for (int k = 0; k < count; k++) begin
    int stype = test_rng.below(2);
    bit is_time = test_rng.below(4) == 0;
    int location;
    if (is_time) location = test_rng.below(d + 1) * 8 + test_rng.below((d + 2) / 2);
    else location = qubit(test_rng.below(d), test_rng.below(d));
    write_reg(REG_WEIGHT_CMD, weight_word(p, stype, is_time, location, 1 + test_rng.below(7)));
  end
endtask

// Weighted growth with uneven tables and erasures, d = 9. One batch is written while the patch is
// idle and the others between window closes, each no larger than the pending buffer.
task automatic test_random_weights();
  configure(0, 1, 0, 9);
  wait_ready();
  write_random_weights(0, 9, 16);
  set_noise(0, 0.003, 0.003, 0.001);
  fork
    run_patch(0, 160, 1, 0);
    begin
      longint start = cycle;
      for (int k = 2; k <= 17; k++) begin
        while (cycle < start + 9 * k * ROUND_CYCLES + 120) @(negedge clk);
        write_random_weights(0, 9, 16);
      end
    end
  join
  drain();
endtask

// RECONFIGURATION

// Patch 0 goes through random distance, mode, enable and weight changes between rounds while the
// other patches carry normal traffic. Every change is followed by enough rounds for its flush
// window to close before the next one.
task automatic test_reconfigure_storm();
  int d = 5;
  bit single = 0;
  configure(0, 1, 0, d);
  for (int p = 1; p < NUM_PATCHES; p++) configure(p, 1, 0, 7);
  wait_ready();
  egress_stall_percent = 30;
  for (int p = 1; p < NUM_PATCHES; p++) set_noise(p, 0.002, 0.002);
  set_noise(0, 0.002, 0);
  fork
    run_patch(1, 420, 1, ROUND_CYCLES / 4);
    run_patch(2, 420, 1, ROUND_CYCLES / 2);
    run_patch(3, 420, 1, 3 * ROUND_CYCLES / 4);
    begin
      run_patch(0, 15, 0);
      for (int k = 0; k < 14; k++) begin
        case (test_rng.below(
            4
        ))
          0: begin
            int next = 3 + 2 * test_rng.below(3);
            if (next == d) next = (d == 7) ? 3 : d + 2;
            d = next;
            configure(0, 1, single, d);
          end
          1: begin
            single = !single;
            configure(0, 1, single, d);
          end
          2: begin
            configure(0, 0, single, d);
            run_patch(0, 16, 0, 0, 0);
            configure(0, 1, single, d);
          end
          default: write_random_weights(0, d, 1 + test_rng.below(16));
        endcase
        run_patch(0, 15 + test_rng.below(10), 0, 0, 0);
      end
      run_patch(0, 10, 1, 0, 0);
    end
  join
  drain();
endtask

// REGISTERS

task automatic test_registers();
  bit [31:0] value;
  int resp;

  // First cycle after reset: the AXI4-Lite read is already presented as reset ends
  @(negedge clk);
  rst_n = 0;
  repeat (6) begin
    @(negedge clk);
    axil_arvalid = 1;
    axil_araddr  = REG_ID;
    syn_tvalid   = 0;
    sample_point();
    if (syn_tready || axil_arready || axil_awready || axil_wready)
      error("a port is ready while i_rst_n is low");
  end
  axil_arvalid = 0;
  @(negedge clk);
  model.reset();
  rst_n = 1;
  stats_clear_cycle = cycle;
  axil_arvalid = 1;
  axil_araddr = REG_ID;
  sample_point();
  if (!syn_tready) error("o_syn_tready low in the first cycle after reset");
  if (!axil_arready) error("AR channel not ready in the first cycle after reset");
  while (!axil_arready) begin
    @(negedge clk);
    sample_point();
  end
  @(negedge clk);
  axil_arvalid = 0;
  axil_rready  = 1;
  do begin
    @(negedge clk);
    sample_point();
  end while (!axil_rvalid);
  if (axil_rdata != ID_VALUE || axil_rresp != RESP_OKAY)
    error($sformatf("first read after reset: %08h resp %0d", axil_rdata, axil_rresp));
  @(negedge clk);
  axil_rready = 0;

  // Identity and reset values
  expect_reg(REG_ID, ID_VALUE);
  expect_reg(REG_VERSION, VERSION_VALUE);
  expect_reg(REG_IRQ_ENABLE, 0);
  expect_reg(REG_IRQ_STATUS, 0);
  expect_reg(REG_BUDGET_X, 200, 32'hFFFF);
  expect_reg(REG_BUDGET_Z, 200, 32'hFFFF);
  expect_reg(REG_DEADLINE, 1440, 32'hFFFF);
  for (int p = 0; p < NUM_PATCHES; p++) begin
    expect_reg(REG_PATCH_CFG + 12'(4 * p), cfg_word(0, 0, 3), 32'hFFF);
    expect_reg(REG_PATCH_ACTIVE + 12'(4 * p), cfg_word(0, 0, 3), 32'hFFF);
  end
  expect_reg(REG_LOGICAL_RESP, 0, 32'h1F);
  wait_ready();

  // Free-running cycle counters
  begin
    bit [31:0] total_first;
    bit [31:0] total_second;
    bit [31:0] engine;
    longint first_cycle;
    longint second_cycle;
    read_reg(REG_CNT_TOTAL_CYCLES, total_first);
    first_cycle = cycle;
    wait_cycles(1000);
    read_reg(REG_CNT_ENGINE_CYCLES_X, engine);
    read_reg(REG_CNT_TOTAL_CYCLES, total_second);
    second_cycle = cycle;
    $display("FIGURE total cycles %0d at cycle %0d, %0d at cycle %0d, engine X %0d", total_first,
             first_cycle - stats_clear_cycle, total_second, second_cycle - stats_clear_cycle,
             engine);
    if (total_second - total_first + 16 < second_cycle - first_cycle ||
          total_second - total_first > second_cycle - first_cycle + 16)
      error($sformatf(
            "total cycles advanced %0d in %0d cycles",
            total_second - total_first,
            second_cycle - first_cycle
            ));
    if (engine > total_second)
      error($sformatf("engine cycles %0d exceed total %0d", engine, total_second));
  end

  // Read-write registers
  write_reg(REG_BUDGET_X, 500);
  expect_reg(REG_BUDGET_X, 500, 32'hFFFF);
  write_reg(REG_BUDGET_X, 340);
  write_reg(REG_DEADLINE, 1440);

  // Unmapped addresses
  axil_read(12'h00C, value, resp);
  if (resp != RESP_SLVERR || value != 0)
    error($sformatf("unmapped read: %08h resp %0d", value, resp));
  axil_read(12'hFFC, value, resp);
  if (resp != RESP_SLVERR || value != 0)
    error($sformatf("unmapped read 0xFFC: %08h resp %0d", value, resp));
  axil_write(12'h200, 32'h1234, resp);
  axil_write(12'h044 + 12'h100, 32'h1, resp);

  // Configuration errors and the idle patch taking a config at once
  axil_write(REG_PATCH_CFG, cfg_word(1, 0, 4), resp);
  axil_write(REG_PATCH_CFG, cfg_word(1, 0, 1), resp);
  expect_reg(REG_PATCH_CFG, cfg_word(0, 0, 3), 32'hFFF);
  configure(2, 1, 1, 9, 1, 3);
  expect_reg(REG_PATCH_CFG + 8, cfg_word(1, 1, 9, 1, 3), 32'hFFF);
  wait_cycles(8);
  expect_reg(REG_PATCH_ACTIVE + 8, cfg_word(1, 1, 9, 1, 3), 32'hFFF);
  axil_write(REG_PATCH_CFG + 4, cfg_word(1, 0, 7), resp, 4'b0011);
  expect_reg(REG_PATCH_CFG + 4, cfg_word(0, 0, 3), 32'hFFF);

  // Read-only targets, write-only reads and the ignored low address bits
  write_reg(REG_ID, 32'h0);
  expect_reg(REG_ID, ID_VALUE);
  write_reg(REG_CNT_TOTAL_CYCLES, 32'h0);
  write_reg(REG_HIST_BASE + 12'h3C, 32'hFFFF_FFFF);
  expect_reg(REG_HIST_BASE + 12'h3C, 0);
  axil_read(REG_WEIGHT_CMD, value, resp);
  if (resp != RESP_OKAY || value != 0)
    error($sformatf("WEIGHT_CMD read: %08h resp %0d", value, resp));
  axil_read(REG_FRAME_CLEAR, value, resp);
  if (resp != RESP_OKAY || value != 0)
    error($sformatf("FRAME_CLEAR read: %08h resp %0d", value, resp));
  expect_reg(REG_VERSION + 3, VERSION_VALUE);
  write_reg(REG_PATCH_CFG + 4 + 2, cfg_word(1, 0, 11));
  expect_reg(REG_PATCH_CFG + 4, cfg_word(1, 0, 11), 32'hFFF);
  configure(1, 0, 0, 3);

  // Weight error is sticky, raises its interrupt and clears on write 1
  write_reg(REG_IRQ_ENABLE, 32'hFF);
  axil_write(REG_WEIGHT_CMD, weight_word(0, 0, 0, qubit(1, 1), 0), resp);
  expect_reg(REG_STATUS, 32'h100, 32'h100);
  expect_reg(REG_IRQ_STATUS, 32'h40, 32'h40);
  if (!irq) error("o_irq low with IRQ_STATUS weight error enabled");
  write_reg(REG_STATUS, 32'h100);
  expect_reg(REG_STATUS, 0, 32'h100);
  write_reg(REG_IRQ_ENABLE, 32'h0);
  wait_cycles(2);
  if (irq) error("o_irq high with IRQ_ENABLE clear");
  write_reg(REG_IRQ_STATUS, 32'hFF);
  expect_reg(REG_IRQ_STATUS, 0, 32'hFF);

  configure(2, 0, 0, 3);
  drain();
endtask

// RESET UNDER TRAFFIC

task automatic test_reset_traffic();
  longint reset_at;
  configure(0, 1, 0, 7);
  configure(1, 1, 0, 7);
  wait_ready();
  egress_stall_percent = 20;
  set_noise(0, 0.001, 0.001);
  set_noise(1, 0.001, 0.001);
  reset_at = 300 * ROUND_CYCLES + test_rng.below(ROUND_CYCLES);
  fork
    run_patch(0, 400, 1, 0);
    run_patch(1, 400, 1, ROUND_CYCLES / 3);
    begin
      wait_cycles(reset_at);
      apply_reset(6);
      configure(0, 1, 0, 7);
      configure(1, 1, 0, 7);
    end
  join
  drain();
endtask

// INGRESS BACKPRESSURE

task automatic test_backpressure();
  for (int p = 0; p < NUM_PATCHES; p++) configure(p, 1, 0, 5);
  wait_ready();
  back_to_back = 1;
  egress_stall_percent = 70;
  for (int p = 0; p < NUM_PATCHES; p++) set_noise(p, 0.002, 0.002);
  fork
    run_patch(0, 120);
    run_patch(1, 120);
    run_patch(2, 120);
    run_patch(3, 120);
  join
  drain();
  $display("FIGURE ingress stall cycles %0d", ingress_stall_cycles);
endtask

// GAPS, LATE, SHORT AND LONG PACKETS

task automatic test_gap_late_short();
  rk_syn_packet pkt;
  rk_syn_packet last;
  configure(0, 1, 0, 5);
  wait_ready();
  set_noise(0, 0.002, 0.002);
  run_patch(0, 20, 0);
  wait_quiet();

  // Duplicate, late, short and long packets change nothing but the counters
  plants[0].set_distance(5);
  pkt = plants[0].next_round();
  offer(pkt);
  wait_cycles(ROUND_CYCLES);
  last = copy_packet(pkt);
  offer(last);
  wait_cycles(64);
  last = copy_packet(pkt);
  last.round -= 5;
  offer(last);
  wait_cycles(64);
  pkt = plants[0].next_round();
  last = copy_packet(pkt);
  last.beats = 5;
  offer(last);
  wait_cycles(64);
  offer(pkt);
  wait_cycles(ROUND_CYCLES);
  pkt = plants[0].next_round();
  last = copy_packet(pkt);
  last.beats = 11;
  offer(last);
  wait_cycles(64);
  offer(pkt);
  wait_cycles(ROUND_CYCLES);

  // Packet for a disabled patch
  pkt = plants[2].next_round();
  offer(pkt);
  wait_cycles(64);

  // Outside bits on a normal round
  pkt = plants[0].next_round();
  pkt.outcomes[0][127] = 1;
  pkt.outcomes[1][6] = 1;
  pkt.erasures[255] = 1;
  pkt.erasures[qubit(0, 9)] = 1;
  offer(pkt);
  wait_cycles(ROUND_CYCLES);

  // Gap of three rounds while a window of the patch waits at egress
  run_patch(0, 6, 0);
  egress_hold = 1;
  run_patch(0, 3, 0);
  repeat (3) void'(plants[0].next_round());
  run_patch(0, 12, 0, 0, 0);
  egress_hold = 0;
  run_patch(0, 30, 1, 0, 0);
  drain();
  expect_reg(REG_IRQ_STATUS, 32'h3, 32'h3);
  logical_request(0, 0, 0, plants[0].round - 1);
endtask

// STREAMS THAT JUMP IN ROUND NUMBER

// Patch 0 at d = 3 runs a stream from reference 1000 to final round 1008 and, once its windows have
// committed, a stream from reference 0 to final round 8. The second stream's rounds lie below the
// first one's, which a closed stream allows.
task automatic test_stream_restart_backwards();
  configure(0, 1, 0, 3);
  wait_ready();
  plants[0].set_distance(3);
  set_noise(0, 0.01, 0.01);
  plants[0].round = 1000;
  run_patch(0, 9);
  drain();
  plants[0].round = 0;
  run_patch(0, 9);
  drain();
  logical_request(0, 0, 0, 16'd8);
  logical_request(0, 1, 0, 16'd8);
endtask

// Patch 0 at d = 3 closes windows 0 and 1 of an open stream, and the next packet is 2^15 - 1 rounds
// beyond the expected one. That is the largest gap that is accepted: it counts lost rounds,
// discards and is the reference of a new stream, which ends with a final round.
task automatic test_gap_half_range();
  configure(0, 1, 0, 3);
  wait_ready();
  plants[0].set_distance(3);
  set_noise(0, 0.01, 0.01);
  run_patch(0, 10, 0);
  wait_quiet(600);
  plants[0].round += 16'h7FFF;
  run_patch(0, 9, 1, 0, 0);
  drain();
  expect_reg(REG_CNT_LOST_ROUNDS, 32'h7FFF);
  expect_reg(REG_IRQ_STATUS, 32'h2, 32'h3);
  logical_request(0, 1, 0, plants[0].round - 16'd1);
endtask

// WEIGHT UPDATES

task automatic test_weight_update();
  int resp;
  configure(0, 1, 0, 7);
  configure(1, 1, 0, 7);
  wait_ready();
  set_noise(0, 0.002, 0.002);
  set_noise(1, 0.002, 0.002);
  fork
    run_patch(0, 150, 1, 0);
    run_patch(1, 150, 1, ROUND_CYCLES / 2);
    begin
      // Mid-stream updates, placed between rounds
      wait_cycles(20 * ROUND_CYCLES + 100);
      for (int r = 0; r < 7; r++) write_reg(REG_WEIGHT_CMD, weight_word(0, 0, 0, qubit(r, 3), 6));
      write_reg(REG_WEIGHT_CMD, weight_word(0, 1, 1, stab(3, 2), 1));
      write_reg(REG_WEIGHT_CMD, weight_word(0, 1, 1, stab(4, 3), 7));
      wait_cycles(30 * ROUND_CYCLES);
      for (int c = 0; c < 7; c++) write_reg(REG_WEIGHT_CMD, weight_word(1, 1, 0, qubit(2, c), 1));
      write_reg(REG_WEIGHT_CMD, weight_word(1, 0, 1, stab(2, 2), 5));

      // Sixteen pending updates fill the buffer and the seventeenth is refused
      wait_cycles(20 * ROUND_CYCLES);
      for (int k = 0; k < 17; k++)
      axil_write(REG_WEIGHT_CMD, weight_word(0, k % 2, 0, qubit(k % 7, (k / 7) + 1), 3 + k % 4),
                 resp);
      axil_write(REG_WEIGHT_CMD, weight_word(1, 0, 0, qubit(1, 1), 0), resp);
      expect_reg(REG_STATUS, 32'h100, 32'h100);
      write_reg(REG_STATUS, 32'h100);
    end
  join
  drain();
endtask

// DISTANCE CHANGE

task automatic test_distance_change();
  configure(0, 1, 0, 5);
  wait_ready();
  set_noise(0, 0.002, 0.002);
  run_patch(0, 26, 0);
  configure(0, 1, 0, 7);
  run_patch(0, 40, 0, 0, 0);

  // The change lands while a window of the patch is held at egress
  egress_hold = 1;
  wait_cycles(100);
  configure(0, 1, 0, 3);
  run_patch(0, 20, 0, 0, 0);
  egress_hold = 0;
  run_patch(0, 30, 1, 0, 0);
  drain();
endtask

// DISABLE AND ENABLE

task automatic test_disable_enable();
  configure(0, 1, 0, 5);
  configure(1, 1, 0, 5);
  wait_ready();
  set_noise(0, 0.002, 0.002);
  set_noise(1, 0.002, 0.002);
  fork
    run_patch(0, 90, 1, ROUND_CYCLES / 2);
    begin
      run_patch(1, 23, 0);
      configure(1, 0, 0, 5);
      run_patch(1, 15, 0, 0, 0);
      configure(1, 1, 0, 5);
      run_patch(1, 40, 1, 0, 0);
    end
  join
  drain();
endtask

// LOGICAL READOUT

task automatic test_logical_readout();
  int resp;
  bit [15:0] final_round;
  bit [31:0] value;
  configure(0, 1, 0, 5);
  wait_ready();
  set_noise(0, 0.003, 0.003);
  run_patch(0, 40, 0);
  wait_quiet();

  // Request for the final round before it is even sent, with egress held
  egress_hold = 1;
  final_round = plants[0].round;
  value = '0;
  value[LREQ_ROUND_LSB+:16] = final_round;
  value[LREQ_RAW_BIT] = 1;
  write_reg(REG_LOGICAL_REQ, value);
  expect_reg(REG_LOGICAL_RESP, 32'h10, 32'h1F);
  axil_write(REG_LOGICAL_REQ, value, resp);
  send_round(0, 0, 1);
  wait_cycles(2000);
  egress_hold = 0;
  begin
    bit [31:0] resp_value;
    poll_logical(resp_value);
    void'(check_logical_resp(resp_value, "final round requested before it was sent"));
    drain();
  end

  // Answered at once: the X basis on a recent round and an expired one
  logical_request(0, 1, 0, final_round - 3);
  logical_request(0, 0, 1, final_round - 35);
  write_reg(REG_FRAME_CLEAR, 32'h1);
  run_patch(0, 12, 1);
  drain();
  logical_request(0, 1, 1, plants[0].round - 1);
endtask

// MODE CHANGE

task automatic test_mode_change();
  configure(0, 1, 0, 7);
  wait_ready();
  set_noise(0, 0.002, 0.002);
  run_patch(0, 31, 0);
  configure(0, 1, 1, 7);
  run_patch(0, 30, 0, 0, 0);
  configure(0, 1, 0, 7);
  run_patch(0, 45, 1, 0, 0);
  drain();
endtask

// OVERLOAD

// Half of the stabilizers of patch 0 fire for three rounds. Its windows are checked loosely
// until the stream ends, and the next stream is compared with the model again.
task automatic test_overload();
  bit [31:0] value;
  qubit_bits_t frames[NUM_TYPES];
  int base;
  configure(0, 1, 0, 15);
  configure(1, 1, 0, 15);
  wait_ready();
  write_reg(REG_IRQ_ENABLE, 32'hFF);
  set_noise(0, 0.001, 0.001);
  set_noise(1, 0.001, 0.001);
  frame_check.loose[0] = 1;
  base = plants[0].round;
  for (int s = 40; s < 43; s++) plants[0].burst[base+1+s] = 1;
  fork
    run_patch(0, 120, 1, 0);
    run_patch(1, 240, 1, ROUND_CYCLES / 2);
    begin
      wait_cycles(125 * ROUND_CYCLES);
      while (!front_end_idle()) @(negedge clk);
      wait_cycles(8 * ROUND_CYCLES);

      // Overload outcome
      for (int s = 0; s < NUM_TYPES; s++) begin
        int run = 0;
        int worst = 0;
        int failed = 0;
        foreach (frame_check.loose_status[0][s][k]) begin
          if (frame_check.loose_status[0][s][k] == STATUS_FAILED) begin
            run++;
            failed++;
          end else begin
            run = 0;
          end
          if (run > worst) worst = run;
        end
        if (failed == 0) error($sformatf("type %0d: the burst failed no window", s));
        if (worst > 2) error($sformatf("type %0d: %0d failed windows in a row", s, worst));
        if (frame_check.loose_status[0][s].size() == 0 ||
              frame_check.loose_status[0][s][$] != STATUS_OK)
          error($sformatf("type %0d: the stream did not end with a good window", s));
        frames[s] = frame_check.frame[0][s];
      end
      read_reg(REG_CNT_OVERRUNS, value);
      if (value == 0) error("burst raised no overrun");
      read_reg(REG_CNT_FAILED_WINDOWS, value);
      if (value == 0) error("burst failed no window");
      expect_escalations_at_least();
      expect_reg(REG_IRQ_STATUS, 32'h18, 32'h18);
      if (!irq) error("o_irq low after the overrun");

      // A fresh stream on the same patch matches the model again
      model.restart_patch(0, frame_check.last_seq[0][0] + 1, frames);
      frame_check.loose[0] = 0;
      run_patch(0, 80, 1, 0);
    end
  join
  drain();
endtask

// DIRECTED CORNER CASES

// A measurement error in the reference round of a d = 15 stream leaves one event at round 0.
task automatic test_first_packet_error();
  int base;
  configure(0, 1, 0, 15);
  wait_ready();
  plants[0].set_distance(15);
  frame_check.require_corrected = 1;
  base = plants[0].round;
  plants[0].inject_meas[0][base] = 128'(1) << stab(7, 3);
  run_patch(0, 61);
  drain();
  for (int s = 0; s < NUM_TYPES; s++) begin
    if (frame_check.frame[0][s] != 0)
      error($sformatf(
            "type %0d frame holds %s after a measurement error only",
            s,
            frame_check.qubit_list(
                frame_check.frame[0][s]
            )
            ));
    if (frame_check.last_residual[0][s] != 0)
      error($sformatf(
            "type %0d residual %h at the end of the stream", s, frame_check.last_residual[0][s]));
  end
  if (frame_check.stream_ends != 2 || frame_check.logical_failures != 0)
    error($sformatf(
          "%0d stream ends, %0d logical failures",
          frame_check.stream_ends,
          frame_check.logical_failures
          ));
endtask

// Z errors whose X syndrome is exactly the target, each plaquette taken along a diagonal chain to
// the left boundary.
function automatic qubit_bits_t errors_for_syndrome(int d, stab_bits_t target);
  qubit_bits_t errors = '0;
  for (int b = 0; b < 128; b++) begin
    int i = b >> 3;
    int j = plaq_column(0, i, b & 7);
    if (!target[b]) continue;
    while (j > 0) begin
      if (i < d) begin
        errors[qubit(i, j-1)] ^= 1;
        i++;
      end else begin
        errors[qubit(i-1, j-1)] ^= 1;
        i--;
      end
      j--;
    end
  end
  return errors;
endfunction

function automatic int count_status(int p, int stype, int status);
  int n = 0;
  foreach (frame_check.loose_status[p][stype][k])
  n += frame_check.loose_status[p][stype][k] == status;
  return n;
endfunction

// The same 56 X plaquettes change in three rounds of the commit region of window 2, so the net
// syndrome of that region stays and a fold would carry it on. Patch 0 is checked loosely until the
// first good window after its resynchronisation and strictly from there. Patch 1 runs alongside.
// With BURST_START below 15 the burst lies in window 0 only, and the second failure comes from the
// fold. Some 56-plaquette patterns decode within the budget once folded into one round, so that
// variant runs on a seed whose pattern does not.
task automatic test_burst_refail();
  stab_bits_t target = '0;
  stab_bits_t x_plaquettes = plaq_mask(0, 15);
  qubit_bits_t burst;
  bit [31:0] value;
  int base;
  int burst_start = 33;
  int deadline;
  int burst_rounds[3];
  int failed_total = 0;
  int discarded_total = 0;
  int good_total = 0;
  configure(0, 1, 0, 15);
  configure(1, 1, 0, 15);
  wait_ready();
  write_reg(REG_IRQ_ENABLE, 32'hFF);
  set_noise(0, 0.001, 0.001);
  set_noise(1, 0.001, 0.001);

  // Burst pattern
  while (count_bits(
      {128'b0, target}
  ) < 56) begin
    int b = test_rng.below(128);
    if (x_plaquettes[b]) target[b] = 1;
  end
  burst = errors_for_syndrome(15, target);
  if (syndrome(0, 15, burst) != target) error("burst errors do not give the target syndrome");
  void'($value$plusargs("BURST_START=%d", burst_start));

  // A burst in the first window needs a tighter deadline to fail its folded successor as well,
  // because a window alone in the engine keeps the time left to its deadline
  if ($value$plusargs("DEADLINE=%d", deadline)) write_reg(REG_DEADLINE, deadline);
  base = plants[0].round;
  foreach (burst_rounds[k]) begin
    burst_rounds[k] = burst_start + 4 * k;
    plants[0].inject_z[base+1+burst_rounds[k]] = burst;
  end

  frame_check.loose[0] = 1;
  frame_check.reanchor[0] = 1;
  model.keep_packets[0] = 1;
  fork
    run_patch(0, 150, 1, 0);
    run_patch(1, 150, 1, ROUND_CYCLES / 2);
  join
  drain();

  // Failure, resynchronisation and return to good windows
  if (frame_check.loose[0]) error("patch 0 sent no good window after a discard");
  for (int s = 0; s < NUM_TYPES; s++) begin
    int statuses[$] = frame_check.loose_status[0][s];
    int run = 0;
    int worst = 0;
    int last_failed = -1;
    foreach (statuses[k]) begin
      run = (statuses[k] == STATUS_FAILED) ? run + 1 : 0;
      if (run > worst) worst = run;
      if (statuses[k] == STATUS_FAILED) last_failed = k;
    end
    $display("FIGURE type %0d statuses before the new stream %p", s, statuses);
    failed_total += count_status(0, s, STATUS_FAILED);
    discarded_total += count_status(0, s, STATUS_DISCARDED);
    good_total += count_status(0, s, STATUS_OK);
    if (count_status(0, s, STATUS_DISCARDED) != 1)
      error($sformatf(
            "type %0d: %0d discards, expected one", s, count_status(0, s, STATUS_DISCARDED)));
    if (s == 0 && worst != 2)
      error($sformatf("type 0: longest run of failed windows %0d, expected 2", worst));
    if (s == 1 && worst != 0) error($sformatf("type 1: %0d failed windows", worst));
    if (s == 0 && (last_failed < 0 || last_failed + 1 >= statuses.size() ||
                   statuses[last_failed+1] != STATUS_DISCARDED))
      error("type 0: the second failure was not followed by a discard");
    if (statuses.size() != 0 && statuses[$] != STATUS_DISCARDED)
      error($sformatf("type %0d: a window closed between the discard and the new stream", s));
  end
  $display("FIGURE patch 0 restarted from reference round %0d", frame_check.anchor_round[0]);

  // The discard starts after the second failed window, and the reference is the first round
  // received after the failure
  begin
    int failed_index = -1;
    bit [15:0] failed_first;
    bit [15:0] reference = 16'(frame_check.anchor_round[0]);
    foreach (frame_check.loose_status[0][0][k])
    if (frame_check.loose_status[0][0][k] == STATUS_FAILED) failed_index = k;
    if (failed_index >= 0 && failed_index + 1 < frame_check.loose_header[0][0].size() &&
        frame_check.loose_status[0][0][failed_index+1] == STATUS_DISCARDED) begin
      failed_first = frame_check.loose_header[0][0][failed_index][15:0];
      if (frame_check.loose_header[0][0][failed_index+1][15:0] != failed_first + 16'd30)
        error($sformatf(
              "discard starts at round %0d, expected %0d",
              frame_check.loose_header[0][0][failed_index+1][15:0],
              failed_first + 30
              ));
      if (16'(reference - failed_first - 16'd30) >= 16'd30)
        error($sformatf(
              "reference round %0d is not after the failed window at round %0d",
              reference,
              failed_first
              ));
      foreach (model.accepted[0][k])
      if (model.accepted[0][k].round == reference - 16'd1 &&
          model.accepted[0][k].accept_cycle >= frame_check.loose_cycle[0][0][failed_index])
        error($sformatf(
              "round %0d arrived after the failure but was not the reference", reference - 16'd1));
    end
  end

  // Counters and interrupt, against the headers seen on the frame stream
  expect_reg(REG_CNT_OVERRUNS, 32'(failed_total + model.cnt_overruns));
  expect_reg(REG_CNT_FAILED_WINDOWS, 32'(failed_total + discarded_total + model.cnt_failed));
  expect_reg(REG_CNT_COMMITTED_WINDOWS, 32'(good_total + model.cnt_committed));
  expect_reg(REG_CNT_LOST_ROUNDS, 0);
  expect_reg(REG_CNT_RING_OVERFLOWS, 0);
  expect_escalations_at_least();
  expect_reg(REG_IRQ_STATUS, 32'h18, 32'h1F);
  if (!irq) error("o_irq low after the overrun");
endtask

// A weight-7 chain on row 7 of a d = 15 single-round patch needs more than the budget register
// allows. The window must still commit because its budget counts the time left to its deadline.
task automatic test_chain7_single_round();
  qubit_bits_t chain = '0;
  int base;
  configure(0, 1, 1, 15);
  wait_ready();
  plants[0].set_distance(15);
  frame_check.require_corrected = 1;
  for (int c = 4; c <= 10; c++) chain[qubit(7, c)] = 1;
  base = plants[0].round;
  plants[0].inject_z[base+3] = chain;
  run_patch(0, 8);
  drain();
  if (frame_check.clean_points != 2 * 7 || frame_check.logical_failures != 0)
    error($sformatf(
          "%0d clean commits, %0d logical failures",
          frame_check.clean_points,
          frame_check.logical_failures
          ));
endtask

// A Z-basis request for the final round of an old stream, asked after the first window of the
// next stream has committed an X correction on row 0.
task automatic test_logical_after_restart();
  qubit_bits_t row_zero = logical_support(1, 3);
  configure(0, 1, 0, 3);
  wait_ready();
  plants[0].set_distance(3);
  plants[0].round = 0;
  run_patch(0, 51);
  drain();

  // Next stream, reference at round 51 and an X error in its first commit region
  plants[0].inject_x[53] = 256'(1) << qubit(0, 1);
  run_patch(0, 7, 0, 0, 0);
  drain();
  if (^(frame_check.frame[0][1] & row_zero) != 1)
    error("the first window of the new stream left row 0 of the X frame even");

  logical_request(0, 0, 1, 16'd50);
  if (last_logical_resp[LRESP_RESULT_BIT] != 1 || last_logical_resp[LRESP_INVALID_BIT] ||
      last_logical_resp[LRESP_EXPIRED_BIT])
    error($sformatf(
          "round 50 answered %h, expected result 1, valid and not expired", last_logical_resp));
  run_patch(0, 5, 1, 0, 0);
  drain();
endtask

// Distance written to an idle patch between two streams.
task automatic test_distance_between_streams();
  int base;
  configure(0, 1, 0, 15);
  wait_ready();
  plants[0].set_distance(15);
  base = plants[0].round;
  plants[0].inject_z[base+20] = 256'(1) << qubit(7, 7);
  plants[0].inject_x[base+26] = 256'(1) << qubit(3, 12);
  run_patch(0, 40);
  drain();

  configure(0, 1, 0, 5);
  expect_reg(REG_PATCH_ACTIVE, cfg_word(1, 0, 5), 32'hFFF);
  frame_check.require_corrected = 1;
  base = plants[0].round;
  plants[0].inject_z[base+2] = 256'(1) << qubit(2, 4);
  run_patch(0, 30, 1, 0, 0);
  drain();
  if (frame_check.stream_ends != 4 || frame_check.logical_failures != 0)
    error($sformatf(
          "%0d stream ends, %0d logical failures",
          frame_check.stream_ends,
          frame_check.logical_failures
          ));
endtask

// True once the ingress has refused a waiting beat for the given number of cycles in a row.
task automatic wait_ingress_stalled(int cycles, int limit, output bit stalled);
  int run = 0;
  stalled = 0;
  repeat (limit) begin
    @(negedge clk);
    sample_point();
    run = (syn_tvalid && !syn_tready) ? run + 1 : 0;
    if (run >= cycles) begin
      stalled = 1;
      return;
    end
  end
endtask

// Egress is held until the block stops taking packets and the front end has overflowed. Every
// accepted round must still be decoded, and every round the front end lost shows up as a gap.
task automatic test_ingress_backpressure();
  bit stalled;
  bit [31:0] value;
  longint held_cycles;
  for (int p = 0; p < NUM_PATCHES; p++) configure(p, 1, 0, 3);
  wait_ready();
  front_end_drops_allowed = 1;
  for (int p = 0; p < NUM_PATCHES; p++) set_noise(p, 0.002, 0.002);
  fork
    run_patch(0, 150, 1, 0);
    run_patch(1, 150, 1, ROUND_CYCLES / 4);
    run_patch(2, 150, 1, ROUND_CYCLES / 2);
    run_patch(3, 150, 1, 3 * ROUND_CYCLES / 4);
    begin
      wait_cycles(12 * ROUND_CYCLES);
      egress_hold = 1;
      held_cycles = cycle;
      wait_ingress_stalled(2 * ROUND_CYCLES, 90 * ROUND_CYCLES, stalled);
      if (!stalled) error("o_syn_tready never stayed low with egress held");
      while (front_end_dropped < 8 && cycle < held_cycles + 100 * ROUND_CYCLES) @(negedge clk);
      held_cycles = cycle - held_cycles;
      egress_hold = 0;
    end
  join
  drain();
  $display(
      "FIGURE egress held %0d cycles, %0d ingress stall cycles, %0d rounds lost in the front end",
      held_cycles, ingress_stall_cycles, front_end_dropped);
  if (front_end_dropped == 0) error("the front end never overflowed");
  if (model.cnt_lost_rounds != front_end_dropped)
    error($sformatf(
          "gaps add up to %0d rounds, the front end lost %0d",
          model.cnt_lost_rounds,
          front_end_dropped
          ));
  read_reg(REG_CNT_LOST_ROUNDS, value);
  if (value != front_end_dropped)
    error($sformatf("lost-round counter %0d, the front end lost %0d", value, front_end_dropped));
  expect_reg(REG_IRQ_STATUS, 32'h2, 32'h7);
endtask

// The final round waits in the front end behind a stalled ingress while its logical request is
// issued. The answer must wait for the flush window and include its X correction on row 0.
task automatic test_logical_request_held();
  rk_syn_packet final_packet;
  bit [15:0] final_round;
  bit [31:0] value;
  bit [31:0] resp;
  bit stalled = 0;
  configure(0, 1, 0, 5);
  wait_ready();
  plants[0].set_distance(5);
  run_patch(0, 20, 0);
  wait_quiet();

  // Fill the block with egress held
  egress_hold  = 1;
  back_to_back = 1;
  for (int k = 0; k < 2000 && !stalled; k++) begin
    offer(plants[0].next_round());
    while (front_end.size() > 1) @(negedge clk);
    if (!syn_tready) wait_ingress_stalled(ROUND_CYCLES, ROUND_CYCLES + 1, stalled);
  end
  if (!stalled) error("o_syn_tready never stayed low with egress held");

  // Final round with a late X error on row 0
  final_round = plants[0].round;
  plants[0].inject_x[final_round] = 256'(1) << qubit(0, 2);
  final_packet = plants[0].next_round(0, 1);
  offer(final_packet);
  wait_cycles(16);

  value = '0;
  value[LREQ_RAW_BIT] = 1;
  value[LREQ_ROUND_LSB+:16] = final_round;
  if (syn_tready || final_packet.accept_cycle != 0)
    error("the final packet was not held in the front end when the request was issued");
  write_reg(REG_LOGICAL_REQ, value);
  wait_cycles(2000);
  expect_reg(REG_LOGICAL_RESP, 32'h10, 32'h11);
  if (final_packet.accept_cycle != 0) error("the final packet was taken while egress was held");

  egress_hold = 0;
  poll_logical(resp);
  if (final_packet.accept_cycle == 0) error("logical response before the final packet was taken");
  void'(check_logical_resp(resp, "final round held in the front end"));
  if (resp[LRESP_RESULT_BIT] != 0)
    error($sformatf("logical response %h does not include the flush correction", resp));
  drain();
endtask

// Weight updates on an idle patch hold their slots until its first window close.
task automatic test_idle_weight_buffer();
  int resp;
  configure(0, 1, 0, 5);
  wait_ready();
  set_noise(0, 0.004, 0.004);
  write_random_weights(0, 5, 16);
  axil_write(REG_WEIGHT_CMD, weight_word(0, 0, 0, qubit(1, 1), 5), resp);
  if (resp != RESP_SLVERR) error($sformatf("17th idle weight update answered %0d", resp));
  expect_reg(REG_STATUS, 32'h100, 32'h100);
  write_reg(REG_STATUS, 32'h100);
  fork
    run_patch(0, 60);
    begin

      // The buffer is free again once both lanes have taken the first window
      while (model.seq[0] == 0 || model.weight_slots_sealed(0) != 0) @(negedge clk);
      wait_cycles(100);
      write_random_weights(0, 5, 16);
    end
  join
  drain();
endtask

`include "tb_top_threshold.svh"

// DISPATCH

`RK_TEST("smoke_d3", test_smoke_d3())
`RK_TEST("window_d5", test_window(5, 80))
`RK_TEST("window_d15", test_window(15, 120))
`RK_TEST("single_round_d5_exhaustive", test_exhaustive_d5())
`RK_TEST("weight7_d15", test_weight7())
`RK_TEST("four_patch_d15", test_four_patch(150))
`RK_TEST("four_patch_d15_long", test_four_patch_long())
`RK_TEST("erasure_d7", test_erasure_d7())
`RK_TEST("threshold", test_threshold())
`RK_TEST("mixed_patches", test_mixed_patches())
`RK_TEST("random_weights_d9", test_random_weights())
`RK_TEST("reconfigure_storm", test_reconfigure_storm())
`RK_TEST("registers", test_registers())
`RK_TEST("reset_traffic", test_reset_traffic())
`RK_TEST("backpressure", test_backpressure())
`RK_TEST("gap_late_short", test_gap_late_short())
`RK_TEST("stream_restart_backwards_d3", test_stream_restart_backwards())
`RK_TEST("gap_half_range_d3", test_gap_half_range())
`RK_TEST("weight_update", test_weight_update())
`RK_TEST("distance_change", test_distance_change())
`RK_TEST("disable_enable", test_disable_enable())
`RK_TEST("logical_readout", test_logical_readout())
`RK_TEST("mode_change", test_mode_change())
`RK_TEST("overload_burst", begin test_overload(); finish_test(0); end)
`RK_TEST("first_packet_error_d15", test_first_packet_error())
`RK_TEST("burst_refail_d15", begin test_burst_refail(); finish_test(0); end)
`RK_TEST("chain7_single_round_d15", test_chain7_single_round())
`RK_TEST("logical_after_restart_d3", test_logical_after_restart())
`RK_TEST("distance_between_streams", test_distance_between_streams())
`RK_TEST("ingress_backpressure", test_ingress_backpressure())
`RK_TEST("logical_request_held", test_logical_request_held())
`RK_TEST("idle_weight_buffer", test_idle_weight_buffer())
