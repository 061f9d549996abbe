// Growth engine side of the node and edge RAM ports, with the scrub, clear and tree writes.
module rk_engine_ports
  import rk_pkg::*;
  import rk_lattice_pkg::*;
#(
    parameter stype_e TYPE = TYPE_X
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    // Engine state
    input  logic                                            i_scrub,
    input  logic                                            i_grow,
    input  logic                                            i_tree_write,         // load or fuse
    input  logic                                            i_commit,
    input  logic                                            i_clear,
    input  logic                                            i_clear_start,
    input  logic      [     NODE_WORD_W:0]                  i_scrub_index,
    input  logic      [       COUNT_W-1:0]                  i_touched_count,
    output logic                                            o_clear_done,
    // Tracker node port
    input  logic                                            i_uf_rd_en,
    input  logic      [   NODE_WORD_W-1:0]                  i_uf_rd_addr,
    input  logic                                            i_uf_wr_en,
    input  logic      [   NODE_WORD_W-1:0]                  i_uf_wr_addr,
    input  logic      [    RAM_DATA_W-1:0]                  i_uf_wr_data,
    input  logic      [    RAM_DATA_W-1:0]                  i_uf_wr_mask,
    // Growth ports
    input  logic                                            i_grow_node_rd_en,
    input  logic      [   NODE_WORD_W-1:0]                  i_grow_node_rd_addr,
    input  logic      [NUM_EDGE_BANKS-1:0]                  i_grow_edge_rd_en,
    input  logic      [NUM_EDGE_BANKS-1:0][EDGE_WORD_W-1:0] i_grow_edge_rd_addr,
    input  logic      [NUM_EDGE_BANKS-1:0]                  i_grow_edge_wr_en,
    input  logic      [NUM_EDGE_BANKS-1:0][EDGE_WORD_W-1:0] i_grow_edge_wr_addr,
    input  logic      [NUM_EDGE_BANKS-1:0][ RAM_DATA_W-1:0] i_grow_edge_wr_data,
    input  logic      [NUM_EDGE_BANKS-1:0][ RAM_DATA_W-1:0] i_grow_edge_wr_mask,
    // Tree edges and erasures
    input  logic                                            i_tree_valid,
    input  edge_loc_t                                       i_tree_edge,
    input  logic                                            i_req_take,
    input  logic                                            i_req_erasure,
    input  edge_loc_t                                       i_req_edge,
    // Node RAM
    output logic                                            o_node_rd_en,
    output logic      [   NODE_WORD_W-1:0]                  o_node_rd_addr,
    output logic                                            o_node_wr_en,
    output logic      [   NODE_WORD_W-1:0]                  o_node_wr_addr,
    output logic      [    RAM_DATA_W-1:0]                  o_node_wr_data,
    output logic      [    RAM_DATA_W-1:0]                  o_node_wr_mask,
    // Edge banks
    output logic      [NUM_EDGE_BANKS-1:0]                  o_edge_rd_en,
    output logic      [NUM_EDGE_BANKS-1:0][EDGE_WORD_W-1:0] o_edge_rd_addr,
    output logic      [NUM_EDGE_BANKS-1:0]                  o_edge_wr_en,
    output logic      [NUM_EDGE_BANKS-1:0][EDGE_WORD_W-1:0] o_edge_wr_addr,
    output logic      [NUM_EDGE_BANKS-1:0][ RAM_DATA_W-1:0] o_edge_wr_data,
    output logic      [NUM_EDGE_BANKS-1:0][ RAM_DATA_W-1:0] o_edge_wr_mask,
    // Touched list
    output logic                                            o_touched_rd_en,
    output logic      [     TOUCHED_W-1:0]                  o_touched_rd_addr,
    input  node_t                                           i_touched_rd_data
);

  localparam int ENTRY_BITS = $bits(node_entry_t);
  localparam int SLOT_BITS = $bits(edge_slot_t);
  localparam int SCRUB_W = NODE_WORD_W;
  localparam int EDGE_WORDS = 1 << EDGE_WORD_W;
  localparam logic [WEIGHT_W-1:0] ERASED_GROWTH = '1;  // full against any table weight

  // CLEAR
  logic [COUNT_W-1:0] clear_idx_r;
  logic clear_data_valid_r;
  logic clear_node_valid_r;
  node_t clear_node_r;

  assign o_touched_rd_en = i_clear && (clear_idx_r != i_touched_count);
  assign o_touched_rd_addr = clear_idx_r[TOUCHED_W-1:0];
  assign o_clear_done = (clear_idx_r == i_touched_count) && !clear_data_valid_r &&
      !clear_node_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_idx_r <= '0;
    end else if (i_clear_start) begin
      clear_idx_r <= '0;
    end else if (o_touched_rd_en) begin
      clear_idx_r <= clear_idx_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_data_valid_r <= 1'b0;
      clear_node_valid_r <= 1'b0;
    end else begin
      clear_data_valid_r <= o_touched_rd_en;
      clear_node_valid_r <= clear_data_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (clear_data_valid_r) begin
      clear_node_r <= i_touched_rd_data;
    end
  end

  // NODE RAM PORTS
  always_comb begin
    o_node_rd_en   = 1'b0;
    o_node_rd_addr = i_uf_rd_addr;
    o_node_wr_en   = i_uf_wr_en;
    o_node_wr_addr = i_uf_wr_addr;
    o_node_wr_data = i_uf_wr_data;
    o_node_wr_mask = i_uf_wr_mask;
    if (i_grow) begin
      o_node_rd_en   = i_grow_node_rd_en;
      o_node_rd_addr = i_grow_node_rd_addr;
    end else if (!i_commit) begin
      o_node_rd_en = i_uf_rd_en;
    end
    if (i_scrub) begin
      o_node_wr_en   = 1'b1;
      o_node_wr_addr = i_scrub_index[SCRUB_W-1:0];
      o_node_wr_data = '0;
      o_node_wr_mask = '1;
    end else if (i_clear) begin
      o_node_wr_en = clear_node_valid_r;
      o_node_wr_addr = node_word(clear_node_r);
      o_node_wr_data = '0;
      o_node_wr_mask = clear_node_r[0] ? {ENTRY_BITS'('1), ENTRY_BITS'(0)} :
          {ENTRY_BITS'(0), ENTRY_BITS'('1)};
    end else if (i_commit) begin
      o_node_wr_en = 1'b0;
    end
  end

  // EDGE BANK PORTS
  // An erased edge is written in the cycle after its request is taken, because the tracker may mark
  // a tree edge in the cycle that takes it.
  logic erasure_growth;
  edge_loc_t erasure_loc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      erasure_growth <= 1'b0;
    end else begin
      erasure_growth <= i_req_take && i_req_erasure;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_req_take) begin
      erasure_loc_r <= i_req_edge;
    end
  end

  always_comb begin
    edge_loc_t loc;
    loc = '0;
    o_edge_rd_en = '0;
    o_edge_rd_addr = i_grow_edge_rd_addr;
    o_edge_wr_en = '0;
    o_edge_wr_addr = i_grow_edge_wr_addr;
    o_edge_wr_data = i_grow_edge_wr_data;
    o_edge_wr_mask = i_grow_edge_wr_mask;
    if (i_scrub) begin
      for (int b = 0; b < NUM_EDGE_BANKS; b++) begin
        o_edge_wr_en[b]   = (i_scrub_index < (SCRUB_W + 1)'(EDGE_WORDS));
        o_edge_wr_addr[b] = i_scrub_index[EDGE_WORD_W-1:0];
        o_edge_wr_data[b] = '0;
        o_edge_wr_mask[b] = '1;
      end
    end else if (i_grow) begin
      o_edge_rd_en = i_grow_edge_rd_en;
      o_edge_wr_en = i_grow_edge_wr_en;
    end else if (i_clear) begin
      for (int d = 0; d < NUM_DIRS; d++) begin
        loc = node_edge_loc(TYPE, clear_node_r, dir_e'(d));
        o_edge_wr_en[loc.bank] = clear_node_valid_r;
        o_edge_wr_addr[loc.bank] = edge_word(loc.addr);
        o_edge_wr_data[loc.bank] = '0;
        o_edge_wr_mask[loc.bank] = RAM_DATA_W'({SLOT_BITS{1'b1}}) <<
            (SLOT_BITS * edge_slot(loc.addr));
      end
    end else if (i_tree_write) begin
      if (i_tree_valid) begin
        loc = i_tree_edge;
        o_edge_wr_en[loc.bank] = 1'b1;
        o_edge_wr_addr[loc.bank] = edge_word(loc.addr);
        o_edge_wr_data[loc.bank] = RAM_DATA_W'(1 << WEIGHT_W) << (SLOT_BITS * edge_slot(loc.addr));
        o_edge_wr_mask[loc.bank] = RAM_DATA_W'(1 << WEIGHT_W) << (SLOT_BITS * edge_slot(loc.addr));
      end else if (erasure_growth) begin
        loc = erasure_loc_r;
        o_edge_wr_en[loc.bank] = 1'b1;
        o_edge_wr_addr[loc.bank] = edge_word(loc.addr);
        o_edge_wr_data[loc.bank] = RAM_DATA_W'(ERASED_GROWTH) << (SLOT_BITS * edge_slot(loc.addr));
        o_edge_wr_mask[loc.bank] = RAM_DATA_W'({WEIGHT_W{1'b1}}) <<
            (SLOT_BITS * edge_slot(loc.addr));
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_scrub, i_grow, i_tree_write, i_commit, i_clear}
  ));
  a_tree_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_tree_valid && erasure_growth));
`endif

endmodule
