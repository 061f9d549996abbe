// Lane backend: growth engine with union-find, peeler, commit merge and the lane memories.
module rk_lane_backend
  import rk_pkg::*;
  import rk_lattice_pkg::*;
#(
    parameter stype_e TYPE = TYPE_X
) (
    // Clock and unit enables
    input  logic                        i_clk,
    input  logic                        i_pre_en,
    input  logic                        i_engine_en,
    input  logic                        i_peel_en,
    input  logic                        i_rst_n,
    // Jobs taken by the lane
    input  logic                        i_job_taken,
    output logic                        o_lane_ready,
    // Predecoder hand-off
    input  logic                        i_pre_job_valid,
    output logic                        o_pre_job_ready,
    input  job_t                        i_pre_job,
    input  logic                        i_pre_load_valid,
    output logic                        o_pre_load_ready,
    input  load_t                       i_pre_load,
    input  logic                        i_order_valid,
    output logic                        o_order_ready,
    input  pre_order_t                  i_order,
    input  logic                        i_corr_valid,
    output logic                        o_corr_ready,
    input  pre_corr_t                   i_corr,
    // Commit to the Pauli frame
    output logic                        o_commit_valid,
    input  logic                        i_commit_ready,
    output commit_t                     o_commit,
    // Cut toggles and done to the window manager
    output logic                        o_cut_valid,
    input  logic                        i_cut_ready,
    output cut_t                        o_cut,
    // Weight table
    output logic                        o_wt_rd_en,
    output logic       [ WT_ADDR_W-1:0] o_wt_rd_addr,
    input  logic       [RAM_DATA_W-1:0] i_wt_rd_data,
    // Budget
    output logic                        o_job_start,
    output stamp_t                      o_job_close_time,
    output logic                        o_budget_run,
    input  logic                        i_overrun,
    output logic       [     PATCH_W:0] o_held,
    // Status
    output logic                        o_ready,
    output logic                        o_ev_escalation,
    output logic                        o_ev_overrun,
    // Clock enable requests
    output logic                        o_pre_busy,
    output logic                        o_engine_busy,
    output logic                        o_engine_wake,
    output logic                        o_peel_busy,
    output logic                        o_peel_wake
);

  localparam int NODE_DEPTH = 1 << NODE_WORD_W;
  localparam int EDGE_DEPTH = 1 << EDGE_WORD_W;
  localparam int TOUCHED_PACK = 4;  // list entries a RAM word
  localparam int TOUCHED_SLOT_W = $clog2(TOUCHED_PACK);
  localparam int TOUCHED_WORDS = (1 << TOUCHED_W) / TOUCHED_PACK;
  localparam int ENTRY_BITS = $bits(node_entry_t);
  localparam int SLOT_BITS = $bits(edge_slot_t);
  localparam int CLEAR_DEPTH = 16;
  localparam int CLEAR_FIFO_W = $clog2(CLEAR_DEPTH + 1);
  localparam int CLEAR_LAG = 4;  // touched reads that must follow an entry before it is cleared

  // CLOCK GATES
  // The lane memories are shared by the growth engine and the peeler.
  logic pre_clk;
  logic engine_clk;
  logic peel_clk;
  logic mem_clk;

  rk_clock_gate u_pre_gate (
      .i_clk    (i_clk),
      .i_en     (i_pre_en),
      .i_test_en(1'b0),
      .o_clk    (pre_clk)
  );

  rk_clock_gate u_engine_gate (
      .i_clk    (i_clk),
      .i_en     (i_engine_en),
      .i_test_en(1'b0),
      .o_clk    (engine_clk)
  );

  rk_clock_gate u_peel_gate (
      .i_clk    (i_clk),
      .i_en     (i_peel_en),
      .i_test_en(1'b0),
      .o_clk    (peel_clk)
  );

  rk_clock_gate u_mem_gate (
      .i_clk    (i_clk),
      .i_en     (i_engine_en || i_peel_en),
      .i_test_en(1'b0),
      .o_clk    (mem_clk)
  );

  // ENGINE SIDE
  logic engine_node_rd_en;
  logic [NODE_WORD_W-1:0] engine_node_rd_addr;
  logic engine_node_wr_en;
  logic [NODE_WORD_W-1:0] engine_node_wr_addr;
  logic [RAM_DATA_W-1:0] engine_node_wr_data;
  logic [RAM_DATA_W-1:0] engine_node_wr_mask;
  logic [NUM_EDGE_BANKS-1:0] engine_edge_rd_en;
  logic [NUM_EDGE_BANKS-1:0][EDGE_WORD_W-1:0] engine_edge_rd_addr;
  logic [NUM_EDGE_BANKS-1:0] engine_edge_wr_en;
  logic [NUM_EDGE_BANKS-1:0][EDGE_WORD_W-1:0] engine_edge_wr_addr;
  logic [NUM_EDGE_BANKS-1:0][RAM_DATA_W-1:0] engine_edge_wr_data;
  logic [NUM_EDGE_BANKS-1:0][RAM_DATA_W-1:0] engine_edge_wr_mask;
  logic touched_wr_en;
  logic [TOUCHED_W-1:0] touched_wr_addr;
  node_t touched_wr_data;
  logic engine_touched_rd_en;
  logic [TOUCHED_W-1:0] engine_touched_rd_addr;
  logic [COUNT_W-1:0] touched_count;

  // PEELER SIDE
  logic peel_start;
  job_t peel_job;
  status_e peel_status;
  logic peel_done;
  logic peel_clear_done;
  logic peel_active;
  logic peel_busy;
  logic peel_node_rd_en;
  logic [NODE_WORD_W-1:0] peel_node_rd_addr;
  logic peel_node_wr_en;
  logic [NODE_WORD_W-1:0] peel_node_wr_addr;
  logic [RAM_DATA_W-1:0] peel_node_wr_data;
  logic [RAM_DATA_W-1:0] peel_node_wr_mask;
  logic [NUM_EDGE_BANKS-1:0] peel_edge_rd_en;
  logic [NUM_EDGE_BANKS-1:0][EDGE_WORD_W-1:0] peel_edge_rd_addr;
  logic peel_touched_rd_en;
  logic [TOUCHED_W-1:0] peel_touched_rd_addr;

  // SHARED MEMORY PORTS
  logic node_rd_en;
  logic [NODE_WORD_W-1:0] node_rd_addr;
  logic [RAM_DATA_W-1:0] node_rd_data;
  logic node_wr_en;
  logic [NODE_WORD_W-1:0] node_wr_addr;
  logic [RAM_DATA_W-1:0] node_wr_data;
  logic [RAM_DATA_W-1:0] node_wr_mask;
  logic [NUM_EDGE_BANKS-1:0] edge_rd_en;
  logic [NUM_EDGE_BANKS-1:0][EDGE_WORD_W-1:0] edge_rd_addr;
  logic [NUM_EDGE_BANKS-1:0][RAM_DATA_W-1:0] edge_rd_data;
  logic [NUM_EDGE_BANKS-1:0] edge_wr_en;
  logic [NUM_EDGE_BANKS-1:0][EDGE_WORD_W-1:0] edge_wr_addr;
  logic [NUM_EDGE_BANKS-1:0][RAM_DATA_W-1:0] edge_wr_data;
  logic [NUM_EDGE_BANKS-1:0][RAM_DATA_W-1:0] edge_wr_mask;
  logic touched_rd_en;
  logic [TOUCHED_W-1:0] touched_rd_addr;
  node_t touched_rd_data;

  // LANE READY
  // The lane takes nothing until the engine has scrubbed its memories. The engine's ready is copied
  // into the predecoder's clock, because a reset may reach the engine a cycle after the predecoder.
  logic lane_ready_r;

  always_ff @(posedge pre_clk) begin
    if (!i_rst_n) begin
      lane_ready_r <= 1'b0;
    end else begin
      lane_ready_r <= o_ready;
    end
  end

  assign o_lane_ready = lane_ready_r;

  // CROSSINGS BETWEEN THE GATED CLOCKS
  // A transfer between two units counts only in a cycle where both clocks run, so the valid is
  // masked with the sender's enable and the ready with the receiver's. Both sides then see the
  // same handshake.
  logic engine_job_valid;
  logic engine_job_ready;
  logic engine_load_valid;
  logic engine_load_ready;
  logic peel_commit_valid;
  logic peel_commit_ready;
  commit_t peel_commit;
  logic peel_cut_valid;
  logic peel_cut_ready;
  cut_t peel_cut;
  logic merge_commit_ready;
  logic merge_cut_ready;

  assign engine_job_valid = i_pre_job_valid && i_pre_en;
  assign o_pre_job_ready = engine_job_ready && i_engine_en;
  assign engine_load_valid = i_pre_load_valid && i_pre_en;
  assign o_pre_load_ready = engine_load_ready && i_engine_en;
  assign peel_commit_ready = merge_commit_ready && i_pre_en;
  assign peel_cut_ready = merge_cut_ready && i_pre_en;

  // ENGINE
  logic engine_peel_start;
  logic engine_peel_done;
  logic engine_busy;

  rk_cluster_engine #(
      .TYPE         (TYPE),
      .CLEAR_BY_LANE(1'b1)
  ) u_engine (
      .i_clk            (engine_clk),
      .i_rst_n          (i_rst_n),
      .i_job_valid      (engine_job_valid),
      .o_job_ready      (engine_job_ready),
      .i_job            (i_pre_job),
      .i_load_valid     (engine_load_valid),
      .o_load_ready     (engine_load_ready),
      .i_load           (i_pre_load),
      .o_wt_rd_en       (o_wt_rd_en),
      .o_wt_rd_addr     (o_wt_rd_addr),
      .i_wt_rd_data     (i_wt_rd_data),
      .o_node_rd_en     (engine_node_rd_en),
      .o_node_rd_addr   (engine_node_rd_addr),
      .i_node_rd_data   (node_rd_data),
      .o_node_wr_en     (engine_node_wr_en),
      .o_node_wr_addr   (engine_node_wr_addr),
      .o_node_wr_data   (engine_node_wr_data),
      .o_node_wr_mask   (engine_node_wr_mask),
      .o_edge_rd_en     (engine_edge_rd_en),
      .o_edge_rd_addr   (engine_edge_rd_addr),
      .i_edge_rd_data   (edge_rd_data),
      .o_edge_wr_en     (engine_edge_wr_en),
      .o_edge_wr_addr   (engine_edge_wr_addr),
      .o_edge_wr_data   (engine_edge_wr_data),
      .o_edge_wr_mask   (engine_edge_wr_mask),
      .o_touched_wr_en  (touched_wr_en),
      .o_touched_wr_addr(touched_wr_addr),
      .o_touched_wr_data(touched_wr_data),
      .o_touched_rd_en  (engine_touched_rd_en),
      .o_touched_rd_addr(engine_touched_rd_addr),
      .i_touched_rd_data(touched_rd_data),
      .o_touched_count  (touched_count),
      .o_peel_start     (engine_peel_start),
      .o_peel_job       (peel_job),
      .o_peel_status    (peel_status),
      .i_peel_done      (engine_peel_done),
      .o_peel_active    (peel_active),
      .o_job_start      (o_job_start),
      .o_budget_run     (o_budget_run),
      .i_overrun        (i_overrun),
      .o_ready          (o_ready),
      .o_ev_escalation  (o_ev_escalation),
      .o_ev_overrun     (o_ev_overrun),
      .o_busy           (engine_busy)
  );

  // The peeler starts from the level of peel_active instead, because the engine clock may stop
  // while the start pulse is still in its flop.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_peel_start;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_peel_start = engine_peel_start;

  // The close time is held in the engine's job register from the cycle before the start.
  assign o_job_close_time  = peel_job.close_time;

  // PEELER
  rk_peeler #(
      .TYPE(TYPE)
  ) u_peeler (
      .i_clk            (peel_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (peel_start),
      .i_job            (peel_job),
      .i_status         (peel_status),
      .i_touched_count  (touched_count),
      .o_done           (peel_done),
      .o_node_rd_en     (peel_node_rd_en),
      .o_node_rd_addr   (peel_node_rd_addr),
      .i_node_rd_data   (node_rd_data),
      .o_node_wr_en     (peel_node_wr_en),
      .o_node_wr_addr   (peel_node_wr_addr),
      .o_node_wr_data   (peel_node_wr_data),
      .o_node_wr_mask   (peel_node_wr_mask),
      .o_edge_rd_en     (peel_edge_rd_en),
      .o_edge_rd_addr   (peel_edge_rd_addr),
      .i_edge_rd_data   (edge_rd_data),
      .o_touched_rd_en  (peel_touched_rd_en),
      .o_touched_rd_addr(peel_touched_rd_addr),
      .i_touched_rd_data(touched_rd_data),
      .o_commit_valid   (peel_commit_valid),
      .i_commit_ready   (peel_commit_ready),
      .o_commit         (peel_commit),
      .o_cut_valid      (peel_cut_valid),
      .i_cut_ready      (peel_cut_ready),
      .o_cut            (peel_cut),
      .o_busy           (peel_busy)
  );

  // COMMIT MERGE
  logic merge_busy;
  logic merge_job_commit;
  logic merge_job_engine;

  rk_lane_merge u_merge (
      .i_clk              (pre_clk),
      .i_rst_n            (i_rst_n),
      .i_order_valid      (i_order_valid),
      .o_order_ready      (o_order_ready),
      .i_order            (i_order),
      .i_corr_valid       (i_corr_valid),
      .o_corr_ready       (o_corr_ready),
      .i_corr             (i_corr),
      .i_peel_commit_valid(peel_commit_valid && i_peel_en),
      .o_peel_commit_ready(merge_commit_ready),
      .i_peel_commit      (peel_commit),
      .i_peel_cut_valid   (peel_cut_valid && i_peel_en),
      .o_peel_cut_ready   (merge_cut_ready),
      .i_peel_cut         (peel_cut),
      .o_job_commit       (merge_job_commit),
      .o_job_engine       (merge_job_engine),
      .o_commit_valid     (o_commit_valid),
      .i_commit_ready     (i_commit_ready),
      .o_commit           (o_commit),
      .o_cut_valid        (o_cut_valid),
      .i_cut_ready        (i_cut_ready),
      .o_cut              (o_cut),
      .o_busy             (merge_busy)
  );

  // HELD JOBS
  // Jobs taken from the window manager whose header has not gone to commit, less the engine's own
  // job, which stays counted as the engine's until its header leaves the merge. The engine takes a
  // job only after its previous header has left, so it holds at most one.
  localparam int HELD_W = PATCH_W + 1;

  logic engine_taken;
  logic engine_commit;
  logic [HELD_W-1:0] held_r;
  logic [HELD_W-1:0] held_nxt;
  logic engine_held_r;
  logic engine_held_nxt;
  logic [HELD_W-1:0] waiting_r;

  assign engine_taken = i_pre_job_valid && o_pre_job_ready;
  assign engine_commit = merge_job_commit && merge_job_engine;
  assign held_nxt = held_r + HELD_W'(i_job_taken) - HELD_W'(merge_job_commit);
  assign engine_held_nxt = engine_taken || (engine_held_r && !engine_commit);

  always_ff @(posedge pre_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
      engine_held_r <= 1'b0;
      waiting_r <= '0;
    end else begin
      held_r <= held_nxt;
      engine_held_r <= engine_held_nxt;
      waiting_r <= held_nxt - HELD_W'(engine_held_nxt);
    end
  end

  assign o_held = waiting_r;

  // CLEAR BEHIND THE PEEL
  // The nodes the peeler reads from the touched list are kept and cleared once the scan is three
  // entries further on. By then the walk that holds such a node has ended, and a later walk never
  // reads it or its tree edges. The rest of the list is cleared once COMMIT_END is offered, because
  // the peeler reads no memory after its scan. When the FIFO is full the capture stops for the
  // window, and the tail reads the list again from the first entry that was missed.
  typedef enum logic [1:0] {
    C_IDLE,
    C_PEEL,
    C_TAIL,
    C_DONE
  } clear_state_e;

  clear_state_e clear_state_r;
  logic [COUNT_W-1:0] clear_read_r;  // touched entries read by the peeler
  logic [COUNT_W-1:0] clear_next_r;  // next entry to enter the FIFO
  logic [COUNT_W-1:0] clear_taken_r;  // entries cleared
  logic clear_capture_r;  // peeler reads still go into the FIFO
  logic clear_pending_r;  // touched read in flight
  logic clear_peel_done_r;  // peeler done, waiting for the clear
  logic clear_tail_start;
  logic clear_tail_rd_en;
  logic clear_push;
  logic clear_ready;
  logic clear_valid;
  logic clear_go;
  logic clear_owed;
  node_t clear_node;
  logic [CLEAR_FIFO_W-1:0] clear_count;
  logic [NUM_EDGE_BANKS-1:0] clear_edge_wr_en;
  logic [NUM_EDGE_BANKS-1:0][EDGE_WORD_W-1:0] clear_edge_wr_addr;
  logic [NUM_EDGE_BANKS-1:0][RAM_DATA_W-1:0] clear_edge_wr_mask;

  assign clear_push = clear_pending_r && (clear_capture_r || (clear_state_r == C_TAIL));
  assign clear_tail_rd_en = (clear_state_r == C_TAIL) && (clear_next_r < touched_count) &&
      (32'(clear_count) + 32'(clear_pending_r) < CLEAR_DEPTH);
  assign clear_owed = (clear_state_r == C_TAIL) ||
      (32'(clear_taken_r) + CLEAR_LAG <= 32'(clear_read_r));
  assign clear_go = clear_valid && clear_owed && !peel_node_wr_en;
  assign clear_tail_start = (clear_state_r == C_PEEL) && peel_commit_valid &&
      (peel_commit.kind == COMMIT_END);
  assign peel_clear_done = (clear_state_r == C_TAIL) && (clear_next_r == touched_count) &&
      !clear_pending_r && !clear_valid && (clear_peel_done_r || peel_done);

  rk_fifo #(
      .WIDTH(NODE_W),
      .DEPTH(CLEAR_DEPTH)
  ) u_clear_fifo (
      .i_clk       (peel_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(clear_push),
      .o_push_ready(clear_ready),
      .i_push_data (touched_rd_data),
      .o_pop_valid (clear_valid),
      .i_pop_ready (clear_go),
      .o_pop_data  (clear_node),
      .o_count     (clear_count)
  );

  always_ff @(posedge peel_clk) begin
    if (!i_rst_n) begin
      clear_state_r <= C_IDLE;
      clear_read_r <= '0;
      clear_next_r <= '0;
      clear_taken_r <= '0;
      clear_capture_r <= 1'b0;
      clear_pending_r <= 1'b0;
      clear_peel_done_r <= 1'b0;
    end else begin
      clear_pending_r <= ((clear_state_r == C_PEEL) && peel_touched_rd_en && clear_capture_r) ||
          clear_tail_rd_en;
      if ((clear_state_r == C_PEEL) && peel_touched_rd_en) begin
        clear_read_r <= clear_read_r + 1'b1;
      end
      if ((clear_state_r == C_PEEL) && clear_push) begin
        if (clear_ready) begin
          clear_next_r <= clear_next_r + 1'b1;
        end else begin
          clear_capture_r <= 1'b0;
        end
      end
      if (clear_tail_rd_en) begin
        clear_next_r <= clear_next_r + 1'b1;
      end
      if (clear_go) begin
        clear_taken_r <= clear_taken_r + 1'b1;
      end
      case (clear_state_r)
        C_IDLE: begin
          if (peel_start) begin
            clear_read_r <= '0;
            clear_next_r <= '0;
            clear_taken_r <= '0;
            clear_capture_r <= 1'b1;
            clear_peel_done_r <= 1'b0;
            clear_state_r <= C_PEEL;
          end
        end
        C_PEEL: begin
          if (clear_tail_start) begin
            clear_state_r <= C_TAIL;
          end
        end
        C_TAIL: begin
          if (peel_done) begin
            clear_peel_done_r <= 1'b1;
          end
          if (peel_clear_done) begin
            clear_state_r <= C_DONE;
          end
        end
        C_DONE: begin
          if (!peel_active) begin
            clear_state_r <= C_IDLE;
          end
        end
        default: clear_state_r <= C_IDLE;
      endcase
    end
  end

  // The done is held until the engine has left its commit state, because the engine clock may be
  // stopped in the cycle the clear ends.
  assign peel_start = peel_active && (clear_state_r == C_IDLE);
  assign engine_peel_done = peel_active && (clear_state_r == C_DONE);

  // CLOCK ENABLE REQUESTS
  // The engine clock stops while the peeler works and starts again on the clear's done.
  assign o_pre_busy = merge_busy || (lane_ready_r != o_ready);
  assign o_engine_busy = engine_busy && !peel_active;
  assign o_engine_wake = i_pre_job_valid || i_pre_load_valid || engine_peel_done;
  assign o_peel_busy = peel_busy || (clear_state_r != C_IDLE);
  assign o_peel_wake = peel_start;


  always_comb begin
    edge_loc_t loc;
    clear_edge_wr_en   = '0;
    clear_edge_wr_addr = '0;
    clear_edge_wr_mask = '0;
    for (int d = 0; d < NUM_DIRS; d++) begin
      loc = node_edge_loc(TYPE, clear_node, dir_e'(d));
      clear_edge_wr_en[loc.bank] = clear_go;
      clear_edge_wr_addr[loc.bank] = edge_word(loc.addr);
      clear_edge_wr_mask[loc.bank] = RAM_DATA_W'({SLOT_BITS{1'b1}}) <<
          (SLOT_BITS * edge_slot(loc.addr));
    end
  end

  // PORT OWNERSHIP
  always_comb begin
    if (peel_active) begin
      node_rd_en = peel_node_rd_en;
      node_rd_addr = peel_node_rd_addr;
      node_wr_en = peel_node_wr_en || clear_go;
      node_wr_addr = peel_node_wr_en ? peel_node_wr_addr : node_word(clear_node);
      node_wr_data = peel_node_wr_en ? peel_node_wr_data : '0;
      node_wr_mask = peel_node_wr_en ? peel_node_wr_mask : clear_node[0] ?
          {ENTRY_BITS'('1), ENTRY_BITS'(0)} : {ENTRY_BITS'(0), ENTRY_BITS'('1)};
      edge_rd_en = peel_edge_rd_en;
      edge_rd_addr = peel_edge_rd_addr;
      edge_wr_en = clear_edge_wr_en;
      edge_wr_addr = clear_edge_wr_addr;
      edge_wr_data = '0;
      edge_wr_mask = clear_edge_wr_mask;
      touched_rd_en = (clear_state_r == C_TAIL) ? clear_tail_rd_en : peel_touched_rd_en;
      touched_rd_addr = (clear_state_r == C_TAIL) ? clear_next_r[TOUCHED_W-1:0] :
          peel_touched_rd_addr;
    end else begin
      node_rd_en = engine_node_rd_en;
      node_rd_addr = engine_node_rd_addr;
      node_wr_en = engine_node_wr_en;
      node_wr_addr = engine_node_wr_addr;
      node_wr_data = engine_node_wr_data;
      node_wr_mask = engine_node_wr_mask;
      edge_rd_en = engine_edge_rd_en;
      edge_rd_addr = engine_edge_rd_addr;
      edge_wr_en = engine_edge_wr_en;
      edge_wr_addr = engine_edge_wr_addr;
      edge_wr_data = engine_edge_wr_data;
      edge_wr_mask = engine_edge_wr_mask;
      touched_rd_en = engine_touched_rd_en;
      touched_rd_addr = engine_touched_rd_addr;
    end
  end

  // MEMORIES
  rk_sram_1r1w #(
      .DEPTH(NODE_DEPTH),
      .WIDTH(RAM_DATA_W)
  ) u_node_ram (
      .i_clk    (mem_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (node_rd_en),
      .i_rd_addr(node_rd_addr),
      .o_rd_data(node_rd_data),
      .i_wr_en  (node_wr_en),
      .i_wr_addr(node_wr_addr),
      .i_wr_data(node_wr_data),
      .i_wr_mask(node_wr_mask)
  );

  for (genvar bank = 0; bank < NUM_EDGE_BANKS; bank++) begin : g_edge_bank
    rk_sram_1r1w #(
        .DEPTH(EDGE_DEPTH),
        .WIDTH(RAM_DATA_W)
    ) u_edge_ram (
        .i_clk    (mem_clk),
        .i_rst_n  (i_rst_n),
        .i_rd_en  (edge_rd_en[bank]),
        .i_rd_addr(edge_rd_addr[bank]),
        .o_rd_data(edge_rd_data[bank]),
        .i_wr_en  (edge_wr_en[bank]),
        .i_wr_addr(edge_wr_addr[bank]),
        .i_wr_data(edge_wr_data[bank]),
        .i_wr_mask(edge_wr_mask[bank])
    );
  end

  // Four list entries share a word, written under the bit mask, so the list takes a quarter of the
  // macros. The slot of the last read picks the entry from the macro output.
  logic [TOUCHED_SLOT_W-1:0] touched_slot_r;
  logic [TOUCHED_PACK*NODE_W-1:0] touched_word;
  logic [TOUCHED_PACK*NODE_W-1:0] touched_wr_mask;

  always_ff @(posedge mem_clk) begin
    if (touched_rd_en) touched_slot_r <= touched_rd_addr[TOUCHED_SLOT_W-1:0];
  end

  assign touched_rd_data = touched_word[NODE_W*touched_slot_r+:NODE_W];
  assign touched_wr_mask = (TOUCHED_PACK * NODE_W)'({NODE_W{1'b1}}) <<
      (NODE_W * touched_wr_addr[TOUCHED_SLOT_W-1:0]);

  rk_sram_1r1w #(
      .DEPTH(TOUCHED_WORDS),
      .WIDTH(TOUCHED_PACK * NODE_W)
  ) u_touched_ram (
      .i_clk(mem_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(touched_rd_en),
      .i_rd_addr(touched_rd_addr[TOUCHED_W-1:TOUCHED_SLOT_W]),
      .o_rd_data(touched_word),
      .i_wr_en(touched_wr_en),
      .i_wr_addr(touched_wr_addr[TOUCHED_W-1:TOUCHED_SLOT_W]),
      .i_wr_data({TOUCHED_PACK{touched_wr_data}}),
      .i_wr_mask(touched_wr_mask)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_commit_stable :
  assert property (@(posedge pre_clk) disable iff (!i_rst_n)
      o_commit_valid && !i_commit_ready |=> o_commit_valid && $stable(
      o_commit
  ));
  a_cut_stable :
  assert property (@(posedge pre_clk) disable iff (!i_rst_n)
      o_cut_valid && !i_cut_ready |=> o_cut_valid && $stable(
      o_cut
  ));

  // Held jobs
  a_held_no_underflow :
  assert property (@(posedge pre_clk) disable iff (!i_rst_n)
      merge_job_commit && !i_job_taken |-> held_r != '0);
  a_held_no_overflow :
  assert property (@(posedge pre_clk) disable iff (!i_rst_n)
      i_job_taken && !merge_job_commit |-> held_r != '1);
  a_one_engine_job :
  assert property (@(posedge pre_clk) disable iff (!i_rst_n) engine_taken |-> !engine_held_r);
  a_engine_commit_held :
  assert property (@(posedge pre_clk) disable iff (!i_rst_n) engine_commit |-> engine_held_r);
  a_engine_within_held :
  assert property (@(posedge pre_clk) disable iff (!i_rst_n) engine_held_r |-> held_r != '0);

  // While the peeler owns the memories the engine stays off every port.
  a_engine_quiet :
  assert property (@(posedge mem_clk) disable iff (!i_rst_n)
      peel_active |-> !(engine_node_rd_en || engine_node_wr_en || engine_touched_rd_en ||
      touched_wr_en || (engine_edge_rd_en != '0) || (engine_edge_wr_en != '0)));
  a_peeler_quiet :
  assert property (@(posedge mem_clk) disable iff (!i_rst_n)
      !peel_active |-> !(peel_node_rd_en || peel_node_wr_en || peel_touched_rd_en ||
      (peel_edge_rd_en != '0)));
  a_peel_start_active :
  assert property (@(posedge peel_clk) disable iff (!i_rst_n) peel_start |-> peel_active);
  a_peel_busy :
  assert property (@(posedge peel_clk) disable iff (!i_rst_n) peel_busy |-> peel_active);

  // Clear behind the peel
  a_peel_reads_in_order :
  assert property (@(posedge peel_clk) disable iff (!i_rst_n)
      clear_state_r == C_PEEL && peel_touched_rd_en |->
      peel_touched_rd_addr == clear_read_r[TOUCHED_W-1:0]);
  a_clear_tail_room :
  assert property (@(posedge peel_clk) disable iff (!i_rst_n)
      clear_state_r == C_TAIL && clear_push |-> clear_ready);
  a_clear_real_node :
  assert property (@(posedge peel_clk) disable iff (!i_rst_n) clear_go |-> clear_node != BOUNDARY_NODE);
  a_clear_in_peel :
  assert property (@(posedge peel_clk) disable iff (!i_rst_n)
      (clear_state_r == C_PEEL) || (clear_state_r == C_TAIL) |-> peel_active);
  a_clear_tail_alone :
  assert property (@(posedge peel_clk) disable iff (!i_rst_n)
      clear_state_r == C_TAIL |-> !peel_busy || !(peel_touched_rd_en || peel_node_wr_en));
  a_clear_tail_first :
  assert property (@(posedge peel_clk) disable iff (!i_rst_n) peel_done |-> clear_state_r == C_TAIL);
  a_clear_all :
  assert property (@(posedge peel_clk) disable iff (!i_rst_n)
      peel_clear_done |-> clear_taken_r == touched_count);
`endif

endmodule
