`timescale 1ns / 100ps

module tb_top;
  import rk_pkg::*;
  import rk_regs_pkg::*;
  import rk_ref_model_pkg::*;
  import rk_tb_env_pkg::*;

  localparam int FRONT_END_DEPTH = 8;
  localparam int ROUND_CYCLES = 384;
  localparam int RESP_OKAY = 0;
  localparam int RESP_SLVERR = 2;

  // CLOCK AND RESET

  logic   clk = 0;
  logic   rst_n = 0;
  longint cycle = 0;
  longint stats_clear_cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT

  logic syn_tvalid = 0;
  logic syn_tready;
  logic [SYN_DATA_W-1:0] syn_tdata = '0;
  logic syn_tlast = 0;
  logic [SYN_USER_W-1:0] syn_tuser = '0;
  logic frm_tvalid;
  logic frm_tready = 0;
  logic [FRM_DATA_W-1:0] frm_tdata;
  logic frm_tlast;
  logic axil_awvalid = 0;
  logic axil_awready;
  logic [AXIL_ADDR_W-1:0] axil_awaddr = '0;
  logic axil_wvalid = 0;
  logic axil_wready;
  logic [AXIL_DATA_W-1:0] axil_wdata = '0;
  logic [3:0] axil_wstrb = '0;
  logic axil_bvalid;
  logic axil_bready = 0;
  logic [1:0] axil_bresp;
  logic axil_arvalid = 0;
  logic axil_arready;
  logic [AXIL_ADDR_W-1:0] axil_araddr = '0;
  logic axil_rvalid;
  logic axil_rready = 0;
  logic [AXIL_DATA_W-1:0] axil_rdata;
  logic [1:0] axil_rresp;
  logic irq;

  rk_scd_top dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_syn_tvalid  (syn_tvalid),
      .o_syn_tready  (syn_tready),
      .i_syn_tdata   (syn_tdata),
      .i_syn_tlast   (syn_tlast),
      .i_syn_tuser   (syn_tuser),
      .o_frm_tvalid  (frm_tvalid),
      .i_frm_tready  (frm_tready),
      .o_frm_tdata   (frm_tdata),
      .o_frm_tlast   (frm_tlast),
      .i_axil_awvalid(axil_awvalid),
      .o_axil_awready(axil_awready),
      .i_axil_awaddr (axil_awaddr),
      .i_axil_awprot (3'b000),
      .i_axil_wvalid (axil_wvalid),
      .o_axil_wready (axil_wready),
      .i_axil_wdata  (axil_wdata),
      .i_axil_wstrb  (axil_wstrb),
      .o_axil_bvalid (axil_bvalid),
      .i_axil_bready (axil_bready),
      .o_axil_bresp  (axil_bresp),
      .i_axil_arvalid(axil_arvalid),
      .o_axil_arready(axil_arready),
      .i_axil_araddr (axil_araddr),
      .i_axil_arprot (3'b000),
      .o_axil_rvalid (axil_rvalid),
      .i_axil_rready (axil_rready),
      .o_axil_rdata  (axil_rdata),
      .o_axil_rresp  (axil_rresp),
      .o_irq         (irq)
  );

  // ENVIRONMENT

  string test_name;
  int seed = 1;
  longint watchdog_cycles = 2_000_000;
  rk_block_model model;
  rk_block_model shadow;  // stands in for the design when +SELFCHECK is given
  bit selfcheck;
  bit verbose;
  rk_plant_log plant_log;
  rk_plant plants[NUM_PATCHES];
  rk_frame_checker frame_check;
  rk_rng egress_rng;
  rk_rng test_rng;
  int check_errors;
  string check_messages[$];

  // Drivers sample at posedge minus one unit and drive at negedge, so both see settled signals.
  task automatic sample_point();
    #4;
  endtask

  function automatic void error(string message);
    check_errors++;
    if (check_messages.size() < 50) check_messages.push_back(message);
    $display("[%0t] ERROR %s", $time, message);
  endfunction

  // FRONT END

  rk_syn_packet front_end[$];
  rk_syn_packet in_flight;
  int in_flight_beat;
  int front_end_dropped;
  bit back_to_back;
  bit front_end_drops_allowed;
  longint packet_count;
  longint ingress_stall_cycles;
  longint packets_accepted;

  task automatic offer(rk_syn_packet pkt);
    if (back_to_back) begin
      while (front_end.size() >= FRONT_END_DEPTH) @(negedge clk);
    end else if (front_end.size() >= FRONT_END_DEPTH) begin
      front_end_dropped++;
      return;
    end
    pkt.id = packet_count++;
    front_end.push_back(pkt);
  endtask

  function automatic int queued_for(int p);
    int n = 0;
    foreach (front_end[k]) n += front_end[k].patch == p;
    return n;
  endfunction

  function automatic bit front_end_idle();
    return front_end.size() == 0 && in_flight == null;
  endfunction

  initial begin : ingress_driver
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        in_flight  = null;
        syn_tvalid = 0;
        syn_tlast  = 0;
      end else begin
        if (in_flight == null && front_end.size() != 0) begin
          in_flight = front_end.pop_front();
          in_flight_beat = 0;
        end
        if (in_flight != null) begin
          syn_tvalid = 1;
          syn_tdata  = in_flight.beat_data(in_flight_beat % 8);
          syn_tlast  = in_flight_beat == in_flight.beats - 1;
          syn_tuser  = in_flight.user();
        end else begin
          syn_tvalid = 0;
          syn_tlast  = 0;
        end
      end
      sample_point();
      if (rst_n && syn_tvalid && !syn_tready) ingress_stall_cycles++;
      if (rst_n && in_flight != null && syn_tvalid && (syn_tready || selfcheck)) begin
        if (in_flight_beat == 0) in_flight.first_cycle = cycle;
        if (syn_tlast) begin
          in_flight.accept_cycle = cycle;
          if (verbose)
            $display(
                "[%0d] in  patch %0d round %0d beats %0d final %0d X %h Z %h E %h",
                cycle,
                in_flight.patch,
                in_flight.round,
                in_flight.beats,
                in_flight.final_round,
                in_flight.outcomes[0],
                in_flight.outcomes[1],
                in_flight.erasures
            );
          deliver_packet(in_flight);
          if (selfcheck) shadow.accept_packet(in_flight);
          packets_accepted++;
          in_flight = null;
        end else begin
          in_flight_beat++;
        end
      end
    end
  end

  // FRAME CONSUMER

  int egress_stall_percent;
  bit egress_hold;
  bit egress_ready_in_reset;  // TREADY high through reset
  longint egress_grant_cycle = -1;  // one ready cycle through a hold
  bit [31:0] egress_words[$];

  // Self-check mode answers each closed window from the shadow model a fixed time after its close.
  initial begin : shadow_egress
    wait (shadow != null);
    if (selfcheck) begin
      forever begin
        @(negedge clk);
        for (int p = 0; p < NUM_PATCHES; p++)
        for (int s = 0; s < NUM_TYPES; s++) begin
          rk_job job;
          rk_update_exp exp;
          bit [31:0] words[$];
          if (!shadow.has_job(p, s) || !rst_n || egress_hold) continue;
          job = shadow.peek_job(p, s);
          if (job.close_cycle >= 0 && cycle < job.close_cycle + 300) continue;
          exp = shadow.next_update(p, s, STATUS_OK);
          words.delete();
          words.push_back(exp.header());
          for (int q = 0; q < 256; q++) if (exp.toggles[q]) words.push_back(32'(q));
          void'(frame_check.check_packet(words, cycle));
        end
      end
    end
  end

  initial begin : frame_consumer
    bit last_valid = 0;
    bit last_ready = 0;
    bit [31:0] last_data;
    bit last_last;
    forever begin
      @(negedge clk);
      frm_tready = rst_n ? (!egress_hold || cycle == egress_grant_cycle) &&
          (egress_stall_percent == 0 || egress_rng.below(100) >= egress_stall_percent) :
          egress_ready_in_reset;
      sample_point();
      if (selfcheck) begin
        if (rst_n) frame_cycle_done(cycle);
        continue;
      end
      if (!rst_n) begin
        egress_words.delete();
        last_valid = 0;
        continue;
      end
      if (last_valid && !last_ready) begin
        if (!frm_tvalid) error("o_frm_tvalid dropped before the handshake");
        else if (frm_tdata !== last_data || frm_tlast !== last_last)
          error("frame payload changed while stalled");
      end
      if (frm_tvalid && frm_tready) begin
        if (egress_words.size() == 0) note_header_handshake(frm_tdata, cycle);
        egress_words.push_back(frm_tdata);
        if (frm_tlast) begin
          if (verbose) $display("[%0d] out %p", cycle, egress_words);
          void'(frame_check.check_packet(egress_words, cycle));
          note_update(egress_words, cycle);
          egress_words.delete();
        end
      end
      frame_cycle_done(cycle);
      last_valid = frm_tvalid;
      last_ready = frm_tready;
      last_data  = frm_tdata;
      last_last  = frm_tlast;
    end
  end

  // Frame clears and the logical request after the update packets of the cycle
  function automatic void frame_cycle_done(longint at);
    model.frame_tick(at);
    alternate_tick(at);
  endfunction

  // HOST BFM

  // Applies a write to the model at the cycle the block takes it and returns the expected response.
  function automatic int host_write_effect(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
    int held_resp;
    if (selfcheck) void'(apply_write(shadow, addr, data, strb));
    if (hold_tracked_write(addr, data, strb, held_resp)) return held_resp;
    alternate_write(addr, data, strb);
    return apply_write(model, addr, data, strb);
  endfunction

  function automatic bit is_mapped(bit [11:0] addr);
    bit [11:0] word = {addr[11:2], 2'b00};
    if (word >= REG_PATCH_CFG && word < REG_PATCH_ACTIVE + 16) return 1;
    if (word >= REG_CNT_DEFECTS_X && word <= REG_CNT_OUTSIDE_BITS) return 1;
    if (word >= REG_HIST_BASE && word < REG_HIST_BASE + 4 * HIST_BINS) return 1;
    return word inside {REG_ID, REG_VERSION, REG_STATUS, REG_IRQ_STATUS, REG_IRQ_ENABLE,
                        REG_BUDGET_X, REG_BUDGET_Z, REG_DEADLINE, REG_FRAME_CLEAR, REG_STATS_CLEAR,
                        REG_WEIGHT_CMD, REG_LOGICAL_REQ, REG_LOGICAL_RESP, REG_FRAME_ADDR,
                        REG_FRAME_DATA};
  endfunction

  // BUDGET_X, BUDGET_Z and DEADLINE as written, each in force from H + 2. A reset puts back the
  // reset values from the cycle after its first one, and the entries stay in the order taken.
  typedef struct {
    longint from;
    bit [11:0] word;
    int value;
  } limit_write_t;

  limit_write_t limit_writes[$];
  bit limits_in_reset;

  function automatic void note_limit_write(bit [11:0] word, int value, longint from);
    limit_writes.push_back('{from, word, value});
  endfunction

  function automatic int limit_in_force(bit [11:0] word, longint at);
    int value = (word == REG_DEADLINE) ? 1440 : 200;
    foreach (limit_writes[k])
    if (limit_writes[k].word == word && limit_writes[k].from <= at) value = limit_writes[k].value;
    return value;
  endfunction

  always @(posedge clk) begin
    if (!rst_n && !limits_in_reset) begin
      note_limit_write(REG_BUDGET_X, 200, cycle + 1);
      note_limit_write(REG_BUDGET_Z, 200, cycle + 1);
      note_limit_write(REG_DEADLINE, 1440, cycle + 1);
    end
    limits_in_reset = !rst_n;
  end

  // Address bits [1:0] are ignored. A partial strobe or a read-only target takes nothing.
  // A write that the model takes ahead of its handshake is given its H in taken.
  function automatic int apply_write(rk_block_model target, bit [11:0] addr, bit [31:0] data,
                                     bit [3:0] strb, longint taken = -1);
    bit [11:0] word = {addr[11:2], 2'b00};
    if (!is_mapped(word)) return RESP_SLVERR;
    if (strb != 4'hF) return RESP_OKAY;
    if (word >= REG_PATCH_CFG && word < REG_PATCH_CFG + 16)
      return target.write_patch_cfg((word - REG_PATCH_CFG) >> 2, data, (taken < 0) ? cycle : taken);
    case (word)
      REG_WEIGHT_CMD: return target.write_weight(data, cycle);
      REG_BUDGET_X, REG_BUDGET_Z: begin
        if (target == model) note_limit_write(word, data[15:0], cycle + 2);
        return RESP_OKAY;
      end
      REG_DEADLINE: begin
        if (target == model) begin
          frame_check.write_deadline(data[15:0], cycle);
          note_limit_write(word, data[15:0], cycle + 2);
        end
        return RESP_OKAY;
      end
      REG_FRAME_CLEAR: begin
        if (target == shadow) target.frame_clear(data[3:0]);
        else target.write_frame_clear(data[3:0], cycle);
        return RESP_OKAY;
      end
      REG_STATS_CLEAR: begin
        if (data[0] && target == model) begin
          model.clear_counters();
          frame_check.clear_latencies(cycle);
          stats_clear_cycle = cycle;
        end
        return RESP_OKAY;
      end
      REG_LOGICAL_REQ: return target.write_logical(data, cycle);
      default: return RESP_OKAY;
    endcase
  endfunction

  task automatic axil_write(input bit [11:0] addr, input bit [31:0] data, output int resp,
                            input bit [3:0] strb = 4'hF, input bit check = 1);
    bit aw_done = 0;
    bit w_done = 0;
    int expected;
    if (selfcheck) begin
      @(negedge clk);
      resp = host_write_effect(addr, data, strb);
      if (resp == RESP_EITHER) resp = response_expected(resp, RESP_OKAY);
      wait_cycles(4);
      return;
    end
    @(negedge clk);
    axil_awvalid = 1;
    axil_awaddr  = addr;
    axil_wvalid  = 1;
    axil_wdata   = data;
    axil_wstrb   = strb;
    forever begin
      sample_point();
      if (axil_awvalid && axil_awready) aw_done = 1;
      if (axil_wvalid && axil_wready) w_done = 1;
      if (aw_done && w_done) expected = host_write_effect(addr, data, strb);
      @(negedge clk);
      if (aw_done) axil_awvalid = 0;
      if (w_done) axil_wvalid = 0;
      if (aw_done && w_done) break;
    end
    axil_bready = 1;
    forever begin
      sample_point();
      if (axil_bvalid) break;
      @(negedge clk);
    end
    resp = axil_bresp;
    @(negedge clk);
    axil_bready = 0;
    expected = response_expected(expected, resp);
    if (check && expected >= 0 && resp != expected)
      error($sformatf("write %03h = %08h: response %0d, expected %0d", addr, data, resp, expected));
  endtask

  task automatic axil_read(input bit [11:0] addr, output bit [31:0] data, output int resp);
    if (selfcheck) begin
      wait_cycles(2);
      data = 0;
      resp = RESP_OKAY;
      return;
    end
    @(negedge clk);
    axil_arvalid = 1;
    axil_araddr  = addr;
    forever begin
      sample_point();
      if (axil_arready) break;
      @(negedge clk);
    end
    @(negedge clk);
    axil_arvalid = 0;
    axil_rready  = 1;
    forever begin
      sample_point();
      if (axil_rvalid) break;
      @(negedge clk);
    end
    data = axil_rdata;
    resp = axil_rresp;
    @(negedge clk);
    axil_rready = 0;
  endtask

  task automatic write_reg(bit [11:0] addr, bit [31:0] data);
    int resp;
    axil_write(addr, data, resp);
  endtask

  task automatic read_reg(input bit [11:0] addr, output bit [31:0] data);
    int resp;
    axil_read(addr, data, resp);
    if (resp != RESP_OKAY) error($sformatf("read %03h: response %0d", addr, resp));
  endtask

  task automatic expect_reg(bit [11:0] addr, bit [31:0] expected, bit [31:0] mask = '1);
    bit [31:0] data;
    if (selfcheck) return;
    read_reg(addr, data);
    if ((data & mask) != (expected & mask))
      error($sformatf(
            "register %03h reads %08h, expected %08h (mask %08h)", addr, data, expected, mask));
  endtask

  function automatic bit [31:0] cfg_word(bit enable, bit single_round, int distance,
                                         bit predecoder = 0, int radius = 0, int basis = 0);
    bit [31:0] value = '0;
    value[CFG_ENABLE_BIT] = enable;
    value[CFG_SINGLE_ROUND_BIT] = single_round;
    value[CFG_PREDECODER_BIT] = predecoder;
    value[CFG_DISTANCE_LSB+:4] = distance[3:0];
    value[CFG_RADIUS_LSB+:4] = radius[3:0];
    value[CFG_BASIS_LSB+:2] = basis[1:0];
    return value;
  endfunction

  // Patches named by +PREDECODER (hex mask) run the predecoder in every configuration they are given.
  bit [NUM_PATCHES-1:0] predecoder_patches;

  // A write to a patch without an open stream is sure to be in force only for a packet whose first
  // beat comes 6 or more cycles after the write's handshake, so the test's next packet waits.
  localparam int IDLE_WRITE_MARGIN = 4;

  task automatic configure(int p, bit enable, bit single_round, int distance, bit predecoder = 0,
                           int radius = 0, int basis = 0);
    bit idle = !model.stream_open[p];
    write_reg(REG_PATCH_CFG + 12'(4 * p), cfg_word(
              enable, single_round, distance, predecoder || predecoder_patches[p], radius, basis));
    if (idle) wait_cycles(IDLE_WRITE_MARGIN);
  endtask

  function automatic bit [31:0] weight_word(int p, int stype, bit is_time, int location,
                                            int weight);
    bit [31:0] value = '0;
    value[2:0] = weight[2:0];
    value[15:8] = location[7:0];
    value[WCMD_KIND_BIT] = is_time;
    value[WCMD_TYPE_BIT] = stype[0];
    value[WCMD_PATCH_LSB+:2] = p[1:0];
    return value;
  endfunction

  // RESET

  task automatic apply_reset(int cycles = 8);
    @(negedge clk);
    rst_n = 0;
    repeat (cycles) @(negedge clk);
    model.reset();
    shadow.reset();
    frame_check.reset_latencies();
    rst_n = 1;
    stats_clear_cycle = cycle;
  endtask

  task automatic wait_ready(int limit = 6000);
    bit [31:0] status;
    if (selfcheck) return;
    repeat (limit / 16) begin
      read_reg(REG_STATUS, status);
      if (status[STATUS_READY_BIT]) return;
      repeat (10) @(negedge clk);
    end
    error("STATUS.ready never rose");
  endtask

  // ROUND GENERATION

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // Rounds follow the distance in force. A new stream after a distance change is then measured on
  // the new lattice.
  task automatic send_round(int p, bit quiet = 0, bit final_round = 0);
    rk_syn_packet pkt;
    plants[p].set_distance(model.cfg_active[p].distance);
    pkt = plants[p].next_round(quiet, final_round);

    // Back-to-back patches take turns, one queued round each
    if (back_to_back) while (queued_for(p) != 0) @(negedge clk);
    offer(pkt);
  endtask

  task automatic run_patch(int p, int rounds, bit final_at_end = 1, int phase = 0,
                           bit quiet_first = 1);
    wait_cycles(phase);
    for (int k = 0; k < rounds; k++) begin
      send_round(p, quiet_first && k == 0, final_at_end && k == rounds - 1);
      if (!back_to_back) wait_cycles(ROUND_CYCLES);
    end
  endtask

  // Patches take turns within one round period in the staggered pattern, a quarter of a round
  // apart. In the together pattern every patch's packet is queued in the same cycle, patch 0 first,
  // so each first beat follows the previous TLAST as a front end that reads every patch at once.
  bit arrival_together;  // +ARRIVAL=together, default staggered

  task automatic run_four_patches(int rounds);
    if (!arrival_together) begin
      fork
        run_patch(0, rounds, 1, 0);
        run_patch(1, rounds, 1, ROUND_CYCLES / 4);
        run_patch(2, rounds, 1, ROUND_CYCLES / 2);
        run_patch(3, rounds, 1, 3 * ROUND_CYCLES / 4);
      join
      return;
    end
    for (int k = 0; k < rounds; k++) begin
      for (int p = 0; p < NUM_PATCHES; p++) send_round(p, k == 0, k == rounds - 1);
      wait_cycles(ROUND_CYCLES);
    end
  endtask

  // Waits until every closed window has left the block and the front end is empty.
  task automatic drain(int limit = 400_000);
    int waited = 0;
    while (waited < limit && !(front_end_idle() && model.total_pending_jobs() == 0 &&
                               egress_words.size() == 0)) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= limit)
      error($sformatf(
            "%0d closed windows never left the block (front end idle %0d)",
            model.total_pending_jobs(),
            front_end_idle()
            ));
    wait_cycles(64);
  endtask

  // Host writes are placed well between rounds so that they never meet a window close.
  task automatic wait_quiet(int margin = 96);
    while (!front_end_idle()) @(negedge clk);
    wait_cycles(margin);
  endtask

  // COUNTERS

  task automatic check_counters();
    bit [31:0] value;
    bit [31:0] total;
    bit [31:0] engine_x;
    bit [31:0] engine_z;
    int late = 0;
    longint elapsed;

    expect_reg(REG_CNT_DROPPED_PACKETS, 32'(model.cnt_dropped));
    expect_reg(REG_CNT_LOST_ROUNDS, 32'(model.cnt_lost_rounds));
    expect_reg(REG_CNT_OUTSIDE_BITS, 32'(model.cnt_outside_bits));
    expect_reg(REG_CNT_COMMITTED_WINDOWS, 32'(model.cnt_committed));
    expect_reg(REG_CNT_DEFECTS_X, 32'(model.cnt_defects[0]));
    expect_reg(REG_CNT_DEFECTS_Z, 32'(model.cnt_defects[1]));
    if (model.free_windows == 0) begin
      expect_reg(REG_CNT_ESCALATIONS_X, 32'(model.cnt_escalations[0]));
      expect_reg(REG_CNT_ESCALATIONS_Z, 32'(model.cnt_escalations[1]));
    end else begin
      $display("FIGURE %0d windows decoded from a free cut, escalations bounded from below",
               model.free_windows);
      expect_escalations_at_least();
    end
    expect_reg(REG_CNT_FAILED_WINDOWS, 32'(model.cnt_failed));
    expect_reg(REG_CNT_OVERRUNS, 32'(model.cnt_overruns));
    expect_reg(REG_CNT_RING_OVERFLOWS, 32'(model.cnt_ring_overflows));

    // Late windows and histogram, against the deadline in force at each TLAST
    foreach (frame_check.latencies[k])
      if (frame_check.latencies[k] > frame_check.latency_deadlines[k]) late++;
    read_reg(REG_CNT_LATE_WINDOWS, value);
    if (value != late) error($sformatf("late windows %0d, expected %0d", value, late));
    for (int bin = 0; bin < HIST_BINS; bin++) begin
      int count = 0;
      foreach (frame_check.latencies[k]) begin
        longint bin_of = frame_check.latencies[k] / 128;
        if (bin_of > HIST_BINS - 1) bin_of = HIST_BINS - 1;
        count += bin_of == bin;
      end
      read_reg(REG_HIST_BASE + 12'(4 * bin), value);
      if (value != count)
        error($sformatf("histogram bin %0d holds %0d, expected %0d", bin, value, count));
    end

    // Cycle counters, the engine counts read first because they run while the total is read
    read_reg(REG_CNT_ENGINE_CYCLES_X, engine_x);
    read_reg(REG_CNT_ENGINE_CYCLES_Z, engine_z);
    read_reg(REG_CNT_TOTAL_CYCLES, total);
    elapsed = cycle - stats_clear_cycle;
    if (total + 64 < elapsed || total > elapsed + 64)
      error($sformatf("total cycles %0d, expected about %0d", total, elapsed));
    if (engine_x > total || engine_z > total)
      error($sformatf("engine cycles %0d/%0d exceed total %0d", engine_x, engine_z, total));
    $display("FIGURE engine duty X %0.2f%% Z %0.2f%% of %0d cycles",
             100.0 * engine_x / (total ? total : 1), 100.0 * engine_z / (total ? total : 1), total);
  endtask

  // RESULTS

  bit finished;

  task automatic finish_test(bit counters = 1);
    real mean;
    longint max;
    longint p999;
    if (finished) return;
    finished = 1;
    if (counters && !selfcheck) check_counters();
    latency_figures(frame_check.latencies, mean, max, p999);
    $display("FIGURE windows %0d, residual checks %0d, stream ends %0d, logical failures %0d",
             frame_check.windows_checked, frame_check.residual_checks, frame_check.stream_ends,
             frame_check.logical_failures);
    $display("FIGURE latency mean %0.1f max %0d p99.9 %0d cycles over %0d windows", mean, max,
             p999, frame_check.latencies.size());
    $display("FIGURE windows late by one window %0d, by two %0d", frame_check.windows_late_one,
             frame_check.windows_late_two);
    $display("FIGURE packets %0d accepted, %0d dropped by the front end, %0d stall cycles",
             packets_accepted, front_end_dropped, ingress_stall_cycles);
    if (model.idle_free_placements != 0)
      $display(
          "FIGURE PATCH_CFG writes to an idle patch where the order is free: %0d",
          model.idle_free_placements
      );
    if (front_end_dropped != 0 && !front_end_drops_allowed)
      error($sformatf("front end dropped %0d rounds", front_end_dropped));
    foreach (model.errors[k]) error({"model: ", model.errors[k]});
    if (frame_check.mismatches != 0)
      error($sformatf("%0d mismatches against the model", frame_check.mismatches));
    if (check_errors == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
      return;
    end
    $display("TEST FAILED %s: %0d errors", test_name, check_errors);
    foreach (check_messages[k]) $display("  %s", check_messages[k]);
    $fatal(1, "TEST FAILED %s", test_name);
  endtask

  // TESTS

  // TEST PROCESSES
  // Every test runs in a process of its own, started by name. Verilator inlines tasks into the
  // process that calls them, and one process that called every test grew too large for the C++
  // compiler to build in reasonable time.
  bit test_go;
  bit test_known;
  bit test_done;

`define RK_TEST(NAME, CALL) \
  initial begin \
    wait (test_go); \
    if (test_name == NAME) begin \
      test_known = 1'b1; \
      CALL; \
      test_done = 1'b1; \
    end \
  end

  `include "tb_top_tests.svh"
  `include "tb_top_tests_predecoder.svh"
  `include "tb_top_tests_errors.svh"
  `include "tb_top_tests_host.svh"
  `include "tb_top_tests_meet.svh"
  `include "tb_top_tests_budget.svh"
  `include "tb_top_tests_model.svh"
  `include "tb_top_tests_race.svh"
  `include "tb_top_tests_start.svh"
  `include "tb_top_tests_prepared.svh"
  `include "tb_top_tests_prepared_meet.svh"
  `include "tb_top_tests_flush_reference.svh"
  `include "tb_top_tests_lost.svh"
  `include "tb_top_tests_weights.svh"
  `include "tb_top_cover.svh"

  initial begin : main
    longint dump_fd = 0;
    string  dump_name;
    string  arrival;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke_d3";
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
    void'($value$plusargs("PREDECODER=%h", predecoder_patches));
    if ($value$plusargs("ARRIVAL=%s", arrival)) begin
      arrival_together = arrival == "together";
      if (arrival != "together" && arrival != "staggered")
        error($sformatf("unknown arrival pattern %s", arrival));
    end
    selfcheck = $test$plusargs("SELFCHECK");
    verbose = $test$plusargs("VERBOSE");
    model = new();
    shadow = new();
    model.verbose = $test$plusargs("VERBOSE");
    plant_log = new();
    frame_check = new(model, plant_log);
    if ($value$plusargs("DUMP=%s", dump_name)) begin
      dump_fd = $fopen(dump_name, "w");
      plant_log.fd = dump_fd;
      frame_check.fd = dump_fd;
    end
    for (int p = 0; p < NUM_PATCHES; p++) plants[p] = new(p, seed * 16 + p, plant_log);
    egress_rng = new(seed * 16 + 8);
    test_rng   = new(seed * 16 + 9);
    $display("TEST %s seed %0d", test_name, seed);
    apply_reset();
    test_go = 1'b1;
    @(negedge clk);
    if (!test_known) error($sformatf("unknown test %s", test_name));
    else wait (test_done);
    finish_test();
  end

  initial begin : watchdog
    wait (cycle > watchdog_cycles);
    $display("TEST FAILED %s: watchdog at %0d cycles, %0d windows pending", test_name, cycle,
             model.total_pending_jobs());
    foreach (check_messages[k]) $display("  %s", check_messages[k]);
    $fatal(1, "watchdog");
  end

  // PORT ASSERTIONS

  a_frm_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   frm_tvalid && !frm_tready |=> frm_tvalid && $stable(
      frm_tdata
  ) && $stable(
      frm_tlast
  ));

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   axil_bvalid && !axil_bready |=> axil_bvalid && $stable(
      axil_bresp
  ));

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   axil_rvalid && !axil_rready |=> axil_rvalid && $stable(
      axil_rdata
  ) && $stable(
      axil_rresp
  ));

  a_reset_idle :
  assert property (@(posedge clk) !rst_n |-> !syn_tready && !axil_awready && !axil_wready &&
                   !axil_arready && !frm_tvalid && !axil_bvalid && !axil_rvalid && !irq);

endmodule
