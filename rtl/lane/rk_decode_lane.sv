// One decode lane: the local predecoder in front of the lane backend.
module rk_decode_lane
  import rk_pkg::*;
  import rk_lattice_pkg::*;
#(
    parameter stype_e TYPE = TYPE_X
) (
    // Clock and unit enables
    input  logic                        i_clk,
    input  logic                        i_pre_en,
    input  logic                        i_engine_en,
    input  logic                        i_peel_en,
    input  logic                        i_rst_n,
    // Jobs and window contents
    input  logic                        i_job_valid,
    output logic                        o_job_ready,
    input  job_t                        i_job,
    input  logic                        i_load_valid,
    output logic                        o_load_ready,
    input  load_t                       i_load,
    // Commit to the Pauli frame
    output logic                        o_commit_valid,
    input  logic                        i_commit_ready,
    output commit_t                     o_commit,
    // Cut toggles and done to the window manager
    output logic                        o_cut_valid,
    input  logic                        i_cut_ready,
    output cut_t                        o_cut,
    // Weight table
    output logic                        o_wt_rd_en,
    output logic       [ WT_ADDR_W-1:0] o_wt_rd_addr,
    input  logic       [RAM_DATA_W-1:0] i_wt_rd_data,
    output logic                        o_wt_apply_req,
    output patch_t                      o_wt_apply_patch,
    output seq_t                        o_wt_apply_seq,
    input  logic                        i_wt_apply_done,
    input  dist_mask_t                  i_wt_uniform,
    // Budget
    output logic                        o_job_start,
    output window_id_t                  o_job_id,
    output stamp_t                      o_job_close_time,
    output logic                        o_budget_run,
    output logic       [   COUNT_W-1:0] o_touched,
    input  logic                        i_overrun,
    output logic                        o_commit_start,
    output window_id_t                  o_commit_id,
    // Status
    output logic                        o_ready,
    output logic                        o_ev_escalation,
    output logic                        o_ev_overrun,
    // Clock enable requests
    output logic                        o_pre_busy,
    output logic                        o_engine_busy,
    output logic                        o_engine_wake,
    output logic                        o_peel_busy,
    output logic                        o_peel_wake
);

  // PREDECODER
  logic pre_clk;
  logic lane_ready;
  logic pre_busy;
  logic pre_take_job;
  logic pre_take_load;
  logic pre_job_valid;
  logic pre_job_ready;
  job_t pre_job;
  logic pre_load_valid;
  logic pre_load_ready;
  load_t pre_load;
  logic order_valid;
  logic order_ready;
  pre_order_t order;
  logic corr_valid;
  logic corr_ready;
  pre_corr_t corr;

  rk_clock_gate u_pre_gate (
      .i_clk    (i_clk),
      .i_en     (i_pre_en),
      .i_test_en(1'b0),
      .o_clk    (pre_clk)
  );

  rk_predecoder #(
      .TYPE(TYPE)
  ) u_predecoder (
      .i_clk           (pre_clk),
      .i_rst_n         (i_rst_n),
      .i_job_valid     (i_job_valid && lane_ready),
      .o_job_ready     (pre_take_job),
      .i_job           (i_job),
      .i_load_valid    (i_load_valid && lane_ready),
      .o_load_ready    (pre_take_load),
      .i_load          (i_load),
      .o_wt_apply_req  (o_wt_apply_req),
      .o_wt_apply_patch(o_wt_apply_patch),
      .o_wt_apply_seq  (o_wt_apply_seq),
      .i_wt_apply_done (i_wt_apply_done),
      .i_wt_uniform    (i_wt_uniform),
      .o_eng_job_valid (pre_job_valid),
      .i_eng_job_ready (pre_job_ready),
      .o_eng_job       (pre_job),
      .o_eng_load_valid(pre_load_valid),
      .i_eng_load_ready(pre_load_ready),
      .o_eng_load      (pre_load),
      .o_order_valid   (order_valid),
      .i_order_ready   (order_ready),
      .o_order         (order),
      .o_corr_valid    (corr_valid),
      .i_corr_ready    (corr_ready),
      .o_corr          (corr),
      .o_busy          (pre_busy)
  );

  assign o_job_ready  = pre_take_job && lane_ready;
  assign o_load_ready = pre_take_load && lane_ready;

  // BACKEND
  logic backend_pre_busy;

  rk_lane_backend #(
      .TYPE(TYPE)
  ) u_backend (
      .i_clk           (i_clk),
      .i_pre_en        (i_pre_en),
      .i_engine_en     (i_engine_en),
      .i_peel_en       (i_peel_en),
      .i_rst_n         (i_rst_n),
      .o_lane_ready    (lane_ready),
      .i_pre_job_valid (pre_job_valid),
      .o_pre_job_ready (pre_job_ready),
      .i_pre_job       (pre_job),
      .i_pre_load_valid(pre_load_valid),
      .o_pre_load_ready(pre_load_ready),
      .i_pre_load      (pre_load),
      .i_order_valid   (order_valid),
      .o_order_ready   (order_ready),
      .i_order         (order),
      .i_corr_valid    (corr_valid),
      .o_corr_ready    (corr_ready),
      .i_corr          (corr),
      .o_commit_valid  (o_commit_valid),
      .i_commit_ready  (i_commit_ready),
      .o_commit        (o_commit),
      .o_cut_valid     (o_cut_valid),
      .i_cut_ready     (i_cut_ready),
      .o_cut           (o_cut),
      .o_wt_rd_en      (o_wt_rd_en),
      .o_wt_rd_addr    (o_wt_rd_addr),
      .i_wt_rd_data    (i_wt_rd_data),
      .o_job_start     (o_job_start),
      .o_job_id        (o_job_id),
      .o_job_close_time(o_job_close_time),
      .o_budget_run    (o_budget_run),
      .o_touched       (o_touched),
      .i_overrun       (i_overrun),
      .o_commit_start  (o_commit_start),
      .o_commit_id     (o_commit_id),
      .o_ready         (o_ready),
      .o_ev_escalation (o_ev_escalation),
      .o_ev_overrun    (o_ev_overrun),
      .o_pre_busy      (backend_pre_busy),
      .o_engine_busy   (o_engine_busy),
      .o_engine_wake   (o_engine_wake),
      .o_peel_busy     (o_peel_busy),
      .o_peel_wake     (o_peel_wake)
  );

  assign o_pre_busy = pre_busy || backend_pre_busy;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_job_stable :
  assert property (@(posedge pre_clk) disable iff (!i_rst_n)
      i_job_valid && !o_job_ready |=> i_job_valid && $stable(
      i_job
  ));
  a_load_stable :
  assert property (@(posedge pre_clk) disable iff (!i_rst_n)
      i_load_valid && !o_load_ready |=> i_load_valid && $stable(
      i_load
  ));
  a_apply_held :
  assert property (@(posedge pre_clk) disable iff (!i_rst_n)
      o_wt_apply_req && !i_wt_apply_done |=> o_wt_apply_req && $stable(
      {o_wt_apply_patch, o_wt_apply_seq}
  ));
  a_apply_done_pulse :
  assert property (@(posedge pre_clk) disable iff (!i_rst_n) i_wt_apply_done |-> o_wt_apply_req);
`endif

endmodule
