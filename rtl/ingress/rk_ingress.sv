// Syndrome ingress: packet checks, round order per patch, round buffer and detection XOR.
module rk_ingress
  import rk_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    // Syndrome stream
    input  logic                                i_syn_tvalid,
    output logic                                o_syn_tready,
    input  logic            [   SYN_DATA_W-1:0] i_syn_tdata,
    input  logic                                i_syn_tlast,
    input  logic            [   SYN_USER_W-1:0] i_syn_tuser,
    // Configuration and time
    input  patch_cfg_t      [  NUM_PATCHES-1:0] i_active_cfg,
    input  stamp_t                              i_now,
    output logic            [  NUM_PATCHES-1:0] o_patch_idle,
    // Detection beats
    output logic                                o_det_valid,
    input  logic                                i_det_ready,
    output det_beat_t                           o_det_beat,
    // Statistics
    output logic                                o_ev_dropped,
    output logic                                o_ev_lost,
    output round_t                              o_ev_lost_count,
    output logic            [              6:0] o_ev_outside_bits,
    output logic                                o_busy
);

endmodule
