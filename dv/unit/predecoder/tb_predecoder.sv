module tb_predecoder;
  import rk_pkg::*;
  import rk_ref_decoder_pkg::*;
  import lane_tb_pkg::*;

  localparam int WATCHDOG_CYCLES = 4_000_000;
  localparam int HANG_CYCLES = 20_000;
  localparam int IDLE_CYCLES = 64;
  localparam int RANDOM_WINDOWS = 400;
  localparam int MEASURE_WINDOWS = 40;
  localparam int MEASURE_PPM = 3000;
  localparam int MEASURE_GAP = 500;
  localparam int RUN_AHEAD_HOLD = 2_000;
  localparam int MAX_MESSAGES = 40;
  localparam real CYCLES_PER_DEFECT_TARGET = 2.0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  longint last_progress = 0;
  int errors = 0;
  bit started = 0;

  always #5 clk = ~clk;

  function automatic void fail(string text);
    errors++;
    if (errors <= MAX_MESSAGES) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // CASES
  class pre_case;
    string name;
    job_t job;
    rk_ref_window window;
    dist_mask_t uniform;
    int apply_delay = 1;
    int ready_pct = 100;
    int load_gap_pct = 0;
    int job_gap = 0;
    int engine_hold = 0;  // engine sinks low for this long after the job's engine LOAD_END
    int order_hold = 0;  // order sink low for this long after the job is taken
    bit run_ahead = 0;
    bit measure = 0;

    // Expected, from the model
    bit engine;
    int escalated[$];
    int toggles[$];  // t * 256 + qubit
    int cut[$];
    load_t load[$];
    load_t engine_load[$];

    // Seen
    int applies = 0;
    longint accept_cycle = -1;
    longint load_end_cycle = -1;
    longint first_defect_cycle = -1;
    longint last_defect_cycle = -1;
    longint done_cycle = -1;
    longint engine_end_cycle = -1;
  endclass

  pre_case cases[NUM_TYPES][$];
  int seq_of[NUM_TYPES];

  function automatic load_t defect_entry(int node);
    load_t entry = '0;
    entry.kind = LOAD_DEFECT;
    entry.t = wround_t'(node >> 7);
    entry.a = RC_W'((node >> 3) & 15);
    entry.b = RC_W'(node & 7);
    return entry;
  endfunction

  function automatic load_t erasure_entry(int key);
    load_t entry = '0;
    entry.kind = LOAD_ERASURE;
    entry.t = wround_t'(key >> 8);
    entry.a = RC_W'((key >> 4) & 15);
    entry.b = RC_W'(key & 15);
    return entry;
  endfunction

  function automatic load_t end_entry();
    load_t entry = '0;
    entry.kind = LOAD_END;
    return entry;
  endfunction

  function automatic string load_text(load_t entry);
    case (entry.kind)
      LOAD_DEFECT: return $sformatf("defect (%0d,%0d,%0d)", entry.t, entry.a, entry.b);
      LOAD_ERASURE: return $sformatf("erasure %0d:(%0d,%0d)", entry.t, entry.a, entry.b);
      LOAD_END: return "end";
      default: return $sformatf("kind %0d", entry.kind);
    endcase
  endfunction

  function automatic string node_text(int nodes[$]);
    string text = "";
    foreach (nodes[k]) begin
      if (k > 0) text = {text, " "};
      text = {text, $sformatf("(%0d,%0d,%0d)", nodes[k] >> 7, (nodes[k] >> 3) & 15, nodes[k] & 7)};
    end
    return {"{", text, "}"};
  endfunction

  function automatic string case_text(pre_case c);
    return $sformatf(
        "%s: type %0d d %0d W %0d C %0d top %0d bottom %0d single %0d discard %0d pre %0d radius %0d uniform %b defects %s erasures %s",
        c.name,
        c.window.stype,
        c.window.distance,
        c.window.length,
        c.window.commit_len,
        c.window.top_open,
        c.window.bottom_open,
        c.window.single_round,
        c.job.discard,
        c.job.predecoder_en,
        c.job.radius,
        c.uniform,
        node_text(
            c.window.defects
        ),
        toggle_text(
            c.window.erasures
        )
    );
  endfunction

  // Table weights equal over the qubits and plaquettes of each distance
  function automatic dist_mask_t uniform_mask(rk_ref_window w);
    dist_mask_t mask = '0;
    for (int k = 0; k < NUM_DIST_CLASSES; k++) begin
      int d = 3 + 2 * k;
      int first = w.weight_space[0];
      bit equal = 1;
      for (int q = 0; q < 256; q++)
      if (rk_ref_qubit_exists(d, q >> 4, q & 15) && w.weight_space[q] != first) equal = 0;
      for (int stab = 0; stab < 128; stab++)
      if (rk_ref_stab_exists(w.stype, d, stab) && w.weight_time[stab] != first) equal = 0;
      mask[k] = equal;
    end
    return mask;
  endfunction

  function automatic void expect_case(pre_case c);
    rk_ref_model_pkg::rk_predecoder model;
    c.uniform = uniform_mask(c.window);
    if (!c.job.discard) begin
      foreach (c.window.defects[k]) c.load.push_back(defect_entry(c.window.defects[k]));
      foreach (c.window.erasures[k]) c.load.push_back(erasure_entry(c.window.erasures[k]));
    end
    c.load.push_back(end_entry());

    if (c.job.discard || !c.job.predecoder_en) begin
      c.engine = 1;
      c.engine_load = c.load;
      return;
    end

    model = new();
    model.run(c.window, int'(c.job.radius));
    c.engine = model.engine;
    c.escalated = model.escalated;
    c.toggles = model.toggles;
    c.cut = model.cut;
    if (c.engine) begin
      foreach (c.escalated[k]) c.engine_load.push_back(defect_entry(c.escalated[k]));
      foreach (c.window.erasures[k]) c.engine_load.push_back(erasure_entry(c.window.erasures[k]));
      c.engine_load.push_back(end_entry());
    end
  endfunction

  function automatic pre_case new_case(string name, rk_ref_window w, int radius = 0,
                                       bit enable = 1);
    pre_case c = new();
    c.name = name;
    c.window = w;
    c.job = make_job(w, $urandom_range(3), seq_of[w.stype]++, !w.top_open && !w.single_round);
    c.job.predecoder_en = enable;
    c.job.radius = radius_t'(radius);
    return c;
  endfunction

  function automatic pre_case add(pre_case c);
    expect_case(c);
    cases[c.window.stype].push_back(c);
    return c;
  endfunction

  function automatic pre_case add_errors(string name, rk_ref_window w, lane_errors e,
                                         int radius = 0);
    add_defects(w, e);
    return add(new_case(name, w, radius));
  endfunction

  function automatic pre_case add_defect_list(string name, rk_ref_window w, int nodes[$],
                                              int radius = 0);
    w.defects = nodes;
    w.defects.sort();
    return add(new_case(name, w, radius));
  endfunction

  // LATTICE HELPERS
  function automatic int stab_at(int i, int j);
    return i * 8 + (j >> 1);
  endfunction

  function automatic int node_at(int t, int i, int j);
    return t * 128 + stab_at(i, j);
  endfunction

  function automatic int qubit_at(int t, int r, int c);
    return t * 256 + r * 16 + c;
  endfunction

  function automatic void existing_stabs(int stype, int d, output int stabs[$]);
    stabs.delete();
    for (int stab = 0; stab < 128; stab++)
    if (rk_ref_stab_exists(stype, d, stab)) stabs.push_back(stab);
  endfunction

  // Left-boundary X plaquette (i odd, j = 1) or top-row Z plaquette (i = 1, j even)
  function automatic int edge_stab(int stype, int d);
    return (stype == 0) ? stab_at(d / 2 | 1, 1) : stab_at(1, (d / 2) & ~1);
  endfunction

  function automatic void check_model(bit ok, string text);
    if (!ok) fail({"model self-check: ", text});
  endfunction

  // DIRECTED CASES
  function automatic void build_directed(int s);
    rk_ref_window w;
    lane_errors e;
    pre_case c;
    int nodes[$];
    int stabs[$];
    int d;

    // DR-1 chain at d = 7, default radius 3 and a radius of 2
    for (int radius = 0; radius <= 2; radius += 2) begin
      w = make_window(s, 7, 0);
      e = new();
      e.space = '{qubit_at(3, 3, 1), qubit_at(3, 3, 2), qubit_at(3, 3, 3)};
      c = add_errors($sformatf("dr1_radius%0d", radius), w, e, radius);
      if (s == 0) begin
        check_model(w.defects.size() == 2, "DR-1 defect count");
        check_model(w.defects[0] == node_at(3, 3, 1), "DR-1 defect (3,1)");
        check_model(w.defects[1] == node_at(3, 4, 4), "DR-1 defect (4,4)");
        if (radius == 0) check_model(c.escalated.size() == 2, "DR-1 escalates both at R = 3");
      end
    end

    // DR-4: two boundary edges, the first in direction order wins
    w = make_window(s, 5, 0);
    if (s == 0) begin
      c = add_defect_list("dr4", w, '{node_at(2, 1, 1)});
      check_model(c.toggles.size() == 1 && c.toggles[0] == qubit_at(2, 1, 0) && !c.engine,
                  "DR-4 X single to (+1,-1)");
    end else begin
      c = add_defect_list("dr4", w, '{node_at(2, 1, 2)});
      check_model(c.toggles.size() == 1 && c.toggles[0] == qubit_at(2, 0, 2) && !c.engine,
                  "DR-4 Z single to (-1,+1)");
    end

    // Open top comes first at the last round, dropped past the commit region
    w = make_window(s, 5, 0);
    void'(add_defect_list("single_open_top", w, '{w.length * 128 - 128 + edge_stab(s, 5)}));

    // Open bottom comes before the diagonals at round 0
    w = make_window(s, 5, 1);
    void'(add_defect_list("single_open_bottom", w, '{edge_stab(s, 5)}));

    // Unequal weights inside the distance, outside it, and on a time edge
    w = make_window(s, 7, 0);
    e = new();
    e.space = '{qubit_at(2, 3, 3), qubit_at(9, 1, 1)};
    w.weight_space[3*16+4] = 3;
    c = add_errors("unequal_space", w, e);
    check_model(c.escalated.size() == w.defects.size() && c.engine, "unequal weights escalate all");

    w = make_window(s, 7, 0);
    e = new();
    e.space = '{qubit_at(2, 3, 3), qubit_at(9, 1, 1)};
    foreach (w.weight_space[q]) w.weight_space[q] = 5;
    foreach (w.weight_time[k]) w.weight_time[k] = 5;
    w.weight_space[7*16+7] = 1;
    w.weight_time[stab_at(9, 9)] = 6;
    void'(add_errors("unequal_outside_distance", w, e));

    w = make_window(s, 5, 0);
    e = new();
    e.space = '{qubit_at(2, 2, 2)};
    existing_stabs(s, 5, stabs);
    w.weight_time[stabs[stabs.size()-1]] = 1;
    void'(add_errors("unequal_time", w, e));

    // Predecoder disabled
    w = make_window(s, 7, 0);
    e = new();
    e.space = '{qubit_at(2, 3, 3), qubit_at(10, 1, 1)};
    add_defects(w, e);
    void'(add(new_case("disabled", w, 0, 0)));

    // Pairs around the commit boundary at d = 7 (C = 7)
    d = 7;
    w = make_window(s, d, 0);
    e = new();
    e.space = '{qubit_at(d - 1, 1, 1)};
    e.time_edges = '{(d - 1) * 128 + stab_at(6, 6 - s)};
    c = add_errors("straddle_commit", w, e);
    check_model(c.toggles.size() == 1 && c.toggles[0] == qubit_at(d - 1, 1, 1),
                "space pair at C-1 commits");
    check_model(c.cut.size() == 1 && c.cut[0] == stab_at(6, 6 - s), "time pair C-1/C cuts");
    for (int t = d - 3; t <= d; t++) begin
      w = make_window(s, d, 0);
      e = new();
      e.time_edges = '{t * 128 + stab_at(4, 4 - s)};
      void'(add_errors($sformatf("time_pair_%0d_%0d", t, t + 1), w, e));
      w = make_window(s, d, 0);
      e = new();
      e.space = '{qubit_at(t, 3, 3)};
      void'(add_errors($sformatf("space_pair_round_%0d", t), w, e));
    end

    // Erasures up to five rounds from a pair, horizon 3 at d = 7
    for (int gap = -5; gap <= 5; gap++) begin
      w = make_window(s, 7, 0);
      e = new();
      e.space = '{qubit_at(5, 3, 3)};
      e.erasures = '{qubit_at(5 + gap, 6, 0)};
      c = add_errors($sformatf("erasure_at_%0d", gap), w, e);
      check_model(c.engine == (gap >= -4 && gap <= 4), "erasure rounds t-4 to t+4");
    end

    // Erased chain two rounds above a pair, which carries a third defect to it at no cost
    if (s == 0) begin
      w = make_window(s, 7, 0);
      e = new();
      e.space = '{qubit_at(4, 3, 0), qubit_at(6, 2, 2), qubit_at(6, 3, 3), qubit_at(6, 4, 4)};
      e.time_edges = '{node_at(4, 2, 2), node_at(5, 2, 2)};
      e.erasures = '{qubit_at(6, 2, 2), qubit_at(6, 3, 3), qubit_at(6, 4, 4)};
      c = add_errors("erased_chain_above_pair", w, e);
      check_model(w.defects.size() == 3 && c.escalated.size() == 3, "erased chain above a pair");
    end

    // Isolation at exactly R hops and one more, every radius register value
    for (int radius = 0; radius <= 15; radius++) begin
      int hops = (radius == 0) ? 7 : radius;
      for (int extra = 0; extra <= 1; extra++) begin
        w = make_window(s, 15, 0);
        void'(add_defect_list(
            $sformatf(
                "radius_%0d_hops_%0d", radius, hops + extra
            ),
            w,
            '{node_at(2, 0, 0) + edge_stab(s, 15), (2 + hops + extra) * 128 + edge_stab(s, 15)},
            radius
        ));
      end
    end

    // Reach at d = 7 (R = 3). The far defect c has b(c) = 3 and sits b(c) + 1 = 4 hops away, or one
    // hop further. X plaquettes take j from the left boundary, Z plaquettes i from the top row.
    for (int extra = 0; extra <= 1; extra++) begin
      int single = (s == 0) ? node_at(3, 3, 1) : node_at(3, 1, 2);
      int far = (s == 0) ? node_at(4 + extra, 4, 4) : node_at(4 + extra, 4, 3);
      w = make_window(s, 7, 0);
      c = add_defect_list($sformatf("reach_single_%0d_hops", 4 + extra), w, '{single, far});
      check_model(c.engine && (c.escalated.size() == 2 - extra), $sformatf(
                  "single with c at %0d hops", 4 + extra));
    end

    // The open top shortens b(c) to W - t = 2, so the same four hops are out of reach. A closed
    // top keeps b(c) = 3.
    for (int closed = 0; closed <= 1; closed++) begin
      int single = (s == 0) ? node_at(11, 3, 1) : node_at(11, 1, 2);
      int far = (s == 0) ? node_at(12, 4, 4) : node_at(12, 4, 3);
      w = closed ? make_flush(s, 7, 14) : make_window(s, 7, 0);
      c = new_case($sformatf("reach_top_%s", closed ? "closed" : "open"), w);
      if (closed) c.job.flush = 1;
      w.defects = '{single, far};
      void'(add(c));
      check_model(c.escalated.size() == 1 + closed, $sformatf("reach with top closed %0d", closed));
    end

    // Time pair at R + 1 = 4 and 5 hops from a defect with b(c) = 3
    for (int extra = 0; extra <= 1; extra++) begin
      int low = (s == 0) ? node_at(3, 3, 3) : node_at(3, 3, 4);
      w = make_window(s, 7, 0);
      c = add_defect_list($sformatf("reach_pair_%0d_hops", 4 + extra), w,
                          '{low, low + 128, low + (5 + extra) * 128});
      check_model(c.escalated.size() == (extra ? 1 : 3), $sformatf(
                  "pair with c at %0d hops", 4 + extra));
    end

    // Entry array: 32 and 33 held, split across R + 1 and R + 2 rounds, with a lone pair far above
    existing_stabs(s, 15, stabs);
    for (int count = 32; count <= 33; count++) begin
      w = make_window(s, 15, 0);
      nodes.delete();
      for (int k = 0; k < count; k++) nodes.push_back(3 * 128 + stabs[k*3]);
      c = add_defect_list($sformatf("entries_%0d_one_round", count), w, nodes);
      if (count == 33) check_model(c.escalated.size() == 33, "33 in one round escalate");
    end
    for (int span = 8; span <= 9; span++) begin
      w = make_window(s, 15, 0);
      e = new();
      e.space = '{qubit_at(27, 7, 7)};
      add_defects(w, e);
      nodes = w.defects;
      for (int k = 0; k < 20; k++) nodes.push_back(2 * 128 + stabs[k*5]);
      for (int k = 0; k < 13; k++) nodes.push_back((2 + span) * 128 + stabs[k*5+2]);
      c = add_defect_list($sformatf("entries_33_over_%0d_rounds", span + 1), w, nodes);
      check_model((c.escalated.size() == nodes.size()) == (span == 8), "entry window span");
    end

    // Single-round and flush windows
    for (d = 3; d <= 15; d += 4) begin
      w = make_single(s, d);
      void'(add_defect_list($sformatf("single_round_d%0d", d), w, '{edge_stab(s, d)}));
      w = make_flush(s, d, d + 2);
      e = new();
      e.space = '{qubit_at(d, 1, 1), qubit_at(1, d - 2, d - 2)};
      e.time_edges = '{(d + 1) * 128 + stab_at(d / 2, d / 2 + s)};
      void'(add_errors($sformatf("flush_closed_d%0d", d), w, e));
      w = make_flush(s, d, 2 * d);
      w.top_open = 1;
      c = new_case($sformatf("flush_open_top_d%0d", d), w);
      c.job.flush = 1;
      w.defects = '{(2 * d - 1) * 128 + edge_stab(s, d)};
      void'(add(c));
    end

    // Discards
    for (int k = 0; k < 3; k++) begin
      w = make_window(s, 5, 0);
      c = new_case("discard", w);
      c.job.discard = 1;
      c.job.length = '0;
      c.job.erasure_rounds = '0;
      void'(add(c));
    end

    // Run-ahead: the engine holds the first job while the second is all resolved
    w = make_window(s, 7, 0);
    e = new();
    e.space = '{qubit_at(3, 3, 1), qubit_at(3, 3, 2), qubit_at(3, 3, 3)};
    c = add_errors("engine_held", w, e);
    c.engine_hold = RUN_AHEAD_HOLD;
    c.job.patch = 0;
    w = make_window(s, 7, 0);
    e = new();
    e.space = '{qubit_at(2, 3, 3)};
    c = add_errors("taken_ahead", w, e);
    c.run_ahead = 1;
    c.job.patch = 1;
    check_model(!c.engine, "run-ahead job needs no engine");
    w = make_window(s, 7, 0);
    e = new();
    e.space = '{qubit_at(4, 3, 3), qubit_at(4, 5, 1)};
    c = add_errors("after_ahead", w, e);
    c.job.patch = 2;

    // Order FIFO full: three windows without defects while the order sink holds
    nodes.delete();
    for (int k = 0; k < 3; k++) begin
      w = make_window(s, 3, 0);
      c = add_defect_list($sformatf("order_full_%0d", k), w, nodes);
      if (k == 0) c.order_hold = 200;
      check_model(!c.engine, "a window without defects needs no engine");
    end

    // Handoff held: the engine holds the first job, the second waits at the engine port, the third
    // fills the handoff and the fourth bypasses the array while that handoff still waits. Two
    // defects 4 rounds apart escalate under radius 15.
    existing_stabs(s, 7, stabs);
    nodes = '{2 * 128 + stabs[0], 6 * 128 + stabs[stabs.size()-1]};
    for (int k = 0; k < 4; k++) begin
      w = make_window(s, 7, 0);
      w.defects = nodes;
      c = add(new_case($sformatf("handoff_%0d", k), w, 15, k != 3));
      if (k == 0) c.engine_hold = RUN_AHEAD_HOLD;
      check_model(c.engine, "two defects under radius 15 need the engine");
    end
  endfunction

  // RANDOM WINDOWS
  function automatic void build_random(int s, int count);
    int rates[] = '{500, 1000, 1000, 2000, 5000, 10000, 30000};
    for (int k = 0; k < count; k++) begin
      int d = 3 + 2 * $urandom_range(6);
      int kind = $urandom_range(9);
      int radius = ($urandom_range(2) == 0) ? $urandom_range(15) : 0;
      int ppm = rates[$urandom_range(rates.size()-1)];
      rk_ref_window w;
      lane_errors e;
      pre_case c;
      if (kind <= 5) begin
        w = make_window(s, d, $urandom_range(3) == 0);
      end else if (kind == 6) begin
        w = make_single(s, d);
      end else begin
        w = make_flush(s, d, $urandom_range(2 * d, 1));
        if (kind == 9) w.top_open = 1;
      end
      if ($urandom_range(3) == 0) begin
        int weight = $urandom_range(7, 1);
        foreach (w.weight_space[q]) w.weight_space[q] = weight;
        foreach (w.weight_time[b]) w.weight_time[b] = weight;
        if ($urandom_range(1)) w.weight_space[$urandom_range(255)] = $urandom_range(7, 1);
      end
      e = random_errors(w, ppm, ($urandom_range(4) == 0) ? 3000 : 0);
      add_defects(w, e);
      c = new_case($sformatf("random_%0d", k), w, radius, $urandom_range(15) != 0);
      if (kind >= 8) c.job.flush = 1;
      if ($urandom_range(29) == 0) begin
        c.job.discard = 1;
        c.job.length = '0;
        c.job.erasure_rounds = '0;
      end
      c.ready_pct = $urandom_range(100, 30);
      c.load_gap_pct = $urandom_range(3) == 0 ? $urandom_range(50) : 0;
      c.job_gap = $urandom_range(3) == 0 ? $urandom_range(20) : 0;
      c.apply_delay = $urandom_range(6, 1);
      void'(add(c));
    end
  endfunction

  // Heavy d = 15 windows at full rate on every port
  function automatic void build_measured(int s, int count);
    for (int k = 0; k < count; k++) begin
      rk_ref_window w = make_window(s, 15, 0);
      lane_errors e = random_errors(w, MEASURE_PPM, 0);
      pre_case c;
      add_defects(w, e);
      c = add(new_case($sformatf("measured_%0d", k), w));
      c.measure = 1;

      // Start from an empty pipeline
      if (k == 0) c.job_gap = MEASURE_GAP;
    end
  endfunction

  // BENCH PER TYPE
  for (genvar s = 0; s < NUM_TYPES; s++) begin : g_type
    logic job_valid;
    logic job_ready;
    job_t job;
    logic load_valid;
    logic load_ready;
    load_t load;
    logic apply_req;
    patch_t apply_patch;
    seq_t apply_seq;
    logic apply_done;
    dist_mask_t uniform;
    logic eng_job_valid;
    logic eng_job_ready;
    job_t eng_job;
    logic eng_load_valid;
    logic eng_load_ready;
    load_t eng_load;
    logic order_valid;
    logic order_ready;
    pre_order_t order;
    logic corr_valid;
    logic corr_ready;
    pre_corr_t corr;
    logic busy;

    rk_predecoder #(
        .TYPE(stype_e'(s))
    ) u_predecoder (
        .i_clk           (clk),
        .i_rst_n         (rst_n),
        .i_job_valid     (job_valid),
        .o_job_ready     (job_ready),
        .i_job           (job),
        .i_load_valid    (load_valid),
        .o_load_ready    (load_ready),
        .i_load          (load),
        .o_wt_apply_req  (apply_req),
        .o_wt_apply_patch(apply_patch),
        .o_wt_apply_seq  (apply_seq),
        .i_wt_apply_done (apply_done),
        .i_wt_uniform    (uniform),
        .o_eng_job_valid (eng_job_valid),
        .i_eng_job_ready (eng_job_ready),
        .o_eng_job       (eng_job),
        .o_eng_load_valid(eng_load_valid),
        .i_eng_load_ready(eng_load_ready),
        .o_eng_load      (eng_load),
        .o_order_valid   (order_valid),
        .i_order_ready   (order_ready),
        .o_order         (order),
        .o_corr_valid    (corr_valid),
        .i_corr_ready    (corr_ready),
        .o_corr          (corr),
        .o_busy          (busy)
    );

    pre_case to_offer[$];
    pre_case loading[$];
    pre_case to_apply[$];
    pre_case to_engine[$];
    pre_case to_engine_load[$];
    pre_case to_order[$];
    pre_case to_corr[$];
    int finished = 0;
    int engine_jobs = 0;
    int defects = 0;
    int escalations = 0;
    int corrections = 0;

    // Job driver
    int job_wait = 0;
    longint order_hold_until = 0;

    always @(posedge clk) begin
      if (!rst_n) begin
        job_valid <= 1'b0;
        job <= '0;
      end else begin
        if (job_valid && job_ready) begin
          pre_case c;
          c = to_offer.pop_front();
          c.accept_cycle = cycle;
          if (c.order_hold > 0) order_hold_until = cycle + c.order_hold;
          loading.push_back(c);
          to_apply.push_back(c);
          to_order.push_back(c);
          to_corr.push_back(c);
          if (c.engine) begin
            to_engine.push_back(c);
            to_engine_load.push_back(c);
          end
          if (to_offer.size() > 0) job_wait = to_offer[0].job_gap;
          last_progress = cycle;
        end
        if (!(job_valid && !job_ready)) begin
          if (started && to_offer.size() > 0 && job_wait == 0) begin
            job_valid <= 1'b1;
            job <= to_offer[0].job;
          end else begin
            job_valid <= 1'b0;
            job <= job_t'($urandom);
            if (job_wait > 0) job_wait--;
          end
        end
      end
    end

    // Load driver
    int load_position = 0;

    always @(posedge clk) begin
      if (!rst_n) begin
        load_valid <= 1'b0;
        load <= '0;
      end else begin
        if (load_valid && load_ready) begin
          if (load.kind == LOAD_DEFECT) begin
            if (loading[0].first_defect_cycle < 0) loading[0].first_defect_cycle = cycle;
            loading[0].last_defect_cycle = cycle;
          end
          if (load.kind == LOAD_END) begin
            loading[0].load_end_cycle = cycle;
            void'(loading.pop_front());
            load_position = 0;
          end else begin
            load_position++;
          end
          last_progress = cycle;
        end
        if (!(load_valid && !load_ready)) begin
          if (loading.size() > 0 && $urandom_range(99) >= loading[0].load_gap_pct) begin
            load_valid <= 1'b1;
            load <= loading[0].load[load_position];
          end else begin
            load_valid <= 1'b0;
            load <= load_t'($urandom);
          end
        end
      end
    end

    // Weight apply responder. The uniform mask is noise except in the done cycle.
    pre_case apply_case;
    bit applying = 0;
    bit apply_pulsed = 0;
    int apply_wait = 0;

    function automatic bit apply_matches(pre_case c);
      return apply_patch == c.job.patch && apply_seq == c.job.seq;
    endfunction

    always @(posedge clk) begin
      apply_done <= 1'b0;
      uniform <= dist_mask_t'($urandom);
      if (!rst_n) begin
        applying = 0;
        apply_pulsed = 0;
      end else if (applying) begin
        if (!apply_req)
          fail($sformatf(
               "type %0d: o_wt_apply_req dropped before done, %s", s, case_text(apply_case)));
        else if (!apply_matches(apply_case))
          fail($sformatf("type %0d: apply patch or seq changed while held", s));
        if (apply_wait > 0) begin
          apply_wait--;
        end else begin
          applying = 0;
          apply_pulsed = 1;
          apply_case.applies++;
          apply_done <= 1'b1;
          uniform <= apply_case.uniform;
          last_progress = cycle;
        end
      end else if (apply_req && !apply_pulsed) begin
        // A discard may skip its apply
        while (to_apply.size() > 0 && to_apply[0].job.discard && !apply_matches(
            to_apply[0]
        ))
        void'(to_apply.pop_front());
        if (to_apply.size() == 0) begin
          // A request in the cycle of the job handshake is taken up at the next edge.
          if (!(job_valid && job_ready))
            fail($sformatf(
                 "type %0d: apply request for patch %0d seq %0d with no job waiting",
                 s,
                 apply_patch,
                 apply_seq
                 ));
        end else if (!apply_matches(to_apply[0])) begin
          fail($sformatf(
               "type %0d: apply request for patch %0d seq %0d, next job is %s",
               s,
               apply_patch,
               apply_seq,
               case_text(
                   to_apply[0]
               )
               ));
          void'(to_apply.pop_front());
        end else begin
          apply_case = to_apply.pop_front();
          applying   = 1;
          apply_wait = apply_case.apply_delay - 1;
        end
      end else begin
        apply_pulsed = 0;
      end
    end

    // Engine job sink
    longint hold_until = 0;

    function automatic int sink_pct(const ref pre_case queue[$]);
      return (queue.size() > 0) ? queue[0].ready_pct : 100;
    endfunction

    always @(posedge clk) begin
      if (!rst_n) begin
        eng_job_ready <= 1'b0;
      end else begin
        if (eng_job_valid && eng_job_ready) begin
          if (to_engine.size() == 0) begin
            fail($sformatf("type %0d: engine job seq %0d not expected", s, eng_job.seq));
          end else begin
            pre_case c;
            c = to_engine.pop_front();
            engine_jobs++;
            if (eng_job !== c.job)
              fail($sformatf(
                   "type %0d: engine job %h, expected %h, %s", s, eng_job, c.job, case_text(c)));
            if (!c.job.discard && c.applies != 1)
              fail($sformatf(
                   "type %0d: engine job before its weights were applied, %s", s, case_text(c)));
          end
          last_progress = cycle;
        end
        eng_job_ready <= cycle + 1 >= hold_until && $urandom_range(99) < sink_pct(to_engine);
      end
    end

    // Engine load sink
    int engine_position = 0;

    always @(posedge clk) begin
      if (!rst_n) begin
        eng_load_ready <= 1'b0;
      end else begin
        if (eng_load_valid && eng_load_ready) begin
          if (to_engine_load.size() == 0) begin
            fail($sformatf("type %0d: engine load %s not expected", s, load_text(eng_load)));
          end else begin
            pre_case c;
            load_t   want;
            c = to_engine_load[0];
            want = c.engine_load[engine_position];
            if (eng_load.kind == LOAD_DEFECT) escalations++;
            if (eng_load !== want)
              fail($sformatf(
                   "type %0d: engine load entry %0d is %s, expected %s, escalated %s, %s",
                   s,
                   engine_position,
                   load_text(
                       eng_load
                   ),
                   load_text(
                       want
                   ),
                   node_text(
                       c.escalated
                   ),
                   case_text(
                       c
                   )
                   ));
            engine_position++;
            if (eng_load.kind == LOAD_END || engine_position == c.engine_load.size()) begin
              void'(to_engine_load.pop_front());
              engine_position = 0;
              c.engine_end_cycle = cycle;
              if (c.engine_hold > 0) hold_until = cycle + c.engine_hold;
            end
          end
          last_progress = cycle;
        end
        eng_load_ready <= cycle + 1 >= hold_until && $urandom_range(99) < sink_pct(to_engine_load);
      end
    end

    // Run-ahead check at the end of a hold
    pre_case held_case;

    always @(posedge clk) begin
      if (rst_n && hold_until != 0 && cycle == hold_until) begin
        foreach (cases[s][k]) begin
          if (cases[s][k].run_ahead && cases[s][k].load_end_cycle < 0 &&
              cases[s][k-1].load_end_cycle >= 0 && cases[s][k-1].engine_hold > 0)
            fail($sformatf(
                 "type %0d: %s not taken while the engine held the job before it",
                 s,
                 cases[s][k].name
                 ));
        end
      end
    end

    // Order sink
    always @(posedge clk) begin
      if (!rst_n) begin
        order_ready <= 1'b0;
      end else begin
        if (order_valid && order_ready) begin
          if (to_order.size() == 0) begin
            fail($sformatf("type %0d: order record seq %0d not expected", s, order.job.seq));
          end else begin
            pre_case c;
            c = to_order.pop_front();
            if (order.job !== c.job || order.engine !== c.engine)
              fail($sformatf(
                   "type %0d: order record engine %0d job %h, expected engine %0d, %s",
                   s,
                   order.engine,
                   order.job,
                   c.engine,
                   case_text(
                       c
                   )
                   ));
          end
          last_progress = cycle;
        end
        order_ready <= cycle + 1 >= order_hold_until && $urandom_range(99) < sink_pct(to_order);
      end
    end

    // Correction sink, a multiset per job
    int got_toggles[$];
    int got_cut[$];

    function automatic bit same_set(int got[$], int want[$]);
      int a[$] = got;
      int b[$] = want;
      a.sort();
      b.sort();
      return a == b;
    endfunction

    always @(posedge clk) begin
      if (!rst_n) begin
        corr_ready <= 1'b0;
      end else begin
        if (corr_valid && corr_ready) begin
          if (to_corr.size() == 0) begin
            fail($sformatf("type %0d: correction kind %0d not expected", s, corr.kind));
          end else begin
            pre_case c;
            c = to_corr[0];
            case (corr.kind)
              PRE_TOGGLE: got_toggles.push_back(int'(corr.t) * 256 + int'(corr.qubit));
              PRE_CUT: got_cut.push_back(int'(corr.stab));
              PRE_END: begin
                if (!same_set(got_toggles, c.toggles) || !same_set(got_cut, c.cut))
                  fail($sformatf(
                       "type %0d: corrections toggles %s cut %p, expected toggles %s cut %p, %s",
                       s,
                       toggle_text(
                           got_toggles
                       ),
                       got_cut,
                       toggle_text(
                           c.toggles
                       ),
                       c.cut,
                       case_text(
                           c
                       )
                       ));
                corrections += got_toggles.size() + got_cut.size();
                defects += c.window.defects.size();
                got_toggles.delete();
                got_cut.delete();
                c.done_cycle = cycle;
                void'(to_corr.pop_front());
                finished++;
              end
              default: fail($sformatf("type %0d: correction kind %0d", s, corr.kind));
            endcase
          end
          last_progress = cycle;
        end
        corr_ready <= $urandom_range(99) < sink_pct(to_corr);
      end
    end

    // Protocol
    always @(posedge clk) begin
      if (rst_n && started) begin
        if ((eng_job_valid || eng_load_valid || order_valid || corr_valid || apply_req) && !busy)
          fail($sformatf("type %0d: output pending while o_busy is low", s));
        if ((eng_job_valid && $isunknown(
                eng_job
            )) || (eng_load_valid && $isunknown(
                eng_load
            )) || (order_valid && $isunknown(
                order
            )) || (corr_valid && $isunknown(
                corr.kind
            )))
          fail($sformatf("type %0d: unknown bits on a valid output", s));
        if ($isunknown(
                {
                  job_ready,
                  load_ready,
                  apply_req,
                  eng_job_valid,
                  eng_load_valid,
                  order_valid,
                  corr_valid,
                  busy
                }
            ))
          fail($sformatf("type %0d: unknown handshake bit", s));
      end
    end
  end

  // RUN
  function automatic bit all_done();
    return g_type[0].finished == cases[0].size() && g_type[1].finished == cases[1].size() &&
        g_type[0].to_engine.size() == 0 && g_type[1].to_engine.size() == 0 &&
        g_type[0].to_engine_load.size() == 0 && g_type[1].to_engine_load.size() == 0 &&
        g_type[0].to_order.size() == 0 && g_type[1].to_order.size() == 0;
  endfunction

  task automatic report_type(int s, pre_case list[$], int engine_jobs, int defects, int escalations,
                             int corrections);
    longint first = -1;
    longint last = -1;
    longint intake = 0;
    longint to_first = 0;
    longint to_end = 0;
    longint to_done = 0;
    longint to_next = 0;
    int followed = 0;
    int measured = 0;
    int gaps = 0;
    foreach (list[k]) begin
      if (!list[k].job.discard && list[k].applies != 1)
        fail($sformatf("type %0d: %0d applies for %s", s, list[k].applies, list[k].name));
      if (!list[k].measure) continue;
      if (first < 0) first = list[k].accept_cycle;
      last = list[k].done_cycle;
      measured += list[k].window.defects.size();
      to_first += list[k].first_defect_cycle - list[k].accept_cycle;
      to_end += list[k].load_end_cycle - list[k].last_defect_cycle;
      to_done += list[k].done_cycle - list[k].load_end_cycle;
      if (k > 0 && list[k-1].measure && list[k-1].engine_end_cycle >= 0) begin
        to_next += list[k].accept_cycle - list[k-1].engine_end_cycle;
        followed++;
      end
      if (list[k].window.defects.size() < 2) continue;
      intake += list[k].last_defect_cycle - list[k].first_defect_cycle;
      gaps += list[k].window.defects.size() - 1;
    end
    $display(
        "type %0d: %0d windows, %0d to the engine, %0d defects, %0d escalated, %0d corrections", s,
        list.size(), engine_jobs, defects, escalations, corrections);
    if (measured > 0) begin
      real rate = real'(last - first) / real'(measured);
      $display(
          "FIGURE predecoder type %0d: %0.2f cycles per defect (%0d defects, %0d windows, d = 15, p = %0.1f%%)",
          s, rate, measured, MEASURE_WINDOWS, MEASURE_PPM / 1.0e4);
      $display("FIGURE predecoder type %0d: %0.2f cycles between defects taken within a window", s,
               real'(intake) / real'(gaps));
      $display(
          "type %0d: mean cycles per window from job to first defect %0.1f, last defect to LOAD_END %0.1f, LOAD_END to PRE_END %0.1f",
          s, real'(to_first) / MEASURE_WINDOWS, real'(to_end) / MEASURE_WINDOWS,
          real'(to_done) / MEASURE_WINDOWS);
      if (followed > 0)
        $display(
            "type %0d: mean cycles from the engine LOAD_END of a window to the next job %0.1f",
            s,
            real'(to_next) / followed
        );
      if (rate > CYCLES_PER_DEFECT_TARGET)
        fail($sformatf(
             "type %0d: %0.2f cycles per defect, target %0.1f", s, rate, CYCLES_PER_DEFECT_TARGET));
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES || (started && cycle - last_progress > HANG_CYCLES)) begin
      $display(
          "ERROR cycle %0d: no progress, left X: offer %0d load %0d engine %0d/%0d order %0d corrections %0d, Z: offer %0d load %0d engine %0d/%0d order %0d corrections %0d",
          cycle, g_type[0].to_offer.size(), g_type[0].loading.size(), g_type[0].to_engine.size(),
          g_type[0].to_engine_load.size(), g_type[0].to_order.size(), g_type[0].to_corr.size(),
          g_type[1].to_offer.size(), g_type[1].loading.size(), g_type[1].to_engine.size(),
          g_type[1].to_engine_load.size(), g_type[1].to_order.size(), g_type[1].to_corr.size());
      if (g_type[0].to_corr.size() > 0) $display("X waits on %s", case_text(g_type[0].to_corr[0]));
      if (g_type[1].to_corr.size() > 0) $display("Z waits on %s", case_text(g_type[1].to_corr[0]));
      $display("TEST FAILED tb_predecoder: hang");
      $finish;
    end
  end

  initial begin
    int random_windows = RANDOM_WINDOWS;
    void'($value$plusargs("WINDOWS=%d", random_windows));
    for (int s = 0; s < NUM_TYPES; s++) begin
      build_directed(s);
      build_random(s, random_windows);
      build_measured(s, MEASURE_WINDOWS);
    end
    g_type[0].to_offer = cases[0];
    g_type[1].to_offer = cases[1];

    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    started <= 1'b1;
    last_progress = cycle;

    while (!all_done()) @(posedge clk);
    repeat (IDLE_CYCLES) @(posedge clk);
    if (g_type[0].busy || g_type[1].busy) fail("o_busy high with nothing left");

    report_type(0, cases[0], g_type[0].engine_jobs, g_type[0].defects, g_type[0].escalations,
                g_type[0].corrections);
    report_type(1, cases[1], g_type[1].engine_jobs, g_type[1].defects, g_type[1].escalations,
                g_type[1].corrections);
    if (errors == 0) $display("TEST PASSED tb_predecoder");
    else $display("TEST FAILED tb_predecoder: %0d errors", errors);
    $finish;
  end

endmodule
