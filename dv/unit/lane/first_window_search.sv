// Model-only search for fault sets that fail logically at the start of a stream.
module first_window_search;
  import rk_ref_decoder_pkg::*;
  import rk_ref_model_pkg::*;
  import rk_tb_env_pkg::*;

  typedef struct {
    int round;
    bit measurement;  // outcome flip of plaquette (row, column), otherwise a data flip
    int row;
    int column;
  } fault_t;

  function automatic bit [31:0] cfg_word(int d);
    bit [31:0] value = '0;
    value[0]   = 1;
    value[7:4] = d[3:0];
    return value;
  endfunction

  // Perfect single-round decode of what the stream leaves, as the threshold run closes an experiment
  function automatic qubit_bits_t readout(int s, int d, stab_bits_t defects);
    rk_ref_window window = new();
    rk_ref_result result;
    qubit_bits_t  correction = '0;
    window.stype = s;
    window.distance = d;
    window.length = 1;
    window.commit_len = 1;
    window.top_open = 0;
    window.single_round = 1;
    for (int b = 0; b < 128; b++) if (defects[b]) window.defects.push_back(b);
    result = rk_ref_decode(window);
    foreach (result.toggles[k]) correction[result.toggles[k]&255] ^= 1;
    return correction;
  endfunction

  // One stream of 3d rounds after a quiet reference, closed by a final round. Returns 1 when the
  // logical parity of type s has changed.
  function automatic bit stream_fails(int d, int s, fault_t faults[$]);
    rk_block_model model = new();
    rk_plant_log log = new();
    rk_plant plant = new(0, 1, log);
    int rounds = 3 * d;
    qubit_bits_t net;

    void'(model.write_patch_cfg(0, cfg_word(d)));
    plant.set_distance(d);
    foreach (faults[k]) begin
      int key = 1 + faults[k].round;
      if (faults[k].measurement) begin
        if (!plant.inject_meas[s].exists(key)) plant.inject_meas[s][key] = '0;
        plant.inject_meas[s][key][faults[k].row*8+(faults[k].column>>1)] ^= 1;
      end else if (s == 0) begin
        if (!plant.inject_z.exists(key)) plant.inject_z[key] = '0;
        plant.inject_z[key][faults[k].row*16+faults[k].column] ^= 1;
      end else begin
        if (!plant.inject_x.exists(key)) plant.inject_x[key] = '0;
        plant.inject_x[key][faults[k].row*16+faults[k].column] ^= 1;
      end
    end

    for (int r = 0; r <= rounds; r++) begin
      model.accept_packet(plant.next_round(r == 0, r == rounds));
      for (int t = 0; t < NUM_TYPES; t++)
      while (model.has_job(0, t)) void'(model.next_update(0, t, STATUS_OK));
    end
    foreach (model.errors[k]) $display("ERROR model: %s", model.errors[k]);

    net = ((s == 0) ? plant.error_z : plant.error_x) ^ model.frame[0][s];
    net ^= readout(s, d, syndrome(s, d, net));
    return ^(net & logical_support(s, d));
  endfunction

  function automatic string fault_text(int s, fault_t fault);
    string kind = fault.measurement ? "M" : ((s == 0) ? "Z" : "X");
    return $sformatf("%0d:%s(%0d,%0d)", fault.round, kind, fault.row, fault.column);
  endfunction

  // Next set of k candidate indices in lexical order, 0 after the last one
  function automatic bit next_set(ref int index[$], input int candidates);
    int k = index.size();
    int a = k - 1;
    while (a >= 0 && index[a] == candidates - k + a) a--;
    if (a < 0) return 0;
    index[a]++;
    for (int b = a + 1; b < k; b++) index[b] = index[b-1] + 1;
    return 1;
  endfunction

  // Every set of +K faults of one type (+TYPE 0 for Z flips and X plaquette outcomes, 1 for X flips
  // and Z plaquette outcomes) in stream rounds 0 to +ROUNDS at distance +D
  task automatic search();
    int d = 5;
    int k = 2;
    int last_round = 0;
    int s = 1;
    int index[$];
    int sets = 0;
    int failing = 0;
    fault_t candidates[$];

    void'($value$plusargs("D=%d", d));
    void'($value$plusargs("K=%d", k));
    void'($value$plusargs("ROUNDS=%d", last_round));
    void'($value$plusargs("TYPE=%d", s));
    for (int t = 0; t <= last_round; t++) begin
      for (int r = 0; r < d; r++) for (int c = 0; c < d; c++) candidates.push_back('{t, 0, r, c});
      for (int i = 0; i <= d; i++)
      for (int j = 0; j <= d; j++)
      if (plaq_exists_ij(s, d, i, j)) candidates.push_back('{t, 1, i, j});
    end
    for (int a = 0; a < k; a++) index.push_back(a);

    do begin
      fault_t faults[$];
      foreach (index[a]) faults.push_back(candidates[index[a]]);
      sets++;
      if (stream_fails(d, s, faults)) begin
        string text = "";
        failing++;
        foreach (faults[a]) text = {text, " ", fault_text(s, faults[a])};
        $display("FAILED d %0d k %0d type %0d:%s", d, k, s, text);
      end

      // Let time move on, because the simulator frees class objects only then
      #1;
    end while (next_set(
        index, candidates.size()
    ));

    $display(
        "FIGURE first window d %0d k %0d type %0d rounds 0 to %0d: %0d candidates, %0d sets, %0d failing",
        d, k, s, last_round, candidates.size(), sets, failing);
  endtask

  initial begin
    search();
    $finish;
  end
endmodule
