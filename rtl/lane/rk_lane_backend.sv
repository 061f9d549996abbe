// Lane backend: the engine, peel and commit units, each laid out on its own.
module rk_lane_backend
  import rk_pkg::*;
#(
    parameter stype_e TYPE = TYPE_X
) (
    // Clock and unit enables
    input  logic                        i_clk,
    input  logic                        i_pre_en,
    input  logic                        i_engine_en,
    input  logic                        i_peel_en,
    input  logic                        i_rst_n,
    // Lane ready for jobs
    output logic                        o_lane_ready,
    // Predecoder hand-off
    input  logic                        i_pre_job_valid,
    output logic                        o_pre_job_ready,
    input  job_t                        i_pre_job,
    input  logic                        i_pre_load_valid,
    output logic                        o_pre_load_ready,
    input  load_t                       i_pre_load,
    input  logic                        i_order_valid,
    output logic                        o_order_ready,
    input  pre_order_t                  i_order,
    input  logic                        i_corr_valid,
    output logic                        o_corr_ready,
    input  pre_corr_t                   i_corr,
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

  // ENGINE UNIT
  logic engine_node_rd_en;
  logic [NODE_WORD_W-1:0] engine_node_rd_addr;
  logic engine_node_wr_en;
  logic [NODE_WORD_W-1:0] engine_node_wr_addr;
  logic [RAM_DATA_W-1:0] engine_node_wr_data;
  logic [RAM_DATA_W-1:0] engine_node_wr_mask;
  logic [NUM_EDGE_BANKS-1:0] engine_edge_rd_en;
  logic [NUM_EDGE_BANKS-1:0][EDGE_WORD_W-1:0] engine_edge_rd_addr;
  logic [NUM_EDGE_BANKS-1:0] engine_edge_wr_en;
  logic [NUM_EDGE_BANKS-1:0][EDGE_WORD_W-1:0] engine_edge_wr_addr;
  logic [NUM_EDGE_BANKS-1:0][RAM_DATA_W-1:0] engine_edge_wr_data;
  logic [NUM_EDGE_BANKS-1:0][RAM_DATA_W-1:0] engine_edge_wr_mask;
  logic peel_touched_rd_en;
  logic [TOUCHED_W-1:0] peel_touched_rd_addr;
  logic [COUNT_W-1:0] touched_count;
  logic [RAM_DATA_W-1:0] node_rd_data;
  logic [NUM_EDGE_BANKS-1:0][RAM_DATA_W-1:0] edge_rd_data;
  node_t touched_rd_data;
  job_t peel_job;
  status_e peel_status;
  logic peel_done;
  logic peel_active;

  rk_lane_engine #(
      .TYPE(TYPE)
  ) u_engine_unit (
      .i_clk                 (i_clk),
      .i_pre_en              (i_pre_en),
      .i_engine_en           (i_engine_en),
      .i_peel_en             (i_peel_en),
      .i_rst_n               (i_rst_n),
      .i_pre_job_valid       (i_pre_job_valid),
      .o_pre_job_ready       (o_pre_job_ready),
      .i_pre_job             (i_pre_job),
      .i_pre_load_valid      (i_pre_load_valid),
      .o_pre_load_ready      (o_pre_load_ready),
      .i_pre_load            (i_pre_load),
      .o_wt_rd_en            (o_wt_rd_en),
      .o_wt_rd_addr          (o_wt_rd_addr),
      .i_wt_rd_data          (i_wt_rd_data),
      .o_node_rd_en          (engine_node_rd_en),
      .o_node_rd_addr        (engine_node_rd_addr),
      .i_node_rd_data        (node_rd_data),
      .o_node_wr_en          (engine_node_wr_en),
      .o_node_wr_addr        (engine_node_wr_addr),
      .o_node_wr_data        (engine_node_wr_data),
      .o_node_wr_mask        (engine_node_wr_mask),
      .o_edge_rd_en          (engine_edge_rd_en),
      .o_edge_rd_addr        (engine_edge_rd_addr),
      .i_edge_rd_data        (edge_rd_data),
      .o_edge_wr_en          (engine_edge_wr_en),
      .o_edge_wr_addr        (engine_edge_wr_addr),
      .o_edge_wr_data        (engine_edge_wr_data),
      .o_edge_wr_mask        (engine_edge_wr_mask),
      .i_peel_touched_rd_en  (peel_touched_rd_en),
      .i_peel_touched_rd_addr(peel_touched_rd_addr),
      .o_touched_rd_data     (touched_rd_data),
      .o_touched_count       (touched_count),
      .o_peel_job            (peel_job),
      .o_peel_status         (peel_status),
      .i_peel_done           (peel_done),
      .o_peel_active         (peel_active),
      .o_job_start           (o_job_start),
      .o_job_id              (o_job_id),
      .o_job_close_time      (o_job_close_time),
      .o_budget_run          (o_budget_run),
      .o_touched             (o_touched),
      .i_overrun             (i_overrun),
      .o_ready               (o_ready),
      .o_ev_escalation       (o_ev_escalation),
      .o_ev_overrun          (o_ev_overrun),
      .o_busy                (o_engine_busy),
      .o_wake                (o_engine_wake)
  );

  // PEEL UNIT
  logic peel_commit_valid;
  logic peel_commit_ready;
  commit_t peel_commit;
  logic peel_cut_valid;
  logic peel_cut_ready;
  cut_t peel_cut;

  rk_lane_peel #(
      .TYPE(TYPE)
  ) u_peel_unit (
      .i_clk                (i_clk),
      .i_engine_en          (i_engine_en),
      .i_peel_en            (i_peel_en),
      .i_rst_n              (i_rst_n),
      .i_engine_node_rd_en  (engine_node_rd_en),
      .i_engine_node_rd_addr(engine_node_rd_addr),
      .o_node_rd_data       (node_rd_data),
      .i_engine_node_wr_en  (engine_node_wr_en),
      .i_engine_node_wr_addr(engine_node_wr_addr),
      .i_engine_node_wr_data(engine_node_wr_data),
      .i_engine_node_wr_mask(engine_node_wr_mask),
      .i_engine_edge_rd_en  (engine_edge_rd_en),
      .i_engine_edge_rd_addr(engine_edge_rd_addr),
      .o_edge_rd_data       (edge_rd_data),
      .i_engine_edge_wr_en  (engine_edge_wr_en),
      .i_engine_edge_wr_addr(engine_edge_wr_addr),
      .i_engine_edge_wr_data(engine_edge_wr_data),
      .i_engine_edge_wr_mask(engine_edge_wr_mask),
      .o_touched_rd_en      (peel_touched_rd_en),
      .o_touched_rd_addr    (peel_touched_rd_addr),
      .i_touched_rd_data    (touched_rd_data),
      .i_touched_count      (touched_count),
      .i_peel_job           (peel_job),
      .i_peel_status        (peel_status),
      .o_peel_done          (peel_done),
      .i_peel_active        (peel_active),
      .o_peel_commit_valid  (peel_commit_valid),
      .i_peel_commit_ready  (peel_commit_ready),
      .o_peel_commit        (peel_commit),
      .o_peel_cut_valid     (peel_cut_valid),
      .i_peel_cut_ready     (peel_cut_ready),
      .o_peel_cut           (peel_cut),
      .o_busy               (o_peel_busy),
      .o_wake               (o_peel_wake)
  );

  // COMMIT UNIT
  rk_lane_commit u_commit_unit (
      .i_clk              (i_clk),
      .i_pre_en           (i_pre_en),
      .i_peel_en          (i_peel_en),
      .i_rst_n            (i_rst_n),
      .i_engine_ready     (o_ready),
      .o_lane_ready       (o_lane_ready),
      .i_order_valid      (i_order_valid),
      .o_order_ready      (o_order_ready),
      .i_order            (i_order),
      .i_corr_valid       (i_corr_valid),
      .o_corr_ready       (o_corr_ready),
      .i_corr             (i_corr),
      .i_peel_commit_valid(peel_commit_valid),
      .o_peel_commit_ready(peel_commit_ready),
      .i_peel_commit      (peel_commit),
      .i_peel_cut_valid   (peel_cut_valid),
      .o_peel_cut_ready   (peel_cut_ready),
      .i_peel_cut         (peel_cut),
      .o_commit_valid     (o_commit_valid),
      .i_commit_ready     (i_commit_ready),
      .o_commit           (o_commit),
      .o_cut_valid        (o_cut_valid),
      .i_cut_ready        (i_cut_ready),
      .o_cut              (o_cut),
      .o_commit_start     (o_commit_start),
      .o_commit_id        (o_commit_id),
      .o_busy             (o_pre_busy)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_peel_done_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) peel_done |-> peel_active);
`endif

endmodule
