// Spanning-forest walk, leaf peeling, region filter and the commit of one window.
module rk_peeler
  import rk_pkg::*;
#(
    parameter stype_e TYPE = TYPE_X
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    // Start from the engine
    input  logic                                   i_start,
    input  job_t                                   i_job,
    input  status_e                                i_status,
    input  logic            [         COUNT_W-1:0] i_touched_count,
    output logic                                   o_done,
    // Node RAM
    output logic                                   o_node_rd_en,
    output logic            [     NODE_WORD_W-1:0] o_node_rd_addr,
    input  logic            [      RAM_DATA_W-1:0] i_node_rd_data,
    output logic                                   o_node_wr_en,
    output logic            [     NODE_WORD_W-1:0] o_node_wr_addr,
    output logic            [      RAM_DATA_W-1:0] o_node_wr_data,
    output logic            [      RAM_DATA_W-1:0] o_node_wr_mask,
    // Edge banks, read only
    output logic            [  NUM_EDGE_BANKS-1:0] o_edge_rd_en,
    output logic [NUM_EDGE_BANKS-1:0][EDGE_WORD_W-1:0]   o_edge_rd_addr,
    input  logic [NUM_EDGE_BANKS-1:0][ RAM_DATA_W-1:0]   i_edge_rd_data,
    // Touched list, read only
    output logic                                   o_touched_rd_en,
    output logic            [       TOUCHED_W-1:0] o_touched_rd_addr,
    input  node_t                                  i_touched_rd_data,
    // Commit to the Pauli frame
    output logic                                   o_commit_valid,
    input  logic                                   i_commit_ready,
    output commit_t                                o_commit,
    // Cut toggles and done to the window manager
    output logic                                   o_cut_valid,
    input  logic                                   i_cut_ready,
    output cut_t                                   o_cut,
    output logic                                   o_busy
);

endmodule
