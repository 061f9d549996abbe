// Event intake: stream state per patch, ring write pointers, window close and discards.
module rk_window_intake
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
    // Job list
    output logic                         o_insert_valid,
    output patch_t                       o_insert_patch,
    output entry_t                       o_insert_entry,
    input  logic                         i_list_has_room,
    // Commit
    output logic                         o_close_valid,
    output patch_t                       o_close_patch,
    output seq_t                         o_last_seq      [NUM_PATCHES],
    output logic       [NUM_PATCHES-1:0] o_resync,
    output dptr_t                        o_dclosed       [NUM_PATCHES][NUM_TYPES],
    output eptr_t                        o_eclosed       [NUM_PATCHES],
    input  epoch_t                       i_epoch         [NUM_PATCHES],
    input  logic       [NUM_PATCHES-1:0] i_resync_req,
    input  dptr_t                        i_drel          [NUM_PATCHES][NUM_TYPES],
    input  eptr_t                        i_erel          [NUM_PATCHES][NUM_TYPES],
    // Ring writes
    output logic       [  NUM_TYPES-1:0] o_dring_wr_en,
    output logic       [    DADDR_W-1:0] o_dring_wr_addr,
    output logic                         o_ering_wr_en,
    output logic       [    EADDR_W-1:0] o_ering_wr_addr,
    output logic       [ RAM_DATA_W-1:0] o_ring_wr_data,
    output logic       [ RAM_DATA_W-1:0] o_ring_wr_mask,
    // Status
    output logic                         o_overflow,
    output logic                         o_dropped,
    output logic                         o_lost,
    output round_t                       o_lost_count,
    output logic                         o_busy
);

  // STREAM STATE PER PATCH
  typedef enum logic {
    IN_RUN  = 1'b0,
    IN_SEAL = 1'b1
  } intake_e;

  intake_e intake_r;
  logic [NUM_PATCHES-1:0] open_r;
  logic [T_W-1:0] win_count_r[NUM_PATCHES];  // rounds received in the open window
  round_t win_first_r[NUM_PATCHES];
  logic [NUM_PATCHES-1:0] win_bottom_r;  // open window is the first of its stream
  logic [NUM_TYPES-1:0] win_prepared_r[NUM_PATCHES];  // types with a zero reference, first window
  logic [NUM_PATCHES-1:0] win_overlap_r;  // its first d rounds sit in the last closed window
  logic [WIN_MAX-1:0] win_erasure_r[NUM_PATCHES];  // rounds with erasures of either type
  logic [NUM_TYPES-1:0] win_erasure_first_r[NUM_PATCHES];  // types erased in round 0
  logic [NUM_TYPES-1:0] round_erasure_r;  // types erased in the round in flight
  logic mid_round_r;
  patch_t mid_patch_r;
  seq_t seq_r[NUM_PATCHES];
  seq_t last_close_seq_r[NUM_PATCHES];
  stamp_t last_stamp_r;
  logic overflow_r;
  logic dropped_r;
  logic lost_r;
  round_t lost_count_r;

  // RING POINTERS
  dptr_t dwr_r[NUM_PATCHES][NUM_TYPES];
  dptr_t dwin_r[NUM_PATCHES][NUM_TYPES];  // start of the open window
  dptr_t dnext_r[NUM_PATCHES][NUM_TYPES];  // start of its round d
  dptr_t dclosed_r[NUM_PATCHES][NUM_TYPES];  // end of the last closed window
  eptr_t ewr_r[NUM_PATCHES];
  eptr_t ewin_r[NUM_PATCHES];
  eptr_t enext_r[NUM_PATCHES];
  eptr_t eclosed_r[NUM_PATCHES];

  // PENDING DISCARD PER PATCH
  logic [NUM_PATCHES-1:0] disc_valid_r;
  seq_t disc_seq_r[NUM_PATCHES];
  round_t disc_first_r[NUM_PATCHES];
  logic [T_W-1:0] disc_len_r[NUM_PATCHES];
  stamp_t disc_stamp_r[NUM_PATCHES];

  // COMMIT REQUESTS
  logic [NUM_PATCHES-1:0] resync_req;

  assign resync_req = i_resync_req;

  // EVENT DECODE
  patch_t evt_patch;
  patch_cfg_t evt_active;
  patch_cfg_t evt_pending;
  logic [T_W-1:0] evt_dist;
  logic [T_W-1:0] evt_two_d;
  logic evt_is_end;
  logic evt_is_erasure;
  logic evt_type;
  logic [T_W-1:0] count_new;
  logic [WIN_MAX-1:0] erasure_all;
  logic [NUM_TYPES-1:0] erasure_first;
  logic ring_full;

  assign evt_patch = i_evt.patch;
  assign evt_active = i_active_cfg[evt_patch];
  assign evt_pending = i_pending_cfg[evt_patch];
  assign evt_dist = T_W'(evt_active.distance);
  assign evt_two_d = T_W'(evt_active.distance) << 1;
  assign evt_is_end = (i_evt.kind == EVT_ROUND_END);
  assign evt_is_erasure = (i_evt.kind == EVT_ERASURE);
  assign evt_type = (i_evt.kind == EVT_DEFECT_Z) ? TYPE_Z : TYPE_X;
  assign count_new = win_count_r[evt_patch] + 1'b1;
  assign erasure_all = win_erasure_r[evt_patch] |
      (WIN_MAX'(|round_erasure_r) << win_count_r[evt_patch]);
  assign erasure_first = (win_count_r[evt_patch] == '0) ? round_erasure_r :
      win_erasure_first_r[evt_patch];

  always_comb begin
    if (evt_is_erasure) begin
      ring_full = ((ewr_r[evt_patch] - i_erel[evt_patch][TYPE_X]) == EPTR_W'(ERING_DEPTH)) ||
          ((ewr_r[evt_patch] - i_erel[evt_patch][TYPE_Z]) == EPTR_W'(ERING_DEPTH));
    end else begin
      ring_full = (dwr_r[evt_patch][evt_type] - i_drel[evt_patch][evt_type]) == DPTR_W'(DRING_DEPTH);
    end
  end

  // INTAKE DECISIONS
  logic [NUM_PATCHES-1:0] service_candidates;
  logic service;
  patch_t service_patch;
  logic evt_accept;
  logic evt_write;
  logic enter_seal;
  logic seal_done;
  logic resync;
  patch_t resync_patch;
  logic [T_W-1:0] resync_count;
  logic [NUM_PATCHES-1:0] resync_pulse;
  logic overflow;
  logic open_reference;
  logic drop_round;
  logic lost_rounds;
  logic advance;

  // Resync requests from a second failed window wait for the patch's round in flight.
  always_comb begin
    for (int p = 0; p < NUM_PATCHES; p++) begin
      service_candidates[p] = resync_req[p] && !(open_r[p] && disc_valid_r[p]) &&
          !(mid_round_r && (mid_patch_r == patch_t'(p)));
    end
    service_patch = '0;
    for (int p = NUM_PATCHES - 1; p >= 0; p--) begin
      if (service_candidates[p]) service_patch = patch_t'(p);
    end
    service = (intake_r == IN_RUN) && (|service_candidates);
  end

  always_comb begin
    evt_accept = 1'b0;
    evt_write = 1'b0;
    enter_seal = 1'b0;
    seal_done = 1'b0;
    resync = 1'b0;
    resync_patch = evt_patch;
    resync_count = win_count_r[evt_patch];
    overflow = 1'b0;
    open_reference = 1'b0;
    drop_round = 1'b0;
    lost_rounds = 1'b0;
    advance = 1'b0;
    if (intake_r == IN_SEAL) begin
      if (i_seal_ready) begin
        seal_done  = 1'b1;
        evt_accept = 1'b1;
      end
    end else if (service) begin
      resync = 1'b1;
      resync_patch = service_patch;
      resync_count = win_count_r[service_patch];
    end else if (i_evt_valid) begin
      if (!evt_is_end) begin
        if (!open_r[evt_patch] || i_evt.first) begin
          evt_accept = 1'b1;
        end else if (ring_full) begin
          if (!disc_valid_r[evt_patch]) begin
            resync = 1'b1;
            overflow = 1'b1;
            evt_accept = 1'b1;
          end
        end else begin
          evt_write  = 1'b1;
          evt_accept = 1'b1;
        end
      end else if (open_r[evt_patch] && (resync_req[evt_patch] || i_evt.first) &&
                   disc_valid_r[evt_patch]) begin
        evt_accept = 1'b0;
      end else if (!open_r[evt_patch] || i_evt.first) begin
        // A round that left the round buffer before its patch's disable took effect ends here.
        // Its gap, if it shows one, is counted only when the round opens a stream.
        resync = open_r[evt_patch] || resync_req[evt_patch];
        open_reference = evt_active.enable;
        drop_round = !evt_active.enable;
        lost_rounds = evt_active.enable && i_evt.gap;
        evt_accept = 1'b1;
      end else if (resync_req[evt_patch]) begin
        resync = 1'b1;
        resync_count = count_new;
        evt_accept = 1'b1;
      end else if (i_evt.final_round || evt_active.single_round || (count_new == evt_two_d)) begin
        enter_seal = i_list_has_room && !disc_valid_r[evt_patch];
        seal_done  = enter_seal && i_seal_ready;
        evt_accept = seal_done;
      end else begin
        advance = 1'b1;
        evt_accept = 1'b1;
      end
    end
    for (int p = 0; p < NUM_PATCHES; p++) begin
      resync_pulse[p] = resync && (resync_patch == patch_t'(p));
    end
  end

  // The seal is offered in the cycle the closing round's end arrives and waits in IN_SEAL only
  // when the weight unit is not ready.
  assign o_evt_ready  = evt_accept;
  assign o_seal_valid = (intake_r == IN_SEAL) || enter_seal;
  assign o_seal_patch = evt_patch;
  assign o_seal_seq   = seq_r[evt_patch];

  // CLOSE
  logic   close_single;
  logic   close_final;
  logic   close_deferred;
  logic   close_structural;
  logic   close_restart;
  logic   close_flush;
  logic   close_end_stream;
  logic   close_windowed;
  entry_t close_entry;

  assign close_single = evt_active.single_round;
  assign close_final = i_evt.final_round;
  // A structural change that finds two later rounds past the round buffer waits for a later close,
  // as in the weight unit, and this window closes at the configuration in force.
  assign close_deferred = i_cfg_structural[evt_patch] && i_passed_ahead[evt_patch];
  assign close_structural = i_cfg_structural[evt_patch] && !close_deferred;
  assign close_restart = (evt_pending.distance != evt_active.distance) ||
      (evt_pending.enable != evt_active.enable);
  assign close_flush = close_final || close_structural;
  assign close_end_stream = close_final || (close_structural && close_restart);
  assign close_windowed = !close_single && !close_flush;

  always_comb begin
    close_entry = '0;
    close_entry.job.patch = evt_patch;
    close_entry.job.seq = seq_r[evt_patch];
    close_entry.job.first_round = win_first_r[evt_patch];
    if (close_single) begin
      close_entry.job.length = T_W'(1);
      close_entry.job.commit_len = T_W'(1);
    end else if (close_final) begin
      close_entry.job.length = count_new;
      close_entry.job.commit_len = count_new;
    end else begin
      close_entry.job.length = evt_two_d;
      close_entry.job.commit_len = close_structural ? evt_two_d : evt_dist;
    end
    close_entry.job.top_open = !close_single && !close_final;
    close_entry.job.bottom_open = !close_single && win_bottom_r[evt_patch];
    close_entry.job.flush = close_flush;
    close_entry.job.discard = 1'b0;
    close_entry.job.distance = evt_active.distance;
    close_entry.job.single_round = evt_active.single_round;
    close_entry.job.predecoder_en = close_deferred ? evt_active.predecoder_en :
        evt_pending.predecoder_en;
    close_entry.job.radius = close_deferred ? evt_active.radius : evt_pending.radius;
    close_entry.job.erasure_rounds = erasure_all;
    close_entry.job.close_time = i_evt.stamp;
    close_entry.epoch = i_epoch[evt_patch];
    close_entry.end_stream = close_end_stream;
    close_entry.prepared = win_prepared_r[evt_patch];
    close_entry.erasure_first = erasure_first;
    for (int t = 0; t < NUM_TYPES; t++) begin
      close_entry.dstart[t] = dwin_r[evt_patch][t];
      close_entry.dcommit[t] = close_windowed ? dnext_r[evt_patch][t] : dwr_r[evt_patch][t];
      close_entry.dend[t] = dwr_r[evt_patch][t];
    end
    close_entry.estart = ewin_r[evt_patch];
    close_entry.ecommit = close_windowed ? enext_r[evt_patch] : ewr_r[evt_patch];
    close_entry.eend = ewr_r[evt_patch];
  end

  // Discards wait while a close holds the seal, which has a list slot reserved.
  logic   disc_insert;
  patch_t disc_patch;
  entry_t disc_entry;

  always_comb begin
    disc_patch = '0;
    for (int p = NUM_PATCHES - 1; p >= 0; p--) begin
      if (disc_valid_r[p]) disc_patch = patch_t'(p);
    end
    disc_insert = (|disc_valid_r) && i_list_has_room && (intake_r == IN_RUN) && !enter_seal;
    disc_entry = '0;
    disc_entry.job.patch = disc_patch;
    disc_entry.job.seq = disc_seq_r[disc_patch];
    disc_entry.job.first_round = disc_first_r[disc_patch];
    disc_entry.job.length = disc_len_r[disc_patch];
    disc_entry.job.commit_len = disc_len_r[disc_patch];
    disc_entry.job.discard = 1'b1;
    disc_entry.job.close_time = disc_stamp_r[disc_patch];
    disc_entry.epoch = i_epoch[disc_patch];
  end

  assign o_insert_valid = seal_done || disc_insert;
  assign o_insert_patch = seal_done ? evt_patch : disc_patch;
  assign o_insert_entry = seal_done ? close_entry : disc_entry;

  // STREAM STATE UPDATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      intake_r <= IN_RUN;
      open_r <= '0;
      win_bottom_r <= '0;
      win_overlap_r <= '0;
      round_erasure_r <= '0;
      mid_round_r <= 1'b0;
      mid_patch_r <= '0;
      disc_valid_r <= '0;
      last_stamp_r <= '0;
      overflow_r <= 1'b0;
      dropped_r <= 1'b0;
      lost_r <= 1'b0;
      for (int p = 0; p < NUM_PATCHES; p++) begin
        win_count_r[p] <= '0;
        win_first_r[p] <= '0;
        win_erasure_r[p] <= '0;
        win_prepared_r[p] <= '0;
        win_erasure_first_r[p] <= '0;
        seq_r[p] <= '0;
        last_close_seq_r[p] <= '0;
        ewr_r[p] <= '0;
        ewin_r[p] <= '0;
        enext_r[p] <= '0;
        eclosed_r[p] <= '0;
        for (int t = 0; t < NUM_TYPES; t++) begin
          dwr_r[p][t] <= '0;
          dwin_r[p][t] <= '0;
          dnext_r[p][t] <= '0;
          dclosed_r[p][t] <= '0;
        end
      end
    end else begin
      overflow_r <= overflow;
      dropped_r  <= drop_round;
      lost_r     <= lost_rounds;

      // Seal handshake
      if (seal_done) begin
        intake_r <= IN_RUN;
      end else if (enter_seal) begin
        intake_r <= IN_SEAL;
      end

      // Discard queued
      if (disc_insert) begin
        disc_valid_r[disc_patch] <= 1'b0;
      end

      // Round tracking
      if (evt_accept) begin
        mid_round_r <= !evt_is_end;
        mid_patch_r <= evt_patch;
        if (evt_is_end) begin
          round_erasure_r <= '0;
          last_stamp_r <= i_evt.stamp;
        end
      end

      // Ring writes
      if (evt_write) begin
        if (evt_is_erasure) begin
          ewr_r[evt_patch] <= ewr_r[evt_patch] + 1'b1;
          round_erasure_r  <= round_erasure_r | i_evt.types;
        end else begin
          dwr_r[evt_patch][evt_type] <= dwr_r[evt_patch][evt_type] + 1'b1;
        end
      end

      // Resynchronisation
      if (resync) begin
        if (open_r[resync_patch]) begin
          disc_valid_r[resync_patch] <= 1'b1;
          disc_seq_r[resync_patch]   <= seq_r[resync_patch];
          disc_stamp_r[resync_patch] <= (service ? last_stamp_r : i_evt.stamp);
          if (win_overlap_r[resync_patch]) begin
            disc_first_r[resync_patch] <= win_first_r[resync_patch] +
                ROUND_W'(i_active_cfg[resync_patch].distance);
            disc_len_r[resync_patch] <= resync_count - T_W'(i_active_cfg[resync_patch].distance);
          end else begin
            disc_first_r[resync_patch] <= win_first_r[resync_patch];
            disc_len_r[resync_patch]   <= resync_count;
          end
          seq_r[resync_patch] <= seq_r[resync_patch] + 1'b1;
        end
        open_r[resync_patch] <= 1'b0;
        win_count_r[resync_patch] <= '0;
        win_overlap_r[resync_patch] <= 1'b0;
        win_erasure_r[resync_patch] <= '0;
        ewr_r[resync_patch] <= eclosed_r[resync_patch];
        for (int t = 0; t < NUM_TYPES; t++) begin
          dwr_r[resync_patch][t] <= dclosed_r[resync_patch][t];
        end
      end

      // Reference round opens a stream
      if (open_reference) begin
        open_r[evt_patch] <= !i_evt.final_round;
        win_count_r[evt_patch] <= '0;
        win_first_r[evt_patch] <= i_evt.round + 1'b1;
        win_bottom_r[evt_patch] <= 1'b1;
        win_prepared_r[evt_patch] <= i_evt.prepared;
        win_overlap_r[evt_patch] <= 1'b0;
        win_erasure_r[evt_patch] <= '0;
        ewin_r[evt_patch] <= eclosed_r[evt_patch];
        for (int t = 0; t < NUM_TYPES; t++) begin
          dwin_r[evt_patch][t] <= dclosed_r[evt_patch][t];
        end
      end

      // Round inside an open window
      if (advance) begin
        win_count_r[evt_patch] <= count_new;
        win_erasure_r[evt_patch] <= erasure_all;
        win_erasure_first_r[evt_patch] <= erasure_first;
        if (count_new == evt_dist) begin
          enext_r[evt_patch] <= ewr_r[evt_patch];
          for (int t = 0; t < NUM_TYPES; t++) begin
            dnext_r[evt_patch][t] <= dwr_r[evt_patch][t];
          end
        end
      end

      // Window close
      if (seal_done) begin
        seq_r[evt_patch] <= seq_r[evt_patch] + 1'b1;
        last_close_seq_r[evt_patch] <= seq_r[evt_patch];
        eclosed_r[evt_patch] <= ewr_r[evt_patch];
        for (int t = 0; t < NUM_TYPES; t++) begin
          dclosed_r[evt_patch][t] <= dwr_r[evt_patch][t];
        end
        if (close_end_stream) begin
          open_r[evt_patch] <= 1'b0;
          win_count_r[evt_patch] <= '0;
          win_overlap_r[evt_patch] <= 1'b0;
          win_erasure_r[evt_patch] <= '0;
        end else if (close_windowed) begin
          win_count_r[evt_patch] <= evt_dist;
          win_first_r[evt_patch] <= win_first_r[evt_patch] + ROUND_W'(evt_active.distance);
          win_bottom_r[evt_patch] <= 1'b0;
          win_prepared_r[evt_patch] <= '0;
          win_overlap_r[evt_patch] <= 1'b1;
          win_erasure_r[evt_patch] <= erasure_all >> evt_dist;
          win_erasure_first_r[evt_patch] <= {NUM_TYPES{erasure_all[evt_dist]}};
          ewin_r[evt_patch] <= enext_r[evt_patch];
          enext_r[evt_patch] <= ewr_r[evt_patch];
          for (int t = 0; t < NUM_TYPES; t++) begin
            dwin_r[evt_patch][t]  <= dnext_r[evt_patch][t];
            dnext_r[evt_patch][t] <= dwr_r[evt_patch][t];
          end
        end else begin
          // Single-round window or mode-change flush: a new sequence starts at the next round
          win_count_r[evt_patch] <= '0;
          win_first_r[evt_patch] <= i_evt.round + 1'b1;
          win_bottom_r[evt_patch] <= 1'b0;
          win_prepared_r[evt_patch] <= '0;
          win_overlap_r[evt_patch] <= 1'b0;
          win_erasure_r[evt_patch] <= '0;
          ewin_r[evt_patch] <= ewr_r[evt_patch];
          for (int t = 0; t < NUM_TYPES; t++) begin
            dwin_r[evt_patch][t] <= dwr_r[evt_patch][t];
          end
        end
      end
    end
  end

  // RING WRITES
  dptr_t evt_dptr;
  eptr_t evt_eptr;

  assign evt_dptr = dwr_r[evt_patch][evt_type];
  assign evt_eptr = ewr_r[evt_patch];

  always_comb begin
    logic [ SLOT_W-1:0] slot;
    logic [ENTRY_W-1:0] entry;
    if (evt_is_erasure) begin
      slot = evt_eptr[SLOT_W-1:0];
      entry = erasure_entry_t'{
          types: i_evt.types,
          round: i_evt.round[EROUND_W-1:0],
          qubit: i_evt.index
      };
    end else begin
      slot  = evt_dptr[SLOT_W-1:0];
      entry = {i_evt.round[ENTRY_W-STAB_W-1:0], i_evt.index[STAB_W-1:0]};
    end
    o_ring_wr_data = RAM_DATA_W'(entry) << (slot * ENTRY_W);
    o_ring_wr_mask = RAM_DATA_W'({ENTRY_W{1'b1}}) << (slot * ENTRY_W);
  end

  assign o_dring_wr_addr = {evt_patch, evt_dptr[DPTR_W-2:SLOT_W]};
  assign o_ering_wr_addr = {evt_patch, evt_eptr[EPTR_W-2:SLOT_W]};
  assign o_ering_wr_en   = evt_write && evt_is_erasure;

  always_comb begin
    for (int t = 0; t < NUM_TYPES; t++) begin
      o_dring_wr_en[t] = evt_write && !evt_is_erasure && (evt_type == 1'(t));
    end
  end

  // Gap of the round that opened a stream
  always_ff @(posedge i_clk) begin
    if (lost_rounds) begin
      lost_count_r <= i_evt.gap_size;
    end
  end

  // OUTPUTS
  assign o_close_valid = seal_done;
  assign o_close_patch = evt_patch;
  assign o_last_seq = last_close_seq_r;
  assign o_resync = resync_pulse;
  assign o_dclosed = dclosed_r;
  assign o_eclosed = eclosed_r;
  assign o_overflow = overflow_r;
  assign o_dropped = dropped_r;
  assign o_lost = lost_r;
  assign o_lost_count = lost_count_r;
  assign o_stream_idle = ~open_r;

  always_comb begin
    for (int p = 0; p < NUM_PATCHES; p++) begin
      o_round_taken[p] = i_evt_valid && evt_accept && evt_is_end && (evt_patch == patch_t'(p));
    end
  end
  assign o_busy = (intake_r == IN_SEAL) || (|disc_valid_r) || overflow_r || dropped_r || lost_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_evt_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_evt_valid && !o_evt_ready |=> i_evt_valid && $stable(
      i_evt
  ));
  a_seal_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_seal_valid && !i_seal_ready |=> o_seal_valid && $stable(
      {o_seal_patch, o_seal_seq}
  ));
  a_list_room_at_seal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_seal_valid |-> i_list_has_room);
  // Lost rounds only with a round that opens a stream, never with a dropped one
  a_lost_opens :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lost_rounds |-> evt_accept && evt_is_end && i_evt.first && open_reference && !drop_round);

  // Prepared start
  a_prepared_one_type :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_reference |-> i_evt.prepared != '1);
  a_erasure_has_type :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      evt_write && evt_is_erasure |-> i_evt.types != '0);
  a_one_type_in_round0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      evt_write && evt_is_erasure && (i_evt.types != '1) |->
      win_bottom_r[evt_patch] && (win_count_r[evt_patch] == '0) &&
      (i_evt.types == win_prepared_r[evt_patch]));
  a_close_round0_types :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seal_done |-> (erasure_all[0] == (|erasure_first)) &&
      ((erasure_first == '0) || (erasure_first == '1) || (win_prepared_r[evt_patch] != '0)));

  for (genvar p = 0; p < NUM_PATCHES; p++) begin : g_assert_patch
    for (genvar t = 0; t < NUM_TYPES; t++) begin : g_type
      a_defect_ring_bound :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (dwr_r[p][t] - i_drel[p][t]) <= DPTR_W'(DRING_DEPTH));
      a_erasure_ring_bound :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (ewr_r[p] - i_erel[p][t]) <= EPTR_W'(ERING_DEPTH));
    end
    a_closed_stream_ring :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !open_r[p] |-> (dwr_r[p][TYPE_X] == dclosed_r[p][TYPE_X]) &&
                       (dwr_r[p][TYPE_Z] == dclosed_r[p][TYPE_Z]) && (ewr_r[p] == eclosed_r[p]));
    a_prepared_first_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (win_prepared_r[p] != '0) |-> win_bottom_r[p]);
    a_open_enabled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
        open_r[p]
    ) |-> $past(
        i_active_cfg[p].enable
    ));
  end
`endif

endmodule
