// Commit side of the lane backend: the commit merge, the commit start and the lane ready.
module rk_lane_commit
  import rk_pkg::*;
(
    // Clock and unit enables
    input  logic       i_clk,
    input  logic       i_pre_en,
    input  logic       i_peel_en,
    input  logic       i_rst_n,
    // Lane ready
    input  logic       i_engine_ready,
    output logic       o_lane_ready,
    // Predecoder order records and corrections
    input  logic       i_order_valid,
    output logic       o_order_ready,
    input  pre_order_t i_order,
    input  logic       i_corr_valid,
    output logic       o_corr_ready,
    input  pre_corr_t  i_corr,
    // Peeler streams
    input  logic       i_peel_commit_valid,
    output logic       o_peel_commit_ready,
    input  commit_t    i_peel_commit,
    input  logic       i_peel_cut_valid,
    output logic       o_peel_cut_ready,
    input  cut_t       i_peel_cut,
    // Commit to the Pauli frame
    output logic       o_commit_valid,
    input  logic       i_commit_ready,
    output commit_t    o_commit,
    // Cut toggles and done to the window manager
    output logic       o_cut_valid,
    input  logic       i_cut_ready,
    output cut_t       o_cut,
    // Commit start for the budget and clock enable request
    output logic       o_commit_start,
    output window_id_t o_commit_id,
    output logic       o_busy
);

  // CLOCK GATE
  logic pre_clk;

  rk_clock_gate u_pre_gate (
      .i_clk    (i_clk),
      .i_en     (i_pre_en),
      .i_test_en(1'b0),
      .o_clk    (pre_clk)
  );

  // LANE READY
  // The lane takes nothing until the engine has scrubbed its memories. The engine's ready is copied
  // into the predecoder's clock, because a reset may reach the engine a cycle after the predecoder.
  logic lane_ready_r;

  always_ff @(posedge pre_clk) begin
    if (!i_rst_n) begin
      lane_ready_r <= 1'b0;
    end else begin
      lane_ready_r <= i_engine_ready;
    end
  end

  assign o_lane_ready = lane_ready_r;

  // COMMIT MERGE
  // The peeler's valids are masked with the peeler's enable and the merge's readies with the
  // predecoder's, so both sides see the same handshake.
  logic merge_busy;
  logic merge_job_commit;
  window_id_t merge_job_id;
  logic merge_commit_ready;
  logic merge_cut_ready;

  assign o_peel_commit_ready = merge_commit_ready && i_pre_en;
  assign o_peel_cut_ready = merge_cut_ready && i_pre_en;

  rk_lane_merge u_merge (
      .i_clk              (pre_clk),
      .i_rst_n            (i_rst_n),
      .i_order_valid      (i_order_valid),
      .o_order_ready      (o_order_ready),
      .i_order            (i_order),
      .i_corr_valid       (i_corr_valid),
      .o_corr_ready       (o_corr_ready),
      .i_corr             (i_corr),
      .i_peel_commit_valid(i_peel_commit_valid && i_peel_en),
      .o_peel_commit_ready(merge_commit_ready),
      .i_peel_commit      (i_peel_commit),
      .i_peel_cut_valid   (i_peel_cut_valid && i_peel_en),
      .o_peel_cut_ready   (merge_cut_ready),
      .i_peel_cut         (i_peel_cut),
      .o_job_commit       (merge_job_commit),
      .o_job_id           (merge_job_id),
      .o_commit_valid     (o_commit_valid),
      .i_commit_ready     (i_commit_ready),
      .o_commit           (o_commit),
      .o_cut_valid        (o_cut_valid),
      .i_cut_ready        (i_cut_ready),
      .o_cut              (o_cut),
      .o_busy             (merge_busy)
  );

  // COMMIT START
  // The header's handshake leaves unregistered, so the budget drops the window in the cycle its
  // commit starts.
  assign o_commit_start = merge_job_commit;
  assign o_commit_id = merge_job_id;

  // CLOCK ENABLE REQUEST
  assign o_busy = merge_busy || (lane_ready_r != i_engine_ready);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_commit_stable :
  assert property (@(posedge pre_clk) disable iff (!i_rst_n)
      o_commit_valid && !i_commit_ready |=> o_commit_valid && $stable(
      o_commit
  ));
  a_cut_stable :
  assert property (@(posedge pre_clk) disable iff (!i_rst_n)
      o_cut_valid && !i_cut_ready |=> o_cut_valid && $stable(
      o_cut
  ));
`endif

endmodule
