// One decode lane: predecoder slot, cluster growth engine with union-find, peeler and the lane memories.
module rk_decode_lane
  import rk_pkg::*;
#(
    parameter stype_e TYPE = TYPE_X
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // Jobs and window contents
    input  logic                     i_job_valid,
    output logic                     o_job_ready,
    input  job_t                     i_job,
    input  logic                     i_load_valid,
    output logic                     o_load_ready,
    input  load_t                    i_load,
    // Commit to the Pauli frame
    output logic                     o_commit_valid,
    input  logic                     i_commit_ready,
    output commit_t                  o_commit,
    // Cut toggles and done to the window manager
    output logic                     o_cut_valid,
    input  logic                     i_cut_ready,
    output cut_t                     o_cut,
    // Weight table, engine copy and predecoder copy
    output logic                     o_wt_rd_en,
    output logic     [WT_ADDR_W-1:0] o_wt_rd_addr,
    input  logic     [RAM_DATA_W-1:0] i_wt_rd_data,
    output logic                     o_pwt_rd_en,
    output logic     [WT_ADDR_W-1:0] o_pwt_rd_addr,
    input  logic     [RAM_DATA_W-1:0] i_pwt_rd_data,
    output logic                     o_wt_apply_req,
    output patch_t                   o_wt_apply_patch,
    output seq_t                     o_wt_apply_seq,
    input  logic                     i_wt_apply_done,
    // Budget
    output logic                     o_job_start,
    output stamp_t                   o_job_close_time,
    output logic                     o_budget_run,
    input  logic                     i_overrun,
    // Status
    output logic                     o_ready,
    output logic                     o_ev_escalation,
    output logic                     o_ev_overrun,
    output logic                     o_busy
);

endmodule
