// Fusion list of one growth pass and its walk into one merge request per filled direction.
module rk_engine_fusion
  import rk_pkg::*;
#(
    parameter int DEPTH = 512,
    localparam int LIST_ADDR_W = $clog2(DEPTH),
    localparam int LIST_COUNT_W = LIST_ADDR_W + 1
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_clear,
    // Records from the growth pass
    input  logic      i_push_valid,
    input  node_t     i_push_node,
    input  dir_mask_t i_push_mask,
    output logic      o_full,
    // Walk
    input  logic      i_fetch,
    input  logic      i_run,
    input  logic      i_req_free,
    output logic      o_gen,
    output node_t     o_node,
    output dir_e      o_dir,
    output logic      o_empty
);

  localparam int ENTRY_W = NODE_W + NUM_DIRS;

  logic [LIST_COUNT_W-1:0] count_r;
  logic wr_en;
  logic rd_en;
  logic [ENTRY_W-1:0] rd_data;
  logic [LIST_COUNT_W-1:0] index_r;
  logic pending_r;
  logic ahead_valid_r;
  node_t ahead_node_r;
  dir_mask_t ahead_mask_r;
  logic entry_valid_r;
  node_t entry_node_r;
  dir_mask_t entry_mask_r;
  dir_mask_t entry_pick;
  logic entry_free;
  logic entry_load;
  logic ahead_free;

  assign o_full = (count_r == LIST_COUNT_W'(DEPTH));
  assign wr_en  = i_push_valid && !o_full;

  rk_sram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) u_list (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (rd_en),
      .i_rd_addr(index_r[LIST_ADDR_W-1:0]),
      .o_rd_data(rd_data),
      .i_wr_en  (wr_en),
      .i_wr_addr(count_r[LIST_ADDR_W-1:0]),
      .i_wr_data({i_push_node, i_push_mask}),
      .i_wr_mask('1)
  );

  // WALK
  // One record is held ahead of the one being split. Records are fetched while the pass still
  // runs, but a request only leaves once the engine runs the fuse.
  assign o_gen = i_run && entry_valid_r && i_req_free;
  assign entry_pick = entry_mask_r & ~(entry_mask_r - 1'b1);
  assign entry_free = !entry_valid_r || (o_gen && (entry_mask_r == entry_pick));
  assign entry_load = i_fetch && entry_free && ahead_valid_r;
  assign ahead_free = !ahead_valid_r || entry_load;
  assign rd_en = i_fetch && !pending_r && ahead_free && (index_r < count_r);
  assign o_node = entry_node_r;
  assign o_empty = !entry_valid_r && !ahead_valid_r && !pending_r && (index_r == count_r);

  always_comb begin
    o_dir = DIR_UP;
    for (int d = NUM_DIRS - 1; d >= 0; d--) begin
      if (entry_mask_r[d]) begin
        o_dir = dir_e'(d);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      count_r <= '0;
      index_r <= '0;
      pending_r <= 1'b0;
      ahead_valid_r <= 1'b0;
      entry_valid_r <= 1'b0;
    end else begin
      pending_r <= rd_en;
      if (wr_en) begin
        count_r <= count_r + 1'b1;
      end
      if (rd_en) begin
        index_r <= index_r + 1'b1;
      end
      if (pending_r) begin
        ahead_valid_r <= 1'b1;
      end else if (entry_load) begin
        ahead_valid_r <= 1'b0;
      end
      if (entry_load) begin
        entry_valid_r <= 1'b1;
      end else if (entry_free) begin
        entry_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pending_r) begin
      {ahead_node_r, ahead_mask_r} <= rd_data;
    end
    if (entry_load) begin
      entry_node_r <= ahead_node_r;
      entry_mask_r <= ahead_mask_r;
    end else if (o_gen) begin
      entry_mask_r <= entry_mask_r & ~entry_pick;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_entry_has_direction :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) entry_valid_r |-> entry_mask_r != '0);
  a_walk_behind_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) index_r <= count_r);
  a_ahead_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r |-> !ahead_valid_r);
`endif

endmodule
