// Window manager: event intake, defect and erasure rings, job list, lane loaders and commit order.
module rk_window_manager
  import rk_pkg::*;
  import rk_window_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // Sparse events
    input  logic                         i_evt_valid,
    output logic                         o_evt_ready,
    input  evt_t                         i_evt,
    // Configuration
    input  patch_cfg_t [NUM_PATCHES-1:0] i_active_cfg,
    input  patch_cfg_t [NUM_PATCHES-1:0] i_pending_cfg,
    input  logic       [NUM_PATCHES-1:0] i_cfg_structural,
    input  logic       [NUM_PATCHES-1:0] i_passed_ahead,
    output logic                         o_seal_valid,
    input  logic                         i_seal_ready,
    output patch_t                       o_seal_patch,
    output seq_t                         o_seal_seq,
    output logic       [NUM_PATCHES-1:0] o_stream_idle,
    output logic       [NUM_PATCHES-1:0] o_round_taken,
    // Lanes, index TYPE_X and TYPE_Z
    output logic       [  NUM_TYPES-1:0] o_job_valid,
    input  logic       [  NUM_TYPES-1:0] i_job_ready,
    output job_t       [  NUM_TYPES-1:0] o_job,
    output logic       [  NUM_TYPES-1:0] o_load_valid,
    input  logic       [  NUM_TYPES-1:0] i_load_ready,
    output load_t      [  NUM_TYPES-1:0] o_load,
    input  logic       [  NUM_TYPES-1:0] i_cut_valid,
    output logic       [  NUM_TYPES-1:0] o_cut_ready,
    input  cut_t       [  NUM_TYPES-1:0] i_cut,
    // Closed windows for the lane budgets, discards left out
    output logic                         o_stamp_valid,
    output window_id_t                   o_stamp_id,
    output stamp_t                       o_stamp_time,
    // Statistics
    output logic                         o_ev_ring_overflow,
    output logic                         o_ev_dropped,
    output logic                         o_ev_lost,
    output round_t                       o_ev_lost_count,
    output logic                         o_busy
);

  // COMMIT STATE
  epoch_t epoch[NUM_PATCHES];
  logic [NUM_TYPES-1:0][NUM_PATCHES-1:0] blocked;
  logic [NUM_PATCHES-1:0] resync_req;
  logic commit_busy;
  dptr_t drel[NUM_PATCHES][NUM_TYPES];  // released by the lanes
  eptr_t erel[NUM_PATCHES][NUM_TYPES];  // each lane has its own erasure copy

  // JOB LIST
  logic list_insert;
  patch_t list_insert_patch;
  entry_t list_insert_entry;
  logic list_has_room;
  logic list_empty;
  logic [NUM_TYPES-1:0] list_take;
  logic [NUM_TYPES-1:0] list_pick;
  logic [NUM_TYPES-1:0][ENTRY_BITS-1:0] list_pick_data;
  entry_t pick_entry[NUM_TYPES];

  always_comb begin
    for (int t = 0; t < NUM_TYPES; t++) begin
      pick_entry[t] = entry_t'(list_pick_data[t]);
    end
  end

  rk_window_jobs #(
      .DATA_W(ENTRY_BITS),
      .DEPTH (LIST_DEPTH)
  ) u_jobs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_insert_valid(list_insert),
      .i_insert_patch(list_insert_patch),
      .i_insert_data (list_insert_entry),
      .o_has_room    (list_has_room),
      .i_take        (list_take),
      .i_blocked     (blocked),
      .o_pick_valid  (list_pick),
      .o_pick_data   (list_pick_data),
      .o_empty       (list_empty)
  );

  // EVENT SKID BUFFER
  // The intake decides its ready from the event itself, so o_evt_ready comes from this queue's
  // count instead. Two entries keep one event per cycle.
  localparam int SKID_DEPTH = 2;
  localparam int SKID_COUNT_W = $clog2(SKID_DEPTH + 1);

  logic intake_valid;
  logic intake_ready;
  evt_t intake_evt;
  logic [SKID_COUNT_W-1:0] skid_count;

  rk_fifo #(
      .WIDTH($bits(evt_t)),
      .DEPTH(SKID_DEPTH)
  ) u_evt_skid (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_evt_valid),
      .o_push_ready(o_evt_ready),
      .i_push_data (i_evt),
      .o_pop_valid (intake_valid),
      .i_pop_ready (intake_ready),
      .o_pop_data  (intake_evt),
      .o_count     (skid_count)
  );

  // INTAKE
  logic close_valid;
  patch_t close_patch;
  seq_t last_close_seq[NUM_PATCHES];
  logic [NUM_PATCHES-1:0] resync_pulse;
  dptr_t dclosed[NUM_PATCHES][NUM_TYPES];
  eptr_t eclosed[NUM_PATCHES];
  logic [NUM_TYPES-1:0] dring_wr_en;
  logic [DADDR_W-1:0] dring_wr_addr;
  logic ering_wr_en;
  logic [EADDR_W-1:0] ering_wr_addr;
  logic [RAM_DATA_W-1:0] ring_wr_data;
  logic [RAM_DATA_W-1:0] ring_wr_mask;
  logic overflow;
  logic intake_busy;

  rk_window_intake u_intake (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_evt_valid     (intake_valid),
      .o_evt_ready     (intake_ready),
      .i_evt           (intake_evt),
      .i_active_cfg    (i_active_cfg),
      .i_pending_cfg   (i_pending_cfg),
      .i_cfg_structural(i_cfg_structural),
      .i_passed_ahead  (i_passed_ahead),
      .o_seal_valid    (o_seal_valid),
      .i_seal_ready    (i_seal_ready),
      .o_seal_patch    (o_seal_patch),
      .o_seal_seq      (o_seal_seq),
      .o_stream_idle   (o_stream_idle),
      .o_round_taken   (o_round_taken),
      .o_insert_valid  (list_insert),
      .o_insert_patch  (list_insert_patch),
      .o_insert_entry  (list_insert_entry),
      .i_list_has_room (list_has_room),
      .o_close_valid   (close_valid),
      .o_close_patch   (close_patch),
      .o_last_seq      (last_close_seq),
      .o_resync        (resync_pulse),
      .o_dclosed       (dclosed),
      .o_eclosed       (eclosed),
      .i_epoch         (epoch),
      .i_resync_req    (resync_req),
      .i_drel          (drel),
      .i_erel          (erel),
      .o_dring_wr_en   (dring_wr_en),
      .o_dring_wr_addr (dring_wr_addr),
      .o_ering_wr_en   (ering_wr_en),
      .o_ering_wr_addr (ering_wr_addr),
      .o_ring_wr_data  (ring_wr_data),
      .o_ring_wr_mask  (ring_wr_mask),
      .o_overflow      (overflow),
      .o_dropped       (o_ev_dropped),
      .o_lost          (o_ev_lost),
      .o_lost_count    (o_ev_lost_count),
      .o_busy          (intake_busy)
  );

  // RINGS
  logic [NUM_TYPES-1:0] dring_rd_en;
  logic [NUM_TYPES-1:0][DADDR_W-1:0] dring_rd_addr;
  logic [NUM_TYPES-1:0][RAM_DATA_W-1:0] dring_rd_data;
  logic [NUM_TYPES-1:0] ering_rd_en;
  logic [NUM_TYPES-1:0][EADDR_W-1:0] ering_rd_addr;
  logic [NUM_TYPES-1:0][RAM_DATA_W-1:0] ering_rd_data;

  for (genvar t = 0; t < NUM_TYPES; t++) begin : g_ring
    rk_sram_1r1w #(
        .DEPTH(DWORDS),
        .WIDTH(RAM_DATA_W)
    ) u_defects (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_rd_en  (dring_rd_en[t]),
        .i_rd_addr(dring_rd_addr[t]),
        .o_rd_data(dring_rd_data[t]),
        .i_wr_en  (dring_wr_en[t]),
        .i_wr_addr(dring_wr_addr),
        .i_wr_data(ring_wr_data),
        .i_wr_mask(ring_wr_mask)
    );

    rk_sram_1r1w #(
        .DEPTH(EWORDS),
        .WIDTH(RAM_DATA_W)
    ) u_erasures (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_rd_en  (ering_rd_en[t]),
        .i_rd_addr(ering_rd_addr[t]),
        .o_rd_data(ering_rd_data[t]),
        .i_wr_en  (ering_wr_en),
        .i_wr_addr(ering_wr_addr),
        .i_wr_data(ring_wr_data),
        .i_wr_mask(ring_wr_mask)
    );
  end

  // LANES
  logic [NUM_TYPES-1:0] offer_valid_r;
  lane_job_t offer_r[NUM_TYPES];
  logic [NUM_TYPES-1:0] loader_idle;
  logic [NUM_TYPES-1:0] job_accept;
  logic [NUM_TYPES-1:0] track_ready;
  cut_bits_t [NUM_TYPES-1:0] start_cut;
  logic [NUM_TYPES-1:0] fold_start;
  patch_t [NUM_TYPES-1:0] fold_patch;
  dptr_t [NUM_TYPES-1:0] fold_begin;
  dptr_t [NUM_TYPES-1:0] fold_end;
  logic [NUM_TYPES-1:0] fold_toggle;
  stab_t [NUM_TYPES-1:0] fold_stab;
  logic [NUM_TYPES-1:0] fold_done;

  assign list_take = ~offer_valid_r;

  for (genvar t = 0; t < NUM_TYPES; t++) begin : g_lane
    assign o_job_valid[t] = offer_valid_r[t] && loader_idle[t] && track_ready[t];
    assign o_job[t] = offer_r[t].job;
    assign job_accept[t] = o_job_valid[t] && i_job_ready[t];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        offer_valid_r[t] <= 1'b0;
      end else if (list_pick[t]) begin
        offer_valid_r[t] <= 1'b1;
      end else if (job_accept[t]) begin
        offer_valid_r[t] <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (list_pick[t]) begin
        offer_r[t] <= lane_view(pick_entry[t], t);
      end
    end

    rk_window_loader #(
        .LANE_TYPE(stype_e'(t)),
        .DPTR_W(DPTR_W),
        .EPTR_W(EPTR_W)
    ) u_loader (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_start        (job_accept[t]),
        .i_patch        (offer_r[t].job.patch),
        .i_first_round  (offer_r[t].job.first_round),
        .i_dstart       (offer_r[t].dstart),
        .i_dend         (offer_r[t].dend),
        .i_estart       (offer_r[t].estart),
        .i_eend         (offer_r[t].eend),
        .i_cut          (start_cut[t]),
        .o_idle         (loader_idle[t]),
        .o_load_valid   (o_load_valid[t]),
        .i_load_ready   (i_load_ready[t]),
        .o_load         (o_load[t]),
        .i_fold_start   (fold_start[t]),
        .i_fold_patch   (fold_patch[t]),
        .i_fold_begin   (fold_begin[t]),
        .i_fold_end     (fold_end[t]),
        .o_fold_toggle  (fold_toggle[t]),
        .o_fold_stab    (fold_stab[t]),
        .o_fold_done    (fold_done[t]),
        .o_dring_rd_en  (dring_rd_en[t]),
        .o_dring_rd_addr(dring_rd_addr[t]),
        .i_dring_rd_data(dring_rd_data[t]),
        .o_ering_rd_en  (ering_rd_en[t]),
        .o_ering_rd_addr(ering_rd_addr[t]),
        .i_ering_rd_data(ering_rd_data[t])
    );
  end

  // COMMIT
  patch_t [NUM_TYPES-1:0] offer_patch;
  seq_t   [NUM_TYPES-1:0] offer_seq;
  epoch_t [NUM_TYPES-1:0] offer_epoch;
  logic   [NUM_TYPES-1:0] offer_discard;
  logic   [NUM_TYPES-1:0] offer_end_stream;
  dptr_t  [NUM_TYPES-1:0] offer_dstart;
  dptr_t  [NUM_TYPES-1:0] offer_dcommit;
  dptr_t  [NUM_TYPES-1:0] offer_dend;
  eptr_t  [NUM_TYPES-1:0] offer_ecommit;
  eptr_t  [NUM_TYPES-1:0] offer_eend;
  patch_t [NUM_TYPES-1:0] pick_patch;

  always_comb begin
    for (int t = 0; t < NUM_TYPES; t++) begin
      offer_patch[t] = offer_r[t].job.patch;
      offer_seq[t] = offer_r[t].job.seq;
      offer_epoch[t] = offer_r[t].epoch;
      offer_discard[t] = offer_r[t].job.discard;
      offer_end_stream[t] = offer_r[t].end_stream;
      offer_dstart[t] = offer_r[t].dstart;
      offer_dcommit[t] = offer_r[t].dcommit;
      offer_dend[t] = offer_r[t].dend;
      offer_ecommit[t] = offer_r[t].ecommit;
      offer_eend[t] = offer_r[t].eend;
      pick_patch[t] = pick_entry[t].job.patch;
    end
  end

  rk_window_commit #(
      .DPTR_W (DPTR_W),
      .EPTR_W (EPTR_W),
      .EPOCH_W(EPOCH_W)
  ) u_commit (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_start_valid     (job_accept),
      .o_start_ready     (track_ready),
      .i_start_patch     (offer_patch),
      .i_start_seq       (offer_seq),
      .i_start_epoch     (offer_epoch),
      .i_start_discard   (offer_discard),
      .i_start_end_stream(offer_end_stream),
      .i_start_dstart    (offer_dstart),
      .i_start_dcommit   (offer_dcommit),
      .i_start_dend      (offer_dend),
      .i_start_ecommit   (offer_ecommit),
      .i_start_eend      (offer_eend),
      .o_start_cut       (start_cut),
      .i_cut_valid       (i_cut_valid),
      .o_cut_ready       (o_cut_ready),
      .i_cut             (i_cut),
      .o_fold_start      (fold_start),
      .o_fold_patch      (fold_patch),
      .o_fold_begin      (fold_begin),
      .o_fold_end        (fold_end),
      .i_fold_toggle     (fold_toggle),
      .i_fold_stab       (fold_stab),
      .i_fold_done       (fold_done),
      .i_pick_valid      (list_pick),
      .i_pick_patch      (pick_patch),
      .o_blocked         (blocked),
      .i_close_valid     (close_valid),
      .i_close_patch     (close_patch),
      .i_last_seq        (last_close_seq),
      .i_resync          (resync_pulse),
      .i_dclosed         (dclosed),
      .i_eclosed         (eclosed),
      .o_epoch           (epoch),
      .o_resync_req      (resync_req),
      .o_drel            (drel),
      .o_erel            (erel),
      .o_busy            (commit_busy)
  );

  // OUTPUTS
  assign o_ev_ring_overflow = overflow;

  // Close entries leave from flops, because the close decision reads the patch configuration in the
  // same cycle. The power controller lists a close one cycle after its job list insert.
  logic stamp_load;
  logic stamp_valid_r;
  window_id_t stamp_id_r;
  stamp_t stamp_time_r;

  assign stamp_load = list_insert && !list_insert_entry.job.discard;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stamp_valid_r <= 1'b0;
    end else begin
      stamp_valid_r <= stamp_load;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stamp_load) begin
      stamp_id_r   <= '{patch: list_insert_entry.job.patch, seq: list_insert_entry.job.seq};
      stamp_time_r <= list_insert_entry.job.close_time;
    end
  end

  assign o_stamp_valid = stamp_valid_r;
  assign o_stamp_id = stamp_id_r;
  assign o_stamp_time = stamp_time_r;

  assign o_busy = (skid_count != '0) || intake_busy || !list_empty || (|offer_valid_r) || !(&loader_idle) || commit_busy || stamp_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar t = 0; t < NUM_TYPES; t++) begin : g_assert_lane
    a_job_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_job_valid[t] && !i_job_ready[t] |=> o_job_valid[t] && $stable(
        o_job[t]
    ));
    a_pick_unblocked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        list_pick[t] |-> !blocked[t][pick_entry[t].job.patch]);
    a_prepared_bottom_closed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        list_pick[t] && pick_entry[t].prepared[t] |=> !offer_r[t].job.bottom_open);
  end

  // The lanes' views of one window differ in round 0 of a prepared first window only
  job_t [NUM_TYPES-1:0] shared_job;

  always_comb begin
    for (int t = 0; t < NUM_TYPES; t++) begin
      shared_job[t] = o_job[t];
      shared_job[t].bottom_open = 1'b0;
      shared_job[t].erasure_rounds[0] = 1'b0;
    end
  end

  a_lanes_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (&o_job_valid) && (o_job[TYPE_X].patch == o_job[TYPE_Z].patch) &&
      (o_job[TYPE_X].seq == o_job[TYPE_Z].seq) |->
      shared_job[TYPE_X] == shared_job[TYPE_Z]);

  // Commit order as the lanes see it
  localparam int HELD_DEPTH = NUM_PATCHES + 1;  // one window per patch, plus one to catch a second
  localparam int HELD_W = $clog2(HELD_DEPTH + 1);
  localparam int NUM_SEQS = 1 << SEQ_W;

  logic seal_take;
  logic [NUM_TYPES-1:0] job_take;
  logic [NUM_TYPES-1:0] done_take;
  logic [NUM_TYPES-1:0] load_end;
  seq_t next_seq_r[NUM_TYPES][NUM_PATCHES];
  seq_t done_seq_r[NUM_TYPES][NUM_PATCHES];
  round_t last_first_r[NUM_TYPES][NUM_PATCHES];
  logic [NUM_PATCHES-1:0] have_first_r[NUM_TYPES];  // a job of the open stream was taken
  logic [NUM_SEQS-1:0] sealed_r[NUM_TYPES][NUM_PATCHES];  // sealed, not yet taken
  patch_t held_patch_r[NUM_TYPES][HELD_DEPTH];
  seq_t held_seq_r[NUM_TYPES][HELD_DEPTH];
  logic [HELD_W-1:0] held_count_r[NUM_TYPES];
  logic [NUM_TYPES-1:0] loading_r;
  logic [NUM_PATCHES-1:0] held_any[NUM_TYPES];
  round_t first_step[NUM_TYPES];

  assign seal_take = o_seal_valid && i_seal_ready;

  always_comb begin
    for (int t = 0; t < NUM_TYPES; t++) begin
      job_take[t]   = o_job_valid[t] && i_job_ready[t];
      done_take[t]  = i_cut_valid[t] && o_cut_ready[t] && (i_cut[t].kind == CUT_DONE);
      load_end[t]   = o_load_valid[t] && i_load_ready[t] && (o_load[t].kind == LOAD_END);
      first_step[t] = o_job[t].first_round - last_first_r[t][o_job[t].patch];
      held_any[t]   = '0;
      for (int k = 0; k < HELD_DEPTH; k++) begin
        if (HELD_W'(k) < held_count_r[t]) begin
          held_any[t][held_patch_r[t][k]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < NUM_TYPES; t++) begin
      if (!i_rst_n) begin
        held_count_r[t] <= '0;
        loading_r[t] <= 1'b0;
        have_first_r[t] <= '0;
        for (int p = 0; p < NUM_PATCHES; p++) begin
          next_seq_r[t][p] <= '0;
          done_seq_r[t][p] <= '0;
          sealed_r[t][p]   <= '0;
        end
      end else begin
        if (seal_take) begin
          sealed_r[t][o_seal_patch][o_seal_seq] <= 1'b1;
        end
        if (job_take[t]) begin
          next_seq_r[t][o_job[t].patch] <= o_job[t].seq + 1'b1;
          last_first_r[t][o_job[t].patch] <= o_job[t].first_round;
          have_first_r[t][o_job[t].patch] <= !o_job[t].discard && !offer_r[t].end_stream;
          sealed_r[t][o_job[t].patch][o_job[t].seq] <= 1'b0;
        end
        if (done_take[t]) begin
          done_seq_r[t][held_patch_r[t][0]] <= held_seq_r[t][0] + 1'b1;
          for (int k = 0; k < HELD_DEPTH - 1; k++) begin
            held_patch_r[t][k] <= held_patch_r[t][k+1];
            held_seq_r[t][k]   <= held_seq_r[t][k+1];
          end
        end
        if (job_take[t] && (held_count_r[t] - HELD_W'(done_take[t]) < HELD_W'(HELD_DEPTH))) begin
          held_patch_r[t][held_count_r[t]-HELD_W'(done_take[t])] <= o_job[t].patch;
          held_seq_r[t][held_count_r[t]-HELD_W'(done_take[t])]   <= o_job[t].seq;
        end
        held_count_r[t] <= held_count_r[t] - HELD_W'(done_take[t]) + HELD_W'(job_take[t]);
        loading_r[t] <= (loading_r[t] && !load_end[t]) || job_take[t];
      end
    end
  end

  for (genvar t = 0; t < NUM_TYPES; t++) begin : g_assert_order
    a_seq_in_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        job_take[t] |-> o_job[t].seq == next_seq_r[t][o_job[t].patch]);
    // A discard or a window that ends its stream is the last job of the stream.
    a_first_round_rises :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        job_take[t] && have_first_r[t][o_job[t].patch] |->
        (first_step[t] != '0) && !first_step[t][ROUND_W-1]);
    a_stream_starts_uncut :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        job_take[t] && !have_first_r[t][o_job[t].patch] |-> start_cut[t] == '0);
    a_sealed_or_discard :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        job_take[t] |-> o_job[t].discard == !sealed_r[t][o_job[t].patch][o_job[t].seq]);
    a_seal_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        seal_take |-> !sealed_r[t][o_seal_patch][o_seal_seq]);
    a_offer_after_done :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_job_valid[t] |-> !held_any[t][o_job[t].patch]);
    a_held_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        held_count_r[t] <= HELD_W'(NUM_PATCHES));
    a_done_in_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        done_take[t] |-> held_seq_r[t][0] == done_seq_r[t][held_patch_r[t][0]]);
    a_cut_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_cut_ready[t] |-> held_count_r[t] != '0);
    a_load_taken :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_load_valid[t] |-> loading_r[t]);
    // o_seal_seq shows the next number of the patch of the intake's event, seal or not
    a_nothing_left :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !o_busy && (held_count_r[t] == '0) |->
        (sealed_r[t][intake_evt.patch] == '0) && (next_seq_r[t][intake_evt.patch] == o_seal_seq));
  end

  // Stamp register
  // The power controller takes a stamp only in a cycle in which this unit's clock runs, so it sees
  // each stamp once whatever the enable does. The enable follows o_busy one cycle later, and an
  // insert comes only while the unit is busy, so the stamp is taken in the cycle after the insert.
  a_stamp_after_insert :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stamp_load |=> o_stamp_valid && (o_stamp_id == $past(
      {list_insert_entry.job.patch, list_insert_entry.job.seq}
  )) && (o_stamp_time == $past(
      list_insert_entry.job.close_time
  )));
  a_stamp_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stamp_valid |-> $past(stamp_load));
  a_busy_at_insert :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) list_insert |-> o_busy);

`endif

endmodule
