module tb_host_regs;
  import rk_pkg::*;
  import rk_regs_pkg::*;

  localparam int SEED = 20251;
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam longint COUNT_MAX = 64'hFFFF_FFFF;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // DUT PORTS
  logic awvalid, awready, wvalid, wready, bvalid, bready, arvalid, arready, rvalid, rready;
  logic awready_raw, wready_raw, arready_raw;
  logic [AXIL_ADDR_W-1:0] awaddr, araddr;
  logic [AXIL_DATA_W-1:0] wdata, rdata;
  logic [3:0] wstrb;
  logic [1:0] bresp, rresp;
  logic irq;
  logic wcmd_valid, wcmd_ready, wcmd_done, wcmd_error;
  wcmd_t wcmd;
  patch_cfg_t [NUM_PATCHES-1:0] active_cfg, pending_cfg;
  logic [NUM_TYPES-1:0][TIME_W-1:0] budget;
  logic [TIME_W-1:0] deadline;
  logic frame_wake;
  logic clear_valid, clear_ready;
  logic [NUM_PATCHES-1:0] clear_patches;
  logic lreq_valid, lreq_ready, lresp_valid;
  logical_req_t lreq;
  logical_resp_t lresp;
  logic ready;
  stat_events_t events;
  frame_addr_t frame_addr;
  logic [AXIL_DATA_W-1:0] frame_data = '0;

  // The frame unit is stood in for by a register of a pattern of the address it is given. Its clock
  // runs in the cycle after a wake, as behind the frame's clock gate, and in a gated cycle the
  // register takes the inverse pattern, so that a word loaded from a gated cycle is caught.
  logic frame_clock_on = 1'b1;

  always @(posedge clk) begin
    if (frame_clock_on)
      frame_data <= {frame_addr, ~frame_addr, frame_addr, ~frame_addr, frame_addr, 2'b10};
    else frame_data <= ~{frame_addr, ~frame_addr, frame_addr, ~frame_addr, frame_addr, 2'b10};
    frame_clock_on <= !rst_n || frame_wake;
  end

  // The top ANDs the readies with the reset at the block pins
  assign awready = awready_raw && rst_n;
  assign wready  = wready_raw && rst_n;
  assign arready = arready_raw && rst_n;

  rk_host_regs dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_axil_awvalid (awvalid),
      .o_axil_awready (awready_raw),
      .i_axil_awaddr  (awaddr),
      .i_axil_awprot  (3'b000),
      .i_axil_wvalid  (wvalid),
      .o_axil_wready  (wready_raw),
      .i_axil_wdata   (wdata),
      .i_axil_wstrb   (wstrb),
      .o_axil_bvalid  (bvalid),
      .i_axil_bready  (bready),
      .o_axil_bresp   (bresp),
      .i_axil_arvalid (arvalid),
      .o_axil_arready (arready_raw),
      .i_axil_araddr  (araddr),
      .i_axil_arprot  (3'b000),
      .o_axil_rvalid  (rvalid),
      .i_axil_rready  (rready),
      .o_axil_rdata   (rdata),
      .o_axil_rresp   (rresp),
      .o_irq          (irq),
      .o_wcmd_valid   (wcmd_valid),
      .i_wcmd_ready   (wcmd_ready),
      .o_wcmd         (wcmd),
      .i_wcmd_done    (wcmd_done),
      .i_wcmd_error   (wcmd_error),
      .i_active_cfg   (active_cfg),
      .i_pending_cfg  (pending_cfg),
      .o_budget       (budget),
      .o_deadline     (deadline),
      .o_frame_wake   (frame_wake),
      .o_clear_valid  (clear_valid),
      .i_clear_ready  (clear_ready),
      .o_clear_patches(clear_patches),
      .o_lreq_valid   (lreq_valid),
      .i_lreq_ready   (lreq_ready),
      .o_lreq         (lreq),
      .i_lresp_valid  (lresp_valid),
      .i_lresp        (lresp),
      .o_frame_addr   (frame_addr),
      .i_frame_data   (frame_data),
      .i_ready        (ready),
      .i_events       (events)
  );

  // CHECKING
  int errors = 0;
  int checks = 0;
  int cycles = 0;
  longint cycles_since_reset = 0;
  longint clear_start = 0;  // cycle window in which the last statistics clear landed
  longint clear_end = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR @%0d: %s", cycles, what);
    end
  endtask

  always @(posedge clk) begin
    cycles++;
    cycles_since_reset = rst_n ? cycles_since_reset + 1 : 0;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $fatal(1);
    end
  end

  // REFERENCE MODEL
  longint exp_counter[NUM_COUNTERS];
  longint exp_hist[HIST_BINS];
  logic [NUM_IRQ-1:0] exp_irq_status;
  logic [NUM_IRQ-1:0] exp_irq_enable;
  logic exp_weight_error;
  logic [15:0] exp_budget_x, exp_budget_z, exp_deadline;
  logic exp_lresp_valid, exp_lresp_busy;
  logical_resp_t exp_lresp;
  logic [5:0] exp_frame_addr;

  function automatic longint saturate(input longint value);
    return (value > COUNT_MAX) ? COUNT_MAX : value;
  endfunction

  function automatic void model_reset();
    foreach (exp_counter[k]) exp_counter[k] = 0;
    foreach (exp_hist[b]) exp_hist[b] = 0;
    exp_irq_status = '0;
    exp_irq_enable = '0;
    exp_weight_error = 1'b0;
    exp_budget_x = 16'd200;
    exp_budget_z = 16'd200;
    exp_deadline = 16'd1440;
    exp_lresp_valid = 1'b0;
    exp_lresp_busy = 1'b0;
    exp_lresp = '0;
    exp_frame_addr = '0;
    clear_start = 0;
    clear_end = 0;
  endfunction

  function automatic void model_events(input stat_events_t ev);
    int bin;
    exp_counter[0] = saturate(exp_counter[0] + ev.defect_x);
    exp_counter[1] = saturate(exp_counter[1] + ev.defect_z);
    exp_counter[2] = saturate(exp_counter[2] + ev.escalation_x);
    exp_counter[3] = saturate(exp_counter[3] + ev.escalation_z);
    exp_counter[4] = saturate(exp_counter[4] + ev.overrun_x + ev.overrun_z);
    exp_counter[5] = saturate(exp_counter[5] + ev.failed_window);
    if (ev.lost_rounds) exp_counter[6] = saturate(exp_counter[6] + ev.lost_count);
    exp_counter[7]  = saturate(exp_counter[7] + ev.dropped_packet);
    exp_counter[8]  = saturate(exp_counter[8] + ev.ring_overflow);
    exp_counter[9]  = saturate(exp_counter[9] + ev.late_window);
    exp_counter[10] = saturate(exp_counter[10] + ev.committed_window);
    exp_counter[11] = saturate(exp_counter[11] + ev.engine_on_x);
    exp_counter[12] = saturate(exp_counter[12] + ev.engine_on_z);
    exp_counter[14] = saturate(exp_counter[14] + ev.outside_bits);
    if (ev.latency_valid) begin
      bin = ev.latency / 128;
      if (bin > 15) bin = 15;
      exp_hist[bin] = saturate(exp_hist[bin] + 1);
    end
    if (ev.dropped_packet) exp_irq_status[0] = 1'b1;
    if (ev.lost_rounds) exp_irq_status[1] = 1'b1;
    if (ev.ring_overflow) exp_irq_status[2] = 1'b1;
    if (ev.overrun_x || ev.overrun_z) exp_irq_status[3] = 1'b1;
    if (ev.failed_window) exp_irq_status[4] = 1'b1;
    if (ev.late_window) exp_irq_status[5] = 1'b1;
  endfunction

  function automatic logic [31:0] frame_pattern(input logic [5:0] addr);
    return {addr, ~addr, addr, ~addr, addr, 2'b10};
  endfunction

  function automatic logic [31:0] cfg_word(input patch_cfg_t cfg);
    logic [31:0] word;
    word = {24'd0, cfg.distance, 1'b0, cfg.predecoder_en, cfg.single_round, cfg.enable};
    word[13:8] = {cfg.basis, cfg.radius};
    return word;
  endfunction

  // NEIGHBOUR MODELS
  bit abort = 1'b0;
  int wcmd_delay = 0;
  bit wcmd_fail_next = 1'b0;
  bit wcmd_fail_pending = 1'b0;
  wcmd_t wcmd_seen[$];
  logic [NUM_PATCHES-1:0] clear_seen[$];
  logical_req_t lreq_seen[$];
  int ready_percent = 70;

  always @(negedge clk) begin
    wcmd_done   = 1'b0;
    wcmd_error  = 1'b0;
    clear_ready = ($urandom_range(99) < ready_percent);
    lreq_ready  = ($urandom_range(99) < ready_percent);
    if (!rst_n) begin
      wcmd_ready = 1'b0;
      wcmd_delay = 0;
    end else begin
      if (wcmd_delay > 0) begin
        wcmd_delay--;
        if (wcmd_delay == 0) begin
          wcmd_done  = 1'b1;
          wcmd_error = wcmd_fail_pending;
        end
      end
      wcmd_ready = (wcmd_delay == 0) && ($urandom_range(99) < ready_percent);
      if (wcmd_valid && wcmd_ready) begin
        wcmd_seen.push_back(wcmd);
        wcmd_delay = $urandom_range(1, 5);
        wcmd_fail_pending = wcmd_fail_next;
        if (wcmd.kind == WCMD_CONFIG) pending_cfg[wcmd.patch] = wcmd.cfg;
      end
      if (clear_valid && clear_ready) clear_seen.push_back(clear_patches);
      if (lreq_valid && lreq_ready) lreq_seen.push_back(lreq);
    end
  end

  // The frame unit is woken in the cycle before a clear or a logical request is first offered, and
  // in the cycle of a FRAME_DATA read's AR handshake.
  logic wake_before = 1'b0;
  logic offered_before = 1'b0;
  logic read_wake;

  assign read_wake = arvalid && arready &&
      (araddr[AXIL_ADDR_W-1:2] == REG_FRAME_DATA[AXIL_ADDR_W-1:2]);

  always @(posedge clk) begin
    if (rst_n && (clear_valid || lreq_valid) && !offered_before)
      check(wake_before, "clear or logical request offered without a frame wake before it");
    if (rst_n && frame_wake && !read_wake)
      check(!clear_valid && !lreq_valid, "frame wake while a request waits");
    if (rst_n && read_wake) check(frame_wake, "FRAME_DATA read without a frame wake");
    wake_before = rst_n && frame_wake;
    offered_before = rst_n && (clear_valid || lreq_valid);
  end

  // Read data is valid two cycles after the AR handshake, three for FRAME_DATA.
  int   read_cycle = 0;
  int   ar_cycle = 0;
  bit   ar_frame = 1'b0;
  bit   read_open = 1'b0;
  logic rvalid_before = 1'b0;
  int   frame_latency_checks = 0;

  always @(posedge clk) begin
    read_cycle++;
    if (!rst_n) begin
      read_open = 1'b0;
    end else begin
      if (rvalid && !rvalid_before) begin
        check(read_open, "read data without a read");
        check(read_cycle - ar_cycle == (ar_frame ? 3 : 2), $sformatf(
              "read data valid %0d cycles after the AR handshake, expected %0d",
              read_cycle - ar_cycle,
              ar_frame ? 3 : 2
              ));
        if (ar_frame) frame_latency_checks++;
        read_open = 1'b0;
      end
      if (arvalid && arready) begin
        ar_cycle  = read_cycle;
        ar_frame  = (araddr[AXIL_ADDR_W-1:2] == REG_FRAME_DATA[AXIL_ADDR_W-1:2]);
        read_open = 1'b1;
      end
    end
    rvalid_before = rst_n && rvalid;
  end

  // AXI4-LITE MASTER
  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic axi_write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic [1:0] resp);
    fork
      begin
        wait_cycles($urandom_range(0, 3));
        awvalid = 1'b1;
        awaddr  = addr;
        while (!awready && !abort) @(negedge clk);
        @(negedge clk);
        awvalid = 1'b0;
        awaddr  = 'x;
      end
      begin
        wait_cycles($urandom_range(0, 3));
        wvalid = 1'b1;
        wdata  = data;
        wstrb  = strb;
        while (!wready && !abort) @(negedge clk);
        @(negedge clk);
        wvalid = 1'b0;
        wdata  = 'x;
      end
      begin
        wait_cycles($urandom_range(0, 4));
        bready = 1'b1;
        while (!bvalid && !abort) @(negedge clk);
        resp = bresp;
        @(negedge clk);
        bready = 1'b0;
      end
    join
  endtask

  task automatic axi_read(input logic [11:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    wait_cycles($urandom_range(0, 2));
    arvalid = 1'b1;
    araddr  = addr;
    while (!arready && !abort) @(negedge clk);
    @(negedge clk);
    arvalid = 1'b0;
    araddr  = 'x;
    wait_cycles($urandom_range(0, 3));
    rready = 1'b1;
    while (!rvalid && !abort) @(negedge clk);
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic write_expect(input logic [11:0] addr, input logic [31:0] data,
                              input logic [1:0] exp_resp, input string what,
                              input logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    axi_write(addr, data, strb, resp);
    check(resp === exp_resp, $sformatf(
          "%s: write 0x%03h resp %0d, expected %0d", what, addr, resp, exp_resp));
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] exp_data,
                             input logic [1:0] exp_resp, input string what);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(addr, data, resp);
    check(resp === exp_resp && data === exp_data, $sformatf(
          "%s: read 0x%03h = 0x%08h resp %0d, expected 0x%08h resp %0d",
          what,
          addr,
          data,
          resp,
          exp_data,
          exp_resp
          ));
  endtask

  // Every readable register against the model; the cycle counter is checked against a range.
  task automatic check_all_registers(input string what);
    logic [31:0] data;
    logic [1:0] resp;
    longint earlier;
    read_expect(REG_ID, 32'h524B5343, OKAY, {what, " ID"});
    read_expect(REG_VERSION, 32'h00010000, OKAY, {what, " VERSION"});
    read_expect(REG_STATUS, {23'd0, exp_weight_error, 7'd0, ready}, OKAY, {what, " STATUS"});
    read_expect(REG_IRQ_STATUS, {24'd0, exp_irq_status}, OKAY, {what, " IRQ_STATUS"});
    read_expect(REG_IRQ_ENABLE, {24'd0, exp_irq_enable}, OKAY, {what, " IRQ_ENABLE"});
    read_expect(REG_BUDGET_X, {16'd0, exp_budget_x}, OKAY, {what, " BUDGET_X"});
    read_expect(REG_BUDGET_Z, {16'd0, exp_budget_z}, OKAY, {what, " BUDGET_Z"});
    read_expect(REG_DEADLINE, {16'd0, exp_deadline}, OKAY, {what, " DEADLINE"});
    read_expect(REG_FRAME_CLEAR, 0, OKAY, {what, " FRAME_CLEAR"});
    read_expect(REG_STATS_CLEAR, 0, OKAY, {what, " STATS_CLEAR"});
    read_expect(REG_WEIGHT_CMD, 0, OKAY, {what, " WEIGHT_CMD"});
    read_expect(REG_LOGICAL_REQ, 0, OKAY, {what, " LOGICAL_REQ"});
    read_expect(REG_FRAME_ADDR, {26'd0, exp_frame_addr}, OKAY, {what, " FRAME_ADDR"});
    read_expect(REG_FRAME_DATA, frame_pattern(exp_frame_addr), OKAY, {what, " FRAME_DATA"});
    // Bits [3:0] read 0 while busy
    if (exp_lresp_busy) begin
      read_expect(REG_LOGICAL_RESP, 32'h0000_0010, OKAY, {what, " LOGICAL_RESP"});
    end else begin
      read_expect(
          REG_LOGICAL_RESP, {
          27'd0, 1'b0, exp_lresp.expired, exp_lresp.invalid, exp_lresp.result, exp_lresp_valid},
          OKAY, {what, " LOGICAL_RESP"});
    end
    for (int p = 0; p < NUM_PATCHES; p++) begin
      read_expect(12'h040 + 12'(4 * p), cfg_word(pending_cfg[p]), OKAY, {what, " PATCH_CFG"});
      read_expect(12'h050 + 12'(4 * p), cfg_word(active_cfg[p]), OKAY, {what, " PATCH_ACTIVE"});
    end
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      if (k == 13) begin
        earlier = cycles_since_reset;
        axi_read(12'h100 + 12'(4 * k), data, resp);
        check(
            resp === OKAY && longint'(data) >= earlier - 2 - clear_end &&
              longint'(data) <= cycles_since_reset - clear_start,
            $sformatf(
            "%s total cycles %0d outside %0d..%0d",
            what,
            data,
            earlier - 2 - clear_end,
            cycles_since_reset - clear_start
            ));
      end else begin
        read_expect(12'h100 + 12'(4 * k), exp_counter[k][31:0], OKAY, $sformatf(
                    "%s counter %0d", what, k));
      end
    end
    for (int b = 0; b < HIST_BINS; b++) begin
      read_expect(12'h180 + 12'(4 * b), exp_hist[b][31:0], OKAY, $sformatf("%s bin %0d", what, b));
    end
    check(irq === |(exp_irq_status & exp_irq_enable), {what, " o_irq level"});
    check(
        budget[TYPE_X] === exp_budget_x && budget[TYPE_Z] === exp_budget_z &&
          deadline === exp_deadline,
        {what, " budget outputs"});
    check(frame_addr === exp_frame_addr, {what, " frame address output"});
  endtask

  // STIMULUS HELPERS
  task automatic idle_bus();
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    arvalid = 1'b0;
    rready  = 1'b0;
    awaddr  = 'x;
    wdata   = 'x;
    wstrb   = 'x;
    araddr  = 'x;
  endtask

  task automatic drive_events(input int n, input int density, input bit big_lost = 1'b0);
    stat_events_t ev;
    for (int c = 0; c < n; c++) begin
      @(negedge clk);
      ev = '0;
      if ($urandom_range(99) < density) begin
        ev.defect_x = $urandom_range(1);
        ev.defect_z = $urandom_range(1);
        ev.escalation_x = $urandom_range(1);
        ev.escalation_z = $urandom_range(1);
        ev.overrun_x = ($urandom_range(7) == 0);
        ev.overrun_z = ($urandom_range(7) == 0);
        ev.failed_window = ($urandom_range(7) == 0);
        ev.lost_rounds = ($urandom_range(7) == 0);
        ev.lost_count = big_lost ? 16'hFFFF : 16'($urandom_range(1, 40));
        ev.dropped_packet = ($urandom_range(7) == 0);
        ev.ring_overflow = ($urandom_range(15) == 0);
        ev.late_window = ($urandom_range(7) == 0);
        ev.committed_window = $urandom_range(1);
        ev.engine_on_x = $urandom_range(1);
        ev.engine_on_z = $urandom_range(1);
        ev.outside_bits = 7'($urandom_range(0, 127));
        ev.latency_valid = $urandom_range(1);
        ev.latency = ($urandom_range(3) == 0) ? 16'($urandom) : 16'($urandom_range(0, 2100));
      end
      events = ev;
      model_events(ev);
    end
    @(negedge clk);
    events = '0;
    wait_cycles(3);
  endtask

  task automatic do_reset(input int n);
    rst_n = 1'b0;
    abort = 1'b1;
    idle_bus();
    events = '0;
    lresp_valid = 1'b0;
    wait_cycles(n);
    abort = 1'b0;
    model_reset();
    wcmd_seen.delete();
    clear_seen.delete();
    lreq_seen.delete();
    rst_n = 1'b1;
  endtask

  // TESTS
  task automatic test_reset_values();
    check_all_registers("reset");
  endtask

  task automatic test_control_registers();
    write_expect(REG_BUDGET_X, 32'hABCD_0123, OKAY, "budget x");
    exp_budget_x = 16'h0123;
    write_expect(REG_BUDGET_Z, 32'h0000_FFFF, OKAY, "budget z");
    exp_budget_z = 16'hFFFF;
    write_expect(REG_DEADLINE, 32'h0001_0800, OKAY, "deadline");
    exp_deadline = 16'h0800;
    write_expect(REG_IRQ_ENABLE, 32'hFFFF_FF5A, OKAY, "irq enable");
    exp_irq_enable = 8'h5A;

    // Partial strobes change nothing and answer OKAY.
    write_expect(REG_BUDGET_X, 32'h0000_0077, OKAY, "budget x strobe", 4'b0011);
    write_expect(REG_DEADLINE, 32'h0000_0077, OKAY, "deadline strobe", 4'b0000);
    write_expect(REG_IRQ_ENABLE, 32'h0000_0000, OKAY, "irq enable strobe", 4'b1110);

    // Read-only registers ignore writes.
    write_expect(REG_ID, 32'h0, OKAY, "id write");
    write_expect(REG_VERSION, 32'h0, OKAY, "version write");
    write_expect(REG_PATCH_ACTIVE, 32'h0, OKAY, "active write");
    write_expect(REG_CNT_DEFECTS_X, 32'h0, OKAY, "counter write");
    write_expect(REG_HIST_BASE + 12'h3C, 32'h0, OKAY, "hist write");
    write_expect(REG_LOGICAL_RESP, 32'hFFFF_FFFF, OKAY, "resp write");
    check_all_registers("control");
  endtask

  task automatic test_unmapped();
    logic [11:0] holes[] = '{
        12'h00C,
        12'h02C,
        12'h034,
        12'h038,
        12'h03C,
        12'h060 + 12'h8,
        12'h06C,
        12'h078,
        12'h0FC,
        12'h13C,
        12'h140,
        12'h17C,
        12'h1C0,
        12'h200,
        12'h800,
        12'hFFC
    };
    foreach (holes[h]) begin
      write_expect(holes[h], 32'hFFFF_FFFF, SLVERR, "unmapped write");
      write_expect(holes[h], 32'hFFFF_FFFF, SLVERR, "unmapped write strobe", 4'b0001);
      read_expect(holes[h], 32'h0, SLVERR, "unmapped read");
    end
    check_all_registers("unmapped");
  endtask

  task automatic test_events_and_irq();
    drive_events(3000, 60);
    check_all_registers("events");

    // W1C clears only the written ones
    write_expect(REG_IRQ_STATUS, 32'h0000_0005, OKAY, "irq w1c");
    exp_irq_status &= ~8'h05;
    check(irq === |(exp_irq_status & exp_irq_enable), "irq after partial clear");
    write_expect(REG_IRQ_STATUS, 32'h0000_00FF, OKAY, "irq w1c all");
    exp_irq_status = '0;
    wait_cycles(2);
    check(irq === 1'b0, "irq low after clear");

    // Each source on its own raises the line when enabled
    write_expect(REG_IRQ_ENABLE, 32'h0000_00FF, OKAY, "irq enable all");
    exp_irq_enable = 8'hFF;
    for (int bit_index = 0; bit_index < 6; bit_index++) begin
      stat_events_t ev;
      ev = '0;
      case (bit_index)
        0: ev.dropped_packet = 1'b1;
        1: begin
          ev.lost_rounds = 1'b1;
          ev.lost_count  = 16'd3;
        end
        2: ev.ring_overflow = 1'b1;
        3: ev.overrun_z = 1'b1;
        4: ev.failed_window = 1'b1;
        default: ev.late_window = 1'b1;
      endcase
      @(negedge clk);
      events = ev;
      model_events(ev);
      @(negedge clk);
      events = '0;
      wait_cycles(2);
      check(irq === 1'b1, $sformatf("irq for source %0d", bit_index));
      read_expect(REG_IRQ_STATUS, 32'(1 << bit_index), OKAY, "irq single source");
      write_expect(REG_IRQ_STATUS, 32'(1 << bit_index), OKAY, "irq single clear");
      exp_irq_status = '0;
      wait_cycles(1);
      check(irq === 1'b0, $sformatf("irq cleared for source %0d", bit_index));
    end

    // Masked sources set the status but not the line
    write_expect(REG_IRQ_ENABLE, 32'h0, OKAY, "irq disable");
    exp_irq_enable = '0;
    drive_events(200, 50);
    check(irq === 1'b0, "masked irq");
    write_expect(REG_IRQ_ENABLE, 32'h0000_0002, OKAY, "irq enable lost");
    exp_irq_enable = 8'h02;
    check(irq === exp_irq_status[1], "irq after enable");
    check_all_registers("irq");

    // Statistics clear
    write_expect(REG_STATS_CLEAR, 32'h0000_0000, OKAY, "stats clear bit 0 low");
    check_all_registers("stats clear without bit");
    clear_start = cycles_since_reset;
    write_expect(REG_STATS_CLEAR, 32'h0000_0001, OKAY, "stats clear");
    clear_end = cycles_since_reset;
    foreach (exp_counter[k]) exp_counter[k] = 0;
    foreach (exp_hist[b]) exp_hist[b] = 0;
    check_all_registers("stats clear");
  endtask

  task automatic test_histogram_edges();
    int lat[] = '{0, 127, 128, 255, 256, 1439, 1440, 1919, 1920, 1921, 2047, 2048, 65535};
    foreach (lat[n]) begin
      stat_events_t ev;
      ev = '0;
      ev.latency_valid = 1'b1;
      ev.latency = 16'(lat[n]);
      @(negedge clk);
      events = ev;
      model_events(ev);
    end
    @(negedge clk);
    events = '0;
    wait_cycles(3);
    check_all_registers("histogram edges");
  endtask

  task automatic test_saturation();
    stat_events_t ev;

    // Lost rounds reach the limit through the event path alone
    ev = '0;
    ev.lost_rounds = 1'b1;
    ev.lost_count = 16'hFFFF;
    for (int c = 0; c < 65540; c++) begin
      @(negedge clk);
      events = ev;
      model_events(ev);
    end
    @(negedge clk);
    events = '0;
    wait_cycles(3);
    check(exp_counter[6] == COUNT_MAX, "model lost rounds saturated");
    read_expect(REG_CNT_LOST_ROUNDS, 32'hFFFF_FFFF, OKAY, "lost rounds saturated");

    // Other counters and one bin are preset near the top through the hierarchy
    @(negedge clk);
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      if (k != 13 && k != 6) begin
        dut.u_stats.counter_r[k] = 32'hFFFF_FFF0;
        exp_counter[k] = 64'hFFFF_FFF0;
      end
    end
    dut.u_stats.hist_r[3] = 32'hFFFF_FFFE;
    exp_hist[3] = 64'hFFFF_FFFE;
    for (int c = 0; c < 40; c++) begin
      @(negedge clk);
      ev = '1;
      ev.lost_count = 16'd1;
      ev.outside_bits = 7'd127;
      ev.latency = 16'd400;
      events = ev;
      model_events(ev);
    end
    @(negedge clk);
    events = '0;
    wait_cycles(3);
    check_all_registers("saturation");
  endtask

  task automatic test_weight_commands();
    wcmd_t seen;
    int earlier;

    // Weight 0 is refused here and never forwarded
    earlier = wcmd_seen.size();
    write_expect(REG_WEIGHT_CMD, 32'h0031_2300, SLVERR, "weight 0");
    check(wcmd_seen.size() == earlier, "weight 0 not forwarded");
    exp_weight_error  = 1'b1;
    exp_irq_status[6] = 1'b1;
    check_all_registers("weight 0");
    write_expect(REG_STATUS, 32'h0000_0001, OKAY, "status w1c other bit");
    read_expect(REG_STATUS, {23'd0, 1'b1, 7'd0, ready}, OKAY, "weight error kept");
    write_expect(REG_STATUS, 32'h0000_0100, OKAY, "status w1c");
    exp_weight_error = 1'b0;
    write_expect(REG_IRQ_STATUS, 32'h0000_0040, OKAY, "irq weight clear");
    exp_irq_status[6] = 1'b0;

    // Accepted commands carry every field
    for (int n = 0; n < 40; n++) begin
      logic [31:0] word;
      word = {
        10'd0,
        2'($urandom),
        2'b00,
        1'($urandom),
        1'($urandom),
        8'($urandom),
        5'd0,
        3'($urandom_range(1, 7))
      };
      wcmd_fail_next = ($urandom_range(3) == 0);
      earlier = wcmd_seen.size();
      write_expect(REG_WEIGHT_CMD, word, wcmd_fail_next ? SLVERR : OKAY, "weight command");
      if (wcmd_fail_next) begin
        exp_weight_error  = 1'b1;
        exp_irq_status[6] = 1'b1;
      end
      check(wcmd_seen.size() == earlier + 1, "weight command forwarded once");
      seen = wcmd_seen[$];
      check(
          seen.kind == (word[16] ? WCMD_TIME : WCMD_SPACE) && seen.patch == word[21:20] &&
            seen.stype == stype_e'(word[17]) && seen.location == word[15:8] &&
            seen.weight == word[2:0],
          $sformatf("weight command fields 0x%08h", word));
    end
    wcmd_fail_next = 1'b0;

    // Partial strobe is dropped
    earlier = wcmd_seen.size();
    write_expect(REG_WEIGHT_CMD, 32'h0000_0003, OKAY, "weight strobe", 4'b0111);
    write_expect(REG_WEIGHT_CMD, 32'h0000_0000, OKAY, "weight 0 strobe", 4'b0111);
    check(wcmd_seen.size() == earlier, "partial strobe not forwarded");
    check_all_registers("weight commands");
  endtask

  // One PATCH_CFG write, answered OKAY and forwarded exactly when the distance is odd from 3 to 15
  // and the start basis is not 3
  task automatic patch_config_write(input int p, input logic [31:0] word);
    int earlier;
    logic [3:0] distance;
    logic [1:0] basis;
    logic [31:0] earlier_word;
    patch_cfg_t cfg;
    distance = word[7:4];
    basis = word[13:12];
    earlier_word = cfg_word(pending_cfg[p]);
    earlier = wcmd_seen.size();
    if (distance[0] && distance >= 3 && basis != 2'd3) begin
      write_expect(12'h040 + 12'(4 * p), word, OKAY, "patch cfg");
      check(wcmd_seen.size() == earlier + 1, "patch cfg forwarded");
      cfg = '{
          basis: basis_e'(basis),
          enable: word[0],
          single_round: word[1],
          predecoder_en: word[2],
          distance: distance,
          radius: word[11:8]
      };
      check(
          wcmd_seen[$].kind == WCMD_CONFIG && wcmd_seen[$].patch == patch_t'(p) &&
            wcmd_seen[$].cfg == cfg,
          $sformatf("patch cfg fields of 0x%08h", word));
      read_expect(12'h040 + 12'(4 * p), word & 32'h0000_3FF7, OKAY, "patch cfg read back");
    end else begin
      write_expect(12'h040 + 12'(4 * p), word, SLVERR, $sformatf(
                   "patch cfg distance %0d basis %0d", distance, basis));
      check(wcmd_seen.size() == earlier, "rejected patch cfg not forwarded");
      read_expect(12'h040 + 12'(4 * p), earlier_word, OKAY, "rejected patch cfg changes nothing");
    end
  endtask

  task automatic test_patch_config();
    for (int n = 0; n < 40; n++) begin
      logic [31:0] word;
      word = {$urandom} & 32'hFFFF_FFF7;
      word[7:4] = 4'($urandom);
      patch_config_write($urandom_range(0, 3), word);
    end

    // Every start basis with a valid distance, and 3 with valid and invalid distances
    for (int b = 0; b < 4; b++) begin
      patch_config_write(b, 32'h0000_0095 | (b << 12));
      patch_config_write(3 - b, 32'hFFFF_CF75 | (b << 12));
      patch_config_write(b, 32'h0000_0041 | (b << 12));
    end

    // Active configuration follows the input
    for (int p = 0; p < NUM_PATCHES; p++) begin
      active_cfg[p] = patch_cfg_t'(13'($urandom));
    end
    ready = 1'b1;
    check_all_registers("patch config");
    ready = 1'b0;
  endtask

  // A read takes its value in the cycle after its AR handshake, so a configuration that changes at
  // the end of cycle X (a start that clears the basis in X) reads new from an AR handshake in X.
  task automatic test_basis_read_timing();
    localparam int CHANGE = 4;
    int first_new[2];
    first_new = '{99, 99};
    for (int kind = 0; kind < 2; kind++) begin
      for (int offset = -3; offset <= 3; offset++) begin
        int p;
        patch_cfg_t armed;
        patch_cfg_t taken;
        logic [11:0] addr;
        logic [31:0] data;
        p = $urandom_range(0, 3);
        armed = patch_cfg_t'(13'($urandom));
        armed.basis = ($urandom_range(1) == 0) ? BASIS_X : BASIS_Z;
        taken = armed;
        taken.basis = BASIS_NONE;
        addr = (kind == 0) ? 12'h050 + 12'(4 * p) : 12'h040 + 12'(4 * p);
        @(negedge clk);
        if (kind == 0) active_cfg[p] = armed;
        else pending_cfg[p] = armed;
        rready = 1'b0;
        for (int c = 0; c <= CHANGE + 3; c++) begin
          @(negedge clk);
          if (c == CHANGE + 1) begin
            if (kind == 0) active_cfg[p] = taken;
            else pending_cfg[p] = taken;
          end
          arvalid = (c == CHANGE + offset);
          araddr  = arvalid ? addr : 'x;
          #1;
          if (arvalid) check(arready, "read timing AR taken at once");
        end
        @(negedge clk);
        arvalid = 1'b0;
        araddr  = 'x;
        while (!rvalid) @(negedge clk);
        data   = rdata;
        rready = 1'b1;
        @(negedge clk);
        rready = 1'b0;
        check(data === cfg_word((offset >= 0) ? taken : armed), $sformatf(
              "%s read with AR at change offset %0d: 0x%08h",
              (kind == 0) ? "PATCH_ACTIVE" : "PATCH_CFG",
              offset,
              data
              ));
        if (data[13:12] == 2'd0 && first_new[kind] == 99) first_new[kind] = offset;
      end
    end
    $display(
        "FIGURE cleared basis read from AR at change offset %0d in PATCH_ACTIVE, %0d in PATCH_CFG",
        first_new[0], first_new[1]);
  endtask

  // FRAME_ADDR fields are patch [1:0], frame [2] and word [5:3].
  task automatic test_frame_read();
    write_expect(REG_FRAME_ADDR, 32'hFFFF_FFC5, OKAY, "frame address upper bits");
    exp_frame_addr = 6'h05;
    read_expect(REG_FRAME_ADDR, 32'h0000_0005, OKAY, "frame address read back");
    write_expect(REG_FRAME_ADDR, 32'h0000_002A, OKAY, "frame address strobe", 4'b0001);
    write_expect(REG_FRAME_DATA, 32'hFFFF_FFFF, OKAY, "frame data write");
    read_expect(REG_FRAME_DATA, frame_pattern(exp_frame_addr), OKAY, "frame data after write");
    for (int n = 0; n < 64; n++) begin
      logic [5:0] addr;
      addr = 6'(n * 37);
      write_expect(REG_FRAME_ADDR, {26'($urandom), addr}, OKAY, "frame address");
      exp_frame_addr = addr;
      check(
          frame_addr.patch === addr[1:0] && frame_addr.frame === addr[2] &&
                frame_addr.word === addr[5:3],
          "frame address fields");
      read_expect(REG_FRAME_DATA, frame_pattern(addr), OKAY, "frame data");
    end
    check_all_registers("frame read");
  endtask

  task automatic test_frame_clear();
    for (int n = 0; n < 8; n++) begin
      logic [3:0] patches;
      patches = 4'($urandom);
      write_expect(REG_FRAME_CLEAR, {28'hABCDEF0, patches}, OKAY, "frame clear");
      check(clear_seen.size() == 1 && clear_seen[0] == patches, "frame clear handshake");
      clear_seen.delete();
    end
  endtask

  task automatic test_logical();
    for (int n = 0; n < 6; n++) begin
      logic [31:0] word;
      logical_resp_t resp;
      word = {16'($urandom), 12'd0, 1'($urandom), 1'($urandom), 2'($urandom)};
      write_expect(REG_LOGICAL_REQ, word, OKAY, "logical request");
      exp_lresp_busy  = 1'b1;
      exp_lresp_valid = 1'b0;
      check(
          lreq_seen.size() == 1 && lreq_seen[0].patch == word[1:0] &&
            lreq_seen[0].basis == word[2] && lreq_seen[0].raw == word[3] &&
            lreq_seen[0].round == word[31:16],
          "logical request fields");
      lreq_seen.delete();
      read_expect(REG_LOGICAL_RESP, 32'h0000_0010, OKAY, "logical busy");
      check_all_registers("logical outstanding");
      write_expect(REG_LOGICAL_REQ, word, SLVERR, "second logical request");
      check(lreq_seen.size() == 0, "second request not forwarded");
      write_expect(REG_LOGICAL_REQ, word, OKAY, "logical request strobe", 4'b1100);

      // Every other response has all bits set, so the next busy read shows them hidden
      resp = (n % 2 == 0) ? '1 : logical_resp_t'($urandom);
      @(negedge clk);
      lresp_valid = 1'b1;
      lresp = resp;
      @(negedge clk);
      lresp_valid = 1'b0;
      lresp = 'x;
      exp_lresp = resp;
      exp_lresp_valid = 1'b1;
      exp_lresp_busy = 1'b0;
      exp_irq_status[7] = 1'b1;
      wait_cycles(2);
      check_all_registers("logical response");
    end
  endtask

  // A write and a read in flight together
  task automatic test_parallel();
    for (int n = 0; n < 30; n++) begin
      logic [31:0] value;
      value = $urandom;
      fork
        write_expect(REG_BUDGET_Z, value, OKAY, "parallel write");
        read_expect(REG_ID, 32'h524B5343, OKAY, "parallel read");
      join
      exp_budget_z = value[15:0];
    end
    check_all_registers("parallel");
  endtask

  // Reset lands in the middle of traffic, then every channel is used in the first cycle after it
  task automatic test_reset_in_traffic();
    logic [1:0] resp;
    bit stop;
    stop = 1'b0;
    fork
      begin
        while (!stop) axi_write(REG_BUDGET_X, $urandom, 4'hF, resp);
      end
      begin
        while (!stop) begin
          stat_events_t ev;
          @(negedge clk);
          ev = stat_events_t'({$urandom, $urandom, $urandom});
          events = ev;
          model_events(ev);
        end
        events = '0;
      end
      begin
        wait_cycles(137);
        stop = 1'b1;
        @(negedge clk);
        do_reset(6);
      end
    join
    wait_cycles(2);
    check_all_registers("reset in traffic");

    // Valid held through reset is never accepted
    @(negedge clk);
    rst_n   = 1'b0;
    awvalid = 1'b1;
    awaddr  = REG_IRQ_ENABLE;
    wvalid  = 1'b1;
    wdata   = 32'h0000_0081;
    wstrb   = 4'hF;
    arvalid = 1'b1;
    araddr  = REG_DEADLINE;
    for (int c = 0; c < 5; c++) begin
      @(negedge clk);
      check(!awready && !wready && !arready && !bvalid && !rvalid, "no handshake during reset");
    end
    model_reset();
    rst_n = 1'b1;
    #1;
    check(awready && wready && arready, "ready in first cycle after reset");
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    fork
      begin
        bready = 1'b1;
        while (!bvalid) @(negedge clk);
        check(bresp === OKAY, "first write response");
        @(negedge clk);
        bready = 1'b0;
      end
      begin
        rready = 1'b1;
        while (!rvalid) @(negedge clk);
        check(rdata === 32'd1440 && rresp === OKAY, "first read data");
        @(negedge clk);
        rready = 1'b0;
      end
    join
    exp_irq_enable = 8'h81;
    check_all_registers("after reset");
  endtask

  initial begin
    void'($urandom(SEED));
    idle_bus();
    events = '0;
    lresp_valid = 1'b0;
    lresp = '0;
    ready = 1'b0;
    for (int p = 0; p < NUM_PATCHES; p++) begin
      pending_cfg[p] = '{
          basis: BASIS_NONE,
          enable: 1'b0,
          single_round: 1'b0,
          predecoder_en: 1'b0,
          distance: 4'd3,
          radius: 4'd0
      };
      active_cfg[p] = pending_cfg[p];
    end
    model_reset();
    wait_cycles(5);
    rst_n = 1'b1;

    test_reset_values();
    test_control_registers();
    test_unmapped();
    test_events_and_irq();
    test_histogram_edges();
    test_weight_commands();
    test_patch_config();
    test_basis_read_timing();
    test_frame_clear();
    test_frame_read();
    test_logical();
    test_parallel();
    ready_percent = 25;
    test_weight_commands();
    test_logical();
    ready_percent = 70;
    test_saturation();
    test_reset_in_traffic();
    test_control_registers();

    check(frame_latency_checks > 60, $sformatf(
          "only %0d FRAME_DATA reads timed", frame_latency_checks));
    if (errors == 0) begin
      $display("TEST PASSED: %0d checks in %0d cycles", checks, cycles);
      $finish;
    end else begin
      $display("TEST FAILED: %0d of %0d checks", errors, checks);
      $fatal(1);
    end
  end

endmodule
