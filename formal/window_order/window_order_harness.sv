// Window manager at d = 3 fed by a legal event source and two lanes, with the commit order checks.
module window_order_harness
  import rk_pkg::*;
#(
    parameter int USED_PATCHES = 2
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    // Event source choices
    input logic                      i_evt_go,
    input logic                      i_evt_patch,
    input evt_kind_e                 i_evt_kind,
    input logic      [  QUBIT_W-1:0] i_evt_index,
    input logic                      i_evt_final,
    input logic                      i_evt_gap,
    input logic      [          1:0] i_gap_skip,
    input logic                      i_gap_wide,
    input round_t                    i_start_round,
    input round_t                    i_stream_jump,
    // Configuration choices
    input logic      [          1:0] i_mode_flip,
    input logic      [          1:0] i_dist_flip,
    input logic                      i_seal_ready,
    // Lane choices, index TYPE_X and TYPE_Z
    input logic      [NUM_TYPES-1:0] i_job_ready,
    input logic      [NUM_TYPES-1:0] i_load_ready,
    input logic      [NUM_TYPES-1:0] i_cut_go,
    input logic      [NUM_TYPES-1:0] i_cut_toggle,
    input logic      [NUM_TYPES-1:0] i_cut_stab,
    input logic      [NUM_TYPES-1:0] i_cut_fail
);

  localparam int HOLD_DEPTH = 2;  // windows a lane holds, one loading and one peeling
  localparam int SEQ_SLOTS = 32;  // sealed windows tracked per lane and patch
  localparam int SLOT_W = $clog2(SEQ_SLOTS);
  localparam stab_t STAB_LOW = stab_t'(1);  // X plaquettes (0, 2) and (3, 1) at d = 3
  localparam stab_t STAB_HIGH = stab_t'(24);
  localparam dist_t DIST_SMALL = dist_t'(3);
  localparam dist_t DIST_LARGE = dist_t'(5);
  localparam patch_cfg_t CFG_START = '{
      basis: BASIS_NONE,
      enable: 1'b1,
      single_round: 1'b0,
      predecoder_en: 1'b0,
      distance: DIST_SMALL,
      radius: '0
  };

  // RESET
  // The first cycle must be in reset because nothing else is initialised.
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

`ifdef FORMAL
  // Reset only at the start, rounds from 0 and a fixed distance keep the depth within reach. A new
  // stream's reference is the next round or 2^15 past it, a jump that reads as a step back.
  always_comb begin
    assume (i_rst_n == started_r);
    assume (i_start_round == '0);
    assume (i_stream_jump[ROUND_W-2:0] == '0);
    assume (i_dist_flip == '0);
  end
`endif

  // DESIGN
  logic                                    evt_valid_r;
  logic                                    evt_ready;
  evt_t                                    evt_r;
  patch_cfg_t [NUM_PATCHES-1:0]            active_cfg;
  patch_cfg_t [NUM_PATCHES-1:0]            pending_cfg;
  logic       [NUM_PATCHES-1:0]            cfg_structural;
  logic                                    seal_valid;
  patch_t                                  seal_patch;
  seq_t                                    seal_seq;
  logic       [NUM_PATCHES-1:0]            stream_idle;
  logic       [  NUM_TYPES-1:0]            job_valid;
  logic       [  NUM_TYPES-1:0]            job_ready;
  job_t       [  NUM_TYPES-1:0]            job;
  logic       [  NUM_TYPES-1:0]            load_valid;
  load_t      [  NUM_TYPES-1:0]            load;
  logic       [  NUM_TYPES-1:0]            cut_valid_r;
  logic       [  NUM_TYPES-1:0]            cut_ready;
  cut_t       [  NUM_TYPES-1:0]            cut_r;
  logic                                    stamp_valid;
  window_id_t                              stamp_id;
  stamp_t                                  stamp_time;
  logic                                    ring_overflow;
  logic                                    busy;

  rk_window_manager u_window (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_evt_valid       (evt_valid_r),
      .o_evt_ready       (evt_ready),
      .i_evt             (evt_r),
      .i_active_cfg      (active_cfg),
      .i_pending_cfg     (pending_cfg),
      .i_cfg_structural  (cfg_structural),
      .i_passed_ahead    ('0),
      .o_seal_valid      (seal_valid),
      .i_seal_ready      (i_seal_ready),
      .o_seal_patch      (seal_patch),
      .o_seal_seq        (seal_seq),
      .o_stream_idle     (stream_idle),
      .o_round_taken     (),
      .o_job_valid       (job_valid),
      .i_job_ready       (job_ready),
      .o_job             (job),
      .o_load_valid      (load_valid),
      .i_load_ready      (i_load_ready),
      .o_load            (load),
      .i_cut_valid       (cut_valid_r),
      .o_cut_ready       (cut_ready),
      .i_cut             (cut_r),
      .o_stamp_valid     (stamp_valid),
      .o_stamp_id        (stamp_id),
      .o_stamp_time      (stamp_time),
      .o_ev_ring_overflow(ring_overflow),
      .o_busy            (busy)
  );

  // EVENT SOURCE
  // Each round is sent as the compressor sends it: its events, then one round end. A reference or
  // gap round carries the first flag on its round end and has no events. A reference after a final
  // round starts anywhere, and a gap skips 1 to 4 rounds or 2^15 - 1.
  logic [USED_PATCHES-1:0] source_open_r;
  round_t [USED_PATCHES-1:0] source_next_r;
  logic mid_round_r;
  logic mid_patch_r;
  logic mid_final_r;
  logic evt_take;
  logic evt_load;
  logic [USED_PATCHES-1:0] source_open_now;
  round_t [USED_PATCHES-1:0] source_next_now;
  logic mid_round_now;
  logic mid_patch_now;
  logic mid_final_now;
  logic next_patch;
  evt_t next_evt;

  assign evt_take = evt_valid_r && evt_ready;
  assign evt_load = i_evt_go && (!evt_valid_r || evt_take);

  // Source state once this cycle's handshake has been counted
  always_comb begin
    source_open_now = source_open_r;
    mid_round_now   = mid_round_r;
    mid_patch_now   = mid_patch_r;
    mid_final_now   = mid_final_r;
    for (int p = 0; p < USED_PATCHES; p++) begin
      source_next_now[p] = source_next_r[p];
    end
    if (evt_take) begin
      if (evt_r.kind == EVT_ROUND_END) begin
        mid_round_now = 1'b0;
        source_open_now[evt_r.patch[0]] = !evt_r.final_round;
        source_next_now[evt_r.patch[0]] = evt_r.round + 1'b1;
      end else begin
        mid_round_now = 1'b1;
        mid_patch_now = evt_r.patch[0];
        mid_final_now = evt_r.final_round;
      end
    end
  end

  always_comb begin
    next_patch = mid_round_now ? mid_patch_now : ((USED_PATCHES > 1) && i_evt_patch);
    next_evt = '0;
    next_evt.patch = patch_t'(next_patch);
    next_evt.round = source_next_now[next_patch];
    next_evt.index = i_evt_index;
    next_evt.types = '1;
    next_evt.final_round = mid_round_now ? mid_final_now : i_evt_final;
    if (!source_open_now[next_patch]) begin
      next_evt.kind  = EVT_ROUND_END;
      next_evt.first = 1'b1;
      next_evt.round = source_next_now[next_patch] + i_stream_jump;
    end else if (!mid_round_now && i_evt_gap) begin
      next_evt.kind = EVT_ROUND_END;
      next_evt.first = 1'b1;
      next_evt.gap = 1'b1;
      next_evt.gap_size = i_gap_wide ? round_t'(16'h7fff) : round_t'(i_gap_skip) + 1'b1;
      next_evt.round = source_next_now[next_patch] + next_evt.gap_size;
    end else begin
      next_evt.kind = i_evt_kind;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_valid_r <= 1'b0;
      evt_r <= '0;
      source_open_r <= '0;
      mid_round_r <= 1'b0;
      mid_patch_r <= 1'b0;
      mid_final_r <= 1'b0;
      for (int p = 0; p < USED_PATCHES; p++) begin
        source_next_r[p] <= i_start_round;
      end
    end else begin
      source_open_r <= source_open_now;
      mid_round_r   <= mid_round_now;
      mid_patch_r   <= mid_patch_now;
      mid_final_r   <= mid_final_now;
      for (int p = 0; p < USED_PATCHES; p++) begin
        source_next_r[p] <= source_next_now[p];
      end
      if (evt_load) begin
        evt_valid_r <= 1'b1;
        evt_r <= next_evt;
      end else if (evt_take) begin
        evt_valid_r <= 1'b0;
      end
    end
  end

  // CONFIGURATION
  // Mode and distance changes are pending until the patch's next seal, or taken at once while the
  // patch has no open stream, as the weight and configuration block does.
  patch_cfg_t [USED_PATCHES-1:0] active_r;
  patch_cfg_t [USED_PATCHES-1:0] pending_r;
  logic seal_take;

  assign seal_take = seal_valid && i_seal_ready;

  always_comb begin
    for (int p = 0; p < NUM_PATCHES; p++) begin
      active_cfg[p]  = CFG_START;
      pending_cfg[p] = CFG_START;
    end
    for (int p = 0; p < USED_PATCHES; p++) begin
      active_cfg[p]  = active_r[p];
      pending_cfg[p] = pending_r[p];
    end
    for (int p = 0; p < NUM_PATCHES; p++) begin
      cfg_structural[p] = (pending_cfg[p].single_round != active_cfg[p].single_round) ||
          (pending_cfg[p].distance != active_cfg[p].distance);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < USED_PATCHES; p++) begin
      if (!i_rst_n) begin
        active_r[p]  <= CFG_START;
        pending_r[p] <= CFG_START;
      end else begin
        if ((seal_take && (seal_patch == patch_t'(p))) ||
            (stream_idle[p] && (pending_r[p] != active_r[p]))) begin
          active_r[p] <= pending_r[p];
        end
        if (i_mode_flip[p]) begin
          pending_r[p].single_round <= !pending_r[p].single_round;
        end
        if (i_dist_flip[p]) begin
          pending_r[p].distance <= (pending_r[p].distance == DIST_SMALL) ? DIST_LARGE : DIST_SMALL;
        end
      end
    end
  end

  // LANES
  // A lane takes a job once the previous load has ended and it holds at most one other window. It
  // answers its oldest fully loaded window with toggles and one CUT_DONE.
  typedef struct packed {
    patch_t patch;
    seq_t   seq;
    logic   discard;
    logic   top_open;
  } held_t;

  held_t [NUM_TYPES-1:0][HOLD_DEPTH-1:0] held_r;
  logic [NUM_TYPES-1:0][1:0] held_count_r;
  logic [NUM_TYPES-1:0] loading_r;
  logic [NUM_TYPES-1:0] job_take;
  logic [NUM_TYPES-1:0] load_end;
  logic [NUM_TYPES-1:0] cut_take;
  logic [NUM_TYPES-1:0] done_take;

  for (genvar t = 0; t < NUM_TYPES; t++) begin : g_lane
    logic [1:0] count_now;
    logic loading_now;
    held_t head_now;
    logic answer_now;
    held_t job_entry;

    assign job_ready[t] = i_job_ready[t] && (held_count_r[t] < 2'(HOLD_DEPTH)) && !loading_r[t];
    assign job_take[t] = job_valid[t] && job_ready[t];
    assign load_end[t] = load_valid[t] && i_load_ready[t] && (load[t].kind == LOAD_END);
    assign cut_take[t] = cut_valid_r[t] && cut_ready[t];
    assign done_take[t] = cut_take[t] && (cut_r[t].kind == CUT_DONE);

    assign job_entry = '{
            patch: job[t].patch,
            seq: job[t].seq,
            discard: job[t].discard,
            top_open: job[t].top_open
        };

    // Lane state once this cycle's handshakes have been counted
    always_comb begin
      count_now = held_count_r[t] - 2'(done_take[t]) + 2'(job_take[t]);
      loading_now = (loading_r[t] && !load_end[t]) || job_take[t];
      head_now = done_take[t] ? held_r[t][1] : held_r[t][0];
      answer_now = (count_now != '0) && !((count_now == 2'd1) && loading_now);
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        held_count_r[t] <= '0;
        loading_r[t] <= 1'b0;
        cut_valid_r[t] <= 1'b0;
        cut_r[t] <= '0;
      end else begin
        held_count_r[t] <= count_now;
        loading_r[t] <= loading_now;
        if (done_take[t]) begin
          held_r[t][0] <= held_r[t][1];
        end
        if (job_take[t]) begin
          held_r[t][held_count_r[t]-2'(done_take[t])] <= job_entry;
        end
        if ((!cut_valid_r[t] || cut_take[t]) && i_cut_go[t] && answer_now) begin
          cut_valid_r[t] <= 1'b1;
          cut_r[t] <= '0;
          if (i_cut_toggle[t] && !head_now.discard && head_now.top_open) begin
            cut_r[t].kind <= CUT_TOGGLE;
            cut_r[t].stab <= i_cut_stab[t] ? STAB_LOW : STAB_HIGH;
          end else begin
            cut_r[t].kind <= CUT_DONE;
            if (head_now.discard) begin
              cut_r[t].status <= STATUS_DISCARDED;
            end else if (i_cut_fail[t]) begin
              cut_r[t].status <= STATUS_FAILED;
            end else begin
              cut_r[t].status <= STATUS_OK;
            end
          end
        end else if (cut_take[t]) begin
          cut_valid_r[t] <= 1'b0;
        end
      end
    end
  end

  // ORDER TRACKING
  seq_t [NUM_TYPES-1:0][USED_PATCHES-1:0] next_seq_r;  // next number each lane must be offered
  seq_t [NUM_TYPES-1:0][USED_PATCHES-1:0] done_seq_r;  // next sequence number each lane must finish
  round_t [NUM_TYPES-1:0][USED_PATCHES-1:0] last_first_r;
  logic [NUM_TYPES-1:0][USED_PATCHES-1:0] have_first_r;  // a job of the open stream was taken
  logic [NUM_TYPES-1:0][USED_PATCHES-1:0][SEQ_SLOTS-1:0] sealed_r;  // sealed, not yet offered
  logic [NUM_TYPES-1:0][USED_PATCHES-1:0] failed_seen_r;
  logic [USED_PATCHES-1:0][SEQ_SLOTS-1:0] ends_r;  // the window ended its stream
  logic seal_take_r;
  patch_t seal_patch_r;
  seq_t seal_seq_r;

  function automatic logic [SLOT_W-1:0] seq_slot(input seq_t seq);
    return seq[SLOT_W-1:0];
  endfunction

  // A close ends the stream when the patch is idle in the cycle after its seal, because nothing
  // else changes the stream state of the patch in the cycle of a seal.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seal_take_r <= 1'b0;
    end else begin
      seal_take_r <= seal_take;
    end
    seal_patch_r <= seal_patch;
    seal_seq_r   <= seal_seq;
    for (int p = 0; p < USED_PATCHES; p++) begin
      if (seal_take_r && (seal_patch_r == patch_t'(p))) begin
        ends_r[p][seq_slot(seal_seq_r)] <= stream_idle[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < NUM_TYPES; t++) begin
      for (int p = 0; p < USED_PATCHES; p++) begin
        if (!i_rst_n) begin
          next_seq_r[t][p] <= '0;
          done_seq_r[t][p] <= '0;
          last_first_r[t][p] <= '0;
          have_first_r[t][p] <= 1'b0;
          sealed_r[t][p] <= '0;
          failed_seen_r[t][p] <= 1'b0;
        end else begin
          if (job_take[t] && (job[t].patch == patch_t'(p))) begin
            next_seq_r[t][p] <= job[t].seq + 1'b1;
            last_first_r[t][p] <= job[t].first_round;
            have_first_r[t][p] <= !job[t].discard && !ends_r[p][seq_slot(job[t].seq)];
            sealed_r[t][p][seq_slot(job[t].seq)] <= 1'b0;
          end
          if (seal_take && (seal_patch == patch_t'(p))) begin
            sealed_r[t][p][seq_slot(seal_seq)] <= 1'b1;
          end
          if (done_take[t] && (held_r[t][0].patch == patch_t'(p))) begin
            done_seq_r[t][p] <= held_r[t][0].seq + 1'b1;
            if (cut_r[t].status == STATUS_FAILED) begin
              failed_seen_r[t][p] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // CHECKS
  logic [NUM_TYPES-1:0][USED_PATCHES-1:0] take_p;
  logic [NUM_TYPES-1:0][USED_PATCHES-1:0] seq_ok;
  logic [NUM_TYPES-1:0][USED_PATCHES-1:0] first_ok;
  logic [NUM_TYPES-1:0][USED_PATCHES-1:0] step_back;
  logic [NUM_TYPES-1:0][USED_PATCHES-1:0] kind_ok;
  logic [NUM_TYPES-1:0][USED_PATCHES-1:0] seal_ok;
  logic [NUM_TYPES-1:0][USED_PATCHES-1:0] held_p;
  logic [NUM_TYPES-1:0][USED_PATCHES-1:0] offer_ok;
  logic [NUM_TYPES-1:0][USED_PATCHES-1:0] done_p;
  logic [NUM_TYPES-1:0][USED_PATCHES-1:0] done_ok;
  logic [NUM_TYPES-1:0][USED_PATCHES-1:0] quiet_p;
  logic [NUM_TYPES-1:0][USED_PATCHES-1:0] drained_ok;
  logic [NUM_TYPES-1:0] cut_ok;
  logic [NUM_TYPES-1:0] load_ok;
  logic [NUM_TYPES-1:0] patch_ok;
  logic seal_patch_ok;

  always_comb begin
    seal_patch_ok = !seal_take || (32'(seal_patch) < USED_PATCHES);
    for (int t = 0; t < NUM_TYPES; t++) begin
      patch_ok[t] = !job_valid[t] || (32'(job[t].patch) < USED_PATCHES);
      cut_ok[t]   = !cut_ready[t] || (held_count_r[t] != '0);
      load_ok[t]  = !load_valid[t] || loading_r[t];
      for (int p = 0; p < USED_PATCHES; p++) begin
        round_t first_step;
        take_p[t][p] = job_take[t] && (job[t].patch == patch_t'(p));
        first_step = job[t].first_round - last_first_r[t][p];
        seq_ok[t][p] = !take_p[t][p] || (job[t].seq == next_seq_r[t][p]);
        first_ok[t][p] = !take_p[t][p] || !have_first_r[t][p] ||
            ((first_step != '0) && !first_step[ROUND_W-1]);
        step_back[t][p] = first_step[ROUND_W-1];
        kind_ok[t][p] = !take_p[t][p] || (job[t].discard == !sealed_r[t][p][seq_slot(job[t].seq)]);
        seal_ok[t][p] = !(seal_take && (seal_patch == patch_t'(p))) ||
            !sealed_r[t][p][seq_slot(seal_seq)];
        held_p[t][p] = ((held_count_r[t] != '0) && (held_r[t][0].patch == patch_t'(p))) ||
            ((held_count_r[t] == 2'd2) && (held_r[t][1].patch == patch_t'(p)));
        offer_ok[t][p] = !(job_valid[t] && (job[t].patch == patch_t'(p))) || !held_p[t][p];
        done_p[t][p] = done_take[t] && (held_r[t][0].patch == patch_t'(p));
        done_ok[t][p] = !done_p[t][p] || (held_r[t][0].seq == done_seq_r[t][p]);
        // o_seal_seq shows the next number of the patch that o_seal_patch names, seal or not.
        quiet_p[t][p] = !busy && (held_count_r[t] == '0) && (seal_patch == patch_t'(p));
        drained_ok[t][p] = !quiet_p[t][p] ||
            ((sealed_r[t][p] == '0) && (next_seq_r[t][p] == seal_seq));
      end
    end
  end

`ifdef FORMAL
  a_seal_patch :
  assert property (@(posedge i_clk) !i_rst_n || seal_patch_ok);

  for (genvar t = 0; t < NUM_TYPES; t++) begin : g_check_lane
    a_job_patch :
    assert property (@(posedge i_clk) !i_rst_n || patch_ok[t]);
    a_cut_held :
    assert property (@(posedge i_clk) !i_rst_n || cut_ok[t]);
    a_load_taken :
    assert property (@(posedge i_clk) !i_rst_n || load_ok[t]);

    for (genvar p = 0; p < USED_PATCHES; p++) begin : g_patch
      a_seq_in_order :
      assert property (@(posedge i_clk) !i_rst_n || seq_ok[t][p]);
      a_first_round_rises :
      assert property (@(posedge i_clk) !i_rst_n || first_ok[t][p]);
      a_sealed_or_discard :
      assert property (@(posedge i_clk) !i_rst_n || kind_ok[t][p]);
      a_seal_once :
      assert property (@(posedge i_clk) !i_rst_n || seal_ok[t][p]);
      a_offer_after_done :
      assert property (@(posedge i_clk) !i_rst_n || offer_ok[t][p]);
      a_done_in_order :
      assert property (@(posedge i_clk) !i_rst_n || done_ok[t][p]);
      a_nothing_left :
      assert property (@(posedge i_clk) !i_rst_n || drained_ok[t][p]);

      // Covers on the X lane only, the Z lane sees the same jobs
      if (t == TYPE_X) begin : g_cover
        c_next_window :
        cover property (@(posedge i_clk) i_rst_n && take_p[t][p] && !job[t].discard &&
                        (job[t].seq == seq_t'(1)) && (done_seq_r[t][p] == seq_t'(1)));
        c_discard :
        cover property (@(posedge i_clk) i_rst_n && take_p[t][p] && job[t].discard);
        c_window_after_failure :
        cover property (@(posedge i_clk) i_rst_n && take_p[t][p] && !job[t].discard &&
                        failed_seen_r[t][p]);
        c_drained :
        cover property (@(posedge i_clk) i_rst_n && quiet_p[t][p] &&
                        (next_seq_r[t][p] == seq_t'(1)));
        c_new_stream_back :
        cover property (@(posedge i_clk) i_rst_n && take_p[t][p] && !have_first_r[t][p] &&
                        (next_seq_r[t][p] != '0) && step_back[t][p]);
      end
    end
  end
`else
  a_seal_patch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seal_take |-> 32'(seal_patch) < USED_PATCHES);

  for (genvar t = 0; t < NUM_TYPES; t++) begin : g_check_lane
    a_job_patch :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        job_valid[t] |-> 32'(job[t].patch) < USED_PATCHES);
    a_cut_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        cut_ready[t] |-> held_count_r[t] != '0);
    a_load_taken :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) load_valid[t] |-> loading_r[t]);

    for (genvar p = 0; p < USED_PATCHES; p++) begin : g_patch
      a_seq_in_order :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          take_p[t][p] |-> job[t].seq == next_seq_r[t][p]);
      a_first_round_rises :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          take_p[t][p] && have_first_r[t][p] |-> first_ok[t][p]);
      a_sealed_or_discard :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          take_p[t][p] |-> job[t].discard == !sealed_r[t][p][seq_slot(
          job[t].seq
      )]);
      a_seal_once :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          seal_take && seal_patch == patch_t'(p) |-> !sealed_r[t][p][seq_slot(
          seal_seq
      )]);
      a_offer_after_done :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          job_valid[t] && job[t].patch == patch_t'(p) |-> !held_p[t][p]);
      a_done_in_order :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          done_p[t][p] |-> held_r[t][0].seq == done_seq_r[t][p]);
      a_nothing_left :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          quiet_p[t][p] |-> sealed_r[t][p] == '0 && next_seq_r[t][p] == seal_seq);
    end
  end
`endif

endmodule
