// Pauli frame per data qubit, update packets on the egress stream and logical readout.
module rk_pauli_frame
  import rk_pkg::*;
  import rk_regs_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    // Commits from the lanes, index TYPE_X and TYPE_Z
    input  logic          [  NUM_TYPES-1:0] i_commit_valid,
    output logic          [  NUM_TYPES-1:0] o_commit_ready,
    input  commit_t       [  NUM_TYPES-1:0] i_commit,
    // Frame update stream
    output logic                            o_frm_tvalid,
    input  logic                            i_frm_tready,
    output logic          [ FRM_DATA_W-1:0] o_frm_tdata,
    output logic                            o_frm_tlast,
    // Host requests
    input  logic                            i_clear_valid,
    output logic                            o_clear_ready,
    input  logic          [NUM_PATCHES-1:0] i_clear_patches,
    input  logic                            i_lreq_valid,
    output logic                            o_lreq_ready,
    input  logical_req_t                    i_lreq,
    output logic                            o_lresp_valid,
    output logical_resp_t                   o_lresp,
    input  frame_addr_t                     i_frame_rd_addr,
    output logic          [ FRM_DATA_W-1:0] o_frame_rd_data,
    // Time and deadline
    input  stamp_t                          i_now,
    input  logic          [     TIME_W-1:0] i_deadline,
    // Statistics
    output logic                            o_ev_failed_window,
    output logic                            o_ev_committed_window,
    output logic                            o_ev_late_window,
    output logic                            o_ev_latency_valid,
    output logic          [     TIME_W-1:0] o_ev_latency,
    output logic                            o_busy
);

  localparam int NUM_QUBITS = 1 << QUBIT_W;
  localparam int NUM_HELD = 1 << T_W;  // committed rounds held per patch and lane
  localparam int SHIFT_W = T_W;

  function automatic logic [NUM_QUBITS-1:0] lattice_mask();
    logic [NUM_QUBITS-1:0] mask;
    for (int q = 0; q < NUM_QUBITS; q++) begin
      mask[q] = ((q >> RC_W) < DIST_MAX) && ((q % (1 << RC_W)) < DIST_MAX);
    end
    return mask;
  endfunction

  localparam logic [NUM_QUBITS-1:0] LATTICE = lattice_mask();

  // LANES
  logic [NUM_TYPES-1:0] lane_sent;
  logic [NUM_TYPES-1:0] lane_summary_valid;
  commit_t [NUM_TYPES-1:0] lane_header;
  round_t [NUM_TYPES-1:0] lane_last_round;
  logic [NUM_TYPES-1:0][NUM_QUBITS-1:0] lane_toggles;
  logic [NUM_TYPES-1:0][NUM_HELD-1:0] lane_support;
  logic [NUM_TYPES-1:0] word_valid;
  logic [NUM_TYPES-1:0] word_ready;
  logic [NUM_TYPES-1:0][FRM_DATA_W-1:0] word_data;
  logic [NUM_TYPES-1:0] word_last;
  logic [NUM_TYPES-1:0] word_failed;
  stamp_t [NUM_TYPES-1:0] word_close_time;
  logic [NUM_TYPES-1:0] lane_busy;

  for (genvar lane = 0; lane < NUM_TYPES; lane++) begin : g_lane
    rk_frame_lane #(
        .TYPE(stype_e'(lane))
    ) u_lane (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_commit_valid   (i_commit_valid[lane]),
        .o_commit_ready   (o_commit_ready[lane]),
        .i_commit         (i_commit[lane]),
        .i_sent           (lane_sent[lane]),
        .o_summary_valid  (lane_summary_valid[lane]),
        .o_header         (lane_header[lane]),
        .o_last_round     (lane_last_round[lane]),
        .o_toggles        (lane_toggles[lane]),
        .o_support        (lane_support[lane]),
        .o_word_valid     (word_valid[lane]),
        .i_word_ready     (word_ready[lane]),
        .o_word_data      (word_data[lane]),
        .o_word_last      (word_last[lane]),
        .o_word_failed    (word_failed[lane]),
        .o_word_close_time(word_close_time[lane]),
        .o_busy           (lane_busy[lane])
    );
  end

  // FRAME AND LOGICAL HISTORY
  // Both are indexed by lane type. The X lane owns the Z frame and the X basis history, the Z lane
  // the X frame and the Z basis history, so the two lanes never write the same entry.
  logic [NUM_PATCHES-1:0][NUM_TYPES-1:0][NUM_QUBITS-1:0] frame_r;
  round_t [NUM_PATCHES-1:0][NUM_TYPES-1:0] through_r;  // committed-through round
  logic [NUM_PATCHES-1:0][NUM_TYPES-1:0] started_r;
  logic [NUM_PATCHES-1:0][NUM_TYPES-1:0][NUM_HELD-1:0] held_r;  // bit k: round through_r - k
  logic [NUM_PATCHES-1:0][NUM_TYPES-1:0] base_r;  // parity of every older round
  logic [NUM_PATCHES-1:0] invalid_r;
  logic clear;

  // The readies carry no reset term. The top masks them with the unit enable, and a handshake in a
  // reset cycle is cleared by the reset on both sides.
  assign o_clear_ready = 1'b1;
  assign clear = i_clear_valid && o_clear_ready;

  // History merge at END
  round_t [NUM_TYPES-1:0] advance;
  logic [NUM_TYPES-1:0] fold_all;
  logic [NUM_TYPES-1:0][NUM_HELD-1:0] held_nxt;
  logic [NUM_TYPES-1:0] base_nxt;
  logic [NUM_TYPES-1:0] window_failed;

  always_comb begin
    for (int lane = 0; lane < NUM_TYPES; lane++) begin
      automatic patch_t patch = lane_header[lane].patch;
      automatic logic [NUM_HELD-1:0] old_held = held_r[patch][lane];
      automatic logic [NUM_HELD-1:0] spilled;

      advance[lane] = lane_last_round[lane] - through_r[patch][lane];
      fold_all[lane] = !started_r[patch][lane] || (advance[lane][ROUND_W-1:SHIFT_W] != '0);
      spilled = old_held & ~({NUM_HELD{1'b1}} >> advance[lane][SHIFT_W-1:0]);
      if (fold_all[lane]) begin
        held_nxt[lane] = lane_support[lane];
        base_nxt[lane] = base_r[patch][lane] ^ (^old_held);
      end else begin
        held_nxt[lane] = (old_held << advance[lane][SHIFT_W-1:0]) ^ lane_support[lane];
        base_nxt[lane] = base_r[patch][lane] ^ (^spilled);
      end
      window_failed[lane] = (lane_header[lane].status == STATUS_FAILED) ||
          (lane_header[lane].status == STATUS_DISCARDED);
    end
  end

  // A window is applied in the cycle after the TLAST handshake of its packet, and a clear in that
  // cycle acts after it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_r <= '0;
      through_r <= '0;
      started_r <= '0;
      held_r <= '0;
      base_r <= '0;
      invalid_r <= '0;
    end else begin
      for (int lane = 0; lane < NUM_TYPES; lane++) begin
        if (lane_sent[lane]) begin
          automatic patch_t patch = lane_header[lane].patch;
          frame_r[patch][lane] <= frame_r[patch][lane] ^ (lane_toggles[lane] & LATTICE);
          if (lane_header[lane].commit_len != '0) begin
            through_r[patch][lane] <= lane_last_round[lane];
            started_r[patch][lane] <= 1'b1;
            held_r[patch][lane] <= held_nxt[lane];
            base_r[patch][lane] <= base_nxt[lane];
          end
          if (window_failed[lane]) begin
            invalid_r[patch] <= 1'b1;
          end
        end
      end

      for (int patch = 0; patch < NUM_PATCHES; patch++) begin
        if (clear && i_clear_patches[patch]) begin
          frame_r[patch] <= '0;
          held_r[patch] <= '0;
          base_r[patch] <= '0;
          invalid_r[patch] <= 1'b0;
        end
      end
    end
  end

  // FRAME READ
  // Frame 0 holds the X frame bits, which the Z lane commits. The word is registered here to keep
  // the select out of the host's read mux, and the host wakes this unit for the cycle in which a
  // FRAME_DATA read takes it, so the register never holds a word of a gated cycle.
  logic [NUM_QUBITS-1:0] read_frame;
  logic [FRM_DATA_W-1:0] read_data_r;

  assign read_frame = frame_r[i_frame_rd_addr.patch][!i_frame_rd_addr.frame];

  always_ff @(posedge i_clk) begin
    read_data_r <= read_frame[i_frame_rd_addr.word*FRM_DATA_W+:FRM_DATA_W];
  end

  assign o_frame_rd_data = read_data_r;

  // LOGICAL READOUT
  // A waiting request is checked only after it arrives and after each history change, so the
  // unit can sleep while the lane of the basis has not yet committed the round.
  logical_req_t lreq_r;
  logic outstanding_r;
  logic check_r;
  logic resp_valid_r;
  logical_resp_t resp_r;
  logic history_change;
  logic req_lane;
  round_t req_age;
  logic req_committed;
  logic req_expired;
  logic [NUM_HELD-1:0] req_mask;
  logic req_parity;
  logical_resp_t resp_nxt;

  assign o_lreq_ready = !outstanding_r;
  assign history_change = (|lane_sent) || clear;

  // Basis 0 (Z) reads the Z lane's history, basis 1 (X) the X lane's.
  assign req_lane = !lreq_r.basis;

  always_comb begin
    req_age = through_r[lreq_r.patch][req_lane] - lreq_r.round;
    req_committed = started_r[lreq_r.patch][req_lane] && !req_age[ROUND_W-1];
    req_expired = (req_age[ROUND_W-1:SHIFT_W] != '0);
    req_mask = req_expired ? '0 : ({NUM_HELD{1'b1}} << req_age[SHIFT_W-1:0]);
    req_parity = base_r[lreq_r.patch][req_lane] ^ (^(held_r[lreq_r.patch][req_lane] & req_mask));
    resp_nxt.result = lreq_r.raw ^ req_parity;
    resp_nxt.invalid = invalid_r[lreq_r.patch];
    resp_nxt.expired = req_expired;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= 1'b0;
      check_r <= 1'b0;
      resp_valid_r <= 1'b0;
      resp_r <= '0;
      lreq_r <= '0;
    end else begin
      resp_valid_r <= 1'b0;
      check_r <= outstanding_r && history_change;

      if (i_lreq_valid && o_lreq_ready) begin
        lreq_r <= i_lreq;
        outstanding_r <= 1'b1;
        check_r <= 1'b1;
      end else if (outstanding_r && check_r && req_committed) begin
        outstanding_r <= 1'b0;
        check_r <= 1'b0;
        resp_valid_r <= 1'b1;
        resp_r <= resp_nxt;
      end
    end
  end

  assign o_lresp_valid = resp_valid_r;
  assign o_lresp = resp_r;

  // EGRESS
  logic out_valid_r;
  logic [FRM_DATA_W-1:0] out_data_r;
  logic out_last_r;
  logic out_failed_r;
  stamp_t out_close_time_r;
  logic locked_r;  // inside a packet
  logic owner_r;  // lane of the current or last packet
  logic out_load;
  logic grant_valid;
  logic grant;

  assign out_load = !out_valid_r || i_frm_tready;

  // Round robin between the lanes, held for the whole packet
  always_comb begin
    if (locked_r) begin
      grant = owner_r;
    end else if (&word_valid) begin
      grant = !owner_r;
    end else begin
      grant = word_valid[TYPE_Z];
    end
    grant_valid = word_valid[grant];
    word_ready = '0;
    word_ready[grant] = out_load;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_last_r <= 1'b0;
      locked_r <= 1'b0;
      owner_r <= 1'b0;
    end else if (out_load) begin
      out_valid_r <= grant_valid;
      if (grant_valid) begin
        out_last_r <= word_last[grant];
        locked_r <= !word_last[grant];
        owner_r <= grant;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_load && grant_valid) begin
      out_data_r <= word_data[grant];
      out_failed_r <= word_failed[grant];
      out_close_time_r <= word_close_time[grant];
    end
  end

  assign o_frm_tvalid = out_valid_r;
  assign o_frm_tdata  = out_data_r;
  assign o_frm_tlast  = out_last_r;

  // STATISTICS
  logic packet_sent;
  stamp_t latency;
  logic latency_over;  // 65,536 cycles or more
  logic [TIME_W-1:0] latency_held;
  logic late;
  logic ev_committed_r;
  logic ev_failed_r;
  logic ev_late_r;
  logic ev_latency_valid_r;
  logic [TIME_W-1:0] ev_latency_r;

  frame_header_t out_header;
  logic packet_discarded;

  assign packet_sent = out_valid_r && i_frm_tready && out_last_r;

  // The handshake is registered before it reaches the frame and history enables.
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < NUM_TYPES; lane++) begin
      if (!i_rst_n) begin
        lane_sent[lane] <= 1'b0;
      end else begin
        lane_sent[lane] <= packet_sent && (owner_r == 1'(lane));
      end
    end
  end
  // A latency past the 16-bit registers is held at 65,535 for the histogram and is late against
  // any deadline.
  assign latency = i_now - out_close_time_r;
  assign latency_over = |latency[STAMP_W-1:TIME_W];
  assign latency_held = latency_over ? '1 : latency[TIME_W-1:0];
  assign late = latency_over || (latency[TIME_W-1:0] > i_deadline);

  // A discard is sent as a lone header, so its TLAST word carries the status.
  assign out_header = frame_header_t'(out_data_r);
  assign packet_discarded = out_header.marker && (out_header.status == STATUS_DISCARDED);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_committed_r <= 1'b0;
      ev_failed_r <= 1'b0;
      ev_late_r <= 1'b0;
      ev_latency_valid_r <= 1'b0;
      ev_latency_r <= '0;
    end else begin
      ev_committed_r <= packet_sent && !out_failed_r;
      ev_failed_r <= packet_sent && out_failed_r;
      ev_late_r <= packet_sent && !packet_discarded && late;
      ev_latency_valid_r <= packet_sent && !packet_discarded;
      if (packet_sent) begin
        ev_latency_r <= latency_held;
      end
    end
  end

  assign o_ev_committed_window = ev_committed_r;
  assign o_ev_failed_window = ev_failed_r;
  assign o_ev_late_window = ev_late_r;
  assign o_ev_latency_valid = ev_latency_valid_r;
  assign o_ev_latency = ev_latency_r;

  assign o_busy = (|lane_busy) || out_valid_r || check_r || resp_valid_r || ev_committed_r || ev_failed_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_frm_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_frm_tvalid && !i_frm_tready |=> o_frm_tvalid && $stable(
      o_frm_tdata
  ) && $stable(
      o_frm_tlast
  ));
  a_lreq_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_lreq_valid && !o_lreq_ready |=> i_lreq_valid && $stable(
      i_lreq
  ));
  a_clear_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_clear_valid && !o_clear_ready |=> i_clear_valid && $stable(
      i_clear_patches
  ));
  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      i_lreq_valid
  ) && !$isunknown(
      i_clear_valid
  ) && !$isunknown(
      i_frm_tready
  ));
  a_lresp_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lresp_valid |=> !o_lresp_valid);
  a_lresp_after_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lresp_valid |-> !outstanding_r);
  a_packet_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      locked_r && out_load && grant_valid |-> grant == owner_r);
  a_one_word_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(word_valid & word_ready));
  a_event_per_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      packet_sent |=> o_ev_committed_window != o_ev_failed_window);
  a_sent_summary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (lane_sent & ~lane_summary_valid) == '0);
  a_late_has_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ev_late_window |-> o_ev_latency_valid);

  // The frame parity on a logical support equals the base parity and every held round.
  for (genvar patch = 0; patch < NUM_PATCHES; patch++) begin : g_check_patch
    for (genvar lane = 0; lane < NUM_TYPES; lane++) begin : g_check_lane
      logic [NUM_QUBITS-1:0] support;

      for (genvar q = 0; q < NUM_QUBITS; q++) begin : g_support
        if (lane == TYPE_X) begin : g_column
          assign support[q] = (q % (1 << RC_W)) == 0;
        end else begin : g_row
          assign support[q] = (q >> RC_W) == 0;
        end
      end

      a_support_parity :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (^(frame_r[patch][lane] & support)) == (base_r[patch][lane] ^ (^held_r[patch][lane])));
    end
  end
`endif

endmodule
