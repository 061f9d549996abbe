// Frontier lists of the growth engine and the appends to them and to the touched list.
module rk_engine_front
  import rk_pkg::*;
  import rk_lattice_pkg::*;
#(
    parameter int FRONT_DEPTH  = 1024,
    parameter int FRONT_ADDR_W = $clog2(FRONT_DEPTH)
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // Sequencer
    input  logic                     i_start,
    input  logic                     i_loading,
    input  logic                     i_sel,              // list that holds F(k)
    input  logic                     i_step_sel,         // list of the pass that would start now
    input  logic                     i_grow_start,
    // Appends
    input  logic                     i_load_defect,
    input  node_t                    i_load_node,
    input  logic                     i_fresh_valid,
    input  node_t                    i_fresh_node,
    input  node_t                    i_fresh_root,
    input  logic                     i_next_valid,
    input  node_t                    i_next_node,
    input  node_t                    i_next_root,
    output logic                     o_overflow,
    // Growth reads
    input  logic                     i_rd_en,
    input  logic  [FRONT_ADDR_W-1:0] i_rd_addr,
    output logic  [    2*NODE_W-1:0] o_rd_data,
    output logic  [  FRONT_ADDR_W:0] o_step_count,
    // Touched list
    output logic                     o_touched_wr_en,
    output logic  [   TOUCHED_W-1:0] o_touched_wr_addr,
    output node_t                    o_touched_wr_data,
    output logic  [     COUNT_W-1:0] o_touched_count
);

  localparam int FRONT_COUNT_W = FRONT_ADDR_W + 1;
  localparam int FRONT_ENTRY_W = 2 * NODE_W;  // {node, root hint}

  // LISTS
  logic [1:0][FRONT_COUNT_W-1:0] front_count_r;
  logic [COUNT_W-1:0] touched_count_r;
  logic append_sel;
  logic front_full;

  logic [1:0] front_rd_en;
  logic [1:0][FRONT_ADDR_W-1:0] front_rd_addr;
  logic [1:0][FRONT_ENTRY_W-1:0] front_rd_data;
  logic [1:0] front_wr_en;
  logic [FRONT_ADDR_W-1:0] front_wr_addr;
  logic [FRONT_ENTRY_W-1:0] front_wr_data;

  for (genvar k = 0; k < 2; k++) begin : g_front
    rk_sram_1r1w #(
        .DEPTH(FRONT_DEPTH),
        .WIDTH(FRONT_ENTRY_W)
    ) u_front (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_rd_en  (front_rd_en[k]),
        .i_rd_addr(front_rd_addr[k]),
        .o_rd_data(front_rd_data[k]),
        .i_wr_en  (front_wr_en[k]),
        .i_wr_addr(front_wr_addr),
        .i_wr_data(front_wr_data),
        .i_wr_mask('1)
    );
  end

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      front_rd_en[k]   = i_rd_en && ((i_grow_start ? i_step_sel : i_sel) == 1'(k));
      front_rd_addr[k] = i_rd_addr;
    end
  end

  assign o_rd_data = front_rd_data[i_sel];
  assign o_step_count = front_count_r[i_step_sel];

  // APPENDS
  logic  touch;
  node_t touch_node;
  logic  front_push;
  node_t front_push_node;
  node_t front_push_root;

  assign append_sel = i_loading ? i_sel : !i_sel;
  assign front_full = front_count_r[append_sel] == FRONT_COUNT_W'(FRONT_DEPTH);

  always_comb begin
    touch = 1'b0;
    touch_node = i_fresh_node;
    front_push = 1'b0;
    front_push_node = i_fresh_node;
    front_push_root = i_fresh_root;
    if (i_load_defect) begin
      touch = 1'b1;
      touch_node = i_load_node;
      front_push = 1'b1;
      front_push_node = i_load_node;
      front_push_root = i_load_node;
    end else if (i_fresh_valid) begin
      touch = 1'b1;
      front_push = 1'b1;
    end else if (i_next_valid) begin
      front_push = 1'b1;
      front_push_node = i_next_node;
      front_push_root = i_next_root;
    end
  end

  assign o_overflow = front_push && front_full;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      front_wr_en[k] = front_push && !front_full && (append_sel == 1'(k));
    end
  end
  assign front_wr_addr = front_count_r[append_sel][FRONT_ADDR_W-1:0];
  assign front_wr_data = {front_push_node, front_push_root};

  assign o_touched_wr_en = touch;
  assign o_touched_wr_addr = touched_count_r[TOUCHED_W-1:0];
  assign o_touched_wr_data = touch_node;
  assign o_touched_count = touched_count_r;

  // COUNTS
  // A pass empties the list that it fills, which is always the one it does not read.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      front_count_r   <= '0;
      touched_count_r <= '0;
    end else begin
      if (front_wr_en[0]) begin
        front_count_r[0] <= front_count_r[0] + 1'b1;
      end
      if (front_wr_en[1]) begin
        front_count_r[1] <= front_count_r[1] + 1'b1;
      end
      if (touch) begin
        touched_count_r <= touched_count_r + 1'b1;
      end

      if (i_start) begin
        front_count_r   <= '0;
        touched_count_r <= '0;
      end else if (i_grow_start) begin
        front_count_r[!i_step_sel] <= '0;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_touched_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) touched_count_r <= COUNT_W'(NUM_NODES));
`endif

endmodule
