  // PORT COVERAGE

  // Host bus
  logic [AXIL_ADDR_W-1:0] cover_aw_addr;
  logic [AXIL_DATA_W-1:0] cover_w_data;
  logic [AXIL_ADDR_W-1:0] cover_ar_addr;
  logic cover_write_done;
  logic cover_write_okay;
  logic cover_read_done;
  logic [AXIL_DATA_W-1:0] cover_read_data;
  logic [AXIL_ADDR_W-1:0] cover_write_word;
  logic [AXIL_ADDR_W-1:0] cover_read_word;

  always @(posedge clk) begin
    if (axil_awvalid && axil_awready) cover_aw_addr <= axil_awaddr;
    if (axil_wvalid && axil_wready) cover_w_data <= axil_wdata;
    if (axil_arvalid && axil_arready) cover_ar_addr <= axil_araddr;
  end

  assign cover_write_done = rst_n && axil_bvalid && axil_bready;
  assign cover_write_okay = cover_write_done && (axil_bresp == RESP_OKAY);
  assign cover_read_done = rst_n && axil_rvalid && axil_rready;
  assign cover_read_data = axil_rdata;
  assign cover_write_word = {cover_aw_addr[AXIL_ADDR_W-1:2], 2'b00};
  assign cover_read_word = {cover_ar_addr[AXIL_ADDR_W-1:2], 2'b00};

  // Interrupt causes as the host reads them
  covergroup irq_cause_cg with function sample (int cause);
    coverpoint cause {
      bins dropped_packet = {0};
      bins lost_rounds = {1};
      bins ring_overflow = {2};
      bins overrun = {3};
      bins failed_window = {4};
      bins late_window = {5};
      bins weight_error = {6};
      bins logical_response = {7};
    }
  endgroup

  irq_cause_cg irq_cause_cov = new;

  always @(posedge clk) begin
    if (cover_read_done && (cover_read_word == REG_IRQ_STATUS)) begin
      for (int cause = 0; cause < 8; cause++) begin
        if (cover_read_data[cause]) irq_cause_cov.sample(cause);
      end
    end
  end

  // Frame update headers
  logic cover_frm_first_r;

  always @(posedge clk) begin
    if (!rst_n) cover_frm_first_r <= 1'b1;
    else if (frm_tvalid && frm_tready) cover_frm_first_r <= frm_tlast;
  end

  covergroup frame_header_cg with function sample (logic [FRM_DATA_W-1:0] header);
    status: coverpoint header[28:27] {
      bins ok = {0};
      bins failed = {1};
      bins discarded = {2};
    }
    flush: coverpoint header[29];
    lane: coverpoint header[26];
  endgroup

  frame_header_cg frame_header_cov = new;

  always @(posedge clk) begin
    if (rst_n && frm_tvalid && frm_tready && cover_frm_first_r) frame_header_cov.sample(frm_tdata);
  end

  // Syndrome stream events per patch
  logic [NUM_PATCHES-1:0] cover_stream_open_r;
  logic [NUM_PATCHES-1:0] cover_restarted_r;
  logic [NUM_PATCHES-1:0] cover_final_seen_r;
  logic [15:0] cover_last_round_r[NUM_PATCHES];
  logic [15:0] cover_final_round_r[NUM_PATCHES];
  logic [3:0] cover_beat_r;
  logic cover_syn_first;
  logic [1:0] cover_syn_patch;
  logic [15:0] cover_syn_round;
  logic cover_syn_gap;
  logic cover_syn_behind;

  assign cover_syn_first = (cover_beat_r == 0);
  assign cover_syn_patch = syn_tuser[1:0];
  assign cover_syn_round = syn_tuser[17:2];
  assign cover_syn_gap = cover_stream_open_r[cover_syn_patch] &&
      (cover_syn_round - cover_last_round_r[cover_syn_patch] > 16'd1) &&
      (cover_syn_round - cover_last_round_r[cover_syn_patch] < 16'h8000);
  assign cover_syn_behind = cover_stream_open_r[cover_syn_patch] &&
      (cover_syn_round - cover_last_round_r[cover_syn_patch] >= 16'h8000 ||
       cover_syn_round == cover_last_round_r[cover_syn_patch]);

  always @(posedge clk) begin
    if (!rst_n) begin
      cover_beat_r <= '0;
      cover_stream_open_r <= '0;
      cover_restarted_r <= '0;
      cover_final_seen_r <= '0;
    end else if (syn_tvalid && syn_tready) begin
      cover_beat_r <= syn_tlast ? '0 : cover_beat_r + 1'b1;
      if (cover_syn_first) begin
        cover_last_round_r[cover_syn_patch] <= cover_syn_round;
        cover_stream_open_r[cover_syn_patch] <= !syn_tuser[18];
        if (syn_tuser[18]) begin
          cover_final_round_r[cover_syn_patch] <= cover_syn_round;
          cover_final_seen_r[cover_syn_patch] <= 1'b1;
        end
        cover_restarted_r[cover_syn_patch] <= !syn_tuser[18] &&
            (cover_restarted_r[cover_syn_patch] ||
             (!cover_stream_open_r[cover_syn_patch] && cover_final_seen_r[cover_syn_patch]));
      end
    end
  end

  c_syn_gap :
  cover property (@(posedge clk)
      rst_n && syn_tvalid && syn_tready && cover_syn_first && cover_syn_gap);

  c_syn_late_or_duplicate :
  cover property (@(posedge clk)
      rst_n && syn_tvalid && syn_tready && cover_syn_first && cover_syn_behind);

  c_syn_short_packet :
  cover property (@(posedge clk)
      rst_n && syn_tvalid && syn_tready && syn_tlast && (cover_beat_r < 4'd7));

  c_syn_long_packet :
  cover property (@(posedge clk) rst_n && syn_tvalid && syn_tready && (cover_beat_r > 4'd7));

  c_syn_stall :
  cover property (@(posedge clk) rst_n && syn_tvalid && !syn_tready);

  // Design-review cases seen at the host port
  logic [NUM_PATCHES-1:0] cover_single_round_r;
  logic cover_weight_since_reset_r;
  logic [21:8] cover_last_weight_r;
  logic cover_last_weight_valid_r;

  always @(posedge clk) begin
    if (!rst_n) begin
      cover_single_round_r <= '0;
      cover_last_weight_valid_r <= 1'b0;
      cover_weight_since_reset_r <= 1'b0;
    end else if (cover_write_okay) begin
      cover_last_weight_valid_r <= (cover_write_word == REG_WEIGHT_CMD);
      if (cover_write_word == REG_WEIGHT_CMD) begin
        cover_last_weight_r <= cover_w_data[21:8];
        cover_weight_since_reset_r <= 1'b1;
      end
      for (int patch = 0; patch < NUM_PATCHES; patch++) begin
        if (cover_write_word == REG_PATCH_CFG + AXIL_ADDR_W'(4 * patch)) begin
          cover_single_round_r[patch] <= cover_w_data[1];
        end
      end
    end
  end

  c_dr2_logical_request_waits :
  cover property (@(posedge clk)
      cover_read_done && (cover_read_word == REG_LOGICAL_RESP) && cover_read_data[4] &&
      !cover_read_data[0]);

  c_dr5_weight_zero_slverr :
  cover property (@(posedge clk)
      cover_write_done && (cover_write_word == REG_WEIGHT_CMD) && (cover_w_data[2:0] == '0) &&
      (axil_bresp == RESP_SLVERR));

  c_r2_4_logical_request_after_restart :
  cover property (@(posedge clk)
      cover_write_okay && (cover_write_word == REG_LOGICAL_REQ) &&
      cover_restarted_r[cover_w_data[1:0]] &&
      (cover_w_data[31:16] == cover_final_round_r[cover_w_data[1:0]]));

  c_r3_5_time_weight_single_round :
  cover property (@(posedge clk)
      cover_write_okay && (cover_write_word == REG_WEIGHT_CMD) && cover_w_data[16] &&
      cover_single_round_r[cover_w_data[21:20]]);

  c_r3_6_same_edge_twice :
  cover property (@(posedge clk)
      cover_write_okay && (cover_write_word == REG_WEIGHT_CMD) && cover_last_weight_valid_r &&
      (cover_w_data[21:8] == cover_last_weight_r));

  // FRAME_ADDR or FRAME_CLEAR written while a FRAME_DATA read is under way
  logic [2:0] cover_frame_write_age_r;

  always @(posedge clk) begin
    if (!rst_n) cover_frame_write_age_r <= '1;
    else if (cover_write_done &&
             (cover_write_word == REG_FRAME_ADDR || cover_write_word == REG_FRAME_CLEAR))
      cover_frame_write_age_r <= '0;
    else if (cover_frame_write_age_r != '1) cover_frame_write_age_r <= cover_frame_write_age_r + 1'b1;
  end

  c_r3_7_frame_write_meets_read :
  cover property (@(posedge clk)
      axil_arvalid && axil_arready && ({axil_araddr[AXIL_ADDR_W-1:2], 2'b00} == REG_FRAME_DATA) &&
      (cover_frame_write_age_r < 3'd3));

  c_frame_read_meets_update_end :
  cover property (@(posedge clk)
      rst_n && axil_arvalid && axil_arready &&
      ({axil_araddr[AXIL_ADDR_W-1:2], 2'b00} == REG_FRAME_DATA) && frm_tvalid && frm_tready &&
      frm_tlast);

  // RESETS
  // A port counts as busy at reset when it moved in the last 64 cycles.
  localparam int COVER_RECENT = 64;

  int cover_syn_idle_cycles;
  int cover_frm_idle_cycles;
  int cover_host_idle_cycles;
  logic cover_rst_n_r;

  always @(posedge clk) begin
    cover_rst_n_r <= rst_n;
    cover_syn_idle_cycles <= syn_tvalid ? 0 : cover_syn_idle_cycles + 1;
    cover_frm_idle_cycles <= frm_tvalid ? 0 : cover_frm_idle_cycles + 1;
    cover_host_idle_cycles <= (axil_awvalid || axil_wvalid || axil_arvalid || axil_bvalid ||
                               axil_rvalid) ? 0 : cover_host_idle_cycles + 1;
  end

  c_reset_traffic_every_port :
  cover property (@(posedge clk)
      cover_rst_n_r && !rst_n && (cover_syn_idle_cycles < COVER_RECENT) &&
      (cover_frm_idle_cycles < COVER_RECENT) && (cover_host_idle_cycles < COVER_RECENT));

  c_reset_traffic_syndrome :
  cover property (@(posedge clk)
      cover_rst_n_r && !rst_n && (cover_syn_idle_cycles < COVER_RECENT));

  c_reset_traffic_frame :
  cover property (@(posedge clk)
      cover_rst_n_r && !rst_n && (cover_frm_idle_cycles < COVER_RECENT));

  c_reset_traffic_host :
  cover property (@(posedge clk)
      cover_rst_n_r && !rst_n && (cover_host_idle_cycles < COVER_RECENT));

  c_r3_4_reset_after_weight_write :
  cover property (@(posedge clk) cover_rst_n_r && !rst_n && cover_weight_since_reset_r);

  c_first_cycle_syndrome :
  cover property (@(posedge clk) !cover_rst_n_r && rst_n && syn_tvalid);

  c_first_cycle_host :
  cover property (@(posedge clk) !cover_rst_n_r && rst_n && (axil_awvalid || axil_arvalid));

  // PREPARED START
  // Stream starts as the model judges them, by cause and basis. The cause comes from the model's
  // state before the reference: a distance-change flush marks the reference, a final round leaves
  // the stream closed on an enabled patch, and reset or a disable leaves it closed on a disabled one.
  localparam int COVER_START_ENABLE = 0;
  localparam int COVER_START_FINAL = 1;
  localparam int COVER_START_DISTANCE = 2;
  localparam int COVER_MEET_BEFORE = 8;  // T - H of a basis write in the closing packet's beats
  localparam int COVER_MEET_AFTER = 14;  // H - T up to which a write can still meet the close

  covergroup prepared_start_cg with function sample (int cause_basis);
    coverpoint cause_basis {
      bins enable_none = {3 * COVER_START_ENABLE + BASIS_NONE};
      bins enable_x = {3 * COVER_START_ENABLE + BASIS_X};
      bins enable_z = {3 * COVER_START_ENABLE + BASIS_Z};
      bins final_none = {3 * COVER_START_FINAL + BASIS_NONE};
      bins final_x = {3 * COVER_START_FINAL + BASIS_X};
      bins final_z = {3 * COVER_START_FINAL + BASIS_Z};
      bins distance_none = {3 * COVER_START_DISTANCE + BASIS_NONE};
      bins distance_x = {3 * COVER_START_DISTANCE + BASIS_X};
      bins distance_z = {3 * COVER_START_DISTANCE + BASIS_Z};
    }
  endgroup

  prepared_start_cg prepared_start_cov = new;

  // References after a distance-change flush as the model judges them, with or without a basis in
  // force: held for the change, past the round buffer before it, or after a gap. Each bin has a
  // plain value, because this Verilator faults on some constant expressions in a bin.
  localparam int COVER_HELD_NONE = 0;
  localparam int COVER_HELD_ARMED = 1;
  localparam int COVER_PAST_HOLD_NONE = 2;
  localparam int COVER_PAST_HOLD_ARMED = 3;
  localparam int COVER_GAP_NONE = 4;
  localparam int COVER_GAP_ARMED = 5;

  covergroup flush_reference_cg with function sample (int kind_armed);
    coverpoint kind_armed {
      bins held_none = {COVER_HELD_NONE};
      bins held_armed = {COVER_HELD_ARMED};
      bins past_hold_none = {COVER_PAST_HOLD_NONE};
      bins past_hold_armed = {COVER_PAST_HOLD_ARMED};
      bins gap_none = {COVER_GAP_NONE};
      bins gap_armed = {COVER_GAP_ARMED};
    }
  endgroup

  flush_reference_cg flush_reference_cov = new;

  int cover_starts[NUM_PATCHES];
  int cover_seq[NUM_PATCHES];
  bit cover_model_open[NUM_PATCHES];
  bit cover_marked[NUM_PATCHES];
  bit cover_after_final[NUM_PATCHES];
  longint cover_close_tlast[NUM_PATCHES];
  longint cover_basis_write[NUM_PATCHES];
  logic cover_aw_held;
  logic cover_w_held;
  logic cover_prepared_erasures_r;
  logic cover_basis_meets_close_r;

  initial begin
    for (int p = 0; p < NUM_PATCHES; p++) begin
      cover_close_tlast[p] = -1_000_000;
      cover_basis_write[p] = -1_000_000;
    end
  end

  always @(posedge clk) begin
    bit aw;
    bit w;
    bit [11:0] addr;
    bit [31:0] data;
    bit erasures;
    bit meets;
    erasures = 0;
    meets = 0;
    aw = axil_awvalid && axil_awready;
    w = axil_wvalid && axil_wready;

    // Basis writes by H, the later of their AW and W handshakes
    if (!rst_n) begin
      cover_aw_held <= 1'b0;
      cover_w_held  <= 1'b0;
    end else if ((aw || cover_aw_held) && (w || cover_w_held)) begin
      addr = aw ? axil_awaddr : cover_aw_addr;
      data = w ? axil_wdata : cover_w_data;
      cover_aw_held <= 1'b0;
      cover_w_held <= 1'b0;
      for (int p = 0; p < NUM_PATCHES; p++) begin
        if ({addr[11:2], 2'b00} == REG_PATCH_CFG + 12'(4 * p) &&
            data[CFG_BASIS_LSB+:2] inside {BASIS_X, BASIS_Z}) begin
          cover_basis_write[p] = cycle;
          meets |= cycle - cover_close_tlast[p] <= COVER_MEET_AFTER;
        end
      end
    end else begin
      if (aw) cover_aw_held <= 1'b1;
      if (w) cover_w_held <= 1'b1;
    end

    // Starts and closes as the model takes them
    if (model != null && rst_n) begin
      for (int p = 0; p < NUM_PATCHES; p++) begin
        if (model.starts[p] < cover_starts[p]) cover_starts[p] = model.starts[p];
        if (model.starts[p] != cover_starts[p] && model.start_basis[p] >= 0) begin
          prepared_start_cov.sample(3 * (cover_marked[p] ? COVER_START_DISTANCE :
                                         cover_after_final[p] ? COVER_START_FINAL :
                                         COVER_START_ENABLE) + model.start_basis[p]);
          erasures |= model.start_basis[p] != BASIS_NONE && model.reference_erasures[p] != 0;
        end
        if (model.starts[p] != cover_starts[p] && model.reference_kind[p] != REFERENCE_NONE)
          flush_reference_cov.sample(((model.reference_kind[p] == REFERENCE_PAST_HOLD) ?
                                      COVER_PAST_HOLD_NONE :
                                      (model.reference_kind[p] == REFERENCE_FLUSH_GAP) ?
                                      COVER_GAP_NONE : COVER_HELD_NONE) + model.reference_armed[p]);
        cover_starts[p] = model.starts[p];
        if (cover_model_open[p] && !model.stream_open[p])
          cover_after_final[p] = model.cfg_active[p].enable && !model.marked_reference[p];
        if (!cover_model_open[p] && !model.stream_open[p] && !model.cfg_active[p].enable)
          cover_after_final[p] = 0;
        cover_model_open[p] = model.stream_open[p];
        cover_marked[p] = model.marked_reference[p];
        if (model.seq[p] != cover_seq[p] && model.jobs[p][0].size() != 0 &&
            model.jobs[p][0][$].close_cycle >= 0) begin
          cover_close_tlast[p] = model.jobs[p][0][$].close_cycle;
          meets |= cover_close_tlast[p] - cover_basis_write[p] <= COVER_MEET_BEFORE &&
              cover_close_tlast[p] >= cover_basis_write[p];
        end
        cover_seq[p] = model.seq[p];
      end
    end
    cover_prepared_erasures_r <= erasures;
    cover_basis_meets_close_r <= meets;
  end

  c_prepared_reference_erasures :
  cover property (@(posedge clk) cover_prepared_erasures_r);

  c_basis_write_meets_close :
  cover property (@(posedge clk) cover_basis_meets_close_r);
