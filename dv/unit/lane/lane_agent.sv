module lane_agent
  import rk_pkg::*;
  import rk_ref_decoder_pkg::*;
  import lane_tb_pkg::*;
#(
    parameter stype_e TYPE = TYPE_X
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_gated
);

  localparam int HANG_LIMIT = 20000;
  localparam int READY_LIMIT = 10000;
  localparam int FIGURE_LIMIT = 8192;

  // DUT PORTS
  logic job_valid;
  logic job_ready;
  job_t job;
  logic load_valid;
  logic load_ready;
  load_t load;
  logic commit_valid;
  logic commit_ready;
  commit_t commit;
  logic cut_valid;
  logic cut_ready;
  cut_t cut;
  logic wt_rd_en;
  logic [WT_ADDR_W-1:0] wt_rd_addr;
  logic [RAM_DATA_W-1:0] wt_rd_data;
  logic wt_apply_req;
  patch_t wt_apply_patch;
  seq_t wt_apply_seq;
  logic wt_apply_done;
  dist_mask_t wt_uniform;
  logic job_start;
  window_id_t job_id;
  stamp_t job_close_time;
  logic budget_run;
  logic commit_start;
  window_id_t commit_id;
  window_id_t commit_starts[$];  // commit starts whose header has not left
  logic overrun;
  logic lane_ready;
  logic ev_escalation;
  logic ev_overrun;
  logic busy;
  logic pre_busy;
  logic engine_busy;
  logic engine_wake;
  logic peel_busy;
  logic peel_wake;

  // UNIT ENABLES
  // Each enable follows a wake or busy by one cycle, as the power controller does. The lane gates its
  // clocks with them, and readies and event outputs are masked with them the way the top masks them.
  logic pre_en_r;
  logic engine_en_r;
  logic peel_en_r;

  always_ff @(posedge i_clk) begin
    pre_en_r <= !i_gated || !i_rst_n || job_valid || load_valid || pre_busy;
    engine_en_r <= !i_gated || !i_rst_n || engine_busy || engine_wake;
    peel_en_r <= !i_gated || !i_rst_n || peel_busy || peel_wake;
  end

  rk_decode_lane #(
      .TYPE(TYPE)
  ) u_lane (
      .i_clk           (i_clk),
      .i_pre_en        (pre_en_r),
      .i_engine_en     (engine_en_r),
      .i_peel_en       (peel_en_r),
      .i_rst_n         (i_rst_n),
      .i_job_valid     (job_valid),
      .o_job_ready     (job_ready),
      .i_job           (job),
      .i_load_valid    (load_valid),
      .o_load_ready    (load_ready),
      .i_load          (load),
      .o_commit_valid  (commit_valid),
      .i_commit_ready  (commit_ready),
      .o_commit        (commit),
      .o_cut_valid     (cut_valid),
      .i_cut_ready     (cut_ready),
      .o_cut           (cut),
      .o_wt_rd_en      (wt_rd_en),
      .o_wt_rd_addr    (wt_rd_addr),
      .i_wt_rd_data    (wt_rd_data),
      .o_wt_apply_req  (wt_apply_req),
      .o_wt_apply_patch(wt_apply_patch),
      .o_wt_apply_seq  (wt_apply_seq),
      .i_wt_apply_done (wt_apply_done),
      .i_wt_uniform    (wt_uniform),
      .o_job_start     (job_start),
      .o_job_id        (job_id),
      .o_job_close_time(job_close_time),
      .o_budget_run    (budget_run),
      .o_touched       (),
      .i_overrun       (overrun),
      .o_commit_start  (commit_start),
      .o_commit_id     (commit_id),
      .o_ready         (lane_ready),
      .o_ev_escalation (ev_escalation),
      .o_ev_overrun    (ev_overrun),
      .o_pre_busy      (pre_busy),
      .o_engine_busy   (engine_busy),
      .o_engine_wake   (engine_wake),
      .o_peel_busy     (peel_busy),
      .o_peel_wake     (peel_wake)
  );

  assign busy = pre_busy || engine_busy || peel_busy;

  // Transfers as the rest of the block sees them. The weight reads, the budget and the event
  // pulses belong to the growth engine's clock.
  wire clocked = pre_en_r;
  wire engine_clocked = engine_en_r;
  wire job_fire = job_valid && job_ready && clocked;
  wire load_fire = load_valid && load_ready && clocked;
  wire commit_fire = commit_valid && commit_ready && clocked;
  wire cut_fire = cut_valid && cut_ready && clocked;

  // STATE SHARED WITH THE TEST
  lane_case pending[$];
  lane_case current;
  int cycle = 0;
  int errors = 0;
  int checked = 0;
  int aborted = 0;
  int failed_windows = 0;
  int discarded_windows = 0;
  int overflow_windows = 0;
  int enabled_cycles = 0;
  int slowest_cycles = 0;
  string slowest_text = "";
  string failures[$];

  // Figures of measured windows
  int figure_count = 0;
  int grow_cycles[FIGURE_LIMIT];
  int peel_cycles[FIGURE_LIMIT];
  int clear_cycles[FIGURE_LIMIT];
  int window_cycles[FIGURE_LIMIT];
  int visits[FIGURE_LIMIT];
  int unions[FIGURE_LIMIT];
  int nodes[FIGURE_LIMIT];
  int steps[FIGURE_LIMIT];
  int loads[FIGURE_LIMIT];

  function automatic void fail(string what);
    string text = $sformatf("type %s cycle %0d: %s", TYPE == TYPE_X ? "X" : "Z", cycle, what);
    errors++;
    if (errors <= 40) $display("ERROR %s", text);
    failures.push_back(text);
  endfunction

  function automatic string case_text(lane_case lc);
    return $sformatf(
        "%s d=%0d W=%0d C=%0d top=%0d bottom=%0d single=%0d defects %s erasures %s",
        lc.name,
        lc.window.distance,
        lc.window.length,
        lc.window.commit_len,
        lc.window.top_open,
        lc.window.bottom_open,
        lc.window.single_round,
        set_text(
            lc.window.defects
        ),
        toggle_text(
            lc.window.erasures
        )
    );
  endfunction

  // WEIGHT TABLE MODEL
  int table_space[NUM_PATCHES][256];
  int table_time[NUM_PATCHES][128];
  bit applying = 0;

  initial begin
    foreach (table_space[p, k]) table_space[p][k] = WEIGHT_DEFAULT;
    foreach (table_time[p, k]) table_time[p][k] = WEIGHT_DEFAULT;
  end

  function automatic int space_weight(int patch, int r, int c);
    if (!rk_ref_qubit_exists(15, r, c)) return $urandom_range(7, 1);
    return table_space[patch][r*16+c];
  endfunction

  // Word {patch, i, jj[2]}, slot jj[1:0] holds {time_w, mm, mp, pm, pp} with pp lowest
  function automatic logic [RAM_DATA_W-1:0] table_word(int addr);
    logic [RAM_DATA_W-1:0] word = {$urandom, $urandom};
    int patch = addr >> 5;
    int i = (addr >> 1) & 15;
    for (int slot = 0; slot < 4; slot++) begin
      int jj = (addr & 1) * 4 + slot;
      int j = rk_ref_stab_j(TYPE, i, jj);
      logic [14:0] fields;
      fields[2:0] = 3'(space_weight(patch, i, j));
      fields[5:3] = 3'(space_weight(patch, i, j - 1));
      fields[8:6] = 3'(space_weight(patch, i - 1, j));
      fields[11:9] = 3'(space_weight(patch, i - 1, j - 1));
      fields[14:12] = 3'(table_time[patch][i*8+jj]);
      word[15*slot+:15] = fields;
    end
    return word;
  endfunction

  always @(posedge i_clk) begin
    if (wt_rd_en) begin
      if (applying && engine_clocked) fail("engine weight read during the apply handshake");
      wt_rd_data <= applying ? {$urandom, $urandom} : table_word(int'(wt_rd_addr));
    end
  end

  // CYCLE COUNT AND RESET
  int since_reset = 0;
  int last_progress = 0;

  int reset_cycles = 0;  // reset edges the lane has seen
  int scrub_cycles = -1;  // reset release to o_ready, last reset

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (engine_clocked) enabled_cycles <= enabled_cycles + 1;
    if (!i_rst_n) begin
      since_reset <= 0;
      if (clocked) reset_cycles <= reset_cycles + 1;
    end else begin
      since_reset  <= since_reset + 1;
      reset_cycles <= 0;
      if (since_reset == 0) scrub_cycles <= -1;
      else if (lane_ready && scrub_cycles < 0) scrub_cycles <= since_reset;
    end
  end

  // JOB DRIVER
  int accept_cycle;
  int header_cycle;
  int done_cycle;
  int starts_seen = 0;
  int accepts_seen = 0;
  int wait_ready_from = -1;
  int measure_last = 0;
  int idle_count = 0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      // The next job is held valid through reset to test the first cycle after it.
      job_valid <= pending.size() > 0;
      if (pending.size() > 0) job <= pending[0].job;
      if (current != null) begin
        aborted++;
        current = null;
      end
      wait_ready_from <= -1;
      starts_seen <= 0;
      accepts_seen <= 0;
      commit_starts.delete();
      if (job_ready && reset_cycles > 0) fail("o_job_ready high in reset");
      if (load_ready && reset_cycles > 0) fail("o_load_ready high in reset");
    end else begin
      if (job_start && engine_clocked) begin
        starts_seen <= starts_seen + 1;
        if (job_close_time != job.close_time) fail("o_job_close_time differs from the job");
        if (job_id != '{patch: job.patch, seq: job.seq}) fail("o_job_id differs from the job");
      end
      if (commit_start && clocked) commit_starts.push_back(commit_id);
      if (job_ready && !lane_ready) fail("o_job_ready before o_ready");

      // clear time of the previous window
      if (wait_ready_from >= 0 && job_ready) begin
        if (measure_last && figure_count > 0) begin
          clear_cycles[figure_count-1]  = cycle - wait_ready_from;
          window_cycles[figure_count-1] = cycle - accept_cycle;
        end
        wait_ready_from <= -1;
      end

      if (job_fire) begin
        if (current != null) fail($sformatf("job accepted while %s is in flight", current.name));
        current = pending.pop_front();
        accept_cycle = cycle;
        accepts_seen  <= accepts_seen + 1;
        last_progress <= cycle;
        start_job(current);
        job_valid <= 0;
      end else if (!job_valid && current == null && pending.size() > 0) begin
        if (idle_count >= pending[0].idle_before) begin
          job_valid <= 1;
          job <= pending[0].job;
          idle_count <= 0;
        end else begin
          idle_count <= idle_count + 1;
        end
      end
    end
  end

  // LOAD DRIVER
  load_t entries[$];
  bit loading = 0;
  bit applied = 0;

  function automatic void start_job(lane_case lc);
    load_t entry;
    entries.delete();
    if (!lc.job.discard) begin
      foreach (lc.window.defects[k]) begin
        entry = '0;
        entry.kind = LOAD_DEFECT;
        entry.t = wround_t'(lc.window.defects[k] >> 7);
        entry.a = 4'((lc.window.defects[k] >> 3) & 15);
        entry.b = 4'(lc.window.defects[k] & 7);
        entries.push_back(entry);
      end
      foreach (lc.window.erasures[k]) begin
        entry = '0;
        entry.kind = LOAD_ERASURE;
        entry.t = wround_t'(lc.window.erasures[k] >> 8);
        entry.a = 4'((lc.window.erasures[k] >> 4) & 15);
        entry.b = 4'(lc.window.erasures[k] & 15);
        entries.push_back(entry);
      end
    end
    entry = '0;
    entry.kind = LOAD_END;
    entries.push_back(entry);
    loading = 1;
    applied = 0;
    overrun_seen = 0;
    escalations = 0;
    overrun_events = 0;
    applies = 0;
    commit_state = 0;
    cut_state = 0;
    got_toggles.delete();
    got_cut.delete();
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_valid <= 0;
      loading = 0;
    end else begin
      if (load_fire) begin
        if (!applied && current != null && !current.job.discard)
          fail("load entry taken before the weights were applied");
        // With the predecoder on, the array takes the load before the engine starts the window.
        if (!budget_run && !(current != null && current.job.predecoder_en))
          fail("load entry taken while o_budget_run is low");
        void'(entries.pop_front());
        if (entries.size() == 0) loading = 0;
        last_progress <= cycle;
      end
      if (loading && entries.size() > 0 && current != null) begin
        if (load_valid && !load_fire) begin
          load_valid <= 1;
        end else begin
          load_valid <= ($urandom_range(99) >= current.load_gap_pct);
          load <= entries[0];
        end
      end else begin
        load_valid <= 0;
      end
    end
  end

  // WEIGHT APPLY RESPONDER
  int apply_wait = 0;
  int applies = 0;
  bit apply_pulsed = 0;

  // Bit k: every space and time weight of the table that exists at d = 3 + 2k is the same
  function automatic dist_mask_t uniform_mask(int patch);
    dist_mask_t mask = '0;
    for (int k = 0; k < NUM_DIST_CLASSES; k++) begin
      int d = DIST_MIN + 2 * k;
      int first = -1;
      bit same = 1;
      for (int r = 0; r < d; r++) begin
        for (int c = 0; c < d; c++) begin
          if (!rk_ref_qubit_exists(d, r, c)) continue;
          if (first < 0) first = table_space[patch][r*16+c];
          else if (table_space[patch][r*16+c] != first) same = 0;
        end
      end
      for (int stab = 0; stab < 128; stab++) begin
        if (!rk_ref_stab_exists(TYPE, d, stab)) continue;
        if (table_time[patch][stab] != first) same = 0;
      end
      mask[k] = same;
    end
    return mask;
  endfunction

  // The uniform mask is random outside the done cycle, where it is not valid.
  always @(posedge i_clk) begin
    wt_apply_done <= 0;
    wt_uniform <= dist_mask_t'($urandom);
    if (!i_rst_n) begin
      applying = 0;
      apply_pulsed <= 0;
    end else if (applying) begin
      if (!wt_apply_req) fail("o_wt_apply_req dropped before i_wt_apply_done");
      if (apply_wait > 0) begin
        apply_wait <= apply_wait - 1;
      end else begin
        table_space[current.job.patch] = current.window.weight_space;
        table_time[current.job.patch] = current.window.weight_time;
        applying = 0;
        applied = 1;
        wt_apply_done <= 1;
        wt_uniform <= uniform_mask(current.job.patch);
        apply_pulsed  <= 1;
      end
    end else if (wt_apply_req && clocked && !apply_pulsed) begin
      if (current == null) begin
        fail("o_wt_apply_req with no job");
      end else begin
        if (wt_apply_patch != current.job.patch || wt_apply_seq != current.job.seq)
          fail($sformatf(
               "apply request for patch %0d seq %0d, job is patch %0d seq %0d",
               wt_apply_patch,
               wt_apply_seq,
               current.job.patch,
               current.job.seq
               ));
        applies++;
        applying = 1;
        apply_wait <= current.apply_delay - 1;
      end
    end else begin
      apply_pulsed <= 0;
    end
  end

  // BUDGET MODEL
  int budget_count = 0;
  bit overrun_seen = 0;

  always @(posedge i_clk) begin
    if (!i_rst_n || current == null) begin
      overrun <= 0;
      budget_count <= 0;
    end else begin
      if (overrun && budget_run && engine_clocked) overrun_seen = 1;
      if (budget_run && engine_clocked) budget_count <= budget_count + 1;
      case (current.overrun_mode)
        OVERRUN_BUDGET: overrun <= budget_count + 1 > current.budget;
        OVERRUN_FORCE: overrun <= cycle + 1 - accept_cycle >= current.overrun_at;
        default: overrun <= 0;
      endcase
    end
  end

  // EVENTS AND BUSY
  int escalations = 0;
  int overrun_events = 0;

  always @(posedge i_clk) begin
    if (i_rst_n && since_reset > 1) begin
      if (ev_escalation && engine_clocked) escalations++;
      if (ev_overrun && engine_clocked) overrun_events++;
      if ((ev_escalation || ev_overrun) && !busy) fail("event pulse while o_busy is low");
      if ((commit_valid || cut_valid || wt_apply_req) && !busy)
        fail("output pending while o_busy is low");
      if (!job_ready && !busy) fail("o_job_ready and o_busy both low");
      if (!lane_ready && since_reset > READY_LIMIT) begin
        $display("TEST FAILED tb_decode_lane: o_ready low %0d cycles after reset", READY_LIMIT);
        $fatal(1);
      end
      if (current != null && cycle - last_progress > HANG_LIMIT) begin
        fail($sformatf("no progress for %0d cycles on %s", HANG_LIMIT, case_text(current)));
        $display("TEST FAILED tb_decode_lane: lane hangs");
        $fatal(1);
      end
    end
  end

  // COMMIT AND CUT MONITORS
  int commit_state = 0;  // 0 header next, 1 toggles, 2 ended
  int cut_state = 0;  // 0 toggles, 1 done
  int got_toggles[$];
  int got_cut[$];
  status_e header_status;
  status_e cut_status;
  bit commit_stalled = 0;
  bit cut_stalled = 0;
  commit_t commit_held;
  cut_t cut_held;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_ready <= 0;
      cut_ready <= 0;
      commit_stalled <= 0;
      cut_stalled <= 0;
      if ((commit_valid || cut_valid) && reset_cycles > 0) fail("output valid in reset");
    end else begin
      // handshake stability
      if (commit_stalled && (!commit_valid || commit != commit_held))
        fail("o_commit changed or dropped while stalled");
      if (cut_stalled && (!cut_valid || cut != cut_held))
        fail("o_cut changed or dropped while stalled");
      commit_stalled <= commit_valid && clocked && !commit_fire;
      cut_stalled <= cut_valid && clocked && !cut_fire;
      commit_held <= commit;
      cut_held <= cut;

      if (commit_fire) take_commit(commit);
      if (cut_fire) take_cut(cut);
      if (current != null && commit_state == 2 && cut_state == 1) finish_job();

      commit_ready <= (current == null) || ($urandom_range(99) < current.commit_ready_pct);
      cut_ready <= (current == null) || ($urandom_range(99) < current.cut_ready_pct);
    end
  end

  function automatic void take_commit(commit_t word);
    last_progress <= cycle;
    if (current == null) begin
      fail($sformatf("commit word %0d with no job", word.kind));
      return;
    end
    case (commit_state)
      0: begin
        if (word.kind != COMMIT_HEADER) begin
          fail($sformatf("commit stream starts with kind %0d", word.kind));
          return;
        end
        header_cycle  = cycle;
        header_status = word.status;
        if (budget_run) fail("o_budget_run still high at COMMIT_HEADER");
        if (commit_starts.size() == 0) fail("COMMIT_HEADER without a commit start");
        else if (commit_starts.pop_front() != '{patch: word.patch, seq: word.seq})
          fail("o_commit_id differs from the header");
        if (word.patch != current.job.patch || word.seq != current.job.seq ||
            word.first_round != current.job.first_round ||
            word.commit_len != current.job.commit_len || word.flush != current.job.flush ||
            word.close_time != current.job.close_time)
          fail($sformatf(
               "header patch %0d seq %0d first %0d C %0d flush %0d close %0d, job %0d %0d %0d %0d %0d %0d",
               word.patch,
               word.seq,
               word.first_round,
               word.commit_len,
               word.flush,
               word.close_time,
               current.job.patch,
               current.job.seq,
               current.job.first_round,
               current.job.commit_len,
               current.job.flush,
               current.job.close_time
               ));
        commit_state = 1;
      end
      1: begin
        if (word.kind == COMMIT_TOGGLE) begin
          got_toggles.push_back(int'(word.t) * 256 + int'(word.qubit));
        end else if (word.kind == COMMIT_END) begin
          commit_state = 2;
          done_cycle   = cycle;
        end else begin
          fail($sformatf("commit kind %0d inside a packet", word.kind));
        end
      end
      default: fail("commit word after COMMIT_END");
    endcase
  endfunction

  function automatic void take_cut(cut_t word);
    last_progress <= cycle;
    if (current == null) begin
      fail("cut word with no job");
      return;
    end
    if (cut_state != 0) begin
      fail("cut word after CUT_DONE");
    end else if (word.kind == CUT_TOGGLE) begin
      got_cut.push_back(int'(word.stab));
    end else begin
      cut_state  = 1;
      cut_status = word.status;
      if (commit_state != 2 || cycle > done_cycle) done_cycle = cycle;
    end
  endfunction

  // WINDOW CHECK
  function automatic void finish_job();
    lane_case lc = current;
    rk_ref_result expected_result = lc.expected;
    status_e want;
    int got_toggles_sorted[$] = got_toggles;
    int got_cut_sorted[$] = got_cut;
    bit list_overflow = expected_result.max_frontier > 1024 || expected_result.max_fusion > 512;
    bit list_edge = expected_result.max_frontier == 1024 || expected_result.max_fusion == 512;
    got_toggles_sorted.sort();
    got_cut_sorted.sort();
    checked++;

    if (list_overflow && !lc.job.discard) overflow_windows++;
    if (lc.job.discard) want = STATUS_DISCARDED;
    else if (overrun_seen || list_overflow) want = STATUS_FAILED;
    else want = STATUS_OK;

    if (expected_result.check_errors != 0)
      fail($sformatf("reference checks failed on %s", case_text(lc)));
    if (header_status != cut_status)
      fail($sformatf("header status %0d, cut status %0d on %s", header_status, cut_status, lc.name
           ));
    if (header_status != want && !(list_edge && header_status == STATUS_FAILED)) begin
      fail($sformatf(
           "status %0d, expected %0d (overrun seen %0d) on %s",
           header_status,
           want,
           overrun_seen,
           case_text(
               lc
           )
           ));
    end else if (header_status == STATUS_OK) begin
      if (got_toggles_sorted != expected_result.toggles)
        fail($sformatf(
             "toggles %s, expected %s on %s",
             toggle_text(
                 got_toggles_sorted
             ),
             toggle_text(
                 expected_result.toggles
             ),
             case_text(
                 lc
             )
             ));
      if (got_cut_sorted != expected_result.cut)
        fail($sformatf(
             "cut %s, expected %s on %s",
             set_text(
                 got_cut_sorted
             ),
             set_text(
                 expected_result.cut
             ),
             case_text(
                 lc
             )
             ));
      if (escalations != lc.window.defects.size())
        fail($sformatf(
             "%0d escalation pulses for %0d defects on %s",
             escalations,
             lc.window.defects.size(),
             lc.name
             ));
      if (overrun_events != 0) fail($sformatf("overrun pulse on a good window %s", lc.name));
    end else begin
      if (got_toggles.size() != 0 || got_cut.size() != 0)
        fail($sformatf(
             "%0d toggles and %0d cut toggles on a window with status %0d (%s)",
             got_toggles.size(),
             got_cut.size(),
             header_status,
             lc.name
             ));
      if (header_status == STATUS_FAILED && overrun_events != 1)
        fail($sformatf("%0d overrun pulses on failed window %s", overrun_events, lc.name));
    end
    if (header_status == STATUS_FAILED) failed_windows++;
    if (header_status == STATUS_DISCARDED) discarded_windows++;
    if (!lc.job.discard && applies != 1)
      fail($sformatf("%0d apply requests for %s", applies, lc.name));
    if (starts_seen != accepts_seen)
      fail($sformatf("%0d o_job_start pulses for %0d jobs", starts_seen, accepts_seen));

    measure_last = lc.measure && header_status == STATUS_OK;
    if (measure_last && lc.name.substr(
            0, 1
        ) == "p=" && done_cycle - accept_cycle > slowest_cycles) begin
      slowest_cycles = done_cycle - accept_cycle;
      slowest_text = $sformatf(
          "%s: accept to header %0d, header to done %0d, work %0d visits %0d unions %0d nodes %0d steps",
          case_text(
              lc
          ),
          header_cycle - accept_cycle,
          done_cycle - header_cycle,
          expected_result.frontier_visits,
          expected_result.unions,
          expected_result.cluster_nodes,
          expected_result.growth_steps
      );
    end
    if (measure_last && figure_count < FIGURE_LIMIT) begin
      grow_cycles[figure_count] = header_cycle - accept_cycle;
      peel_cycles[figure_count] = done_cycle - header_cycle;
      clear_cycles[figure_count] = -1;
      window_cycles[figure_count] = -1;
      visits[figure_count] = expected_result.frontier_visits;
      unions[figure_count] = expected_result.unions;
      nodes[figure_count] = expected_result.cluster_nodes;
      steps[figure_count] = expected_result.growth_steps;
      loads[figure_count] = lc.window.defects.size() + lc.window.erasures.size();
      figure_count++;
    end
    wait_ready_from <= cycle;
    current = null;
  endfunction

  function automatic bit idle();
    return current == null && pending.size() == 0 && !job_valid;
  endfunction

endmodule
