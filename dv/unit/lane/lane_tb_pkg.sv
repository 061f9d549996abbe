package lane_tb_pkg;
  import rk_pkg::*;
  import rk_ref_decoder_pkg::*;

  typedef enum int {
    OVERRUN_NONE,    // budget far out of reach
    OVERRUN_BUDGET,  // i_overrun once o_budget_run has been high for more than budget cycles
    OVERRUN_FORCE    // i_overrun from a fixed cycle after the job handshake
  } overrun_mode_e;

  class lane_case;
    string name;
    job_t job;
    rk_ref_window window;
    rk_ref_result expected;
    overrun_mode_e overrun_mode = OVERRUN_NONE;
    int overrun_at = 0;
    int budget = 65535;
    int load_gap_pct = 0;
    int commit_ready_pct = 100;
    int cut_ready_pct = 100;
    int apply_delay = 1;
    int idle_before = 0;  // cycles without a job before this one is offered
    bit measure = 0;  // timing goes into the pipeline figures
  endclass

  // Errors on the window graph of one type: space edges by t * 256 + r * 16 + c, time edges by
  // t * 128 + stab joining rounds t and t + 1 (the last round's up edge is the open top), and
  // bottom edges by stab. Defects are the XOR of their endpoints.
  class lane_errors;
    int space[$];
    int time_edges[$];
    int bottom[$];
    int erasures[$];
  endclass

  function automatic void add_defects(rk_ref_window w, lane_errors e);
    bit flips[4096];
    foreach (flips[k]) flips[k] = 0;
    foreach (e.space[k]) begin
      int a, b;
      int t = e.space[k] >> 8;
      rk_ref_qubit_ends(w.stype, w.distance, (e.space[k] >> 4) & 15, e.space[k] & 15, a, b);
      if (a >= 0) flips[t*128+a] ^= 1;
      if (b >= 0) flips[t*128+b] ^= 1;
    end
    foreach (e.time_edges[k]) begin
      int t = e.time_edges[k] >> 7;
      flips[e.time_edges[k]] ^= 1;
      if (t + 1 < w.length) flips[e.time_edges[k]+128] ^= 1;
    end
    foreach (e.bottom[k]) flips[e.bottom[k]] ^= 1;
    w.defects.delete();
    foreach (flips[n]) if (flips[n]) w.defects.push_back(n);
    w.erasures = e.erasures;
    w.erasures.sort();
  endfunction

  // Phenomenological noise: every space and time edge flips with probability ppm / 1e6, and
  // erased qubits flip with probability 1/2.
  function automatic lane_errors random_errors(rk_ref_window w, int ppm, int erasure_ppm);
    lane_errors e = new();
    int rounds = w.length;
    for (int t = 0; t < rounds; t++) begin
      for (int r = 0; r < w.distance; r++) begin
        for (int c = 0; c < w.distance; c++) begin
          bit erased = $urandom_range(999999) < erasure_ppm;
          if (erased) e.erasures.push_back(t * 256 + r * 16 + c);
          if (erased ? $urandom_range(1) : $urandom_range(999999) < ppm)
            e.space.push_back(t * 256 + r * 16 + c);
        end
      end
      if (w.single_round) continue;
      for (int stab = 0; stab < 128; stab++) begin
        if (!rk_ref_stab_exists(w.stype, w.distance, stab)) continue;
        if ($urandom_range(999999) < ppm && (t + 1 < rounds || w.top_open))
          e.time_edges.push_back(t * 128 + stab);
        if (t == 0 && w.bottom_open && $urandom_range(999999) < ppm) e.bottom.push_back(stab);
      end
    end
    return e;
  endfunction

  function automatic void random_weights(rk_ref_window w);
    foreach (w.weight_space[k]) w.weight_space[k] = $urandom_range(7, 1);
    foreach (w.weight_time[k]) w.weight_time[k] = $urandom_range(7, 1);
  endfunction

  // Window of a windowed stream: W = 2d, C = d, open top
  function automatic rk_ref_window make_window(int stype, int d, bit bottom_open);
    rk_ref_window w = new();
    w.stype = stype;
    w.distance = d;
    w.length = 2 * d;
    w.commit_len = d;
    w.top_open = 1;
    w.bottom_open = bottom_open;
    return w;
  endfunction

  function automatic rk_ref_window make_single(int stype, int d);
    rk_ref_window w = new();
    w.stype = stype;
    w.distance = d;
    w.length = 1;
    w.commit_len = 1;
    w.top_open = 0;
    w.single_round = 1;
    return w;
  endfunction

  // Flush window: everything committed, closed top
  function automatic rk_ref_window make_flush(int stype, int d, int rounds);
    rk_ref_window w = new();
    w.stype = stype;
    w.distance = d;
    w.length = rounds;
    w.commit_len = rounds;
    w.top_open = 0;
    return w;
  endfunction

  function automatic job_t make_job(rk_ref_window w, int patch, int seq, bit flush);
    job_t job;
    job = '0;
    job.patch = patch_t'(patch);
    job.seq = seq_t'(seq);
    job.first_round = round_t'($urandom);
    job.length = T_W'(w.length);
    job.commit_len = T_W'(w.commit_len);
    job.top_open = w.top_open;
    job.bottom_open = w.bottom_open;
    job.flush = flush;
    job.discard = 0;
    job.distance = dist_t'(w.distance);
    job.single_round = w.single_round;
    job.predecoder_en = 0;
    job.radius = '0;
    foreach (w.erasures[k]) job.erasure_rounds[w.erasures[k]>>8] = 1'b1;
    job.close_time = stamp_t'($urandom);
    return job;
  endfunction

  function automatic lane_case make_case(string name, rk_ref_window w, int patch, int seq);
    lane_case lc = new();
    lc.name = name;
    lc.window = w;
    lc.job = make_job(w, patch, seq, !w.top_open && !w.single_round);
    lc.expected = rk_ref_decode(w);
    return lc;
  endfunction

  function automatic lane_case make_discard(int stype, int patch, int seq, int commit_len);
    lane_case lc = new();
    rk_ref_window w = make_window(stype, 5, 0);
    lc.name = "discard";
    lc.window = w;
    lc.job = make_job(w, patch, seq, 0);
    lc.job.discard = 1;
    lc.job.length = '0;
    lc.job.commit_len = T_W'(commit_len);
    lc.expected = new();
    return lc;
  endfunction

  function automatic string set_text(int values[$]);
    string text = "";
    foreach (values[k]) begin
      if (k > 0) text = {text, " "};
      text = {text, $sformatf("%0d", values[k])};
    end
    return {"{", text, "}"};
  endfunction

  // Space toggles printed as t:(r,c)
  function automatic string toggle_text(int values[$]);
    string text = "";
    foreach (values[k]) begin
      if (k > 0) text = {text, " "};
      text = {
        text, $sformatf("%0d:(%0d,%0d)", values[k] >> 8, (values[k] >> 4) & 15, values[k] & 15)
      };
    end
    return {"{", text, "}"};
  endfunction

endpackage
