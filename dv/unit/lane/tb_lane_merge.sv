// Unit testbench of the lane commit merge.
module tb_lane_merge;
  import rk_pkg::*;

  localparam int JOBS = 3000;
  localparam int WATCHDOG = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #5 clk = !clk;

  // DUT
  logic order_valid = 1'b0;
  logic order_ready;
  pre_order_t order;
  logic corr_valid = 1'b0;
  logic corr_ready;
  pre_corr_t corr;
  logic peel_commit_valid = 1'b0;
  logic peel_commit_ready;
  commit_t peel_commit;
  logic peel_cut_valid = 1'b0;
  logic peel_cut_ready;
  cut_t peel_cut;
  logic commit_valid;
  logic commit_ready = 1'b0;
  commit_t commit;
  logic cut_valid;
  logic cut_ready = 1'b0;
  cut_t cut;
  logic busy;

  rk_lane_merge u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_order_valid      (order_valid),
      .o_order_ready      (order_ready),
      .i_order            (order),
      .i_corr_valid       (corr_valid),
      .o_corr_ready       (corr_ready),
      .i_corr             (corr),
      .i_peel_commit_valid(peel_commit_valid),
      .o_peel_commit_ready(peel_commit_ready),
      .i_peel_commit      (peel_commit),
      .i_peel_cut_valid   (peel_cut_valid),
      .o_peel_cut_ready   (peel_cut_ready),
      .i_peel_cut         (peel_cut),
      .o_commit_valid     (commit_valid),
      .i_commit_ready     (commit_ready),
      .o_commit           (commit),
      .o_cut_valid        (cut_valid),
      .i_cut_ready        (cut_ready),
      .o_cut              (cut),
      .o_busy             (busy)
  );

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  // JOB PLAN
  // Every job is drawn up front. Each source queue below then plays its own part of it.
  typedef struct {
    job_t job;
    bit engine;
    status_e status;
    int peel_toggles[$];
    int peel_cuts[$];
    pre_corr_t corrs[$];
  } plan_t;

  plan_t plans[$];
  pre_order_t order_queue[$];
  pre_corr_t corr_queue[$];
  commit_t peel_commit_queue[$];
  cut_t peel_cut_queue[$];

  function automatic commit_t word(job_t job, commit_kind_e kind, status_e status, int toggle);
    commit_t w = '0;
    w.kind = kind;
    w.patch = job.patch;
    w.seq = job.seq;
    w.first_round = job.first_round;
    w.commit_len = job.commit_len;
    w.status = status;
    w.flush = job.flush;
    w.close_time = job.close_time;
    if (kind == COMMIT_TOGGLE) begin
      w.t = wround_t'(toggle >> 8);
      w.qubit = qubit_t'(toggle);
    end
    return w;
  endfunction

  function automatic void draw_jobs();
    for (int k = 0; k < JOBS; k++) begin
      plan_t p;
      int pick = $urandom_range(99);
      p.job = '0;
      p.job.patch = patch_t'($urandom);
      p.job.seq = seq_t'(k);
      p.job.first_round = round_t'($urandom);
      p.job.commit_len = 5'($urandom_range(15, 1));
      p.job.flush = 1'($urandom);
      p.job.close_time = stamp_t'($urandom);
      p.job.discard = (pick < 5);
      p.engine = p.job.discard || (pick >= 40);
      if (p.job.discard) p.status = STATUS_DISCARDED;
      else if (p.engine && pick >= 90) p.status = STATUS_FAILED;
      else p.status = STATUS_OK;
      if (p.engine && p.status == STATUS_OK) begin
        repeat ($urandom_range(6)) p.peel_toggles.push_back($urandom_range(32'h1dff));
        repeat ($urandom_range(3)) p.peel_cuts.push_back($urandom_range(127));
      end
      if (!p.job.discard) begin
        repeat ($urandom_range(
            5
        )) begin
          pre_corr_t c = '0;
          c.kind = $urandom_range(2) == 0 ? PRE_CUT : PRE_TOGGLE;
          c.t = wround_t'($urandom_range(29));
          c.qubit = qubit_t'($urandom);
          c.stab = stab_t'($urandom);
          p.corrs.push_back(c);
        end
      end
      begin
        pre_corr_t c = '0;
        c.kind = PRE_END;
        p.corrs.push_back(c);
      end
      plans.push_back(p);
      order_queue.push_back('{job: p.job, engine: p.engine});
      foreach (p.corrs[n]) corr_queue.push_back(p.corrs[n]);
      if (p.engine) begin
        peel_commit_queue.push_back(word(p.job, COMMIT_HEADER, p.status, 0));
        foreach (p.peel_toggles[n])
        peel_commit_queue.push_back(word(p.job, COMMIT_TOGGLE, p.status, p.peel_toggles[n]));
        peel_commit_queue.push_back(word(p.job, COMMIT_END, p.status, 0));
        foreach (p.peel_cuts[n])
        peel_cut_queue.push_back('{kind: CUT_TOGGLE, stab: stab_t'(p.peel_cuts[n]),
                                 status: p.status});
        peel_cut_queue.push_back('{kind: CUT_DONE, stab: '0, status: p.status});
      end
    end
  endfunction

  // SOURCES
  always @(posedge clk) begin
    if (!rst_n) begin
      order_valid <= 1'b0;
      corr_valid <= 1'b0;
      peel_commit_valid <= 1'b0;
      peel_cut_valid <= 1'b0;
    end else begin
      if (order_valid && order_ready) void'(order_queue.pop_front());
      if (corr_valid && corr_ready) void'(corr_queue.pop_front());
      if (peel_commit_valid && peel_commit_ready) void'(peel_commit_queue.pop_front());
      if (peel_cut_valid && peel_cut_ready) void'(peel_cut_queue.pop_front());

      if (!(order_valid && !order_ready)) begin
        order_valid <= order_queue.size() > 0 && $urandom_range(3) != 0;
        if (order_queue.size() > 0) order <= order_queue[0];
      end
      if (!(corr_valid && !corr_ready)) begin
        corr_valid <= corr_queue.size() > 0 && $urandom_range(3) != 0;
        if (corr_queue.size() > 0) corr <= corr_queue[0];
      end
      if (!(peel_commit_valid && !peel_commit_ready)) begin
        peel_commit_valid <= peel_commit_queue.size() > 0 && $urandom_range(2) != 0;
        if (peel_commit_queue.size() > 0) peel_commit <= peel_commit_queue[0];
      end
      if (!(peel_cut_valid && !peel_cut_ready)) begin
        peel_cut_valid <= peel_cut_queue.size() > 0 && $urandom_range(2) != 0;
        if (peel_cut_queue.size() > 0) peel_cut <= peel_cut_queue[0];
      end
      commit_ready <= $urandom_range(99) < 70;
      cut_ready <= $urandom_range(99) < 70;
    end
  end

  // CHECKER
  int commit_job = 0;
  int cut_job = 0;
  int commit_state = 0;  // 0 header, 1 peeler toggles, 2 predecoder toggles
  int got_toggles[$];
  int got_cuts[$];
  commit_t held_commit;
  cut_t held_cut;
  bit commit_stalled = 0;
  bit cut_stalled = 0;
  int own_jobs = 0;
  int dropped_jobs = 0;

  function automatic int toggle_key(commit_t w);
    return int'(w.t) * 256 + int'(w.qubit);
  endfunction

  function automatic void check_commit(commit_t w);
    plan_t p;
    commit_t want;
    bit keep;
    int expected[$];
    if (commit_job >= plans.size()) begin
      fail("commit word after the last job");
      return;
    end
    p = plans[commit_job];
    keep = (p.status == STATUS_OK);
    case (w.kind)
      COMMIT_HEADER: begin
        want = word(p.job, COMMIT_HEADER, p.status, 0);
        if (commit_state != 0) fail("header inside a packet");
        if (w != want) fail($sformatf("job %0d header %p, expected %p", commit_job, w, want));
        commit_state = 1;
        got_toggles.delete();
      end
      COMMIT_TOGGLE: begin
        if (commit_state == 0) fail("toggle before the header");
        if (w.patch != p.job.patch || w.seq != p.job.seq || w.status != STATUS_OK)
          fail($sformatf(
               "job %0d toggle carries patch %0d seq %0d status %0d",
               commit_job,
               w.patch,
               w.seq,
               w.status
               ));
        got_toggles.push_back(toggle_key(w));
      end
      default: begin
        want = word(p.job, COMMIT_END, p.status, 0);
        if (commit_state == 0) fail("END before the header");
        if (w != want) fail($sformatf("job %0d END %p, expected %p", commit_job, w, want));
        // Engine toggles come first, then the predecoder's, each in its own order
        foreach (p.peel_toggles[n]) expected.push_back(p.peel_toggles[n]);
        if (keep) begin
          foreach (p.corrs[n]) begin
            if (p.corrs[n].kind == PRE_TOGGLE)
              expected.push_back(int'(p.corrs[n].t) * 256 + int'(p.corrs[n].qubit));
          end
        end
        if (got_toggles != expected)
          fail($sformatf("job %0d toggles %p, expected %p", commit_job, got_toggles, expected));
        if (!p.engine) own_jobs++;
        if (!keep && p.corrs.size() > 1) dropped_jobs++;
        commit_state = 0;
        commit_job++;
      end
    endcase
  endfunction

  function automatic void check_cut(cut_t w);
    plan_t p;
    int expected[$];
    int got_sorted[$];
    if (cut_job >= plans.size()) begin
      fail("cut word after the last job");
      return;
    end
    p = plans[cut_job];
    if (w.kind == CUT_TOGGLE) begin
      if (w.status != STATUS_OK)
        fail($sformatf("job %0d cut toggle with status %0d", cut_job, w.status));
      got_cuts.push_back(int'(w.stab));
      return;
    end
    if (w.status != p.status)
      fail($sformatf("job %0d CUT_DONE status %0d, expected %0d", cut_job, w.status, p.status));
    // Cut toggles of both sources precede the done, in any order
    foreach (p.peel_cuts[n]) expected.push_back(p.peel_cuts[n]);
    if (p.status == STATUS_OK) begin
      foreach (p.corrs[n])
      if (p.corrs[n].kind == PRE_CUT) expected.push_back(int'(p.corrs[n].stab));
    end
    expected.sort();
    got_sorted = got_cuts;
    got_sorted.sort();
    if (got_sorted != expected)
      fail($sformatf("job %0d cut toggles %p, expected %p", cut_job, got_sorted, expected));
    got_cuts.delete();
    cut_job++;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("TEST FAILED tb_lane_merge: watchdog, %0d packets and %0d dones of %0d", commit_job,
               cut_job, JOBS);
      $fatal(1);
    end
    if (rst_n) begin
      if (commit_stalled && (!commit_valid || commit != held_commit))
        fail("o_commit changed or dropped while stalled");
      if (cut_stalled && (!cut_valid || cut != held_cut))
        fail("o_cut changed or dropped while stalled");
      commit_stalled <= commit_valid && !commit_ready;
      cut_stalled <= cut_valid && !cut_ready;
      held_commit <= commit;
      held_cut <= cut;
      if (commit_valid && commit_ready) check_commit(commit);
      if (cut_valid && cut_ready) check_cut(cut);
      if ((commit_valid || cut_valid) && !busy) fail("output pending while o_busy is low");
    end
  end

  initial begin
    process::self().srandom(20251220);
    draw_jobs();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait (commit_job == JOBS && cut_job == JOBS);
    repeat (10) @(posedge clk);
    if (busy) fail("o_busy high after the last job");
    if (order_queue.size() || corr_queue.size() || peel_commit_queue.size() || peel_cut_queue.size())
      fail("input words left over");
    $display("jobs %0d, committed by the merge alone %0d, failed with corrections dropped %0d",
             JOBS, own_jobs, dropped_jobs);
    if (own_jobs == 0 || dropped_jobs == 0) fail("coverage goal missed");
    if (errors == 0) begin
      $display("TEST PASSED tb_lane_merge");
      $finish;
    end else begin
      $display("TEST FAILED tb_lane_merge: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
