// Peel side of the lane backend: node RAM, edge banks, the peeler and the clear behind it.
module rk_lane_peel
  import rk_pkg::*;
  import rk_lattice_pkg::*;
#(
    parameter stype_e TYPE = TYPE_X
) (
    // Clock and unit enables
    input  logic                                          i_clk,
    input  logic                                          i_engine_en,
    input  logic                                          i_peel_en,
    input  logic                                          i_rst_n,
    // Engine node RAM port
    input  logic                                          i_engine_node_rd_en,
    input  logic    [   NODE_WORD_W-1:0]                  i_engine_node_rd_addr,
    output logic    [    RAM_DATA_W-1:0]                  o_node_rd_data,
    input  logic                                          i_engine_node_wr_en,
    input  logic    [   NODE_WORD_W-1:0]                  i_engine_node_wr_addr,
    input  logic    [    RAM_DATA_W-1:0]                  i_engine_node_wr_data,
    input  logic    [    RAM_DATA_W-1:0]                  i_engine_node_wr_mask,
    // Engine edge bank ports
    input  logic    [NUM_EDGE_BANKS-1:0]                  i_engine_edge_rd_en,
    input  logic    [NUM_EDGE_BANKS-1:0][EDGE_WORD_W-1:0] i_engine_edge_rd_addr,
    output logic    [NUM_EDGE_BANKS-1:0][ RAM_DATA_W-1:0] o_edge_rd_data,
    input  logic    [NUM_EDGE_BANKS-1:0]                  i_engine_edge_wr_en,
    input  logic    [NUM_EDGE_BANKS-1:0][EDGE_WORD_W-1:0] i_engine_edge_wr_addr,
    input  logic    [NUM_EDGE_BANKS-1:0][ RAM_DATA_W-1:0] i_engine_edge_wr_data,
    input  logic    [NUM_EDGE_BANKS-1:0][ RAM_DATA_W-1:0] i_engine_edge_wr_mask,
    // Touched list in the engine unit
    output logic                                          o_touched_rd_en,
    output logic    [     TOUCHED_W-1:0]                  o_touched_rd_addr,
    input  node_t                                         i_touched_rd_data,
    input  logic    [       COUNT_W-1:0]                  i_touched_count,
    // Engine hand-off
    input  job_t                                          i_peel_job,
    input  status_e                                       i_peel_status,
    output logic                                          o_peel_done,
    input  logic                                          i_peel_active,
    // Peeler streams to the commit merge
    output logic                                          o_peel_commit_valid,
    input  logic                                          i_peel_commit_ready,
    output commit_t                                       o_peel_commit,
    output logic                                          o_peel_cut_valid,
    input  logic                                          i_peel_cut_ready,
    output cut_t                                          o_peel_cut,
    // Clock enable requests
    output logic                                          o_busy,
    output logic                                          o_wake
);

  localparam int NODE_DEPTH = 1 << NODE_WORD_W;
  localparam int EDGE_DEPTH = 1 << EDGE_WORD_W;
  localparam int ENTRY_BITS = $bits(node_entry_t);
  localparam int SLOT_BITS = $bits(edge_slot_t);
  localparam int CLEAR_DEPTH = 16;
  localparam int CLEAR_FIFO_W = $clog2(CLEAR_DEPTH + 1);
  localparam int CLEAR_LAG = 4;  // touched reads that must follow an entry before it is cleared

  // CLOCK GATES
  // The lane memories are shared by the growth engine and the peeler.
  logic peel_clk;
  logic mem_clk;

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

  // PEELER SIDE
  logic peel_start;
  logic peel_done;
  logic peel_clear_done;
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
  logic node_wr_en;
  logic [NODE_WORD_W-1:0] node_wr_addr;
  logic [RAM_DATA_W-1:0] node_wr_data;
  logic [RAM_DATA_W-1:0] node_wr_mask;
  logic [NUM_EDGE_BANKS-1:0] edge_rd_en;
  logic [NUM_EDGE_BANKS-1:0][EDGE_WORD_W-1:0] edge_rd_addr;
  logic [NUM_EDGE_BANKS-1:0] edge_wr_en;
  logic [NUM_EDGE_BANKS-1:0][EDGE_WORD_W-1:0] edge_wr_addr;
  logic [NUM_EDGE_BANKS-1:0][RAM_DATA_W-1:0] edge_wr_data;
  logic [NUM_EDGE_BANKS-1:0][RAM_DATA_W-1:0] edge_wr_mask;

  // PEELER
  rk_peeler #(
      .TYPE(TYPE)
  ) u_peeler (
      .i_clk            (peel_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (peel_start),
      .i_job            (i_peel_job),
      .i_status         (i_peel_status),
      .i_touched_count  (i_touched_count),
      .o_done           (peel_done),
      .o_node_rd_en     (peel_node_rd_en),
      .o_node_rd_addr   (peel_node_rd_addr),
      .i_node_rd_data   (o_node_rd_data),
      .o_node_wr_en     (peel_node_wr_en),
      .o_node_wr_addr   (peel_node_wr_addr),
      .o_node_wr_data   (peel_node_wr_data),
      .o_node_wr_mask   (peel_node_wr_mask),
      .o_edge_rd_en     (peel_edge_rd_en),
      .o_edge_rd_addr   (peel_edge_rd_addr),
      .i_edge_rd_data   (o_edge_rd_data),
      .o_touched_rd_en  (peel_touched_rd_en),
      .o_touched_rd_addr(peel_touched_rd_addr),
      .i_touched_rd_data(i_touched_rd_data),
      .o_commit_valid   (o_peel_commit_valid),
      .i_commit_ready   (i_peel_commit_ready),
      .o_commit         (o_peel_commit),
      .o_cut_valid      (o_peel_cut_valid),
      .i_cut_ready      (i_peel_cut_ready),
      .o_cut            (o_peel_cut),
      .o_busy           (peel_busy)
  );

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
  assign clear_tail_rd_en = (clear_state_r == C_TAIL) && (clear_next_r < i_touched_count) &&
      (32'(clear_count) + 32'(clear_pending_r) < CLEAR_DEPTH);
  assign clear_owed = (clear_state_r == C_TAIL) ||
      (32'(clear_taken_r) + CLEAR_LAG <= 32'(clear_read_r));
  assign clear_go = clear_valid && clear_owed && !peel_node_wr_en;
  assign clear_tail_start = (clear_state_r == C_PEEL) && o_peel_commit_valid &&
      (o_peel_commit.kind == COMMIT_END);
  assign peel_clear_done = (clear_state_r == C_TAIL) && (clear_next_r == i_touched_count) &&
      !clear_pending_r && !clear_valid && (clear_peel_done_r || peel_done);

  rk_fifo #(
      .WIDTH(NODE_W),
      .DEPTH(CLEAR_DEPTH)
  ) u_clear_fifo (
      .i_clk       (peel_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(clear_push),
      .o_push_ready(clear_ready),
      .i_push_data (i_touched_rd_data),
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
          if (!i_peel_active) begin
            clear_state_r <= C_IDLE;
          end
        end
        default: clear_state_r <= C_IDLE;
      endcase
    end
  end

  // The done is held until the engine has left its commit state, because the engine clock may be
  // stopped in the cycle the clear ends.
  assign peel_start  = i_peel_active && (clear_state_r == C_IDLE);
  assign o_peel_done = i_peel_active && (clear_state_r == C_DONE);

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

  // CLOCK ENABLE REQUESTS
  assign o_busy = peel_busy || (clear_state_r != C_IDLE);
  assign o_wake = peel_start;

  // PORT OWNERSHIP
  always_comb begin
    if (i_peel_active) begin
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
    end else begin
      node_rd_en   = i_engine_node_rd_en;
      node_rd_addr = i_engine_node_rd_addr;
      node_wr_en   = i_engine_node_wr_en;
      node_wr_addr = i_engine_node_wr_addr;
      node_wr_data = i_engine_node_wr_data;
      node_wr_mask = i_engine_node_wr_mask;
      edge_rd_en   = i_engine_edge_rd_en;
      edge_rd_addr = i_engine_edge_rd_addr;
      edge_wr_en   = i_engine_edge_wr_en;
      edge_wr_addr = i_engine_edge_wr_addr;
      edge_wr_data = i_engine_edge_wr_data;
      edge_wr_mask = i_engine_edge_wr_mask;
    end
  end

  // The clear's tail takes the touched list's read port once the peeler's scan has ended.
  assign o_touched_rd_en = (clear_state_r == C_TAIL) ? clear_tail_rd_en : peel_touched_rd_en;
  assign o_touched_rd_addr = (clear_state_r == C_TAIL) ? clear_next_r[TOUCHED_W-1:0] :
      peel_touched_rd_addr;

  // MEMORIES
  rk_sram_1r1w #(
      .DEPTH(NODE_DEPTH),
      .WIDTH(RAM_DATA_W)
  ) u_node_ram (
      .i_clk    (mem_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (node_rd_en),
      .i_rd_addr(node_rd_addr),
      .o_rd_data(o_node_rd_data),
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
        .o_rd_data(o_edge_rd_data[bank]),
        .i_wr_en  (edge_wr_en[bank]),
        .i_wr_addr(edge_wr_addr[bank]),
        .i_wr_data(edge_wr_data[bank]),
        .i_wr_mask(edge_wr_mask[bank])
    );
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // While the peeler owns the memories the engine stays off every port.
  a_engine_quiet :
  assert property (@(posedge mem_clk) disable iff (!i_rst_n)
      i_peel_active |-> !(i_engine_node_rd_en || i_engine_node_wr_en ||
      (i_engine_edge_rd_en != '0) || (i_engine_edge_wr_en != '0)));
  a_peeler_quiet :
  assert property (@(posedge mem_clk) disable iff (!i_rst_n)
      !i_peel_active |-> !(peel_node_rd_en || peel_node_wr_en || peel_touched_rd_en ||
      (peel_edge_rd_en != '0)));
  a_peel_start_active :
  assert property (@(posedge peel_clk) disable iff (!i_rst_n) peel_start |-> i_peel_active);
  a_peel_busy :
  assert property (@(posedge peel_clk) disable iff (!i_rst_n) peel_busy |-> i_peel_active);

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
      (clear_state_r == C_PEEL) || (clear_state_r == C_TAIL) |-> i_peel_active);
  a_clear_tail_alone :
  assert property (@(posedge peel_clk) disable iff (!i_rst_n)
      clear_state_r == C_TAIL |-> !peel_busy || !(peel_touched_rd_en || peel_node_wr_en));
  a_clear_tail_first :
  assert property (@(posedge peel_clk) disable iff (!i_rst_n) peel_done |-> clear_state_r == C_TAIL);
  a_clear_all :
  assert property (@(posedge peel_clk) disable iff (!i_rst_n)
      peel_clear_done |-> clear_taken_r == i_touched_count);
`endif

endmodule
