// Commit side of the lane backend: the commit merge, the held-job count and the lane ready.
module rk_lane_commit
  import rk_pkg::*;
(
    // Clock and unit enables
    input  logic                   i_clk,
    input  logic                   i_pre_en,
    input  logic                   i_peel_en,
    input  logic                   i_rst_n,
    // Jobs taken by the lane and by the engine
    input  logic                   i_job_taken,
    input  logic                   i_engine_job_valid,
    input  logic                   i_engine_job_ready,
    input  logic                   i_engine_ready,
    output logic                   o_lane_ready,
    // Predecoder order records and corrections
    input  logic                   i_order_valid,
    output logic                   o_order_ready,
    input  pre_order_t             i_order,
    input  logic                   i_corr_valid,
    output logic                   o_corr_ready,
    input  pre_corr_t              i_corr,
    // Peeler streams
    input  logic                   i_peel_commit_valid,
    output logic                   o_peel_commit_ready,
    input  commit_t                i_peel_commit,
    input  logic                   i_peel_cut_valid,
    output logic                   o_peel_cut_ready,
    input  cut_t                   i_peel_cut,
    // Commit to the Pauli frame
    output logic                   o_commit_valid,
    input  logic                   i_commit_ready,
    output commit_t                o_commit,
    // Cut toggles and done to the window manager
    output logic                   o_cut_valid,
    input  logic                   i_cut_ready,
    output cut_t                   o_cut,
    // Held jobs and clock enable request
    output logic       [PATCH_W:0] o_held,
    output logic                   o_busy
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
  logic merge_job_engine;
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
      .o_job_engine       (merge_job_engine),
      .o_commit_valid     (o_commit_valid),
      .i_commit_ready     (i_commit_ready),
      .o_commit           (o_commit),
      .o_cut_valid        (o_cut_valid),
      .i_cut_ready        (i_cut_ready),
      .o_cut              (o_cut),
      .o_busy             (merge_busy)
  );

  // HELD JOBS
  // Jobs taken from the window manager whose header has not gone to commit, less the engine's own
  // job, which stays counted as the engine's until its header leaves the merge. The engine takes a
  // job only after its previous header has left, so it holds at most one.
  localparam int HELD_W = PATCH_W + 1;

  logic engine_taken;
  logic engine_commit;
  logic [HELD_W-1:0] held_r;
  logic [HELD_W-1:0] held_nxt;
  logic engine_held_r;
  logic engine_held_nxt;
  logic [HELD_W-1:0] waiting_r;

  assign engine_taken = i_engine_job_valid && i_engine_job_ready;
  assign engine_commit = merge_job_commit && merge_job_engine;
  assign held_nxt = held_r + HELD_W'(i_job_taken) - HELD_W'(merge_job_commit);
  assign engine_held_nxt = engine_taken || (engine_held_r && !engine_commit);

  always_ff @(posedge pre_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
      engine_held_r <= 1'b0;
      waiting_r <= '0;
    end else begin
      held_r <= held_nxt;
      engine_held_r <= engine_held_nxt;
      waiting_r <= held_nxt - HELD_W'(engine_held_nxt);
    end
  end

  assign o_held = waiting_r;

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

  // Held jobs
  a_held_no_underflow :
  assert property (@(posedge pre_clk) disable iff (!i_rst_n)
      merge_job_commit && !i_job_taken |-> held_r != '0);
  a_held_no_overflow :
  assert property (@(posedge pre_clk) disable iff (!i_rst_n)
      i_job_taken && !merge_job_commit |-> held_r != '1);
  a_one_engine_job :
  assert property (@(posedge pre_clk) disable iff (!i_rst_n) engine_taken |-> !engine_held_r);
  a_engine_commit_held :
  assert property (@(posedge pre_clk) disable iff (!i_rst_n) engine_commit |-> engine_held_r);
  a_engine_within_held :
  assert property (@(posedge pre_clk) disable iff (!i_rst_n) engine_held_r |-> held_r != '0);
`endif

endmodule
