// Lane sequencer with weighted growth from a frontier list, load, fuse through the tracker and clear.
module rk_cluster_engine
  import rk_pkg::*;
#(
    parameter stype_e TYPE = TYPE_X
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    // Jobs and window contents
    input  logic                                   i_job_valid,
    output logic                                   o_job_ready,
    input  job_t                                   i_job,
    input  logic                                   i_load_valid,
    output logic                                   o_load_ready,
    input  load_t                                  i_load,
    // Weight table
    output logic                                   o_wt_rd_en,
    output logic            [       WT_ADDR_W-1:0] o_wt_rd_addr,
    input  logic            [      RAM_DATA_W-1:0] i_wt_rd_data,
    output logic                                   o_wt_apply_req,
    output patch_t                                 o_wt_apply_patch,
    output seq_t                                   o_wt_apply_seq,
    input  logic                                   i_wt_apply_done,
    // Node RAM
    output logic                                   o_node_rd_en,
    output logic            [     NODE_WORD_W-1:0] o_node_rd_addr,
    input  logic            [      RAM_DATA_W-1:0] i_node_rd_data,
    output logic                                   o_node_wr_en,
    output logic            [     NODE_WORD_W-1:0] o_node_wr_addr,
    output logic            [      RAM_DATA_W-1:0] o_node_wr_data,
    output logic            [      RAM_DATA_W-1:0] o_node_wr_mask,
    // Edge banks
    output logic            [  NUM_EDGE_BANKS-1:0] o_edge_rd_en,
    output logic [NUM_EDGE_BANKS-1:0][EDGE_WORD_W-1:0]   o_edge_rd_addr,
    input  logic [NUM_EDGE_BANKS-1:0][ RAM_DATA_W-1:0]   i_edge_rd_data,
    output logic            [  NUM_EDGE_BANKS-1:0] o_edge_wr_en,
    output logic [NUM_EDGE_BANKS-1:0][EDGE_WORD_W-1:0]   o_edge_wr_addr,
    output logic [NUM_EDGE_BANKS-1:0][ RAM_DATA_W-1:0]   o_edge_wr_data,
    output logic [NUM_EDGE_BANKS-1:0][ RAM_DATA_W-1:0]   o_edge_wr_mask,
    // Touched list
    output logic                                   o_touched_wr_en,
    output logic            [       TOUCHED_W-1:0] o_touched_wr_addr,
    output node_t                                  o_touched_wr_data,
    output logic                                   o_touched_rd_en,
    output logic            [       TOUCHED_W-1:0] o_touched_rd_addr,
    input  node_t                                  i_touched_rd_data,
    output logic            [         COUNT_W-1:0] o_touched_count,
    // Peeler hand-off
    output logic                                   o_peel_start,
    output job_t                                   o_peel_job,
    output status_e                                o_peel_status,
    input  logic                                   i_peel_done,
    output logic                                   o_peel_active,
    // Budget
    output logic                                   o_job_start,
    output logic                                   o_budget_run,
    input  logic                                   i_overrun,
    // Status
    output logic                                   o_ready,
    output logic                                   o_ev_escalation,
    output logic                                   o_ev_overrun,
    output logic                                   o_busy
);

endmodule
