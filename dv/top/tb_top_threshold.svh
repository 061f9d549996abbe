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

// Experiment e is a Z-basis experiment when e + e / 4 is even, so that every patch alternates
// between the bases and two of the four patches run each basis at a time.
function automatic int threshold_basis(int e);
  return ((e + e / NUM_PATCHES) % 2 == 0) ? BASIS_Z : BASIS_X;
endfunction

// Plaquette type whose graph holds a fault. An X flip and a type 1 outcome flip lie on the graph of
// the Z plaquettes, a Z flip and a type 0 outcome flip on that of the X plaquettes.
function automatic int threshold_graph(int d, int loc, int plaquettes[$]);
  int data_locations = 2 * threshold_rounds(d) * d * d;
  if (loc < data_locations) return ((loc % (2 * d * d)) < d * d) ? 1 : 0;
  return plaquettes[(loc-data_locations)%(d*d-1)] >> 7;
endfunction

function automatic void threshold_draw(rk_rng rng, int d, int k, ref bit picked[int]);
  picked.delete();
  while (picked.size() < k) picked[rng.below(threshold_locations(d))] = 1;
endfunction

// Frame of each patch and type at the last start that prepared the type, in the design's frame and
// the model's. The plant cleared that type's errors there, so the net error of a type is its plant
// errors times the frame times this base.
qubit_bits_t threshold_base_rtl[NUM_PATCHES][NUM_TYPES];
qubit_bits_t threshold_base_model[NUM_PATCHES][NUM_TYPES];

// Per patch and basis (Z, then X): experiments, failures of the prepared type in the design and the
// model, flips of the measured type in the design and the model
localparam int THRESHOLD_RUNS = 0;
localparam int THRESHOLD_FAILED_RTL = 1;
localparam int THRESHOLD_FAILED_MODEL = 2;
localparam int THRESHOLD_FLIPPED_RTL = 3;
localparam int THRESHOLD_FLIPPED_MODEL = 4;
int threshold_counts[NUM_PATCHES][2][5];

function automatic void threshold_frames(int p, output qubit_bits_t rtl[2],
                                         output qubit_bits_t ref_model[2]);
  for (int s = 0; s < NUM_TYPES; s++) begin
    rtl[s] = frame_check.frame[p][s] ^ threshold_base_rtl[p][s];
    ref_model[s] = model.frame[p][s] ^ threshold_base_model[p][s];
  end
endfunction

// One memory experiment in the basis of experiment e. The host arms the basis on the idle patch, the
// plant prepares the qubits, and the prepared type's reference outcomes are random, because the block
// must ignore them. The experiment fails when the logical of its basis flips, in the design's frame or
// the model's. A flip of the other type's logical is counted apart. +MEASURED_START arms no basis,
// which gives back the measured start as a control of the guarantee check.
task automatic threshold_experiment(int p, int d, int k, int e, bit picked[int], bit predecoder,
                                    bit measured, stab_bits_t reference_noise, int plaquettes[$]);
  int rounds = threshold_rounds(d);
  int basis = threshold_basis(e);
  int armed = measured ? BASIS_NONE : basis;
  int s = prepared_type(basis);
  int b = (basis == BASIS_Z) ? 0 : 1;
  int graph_faults = 0;
  bit [15:0] base = plants[p].round;
  rk_syn_packet pkt;
  qubit_bits_t frame_rtl[2];
  qubit_bits_t frame_model[2];
  qubit_bits_t readout_rtl[2];
  qubit_bits_t readout_model[2];
  bit before_rtl[2];
  bit before_model[2];
  bit after_rtl[2];
  bit after_model[2];
  bit failed_rtl;
  bit failed_model;
  bit flipped_rtl;
  bit flipped_model;
  string what;

  host_lock();
  configure(p, 1, 0, d, predecoder, 0, armed);
  host_unlock();
  if (model.cfg_active[p].basis != armed)
    error($sformatf("patch %0d experiment %0d: basis %0d not in force", p, e, armed));

  // Preparation
  plants[p].set_distance(d);
  plants[p].prepare(basis, measured ? '0 : reference_noise);
  threshold_base_rtl[p][s]   = frame_check.frame[p][s];
  threshold_base_model[p][s] = model.frame[p][s];
  threshold_frames(p, frame_rtl, frame_model);
  threshold_parity(p, d, frame_rtl, before_rtl, readout_rtl);
  if (readout_rtl[0] != 0 || readout_rtl[1] != 0)
    error($sformatf("patch %0d: experiment starts with a syndrome", p));
  threshold_parity(p, d, frame_model, before_model, readout_model);

  foreach (picked[loc]) begin
    threshold_place(p, d, base, loc, plaquettes);
    graph_faults += threshold_graph(d, loc, plaquettes) == s;
  end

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
  if (model.start_basis[p] != armed)
    error($sformatf("patch %0d experiment %0d: the start took basis %0d", p, e, model.start_basis[p]
          ));

  // Readout decode and logical parities
  threshold_frames(p, frame_rtl, frame_model);
  threshold_parity(p, d, frame_model, after_model, readout_model);
  threshold_parity(p, d, frame_rtl, after_rtl, readout_rtl);
  plants[p].error_z ^= readout_rtl[0];
  plants[p].error_x ^= readout_rtl[1];
  failed_rtl = after_rtl[s] != before_rtl[s];
  failed_model = after_model[s] != before_model[s];
  flipped_rtl = after_rtl[1-s] != before_rtl[1-s];
  flipped_model = after_model[1-s] != before_model[1-s];

  what = $sformatf(
      "d %0d k %0d basis %s patch %0d experiment %0d first round %0d:",
      d,
      k,
      basis_name(
          basis
      ),
      p,
      e,
      base + 16'd1
  );
  foreach (picked[loc]) what = {what, " ", threshold_location_text(d, loc, plaquettes)};
  if (!measured && (readout_rtl[s] != 0 || readout_model[s] != 0))
    error({"the prepared type ends the stream with a syndrome, ", what});
  if ((failed_rtl || failed_model) && graph_faults <= (d - 1) / 2)
    error($sformatf("%0d faults on the prepared type's graph fail, %s", graph_faults, what));
  if ($test$plusargs("SHOW_FAILURES")) begin
    if (failed_rtl) $display("FAILED %s", what);
    if (flipped_rtl) $display("FLIPPED %s", what);
  end

  threshold_counts[p][b][THRESHOLD_RUNS]++;
  threshold_counts[p][b][THRESHOLD_FAILED_RTL] += failed_rtl;
  threshold_counts[p][b][THRESHOLD_FAILED_MODEL] += failed_model;
  threshold_counts[p][b][THRESHOLD_FLIPPED_RTL] += flipped_rtl;
  threshold_counts[p][b][THRESHOLD_FLIPPED_MODEL] += flipped_model;

  for (int r = 0; r <= rounds; r++) begin
    int key = int'(base + 16'(r));
    plants[p].inject_x.delete(key);
    plants[p].inject_z.delete(key);
    plants[p].inject_meas[0].delete(key);
    plants[p].inject_meas[1].delete(key);
  end
endtask

// Experiments p, p + 4, p + 8 and so on of a stratum, on patch p. Those below +FROM only draw their
// faults and reference outcomes, so that a single experiment of a long stratum can run again alone.
task automatic threshold_patch(int p, int d, int k, int experiments, int first, bit predecoder,
                               bit measured, int plaquettes[$]);
  rk_rng rng = new(seed * 1_000_003 + d * 10_007 + k * 101 + p);
  rk_rng noise = new(seed * 1_000_003 + d * 10_007 + k * 101 + p + 50);
  threshold_counts[p] = '{default: 0};
  wait_cycles(p * ROUND_CYCLES / 4);
  for (int e = p; e < experiments; e += NUM_PATCHES) begin
    bit picked[int];
    stab_bits_t reference_noise;
    threshold_draw(rng, d, k, picked);
    reference_noise = random_outcomes(noise, prepared_type(threshold_basis(e)), d);
    if (e < first) continue;
    threshold_experiment(p, d, k, e, picked, predecoder, measured, reference_noise, plaquettes);
  end
endtask

// One stratum per k from +K to +KMAX, +EXPERIMENTS each, spread over the four patches. Every
// stratum prints one line per basis.
task automatic test_threshold();
  int d = 5;
  int k_first = 3;
  int k_last;
  int experiments = 20;
  int first = 0;
  int predecoder = 0;
  bit measured = $test$plusargs("MEASURED_START");
  int plaquettes[$];
  longint needed;

  void'($value$plusargs("D=%d", d));
  void'($value$plusargs("K=%d", k_first));
  k_last = k_first;
  void'($value$plusargs("KMAX=%d", k_last));
  void'($value$plusargs("EXPERIMENTS=%d", experiments));
  void'($value$plusargs("FROM=%d", first));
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
    int prepared_windows = frame_check.prepared_windows;
    int runs = 0;
    fork
      threshold_patch(0, d, k, experiments, first, predecoder[0], measured, plaquettes);
      threshold_patch(1, d, k, experiments, first, predecoder[0], measured, plaquettes);
      threshold_patch(2, d, k, experiments, first, predecoder[0], measured, plaquettes);
      threshold_patch(3, d, k, experiments, first, predecoder[0], measured, plaquettes);
    join
    for (int b = 0; b < 2; b++) begin
      int total[5] = '{default: 0};
      for (int p = 0; p < NUM_PATCHES; p++)
      for (int c = 0; c < 5; c++) total[c] += threshold_counts[p][b][c];
      runs += total[THRESHOLD_RUNS];
      $display(
          "STRATUM d %0d k %0d basis %s locations %0d rounds %0d experiments %0d rtl %0d model %0d measured rtl %0d model %0d",
          d, k, (b == 0) ? "Z" : "X", threshold_locations(d), threshold_rounds(d),
          total[THRESHOLD_RUNS], total[THRESHOLD_FAILED_RTL], total[THRESHOLD_FAILED_MODEL],
          total[THRESHOLD_FLIPPED_RTL], total[THRESHOLD_FLIPPED_MODEL]);
      if (total[THRESHOLD_FAILED_RTL] != total[THRESHOLD_FAILED_MODEL] ||
          total[THRESHOLD_FLIPPED_RTL] != total[THRESHOLD_FLIPPED_MODEL])
        error($sformatf(
              "d %0d k %0d basis %s: %0d failures and %0d measured flips in the design, %0d and %0d in the model",
              d,
              k,
              (b == 0) ? "Z" : "X",
              total[THRESHOLD_FAILED_RTL],
              total[THRESHOLD_FLIPPED_RTL],
              total[THRESHOLD_FAILED_MODEL],
              total[THRESHOLD_FLIPPED_MODEL]
              ));
    end

    // The model's first windows of a prepared type, one per experiment
    if (frame_check.prepared_windows - prepared_windows != (measured ? 0 : runs))
      error($sformatf(
            "d %0d k %0d: %0d prepared first windows for %0d experiments",
            d,
            k,
            frame_check.prepared_windows - prepared_windows,
            runs
            ));
  end
  drain();
endtask
