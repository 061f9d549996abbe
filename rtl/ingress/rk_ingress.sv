// Syndrome ingress: packet checks, round order per patch, round buffer and detection XOR.
module rk_ingress
  import rk_pkg::*;
#(
    parameter int NUM_SLOTS = 16  // round buffer packets, a power of two
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // Syndrome stream
    input  logic                         i_syn_tvalid,
    output logic                         o_syn_tready,
    input  logic       [ SYN_DATA_W-1:0] i_syn_tdata,
    input  logic                         i_syn_tlast,
    input  logic       [ SYN_USER_W-1:0] i_syn_tuser,
    // Configuration and time
    input  patch_cfg_t [NUM_PATCHES-1:0] i_active_cfg,
    input  stamp_t                       i_now,
    input  logic       [NUM_PATCHES-1:0] i_cfg_change,
    input  logic       [NUM_PATCHES-1:0] i_round_taken,
    output logic       [NUM_PATCHES-1:0] o_patch_idle,
    output logic       [NUM_PATCHES-1:0] o_basis_taken,
    output logic       [NUM_PATCHES-1:0] o_passed_ahead,
    // Detection beats
    output logic                         o_det_valid,
    input  logic                         i_det_ready,
    output det_beat_t                    o_det_beat,
    // Statistics
    output logic                         o_ev_dropped,
    output logic       [            6:0] o_ev_outside_bits,
    output logic                         o_busy
);

  import rk_lattice_pkg::stab_exists;
  import rk_lattice_pkg::qubit_exists;

  localparam int SLOT_W = $clog2(NUM_SLOTS);
  localparam int SLOT_COUNT_W = SLOT_W + 1;
  localparam int BUF_DEPTH = NUM_SLOTS * BEATS_PER_PACKET;
  localparam int BUF_ADDR_W = SLOT_W + BEAT_W;
  localparam int OUTCOME_BEATS = 4;
  localparam int OUT_DEPTH = 4;  // covers the three-cycle read pipeline at one beat per cycle
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int OUTSIDE_W = 7;
  localparam int DROP_OWED_W = SLOT_COUNT_W + 1;
  localparam int ARRIVAL_W = SLOT_COUNT_W + 1;
  localparam int NUM_DISTANCES = 1 << DIST_W;
  localparam int ERASURE_BEATS = BEATS_PER_PACKET - OUTCOME_BEATS;
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS_PER_PACKET - 1);

  typedef struct packed {
    patch_t patch;
    round_t round;
    logic   first;
    logic   final_round;
    logic   gap;
    round_t gap_size;
  } packet_header_t;

  typedef struct packed {
    packet_header_t header;
    stamp_t stamp;
  } slot_desc_t;

  typedef struct packed {
    logic [OUTSIDE_W-1:0] outside;
    det_beat_t beat;
  } out_entry_t;

  typedef logic [BEATS_PER_PACKET-1:0][SYN_DATA_W-1:0] packet_mask_t;

  // LATTICE MASKS
  function automatic packet_mask_t lattice_mask(input dist_t d);
    packet_mask_t mask;
    for (int beat = 0; beat < BEATS_PER_PACKET; beat++) begin
      for (int bit_pos = 0; bit_pos < SYN_DATA_W; bit_pos++) begin
        if (beat < 2) begin
          mask[beat][bit_pos] = stab_exists(TYPE_X, d, stab_t'(beat * SYN_DATA_W + bit_pos));
        end else if (beat < OUTCOME_BEATS) begin
          mask[beat][bit_pos] = stab_exists(TYPE_Z, d, stab_t'((beat - 2) * SYN_DATA_W + bit_pos));
        end else begin
          mask[beat][bit_pos] = qubit_exists(d, qubit_t'((beat - 4) * SYN_DATA_W + bit_pos));
        end
      end
    end
    return mask;
  endfunction

  function automatic packet_mask_t [NUM_DISTANCES-1:0] all_masks();
    packet_mask_t [NUM_DISTANCES-1:0] masks;
    for (int d = 0; d < NUM_DISTANCES; d++) begin
      masks[d] = lattice_mask(dist_t'(d));
    end
    return masks;
  endfunction

  localparam packet_mask_t [NUM_DISTANCES-1:0] MASKS = all_masks();

  function automatic logic [OUTSIDE_W-1:0] popcount(input logic [SYN_DATA_W-1:0] bits);
    logic [OUTSIDE_W-1:0] count;
    count = '0;
    for (int k = 0; k < SYN_DATA_W; k++) begin
      count = count + OUTSIDE_W'(bits[k]);
    end
    return count;
  endfunction

  // STATE
  logic [NUM_PATCHES-1:0] stream_open_r;
  round_t [NUM_PATCHES-1:0] expected_r;
  logic [NUM_PATCHES-1:0] skip_r;  // read side drops non-reference rounds after a disable
  logic [NUM_PATCHES-1:0][SLOT_COUNT_W-1:0] pending_r;  // rounds per patch in buffer or read side

  logic in_packet_r;
  logic [BEAT_W:0] beat_count_r;  // saturates at 8 for a long packet
  packet_header_t header_r;
  logic keep_r;

  slot_desc_t [NUM_SLOTS-1:0] desc_r;
  logic [SLOT_W-1:0] wr_slot_r;
  logic [SLOT_W-1:0] rd_slot_r;
  logic [SLOT_COUNT_W-1:0] slot_count_r;
  logic [NUM_SLOTS-1:0] slot_used_r;
  logic [NUM_SLOTS-1:0][ARRIVAL_W-1:0] arrival_r;  // commit order across patches
  logic [ARRIVAL_W-1:0] arrival_next_r;
  logic [NUM_PATCHES-1:0][NUM_SLOTS-1:0][SLOT_W-1:0] queue_r;  // slots of each patch in commit order
  logic [NUM_PATCHES-1:0][SLOT_W-1:0] queue_head_r;
  logic [NUM_PATCHES-1:0][SLOT_COUNT_W-1:0] queue_count_r;
  logic [NUM_PATCHES-1:0][SLOT_COUNT_W-1:0] passed_r;  // issued, end not yet taken by the window manager

  logic [BEAT_W-1:0] issue_beat_r;
  dist_t round_dist_r;
  logic round_reference_r;
  logic [NUM_TYPES-1:0] round_prepared_r;
  logic [OUT_COUNT_W-1:0] in_flight_r;

  logic s1_valid_r;
  logic [BEAT_W-1:0] s1_beat_r;
  dist_t s1_dist_r;
  slot_desc_t s1_desc_r;
  logic s1_reference_r;
  logic [NUM_TYPES-1:0] s1_prepared_r;

  logic s2_valid_r;
  logic [BEAT_W-1:0] s2_beat_r;
  slot_desc_t s2_desc_r;
  logic [SYN_DATA_W-1:0] s2_mask_r;
  logic [SYN_DATA_W-1:0] s2_raw_r;
  logic s2_reference_r;
  logic [NUM_TYPES-1:0] s2_prepared_r;

  logic [NUM_PATCHES-1:0][OUTCOME_BEATS-1:0][SYN_DATA_W-1:0] prev_r;

  // Erasure flags of a prepared reference, kept for the stream's round 0
  logic [NUM_PATCHES-1:0][ERASURE_BEATS-1:0][SYN_DATA_W-1:0] ref_flags_r;
  logic [NUM_PATCHES-1:0][NUM_TYPES-1:0] ref_types_r;
  logic [NUM_PATCHES-1:0] ref_keep_r;

  // Distance changes in force, which end the stream at the window manager
  dist_t [NUM_PATCHES-1:0] dist_seen_r;
  logic [NUM_PATCHES-1:0] restart_r;

  logic ev_dropped_r;
  logic [DROP_OWED_W-1:0] drop_owed_r;
  logic [OUTSIDE_W-1:0] outside_r;

  logic [NUM_PATCHES-1:0] enabled;

  always_comb begin
    for (int p = 0; p < NUM_PATCHES; p++) begin
      enabled[p] = i_active_cfg[p].enable;
    end
  end

  // WRITE SIDE
  patch_t syn_patch;
  round_t syn_round;
  logic syn_final;
  logic syn_fire;
  logic first_beat;
  logic [BEAT_W:0] beat_index;
  round_t round_diff;
  logic verdict_keep;
  logic verdict_first;
  logic verdict_gap;
  logic packet_keep;
  logic packet_end;
  logic commit;
  logic write_drop;

  assign syn_patch = i_syn_tuser[PATCH_W-1:0];
  assign syn_round = i_syn_tuser[PATCH_W+:ROUND_W];
  assign syn_final = i_syn_tuser[SYN_USER_W-1];

  assign o_syn_tready = in_packet_r || (slot_count_r != SLOT_COUNT_W'(NUM_SLOTS));
  assign syn_fire = i_syn_tvalid && o_syn_tready;
  assign first_beat = !in_packet_r;
  assign beat_index = in_packet_r ? beat_count_r : '0;

  // Round order
  always_comb begin
    round_diff = syn_round - expected_r[syn_patch];
    verdict_keep = 1'b1;
    verdict_first = 1'b0;
    verdict_gap = 1'b0;
    if (!enabled[syn_patch]) begin
      verdict_keep = 1'b0;
    end else if (!stream_open_r[syn_patch]) begin
      verdict_first = 1'b1;
    end else if (round_diff[ROUND_W-1]) begin
      verdict_keep = 1'b0;  // late or duplicate
    end else if (round_diff != '0) begin
      verdict_first = 1'b1;
      verdict_gap   = 1'b1;
    end
  end

  assign packet_keep = first_beat ? verdict_keep : keep_r;
  assign packet_end = syn_fire && i_syn_tlast;
  assign commit = packet_end && packet_keep && (beat_index == (BEAT_W + 1)'(LAST_BEAT));
  assign write_drop = packet_end && !commit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_packet_r  <= 1'b0;
      beat_count_r <= '0;
      keep_r       <= 1'b0;
    end else if (syn_fire) begin
      in_packet_r <= !i_syn_tlast;
      if (first_beat) begin
        keep_r <= verdict_keep;
      end
      if (beat_index != (BEAT_W + 1)'(BEATS_PER_PACKET)) begin
        beat_count_r <= beat_index + 1'b1;
      end
    end
  end

  // First-beat header
  always_ff @(posedge i_clk) begin
    if (syn_fire && first_beat) begin
      header_r.patch       <= syn_patch;
      header_r.round       <= syn_round;
      header_r.first       <= verdict_first;
      header_r.final_round <= syn_final;
      header_r.gap         <= verdict_gap;
      header_r.gap_size    <= verdict_gap ? round_diff : '0;
    end
  end

  // Stream state per patch
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stream_open_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PATCHES; p++) begin
        if (!enabled[p]) begin
          stream_open_r[p] <= 1'b0;
        end else if (commit && (header_r.patch == patch_t'(p))) begin
          stream_open_r[p] <= !header_r.final_round;
        end
      end
    end
  end

  // Expected rounds are only read while the stream is open
  always_ff @(posedge i_clk) begin
    if (commit) begin
      expected_r[header_r.patch] <= header_r.round + 1'b1;
    end
  end

  // Slot descriptors
  always_ff @(posedge i_clk) begin
    if (commit) begin
      desc_r[wr_slot_r].header <= header_r;
      desc_r[wr_slot_r].stamp  <= i_now;
      arrival_r[wr_slot_r]     <= arrival_next_r;
    end
  end

  // Slots are taken lowest free first, because a held round can leave after later ones.
  logic [SLOT_W-1:0] free_slot;
  logic [SLOT_W-1:0] write_slot;

  always_comb begin
    free_slot = '0;
    for (int k = NUM_SLOTS - 1; k >= 0; k--) begin
      if (!slot_used_r[k]) free_slot = SLOT_W'(k);
    end
  end

  assign write_slot = first_beat ? free_slot : wr_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_slot_r <= '0;
    end else if (syn_fire && first_beat) begin
      wr_slot_r <= free_slot;
    end
  end

  // ROUND BUFFER
  logic buf_wr_en;
  logic [BUF_ADDR_W-1:0] buf_wr_addr;
  logic buf_rd_en;
  logic [BUF_ADDR_W-1:0] buf_rd_addr;
  logic [SYN_DATA_W-1:0] buf_rd_data;

  assign buf_wr_en   = syn_fire && !beat_index[BEAT_W];
  assign buf_wr_addr = {write_slot, beat_index[BEAT_W-1:0]};

  rk_sram_1r1w #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(SYN_DATA_W)
  ) u_round_buffer (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (buf_rd_en),
      .i_rd_addr(buf_rd_addr),
      .o_rd_data(buf_rd_data),
      .i_wr_en  (buf_wr_en),
      .i_wr_addr(buf_wr_addr),
      .i_wr_data(i_syn_tdata),
      .i_wr_mask('1)
  );

  // READ SIDE ISSUE
  slot_desc_t head_desc;
  patch_t head_patch;
  logic head_first;
  logic head_valid;
  logic head_drop;
  logic issue;
  logic read_drop;
  logic release_slot;
  dist_t issue_dist;
  logic out_pop;
  out_entry_t out_entry;
  logic out_push_ready;
  logic [OUT_COUNT_W-1:0] out_count;

  // Round choice
  // A patch with a change of enable, distance, mode or start basis pending holds its next round
  // until the window manager has taken its previous one, so that the round is judged under the
  // configuration of that round's close. Rounds of other patches pass it, oldest first. A round
  // held for more commits than the age counter spans only loses its place.
  logic [NUM_PATCHES-1:0] queue_held;
  logic [NUM_PATCHES-1:0] queue_ready;
  logic [NUM_PATCHES-1:0][SLOT_W-1:0] queue_slot_r;  // head slot of each queue
  logic [NUM_PATCHES-1:0][ARRIVAL_W-1:0] queue_age_r;  // commits since the head slot's commit
  logic [NUM_PATCHES-1:0] pick_onehot;
  patch_t pick_patch;
  logic [SLOT_W-1:0] head_slot;

  always_comb begin
    for (int p = 0; p < NUM_PATCHES; p++) begin
      queue_held[p]  = i_cfg_change[p] && (passed_r[p] != '0);
      queue_ready[p] = (queue_count_r[p] != '0) && !queue_held[p];
    end

    // Oldest ready patch, the lowest on a tie. The ages do not depend on the hold, so every pair is
    // compared at once and only the ready bits pass through to the pick.
    for (int p = 0; p < NUM_PATCHES; p++) begin
      pick_onehot[p] = queue_ready[p];
      for (int q = 0; q < NUM_PATCHES; q++) begin
        if (q < p) pick_onehot[p] &= !(queue_ready[q] && (queue_age_r[q] >= queue_age_r[p]));
        if (q > p) pick_onehot[p] &= !(queue_ready[q] && (queue_age_r[q] > queue_age_r[p]));
      end
    end
    pick_patch = '0;
    for (int p = 0; p < NUM_PATCHES; p++) begin
      if (pick_onehot[p]) pick_patch |= patch_t'(p);
    end
  end

  assign head_slot = (issue_beat_r == '0) ? queue_slot_r[pick_patch] : rd_slot_r;
  assign head_desc = desc_r[head_slot];
  assign head_patch = head_desc.header.patch;
  assign head_first = head_desc.header.first;
  assign head_valid = (issue_beat_r != '0) || (|queue_ready);
  assign head_drop = (issue_beat_r == '0) &&
      (!enabled[head_patch] || (skip_r[head_patch] && !head_first));
  assign issue = head_valid && !head_drop && (in_flight_r != OUT_COUNT_W'(OUT_DEPTH));
  assign read_drop = head_valid && head_drop;
  assign release_slot = read_drop || (issue && (issue_beat_r == LAST_BEAT));
  assign issue_dist = (issue_beat_r == '0) ? i_active_cfg[head_patch].distance : round_dist_r;

  assign buf_rd_en = issue;
  assign buf_rd_addr = {head_slot, issue_beat_r};

  // Reference and start basis
  // A distance change comes into force at a close that ends the window manager's stream. When none
  // of the patch's rounds is past the buffer by then, the next one to leave is the new reference.
  // One that left earlier was judged under the old configuration and is that reference already.
  logic [NUM_PATCHES-1:0] dist_changed;
  logic [NUM_PATCHES-1:0] restart;
  logic head_reference;
  logic head_start;
  logic issue_first_beat;
  logic issue_reference;
  logic [NUM_TYPES-1:0] head_prepared;
  logic [NUM_TYPES-1:0] issue_prepared;

  always_comb begin
    for (int p = 0; p < NUM_PATCHES; p++) begin
      dist_changed[p] = (i_active_cfg[p].distance != dist_seen_r[p]);
      restart[p] = restart_r[p] || (dist_changed[p] && (passed_r[p] == '0));
    end
  end

  // Starts after a gap keep the measured reference and leave the basis armed
  assign issue_first_beat = issue && (issue_beat_r == '0);
  assign head_reference = head_first || restart[head_patch];
  assign head_start = head_reference && !head_desc.header.gap;

  always_comb begin
    head_prepared = '0;
    if (head_start) begin
      head_prepared[TYPE_X] = (i_active_cfg[head_patch].basis == BASIS_X);
      head_prepared[TYPE_Z] = (i_active_cfg[head_patch].basis == BASIS_Z);
    end
  end

  // Basis taken
  // Every queue head is judged in parallel with the pick, because the picked descriptor comes too
  // late for a port. A queue holds only its own patch's slots, so its head stands for head_patch.
  logic [NUM_PATCHES-1:0] queue_first;
  logic [NUM_PATCHES-1:0] queue_takes_basis;
  logic first_beat_room;

  always_comb begin
    for (int p = 0; p < NUM_PATCHES; p++) begin
      queue_first[p] = desc_r[queue_slot_r[p]].header.first;
      queue_takes_basis[p] = enabled[p] && !(skip_r[p] && !queue_first[p]) &&
          (queue_first[p] || restart[p]) && !desc_r[queue_slot_r[p]].header.gap &&
          ((i_active_cfg[p].basis == BASIS_X) || (i_active_cfg[p].basis == BASIS_Z));
    end
  end

  assign first_beat_room = (issue_beat_r == '0) && (|queue_ready) &&
      (in_flight_r != OUT_COUNT_W'(OUT_DEPTH));

  always_comb begin
    for (int p = 0; p < NUM_PATCHES; p++) begin
      o_basis_taken[p] = first_beat_room && (pick_patch == patch_t'(p)) && queue_takes_basis[p];
    end
  end

  assign issue_reference = (issue_beat_r == '0) ? head_reference : round_reference_r;
  assign issue_prepared  = (issue_beat_r == '0) ? head_prepared : round_prepared_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dist_seen_r <= '0;
      restart_r   <= '0;
    end else begin
      for (int p = 0; p < NUM_PATCHES; p++) begin
        dist_seen_r[p] <= i_active_cfg[p].distance;
        restart_r[p]   <= restart[p] && !(issue_first_beat && (head_patch == patch_t'(p)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_slot_r      <= '0;
      slot_count_r   <= '0;
      slot_used_r    <= '0;
      arrival_next_r <= '0;
      issue_beat_r   <= '0;
      in_flight_r    <= '0;
      for (int p = 0; p < NUM_PATCHES; p++) begin
        queue_head_r[p]  <= '0;
        queue_count_r[p] <= '0;
        passed_r[p]      <= '0;
      end
    end else begin
      if (commit) begin
        slot_used_r[wr_slot_r] <= 1'b1;
        arrival_next_r <= arrival_next_r + 1'b1;
      end
      if (release_slot) begin
        slot_used_r[head_slot]   <= 1'b0;
        queue_head_r[head_patch] <= queue_head_r[head_patch] + 1'b1;
      end
      for (int p = 0; p < NUM_PATCHES; p++) begin
        queue_count_r[p] <= queue_count_r[p]
            + SLOT_COUNT_W'(commit && (header_r.patch == patch_t'(p)))
            - SLOT_COUNT_W'(release_slot && (head_patch == patch_t'(p)));
        passed_r[p] <= passed_r[p]
            + SLOT_COUNT_W'(issue && (issue_beat_r == '0) && (head_patch == patch_t'(p)))
            - SLOT_COUNT_W'(i_round_taken[p]);
      end
      slot_count_r <= slot_count_r + SLOT_COUNT_W'(commit) - SLOT_COUNT_W'(release_slot);
      if (issue) begin
        issue_beat_r <= issue_beat_r + 1'b1;
      end
      if (issue && (issue_beat_r == '0)) begin
        rd_slot_r <= head_slot;
      end
      in_flight_r <= in_flight_r + OUT_COUNT_W'(issue) - OUT_COUNT_W'(out_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (commit) begin
      queue_r[header_r.patch][queue_head_r[header_r.patch]+SLOT_W'(queue_count_r[header_r.patch])]
          <= wr_slot_r;
    end
  end

  // Queue heads
  // The head slot and age of every queue are registered from their next values, so that the round
  // pick starts from flops. Both the staying and the advanced head are looked up ahead of the
  // release, which comes late in the cycle.
  logic [NUM_PATCHES-1:0][SLOT_W-1:0] queue_slot_nxt;
  logic [NUM_PATCHES-1:0][ARRIVAL_W-1:0] queue_age_nxt;
  logic [ARRIVAL_W-1:0] arrival_next_nxt;

  assign arrival_next_nxt = arrival_next_r + ARRIVAL_W'(commit);

  always_comb begin
    for (int p = 0; p < NUM_PATCHES; p++) begin
      logic appended;
      logic [SLOT_W-1:0] tail;
      logic [1:0][SLOT_W-1:0] head;
      logic [1:0][SLOT_W-1:0] slot;
      logic [1:0][ARRIVAL_W-1:0] arrival;
      logic advance;

      appended = commit && (header_r.patch == patch_t'(p));
      tail = queue_head_r[p] + SLOT_W'(queue_count_r[p]);
      head[0] = queue_head_r[p];
      head[1] = queue_head_r[p] + 1'b1;
      for (int k = 0; k < 2; k++) begin
        slot[k] = (appended && (tail == head[k])) ? wr_slot_r : queue_r[p][head[k]];
        arrival[k] = (commit && (slot[k] == wr_slot_r)) ? arrival_next_r : arrival_r[slot[k]];
      end
      advance = release_slot && (head_patch == patch_t'(p));
      queue_slot_nxt[p] = slot[advance];
      queue_age_nxt[p] = arrival_next_nxt - arrival[advance];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_slot_r <= '0;
      queue_age_r  <= '0;
    end else begin
      queue_slot_r <= queue_slot_nxt;
      queue_age_r  <= queue_age_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_first_beat) begin
      round_dist_r      <= issue_dist;
      round_reference_r <= issue_reference;
      round_prepared_r  <= issue_prepared;
    end
  end

  // Reference rounds reopen the read side after a disable
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skip_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PATCHES; p++) begin
        if (!enabled[p]) begin
          skip_r[p] <= 1'b1;
        end else if (issue && (issue_beat_r == '0) && head_first &&
                     (head_patch == patch_t'(p))) begin
          skip_r[p] <= 1'b0;
        end
      end
    end
  end

  // READ PIPELINE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= issue;
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      s1_beat_r      <= issue_beat_r;
      s1_dist_r      <= issue_dist;
      s1_desc_r      <= head_desc;
      s1_reference_r <= issue_reference;
      s1_prepared_r  <= issue_prepared;
    end
    if (s1_valid_r) begin
      s2_beat_r      <= s1_beat_r;
      s2_desc_r      <= s1_desc_r;
      s2_mask_r      <= MASKS[s1_dist_r][s1_beat_r];
      s2_raw_r       <= buf_rd_data;
      s2_reference_r <= s1_reference_r;
      s2_prepared_r  <= s1_prepared_r;
    end
  end

  // Detection XOR and lattice mask
  patch_t s2_patch;
  logic s2_outcome;
  logic s2_prepared_type;
  logic s2_round_zero;
  logic s2_last;
  logic [SYN_DATA_W-1:0] s2_prev;
  logic [SYN_DATA_W-1:0] s2_events;
  out_entry_t s2_entry;

  assign s2_patch = s2_desc_r.header.patch;
  assign s2_outcome = !s2_beat_r[BEAT_W-1];
  assign s2_prepared_type = s2_prepared_r[s2_beat_r[BEAT_W-2]];  // beats 0-1 X, 2-3 Z
  assign s2_round_zero = !s2_outcome && !s2_reference_r && ref_keep_r[s2_patch];
  assign s2_last = s2_valid_r && (s2_beat_r == LAST_BEAT);
  assign s2_prev = prev_r[s2_patch][s2_beat_r[BEAT_W-2:0]];
  assign s2_events = s2_outcome ? (s2_raw_r ^ s2_prev) : s2_raw_r;

  always_comb begin
    s2_entry.outside          = popcount(s2_raw_r & ~s2_mask_r);
    s2_entry.beat.patch       = s2_patch;
    s2_entry.beat.round       = s2_desc_r.header.round;
    s2_entry.beat.first       = s2_desc_r.header.first;
    s2_entry.beat.final_round = s2_desc_r.header.final_round;
    s2_entry.beat.gap         = s2_desc_r.header.gap;
    s2_entry.beat.gap_size    = s2_desc_r.header.gap_size;
    s2_entry.beat.stamp       = s2_desc_r.stamp;
    s2_entry.beat.beat        = s2_beat_r;
    s2_entry.beat.data        = s2_desc_r.header.first ? '0 : (s2_events & s2_mask_r);
    if (s2_reference_r) begin
      s2_entry.beat.prepared = s2_prepared_r;
      s2_entry.beat.ref_data = '0;
    end else if (s2_round_zero) begin
      // Round 0 is at another distance than its reference after a distance change that came too
      // late to hold it, so the flags are masked with both lattices.
      s2_entry.beat.prepared = ref_types_r[s2_patch];
      s2_entry.beat.ref_data = ref_flags_r[s2_patch][s2_beat_r[BEAT_W-2:0]] & s2_mask_r;
    end else begin
      s2_entry.beat.prepared = '0;
      s2_entry.beat.ref_data = '0;
    end
  end

  // Previous outcomes are stored inside the lattice in force, so a change to a larger distance
  // finds zero on the new plaquettes. A prepared type's reference is zero.
  always_ff @(posedge i_clk) begin
    if (s2_valid_r && s2_outcome) begin
      prev_r[s2_patch][s2_beat_r[BEAT_W-2:0]] <= s2_prepared_type ? '0 : (s2_raw_r & s2_mask_r);
    end
  end

  // Prepared reference erasures
  always_ff @(posedge i_clk) begin
    if (s2_valid_r && !s2_outcome && (|s2_prepared_r)) begin
      ref_flags_r[s2_patch][s2_beat_r[BEAT_W-2:0]] <= s2_raw_r & s2_mask_r;
      ref_types_r[s2_patch] <= s2_prepared_r;
    end
  end

  // Kept to the end of the patch's next round, which is round 0 unless it is a reference itself. A
  // final flag or a disable always puts a reference next, so neither needs a term of its own.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_keep_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PATCHES; p++) begin
        if (s2_last && (s2_patch == patch_t'(p))) begin
          ref_keep_r[p] <= s2_reference_r && (|s2_prepared_r);
        end
      end
    end
  end

  // OUTPUT QUEUE
  rk_fifo #(
      .WIDTH($bits(out_entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(s2_valid_r),
      .o_push_ready(out_push_ready),
      .i_push_data (s2_entry),
      .o_pop_valid (o_det_valid),
      .i_pop_ready (i_det_ready),
      .o_pop_data  (out_entry),
      .o_count     (out_count)
  );

  assign o_det_beat = out_entry.beat;
  assign out_pop = o_det_valid && i_det_ready;

  // PATCH ACCOUNTING
  logic round_done;

  assign round_done = out_pop && (out_entry.beat.beat == LAST_BEAT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PATCHES; p++) begin
        pending_r[p] <= pending_r[p]
            + SLOT_COUNT_W'(commit && (header_r.patch == patch_t'(p)))
            - SLOT_COUNT_W'(read_drop && (head_patch == patch_t'(p)))
            - SLOT_COUNT_W'(round_done && (out_entry.beat.patch == patch_t'(p)));
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PATCHES; p++) begin
      o_patch_idle[p] = !stream_open_r[p] && (pending_r[p] == '0) && (passed_r[p] == '0) &&
          !(in_packet_r && (header_r.patch == patch_t'(p))) &&
          !(syn_fire && first_beat && (syn_patch == patch_t'(p)));
    end
  end

  // A close takes its round's end while passed_r still counts that round, so a count above two
  // means that two or more later rounds left the buffer under the configuration before the close.
  always_comb begin
    for (int p = 0; p < NUM_PATCHES; p++) begin
      o_passed_ahead[p] = (passed_r[p] > SLOT_COUNT_W'(2));
    end
  end

  // STATISTICS
  logic [DROP_OWED_W-1:0] drops_due;

  // A write-side and a read-side drop can meet in one cycle, so drops are queued and paced out.
  assign drops_due = drop_owed_r + DROP_OWED_W'(write_drop) + DROP_OWED_W'(read_drop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_owed_r  <= '0;
      ev_dropped_r <= 1'b0;
      outside_r    <= '0;
    end else begin
      ev_dropped_r <= (drops_due != '0);
      drop_owed_r  <= (drops_due != '0) ? drops_due - 1'b1 : '0;
      outside_r    <= out_pop ? out_entry.outside : '0;
    end
  end

  assign o_ev_dropped = ev_dropped_r;
  assign o_ev_outside_bits = outside_r;

  // Rounds past the buffer keep the unit clocked, so that their take by the window manager is seen.
  logic passed_any;

  always_comb begin
    passed_any = 1'b0;
    for (int p = 0; p < NUM_PATCHES; p++) begin
      passed_any |= (passed_r[p] != '0);
    end
  end

  assign o_busy = in_packet_r || (slot_count_r != '0) || s1_valid_r || s2_valid_r ||
      (out_count != '0) || ev_dropped_r || (drop_owed_r != '0) ||
      (outside_r != '0) || |(stream_open_r & ~enabled) || passed_any;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [SLOT_COUNT_W+1:0] pending_total;
  logic [BEAT_W-1:0] out_next_beat_r;

  int queue_total;

  always_comb begin
    pending_total = '0;
    queue_total   = 0;
    for (int p = 0; p < NUM_PATCHES; p++) begin
      pending_total = pending_total + (SLOT_COUNT_W + 2)'(pending_r[p]);
      queue_total   = queue_total + 32'(queue_count_r[p]);
    end
  end

  for (genvar p = 0; p < NUM_PATCHES; p++) begin : g_assert_patch
    a_passed_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        passed_r[p] <= SLOT_COUNT_W'(NUM_SLOTS));
    a_taken_was_passed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_round_taken[p] |-> (passed_r[p] != '0));
    // A close that brings a distance change into force leaves at most one round past the buffer
    a_distance_change_one_passed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        dist_changed[p] |-> (passed_r[p] <= SLOT_COUNT_W'(1)));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_next_beat_r <= '0;
    end else if (out_pop) begin
      out_next_beat_r <= out_entry.beat.beat + 1'b1;
    end
  end

  // verilog_format: off
  a_syn_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_syn_tvalid && !o_syn_tready |=>
      i_syn_tvalid && $stable({i_syn_tdata, i_syn_tlast, i_syn_tuser}));
  a_det_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_det_valid && !i_det_ready |=> o_det_valid && $stable(o_det_beat));
  // verilog_format: on
  a_syn_tuser_constant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      syn_fire && in_packet_r |-> (syn_patch == header_r.patch) &&
      (syn_round == header_r.round) && (syn_final == header_r.final_round));
  a_det_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_det_valid));
  a_slot_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_count_r <= SLOT_COUNT_W'(NUM_SLOTS));
  a_slots_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ($countones(
      slot_used_r
  ) == 32'(slot_count_r)) && (queue_total == 32'(slot_count_r)));
  a_commit_to_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit |-> !slot_used_r[wr_slot_r]);
  a_release_used_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) release_slot |-> slot_used_r[head_slot]);
  // A round of a patch with a change pending leaves only after the previous round was taken
  a_hold_until_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && (issue_beat_r == '0) && i_cfg_change[head_patch] |-> passed_r[head_patch] == '0);
  a_hold_passes_others :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (issue_beat_r == '0) && (|queue_ready) |-> head_valid && !queue_held[head_patch]);
  for (genvar p = 0; p < NUM_PATCHES; p++) begin : g_assert_queue
    a_queue_own_patch :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (queue_count_r[p] != '0) |-> desc_r[queue_slot_r[p]].header.patch == patch_t'(p));
    a_queue_head_registered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (queue_count_r[p] != '0) |-> (queue_slot_r[p] == queue_r[p][queue_head_r[p]]) &&
        (queue_age_r[p] == arrival_next_r - arrival_r[queue_slot_r[p]]));
  end
  a_basis_taken_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_basis_taken == (NUM_PATCHES'(issue_first_beat && (|head_prepared)) << head_patch));
  a_pick_one_patch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      pick_onehot
  ) && ((|pick_onehot) == (|queue_ready)));
  a_no_commit_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      commit |-> (slot_count_r != SLOT_COUNT_W'(NUM_SLOTS)) || release_slot);
  a_in_flight_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_flight_r <= OUT_COUNT_W'(OUT_DEPTH));
  a_out_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r |-> out_push_ready);
  a_in_flight_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_flight_r == OUT_COUNT_W'(s1_valid_r) + OUT_COUNT_W'(s2_valid_r) + out_count);
  a_pending_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (pending_total >= (SLOT_COUNT_W + 2)'(slot_count_r)) &&
      (pending_total <= (SLOT_COUNT_W + 2)'(slot_count_r) + 2));
  a_out_beats_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_pop |-> out_entry.beat.beat == out_next_beat_r);
  a_idle_on_first_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      syn_fire && first_beat |-> !o_patch_idle[syn_patch]);
  a_reference_is_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_det_valid && o_det_beat.first |-> o_det_beat.data == '0);
  a_drop_owed_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drop_owed_r <= DROP_OWED_W'(NUM_SLOTS + 1));

  // Round order and packet accounting
  localparam int TALLY_W = 32;

  typedef logic [TALLY_W-1:0] tally_t;

  logic out_start;
  patch_t out_patch;
  logic [NUM_PATCHES-1:0] out_seen_r;
  logic [NUM_PATCHES-1:0] out_final_r;
  logic [NUM_PATCHES-1:0] read_dropped_r;  // since the patch's last round left
  round_t out_round_r[NUM_PATCHES];
  logic [1:0] released_r;  // rounds fully issued whose last beat has not left
  tally_t ended_r;
  tally_t left_r;
  tally_t pulses_r;
  tally_t held;

  assign out_start = o_det_valid && i_det_ready && (o_det_beat.beat == '0);
  assign out_patch = o_det_beat.patch;
  assign held = tally_t'(slot_count_r) + tally_t'(released_r) + tally_t'(drop_owed_r) +
      tally_t'(ev_dropped_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_seen_r <= '0;
      out_final_r <= '0;
      read_dropped_r <= '0;
      released_r <= '0;
      ended_r <= '0;
      left_r <= '0;
      pulses_r <= '0;
    end else begin
      if (read_drop) begin
        read_dropped_r[head_patch] <= 1'b1;
      end
      if (out_start) begin
        out_seen_r[out_patch] <= 1'b1;
        out_final_r[out_patch] <= o_det_beat.final_round;
        read_dropped_r[out_patch] <= 1'b0;
        out_round_r[out_patch] <= o_det_beat.round;
      end
      released_r <= released_r + 2'(issue && (issue_beat_r == LAST_BEAT)) - 2'(round_done);
      ended_r <= ended_r + tally_t'(packet_end);
      left_r <= left_r + tally_t'(round_done);
      pulses_r <= pulses_r + tally_t'(o_ev_dropped);
    end
  end

  a_round_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_start && !o_det_beat.first |-> out_seen_r[out_patch] && !out_final_r[out_patch] &&
      (o_det_beat.round == out_round_r[out_patch] + 1'b1));
  a_gap_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_start && o_det_beat.gap && !read_dropped_r[out_patch] |->
      o_det_beat.first && out_seen_r[out_patch] && !out_final_r[out_patch] &&
      (o_det_beat.round == out_round_r[out_patch] + 1'b1 + o_det_beat.gap_size));
  a_packets_balance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ended_r == left_r + pulses_r + held);
  a_drops_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_busy |-> ended_r == left_r + pulses_r);

  // Start basis and prepared reference
  a_basis_taken_one_patch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_basis_taken));
  a_basis_taken_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (|o_basis_taken) |-> issue_first_beat && head_start && !head_desc.header.gap);
  a_basis_taken_when_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_first_beat && head_start && (i_active_cfg[head_patch].basis inside {BASIS_X, BASIS_Z})
      |-> o_basis_taken[head_patch]);
  a_gap_takes_no_basis :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_first_beat && head_desc.header.gap |-> (o_basis_taken == '0) && (issue_prepared == '0));
  a_prepared_round_constant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue && (issue_beat_r != '0) |->
      (issue_prepared == round_prepared_r) && (issue_reference == round_reference_r));
  a_reference_marked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && s2_desc_r.header.first |-> s2_reference_r);
  a_ref_data_round_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && (s2_entry.beat.ref_data != '0) |-> s2_round_zero);
  a_ref_data_in_lattice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r |-> (s2_entry.beat.ref_data & ~s2_mask_r) == '0);
  // verilog_format: off
  a_prepared_one_type :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r |-> $onehot0(s2_prepared_r) && (!(|s2_prepared_r) || s2_reference_r));
  a_ref_kept_with_type :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && s2_round_zero |-> $onehot(ref_types_r[s2_patch]));
  a_restart_cleared_at_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_first_beat |=> !restart_r[$past(head_patch)]);
  a_ref_dropped_by_reference :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_last && s2_reference_r && !(|s2_prepared_r) |=> !ref_keep_r[$past(s2_patch)]);
  a_ref_dropped_after_round_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_last && !s2_reference_r |=> !ref_keep_r[$past(s2_patch)]);
  a_prepared_reference_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && s2_outcome && s2_prepared_type |=>
      prev_r[$past(s2_patch)][$past(s2_beat_r[BEAT_W-2:0])] == '0);
  a_prev_in_lattice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && s2_outcome |=>
      (prev_r[$past(s2_patch)][$past(s2_beat_r[BEAT_W-2:0])] & ~$past(s2_mask_r)) == '0);
  // verilog_format: on
`endif

endmodule
