// Syndrome ingress with two patches and a reduced round buffer, checked against the stream rules.
module ingress_harness
  import rk_pkg::*;
#(
    parameter int NUM_SLOTS = 2,
    parameter int USED_PATCHES = 2,
    parameter int MODEL_DEPTH = NUM_SLOTS + 2  // accepted rounds that have not left
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    // Source choices
    input logic                      i_syn_go,
    input logic                      i_syn_patch,
    input logic   [             1:0] i_round_step,
    input logic                      i_round_any,
    input round_t                    i_round_free,
    input logic                      i_syn_final,
    input logic                      i_length_flip,
    input logic   [  SYN_DATA_W-1:0] i_syn_data,
    input round_t                    i_start_round,
    // Configuration and sink choices
    input logic   [USED_PATCHES-1:0] i_enable_flip,
    input logic                      i_det_ready,
    input stamp_t                    i_now
);

  localparam int MODEL_COUNT_W = $clog2(MODEL_DEPTH + 1);
  localparam int TALLY_W = 8;
  localparam int DROP_SLACK = MODEL_DEPTH + NUM_SLOTS + 2;  // queued rounds and paced drops
  localparam int LENGTH_W = 4;
  localparam logic [LENGTH_W-1:0] FULL_LENGTH = LENGTH_W'(BEATS_PER_PACKET);
  localparam dist_t DIST_SMALL = dist_t'(3);

  typedef logic [TALLY_W-1:0] tally_t;

  typedef struct packed {
    patch_t patch;
    round_t round;
    logic   first;
    logic   final_round;
    logic   gap;
    round_t gap_size;
  } expect_t;

  // RESET
  // The first cycle must be in reset because nothing else is initialised.
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // DESIGN
  logic                         syn_valid_r;
  logic                         syn_ready;
  logic       [ SYN_DATA_W-1:0] syn_data_r;
  logic                         syn_last_r;
  logic       [ SYN_USER_W-1:0] syn_user_r;
  patch_cfg_t [NUM_PATCHES-1:0] active_cfg;
  logic       [NUM_PATCHES-1:0] patch_idle;
  logic                         det_valid;
  det_beat_t                    det_beat;
  logic                         ev_dropped;
  logic       [            6:0] ev_outside_bits;
  logic                         busy;
  logic       [NUM_PATCHES-1:0] round_taken;

  // No change is ever pending here, so rounds never wait for their take, which is the last beat.
  always_comb begin
    for (int p = 0; p < NUM_PATCHES; p++) begin
      round_taken[p] = det_valid && i_det_ready && (det_beat.beat == BEAT_W'(BEATS_PER_PACKET - 1)) &&
          (det_beat.patch == patch_t'(p));
    end
  end

  rk_ingress #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_ingress (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_syn_tvalid     (syn_valid_r),
      .o_syn_tready     (syn_ready),
      .i_syn_tdata      (syn_data_r),
      .i_syn_tlast      (syn_last_r),
      .i_syn_tuser      (syn_user_r),
      .i_active_cfg     (active_cfg),
      .i_now            (i_now),
      .i_cfg_change     ('0),
      .i_round_taken    (round_taken),
      .o_patch_idle     (patch_idle),
      .o_det_valid      (det_valid),
      .i_det_ready      (i_det_ready),
      .o_det_beat       (det_beat),
      .o_ev_dropped     (ev_dropped),
      .o_ev_outside_bits(ev_outside_bits),
      .o_busy           (busy),
      .o_basis_taken    (),
      .o_passed_ahead   ()
  );

  // SYNDROME SOURCE
  // Rounds step from the last one sent for the patch (next, one skipped, repeated or one back), or
  // take any value. TLAST falls on the eighth beat unless i_length_flip moves it.
  logic syn_fire;
  logic syn_load;
  logic packet_open_r;  // first beat taken, TLAST not yet
  logic [LENGTH_W-1:0] packet_beats_r;  // beats taken of the open packet, saturates at 8
  round_t [USED_PATCHES-1:0] sent_round_r;
  logic open_now;
  logic [LENGTH_W-1:0] beats_now;
  logic next_patch;
  round_t next_round;
  logic next_last;

  assign syn_fire = syn_valid_r && syn_ready;
  assign syn_load = i_syn_go && (!syn_valid_r || syn_fire);

  always_comb begin
    open_now  = packet_open_r;
    beats_now = packet_beats_r;
    if (syn_fire) begin
      open_now  = !syn_last_r;
      beats_now = syn_last_r ? '0 : packet_beats_r + LENGTH_W'(packet_beats_r != FULL_LENGTH);
    end

    next_patch = (USED_PATCHES > 1) && i_syn_patch;
    case (i_round_step)
      2'd0: next_round = sent_round_r[next_patch] + 1'b1;
      2'd1: next_round = sent_round_r[next_patch] + 2'd2;
      2'd2: next_round = sent_round_r[next_patch];
      default: next_round = sent_round_r[next_patch] - 1'b1;
    endcase
    if (i_round_any) begin
      next_round = i_round_free;
    end

    if (beats_now >= FULL_LENGTH) begin
      next_last = !i_length_flip;
    end else begin
      next_last = (beats_now == FULL_LENGTH - 1'b1) ^ i_length_flip;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      syn_valid_r <= 1'b0;
      syn_last_r <= 1'b0;
      syn_user_r <= '0;
      packet_open_r <= 1'b0;
      packet_beats_r <= '0;
      for (int p = 0; p < USED_PATCHES; p++) begin
        sent_round_r[p] <= i_start_round;
      end
    end else begin
      packet_open_r  <= open_now;
      packet_beats_r <= beats_now;
      if (syn_load) begin
        syn_valid_r <= 1'b1;
        syn_data_r  <= i_syn_data;
        syn_last_r  <= next_last;
        if (!open_now) begin
          syn_user_r <= {i_syn_final, next_round, patch_t'(next_patch)};
          sent_round_r[next_patch] <= next_round;
        end
      end else if (syn_fire) begin
        syn_valid_r <= 1'b0;
      end
    end
  end

`ifdef FORMAL
  // Reset only at the start, rounds from 0 in small steps, no gap inside a packet and one enable
  // that changes keep the depth within reach.
  always_comb begin
    assume (i_rst_n == started_r);
    assume (i_start_round == '0);
    assume (!i_round_any);
    assume (i_syn_go || !open_now);
    for (int p = 1; p < USED_PATCHES; p++) begin
      assume (!i_enable_flip[p]);
    end
  end
`endif

  // CONFIGURATION
  // A patch is enabled again only between its packets. An enable that falls and rises inside one
  // packet leaves the stream open while the read side skips, which the stream rules do not cover.
  logic [USED_PATCHES-1:0] enable_r;
  patch_t packet_patch;
  logic [USED_PATCHES-1:0] enable_hold;

  assign packet_patch = syn_user_r[PATCH_W-1:0];

  always_comb begin
    for (int p = 0; p < NUM_PATCHES; p++) begin
      active_cfg[p] = '0;
      active_cfg[p].distance = DIST_SMALL;
    end
    for (int p = 0; p < USED_PATCHES; p++) begin
      active_cfg[p].enable = enable_r[p];
      enable_hold[p] = !enable_r[p] && packet_open_r && (packet_patch == patch_t'(p));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= '1;
    end else begin
      enable_r <= enable_r ^ (i_enable_flip & ~enable_hold);
    end
  end

  // STREAM MODEL
  // The verdict is taken on the first beat and applied on TLAST, as the stream rules state.
  logic [USED_PATCHES-1:0] model_open_r;
  round_t [USED_PATCHES-1:0] model_expected_r;
  expect_t verdict_r;
  logic verdict_keep_r;
  logic verdict_doomed_r;  // patch disabled since the first beat
  expect_t verdict;
  logic verdict_keep;
  logic verdict_doomed;
  logic syn_first;
  logic syn_end;
  logic accept;
  logic write_drop;

  assign syn_first = syn_fire && !packet_open_r;
  assign syn_end   = syn_fire && syn_last_r;

  always_comb begin
    patch_t patch;
    round_t diff;
    logic   open;
    verdict = verdict_r;
    verdict_keep = verdict_keep_r;
    verdict_doomed = verdict_doomed_r;
    if (syn_first) begin
      patch = packet_patch;
      open = model_open_r[patch[0]];
      diff = syn_user_r[PATCH_W+:ROUND_W] - model_expected_r[patch[0]];
      verdict.patch = patch;
      verdict.round = syn_user_r[PATCH_W+:ROUND_W];
      verdict.final_round = syn_user_r[SYN_USER_W-1];
      verdict.first = !open || (diff != '0);
      verdict.gap = open && (diff != '0) && !diff[ROUND_W-1];
      verdict.gap_size = verdict.gap ? diff : '0;
      verdict_keep = enable_r[patch[0]] && (!open || !diff[ROUND_W-1]);
      verdict_doomed = 1'b0;
    end
    verdict_doomed = verdict_doomed || !enable_r[verdict.patch[0]];
    accept = syn_end && verdict_keep && (packet_beats_r == FULL_LENGTH - 1'b1);
    write_drop = syn_end && !accept;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_open_r <= '0;
      verdict_r <= '0;
      verdict_keep_r <= 1'b0;
      verdict_doomed_r <= 1'b0;
    end else begin
      verdict_r <= verdict;
      verdict_keep_r <= verdict_keep;
      verdict_doomed_r <= verdict_doomed;
      for (int p = 0; p < USED_PATCHES; p++) begin
        if (!enable_r[p]) begin
          model_open_r[p] <= 1'b0;
        end else if (accept && (verdict.patch == patch_t'(p))) begin
          model_open_r[p] <= !verdict.final_round;
        end
      end
      if (accept) begin
        model_expected_r[verdict.patch[0]] <= verdict.round + 1'b1;
      end
    end
  end

  // ROUNDS THAT MAY LEAVE
  // Accepted rounds queue in arrival order. A round that leaves must be the oldest queued round,
  // unless the rounds ahead of it were dropped at the read side, which needs a disable of their
  // patch while they waited. When the ingress goes idle, the rounds still queued were dropped.
  expect_t [MODEL_DEPTH-1:0] queue_r;
  logic [MODEL_DEPTH-1:0] doomed_r;
  logic [MODEL_COUNT_W-1:0] queue_count_r;
  logic out_start;
  expect_t leaving;
  logic leave_found;
  logic [MODEL_COUNT_W-1:0] leave_index;
  logic skip_ok;
  logic [MODEL_COUNT_W-1:0] removed;
  logic [MODEL_COUNT_W-1:0] read_drops;
  logic idle_ok;

  assign out_start = det_valid && i_det_ready && (det_beat.beat == '0);

  always_comb begin
    leaving = '{
        patch: det_beat.patch,
        round: det_beat.round,
        first: det_beat.first,
        final_round: det_beat.final_round,
        gap: det_beat.gap,
        gap_size: det_beat.gap_size
    };
    leave_found = 1'b0;
    leave_index = '0;
    for (int k = MODEL_DEPTH - 1; k >= 0; k--) begin
      if ((MODEL_COUNT_W'(k) < queue_count_r) && (queue_r[k] == leaving)) begin
        leave_found = 1'b1;
        leave_index = MODEL_COUNT_W'(k);
      end
    end
    skip_ok = 1'b1;
    idle_ok = 1'b1;
    for (int k = 0; k < MODEL_DEPTH; k++) begin
      if ((MODEL_COUNT_W'(k) < leave_index) && !doomed_r[k]) begin
        skip_ok = 1'b0;
      end
      if ((MODEL_COUNT_W'(k) < queue_count_r) && !doomed_r[k]) begin
        idle_ok = 1'b0;
      end
    end
    if (!busy) begin
      removed = queue_count_r;
      read_drops = queue_count_r;
    end else if (out_start && leave_found) begin
      removed = leave_index + 1'b1;
      read_drops = leave_index;
    end else begin
      removed = '0;
      read_drops = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_count_r <= '0;
    end else begin
      for (int k = 0; k < MODEL_DEPTH; k++) begin
        logic [MODEL_COUNT_W:0] source;
        source = (MODEL_COUNT_W + 1)'(k) + (MODEL_COUNT_W + 1)'(removed);
        if (source < (MODEL_COUNT_W + 1)'(queue_count_r)) begin
          queue_r[k] <= queue_r[source[MODEL_COUNT_W-1:0]];
          doomed_r[k] <= doomed_r[source[MODEL_COUNT_W-1:0]] ||
              !enable_r[queue_r[source[MODEL_COUNT_W-1:0]].patch[0]];
        end else if (accept && (MODEL_COUNT_W'(k) == queue_count_r - removed)) begin
          queue_r[k]  <= verdict;
          doomed_r[k] <= verdict_doomed;
        end
      end
      queue_count_r <= queue_count_r - removed + MODEL_COUNT_W'(accept);
    end
  end

  // DROPS
  tally_t drops_seen_r;
  tally_t drops_due_r;
  tally_t drops_owed;

  assign drops_owed = drops_due_r + tally_t'(queue_count_r) - drops_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drops_seen_r <= '0;
      drops_due_r  <= '0;
    end else begin
      drops_seen_r <= drops_seen_r + tally_t'(ev_dropped);
      drops_due_r  <= drops_due_r + tally_t'(write_drop) + tally_t'(read_drops);
    end
  end

  // GAP OF THE ROUND LEAVING
  // Later beats must repeat the gap of the first, because the round end that the window manager
  // counts lost rounds from takes the header of the last beat.
  logic   det_fire;
  logic   carried_gap_r;
  round_t carried_size_r;

  assign det_fire = det_valid && i_det_ready;

  always_ff @(posedge i_clk) begin
    if (out_start) begin
      carried_gap_r  <= det_beat.gap;
      carried_size_r <= det_beat.gap_size;
    end
  end

  // CHECKS
  logic round_ok;
  logic order_ok;
  logic room_ok;
  logic drops_ok;
  logic drops_bound_ok;
  logic gap_ok;
  logic patch_ok;

  always_comb begin
    round_ok = !out_start || leave_found;
    order_ok = !out_start || skip_ok;
    room_ok = !accept || (queue_count_r - removed < MODEL_COUNT_W'(MODEL_DEPTH));
    drops_ok = busy || ((drops_owed == '0) && idle_ok);
    drops_bound_ok = (drops_owed <= tally_t'(DROP_SLACK));
    if (!det_fire) begin
      gap_ok = 1'b1;
    end else if (det_beat.beat == '0) begin
      gap_ok = det_beat.gap ? leave_found && (det_beat.gap_size == queue_r[leave_index].gap_size) :
          (det_beat.gap_size == '0);
    end else begin
      gap_ok = {det_beat.gap, det_beat.gap_size} == {carried_gap_r, carried_size_r};
    end
    patch_ok = !det_valid || (32'(det_beat.patch) < USED_PATCHES);
  end

`ifdef FORMAL
  a_round_expected :
  assert property (@(posedge i_clk) !i_rst_n || round_ok);
  a_round_order :
  assert property (@(posedge i_clk) !i_rst_n || order_ok);
  a_model_room :
  assert property (@(posedge i_clk) !i_rst_n || room_ok);
  a_drops_counted :
  assert property (@(posedge i_clk) !i_rst_n || drops_ok);
  a_drops_bounded :
  assert property (@(posedge i_clk) !i_rst_n || drops_bound_ok);
  a_gap_carried :
  assert property (@(posedge i_clk) !i_rst_n || gap_ok);
  a_det_patch :
  assert property (@(posedge i_clk) !i_rst_n || patch_ok);

  c_round_next :
  cover property (@(posedge i_clk) i_rst_n && out_start && !det_beat.first);
  c_gap_leaves :
  cover property (@(posedge i_clk) i_rst_n && out_start && det_beat.gap);
  c_read_drop :
  cover property (@(posedge i_clk) i_rst_n && (read_drops != '0));
  c_buffer_full :
  cover property (@(posedge i_clk) i_rst_n && syn_valid_r && !syn_ready);
  c_late_drop :
  cover property (@(posedge i_clk) i_rst_n && syn_end && packet_open_r &&
                  (packet_beats_r == FULL_LENGTH - 1'b1) && enable_r[verdict.patch[0]] &&
                  !verdict_keep);
`else
  a_round_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_start |-> leave_found);
  a_round_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_start |-> skip_ok);
  a_model_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> queue_count_r - removed < MODEL_COUNT_W'(MODEL_DEPTH));
  a_drops_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !busy |-> drops_owed == '0 && idle_ok);
  a_drops_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drops_owed <= tally_t'(DROP_SLACK));
  a_gap_carried :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      det_fire |-> ((det_beat.beat != '0) ? {det_beat.gap, det_beat.gap_size} ==
      {carried_gap_r, carried_size_r} : (det_beat.gap ? leave_found &&
      det_beat.gap_size == queue_r[leave_index].gap_size : det_beat.gap_size == '0)));
  a_det_patch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      det_valid |-> 32'(det_beat.patch) < USED_PATCHES);
`endif

endmodule
