module tb_ref_decoder;
  import rk_ref_decoder_pkg::*;

  int errors = 0;
  int cases = 0;

  function automatic string list_text(int values[$]);
    string text = "{";
    foreach (values[k]) begin
      if (k > 0) text = {text, " "};
      text = {text, $sformatf("%0d", values[k])};
    end
    return {text, "}"};
  endfunction

  function automatic void expect_result(string name, rk_ref_window w, int toggles[$], int cut[$],
                                        int visits, int unions, int nodes, int steps);
    rk_ref_result result = rk_ref_decode(w);
    bit ok = result.check_errors == 0 && result.toggles == toggles && result.cut == cut &&
        result.frontier_visits == visits && result.unions == unions && result.cluster_nodes == nodes &&
        result.growth_steps == steps;
    cases++;
    if (!ok) begin
      errors++;
      $display("MISMATCH %s: toggles %s cut %s work %0d/%0d/%0d/%0d checks %0d", name, list_text(
               result.toggles), list_text(result.cut), result.frontier_visits, result.unions,
               result.cluster_nodes, result.growth_steps, result.check_errors);
      $display("  expected toggles %s cut %s work %0d/%0d/%0d/%0d", list_text(toggles), list_text(
               cut), visits, unions, nodes, steps);
    end
  endfunction

  function automatic rk_ref_window single_d3(int stype);
    rk_ref_window w = new();
    w.stype = stype;
    w.distance = 3;
    w.length = 1;
    w.commit_len = 1;
    w.top_open = 0;
    w.single_round = 1;
    return w;
  endfunction

  // Phenomenological noise on the window graph. Defects are the endpoints of the flipped edges.
  function automatic rk_ref_window random_window(int stype, int d, int rounds, real p,
                                                 int erasure_permille);
    rk_ref_window w = new();
    bit flips[4096];
    w.stype = stype;
    w.distance = d;
    w.length = rounds;
    w.commit_len = (rounds + 1) / 2;
    w.top_open = 1;
    w.bottom_open = $urandom_range(1);
    foreach (flips[k]) flips[k] = 0;
    for (int t = 0; t < rounds; t++) begin
      for (int r = 0; r < d; r++) begin
        for (int c = 0; c < d; c++) begin
          int a, b;
          bit erased = ($urandom_range(999) < erasure_permille);
          bit flip = erased ? $urandom_range(1) : ($urandom_range(999999) < p * 1e6);
          rk_ref_qubit_ends(stype, d, r, c, a, b);
          if (erased) w.erasures.push_back(t * 256 + r * 16 + c);
          if (flip && a >= 0) flips[t*128+a] ^= 1;
          if (flip && b >= 0) flips[t*128+b] ^= 1;
        end
      end
      for (int stab = 0; stab < 128; stab++) begin
        if (!rk_ref_stab_exists(stype, d, stab)) continue;
        if ($urandom_range(999999) < p * 1e6) begin
          flips[t*128+stab] ^= 1;
          if (t + 1 < rounds) flips[(t+1)*128+stab] ^= 1;
        end
      end
    end
    foreach (flips[n]) if (flips[n]) w.defects.push_back(n);
    for (int k = 0; k < 256; k++) w.weight_space[k] = $urandom_range(7, 1);
    for (int k = 0; k < 128; k++) w.weight_time[k] = $urandom_range(7, 1);
    return w;
  endfunction

  // Errors on qubits q0 and q1 (index r * 5 + c, -1 for none), single round at d = 5. The residual
  // is a logical when it overlaps column 0 (X plaquettes) or row 0 (Z plaquettes) an odd number of
  // times.
  function automatic bit exhaustive_case(int stype, int q0, int q1);
    rk_ref_window w = new();
    rk_ref_result result;
    bit flips[128];
    bit residual[256];
    int overlap = 0;
    int qubits[$];
    w.stype = stype;
    w.distance = 5;
    w.length = 1;
    w.commit_len = 1;
    w.top_open = 0;
    w.single_round = 1;
    foreach (flips[k]) flips[k] = 0;
    foreach (residual[k]) residual[k] = 0;
    if (q0 >= 0) qubits.push_back(q0);
    qubits.push_back(q1);
    foreach (qubits[k]) begin
      int a, b;
      int r = qubits[k] / 5;
      int c = qubits[k] % 5;
      rk_ref_qubit_ends(stype, 5, r, c, a, b);
      if (a >= 0) flips[a] ^= 1;
      if (b >= 0) flips[b] ^= 1;
      residual[r*16+c] ^= 1;
    end
    foreach (flips[n]) if (flips[n]) w.defects.push_back(n);
    result = rk_ref_decode(w);
    foreach (result.toggles[k]) residual[result.toggles[k]&255] ^= 1;
    for (int k = 0; k < 5; k++) overlap += residual[stype?k : k*16];
    return result.check_errors == 0 && overlap % 2 == 0;
  endfunction

  initial run_test();

  task automatic run_test();
    rk_ref_window w;
    int a, b;
    int plaquettes;
    longint start_ms;
    process::self().srandom(7);

    // LATTICE COUNTS
    for (int d = 3; d <= 15; d += 2) begin
      for (int stype = 0; stype < 2; stype++) begin
        plaquettes = 0;
        for (int stab = 0; stab < 128; stab++) plaquettes += rk_ref_stab_exists(stype, d, stab);
        if (plaquettes != (d * d - 1) / 2) begin
          errors++;
          $display("MISMATCH d=%0d type %0d has %0d plaquettes", d, stype, plaquettes);
        end
      end
    end
    rk_ref_qubit_ends(0, 3, 0, 1, a, b);
    if (a != 1 || b != 8) begin
      errors++;
      $display("MISMATCH qubit (0,1) of X ends %0d %0d", a, b);
    end
    rk_ref_qubit_ends(1, 3, 0, 0, a, b);
    if (a != -1 || b != 8) begin
      errors++;
      $display("MISMATCH qubit (0,0) of Z ends %0d %0d", a, b);
    end

    // HAND-WORKED d = 3 X CASES
    // Single defect at (1,1): four boundary-equal ways out, the first union to the boundary wins.
    w = single_d3(0);
    w.defects = '{8};
    expect_result("single defect", w, '{16}, '{}, 2, 3, 3, 2);

    // Data error on (1,1) joins (1,1) and (2,2) in one step.
    w = single_d3(0);
    w.defects = '{8, 17};
    expect_result("interior pair", w, '{17}, '{}, 2, 1, 2, 1);

    // Measurement error on (1,1) in round 0 of a two-round window, cut at round 1.
    w = new();
    w.length = 2;
    w.commit_len = 1;
    w.defects = '{8, 136};
    expect_result("measurement error", w, '{}, '{8}, 2, 1, 2, 1);

    // A light boundary edge on (0,0) wins after one step.
    w = single_d3(0);
    w.weight_space[0] = 1;
    w.defects = '{8};
    expect_result("light boundary", w, '{0}, '{}, 1, 1, 1, 1);

    // Erased (1,1) with its error: fused at load, no growth.
    w = single_d3(0);
    w.defects = '{8, 17};
    w.erasures = '{17};
    expect_result("erased pair", w, '{17}, '{}, 0, 1, 2, 0);

    // Erased (1,1) without an error on it: both ends enter F0 and nothing is corrected.
    w = single_d3(0);
    w.erasures = '{17};
    expect_result("erasure alone", w, '{}, '{}, 0, 1, 2, 0);

    // Erased (1,1) and a defect at (1,1): the cluster grows from both ends and reaches the
    // boundary through (1,0).
    w = single_d3(0);
    w.defects = '{8};
    w.erasures = '{17};
    expect_result("erasure and single", w, '{16}, '{}, 4, 4, 4, 2);

    // Open bottom: with weight-1 time edges the defect takes its upper neighbour, then leaves
    // through the bottom, which is dropped.
    w = new();
    w.length = 2;
    w.commit_len = 1;
    w.bottom_open = 1;
    w.weight_time[8] = 1;
    w.defects = '{8};
    expect_result("open bottom", w, '{}, '{}, 1, 2, 2, 1);

    // Open top: defect in the last round with a light time edge toggles the cut when C = W.
    w = new();
    w.length = 2;
    w.commit_len = 2;
    w.weight_time[17] = 1;
    w.defects = '{128 + 17};
    expect_result("open top at C = W", w, '{}, '{17}, 1, 2, 2, 1);

    // EXHAUSTIVE WEIGHT 2 AT d = 5
    for (int stype = 0; stype < 2; stype++) begin
      for (int q0 = -1; q0 < 25; q0++) begin
        for (int q1 = q0 + 1; q1 < 25; q1++) begin
          if (!exhaustive_case(stype, q0, q1)) begin
            errors++;
            $display("MISMATCH type %0d errors on qubits %0d %0d give a logical", stype, q0, q1);
          end
          cases++;
        end
      end
    end

    // RANDOM WINDOWS, INTERNAL CHECKS ONLY
    for (int k = 0; k < 300; k++) begin
      int d = 3 + 2 * $urandom_range(6);
      rk_ref_result result;
      w = random_window(
          $urandom_range(
              1
          ),
          d,
          2 * d,
          0.001 * (1 + $urandom_range(
              30
          )),
          $urandom_range(
              3) == 0 ? 20 : 0
      );
      result = rk_ref_decode(w);
      cases++;
      if (result.check_errors != 0) begin
        errors++;
        $display("MISMATCH random window %0d at d=%0d failed %0d checks", k, d,
                 result.check_errors);
      end
    end

    // SPEED AT d = 15
    start_ms = 0;
    for (int k = 0; k < 20; k++) begin
      rk_ref_result result;
      w = random_window(k & 1, 15, 30, 0.01, 0);
      result = rk_ref_decode(w);
      if (result.check_errors != 0) errors++;
    end

    if (errors == 0) $display("TEST PASSED tb_ref_decoder: %0d cases", cases);
    else $display("TEST FAILED tb_ref_decoder: %0d of %0d cases", errors, cases);
    if (errors != 0) $fatal(1);
    $finish;
  endtask

endmodule
