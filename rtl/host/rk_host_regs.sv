// AXI4-Lite register file, statistics counters, latency histogram and the interrupt.
module rk_host_regs
  import rk_pkg::*;
  import rk_regs_pkg::*;
(
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    // AXI4-Lite
    input  logic                                        i_axil_awvalid,
    output logic                                        o_axil_awready,
    input  logic          [AXIL_ADDR_W-1:0]             i_axil_awaddr,
    input  logic          [            2:0]             i_axil_awprot,
    input  logic                                        i_axil_wvalid,
    output logic                                        o_axil_wready,
    input  logic          [AXIL_DATA_W-1:0]             i_axil_wdata,
    input  logic          [            3:0]             i_axil_wstrb,
    output logic                                        o_axil_bvalid,
    input  logic                                        i_axil_bready,
    output logic          [            1:0]             o_axil_bresp,
    input  logic                                        i_axil_arvalid,
    output logic                                        o_axil_arready,
    input  logic          [AXIL_ADDR_W-1:0]             i_axil_araddr,
    input  logic          [            2:0]             i_axil_arprot,
    output logic                                        o_axil_rvalid,
    input  logic                                        i_axil_rready,
    output logic          [AXIL_DATA_W-1:0]             o_axil_rdata,
    output logic          [            1:0]             o_axil_rresp,
    output logic                                        o_irq,
    // Weight table and patch configuration
    output logic                                        o_wcmd_valid,
    input  logic                                        i_wcmd_ready,
    output wcmd_t                                       o_wcmd,
    input  logic                                        i_wcmd_done,
    input  logic                                        i_wcmd_error,
    input  patch_cfg_t    [NUM_PATCHES-1:0]             i_active_cfg,
    input  patch_cfg_t    [NUM_PATCHES-1:0]             i_pending_cfg,
    // Budgets
    output logic          [  NUM_TYPES-1:0][TIME_W-1:0] o_budget,
    output logic          [     TIME_W-1:0]             o_deadline,
    // Frame clear and logical readout
    output logic                                        o_frame_wake,
    output logic                                        o_clear_valid,
    input  logic                                        i_clear_ready,
    output logic          [NUM_PATCHES-1:0]             o_clear_patches,
    output logic                                        o_lreq_valid,
    input  logic                                        i_lreq_ready,
    output logical_req_t                                o_lreq,
    input  logic                                        i_lresp_valid,
    input  logical_resp_t                               i_lresp,
    // Frame read
    output frame_addr_t                                 o_frame_addr,
    input  logic          [AXIL_DATA_W-1:0]             i_frame_data,
    // Status and statistics
    input  logic                                        i_ready,
    input  stat_events_t                                i_events
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int WORD_W = AXIL_ADDR_W - 2;
  localparam int FIELD_W = 16;
  localparam logic [WORD_W-1:0] COUNTER_WORD = WORD_W'(REG_CNT_DEFECTS_X >> 2);
  localparam logic [WORD_W-1:0] HIST_WORD = WORD_W'(REG_HIST_BASE >> 2);
  localparam logic [WORD_W-1:0] PATCH_CFG_WORD = WORD_W'(REG_PATCH_CFG >> 2);
  localparam logic [WORD_W-1:0] PATCH_ACTIVE_WORD = WORD_W'(REG_PATCH_ACTIVE >> 2);
  localparam logic [WORD_W-1:0] FRAME_DATA_WORD = WORD_W'(REG_FRAME_DATA >> 2);

  typedef enum logic [2:0] {
    WR_IDLE,
    WR_WCMD,
    WR_WCMD_WAIT,
    WR_CLEAR,
    WR_LREQ,
    WR_RESP
  } wr_state_e;

  // Byte offsets within a word are ignored.
  function automatic logic [WORD_W-1:0] word_of(input logic [AXIL_ADDR_W-1:0] addr);
    return WORD_W'(addr >> 2);
  endfunction

  function automatic logic [AXIL_DATA_W-1:0] cfg_to_word(input patch_cfg_t cfg);
    logic [AXIL_DATA_W-1:0] word;
    word = '0;
    word[CFG_ENABLE_BIT] = cfg.enable;
    word[CFG_SINGLE_ROUND_BIT] = cfg.single_round;
    word[CFG_PREDECODER_BIT] = cfg.predecoder_en;
    word[CFG_DISTANCE_LSB+:DIST_W] = cfg.distance;
    word[CFG_RADIUS_LSB+:RADIUS_W] = cfg.radius;
    word[CFG_BASIS_LSB+:CFG_BASIS_W] = cfg.basis;
    return word;
  endfunction

  // AXI4-Lite protection bits carry no meaning here.
  logic unused_prot;
  assign unused_prot = ^{i_axil_awprot, i_axil_arprot};

  // EVENT INPUTS
  stat_events_t events_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events_r <= '0;
    end else begin
      events_r <= i_events;
    end
  end

  // WRITE CHANNELS
  logic                        aw_held_r;
  logic      [AXIL_ADDR_W-1:0] aw_addr_r;
  logic                        w_held_r;
  logic      [AXIL_DATA_W-1:0] w_data_r;
  logic      [            3:0] w_strb_r;
  wr_state_e                   wr_state_r;
  logic      [            1:0] bresp_r;
  logic                        b_fire;

  // The top ANDs the three AXI4-Lite readies with i_rst_n at the block pins, so that they leave
  // here from flops and the reset pin reaches them ahead of the reset tree. A handshake seen here in
  // a reset cycle is cleared by the reset.
  assign o_axil_awready = !aw_held_r;
  assign o_axil_wready = !w_held_r;
  assign o_axil_bvalid = (wr_state_r == WR_RESP);
  assign o_axil_bresp = bresp_r;
  assign b_fire = o_axil_bvalid && i_axil_bready;

  // The address and data stay held until the response is taken, which keeps one write in flight.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r <= 1'b0;
      w_held_r  <= 1'b0;
    end else begin
      if (i_axil_awvalid && o_axil_awready) begin
        aw_held_r <= 1'b1;
      end else if (b_fire) begin
        aw_held_r <= 1'b0;
      end
      if (i_axil_wvalid && o_axil_wready) begin
        w_held_r <= 1'b1;
      end else if (b_fire) begin
        w_held_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_axil_awvalid && o_axil_awready) begin
      aw_addr_r <= i_axil_awaddr;
    end
    if (i_axil_wvalid && o_axil_wready) begin
      w_data_r <= i_axil_wdata;
      w_strb_r <= i_axil_wstrb;
    end
  end

  // WRITE DECODE
  logic   [WORD_W-1:0] wr_word;
  logic                exec;
  logic                full_strobe;
  logic                wr_mapped;
  logic                wr_cfg;
  patch_t              wr_patch;
  dist_t               wr_distance;
  logic                distance_ok;
  basis_e              wr_basis;
  logic                basis_ok;
  logic                weight_zero;

  assign wr_word = word_of(aw_addr_r);
  assign exec = aw_held_r && w_held_r && (wr_state_r == WR_IDLE);
  assign full_strobe = (w_strb_r == 4'hF);
  assign wr_patch = patch_t'(wr_word - PATCH_CFG_WORD);
  assign wr_cfg = (wr_word[WORD_W-1:PATCH_W] == PATCH_CFG_WORD[WORD_W-1:PATCH_W]);
  assign wr_distance = w_data_r[CFG_DISTANCE_LSB+:DIST_W];
  assign distance_ok = wr_distance[0] && (wr_distance >= dist_t'(DIST_MIN));
  assign wr_basis = basis_e'(w_data_r[CFG_BASIS_LSB+:CFG_BASIS_W]);
  assign basis_ok = (wr_basis inside {BASIS_NONE, BASIS_X, BASIS_Z});
  assign weight_zero = (w_data_r[WCMD_WEIGHT_LSB+:WEIGHT_W] == '0);

  // Read-only registers take writes with OKAY and ignore them.
  always_comb begin
    wr_mapped = 1'b0;
    case (wr_word)
      word_of(
          REG_ID
      ), word_of(
          REG_VERSION
      ), word_of(
          REG_STATUS
      ), word_of(
          REG_IRQ_STATUS
      ), word_of(
          REG_IRQ_ENABLE
      ), word_of(
          REG_BUDGET_X
      ), word_of(
          REG_BUDGET_Z
      ), word_of(
          REG_DEADLINE
      ), word_of(
          REG_FRAME_CLEAR
      ), word_of(
          REG_STATS_CLEAR
      ), word_of(
          REG_WEIGHT_CMD
      ), word_of(
          REG_LOGICAL_REQ
      ), word_of(
          REG_LOGICAL_RESP
      ), word_of(
          REG_FRAME_ADDR
      ), word_of(
          REG_FRAME_DATA
      ):
      wr_mapped = 1'b1;
      default: wr_mapped = 1'b0;
    endcase
    if (wr_cfg || (wr_word[WORD_W-1:PATCH_W] == PATCH_ACTIVE_WORD[WORD_W-1:PATCH_W])) begin
      wr_mapped = 1'b1;
    end
    if ((wr_word >= COUNTER_WORD) && (wr_word < COUNTER_WORD + WORD_W'(NUM_COUNTERS))) begin
      wr_mapped = 1'b1;
    end
    if ((wr_word >= HIST_WORD) && (wr_word < HIST_WORD + WORD_W'(HIST_BINS))) begin
      wr_mapped = 1'b1;
    end
  end

  // Write actions, each taken in the execute cycle only
  logic do_status_w1c;
  logic do_irq_w1c;
  logic do_irq_enable;
  logic do_budget_x;
  logic do_budget_z;
  logic do_deadline;
  logic do_frame_addr;
  logic do_stats_clear;
  logic do_frame_clear;
  logic do_weight;
  logic do_weight_reject;
  logic do_config;
  logic do_config_reject;
  logic do_lreq;
  logic do_lreq_reject;
  logic lreq_outstanding_r;

  always_comb begin
    logic act;
    act = exec && full_strobe;
    do_status_w1c = act && (wr_word == word_of(REG_STATUS));
    do_irq_w1c = act && (wr_word == word_of(REG_IRQ_STATUS));
    do_irq_enable = act && (wr_word == word_of(REG_IRQ_ENABLE));
    do_budget_x = act && (wr_word == word_of(REG_BUDGET_X));
    do_budget_z = act && (wr_word == word_of(REG_BUDGET_Z));
    do_deadline = act && (wr_word == word_of(REG_DEADLINE));
    do_frame_addr = act && (wr_word == word_of(REG_FRAME_ADDR));
    do_stats_clear = act && (wr_word == word_of(REG_STATS_CLEAR)) && w_data_r[0];
    do_frame_clear = act && (wr_word == word_of(REG_FRAME_CLEAR));
    do_weight = act && (wr_word == word_of(REG_WEIGHT_CMD)) && !weight_zero;
    do_weight_reject = act && (wr_word == word_of(REG_WEIGHT_CMD)) && weight_zero;
    do_config = act && wr_cfg && distance_ok && basis_ok;
    do_config_reject = act && wr_cfg && !(distance_ok && basis_ok);
    do_lreq = act && (wr_word == word_of(REG_LOGICAL_REQ)) && !lreq_outstanding_r;
    do_lreq_reject = act && (wr_word == word_of(REG_LOGICAL_REQ)) && lreq_outstanding_r;
  end

  // WRITE SEQUENCE
  wcmd_t                          wcmd_r;
  logic                           wcmd_is_weight_r;
  logic         [NUM_PATCHES-1:0] clear_patches_r;
  logical_req_t                   lreq_r;
  logic                           weight_fault;

  assign weight_fault = do_weight_reject ||
      ((wr_state_r == WR_WCMD_WAIT) && i_wcmd_done && i_wcmd_error && wcmd_is_weight_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_state_r <= WR_IDLE;
      bresp_r    <= RESP_OKAY;
    end else begin
      case (wr_state_r)
        WR_IDLE: begin
          if (exec) begin
            if (do_weight || do_config) begin
              wr_state_r <= WR_WCMD;
            end else if (do_frame_clear) begin
              wr_state_r <= WR_CLEAR;
            end else if (do_lreq) begin
              wr_state_r <= WR_LREQ;
            end else begin
              wr_state_r <= WR_RESP;
            end
            bresp_r <= (!wr_mapped || do_weight_reject || do_config_reject || do_lreq_reject) ?
                RESP_SLVERR : RESP_OKAY;
          end
        end
        WR_WCMD: begin
          if (i_wcmd_ready) begin
            wr_state_r <= WR_WCMD_WAIT;
          end
        end
        WR_WCMD_WAIT: begin
          if (i_wcmd_done) begin
            wr_state_r <= WR_RESP;
            bresp_r <= i_wcmd_error ? RESP_SLVERR : RESP_OKAY;
          end
        end
        WR_CLEAR: begin
          if (i_clear_ready) begin
            wr_state_r <= WR_RESP;
          end
        end
        WR_LREQ: begin
          if (i_lreq_ready) begin
            wr_state_r <= WR_RESP;
          end
        end
        default: begin
          if (b_fire) begin
            wr_state_r <= WR_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (do_weight) begin
      wcmd_r <= '0;
      wcmd_r.kind <= w_data_r[WCMD_KIND_BIT] ? WCMD_TIME : WCMD_SPACE;
      wcmd_r.patch <= w_data_r[WCMD_PATCH_LSB+:PATCH_W];
      wcmd_r.stype <= stype_e'(w_data_r[WCMD_TYPE_BIT]);
      wcmd_r.location <= w_data_r[WCMD_LOCATION_LSB+:QUBIT_W];
      wcmd_r.weight <= w_data_r[WCMD_WEIGHT_LSB+:WEIGHT_W];
      wcmd_is_weight_r <= 1'b1;
    end else if (do_config) begin
      wcmd_r <= '0;
      wcmd_r.kind <= WCMD_CONFIG;
      wcmd_r.patch <= wr_patch;
      wcmd_r.cfg.enable <= w_data_r[CFG_ENABLE_BIT];
      wcmd_r.cfg.single_round <= w_data_r[CFG_SINGLE_ROUND_BIT];
      wcmd_r.cfg.predecoder_en <= w_data_r[CFG_PREDECODER_BIT];
      wcmd_r.cfg.distance <= wr_distance;
      wcmd_r.cfg.radius <= w_data_r[CFG_RADIUS_LSB+:RADIUS_W];
      wcmd_r.cfg.basis <= wr_basis;
      wcmd_is_weight_r <= 1'b0;
    end
    if (do_frame_clear) begin
      clear_patches_r <= w_data_r[NUM_PATCHES-1:0];
    end
    if (do_lreq) begin
      lreq_r.patch <= w_data_r[LREQ_PATCH_LSB+:PATCH_W];
      lreq_r.basis <= w_data_r[LREQ_BASIS_BIT];
      lreq_r.raw   <= w_data_r[LREQ_RAW_BIT];
      lreq_r.round <= w_data_r[LREQ_ROUND_LSB+:ROUND_W];
    end
  end

  // The frame unit is woken in the execute cycle, so that a clear or a logical request is taken in
  // the cycle after it whether or not the frame clock was running. A FRAME_DATA read wakes it from
  // the AR handshake, because the frame registers the word in the cycle after.
  logic frame_read_start;

  assign o_frame_wake = do_frame_clear || do_lreq || frame_read_start;

  assign o_wcmd_valid = (wr_state_r == WR_WCMD);
  assign o_wcmd = wcmd_r;
  assign o_clear_valid = (wr_state_r == WR_CLEAR);
  assign o_clear_patches = clear_patches_r;
  assign o_lreq_valid = (wr_state_r == WR_LREQ);
  assign o_lreq = lreq_r;

  // CONTROL REGISTERS
  logic        [TIME_W-1:0] budget_x_r;
  logic        [TIME_W-1:0] budget_z_r;
  logic        [TIME_W-1:0] deadline_r;
  frame_addr_t              frame_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      budget_x_r   <= BUDGET_RESET;
      budget_z_r   <= BUDGET_RESET;
      deadline_r   <= DEADLINE_RESET;
      frame_addr_r <= '0;
    end else begin
      if (do_budget_x) begin
        budget_x_r <= w_data_r[FIELD_W-1:0];
      end
      if (do_budget_z) begin
        budget_z_r <= w_data_r[FIELD_W-1:0];
      end
      if (do_deadline) begin
        deadline_r <= w_data_r[FIELD_W-1:0];
      end
      if (do_frame_addr) begin
        frame_addr_r <= frame_addr_t'(w_data_r[FRAME_ADDR_W-1:0]);
      end
    end
  end

  assign o_budget[TYPE_X] = budget_x_r;
  assign o_budget[TYPE_Z] = budget_z_r;
  assign o_deadline = deadline_r;
  assign o_frame_addr = frame_addr_r;

  // LOGICAL READOUT
  logic          lresp_valid_r;
  logical_resp_t lresp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lreq_outstanding_r <= 1'b0;
      lresp_valid_r <= 1'b0;
      lresp_r <= '0;
    end else if (do_lreq) begin
      lreq_outstanding_r <= 1'b1;
      lresp_valid_r <= 1'b0;
    end else if (i_lresp_valid) begin
      lreq_outstanding_r <= 1'b0;
      lresp_valid_r <= 1'b1;
      lresp_r <= i_lresp;
    end
  end

  // STATUS AND INTERRUPTS
  logic               weight_error_r;
  logic [NUM_IRQ-1:0] irq_status_r;
  logic [NUM_IRQ-1:0] irq_enable_r;
  logic [NUM_IRQ-1:0] irq_set;
  logic [NUM_IRQ-1:0] irq_status_nxt;
  logic [NUM_IRQ-1:0] irq_enable_nxt;
  logic               irq_r;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_DROPPED_PACKET] = |events_r.dropped_packet;
    irq_set[IRQ_LOST_ROUNDS] = events_r.lost_rounds;
    irq_set[IRQ_RING_OVERFLOW] = events_r.ring_overflow;
    irq_set[IRQ_OVERRUN] = events_r.overrun_x || events_r.overrun_z;
    irq_set[IRQ_FAILED_WINDOW] = events_r.failed_window;
    irq_set[IRQ_LATE_WINDOW] = events_r.late_window;
    irq_set[IRQ_WEIGHT_ERROR] = weight_fault;
    irq_set[IRQ_LOGICAL_DONE] = i_lresp_valid;

    // An event in the same cycle as a clear stays set.
    irq_status_nxt = irq_status_r;
    if (do_irq_w1c) begin
      irq_status_nxt &= ~w_data_r[NUM_IRQ-1:0];
    end
    irq_status_nxt |= irq_set;

    irq_enable_nxt = do_irq_enable ? w_data_r[NUM_IRQ-1:0] : irq_enable_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r <= 1'b0;
      weight_error_r <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_r <= |(irq_status_nxt & irq_enable_nxt);
      if (weight_fault) begin
        weight_error_r <= 1'b1;
      end else if (do_status_w1c && w_data_r[STATUS_WEIGHT_ERR_BIT]) begin
        weight_error_r <= 1'b0;
      end
    end
  end

  assign o_irq = irq_r;

  // STATISTICS
  logic [NUM_COUNTERS-1:0][AXIL_DATA_W-1:0] counters;
  logic [   HIST_BINS-1:0][AXIL_DATA_W-1:0] hist;

  rk_host_stats u_stats (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_events  (events_r),
      .i_clear   (do_stats_clear),
      .o_counters(counters),
      .o_hist    (hist)
  );

  // READ CHANNEL
  // The address is registered before the decode, so a read takes two cycles. A FRAME_DATA read
  // takes a third, in which the frame's registered word is loaded.
  logic                   ar_held_r;
  logic                   frame_wait_r;
  logic [AXIL_ADDR_W-1:0] ar_addr_r;
  logic                   rvalid_r;
  logic [AXIL_DATA_W-1:0] rdata_r;
  logic [            1:0] rresp_r;
  logic [AXIL_DATA_W-1:0] rd_value;
  logic                   rd_mapped;
  logic [     WORD_W-1:0] rd_word;
  logic                   rd_frame;
  logic [     WORD_W-1:0] ar_word;

  assign o_axil_arready = !ar_held_r && !frame_wait_r && !rvalid_r;
  assign ar_word = word_of(i_axil_araddr);
  assign frame_read_start = i_axil_arvalid && o_axil_arready && (ar_word == FRAME_DATA_WORD);
  assign rd_word = word_of(ar_addr_r);
  assign rd_frame = (rd_word == FRAME_DATA_WORD);

  always_comb begin
    rd_value  = '0;
    rd_mapped = 1'b1;
    case (rd_word)
      word_of(REG_ID): rd_value = ID_VALUE;
      word_of(REG_VERSION): rd_value = VERSION_VALUE;
      word_of(
          REG_STATUS
      ): begin
        rd_value[STATUS_READY_BIT] = i_ready;
        rd_value[STATUS_WEIGHT_ERR_BIT] = weight_error_r;
      end
      word_of(REG_IRQ_STATUS): rd_value[NUM_IRQ-1:0] = irq_status_r;
      word_of(REG_IRQ_ENABLE): rd_value[NUM_IRQ-1:0] = irq_enable_r;
      word_of(REG_BUDGET_X): rd_value[FIELD_W-1:0] = budget_x_r;
      word_of(REG_BUDGET_Z): rd_value[FIELD_W-1:0] = budget_z_r;
      word_of(REG_DEADLINE): rd_value[FIELD_W-1:0] = deadline_r;
      word_of(REG_FRAME_ADDR): rd_value[FRAME_ADDR_W-1:0] = frame_addr_r;
      word_of(
          REG_FRAME_DATA
      ), word_of(
          REG_FRAME_CLEAR
      ), word_of(
          REG_STATS_CLEAR
      ), word_of(
          REG_WEIGHT_CMD
      ), word_of(
          REG_LOGICAL_REQ
      ):
      rd_value = '0;
      word_of(
          REG_LOGICAL_RESP
      ): begin
        // The last response stays hidden while a new request is outstanding
        if (!lreq_outstanding_r) begin
          rd_value[LRESP_VALID_BIT]   = lresp_valid_r;
          rd_value[LRESP_RESULT_BIT]  = lresp_r.result;
          rd_value[LRESP_INVALID_BIT] = lresp_r.invalid;
          rd_value[LRESP_EXPIRED_BIT] = lresp_r.expired;
        end
        rd_value[LRESP_BUSY_BIT] = lreq_outstanding_r;
      end
      default: begin
        rd_mapped = 1'b0;
        if (rd_word[WORD_W-1:PATCH_W] == PATCH_CFG_WORD[WORD_W-1:PATCH_W]) begin
          rd_mapped = 1'b1;
          rd_value  = cfg_to_word(i_pending_cfg[rd_word[PATCH_W-1:0]]);
        end
        if (rd_word[WORD_W-1:PATCH_W] == PATCH_ACTIVE_WORD[WORD_W-1:PATCH_W]) begin
          rd_mapped = 1'b1;
          rd_value  = cfg_to_word(i_active_cfg[rd_word[PATCH_W-1:0]]);
        end
        if ((rd_word >= COUNTER_WORD) && (rd_word < COUNTER_WORD + WORD_W'(NUM_COUNTERS))) begin
          rd_mapped = 1'b1;
          rd_value  = counters[4'(rd_word-COUNTER_WORD)];
        end
        if ((rd_word >= HIST_WORD) && (rd_word < HIST_WORD + WORD_W'(HIST_BINS))) begin
          rd_mapped = 1'b1;
          rd_value  = hist[4'(rd_word-HIST_WORD)];
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_held_r <= 1'b0;
      frame_wait_r <= 1'b0;
      rvalid_r <= 1'b0;
      rresp_r <= RESP_OKAY;
    end else begin
      if (i_axil_arvalid && o_axil_arready) begin
        ar_held_r <= 1'b1;
      end else if (ar_held_r) begin
        ar_held_r <= 1'b0;
        frame_wait_r <= rd_frame;
        rvalid_r <= !rd_frame;
        rresp_r <= rd_mapped ? RESP_OKAY : RESP_SLVERR;
      end else if (frame_wait_r) begin
        frame_wait_r <= 1'b0;
        rvalid_r <= 1'b1;
      end else if (rvalid_r && i_axil_rready) begin
        rvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_axil_arvalid && o_axil_arready) begin
      ar_addr_r <= i_axil_araddr;
    end
    if (ar_held_r) begin
      rdata_r <= rd_mapped ? rd_value : '0;
    end
    if (frame_wait_r) begin
      rdata_r <= i_frame_data;
    end
  end

  assign o_axil_rvalid = rvalid_r;
  assign o_axil_rdata  = rdata_r;
  assign o_axil_rresp  = rresp_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_bvalid && !i_axil_bready |=> o_axil_bvalid && $stable(
      o_axil_bresp
  ));
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_rvalid && !i_axil_rready |=> o_axil_rvalid && $stable(
      {o_axil_rdata, o_axil_rresp}
  ));
  a_wcmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wcmd_valid && !i_wcmd_ready |=> o_wcmd_valid && $stable(
      o_wcmd
  ));
  a_clear_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_clear_valid && !i_clear_ready |=> o_clear_valid && $stable(
      o_clear_patches
  ));
  a_lreq_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lreq_valid && !i_lreq_ready |=> o_lreq_valid && $stable(
      o_lreq
  ));
  a_master_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axil_awvalid && !o_axil_awready |=> i_axil_awvalid && $stable(
      i_axil_awaddr
  ));
  a_master_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axil_wvalid && !o_axil_wready |=> i_axil_wvalid && $stable(
      {i_axil_wdata, i_axil_wstrb}
  ));
  a_master_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axil_arvalid && !o_axil_arready |=> i_axil_arvalid && $stable(
      i_axil_araddr
  ));
  a_wcmd_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wcmd_done |-> (wr_state_r == WR_WCMD_WAIT));
  a_frame_wake_before_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      do_frame_clear || do_lreq |=> o_clear_valid || o_lreq_valid);
  a_frame_wake_before_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      frame_read_start |=> ar_held_r && rd_frame ##1 frame_wait_r);
  a_single_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (wr_state_r != WR_IDLE) |-> aw_held_r && w_held_r);
  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_irq == |($past(
      irq_status_nxt
  ) & $past(
      irq_enable_nxt
  )));
  a_config_basis_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wcmd_valid && (o_wcmd.kind == WCMD_CONFIG) |->
      (o_wcmd.cfg.basis inside {BASIS_NONE, BASIS_X, BASIS_Z}));
`endif

endmodule
