// Detection bitmaps to sparse defect and erasure entries, one cycle per entry and per beat.
module rk_defect_compressor
  import rk_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    // Detection beats
    input  logic      i_det_valid,
    output logic      o_det_ready,
    input  det_beat_t i_det_beat,
    // Sparse events
    output logic      o_evt_valid,
    input  logic      i_evt_ready,
    output evt_t      o_evt,
    // Statistics
    output logic      o_ev_defect_x,
    output logic      o_ev_defect_z,
    output logic      o_busy
);

endmodule
