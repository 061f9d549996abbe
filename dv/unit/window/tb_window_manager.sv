// Window manager testbench: event source, two lane models, seal responder and a window model.
module tb_window_manager;
  import rk_pkg::*;

  localparam int CYCLE_LIMIT = 400000;
  localparam int DRING_CAP = 512;
  localparam int ERING_CAP = 256;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // DUT PORTS
  logic evt_valid;
  logic evt_ready;
  evt_t evt;
  patch_cfg_t [NUM_PATCHES-1:0] active_cfg;
  patch_cfg_t [NUM_PATCHES-1:0] pending_cfg;
  logic [NUM_PATCHES-1:0] structural;
  logic [NUM_PATCHES-1:0] passed_ahead;
  logic seal_valid;
  logic seal_ready;
  patch_t seal_patch;
  seq_t seal_seq;
  logic [NUM_PATCHES-1:0] stream_idle;
  logic [NUM_TYPES-1:0] job_valid;
  logic [NUM_TYPES-1:0] job_ready;
  job_t [NUM_TYPES-1:0] job;
  logic [NUM_TYPES-1:0] load_valid;
  logic [NUM_TYPES-1:0] load_ready;
  load_t [NUM_TYPES-1:0] load;
  logic [NUM_TYPES-1:0] cut_valid;
  logic [NUM_TYPES-1:0] cut_ready;
  cut_t [NUM_TYPES-1:0] cut;
  logic stamp_valid;
  window_id_t stamp_id;
  stamp_t stamp_time;
  logic ring_overflow;
  logic ev_dropped;
  logic ev_lost;
  round_t ev_lost_count;
  logic busy;

  rk_window_manager u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_evt_valid       (evt_valid),
      .o_evt_ready       (evt_ready),
      .i_evt             (evt),
      .i_active_cfg      (active_cfg),
      .i_pending_cfg     (pending_cfg),
      .i_cfg_structural  (structural),
      .i_passed_ahead    (passed_ahead),
      .o_seal_valid      (seal_valid),
      .i_seal_ready      (seal_ready),
      .o_seal_patch      (seal_patch),
      .o_seal_seq        (seal_seq),
      .o_stream_idle     (stream_idle),
      .o_round_taken     (),
      .o_job_valid       (job_valid),
      .i_job_ready       (job_ready),
      .o_job             (job),
      .o_load_valid      (load_valid),
      .i_load_ready      (load_ready),
      .o_load            (load),
      .i_cut_valid       (cut_valid),
      .o_cut_ready       (cut_ready),
      .i_cut             (cut),
      .o_stamp_valid     (stamp_valid),
      .o_stamp_id        (stamp_id),
      .o_stamp_time      (stamp_time),
      .o_ev_ring_overflow(ring_overflow),
      .o_ev_dropped      (ev_dropped),
      .o_ev_lost         (ev_lost),
      .o_ev_lost_count   (ev_lost_count),
      .o_busy            (busy)
  );

  always_comb begin
    for (int p = 0; p < NUM_PATCHES; p++) begin
      structural[p] = (active_cfg[p].enable != pending_cfg[p].enable) ||
          (active_cfg[p].distance != pending_cfg[p].distance) ||
          (active_cfg[p].single_round != pending_cfg[p].single_round);
    end
  end

  // CHECK BOOKKEEPING
  int errors = 0;
  int cycle = 0;
  int checked_jobs = 0;
  int stamped_windows = 0;
  int checked_loads = 0;
  int discard_jobs = 0;
  int flush_jobs = 0;
  int deferred_closes = 0;  // closes that left a change pending, two rounds past the buffer
  int folds = 0;
  int resyncs = 0;
  int overflows = 0;
  int merges_cancelled = 0;
  int prepared_bottoms = 0;  // lane jobs whose bottom a prepared reference closed
  int prepared_flushes = 0;
  int prepared_open_flushes = 0;  // flush windows of a pending change, top open
  int split_erasure_rounds = 0;  // windows whose lanes see different erasure rounds
  int one_type_loads = 0;  // erasures that only the prepared lane loads
  int one_type_skips = 0;
  int one_type_overflows = 0;
  int carried_cuts = 0;  // windows closed before a resynchronisation that start with a cut
  int unchecked_loads = 0;
  int lost_pulses = 0;
  int lost_rounds = 0;
  int lost_closed = 0;  // gap round ends that found the stream closed
  int dropped_rounds = 0;
  int dropped_gaps = 0;  // gap round ends of a disabled patch

  function automatic void fail(input string msg);
    errors++;
    $display("ERROR @%0d: %s", cycle, msg);
    if (errors > 20) begin
      $display("TEST FAILED (too many errors)");
      $fatal(1);
    end
  endfunction

  // MODEL RECORDS
  class round_rec;
    int round;
    int defects[NUM_TYPES][$];
    int erasures[$];
    bit [NUM_TYPES-1:0] erasure_types[$];
  endclass

  class window_rec;
    job_t job;
    job_t lane_job[NUM_TYPES];  // the job as each lane sees it
    int epoch;
    bit end_stream;
    bit taken[NUM_TYPES];
    bit stamped;
    bit committed[NUM_TYPES];
    bit tail[NUM_TYPES];
    bit buffer_released[NUM_TYPES];
    int defects[NUM_TYPES][$];  // t * 128 + stab, ring order
    int erasures[$];  // t * 256 + qubit
    bit [NUM_TYPES-1:0] erasure_types[$];
    int commit_defects[NUM_TYPES][$];  // stabs of rounds 0 .. C-1
    int commit_count[NUM_TYPES];
    int buffer_count[NUM_TYPES];
    int ecommit_count;
    int ebuffer_count;
  endclass

  // MODEL STATE PER PATCH
  bit m_open[NUM_PATCHES];
  int m_count[NUM_PATCHES];
  int m_first[NUM_PATCHES];
  bit m_bottom[NUM_PATCHES];
  bit [NUM_TYPES-1:0] m_prepared[NUM_PATCHES];
  bit m_overlap[NUM_PATCHES];
  int m_seq[NUM_PATCHES];
  int m_epoch[NUM_PATCHES];
  round_rec m_rounds[NUM_PATCHES][$];  // rounds of the open window
  round_rec m_cur[NUM_PATCHES];
  bit m_mid[NUM_PATCHES];
  bit m_resync_pending[NUM_PATCHES];
  window_rec m_jobs[NUM_PATCHES][$];  // closed windows and discards, seq order
  window_rec m_last_closed[NUM_PATCHES];
  bit [127:0] m_cut[NUM_PATCHES][NUM_TYPES];
  bit m_cut_free[NUM_PATCHES][NUM_TYPES];  // left by a failed window of an older stream
  bit m_fail_prev[NUM_PATCHES][NUM_TYPES];
  int m_dused[NUM_PATCHES][NUM_TYPES];
  int m_eused[NUM_PATCHES][NUM_TYPES];
  int m_unclosed_d[NUM_PATCHES][NUM_TYPES];
  int m_unclosed_e[NUM_PATCHES];
  int m_last_stamp;
  int m_expect_overflow;

  // Statistics due in the cycle after a round end is taken
  bit m_lost_due;
  round_t m_lost_due_count;
  bit m_drop_due;

  // LANE SIDE STATE
  window_rec lane_jobs[NUM_TYPES][$];  // accepted, not yet done
  load_t lane_expect[NUM_TYPES][$];
  bit [127:0] lane_acc[NUM_TYPES];
  bit lane_free_round0[NUM_TYPES];  // round 0 of the loading window is not checked

  function automatic void model_reset();
    for (int p = 0; p < NUM_PATCHES; p++) begin
      m_open[p] = 0;
      m_count[p] = 0;
      m_first[p] = 0;
      m_bottom[p] = 0;
      m_prepared[p] = '0;
      m_overlap[p] = 0;
      m_seq[p] = 0;
      m_epoch[p] = 0;
      m_rounds[p].delete();
      m_cur[p] = new();
      m_mid[p] = 0;
      m_resync_pending[p] = 0;
      m_jobs[p].delete();
      m_last_closed[p] = null;
      m_unclosed_e[p]  = 0;
      for (int t = 0; t < NUM_TYPES; t++) begin
        m_cut[p][t] = '0;
        m_cut_free[p][t] = 0;
        m_fail_prev[p][t] = 0;
        m_dused[p][t] = 0;
        m_eused[p][t] = 0;
        m_unclosed_d[p][t] = 0;
      end
    end
    for (int t = 0; t < NUM_TYPES; t++) begin
      lane_jobs[t].delete();
      lane_expect[t].delete();
      lane_acc[t] = '0;
      lane_free_round0[t] = 0;
    end
    m_last_stamp = 0;
    m_expect_overflow = 0;
    m_lost_due = 0;
    m_drop_due = 0;
  endfunction

  function automatic int outstanding_windows(int p, int t);
    int n = 0;
    foreach (m_jobs[p][k]) begin
      if (!m_jobs[p][k].job.discard && !m_jobs[p][k].committed[t]) n++;
    end
    return n;
  endfunction

  // Spec: windows already closed still commit, and the rounds in no closed window are discarded
  function automatic void model_resync(int p, int count, int stamp);
    window_rec w;
    resyncs++;
    if (m_open[p]) begin
      w = new();
      w.job = '0;
      w.job.patch = patch_t'(p);
      w.job.seq = seq_t'(m_seq[p]);
      w.job.discard = 1'b1;
      w.job.close_time = stamp_t'(stamp);
      if (m_overlap[p]) begin
        w.job.first_round = round_t'(m_first[p] + int'(active_cfg[p].distance));
        w.job.length = T_W'(count - int'(active_cfg[p].distance));
      end else begin
        w.job.first_round = round_t'(m_first[p]);
        w.job.length = T_W'(count);
      end
      w.job.commit_len = w.job.length;
      w.lane_job = '{w.job, w.job};
      w.epoch = m_epoch[p] + 1;
      m_jobs[p].push_back(w);
      m_seq[p]++;
    end
    for (int t = 0; t < NUM_TYPES; t++) begin
      m_dused[p][t] -= m_unclosed_d[p][t];
      m_eused[p][t] -= m_unclosed_e[p];
      m_unclosed_d[p][t] = 0;
      if (m_last_closed[p] != null) begin
        if (outstanding_windows(p, t) == 0) begin
          if (!m_last_closed[p].buffer_released[t]) begin
            m_dused[p][t] -= m_last_closed[p].buffer_count[t];
            m_eused[p][t] -= m_last_closed[p].ebuffer_count;
            m_last_closed[p].buffer_released[t] = 1;
          end
        end else begin
          m_last_closed[p].tail[t] = 1;
        end
      end
      m_fail_prev[p][t] = 0;
    end
    m_unclosed_e[p] = 0;
    m_epoch[p]++;
    m_open[p] = 0;
    m_count[p] = 0;
    m_overlap[p] = 0;
    m_rounds[p].delete();
    m_resync_pending[p] = 0;
  endfunction

  // Spec: the ingress tags only a reference that a host-caused start opens as prepared
  function automatic void model_open(int p, int round, bit [NUM_TYPES-1:0] prepared);
    m_open[p] = 1;
    m_count[p] = 0;
    m_first[p] = (round + 1) & 16'hffff;
    m_bottom[p] = 1;
    m_prepared[p] = prepared;
    m_overlap[p] = 0;
    m_rounds[p].delete();
  endfunction

  // Window close at the ROUND_END of its last round, configuration sampled before the seal
  function automatic void model_close(int p, evt_t e);
    window_rec w = new();
    int d = int'(active_cfg[p].distance);
    bit single = active_cfg[p].single_round;
    bit final_round = e.final_round;
    // Spec: a change of enable, distance or mode is taken only when at most one round after the
    // closing round has left the round buffer. Otherwise the window closes at the configuration
    // in force and the whole write stays pending.
    bit deferred = structural[p] && passed_ahead[p];
    bit str = structural[p] && !deferred;
    bit restart = (pending_cfg[p].distance != active_cfg[p].distance) ||
        (pending_cfg[p].enable != active_cfg[p].enable);
    bit windowed = !single && !final_round && !str;
    int len;
    int commit;
    len = single ? 1 : (final_round ? m_rounds[p].size() : 2 * d);
    commit = (single || final_round || str) ? len : d;
    w.job = '0;
    w.job.patch = patch_t'(p);
    w.job.seq = seq_t'(m_seq[p]);
    w.job.first_round = round_t'(m_first[p]);
    w.job.length = T_W'(len);
    w.job.commit_len = T_W'(commit);
    w.job.top_open = !single && !final_round;
    w.job.bottom_open = !single && m_bottom[p];
    w.job.flush = final_round || str;
    w.job.distance = active_cfg[p].distance;
    w.job.single_round = single;
    w.job.predecoder_en = deferred ? active_cfg[p].predecoder_en : pending_cfg[p].predecoder_en;
    w.job.radius = deferred ? active_cfg[p].radius : pending_cfg[p].radius;
    w.job.close_time = e.stamp;
    w.epoch = m_epoch[p];
    w.end_stream = final_round || (str && restart);
    if (m_rounds[p].size() != len)
      fail($sformatf("model: window of %0d rounds, %0d stored", len, m_rounds[p].size()));
    // Spec: a prepared type's first window has a closed bottom, flush or not, and its lane takes
    // the reference's erasures in round 0, which the other lane never sees.
    for (int t = 0; t < NUM_TYPES; t++) begin
      w.lane_job[t] = w.job;
      w.lane_job[t].bottom_open = !single && m_bottom[p] && !m_prepared[p][t];
    end
    for (int r = 0; r < len; r++) begin
      round_rec rr = m_rounds[p][r];
      if (rr.erasures.size() != 0) w.job.erasure_rounds[r] = 1'b1;
      foreach (rr.erasure_types[k]) begin
        for (int t = 0; t < NUM_TYPES; t++) begin
          if (rr.erasure_types[k][t]) w.lane_job[t].erasure_rounds[r] = 1'b1;
        end
      end
      for (int t = 0; t < NUM_TYPES; t++) begin
        foreach (rr.defects[t][k]) begin
          w.defects[t].push_back(r * 128 + rr.defects[t][k]);
          if (r < commit) begin
            w.commit_defects[t].push_back(rr.defects[t][k]);
            w.commit_count[t]++;
          end else begin
            w.buffer_count[t]++;
          end
        end
      end
      foreach (rr.erasures[k]) begin
        w.erasures.push_back(r * 256 + rr.erasures[k]);
        w.erasure_types.push_back(rr.erasure_types[k]);
        if (r < commit) w.ecommit_count++;
        else w.ebuffer_count++;
      end
    end
    if (deferred) deferred_closes++;
    m_jobs[p].push_back(w);
    m_last_closed[p] = w;
    m_seq[p]++;
    for (int t = 0; t < NUM_TYPES; t++) m_unclosed_d[p][t] = 0;
    m_unclosed_e[p] = 0;
    if (w.end_stream) begin
      m_open[p] = 0;
      m_rounds[p].delete();
      m_count[p]   = 0;
      m_overlap[p] = 0;
    end else if (windowed) begin
      for (int r = 0; r < d; r++) void'(m_rounds[p].pop_front());
      m_count[p] = d;
      m_first[p] = (m_first[p] + d) & 16'hffff;
      m_bottom[p] = 0;
      m_prepared[p] = '0;
      m_overlap[p] = 1;
    end else begin
      m_rounds[p].delete();
      m_count[p] = 0;
      m_first[p] = (int'(e.round) + 1) & 16'hffff;
      m_bottom[p] = 0;
      m_prepared[p] = '0;
      m_overlap[p] = 0;
    end
  endfunction

  // Model of one accepted event
  function automatic void model_event(evt_t e, bit sealed);
    int p = int'(e.patch);
    if (e.kind != EVT_ROUND_END) begin
      m_mid[p] = 1;
      if (!m_open[p] || e.first) return;
      if (e.kind == EVT_ERASURE) begin
        if (m_eused[p][0] >= ERING_CAP || m_eused[p][1] >= ERING_CAP) begin
          model_resync(p, m_count[p], int'(e.stamp));
          m_expect_overflow++;
          if (e.types != '1) one_type_overflows++;
          return;
        end
        m_cur[p].erasures.push_back(int'(e.index));
        m_cur[p].erasure_types.push_back(e.types);
        for (int t = 0; t < NUM_TYPES; t++) m_eused[p][t]++;
        m_unclosed_e[p]++;
      end else begin
        int t = (e.kind == EVT_DEFECT_Z) ? 1 : 0;
        if (m_dused[p][t] >= DRING_CAP) begin
          model_resync(p, m_count[p], int'(e.stamp));
          m_expect_overflow++;
          return;
        end
        m_cur[p].defects[t].push_back(int'(e.index[STAB_W-1:0]));
        m_dused[p][t]++;
        m_unclosed_d[p][t]++;
      end
      return;
    end

    // Round end
    m_mid[p] = 0;
    m_last_stamp = int'(e.stamp);

    // Spec: a round of a disabled patch is dropped and counts no lost rounds, and every other
    // round that shows a gap adds its gap size.
    if (!active_cfg[p].enable) begin
      m_drop_due = 1;
      dropped_rounds++;
      if (e.gap) dropped_gaps++;
    end else if (e.gap) begin
      m_lost_due = 1;
      m_lost_due_count = e.gap_size;
      if (!m_open[p]) lost_closed++;
    end
    if (!m_open[p] || e.first) begin
      if (m_open[p] || m_resync_pending[p]) model_resync(p, m_count[p], int'(e.stamp));
      // A round of a disabled patch opens no stream
      if (!e.final_round && active_cfg[p].enable) model_open(p, int'(e.round), e.prepared);
    end else if (m_resync_pending[p] && !sealed) begin
      model_resync(p, m_count[p] + 1, int'(e.stamp));
    end else begin
      m_cur[p].round = int'(e.round);
      m_rounds[p].push_back(m_cur[p]);
      m_count[p]++;
      if (e.final_round || active_cfg[p].single_round ||
          (m_count[p] == 2 * int'(active_cfg[p].distance))) begin
        if (!sealed) fail($sformatf("patch %0d round %0d closes without a seal", p, e.round));
        model_close(p, e);
      end else if (sealed) begin
        fail($sformatf("patch %0d round %0d sealed without a close", p, e.round));
      end
    end
    m_cur[p] = new();
  endfunction

  // Expected load of a window accepted by lane t
  function automatic void expect_load(window_rec w, int t);
    int p = int'(w.job.patch);
    bit [127:0] cut_bits;
    int k = 0;
    load_t item;
    lane_expect[t].delete();
    lane_free_round0[t] = 0;
    if (!w.job.discard) begin
      cut_bits = m_cut[p][t];
      // A failed window of an older stream leaves a cut that the spec does not fix
      if (m_cut_free[p][t]) begin
        lane_free_round0[t] = 1;
        cut_bits = '0;
        while (k < w.defects[t].size() && w.defects[t][k] < 128) k++;
      end else if (w.epoch != m_epoch[p] && cut_bits != '0) begin
        carried_cuts++;
      end
      while (k < w.defects[t].size() && w.defects[t][k] < 128) begin
        if (cut_bits[w.defects[t][k]]) begin
          cut_bits[w.defects[t][k]] = 1'b0;
          merges_cancelled++;
        end else begin
          cut_bits[w.defects[t][k]] = 1'b1;
        end
        k++;
      end
      for (int s = 0; s < 128; s++) begin
        if (cut_bits[s]) begin
          item = '0;
          item.kind = LOAD_DEFECT;
          item.a = RC_W'(s >> 3);
          item.b = RC_W'(s & 7);
          lane_expect[t].push_back(item);
        end
      end
      for (; k < w.defects[t].size(); k++) begin
        item = '0;
        item.kind = LOAD_DEFECT;
        item.t = T_W'(w.defects[t][k] / 128);
        item.a = RC_W'((w.defects[t][k] % 128) >> 3);
        item.b = RC_W'(w.defects[t][k] & 7);
        lane_expect[t].push_back(item);
      end
      foreach (w.erasures[e]) begin
        if (!w.erasure_types[e][t]) begin
          one_type_skips++;
          continue;
        end
        if (w.erasure_types[e] != '1) one_type_loads++;
        item = '0;
        item.kind = LOAD_ERASURE;
        item.t = T_W'(w.erasures[e] / 256);
        item.a = RC_W'((w.erasures[e] % 256) >> 4);
        item.b = RC_W'(w.erasures[e] & 15);
        lane_expect[t].push_back(item);
      end
    end
    item = '0;
    item.kind = LOAD_END;
    lane_expect[t].push_back(item);
  endfunction

  // Spec: cut update, fold and second failure at CUT_DONE. Windows closed before a
  // resynchronisation pass their cut on, and the discard behind them clears it.
  function automatic void model_done(int t, status_e status);
    window_rec w = lane_jobs[t].pop_front();
    int p = int'(w.job.patch);
    bit live = !w.job.discard && (w.epoch == m_epoch[p]);
    w.committed[t] = 1;
    if (!w.job.discard) begin
      m_dused[p][t] -= w.commit_count[t];
      m_eused[p][t] -= w.ecommit_count;
      if (w.tail[t] && !w.buffer_released[t]) begin
        m_dused[p][t] -= w.buffer_count[t];
        m_eused[p][t] -= w.ebuffer_count;
        w.buffer_released[t] = 1;
      end
    end
    if (w.job.discard || w.end_stream) begin
      m_cut[p][t] = '0;
      m_cut_free[p][t] = 0;
      if (live) m_fail_prev[p][t] = 0;
    end else if (status != STATUS_FAILED) begin
      m_cut[p][t] = lane_acc[t];
      m_cut_free[p][t] = 0;
      if (live) m_fail_prev[p][t] = 0;
    end else if (!live) begin
      m_cut_free[p][t] = 1;
    end else if (m_fail_prev[p][t]) begin
      m_cut[p][t] = '0;
      m_cut_free[p][t] = 0;
      m_fail_prev[p][t] = 0;
      m_resync_pending[p] = 1;
    end else begin
      foreach (w.commit_defects[t][k]) m_cut[p][t][w.commit_defects[t][k]] ^= 1'b1;
      m_fail_prev[p][t] = 1;
      folds++;
    end
  endfunction

  // Lowest outstanding window of patch p in lane t must be the next one offered
  function automatic void check_job(int t, job_t got);
    int p = int'(got.patch);
    window_rec w = null;
    foreach (m_jobs[p][k]) begin
      if (!m_jobs[p][k].taken[t]) begin
        w = m_jobs[p][k];
        break;
      end
    end
    if (w == null) begin
      fail($sformatf("lane %0d: unexpected job patch %0d seq %0d", t, p, got.seq));
      return;
    end
    foreach (lane_jobs[t][k]) begin
      if (int'(lane_jobs[t][k].job.patch) == p) begin
        fail($sformatf(
             "lane %0d: patch %0d seq %0d offered before seq %0d committed",
             t,
             p,
             got.seq,
             lane_jobs[t][k].job.seq
             ));
      end
    end
    if (got !== w.lane_job[t]) begin
      fail($sformatf("lane %0d job mismatch\n  got %p\n  exp %p", t, got, w.lane_job[t]));
    end
    if (!w.job.discard && !w.stamped)
      fail($sformatf("lane %0d: patch %0d seq %0d offered before its stamp", t, p, got.seq));
    checked_jobs++;
    if (w.job.discard) discard_jobs++;
    if (w.job.flush) flush_jobs++;
    if (w.lane_job[t].bottom_open != w.job.bottom_open) begin
      prepared_bottoms++;
      if (w.job.flush) prepared_flushes++;
      if (w.job.flush && w.job.top_open) prepared_open_flushes++;
    end
    if ((t == TYPE_X) && (w.lane_job[TYPE_X].erasure_rounds != w.lane_job[TYPE_Z].erasure_rounds))
      split_erasure_rounds++;
    w.taken[t] = 1;
    lane_jobs[t].push_back(w);
    expect_load(w, t);
  endfunction

  // STIMULUS STATE
  evt_t evt_q[$];
  int src_next[NUM_PATCHES];
  bit src_open[NUM_PATCHES];
  int density = 3;  // defects per type per round, average
  int erasure_rate = 10;  // percent of rounds with erasures
  int fail_rate = 0;  // percent of windows failed by the lane models
  int toggle_min = 0;  // cut toggles of a window with an open top, on distinct plaquettes if not 0
  int lane_ready_rate[NUM_TYPES] = '{70, 70};
  int seal_ready_rate = 60;
  int evt_valid_rate = 80;
  bit lane_hold[NUM_TYPES] = '{0, 0};
  stamp_t now = '0;

  bit [NUM_TYPES-1:0] src_basis[NUM_PATCHES];  // prepared types of the streams the source starts
  bit [NUM_TYPES-1:0] src_round0[NUM_PATCHES];  // prepared types of the next round, its round 0
  bit src_listed = 0;  // the next round sends src_own and src_ref instead of random erasures
  int src_own[$];
  int src_ref[$];

  function automatic void push_event(
      evt_kind_e kind, int p, int round, int index, bit first, bit final_round, bit gap,
      int gap_size, bit [NUM_TYPES-1:0] types = '0, bit [NUM_TYPES-1:0] prepared = '0);
    evt_t e = '0;
    e.kind = kind;
    e.patch = patch_t'(p);
    e.round = round_t'(round);
    e.index = QUBIT_W'(index);
    e.types = types;
    e.first = first;
    e.prepared = prepared;
    e.final_round = final_round;
    e.gap = gap;
    e.gap_size = round_t'(gap_size);
    evt_q.push_back(e);
  endfunction

  function automatic void sorted_unique(ref int values[$], input int count, input int range);
    bit [255:0] set = '0;
    for (int k = 0; k < count; k++) set[$urandom_range(range-1)] = 1'b1;
    values.delete();
    for (int v = 0; v < range; v++) if (set[v]) values.push_back(v);
  endfunction

  // Erasures of one round as the compressor sends them, one event per qubit in ascending order.
  // A flag of the round itself takes both types, a flag only in a prepared reference the
  // prepared types.
  function automatic void push_erasures(int p, bit final_round, const ref int own[$],
                                        const ref int reference[$],
                                        input bit [NUM_TYPES-1:0] ref_types);
    bit [255:0] own_set = '0;
    bit [255:0] ref_set = '0;
    foreach (own[k]) own_set[own[k]] = 1'b1;
    if (ref_types != '0) foreach (reference[k]) ref_set[reference[k]] = 1'b1;
    for (int q = 0; q < 256; q++) begin
      if (own_set[q]) push_event(EVT_ERASURE, p, src_next[p], q, 0, final_round, 0, 0, '1);
      else if (ref_set[q])
        push_event(EVT_ERASURE, p, src_next[p], q, 0, final_round, 0, 0, ref_types);
    end
  endfunction

  // One round of patch p as the compressor sends it
  function automatic void send_round(int p, bit final_round = 0, int skip = 0, int dense = -1);
    int values[$];
    int own[$];
    int reference[$];
    bit first = !src_open[p];
    bit gap = 0;
    bit [NUM_TYPES-1:0] prepared = '0;
    int n = (dense >= 0) ? dense : density;
    if (skip > 0 && src_open[p]) begin
      src_next[p] = (src_next[p] + skip) & 16'hffff;
      first = 1;
      gap = 1;
    end
    if (!first) begin
      for (int t = 0; t < NUM_TYPES; t++) begin
        sorted_unique(values, $urandom_range(2 * n), 128);
        foreach (values[k])
        push_event(t ? EVT_DEFECT_Z : EVT_DEFECT_X, p, src_next[p], values[k], 0, final_round, 0,
                   0);
      end
      if (src_listed) begin
        own = src_own;
        reference = src_ref;
        src_listed = 0;
      end else if (src_round0[p] != '0) begin
        // Flags of round 0 and of the reference on the same few qubits, so that they overlap
        if ($urandom_range(1)) sorted_unique(own, 1 + $urandom_range(3), 16);
        sorted_unique(reference, 1 + $urandom_range(4), 16);
      end else if ($urandom_range(99) < erasure_rate) begin
        sorted_unique(own, 1 + $urandom_range(3), 256);
      end
      push_erasures(p, final_round, own, reference, src_round0[p]);
      // The compressor tags a round end with the types of its beat 0, so round 0's carries none.
      prepared = '0;
    end else if (!gap) begin
      // A restart after a gap takes a measured reference
      prepared = src_basis[p];
    end
    push_event(EVT_ROUND_END, p, src_next[p], 0, first, final_round, gap, gap ? skip : 0, '0,
               prepared);
    src_round0[p] = (first && !final_round) ? prepared : '0;
    src_open[p]   = !final_round;
    src_next[p]   = (src_next[p] + 1) & 16'hffff;
  endfunction

  // EVENT DRIVER
  always @(posedge clk) begin
    cycle <= cycle + 1;
    now   <= now + 1'b1;
    if (!rst_n) begin
      evt_valid <= 1'b0;
    end else begin
      if (evt_valid && evt_ready) begin
        void'(evt_q.pop_front());
        evt_valid <= 1'b0;
      end
      if ((!evt_valid || evt_ready) && evt_q.size() > 0 && $urandom_range(
              99
          ) < evt_valid_rate) begin
        evt_t next;
        next = evt_q[0];
        next.stamp = now;
        evt_valid <= 1'b1;
        evt <= next;
      end
    end
  end

  // SEAL RESPONDER AND CONFIGURATION
  always @(posedge clk) begin
    seal_ready <= ($urandom_range(99) < seal_ready_rate);
    if (rst_n && seal_valid && seal_ready &&
        !(structural[seal_patch] && passed_ahead[seal_patch])) begin
      active_cfg[seal_patch] <= pending_cfg[seal_patch];
    end
  end

  // LANE MODELS
  task automatic send_cut(int t, cut_t c);
    cut[t] <= c;
    cut_valid[t] <= 1'b1;
    do @(posedge clk); while (rst_n && !cut_ready[t]);
    cut_valid[t] <= 1'b0;
  endtask

  for (genvar t = 0; t < NUM_TYPES; t++) begin : g_lane
    always @(posedge clk) begin
      if (!rst_n) begin
        job_ready[t]  <= 1'b0;
        load_ready[t] <= 1'b0;
      end else begin
        job_ready[t] <= !lane_hold[t] && (lane_jobs[t].size() < 2) &&
            (lane_expect[t].size() == 0) && ($urandom_range(
            99
        ) < lane_ready_rate[t]);
        load_ready[t] <= ($urandom_range(99) < lane_ready_rate[t]);
      end
    end

    // Commit of the oldest loaded window: toggles, then done
    initial begin
      cut_valid[t] = 1'b0;
      forever begin
        @(posedge clk);
        if (rst_n && lane_jobs[t].size() > 0 &&
            !(lane_jobs[t].size() == 1 && lane_expect[t].size() != 0)) begin
          window_rec w;
          int toggles;
          int first_stab;
          cut_t c;
          w = lane_jobs[t][0];
          toggles = (w.job.discard || !w.job.top_open) ? 0 : $urandom_range(4, toggle_min);
          first_stab = $urandom_range(127);
          c = '0;
          repeat ($urandom_range(3)) @(posedge clk);
          for (int k = 0; k < toggles && rst_n; k++) begin
            c.kind = CUT_TOGGLE;
            c.stab = stab_t'((toggle_min > 0) ? (first_stab + 37 * k) % 128 : $urandom_range(127));
            send_cut(t, c);
          end
          c = '0;
          c.kind = CUT_DONE;
          if (w.job.discard) c.status = STATUS_DISCARDED;
          else if ($urandom_range(99) < fail_rate) c.status = STATUS_FAILED;
          else c.status = STATUS_OK;
          if (rst_n) send_cut(t, c);
        end
      end
    end
  end

  // MONITOR AND MODEL UPDATE
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_PATCHES; p++) begin
        if (stream_idle[p] == m_open[p]) begin
          fail($sformatf("patch %0d: stream idle %0d, model open %0d", p, stream_idle[p], m_open[p]
               ));
        end
      end

      // Jobs first, they sample the cut before this cycle's updates
      for (int t = 0; t < NUM_TYPES; t++) begin
        if (job_valid[t] && job_ready[t]) check_job(t, job[t]);
      end

      // Lost rounds and drops of the round end taken in the cycle before
      if (ev_lost !== m_lost_due) begin
        fail($sformatf("lost-rounds pulse %b, expected %b", ev_lost, m_lost_due));
      end else if (ev_lost && ev_lost_count !== m_lost_due_count) begin
        fail($sformatf("lost-rounds count %0d, expected %0d", ev_lost_count, m_lost_due_count));
      end
      if (ev_dropped !== m_drop_due) begin
        fail($sformatf("dropped-round pulse %b, expected %b", ev_dropped, m_drop_due));
      end
      if (ev_lost) begin
        lost_pulses++;
        lost_rounds += int'(ev_lost_count);
      end
      m_lost_due = 0;
      m_drop_due = 0;

      // The model follows the intake, which takes events from the skid buffer behind the port.
      if (u_dut.intake_valid && u_dut.intake_ready) begin
        model_event(u_dut.intake_evt, seal_valid && seal_ready);
      end

      // A resync requested by a second failure is taken once the patch has no round in flight.
      for (int p = 0; p < NUM_PATCHES; p++) begin
        if (m_resync_pending[p] && !m_mid[p] && !seal_valid) begin
          model_resync(p, m_count[p], m_last_stamp);
        end
      end

      // A closed window is stamped once, with its close time, before either lane takes it. The
      // model holds the window from the event that closes it, which the stamp never precedes.
      if (stamp_valid) begin
        window_rec w;
        w = null;
        foreach (m_jobs[stamp_id.patch][k]) begin
          if (!m_jobs[stamp_id.patch][k].job.discard && !m_jobs[stamp_id.patch][k].stamped &&
              (m_jobs[stamp_id.patch][k].job.seq == stamp_id.seq)) begin
            w = m_jobs[stamp_id.patch][k];
            break;
          end
        end
        if (w == null) begin
          fail($sformatf(
               "stamp of patch %0d seq %0d, which no closed window waits for",
               stamp_id.patch,
               stamp_id.seq
               ));
        end else begin
          if (w.job.close_time != stamp_time)
            fail($sformatf(
                 "stamp of patch %0d seq %0d at %0d, closed at %0d",
                 stamp_id.patch,
                 stamp_id.seq,
                 stamp_time,
                 w.job.close_time
                 ));
          if (w.taken[TYPE_X] || w.taken[TYPE_Z])
            fail($sformatf(
                 "stamp of patch %0d seq %0d after a lane took it", stamp_id.patch, stamp_id.seq));
          w.stamped = 1;
          stamped_windows++;
        end
      end


      for (int t = 0; t < NUM_TYPES; t++) begin
        if (load_valid[t] && load_ready[t] && lane_free_round0[t] &&
            (load[t].kind == LOAD_DEFECT) && (load[t].t == '0)) begin
          unchecked_loads++;
        end else if (load_valid[t] && load_ready[t]) begin
          lane_free_round0[t] = 0;
          if (lane_expect[t].size() == 0) begin
            fail($sformatf("lane %0d: load item without a job: %p", t, load[t]));
          end else begin
            load_t exp_item;
            exp_item = lane_expect[t].pop_front();
            if (load[t] !== exp_item) begin
              fail($sformatf("lane %0d load mismatch: got %p exp %p", t, load[t], exp_item));
            end
            checked_loads++;
          end
        end
        if (cut_valid[t] && cut_ready[t]) begin
          if (cut[t].kind == CUT_TOGGLE) begin
            lane_acc[t][cut[t].stab] ^= 1'b1;
          end else begin
            model_done(t, cut[t].status);
            lane_acc[t] = '0;
          end
        end
      end

      if (ring_overflow) begin
        overflows++;
        if (m_expect_overflow == 0) fail("ring overflow the model did not expect");
        else m_expect_overflow--;
      end

    end
  end

  // Committed windows leave the model once both lanes are done
  always @(negedge clk) begin
    for (int p = 0; p < NUM_PATCHES; p++) begin
      while (m_jobs[p].size() > 0 && m_jobs[p][0].committed[0] && m_jobs[p][0].committed[1]) begin
        void'(m_jobs[p].pop_front());
      end
    end
  end

  // SEQUENCES
  function automatic patch_cfg_t make_cfg(bit enable, int d, bit single, bit pre, int radius);
    patch_cfg_t c = '0;
    c.enable = enable;
    c.distance = dist_t'(d);
    c.single_round = single;
    c.predecoder_en = pre;
    c.radius = radius_t'(radius);
    return c;
  endfunction

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_events();
    do @(posedge clk); while (evt_q.size() != 0 || evt_valid);
    @(negedge clk);
  endtask

  task automatic drain(string phase);
    int guard = 0;
    bit pending;
    do begin
      @(posedge clk);
      guard++;
      pending = (evt_q.size() != 0) || evt_valid || busy || (lane_jobs[0].size() != 0) ||
          (lane_jobs[1].size() != 0);
      for (int p = 0; p < NUM_PATCHES; p++) if (m_jobs[p].size() != 0) pending = 1;
    end while (pending && guard < 100000);
    if (pending) fail($sformatf("%s: did not drain", phase));
    @(negedge clk);
    for (int p = 0; p < NUM_PATCHES; p++) begin
      for (int t = 0; t < NUM_TYPES; t++) begin
        if (m_dused[p][t] != 0 && !m_open[p]) begin
          fail($sformatf("%s: model ring %0d/%0d holds %0d after drain", phase, p, t, m_dused[p][t]
               ));
        end
      end
    end
    $display("phase %s done at cycle %0d: jobs %0d loads %0d", phase, cycle, checked_jobs,
             checked_loads);
  endtask

  task automatic do_reset(int cycles);
    rst_n <= 1'b0;
    wait_cycles(cycles);
    evt_q.delete();
    model_reset();
    for (int p = 0; p < NUM_PATCHES; p++) begin
      src_open[p]   = 0;
      src_round0[p] = '0;
    end
    src_listed = 0;
    rst_n <= 1'b1;
  endtask

  // Close every open stream with a final round
  task automatic finish_streams(int patches);
    for (int p = 0; p < patches; p++) begin
      if (src_open[p]) send_round(p, 1);
    end
  endtask

  initial begin
    int seed;
    int prepared_lengths[] = '{1, 2, 5, 8, 13, 31};
    if (!$value$plusargs("seed=%d", seed)) seed = 7;
    void'($urandom(seed));
    evt_valid    = 1'b0;
    seal_ready   = 1'b0;
    passed_ahead = '0;
    for (int p = 0; p < NUM_PATCHES; p++) begin
      active_cfg[p] = make_cfg(1, 3, 0, 0, 0);
      pending_cfg[p] = make_cfg(1, 3, 0, 0, 0);
      src_next[p] = 100 * p;
    end
    do_reset(5);

    // Windowed d = 3, one patch
    for (int r = 0; r < 20; r++) send_round(0);
    send_round(0, 1);
    drain("windowed_d3");

    // Four patches, mixed distances and modes, lanes with backpressure
    active_cfg[1]  = make_cfg(1, 5, 0, 1, 2);
    pending_cfg[1] = active_cfg[1];
    active_cfg[2]  = make_cfg(1, 3, 1, 0, 0);
    pending_cfg[2] = active_cfg[2];
    active_cfg[3]  = make_cfg(1, 15, 0, 0, 0);
    pending_cfg[3] = active_cfg[3];
    for (int r = 0; r < 70; r++) begin
      for (int p = 0; p < NUM_PATCHES; p++) send_round(p);
    end
    finish_streams(NUM_PATCHES);
    drain("four_patches");

    // Failed windows fold, a second failure resynchronises
    fail_rate = 35;
    for (int r = 0; r < 80; r++) begin
      for (int p = 0; p < 3; p++) send_round(p);
    end
    finish_streams(3);
    drain("failures");
    fail_rate = 0;

    // Gaps
    for (int r = 0; r < 40; r++) begin
      send_round(0, 0, (r % 9 == 5) ? 3 : 0);
      send_round(1, 0, (r % 13 == 7) ? 1 : 0);
    end
    finish_streams(2);
    drain("gaps");

    // Structural changes on the fly: distance, mode both ways, disable
    for (int r = 0; r < 8; r++) send_round(0);
    wait_events();
    pending_cfg[0] = make_cfg(1, 5, 0, 1, 3);
    for (int r = 0; r < 24; r++) send_round(0);
    drain("distance_change");
    pending_cfg[0] = make_cfg(1, 5, 1, 1, 3);
    for (int r = 0; r < 10; r++) send_round(0);
    drain("to_single_round");
    pending_cfg[0] = make_cfg(1, 7, 0, 0, 0);
    for (int r = 0; r < 30; r++) send_round(0);
    drain("to_windowed");
    pending_cfg[0] = make_cfg(1, 7, 1, 0, 0);
    for (int r = 0; r < 14; r++) send_round(0);
    wait_events();
    pending_cfg[0] = make_cfg(1, 7, 0, 0, 0);
    for (int r = 0; r < 30; r++) send_round(0);
    drain("mode_round_trip");
    pending_cfg[0] = make_cfg(0, 7, 0, 0, 0);
    for (int r = 0; r < 14; r++) send_round(0);
    drain("disable");
    src_open[0] = 0;
    wait_cycles(5);
    pending_cfg[0] = make_cfg(1, 3, 0, 0, 0);
    active_cfg[0]  = pending_cfg[0];
    for (int r = 0; r < 12; r++) send_round(0);
    finish_streams(1);
    drain("enable_again");

    // A distance change that meets a close with two rounds past the round buffer stays pending,
    // and that window closes as an ordinary one at d = 3 with the predecoder fields in force. The
    // next close finds one round past at most and makes the flush window.
    active_cfg[0]  = make_cfg(1, 3, 0, 1, 2);
    pending_cfg[0] = active_cfg[0];
    for (int r = 0; r < 4; r++) send_round(0);
    wait_events();
    pending_cfg[0]  = make_cfg(1, 5, 0, 0, 6);
    passed_ahead[0] = 1'b1;
    for (int r = 0; r < 3; r++) send_round(0);
    wait_events();
    wait_cycles(40);
    if (deferred_closes != 1 || active_cfg[0].distance != 4'd3 || stream_idle[0])
      fail("late distance change: close did not keep the change pending");
    passed_ahead[0] = 1'b0;
    for (int r = 0; r < 3; r++) send_round(0);
    wait_events();
    wait_cycles(40);
    if (active_cfg[0] != pending_cfg[0] || !stream_idle[0])
      fail("late distance change: next close did not take the change");
    for (int r = 0; r < 12; r++) send_round(0);
    drain("late_distance_change");

    // The same for a mode change. The stream holds 6 rounds of a d = 5 window here.
    pending_cfg[0]  = make_cfg(1, 5, 1, 1, 1);
    passed_ahead[0] = 1'b1;
    for (int r = 0; r < 4; r++) send_round(0);
    wait_events();
    wait_cycles(40);
    if (active_cfg[0].single_round || stream_idle[0])
      fail("late mode change: close did not keep the change pending");
    passed_ahead[0] = 1'b0;
    for (int r = 0; r < 5; r++) send_round(0);
    wait_events();
    wait_cycles(40);
    if (active_cfg[0] != pending_cfg[0]) fail("late mode change: next close did not take it");
    for (int r = 0; r < 6; r++) send_round(0);
    drain("late_mode_change");

    // and for a disable in single-round mode
    pending_cfg[0]  = make_cfg(0, 5, 1, 0, 0);
    passed_ahead[0] = 1'b1;
    send_round(0);
    wait_events();
    wait_cycles(40);
    if (!active_cfg[0].enable) fail("late disable: close took the disable");
    passed_ahead[0] = 1'b0;
    send_round(0);
    drain("late_disable");
    if (active_cfg[0].enable) fail("late disable: next close did not take it");
    if (deferred_closes != 3) fail($sformatf("%0d late closes, expected 3", deferred_closes));
    src_open[0] = 0;
    wait_cycles(5);
    pending_cfg[0] = make_cfg(1, 3, 0, 0, 0);
    active_cfg[0]  = pending_cfg[0];
    for (int r = 0; r < 7; r++) send_round(0);
    finish_streams(1);
    drain("enable_after_late_disable");

    // Gap rounds of a disabled patch, the first straight behind the flush of the disable, are
    // dropped and count no lost rounds.
    begin
      int dropped_before;
      int lost_before;
      dropped_before = dropped_gaps;
      lost_before = lost_pulses;
      active_cfg[0] = make_cfg(1, 3, 1, 0, 0);
      pending_cfg[0] = active_cfg[0];
      for (int r = 0; r < 3; r++) send_round(0);
      wait_events();
      pending_cfg[0] = make_cfg(0, 3, 1, 0, 0);
      send_round(0);
      send_round(0, 0, 4);
      send_round(0);
      send_round(0, 0, 200);
      drain("disabled_gaps");
      if (active_cfg[0].enable) fail("disabled gaps: the flush did not take the disable");
      if (dropped_gaps - dropped_before != 2)
        fail($sformatf(
             "disabled gaps: %0d gap rounds dropped, expected 2", dropped_gaps - dropped_before));
      if (lost_pulses != lost_before) fail("disabled gaps: lost rounds counted");
    end
    src_open[0] = 0;
    wait_cycles(5);

    // A gap straight after the flush of a distance change finds the stream closed and counts
    begin
      int closed_before;
      int rounds_before;
      closed_before  = lost_closed;
      rounds_before  = lost_rounds;
      active_cfg[0]  = make_cfg(1, 3, 1, 0, 0);
      pending_cfg[0] = active_cfg[0];
      for (int r = 0; r < 3; r++) send_round(0);
      wait_events();
      pending_cfg[0] = make_cfg(1, 5, 1, 0, 0);
      send_round(0);
      wait_events();
      wait_cycles(40);
      if (!stream_idle[0] || active_cfg[0] != pending_cfg[0])
        fail("gap after a flush: the distance change did not close the stream");
      send_round(0, 0, 6);
      for (int r = 0; r < 4; r++) send_round(0);
      finish_streams(1);
      drain("gap_after_flush");
      if (lost_closed - closed_before != 1 || lost_rounds - rounds_before != 6)
        fail($sformatf(
             "gap after a flush: %0d gaps of a closed stream and %0d rounds counted",
             lost_closed - closed_before,
             lost_rounds - rounds_before
             ));
    end
    pending_cfg[0] = make_cfg(1, 3, 0, 0, 0);
    active_cfg[0] = pending_cfg[0];

    // Ring overflow: lane X holds its jobs while one patch sends dense rounds
    lane_hold[TYPE_X] = 1;
    for (int r = 0; r < 60; r++) send_round(3, 0, 0, 12);
    wait_cycles(6000);
    lane_hold[TYPE_X] = 0;
    finish_streams(NUM_PATCHES);
    drain("overflow");
    if (overflows == 0) fail("ring overflow never happened");

    // Two or more closed windows wait in the held lanes while the patch resynchronises: after a
    // gap, after the stream ended and a new one showed a gap, and after a ring overflow. Each
    // window takes the cut of the one before it, and the discard clears it.
    active_cfg[0] = make_cfg(1, 3, 0, 0, 0);
    pending_cfg[0] = active_cfg[0];
    toggle_min = 1;
    for (int k = 0; k < 3; k++) begin
      int carried;
      int overflowed;
      carried = carried_cuts;
      overflowed = overflows;
      lane_hold = '{1, 1};
      if (k == 0) begin
        for (int r = 0; r < 10; r++) send_round(0);
        send_round(0, 0, 3);
        send_round(0, 1);
      end else if (k == 1) begin
        for (int r = 0; r < 8; r++) send_round(0);
        send_round(0, 1);
        for (int r = 0; r < 2; r++) send_round(0);
        send_round(0, 0, 2);
        send_round(0, 1);
      end else begin
        for (int r = 0; r < 24; r++) send_round(0, 0, 0, 40);
        send_round(0, 1);
      end
      wait_cycles(3000);
      lane_hold = '{0, 0};
      drain($sformatf("resync_cut_chain_%0d", k));
      if (carried_cuts == carried)
        fail($sformatf("resync_cut_chain_%0d: no closed window took a cut", k));
      if (k == 2 && overflows == overflowed) fail("resync_cut_chain_2: no ring overflow");
    end
    toggle_min  = 0;

    // New streams that jump back and forth, and a gap of 2^15 - 1 rounds
    src_next[0] = 1000;
    for (int r = 0; r < 8; r++) send_round(0);
    send_round(0, 1);
    drain("stream_from_1000");
    src_next[0] = 0;
    for (int r = 0; r < 8; r++) send_round(0);
    send_round(0, 1);
    drain("stream_back_to_0");
    for (int r = 0; r < 8; r++) send_round(0);
    send_round(0, 0, 32767);
    for (int r = 0; r < 8; r++) send_round(0);
    send_round(0, 1);
    drain("widest_gap");

    // Reset under traffic, then an event in the first cycle after reset
    fail_rate = 20;
    for (int r = 0; r < 40; r++) begin
      for (int p = 0; p < NUM_PATCHES; p++) send_round(p);
    end
    wait_cycles(1500);
    do_reset(4);
    fail_rate = 0;
    for (int p = 0; p < NUM_PATCHES; p++) active_cfg[p] = pending_cfg[p];
    evt_valid_rate = 100;
    for (int r = 0; r < 30; r++) begin
      for (int p = 0; p < NUM_PATCHES; p++) send_round(p);
    end
    finish_streams(NUM_PATCHES);
    drain("after_reset");

    // Prepared starts on every kind of first window: windowed, final flush and single-round
    erasure_rate = 40;
    src_basis = '{2'b10, 2'b01, 2'b10, 2'b01};
    foreach (prepared_lengths[k]) begin
      for (int r = 0; r < prepared_lengths[k]; r++) begin
        for (int p = 0; p < NUM_PATCHES; p++) send_round(p);
      end
      finish_streams(NUM_PATCHES);
    end
    drain("prepared");

    // Folds and second failures in prepared streams
    fail_rate = 35;
    for (int k = 0; k < 4; k++) begin
      for (int r = 0; r < 20; r++) begin
        for (int p = 0; p < 3; p++) send_round(p);
      end
      finish_streams(3);
    end
    drain("prepared_failures");
    fail_rate = 0;

    // Gaps in the first window of a prepared stream, also straight after the reference
    for (int k = 0; k < 12; k++) begin
      for (int r = 0; r < 9; r++) send_round(0, 0, (r == 1 + k % 4) ? 2 : 0);
      finish_streams(1);
    end
    drain("prepared_gaps");

    // A mode change and a distance change turn a prepared first window into a flush window. The
    // reference after the distance change is a start that the host causes, so it is prepared too.
    src_basis[0] = 2'b01;
    for (int r = 0; r < 4; r++) send_round(0);
    wait_events();
    pending_cfg[0] = make_cfg(1, 3, 1, 0, 0);
    for (int r = 0; r < 8; r++) send_round(0);
    wait_events();
    pending_cfg[0] = make_cfg(1, 3, 0, 0, 0);
    for (int r = 0; r < 8; r++) send_round(0);
    finish_streams(1);
    drain("prepared_mode_change");
    src_basis[0] = 2'b10;
    for (int r = 0; r < 3; r++) send_round(0);
    wait_events();
    pending_cfg[0] = make_cfg(1, 5, 0, 0, 0);
    for (int r = 0; r < 4; r++) send_round(0);
    wait_events();
    src_open[0] = 0;
    for (int r = 0; r < 14; r++) send_round(0);
    finish_streams(1);
    drain("prepared_distance_change");

    // Erasure ring overflow on an erasure that only the prepared type takes. With lane X held, a
    // stream leaves ERING_CAP - 4 erasures in the ring, and round 0 of the next, prepared, stream
    // brings two flags of its own and then reference flags of Z only.
    erasure_rate = 0;
    src_basis[3] = '0;
    lane_hold[TYPE_X] = 1;
    send_round(3);
    for (int r = 0; r < (ERING_CAP - 4) / 4; r++) begin
      src_own = '{4 * (r % 16), 4 * (r % 16) + 1, 4 * (r % 16) + 2, 4 * (r % 16) + 3};
      src_ref.delete();
      src_listed = 1;
      send_round(3, r == (ERING_CAP - 4) / 4 - 1, 0, 0);
    end
    src_basis[3] = 2'b10;
    send_round(3);
    src_own = '{0, 1};
    src_ref = '{2, 3, 4, 5, 6, 7};
    src_listed = 1;
    send_round(3, 0, 0, 0);
    for (int r = 0; r < 6; r++) send_round(3, 0, 0, 0);
    wait_cycles(3000);
    lane_hold[TYPE_X] = 0;
    for (int r = 0; r < 10; r++) send_round(3);
    finish_streams(NUM_PATCHES);
    drain("prepared_overflow");

    $display(
        "jobs %0d loads %0d discards %0d flushes %0d late closes %0d folds %0d resyncs %0d overflows %0d cancels %0d stamps %0d",
        checked_jobs, checked_loads, discard_jobs, flush_jobs, deferred_closes, folds, resyncs,
        overflows, merges_cancelled, stamped_windows);
    $display("cuts carried across a resynchronisation %0d, round-0 loads left unchecked %0d",
             carried_cuts, unchecked_loads);
    $display(
        "lost rounds %0d in %0d pulses (%0d into a closed stream), dropped rounds %0d (%0d with a gap)",
        lost_rounds, lost_pulses, lost_closed, dropped_rounds, dropped_gaps);
    $display(
        "prepared: closed bottoms %0d in flushes %0d (%0d with an open top), split erasure rounds %0d, one-type erasures loaded %0d skipped %0d overflowed %0d",
        prepared_bottoms, prepared_flushes, prepared_open_flushes, split_erasure_rounds,
        one_type_loads, one_type_skips, one_type_overflows);
    if (errors == 0 && discard_jobs > 0 && folds > 0 && flush_jobs > 0 && stamped_windows > 0 &&
        carried_cuts > 0 &&
        deferred_closes == 3 &&
        prepared_bottoms > 0 && prepared_open_flushes > 0 && split_erasure_rounds > 0 &&
        one_type_loads > 0 && one_type_skips > 0 && one_type_overflows > 0 &&
        lost_pulses > 0 && lost_closed > 0 && dropped_rounds > 0 && dropped_gaps > 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1);
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > CYCLE_LIMIT) begin
      $display("TEST FAILED (watchdog at cycle %0d)", cycle);
      $fatal(1);
    end
  end

endmodule
