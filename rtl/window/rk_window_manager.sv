// Defect and erasure rings, window close, job descriptors, cut bitmaps and commit order.
module rk_window_manager
  import rk_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    // Sparse events
    input  logic                                  i_evt_valid,
    output logic                                  o_evt_ready,
    input  evt_t                                  i_evt,
    // Configuration
    input  patch_cfg_t      [    NUM_PATCHES-1:0] i_active_cfg,
    input  patch_cfg_t      [    NUM_PATCHES-1:0] i_pending_cfg,
    input  logic            [    NUM_PATCHES-1:0] i_cfg_structural,
    output logic                                  o_seal_valid,
    input  logic                                  i_seal_ready,
    output patch_t                                o_seal_patch,
    output seq_t                                  o_seal_seq,
    output logic            [    NUM_PATCHES-1:0] o_stream_idle,
    // Lanes, index TYPE_X and TYPE_Z
    output logic            [      NUM_TYPES-1:0] o_job_valid,
    input  logic            [      NUM_TYPES-1:0] i_job_ready,
    output job_t            [      NUM_TYPES-1:0] o_job,
    output logic            [      NUM_TYPES-1:0] o_load_valid,
    input  logic            [      NUM_TYPES-1:0] i_load_ready,
    output load_t           [      NUM_TYPES-1:0] o_load,
    input  logic            [      NUM_TYPES-1:0] i_cut_valid,
    output logic            [      NUM_TYPES-1:0] o_cut_ready,
    input  cut_t            [      NUM_TYPES-1:0] i_cut,
    output logic [NUM_TYPES-1:0][PATCH_W:0]        o_queued,
    // Statistics
    output logic                                  o_ev_ring_overflow,
    output logic                                  o_busy
);

endmodule
