// Pauli frame per data qubit, update packets on the egress stream and logical readout.
module rk_pauli_frame
  import rk_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    // Commits from the lanes, index TYPE_X and TYPE_Z
    input  logic          [      NUM_TYPES-1:0] i_commit_valid,
    output logic          [      NUM_TYPES-1:0] o_commit_ready,
    input  commit_t       [      NUM_TYPES-1:0] i_commit,
    // Frame update stream
    output logic                                o_frm_tvalid,
    input  logic                                i_frm_tready,
    output logic          [     FRM_DATA_W-1:0] o_frm_tdata,
    output logic                                o_frm_tlast,
    // Host requests
    input  logic                                i_clear_valid,
    output logic                                o_clear_ready,
    input  logic          [    NUM_PATCHES-1:0] i_clear_patches,
    input  logic                                i_lreq_valid,
    output logic                                o_lreq_ready,
    input  logical_req_t                        i_lreq,
    output logic                                o_lresp_valid,
    output logical_resp_t                       o_lresp,
    // Time and deadline
    input  stamp_t                              i_now,
    input  logic          [         TIME_W-1:0] i_deadline,
    // Statistics
    output logic                                o_ev_failed_window,
    output logic                                o_ev_committed_window,
    output logic                                o_ev_late_window,
    output logic                                o_ev_latency_valid,
    output stamp_t                              o_ev_latency,
    output logic                                o_busy
);

endmodule
