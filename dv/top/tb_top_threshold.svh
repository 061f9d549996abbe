// THRESHOLD STRATA

// An experiment is one stream of 3d rounds after a quiet reference, ending with a final round. Its
// fault locations are an X and a Z flip of every data qubit in every round, and a flip of every
// plaquette outcome in every round but the final one, which the plant measures perfectly.
function automatic int threshold_rounds(int d);
  return 3 * d;
endfunction

function automatic int threshold_locations(int d);
  int rounds = threshold_rounds(d);
  return 2 * rounds * d * d + (rounds - 1) * (d * d - 1);
endfunction

// Places fault number loc of an experiment whose reference is plant round base.
function automatic void threshold_place(int p, int d, bit [15:0] base, int loc, int plaquettes[$]);
  int data_locations = 2 * threshold_rounds(d) * d * d;
  int key;
  if (loc < data_locations) begin
    int r = loc / (2 * d * d);
    int pauli = (loc % (2 * d * d)) / (d * d);
    int q = loc % (d * d);
    qubit_bits_t flip = 256'(1) << qubit(q / d, q % d);
    key = int'(base + 16'(1 + r));
    if (pauli == 0) begin
      if (!plants[p].inject_x.exists(key)) plants[p].inject_x[key] = '0;
      plants[p].inject_x[key] ^= flip;
    end else begin
      if (!plants[p].inject_z.exists(key)) plants[p].inject_z[key] = '0;
      plants[p].inject_z[key] ^= flip;
    end
  end else begin
    int m = loc - data_locations;
    int plaquette = plaquettes[m%(d*d-1)];
    int s = plaquette >> 7;
    key = int'(base + 16'(1 + m / (d * d - 1)));
    if (!plants[p].inject_meas[s].exists(key)) plants[p].inject_meas[s][key] = '0;
    plants[p].inject_meas[s][key] ^= 128'(1) << (plaquette & 127);
  end
endfunction

// The open bottom of a stream's first window can take round-0 defects as errors of the reference, so
// a stream may end with a data error that still has a syndrome. We finish every experiment with a
// perfect single-round decode of that syndrome, as a final readout would, and apply it to the plant so
// that the next experiment starts clean. Left in place, such errors would be decoded together with
// the next experiment's and turn up as its failures.
function automatic qubit_bits_t threshold_readout(int s, int d, stab_bits_t defects);
  rk_ref_decoder_pkg::rk_ref_window window = new();
  rk_ref_decoder_pkg::rk_ref_result result;
  qubit_bits_t correction = '0;
  window.stype = s;
  window.distance = d;
  window.length = 1;
  window.commit_len = 1;
  window.top_open = 0;
  window.single_round = 1;
  for (int b = 0; b < 128; b++) if (defects[b]) window.defects.push_back(b);
  result = rk_ref_decoder_pkg::rk_ref_decode(window);
  foreach (result.toggles[k]) correction[result.toggles[k]&255] ^= 1;
  return correction;
endfunction

// Window round and place of a fault: X or Z on data (r,c), or M on plaquette (type, i, jj)
function automatic string threshold_location_text(int d, int loc, int plaquettes[$]);
  int data_locations = 2 * threshold_rounds(d) * d * d;
  int q = loc % (d * d);
  int m = loc - data_locations;
  int plaquette;
  if (loc < data_locations)
    return $sformatf(
        "%0d:%s(%0d,%0d)",
        loc / (2 * d * d),
        ((loc % (2 * d * d)) < d * d) ? "X" : "Z",
        q / d,
        q % d
    );
  plaquette = plaquettes[m%(d*d-1)];
  return $sformatf(
      "%0d:M(%0d,%0d,%0d)", m / (d * d - 1), plaquette >> 7, (plaquette >> 3) & 15, plaquette & 7
  );
endfunction

// Logical parity of the data errors times a frame after the readout decode, per type
function automatic void threshold_parity(int p, int d, qubit_bits_t frame[2], output bit parity[2],
                                         output qubit_bits_t readout[2]);
  for (int s = 0; s < 2; s++) begin
    qubit_bits_t net = ((s == 0) ? plants[p].error_z : plants[p].error_x) ^ frame[s];
    readout[s] = threshold_readout(s, d, syndrome(s, d, net));
    net ^= readout[s];
    if (syndrome(s, d, net) != 0)
      error($sformatf("patch %0d type %0d: readout decode left a syndrome", p, s));
    parity[s] = ^(net & logical_support(s, d));
  end
endfunction

// A failure is a change of either logical parity over the experiment, in the design's frame and in
// the model's.
task automatic threshold_experiment(int p, int d, int k, rk_rng rng, int plaquettes[$],
                                    output bit failed_rtl, output bit failed_model);
  int rounds = threshold_rounds(d);
  bit [15:0] base = plants[p].round;
  bit picked[int];
  rk_syn_packet pkt;
  qubit_bits_t frame[2];
  bit before_rtl[2];
  bit before_model[2];
  bit after_rtl[2];
  bit after_model[2];
  qubit_bits_t readout[2];

  frame = frame_check.frame[p];
  threshold_parity(p, d, frame, before_rtl, readout);
  if (readout[0] != 0 || readout[1] != 0)
    error($sformatf("patch %0d: experiment starts with a syndrome", p));
  frame = model.frame[p];
  threshold_parity(p, d, frame, before_model, readout);

  while (picked.size() < k) picked[rng.below(threshold_locations(d))] = 1;
  foreach (picked[loc]) threshold_place(p, d, base, loc, plaquettes);

  for (int r = 0; r <= rounds; r++) begin
    plants[p].set_distance(d);
    pkt = plants[p].next_round(r == 0, r == rounds);
    offer(pkt);
    wait_cycles(ROUND_CYCLES);
  end

  // The final round closes the flush window when it is accepted, and the window's packet empties
  // the model's queue.
  while (pkt.accept_cycle == 0) @(negedge clk);
  while (model.has_job(p, 0) || model.has_job(p, 1)) @(negedge clk);

  frame = model.frame[p];
  threshold_parity(p, d, frame, after_model, readout);
  frame = frame_check.frame[p];
  threshold_parity(p, d, frame, after_rtl, readout);
  plants[p].error_z ^= readout[0];
  plants[p].error_x ^= readout[1];
  failed_rtl   = after_rtl != before_rtl;
  failed_model = after_model != before_model;
  if (failed_rtl && $test$plusargs("SHOW_FAILURES")) begin
    string text = "";
    foreach (picked[loc]) text = {text, " ", threshold_location_text(d, loc, plaquettes)};
    $display("FAILED d %0d k %0d patch %0d first round %0d:%s", d, k, p, base + 16'd1, text);
  end

  for (int r = 0; r <= rounds; r++) begin
    int key = int'(base + 16'(r));
    plants[p].inject_x.delete(key);
    plants[p].inject_z.delete(key);
    plants[p].inject_meas[0].delete(key);
    plants[p].inject_meas[1].delete(key);
  end
endtask

// Experiments p, p + 4, p + 8 and so on of a stratum, on patch p
task automatic threshold_patch(int p, int d, int k, int experiments, int plaquettes[$],
                               output int failures_rtl, output int failures_model);
  rk_rng rng = new(seed * 1_000_003 + d * 10_007 + k * 101 + p);
  failures_rtl   = 0;
  failures_model = 0;
  wait_cycles(p * ROUND_CYCLES / 4);
  for (int e = p; e < experiments; e += NUM_PATCHES) begin
    bit failed_rtl;
    bit failed_model;
    threshold_experiment(p, d, k, rng, plaquettes, failed_rtl, failed_model);
    failures_rtl += failed_rtl;
    failures_model += failed_model;
  end
endtask

// One stratum per k from +K to +KMAX, +EXPERIMENTS each, spread over the four patches.
task automatic test_threshold();
  int d = 5;
  int k_first = 3;
  int k_last;
  int experiments = 20;
  int predecoder = 0;
  int plaquettes[$];
  longint needed;

  void'($value$plusargs("D=%d", d));
  void'($value$plusargs("K=%d", k_first));
  k_last = k_first;
  void'($value$plusargs("KMAX=%d", k_last));
  void'($value$plusargs("EXPERIMENTS=%d", experiments));
  void'($value$plusargs("PREDECODER=%d", predecoder));

  // Four round times of slack per experiment for the last commit
  needed = longint'(k_last - k_first + 1) * ((experiments + 3) / 4) * (threshold_rounds(d) + 4) *
      ROUND_CYCLES;
  if (watchdog_cycles < 2 * needed + 100_000) watchdog_cycles = 2 * needed + 100_000;

  for (int s = 0; s < 2; s++)
    for (int b = 0; b < 128; b++) if (plaq_exists(s, d, b)) plaquettes.push_back(s * 128 + b);
  for (int p = 0; p < NUM_PATCHES; p++) begin
    configure(p, 1, 0, d, predecoder[0], 0);
    set_noise(p, 0, 0);
  end
  wait_ready();

  for (int k = k_first; k <= k_last; k++) begin
    int rtl[NUM_PATCHES];
    int ref_model[NUM_PATCHES];
    int total_rtl = 0;
    int total_model = 0;
    fork
      threshold_patch(0, d, k, experiments, plaquettes, rtl[0], ref_model[0]);
      threshold_patch(1, d, k, experiments, plaquettes, rtl[1], ref_model[1]);
      threshold_patch(2, d, k, experiments, plaquettes, rtl[2], ref_model[2]);
      threshold_patch(3, d, k, experiments, plaquettes, rtl[3], ref_model[3]);
    join
    for (int p = 0; p < NUM_PATCHES; p++) begin
      total_rtl += rtl[p];
      total_model += ref_model[p];
    end
    $display("STRATUM d %0d k %0d locations %0d rounds %0d experiments %0d rtl %0d model %0d", d,
             k, threshold_locations(d), threshold_rounds(d), experiments, total_rtl, total_model);
    if (total_rtl != total_model)
      error($sformatf(
            "d %0d k %0d: %0d logical failures in the design, %0d in the model",
            d,
            k,
            total_rtl,
            total_model
            ));
  end
  drain();
endtask
