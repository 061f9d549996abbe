`ifndef LANE_TB_NAME
`define LANE_TB_NAME tb_decode_lane
`endif

module `LANE_TB_NAME;
  import rk_pkg::*;
  import rk_ref_decoder_pkg::*;
  import lane_tb_pkg::*;

  localparam int CYCLE_LIMIT = 6_000_000;
  localparam int MEASURE_WINDOWS = 2000;

  // Pipeline targets in cycles, with a tenth on top for the fit
  localparam real GROW_TARGET = 1.0;
  localparam real FUSE_TARGET = 6.0;
  localparam real PEEL_TARGET = 2.0;
  localparam real CLEAR_TARGET = 1.0;
  localparam real FIT_MARGIN = 1.1;
  localparam real WINDOW_MEAN_TARGET = 150.0;
  localparam int WINDOW_TAIL_TARGET = 340;

  logic clk = 0;
  logic rst_n = 0;
  logic gated = 1;
  int cycle = 0;
  int errors = 0;
  int seq_of[NUM_TYPES][NUM_PATCHES];

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) begin
      $display("TEST FAILED tb_decode_lane: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  lane_agent #(
      .TYPE(TYPE_X)
  ) u_agent_x (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_gated(gated)
  );

  lane_agent #(
      .TYPE(TYPE_Z)
  ) u_agent_z (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_gated(gated)
  );

  // CASE BUILDING
  function automatic lane_case new_case(string name, rk_ref_window w);
    int patch = $urandom_range(NUM_PATCHES - 1);
    int seq = seq_of[w.stype][patch]++;
    return make_case(name, w, patch, seq);
  endfunction

  function automatic lane_case errors_case(string name, rk_ref_window w, lane_errors e);
    add_defects(w, e);
    return new_case(name, w);
  endfunction

  // Plaquette nearest the middle of the lattice
  function automatic int middle_stab(int stype, int d);
    for (int di = 0; di <= d; di++) begin
      for (int jj = 0; jj < 8; jj++) begin
        int i = d / 2 + di;
        if (rk_ref_stab_exists(stype, d, i * 8 + jj) && rk_ref_stab_j(stype, i, jj) >= d / 2 - 1)
          return i * 8 + jj;
      end
    end
    return -1;
  endfunction

  // Diagonal of plaquette stab in direction dir: qubit r * 16 + c and far end (-1 boundary)
  function automatic bit diagonal(int stype, int d, int stab, int dir, output int qubit,
                                  output int other);
    int dr, dc, di, dj;
    int i = stab >> 3;
    int j = rk_ref_stab_j(stype, i, stab & 7);
    rk_ref_diag(dir, dr, dc, di, dj);
    qubit = -1;
    other = -1;
    if (!rk_ref_qubit_exists(d, i + dr, j + dc)) return 0;
    qubit = (i + dr) * 16 + j + dc;
    if (rk_ref_plaq_exists(stype, d, i + di, j + dj)) other = (i + di) * 8 + ((j + dj) >> 1);
    return 1;
  endfunction

  // Plaquette a has a boundary diagonal of weight 1 and an inner diagonal to b, and a and b are
  // defects. With b after a and the inner edge at weight 2, a reaches the boundary before b
  // fills the inner edge. With b before a and the inner edge at weight 1, b's merge record comes
  // first. Either way a touches the boundary and merges with b in step 1.
  function automatic lane_case boundary_merge_case(int stype, int d, bit boundary_first,
                                                   bit windowed);
    for (int stab = 0; stab < 128; stab++) begin
      if (!rk_ref_stab_exists(stype, d, stab)) continue;
      for (int db = REF_PP; db <= REF_MM; db++) begin
        for (int dm = REF_PP; dm <= REF_MM; dm++) begin
          int qb, ob, qm, om;
          if (!diagonal(stype, d, stab, db, qb, ob) || ob >= 0) continue;
          if (!diagonal(stype, d, stab, dm, qm, om) || om < 0) continue;
          if ((om > stab) != boundary_first) continue;
          begin
            rk_ref_window w = windowed ? make_window(stype, d, 0) : make_single(stype, d);
            lane_errors e = new();
            int t = windowed ? d / 2 : 0;
            w.weight_space[qb] = 1;
            if (!boundary_first) w.weight_space[qm] = 1;
            e.space.push_back(t * 256 + qm);
            return errors_case(
                boundary_first ? "boundary then merge" : "merge then boundary", w, e
            );
          end
        end
      end
    end
    $display("TEST FAILED tb_decode_lane: no boundary-merge plaquette at d=%0d", d);
    $fatal(1);
    return null;
  endfunction

  // Two clusters joined through an erased qubit: qubit q1 (a to m) is erased and flipped, qubit q2
  // (m to b) is flipped, or erased and flipped as well.
  function automatic lane_case erased_merge_case(int stype, int d, bit both_erased);
    int stab = middle_stab(stype, d);
    int q1, m, q2, b;
    for (int d1 = REF_PP; d1 <= REF_MM; d1++) begin
      if (!diagonal(stype, d, stab, d1, q1, m) || m < 0) continue;
      for (int d2 = REF_PP; d2 <= REF_MM; d2++) begin
        if (!diagonal(stype, d, m, d2, q2, b) || b < 0 || b == stab) continue;
        begin
          rk_ref_window w = make_window(stype, d, 0);
          lane_errors e = new();
          int t = 1;
          e.space = '{t * 256 + q1, t * 256 + q2};
          e.erasures.push_back(t * 256 + q1);
          if (both_erased) e.erasures.push_back(t * 256 + q2);
          return errors_case(both_erased ? "two erased edges" : "merge through erased edge", w, e);
        end
      end
    end
    return null;
  endfunction

  function automatic void directed_cases(int stype, int d, ref lane_case cases[$]);
    int stab = middle_stab(stype, d);
    int mid = (d / 2) * 16 + d / 2;
    rk_ref_window w;
    lane_errors e;

    // isolated data errors
    w = make_window(stype, d, 0);
    e = new();
    e.space.push_back((d / 2) * 256 + mid);
    cases.push_back(errors_case("isolated data error", w, e));
    w = make_window(stype, d, 0);
    e = new();
    e.space = '{
        0 * 256 + 0 * 16 + 0,
        (d - 1) * 256 + mid,
        (2 * d - 1) * 256 + (d - 1) * 16 + d - 1
    };
    cases.push_back(errors_case("three isolated errors", w, e));

    // measurement errors
    w = make_window(stype, d, 0);
    e = new();
    e.time_edges.push_back(1 * 128 + stab);
    cases.push_back(errors_case("measurement error", w, e));
    w = make_window(stype, d, 0);
    e = new();
    e.time_edges.push_back((2 * d - 1) * 128 + stab);
    cases.push_back(errors_case("measurement error at open top", w, e));

    // boundary singles
    for (int corner = 0; corner < 4; corner++) begin
      int r = (corner & 1) ? d - 1 : 0;
      int c = (corner & 2) ? d - 1 : 0;
      w = make_window(stype, d, 0);
      e = new();
      e.space.push_back((d - 1) * 256 + r * 16 + c);
      cases.push_back(errors_case($sformatf("boundary single (%0d,%0d)", r, c), w, e));
    end
    w = make_single(stype, d);
    e = new();
    e.space.push_back(0 * 16 + d / 2);
    cases.push_back(errors_case("boundary single, single round", w, e));

    // erasure clusters
    w = make_window(stype, d, 0);
    e = new();
    for (int dr = 0; dr < 2; dr++) begin
      for (int dc = 0; dc < 3; dc++) begin
        int q = 2 * 256 + (d / 2 - 1 + dr) * 16 + d / 2 - 1 + dc;
        e.erasures.push_back(q);
        if ((dr + dc) % 2 == 0) e.space.push_back(q);
      end
    end
    cases.push_back(errors_case("erasure cluster", w, e));
    w = make_window(stype, d, 0);
    e = new();
    for (int c = 0; c < d; c++) begin
      e.erasures.push_back(d * 256 + 0 * 16 + c);
      if (c < 2) e.space.push_back(d * 256 + 0 * 16 + c);
    end
    cases.push_back(errors_case("erased boundary row", w, e));

    // boundary contact and merge in one step
    cases.push_back(boundary_merge_case(stype, d, 1, 0));
    cases.push_back(boundary_merge_case(stype, d, 0, 0));
    cases.push_back(boundary_merge_case(stype, d, 1, 1));
    cases.push_back(boundary_merge_case(stype, d, 0, 1));

    // merges through erased edges
    cases.push_back(erased_merge_case(stype, d, 0));
    cases.push_back(erased_merge_case(stype, d, 1));

    // time-like chains across the cut
    w = make_window(stype, d, 0);
    e = new();
    e.time_edges.push_back((d - 1) * 128 + stab);
    cases.push_back(errors_case("time edge on the cut", w, e));
    if (d > 3) begin
      w = make_window(stype, d, 0);
      e = new();
      for (int t = d - 2; t <= d; t++) e.time_edges.push_back(t * 128 + stab);
      cases.push_back(errors_case("time chain across the cut", w, e));
    end

    // open bottom
    w = make_window(stype, d, 1);
    e = new();
    e.bottom.push_back(stab);
    cases.push_back(errors_case("open bottom", w, e));
    w = make_window(stype, d, 1);
    e = new();
    e.bottom.push_back(stab);
    e.space.push_back(0 * 256 + mid);
    cases.push_back(errors_case("open bottom with data error", w, e));

    // flush window and C = W with an open top
    w = make_flush(stype, d, 2 * d - 1);
    e = random_errors(w, 20000, 0);
    cases.push_back(errors_case("flush window", w, e));
    w = make_window(stype, d, 0);
    w.commit_len = w.length;
    e = new();
    e.time_edges.push_back((w.length - 1) * 128 + stab);
    cases.push_back(errors_case("open top at C = W", w, e));

    // empty window
    w = make_window(stype, d, 0);
    cases.push_back(new_case("empty window", w));
  endfunction

  // Single-round d = 5 windows with every error of weight up to 1 and pairs in the first rows
  function automatic void single_round_cases(int stype, ref lane_case cases[$]);
    for (int q0 = -1; q0 < 25; q0++) begin
      for (int q1 = q0 + 1; q1 < 25; q1++) begin
        rk_ref_window w;
        lane_errors   e;
        if (q0 >= 0 && q0 >= 5) continue;
        w = make_single(stype, 5);
        e = new();
        if (q0 >= 0) e.space.push_back((q0 / 5) * 16 + q0 % 5);
        e.space.push_back((q1 / 5) * 16 + q1 % 5);
        cases.push_back(errors_case("single round pair", w, e));
      end
    end
  endfunction

  function automatic lane_case random_case(int stype, int d, int ppm, int erasure_ppm, bit weights,
                                           bit backpressure);
    rk_ref_window w;
    lane_errors e;
    lane_case lc;
    int shape = $urandom_range(9);
    if (shape == 0) w = make_single(stype, d);
    else if (shape == 1) w = make_flush(stype, d, $urandom_range(2 * d, 1));
    else w = make_window(stype, d, shape == 2);
    if (weights) random_weights(w);
    e  = random_errors(w, ppm, erasure_ppm);
    lc = errors_case($sformatf("random p=%0d ppm", ppm), w, e);
    if (backpressure) begin
      lc.load_gap_pct = $urandom_range(60);
      lc.commit_ready_pct = $urandom_range(100, 20);
      lc.cut_ready_pct = $urandom_range(100, 20);
      lc.apply_delay = $urandom_range(12, 1);
    end
    return lc;
  endfunction

  function automatic lane_case quiet_case(int stype);
    rk_ref_window w = make_window(stype, 15, 0);
    lane_case lc = errors_case("p=0.1% d=15", w, random_errors(w, 1000, 0));
    lc.measure = 1;
    return lc;
  endfunction

  // Up to six erased data qubits at d = 7, each flipped with probability 1/2, in one round or
  // spread over the window, plus light background noise on every third case
  function automatic lane_case erasure_case(int stype, int index);
    rk_ref_window w = (index % 5 == 0) ? make_single(
        stype, 7
    ) : make_window(
        stype, 7, index % 7 == 0
    );
    lane_errors e;
    int count = 1 + index % 6;
    int t = $urandom_range(w.length - 1);
    bit used[int];
    if (index % 3 == 0) e = random_errors(w, 3000, 0);
    else e = new();
    while (used.size() < count) begin
      int key;
      if (index % 2) t = $urandom_range(w.length - 1);
      key = t * 256 + $urandom_range(6) * 16 + $urandom_range(6);
      if (used.exists(key)) continue;
      used[key] = 1;
      e.erasures.push_back(key);
      if ($urandom_range(1)) e.space.push_back(key);
    end
    if (index % 4 == 1) random_weights(w);
    return errors_case($sformatf("%0d erasures", count), w, e);
  endfunction

`ifndef LANE_TARGETS
  int predecoder_cases[NUM_TYPES];

  function automatic void escalate_all(lane_case lc, int radius);
    rk_ref_model_pkg::rk_predecoder model = new();
    model.run(lc.window, radius);
    if (lc.job.discard || lc.window.defects.size() == 0) return;
    if (model.escalated.size() != lc.window.defects.size()) return;
    lc.job.predecoder_en = 1'b1;
    lc.job.radius = radius_t'(radius);
    predecoder_cases[lc.window.stype]++;
  endfunction
`endif

  // RUN CONTROL
  task automatic push_cases(lane_case cases_x[$], lane_case cases_z[$]);
    foreach (cases_x[k]) u_agent_x.pending.push_back(cases_x[k]);
    foreach (cases_z[k]) u_agent_z.pending.push_back(cases_z[k]);
  endtask

  task automatic drain();
    do @(posedge clk); while (!(u_agent_x.idle() && u_agent_z.idle()));
    repeat (5) @(posedge clk);
  endtask

  task automatic apply_reset(int length);
    rst_n <= 0;
    repeat (length) @(posedge clk);
    rst_n <= 1;
  endtask

  task automatic run_phase(string name, lane_case cases_x[$], lane_case cases_z[$]);
    int start = cycle;
    int checked_x = u_agent_x.checked;
    int checked_z = u_agent_z.checked;
    // Idle gaps let the lane clock stop between jobs.
    foreach (cases_x[k]) if (k % 3 == 1) cases_x[k].idle_before = $urandom_range(12);
    foreach (cases_z[k]) if (k % 3 == 2) cases_z[k].idle_before = $urandom_range(12);
    push_cases(cases_x, cases_z);
    drain();
    $display("phase %-28s %5d X and %5d Z windows in %8d cycles, errors %0d", name,
             u_agent_x.checked - checked_x, u_agent_z.checked - checked_z, cycle - start,
             u_agent_x.errors + u_agent_z.errors);
  endtask

  // FIGURES
  function automatic real magnitude(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  // Least squares by the normal equations. Columns of x are the regressors, the first is 1.
  function automatic void fit(real x[$][$], real y[$], ref real coef[$]);
    int n = x[0].size();
    real a[$][$];
    coef.delete();
    for (int r = 0; r < n; r++) begin
      real row[$];
      for (int c = 0; c <= n; c++) row.push_back(0.0);
      a.push_back(row);
    end
    foreach (y[k]) begin
      for (int r = 0; r < n; r++) begin
        for (int c = 0; c < n; c++) a[r][c] += x[k][r] * x[k][c];
        a[r][n] += x[k][r] * y[k];
      end
    end
    for (int p = 0; p < n; p++) begin
      int best = p;
      for (int r = p + 1; r < n; r++) if (magnitude(a[r][p]) > magnitude(a[best][p])) best = r;
      begin
        real row[$] = a[p];
        a[p] = a[best];
        a[best] = row;
      end
      if (magnitude(a[p][p]) < 1e-9) continue;
      for (int r = 0; r < n; r++) begin
        real f;
        if (r == p) continue;
        f = a[r][p] / a[p][p];
        for (int c = p; c <= n; c++) a[r][c] -= f * a[p][c];
      end
    end
    for (int p = 0; p < n; p++)
    coef.push_back((magnitude(a[p][p]) < 1e-9) ? 0.0 : a[p][n] / a[p][p]);
  endfunction

  function automatic int report_figures(string type_name, int count, int grow[8192], int peel[8192],
                                        int clear[8192], int window[8192], int visits[8192],
                                        int unions[8192], int nodes[8192], int steps[8192],
                                        int loads[8192], int tail_first, int tail_last);
    real xg[$][$], yg[$], xp[$][$], yp[$], xc[$][$], yc[$];
    real cg[$], cp[$], cc[$], cq[$];
    int tail[$];
    real mean = 0.0;
    int misses = 0;
    int p999;
    for (int k = 0; k < count; k++) begin
      real row_grow[$] = '{
          1.0,
          real'(loads[k]),
          real'(visits[k]),
          real'(unions[k]),
          real'(steps[k])
      };
      real row_nodes[$] = '{1.0, real'(nodes[k])};
      xg.push_back(row_grow);
      yg.push_back(real'(grow[k]));
      xp.push_back(row_nodes);
      yp.push_back(real'(peel[k]));
      if (clear[k] >= 0) begin
        xc.push_back(row_nodes);
        yc.push_back(real'(clear[k]));
      end
      if (k >= tail_first && k < tail_last && window[k] >= 0) begin
        tail.push_back(window[k]);
        mean += window[k];
      end
    end
    begin
      int file = $fopen($sformatf("lane_figures_%s.csv", type_name), "w");
      $fwrite(file, "grow,peel,clear,window,loads,visits,unions,nodes,steps,quiet\n");
      for (int k = 0; k < count; k++)
      $fwrite(
          file,
          "%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d\n",
          grow[k],
          peel[k],
          clear[k],
          window[k],
          loads[k],
          visits[k],
          unions[k],
          nodes[k],
          steps[k],
          k >= tail_first && k < tail_last
      );
      $fclose(file);
    end
    if (count == 0 || tail.size() == 0 || yc.size() < 2 || tail.size() == count) begin
      $display("ERROR no figures measured for type %s", type_name);
      return 1;
    end
    // Growth and fuse rates come from the heavier windows, where the pipelines run full.
    begin
      real xq[$][$], yq[$], xh[$][$], yh[$];
      for (int k = 0; k < count; k++) begin
        if (k >= tail_first && k < tail_last) begin
          xq.push_back(xg[k]);
          yq.push_back(yg[k]);
        end else begin
          xh.push_back(xg[k]);
          yh.push_back(yg[k]);
        end
      end
      fit(xq, yq, cq);
      fit(xh, yh, cg);
    end
    fit(xp, yp, cp);
    fit(xc, yc, cc);
    mean /= tail.size();
    begin
      real phase[4], work[4];
      int quiet = tail_last - tail_first;
      foreach (phase[n]) begin
        phase[n] = 0.0;
        work[n]  = 0.0;
      end
      for (int k = tail_first; k < tail_last; k++) begin
        phase[0] += grow[k];
        phase[1] += peel[k];
        phase[2] += clear[k];
        work[0] += visits[k];
        work[1] += unions[k];
        work[2] += nodes[k];
        work[3] += loads[k];
      end
      $display("");
      $display("Type %s at d = 15, p = 0.1%%, means per window", type_name);
      $display(
          "| Phase                 | Cycles | Work                        | Cycles per unit |");
      $display("| accept to header      | %6.1f | %5.1f frontier visits        | %15.2f |",
               phase[0] / quiet, work[0] / quiet, phase[0] / work[0]);
      $display("| accept to header      | %6.1f | %5.1f unions                 | %15.2f |",
               phase[0] / quiet, work[1] / quiet, phase[0] / work[1]);
      $display("| header to done        | %6.1f | %5.1f peeled nodes           | %15.2f |",
               phase[1] / quiet, work[2] / quiet, phase[1] / work[2]);
      $display("| done to next ready    | %6.1f | %5.1f cleared nodes          | %15.2f |",
               phase[2] / quiet, work[2] / quiet, phase[2] / work[2]);
      $display(
          "| load entries          |        | %5.1f                        |                 |",
          work[3] / quiet);
    end
    tail.sort();
    p999 = tail[(tail.size()*999)/1000];

    $display("");
    $display("Type %s, %0d windows fitted, %0d windows at d = 15, p = 0.1%%", type_name, count,
             tail.size());
    $display("| Figure                         | Measured  | Target    | Result |");
    $display("| Fit over the p = 0.1%% windows | Measured  |           |        |");
    $display("| growth, cycles per frontier node | %9.2f |           |        |", cq[2]);
    $display("| fuse, cycles per union         | %9.2f |           |        |", cq[3]);
    $display("| load, cycles per entry         | %9.2f |           |        |", cq[1]);
    $display("| cycles per growth step         | %9.2f |           |        |", cq[4]);
    $display("| job start overhead, cycles     | %9.2f |           |        |", cq[0]);
    $display("| Fit over the heavier windows   |           |           |        |");
    $display("| growth, cycles per frontier node | %9.2f | %9.2f | %s |", cg[2], GROW_TARGET,
             cg[2] <= GROW_TARGET * FIT_MARGIN ? "met" : "MISSED");
    $display("| fuse, cycles per union         | %9.2f | %9.2f | %s |", cg[3], FUSE_TARGET,
             cg[3] <= FUSE_TARGET * FIT_MARGIN ? "met" : "MISSED");
    $display("| load, cycles per entry         | %9.2f |           |        |", cg[1]);
    $display("| cycles per growth step         | %9.2f |           |        |", cg[4]);
    $display("| job start overhead, cycles     | %9.2f |           |        |", cg[0]);
    $display("| peel, cycles per node          | %9.2f | %9.2f | %s |", cp[1], PEEL_TARGET,
             cp[1] <= PEEL_TARGET * FIT_MARGIN ? "met" : "MISSED");
    $display("| peel overhead, cycles          | %9.2f |           |        |", cp[0]);
    $display("| clear, cycles per node         | %9.2f | %9.2f | %s |", cc[1], CLEAR_TARGET,
             cc[1] <= CLEAR_TARGET * FIT_MARGIN ? "met" : "MISSED");
    $display("| clear overhead, cycles         | %9.2f |           |        |", cc[0]);
    $display("| window mean, cycles            | %9.1f | %9.1f | %s |", mean, WINDOW_MEAN_TARGET,
             mean <= WINDOW_MEAN_TARGET ? "met" : "MISSED");
    $display("| window 99.9th percentile       | %9d | %9d | %s |", p999, WINDOW_TAIL_TARGET,
             p999 <= WINDOW_TAIL_TARGET ? "met" : "MISSED");
    misses += cg[2] > GROW_TARGET * FIT_MARGIN;
    misses += cg[3] > FUSE_TARGET * FIT_MARGIN;
    misses += cp[1] > PEEL_TARGET * FIT_MARGIN;
    misses += cc[1] > CLEAR_TARGET * FIT_MARGIN;
    misses += mean > WINDOW_MEAN_TARGET;
    misses += p999 > WINDOW_TAIL_TARGET;
    return misses;
  endfunction

  // TEST SEQUENCE
  // The sequence is an automatic task so that the declarations inside its loops are set on every
  // pass.
  initial run_test();

  task automatic run_test();
    lane_case cases_x[$], cases_z[$];
    int measure_first_x, measure_first_z;
    int measure_last_x, measure_last_z;
    int distances[3] = '{3, 5, 15};
    int overrun_offsets[12] = '{0, 1, 2, 3, 5, 8, 13, 21, 40, 80, 160, 400};
    int reset_delays[8] = '{3, 10, 25, 60, 120, 200, 1, 400};
    int misses = 0;
    process::self().srandom(20250601);
    if ($test$plusargs("ungated")) gated = 0;
    foreach (seq_of[t, p]) seq_of[t][p] = 0;

    // reset and scrub
    apply_reset(8);
    @(posedge clk);
    if (u_agent_x.lane_ready || u_agent_z.lane_ready) begin
      $display("ERROR o_ready right after reset, before the scrub");
      errors++;
    end

    // DIRECTED
    foreach (distances[k]) begin
      int d = distances[k];
      cases_x.delete();
      cases_z.delete();
      directed_cases(0, d, cases_x);
      directed_cases(1, d, cases_z);
      run_phase($sformatf("directed d=%0d", d), cases_x, cases_z);
    end

    // SINGLE ROUND
    cases_x.delete();
    cases_z.delete();
    single_round_cases(0, cases_x);
    single_round_cases(1, cases_z);
    run_phase("single round d=5", cases_x, cases_z);

    // RANDOM WITH BACKPRESSURE AND WEIGHTS
    cases_x.delete();
    cases_z.delete();
    for (int k = 0; k < 400; k++) begin
      int d = 3 + 2 * $urandom_range(6);
      int ppm = (k % 4 == 0) ? 1000 : 1000 * $urandom_range(30, 3);
      int erasure_ppm = (k % 3 == 0) ? 20000 : 0;
      cases_x.push_back(random_case(0, d, ppm, erasure_ppm, k % 2, 1));
      cases_z.push_back(random_case(1, d, ppm, erasure_ppm, k % 2, 1));
      if (k % 17 == 5) begin
        cases_x.push_back(make_discard(0, $urandom_range(3), seq_of[0][0]++, d));
        cases_z.push_back(make_discard(1, $urandom_range(3), seq_of[1][0]++, d));
      end
    end
    run_phase("random heavier windows", cases_x, cases_z);

    // ERASURES AT d = 7
    cases_x.delete();
    cases_z.delete();
    for (int k = 0; k < 120; k++) begin
      cases_x.push_back(erasure_case(0, k));
      cases_z.push_back(erasure_case(1, k));
    end
    run_phase("erasures d=7", cases_x, cases_z);

    // OVERRUN
    cases_x.delete();
    cases_z.delete();
    foreach (overrun_offsets[k]) begin
      int at = overrun_offsets[k];
      lane_case lx = random_case(0, 9, 10000, 0, 1, k % 2);
      lane_case lz = random_case(1, 9, 10000, 0, 1, k % 2);
      lx.overrun_mode = OVERRUN_FORCE;
      lz.overrun_mode = OVERRUN_FORCE;
      lx.overrun_at   = at;
      lz.overrun_at   = at;
      cases_x.push_back(lx);
      cases_z.push_back(lz);
      cases_x.push_back(random_case(0, 9, 2000, 0, 0, 0));
      cases_z.push_back(random_case(1, 9, 2000, 0, 0, 0));
    end
    for (int k = 0; k < 40; k++) begin
      lane_case lx = random_case(0, 15, 5000 + 1000 * (k % 10), 0, k % 2, k % 3 == 0);
      lane_case lz = random_case(1, 15, 5000 + 1000 * (k % 10), 0, k % 2, k % 3 == 0);
      lx.overrun_mode = OVERRUN_BUDGET;
      lz.overrun_mode = OVERRUN_BUDGET;
      lx.budget = 20 + 20 * (k % 16);
      lz.budget = 20 + 20 * (k % 16);
      cases_x.push_back(lx);
      cases_z.push_back(lz);
    end
    // Stalled commit with a small budget: the budget stops at commit, so the window commits.
    for (int k = 0; k < 6; k++) begin
      lane_case lx = random_case(0, 7, 3000, 0, 0, 0);
      lane_case lz = random_case(1, 7, 3000, 0, 0, 0);
      lx.overrun_mode = OVERRUN_FORCE;
      lz.overrun_mode = OVERRUN_FORCE;
      lx.overrun_at = 150;
      lz.overrun_at = 150;
      lx.commit_ready_pct = 2;
      lz.commit_ready_pct = 2;
      cases_x.push_back(lx);
      cases_z.push_back(lz);
    end
    // list overflow from a burst
    for (int k = 0; k < 4; k++) begin
      cases_x.push_back(random_case(0, 15, 60000 + 20000 * k, 0, 0, 0));
      cases_z.push_back(random_case(1, 15, 60000 + 20000 * k, 0, 0, 0));
    end
    run_phase("overrun", cases_x, cases_z);

    // RESET IN MID-WINDOW
    for (int k = 0; k < 8; k++) begin
      int delay = reset_delays[k];
      int aborted_before = u_agent_x.aborted + u_agent_z.aborted;
      cases_x.delete();
      cases_z.delete();
      for (int n = 0; n < 3; n++) begin
        cases_x.push_back(random_case(0, 15, 4000, k % 2 ? 10000 : 0, 1, k % 3 == 0));
        cases_z.push_back(random_case(1, 15, 4000, k % 2 ? 10000 : 0, 1, k % 3 == 0));
      end
      push_cases(cases_x, cases_z);
      while (u_agent_x.current == null) @(posedge clk);
      repeat (delay) @(posedge clk);
      apply_reset(4 + k % 3);
      drain();
      $display("phase reset after %3d cycles       aborted %0d windows, errors %0d", delay,
               u_agent_x.aborted + u_agent_z.aborted - aborted_before,
               u_agent_x.errors + u_agent_z.errors);
    end

    // MEASUREMENT AT d = 15, p = 0.1%
    measure_first_x = u_agent_x.figure_count;
    measure_first_z = u_agent_z.figure_count;
    cases_x.delete();
    cases_z.delete();
    for (int k = 0; k < MEASURE_WINDOWS; k++) begin
      cases_x.push_back(quiet_case(0));
      cases_z.push_back(quiet_case(1));
    end
    run_phase("d=15 p=0.1% timing", cases_x, cases_z);
    measure_last_x = u_agent_x.figure_count;
    measure_last_z = u_agent_z.figure_count;

    // heavier windows without backpressure to separate the pipeline terms
    cases_x.delete();
    cases_z.delete();
    for (int k = 0; k < 300; k++) begin
      lane_case lx = random_case(0, 15, 2000 + 500 * (k % 20), (k % 4 == 0) ? 5000 : 0, k % 2, 0);
      lane_case lz = random_case(1, 15, 2000 + 500 * (k % 20), (k % 4 == 0) ? 5000 : 0, k % 2, 0);
      lx.measure = 1;
      lz.measure = 1;
      cases_x.push_back(lx);
      cases_z.push_back(lz);
    end
    run_phase("d=15 heavier timing", cases_x, cases_z);

`ifndef LANE_TARGETS
    // PREDECODER IN FRONT
    // The predecoder is turned on only where the model escalates every defect, so the engine sees
    // the same window and the expected corrections stay those of the engine alone.
    cases_x.delete();
    cases_z.delete();
    for (int k = 0; k < 300; k++) begin
      int d = 3 + 2 * $urandom_range(6);
      int ppm = 1000 * $urandom_range(40, 5);
      int erasure_ppm = (k % 4 == 0) ? 20000 : 0;
      int radius = (k % 3 == 0) ? $urandom_range(15, 1) : 0;
      lane_case lx = random_case(0, d, ppm, erasure_ppm, k % 5 == 0, k % 2);
      lane_case lz = random_case(1, d, ppm, erasure_ppm, k % 5 == 0, k % 2);
      escalate_all(lx, radius);
      escalate_all(lz, radius);
      cases_x.push_back(lx);
      cases_z.push_back(lz);
    end
    $display("predecoder on in %0d X and %0d Z of 300 windows each", predecoder_cases[0],
             predecoder_cases[1]);
    run_phase("random with the predecoder", cases_x, cases_z);
`endif

    // FIGURES
    misses += report_figures(
        "X",
        u_agent_x.figure_count,
        u_agent_x.grow_cycles,
        u_agent_x.peel_cycles,
        u_agent_x.clear_cycles,
        u_agent_x.window_cycles,
        u_agent_x.visits,
        u_agent_x.unions,
        u_agent_x.nodes,
        u_agent_x.steps,
        u_agent_x.loads,
        measure_first_x,
        measure_last_x
    );
    misses += report_figures(
        "Z",
        u_agent_z.figure_count,
        u_agent_z.grow_cycles,
        u_agent_z.peel_cycles,
        u_agent_z.clear_cycles,
        u_agent_z.window_cycles,
        u_agent_z.visits,
        u_agent_z.unions,
        u_agent_z.nodes,
        u_agent_z.steps,
        u_agent_z.loads,
        measure_first_z,
        measure_last_z
    );

    $display("slowest p = 0.1%% window X (%0d cycles to done): %s", u_agent_x.slowest_cycles,
             u_agent_x.slowest_text);
    $display("slowest p = 0.1%% window Z (%0d cycles to done): %s", u_agent_z.slowest_cycles,
             u_agent_z.slowest_text);
    $display("windows with a list overflow in the reference: X %0d Z %0d",
             u_agent_x.overflow_windows, u_agent_z.overflow_windows);
    $display("scrub after the last reset: X %0d cycles, Z %0d cycles", u_agent_x.scrub_cycles,
             u_agent_z.scrub_cycles);
    $display("lane clock enabled in %0d%% (X) and %0d%% (Z) of %0d cycles",
             100 * u_agent_x.enabled_cycles / cycle, 100 * u_agent_z.enabled_cycles / cycle, cycle);
    errors += u_agent_x.errors + u_agent_z.errors;
    $display("");
    $display("windows checked X %0d Z %0d, failed %0d, discarded %0d, aborted by reset %0d",
             u_agent_x.checked, u_agent_z.checked,
             u_agent_x.failed_windows + u_agent_z.failed_windows,
             u_agent_x.discarded_windows + u_agent_z.discarded_windows,
             u_agent_x.aborted + u_agent_z.aborted);
    // The functional run judges the checks and reports the figures, the target run judges both.
`ifdef LANE_TARGETS
    if (errors == 0 && misses == 0) begin
      $display("TEST PASSED tb_lane_targets");
      $finish;
    end else begin
      $display("TEST FAILED tb_lane_targets: %0d errors, %0d targets missed", errors, misses);
      $fatal(1);
    end
`else
    if (errors == 0) begin
      $display("TEST PASSED tb_decode_lane (%0d targets missed, judged by tb_lane_targets)", misses);
      $finish;
    end else begin
      $display("TEST FAILED tb_decode_lane: %0d errors, %0d targets missed", errors, misses);
      $fatal(1);
    end
`endif
  endtask

endmodule
