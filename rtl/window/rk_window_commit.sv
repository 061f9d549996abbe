// Lane commits in window order, cut bitmaps, folds of failed windows and ring release.
module rk_window_commit
  import rk_pkg::*;
#(
    parameter  int DPTR_W  = 10,
    parameter  int EPTR_W  = 9,
    parameter  int EPOCH_W = 4,
    localparam int CUT_W   = 1 << STAB_W
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    // Window started by each lane, index TYPE_X and TYPE_Z
    input  logic   [  NUM_TYPES-1:0]                  i_start_valid,
    output logic   [  NUM_TYPES-1:0]                  o_start_ready,
    input  patch_t [  NUM_TYPES-1:0]                  i_start_patch,
    input  seq_t   [  NUM_TYPES-1:0]                  i_start_seq,
    input  logic   [  NUM_TYPES-1:0][    EPOCH_W-1:0] i_start_epoch,
    input  logic   [  NUM_TYPES-1:0]                  i_start_discard,
    input  logic   [  NUM_TYPES-1:0]                  i_start_end_stream,
    input  logic   [  NUM_TYPES-1:0][     DPTR_W-1:0] i_start_dstart,
    input  logic   [  NUM_TYPES-1:0][     DPTR_W-1:0] i_start_dcommit,
    input  logic   [  NUM_TYPES-1:0][     DPTR_W-1:0] i_start_dend,
    input  logic   [  NUM_TYPES-1:0][     EPTR_W-1:0] i_start_ecommit,
    input  logic   [  NUM_TYPES-1:0][     EPTR_W-1:0] i_start_eend,
    output logic   [  NUM_TYPES-1:0][      CUT_W-1:0] o_start_cut,
    // Cut streams
    input  logic   [  NUM_TYPES-1:0]                  i_cut_valid,
    output logic   [  NUM_TYPES-1:0]                  o_cut_ready,
    input  cut_t   [  NUM_TYPES-1:0]                  i_cut,
    // Fold on the lane loaders
    output logic   [  NUM_TYPES-1:0]                  o_fold_start,
    output patch_t [  NUM_TYPES-1:0]                  o_fold_patch,
    output logic   [  NUM_TYPES-1:0][     DPTR_W-1:0] o_fold_begin,
    output logic   [  NUM_TYPES-1:0][     DPTR_W-1:0] o_fold_end,
    input  logic   [  NUM_TYPES-1:0]                  i_fold_toggle,
    input  stab_t  [  NUM_TYPES-1:0]                  i_fold_stab,
    input  logic   [  NUM_TYPES-1:0]                  i_fold_done,
    // Job list picks
    input  logic   [  NUM_TYPES-1:0]                  i_pick_valid,
    input  patch_t [  NUM_TYPES-1:0]                  i_pick_patch,
    output logic   [  NUM_TYPES-1:0][NUM_PATCHES-1:0] o_blocked,
    // Stream state
    input  logic                                      i_close_valid,
    input  patch_t                                    i_close_patch,
    input  seq_t                                      i_last_seq        [NUM_PATCHES],
    input  logic   [NUM_PATCHES-1:0]                  i_resync,
    input  logic   [     DPTR_W-1:0]                  i_dclosed         [NUM_PATCHES][NUM_TYPES],
    input  logic   [     EPTR_W-1:0]                  i_eclosed         [NUM_PATCHES],
    output logic   [    EPOCH_W-1:0]                  o_epoch           [NUM_PATCHES],
    output logic   [NUM_PATCHES-1:0]                  o_resync_req,
    // Ring release
    output logic   [     DPTR_W-1:0]                  o_drel            [NUM_PATCHES][NUM_TYPES],
    output logic   [     EPTR_W-1:0]                  o_erel            [NUM_PATCHES][NUM_TYPES],
    output logic                                      o_busy
);

  localparam int TRACK_DEPTH = NUM_PATCHES;  // one outstanding window per patch and lane
  localparam int WJOBS_W = 4;

  typedef logic [DPTR_W-1:0] dptr_t;
  typedef logic [EPTR_W-1:0] eptr_t;
  typedef logic [EPOCH_W-1:0] epoch_t;
  typedef logic [CUT_W-1:0] cut_bits_t;

  typedef struct packed {
    patch_t patch;
    seq_t   seq;
    epoch_t epoch;
    logic   discard;
    logic   end_stream;
    dptr_t  dstart;
    dptr_t  dcommit;
    dptr_t  dend;
    eptr_t  ecommit;
    eptr_t  eend;
  } track_t;

  typedef enum logic {
    CUT_RUN  = 1'b0,
    CUT_FOLD = 1'b1
  } cut_state_e;

  // COMMIT STATE
  cut_bits_t cut_r[NUM_PATCHES][NUM_TYPES];
  epoch_t epoch_r[NUM_PATCHES];
  logic [NUM_TYPES-1:0][NUM_PATCHES-1:0] blocked_r;
  logic [NUM_TYPES-1:0][NUM_PATCHES-1:0] fail_prev_r;
  logic [NUM_TYPES-1:0][NUM_PATCHES-1:0] tail_valid_r;
  seq_t tail_seq_r[NUM_PATCHES][NUM_TYPES];
  logic [NUM_PATCHES-1:0] resync_req_r;
  logic [WJOBS_W-1:0] wjobs_r[NUM_PATCHES][NUM_TYPES];  // closed windows not yet committed
  dptr_t drel_r[NUM_PATCHES][NUM_TYPES];
  eptr_t erel_r[NUM_PATCHES][NUM_TYPES];  // each lane has its own erasure copy

  // LANES
  logic [NUM_TYPES-1:0] track_valid;
  track_t track_head[NUM_TYPES];
  cut_state_e cut_state_r[NUM_TYPES];
  cut_bits_t acc_r[NUM_TYPES];
  logic [NUM_TYPES-1:0] cut_toggle;
  logic [NUM_TYPES-1:0] cut_done;
  logic [NUM_TYPES-1:0] cut_live;
  logic [NUM_TYPES-1:0] cut_failed;
  logic [NUM_TYPES-1:0] finish;
  logic [NUM_TYPES-1:0] second_failure;

  for (genvar t = 0; t < NUM_TYPES; t++) begin : g_lane
    patch_t head_patch;
    track_t track_in;

    assign o_start_cut[t] = i_start_discard[t] ? '0 : cut_r[i_start_patch[t]][t];

    // Windows held by the lane, in the order it commits them
    always_comb begin
      track_in = '0;
      track_in.patch = i_start_patch[t];
      track_in.seq = i_start_seq[t];
      track_in.epoch = i_start_epoch[t];
      track_in.discard = i_start_discard[t];
      track_in.end_stream = i_start_end_stream[t];
      track_in.dstart = i_start_dstart[t];
      track_in.dcommit = i_start_dcommit[t];
      track_in.dend = i_start_dend[t];
      track_in.ecommit = i_start_ecommit[t];
      track_in.eend = i_start_eend[t];
    end

    // Only the push and pop handshakes matter, so the count is left open.
    /* verilator lint_off PINCONNECTEMPTY */
    rk_fifo #(
        .WIDTH($bits(track_t)),
        .DEPTH(TRACK_DEPTH)
    ) u_track (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(i_start_valid[t]),
        .o_push_ready(o_start_ready[t]),
        .i_push_data (track_in),
        .o_pop_valid (track_valid[t]),
        .i_pop_ready (finish[t]),
        .o_pop_data  (track_head[t]),
        .o_count     ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign o_fold_patch[t] = track_head[t].patch;
    assign o_fold_begin[t] = track_head[t].dstart;
    assign o_fold_end[t] = track_head[t].dcommit;

    // Cut stream
    assign head_patch = track_head[t].patch;
    assign o_cut_ready[t] = (cut_state_r[t] == CUT_RUN) && track_valid[t];
    assign cut_toggle[t] = i_cut_valid[t] && o_cut_ready[t] && (i_cut[t].kind == CUT_TOGGLE);
    assign cut_done[t] = i_cut_valid[t] && o_cut_ready[t] && (i_cut[t].kind == CUT_DONE);
    // Windows closed before a resynchronisation keep the cut chain but neither fold nor count as
    // failures of the new stream.
    assign cut_live[t] = !track_head[t].discard && (track_head[t].epoch == epoch_r[head_patch]) &&
        !i_resync[head_patch];
    assign cut_failed[t] = (i_cut[t].status == STATUS_FAILED);
    assign o_fold_start[t] = cut_done[t] && cut_live[t] && !track_head[t].end_stream &&
        cut_failed[t] && !fail_prev_r[t][head_patch];
    assign second_failure[t] = cut_done[t] && cut_live[t] && !track_head[t].end_stream &&
        cut_failed[t] && fail_prev_r[t][head_patch];
    assign finish[t] = (cut_done[t] && !o_fold_start[t]) ||
        ((cut_state_r[t] == CUT_FOLD) && i_fold_done[t]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        cut_state_r[t] <= CUT_RUN;
        acc_r[t] <= '0;
      end else begin
        if (o_fold_start[t]) begin
          cut_state_r[t] <= CUT_FOLD;
        end else if (i_fold_done[t]) begin
          cut_state_r[t] <= CUT_RUN;
        end
        if (cut_toggle[t]) begin
          acc_r[t][i_cut[t].stab] <= !acc_r[t][i_cut[t].stab];
        end else if (cut_done[t]) begin
          acc_r[t] <= '0;
        end
      end
    end
  end

  // Window (not discard) of patch p leaving lane t
  function automatic logic window_finish(input patch_t p, input logic t);
    return finish[t] && !track_head[t].discard && (track_head[t].patch == patch_t'(p));
  endfunction

  // CUT BITMAPS
  // A resynchronisation leaves the cut to the windows that closed before it, and the discard
  // behind them clears it for the new stream.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < NUM_PATCHES; p++) begin
        for (int t = 0; t < NUM_TYPES; t++) begin
          cut_r[p][t] <= '0;
        end
      end
    end else begin
      for (int t = 0; t < NUM_TYPES; t++) begin
        if (cut_done[t]) begin
          if (track_head[t].discard || track_head[t].end_stream || second_failure[t]) begin
            cut_r[track_head[t].patch][t] <= '0;
          end else if (!cut_failed[t]) begin
            cut_r[track_head[t].patch][t] <= acc_r[t];
          end
        end
        if (i_fold_toggle[t] && (cut_state_r[t] == CUT_FOLD)) begin
          cut_r[track_head[t].patch][t][i_fold_stab[t]] <=
              !cut_r[track_head[t].patch][t][i_fold_stab[t]];
        end
      end
    end
  end

  // COMMIT ORDER, FAILURES AND RING RELEASE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blocked_r <= '0;
      fail_prev_r <= '0;
      tail_valid_r <= '0;
      resync_req_r <= '0;
      for (int p = 0; p < NUM_PATCHES; p++) begin
        epoch_r[p] <= '0;
        for (int t = 0; t < NUM_TYPES; t++) begin
          tail_seq_r[p][t] <= '0;
          wjobs_r[p][t] <= '0;
          drel_r[p][t] <= '0;
          erel_r[p][t] <= '0;
        end
      end
    end else begin
      for (int t = 0; t < NUM_TYPES; t++) begin
        if (i_pick_valid[t]) begin
          blocked_r[t][i_pick_patch[t]] <= 1'b1;
        end
        if (cut_done[t] && cut_live[t]) begin
          fail_prev_r[t][track_head[t].patch] <= !track_head[t].end_stream && cut_failed[t] &&
              !fail_prev_r[t][track_head[t].patch];
        end
        if (second_failure[t]) begin
          resync_req_r[track_head[t].patch] <= 1'b1;
        end
        if (finish[t]) begin
          blocked_r[t][track_head[t].patch] <= 1'b0;
          if (!track_head[t].discard) begin
            if (tail_valid_r[t][track_head[t].patch] &&
                (tail_seq_r[track_head[t].patch][t] == track_head[t].seq)) begin
              drel_r[track_head[t].patch][t] <= track_head[t].dend;
              erel_r[track_head[t].patch][t] <= track_head[t].eend;
              tail_valid_r[t][track_head[t].patch] <= 1'b0;
            end else begin
              drel_r[track_head[t].patch][t] <= track_head[t].dcommit;
              erel_r[track_head[t].patch][t] <= track_head[t].ecommit;
            end
          end
        end
      end

      // Closed window counts
      for (int p = 0; p < NUM_PATCHES; p++) begin
        for (int t = 0; t < NUM_TYPES; t++) begin
          wjobs_r[p][t] <= wjobs_r[p][t] + WJOBS_W'(i_close_valid && (i_close_patch == patch_t'(p))) -
              WJOBS_W'(window_finish(patch_t'(p), 1'(t)));
        end
      end

      // The last closed window of a resynchronised patch releases its buffer region too.
      for (int p = 0; p < NUM_PATCHES; p++) begin
        if (i_resync[p]) begin
          epoch_r[p] <= epoch_r[p] + 1'b1;
          resync_req_r[p] <= 1'b0;
          for (int t = 0; t < NUM_TYPES; t++) begin
            fail_prev_r[t][p] <= 1'b0;
            if (wjobs_r[p][t] == WJOBS_W'(window_finish(patch_t'(p), 1'(t)))) begin
              drel_r[p][t] <= i_dclosed[p][t];
              erel_r[p][t] <= i_eclosed[p];
              tail_valid_r[t][p] <= 1'b0;
            end else begin
              tail_valid_r[t][p] <= 1'b1;
              tail_seq_r[p][t]   <= i_last_seq[p];
            end
          end
        end
      end
    end
  end

  // OUTPUTS
  assign o_blocked = blocked_r;
  assign o_epoch = epoch_r;
  assign o_resync_req = resync_req_r;
  assign o_drel = drel_r;
  assign o_erel = erel_r;
  assign o_busy = (|resync_req_r) || (cut_state_r[TYPE_X] == CUT_FOLD) ||
      (cut_state_r[TYPE_Z] == CUT_FOLD);

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar t = 0; t < NUM_TYPES; t++) begin : g_assert_lane
    a_cut_has_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_cut_valid[t] && (cut_state_r[t] == CUT_RUN) |-> track_valid[t]);
    a_cut_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_cut_valid[t] && !o_cut_ready[t] |=> i_cut_valid[t] && $stable(
        i_cut[t]
    ));
    a_track_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start_valid[t] |-> o_start_ready[t]);
  end

  for (genvar p = 0; p < NUM_PATCHES; p++) begin : g_assert_patch
    for (genvar t = 0; t < NUM_TYPES; t++) begin : g_type
      a_wjobs_no_underflow :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) window_finish(
          patch_t'(p), 1'(t)
      ) |-> (wjobs_r[p][t] != '0));
    end
  end
`endif

endmodule
