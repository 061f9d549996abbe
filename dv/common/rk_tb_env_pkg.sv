package rk_tb_env_pkg;
  import rk_ref_model_pkg::*;

  // RANDOM NUMBERS

  // xorshift64*, seeded per stream so that a test is repeatable whatever the thread order
  class rk_rng;
    bit [63:0] state;

    function new(longint seed);
      state = 64'h9E37_79B9_7F4A_7C15 ^ seed;
      if (state == 0) state = 1;
      repeat (4) void'(next());
    endfunction

    function bit [63:0] next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int below(int n);
      return int'(next() % n);
    endfunction

    function bit chance(real p);
      bit [52:0] draw = next() >> 11;
      return real'(draw) < p * 9007199254740992.0;
    endfunction
  endclass

  // PLANT LOG

  // One entry per generated round, looked up by the packet tag.
  class rk_plant_log;
    int patch[$];
    int distance[$];
    qubit_bits_t error_x[$];
    qubit_bits_t error_z[$];
    stab_bits_t meas[NUM_TYPES][$];
    int fd;

    function int add(int p, int d, qubit_bits_t ex, qubit_bits_t ez, stab_bits_t mx,
                     stab_bits_t mz);
      patch.push_back(p);
      distance.push_back(d);
      error_x.push_back(ex);
      error_z.push_back(ez);
      meas[0].push_back(mx);
      meas[1].push_back(mz);
      if (fd != 0)
        $fdisplay(fd, "round %0d %0d %0d %h %h %h %h", patch.size() - 1, p, d, ex, ez, mx, mz);
      return patch.size() - 1;
    endfunction

    // Data errors seen by a plaquette type: X plaquettes see Z errors.
    function qubit_bits_t errors_for(int stype, int tag);
      return (stype == 0) ? error_z[tag] : error_x[tag];
    endfunction
  endclass

  // PLANT

  class rk_plant;
    int patch;
    int distance = 3;
    real p_data;
    real p_meas;
    real p_erase;
    qubit_bits_t error_x;
    qubit_bits_t error_z;
    bit [15:0] round;
    rk_rng rng;
    rk_plant_log log;

    function new(int patch_index, longint seed, rk_plant_log plant_log);
      patch = patch_index;
      rng   = new(seed);
      log   = plant_log;
    endfunction

    // Qubits outside the lattice keep their errors, but no plaquette of the new distance sees them.
    function void set_distance(int d);
      distance = d;
    endfunction

    function void clear_errors();
      error_x = '0;
      error_z = '0;
    endfunction

    // Qubits prepared for a start basis carry no error that the prepared type sees: no X error for
    // basis Z and no Z error for basis X. The next round is the reference, and flips placed on its
    // outcomes of that type stand for measurement noise, which the block must ignore.
    function void prepare(int basis, stab_bits_t reference_noise = '0);
      int s;
      if (basis == BASIS_NONE) return;
      s = (basis == BASIS_X) ? 0 : 1;
      if (s == 0) error_z = '0;
      else error_x = '0;
      if (reference_noise != 0) begin
        if (!inject_meas[s].exists(round)) inject_meas[s][round] = '0;
        inject_meas[s][round] ^= reference_noise;
      end
    endfunction

    // Directed faults by round number
    qubit_bits_t inject_x[int];
    qubit_bits_t inject_z[int];
    qubit_bits_t inject_erasure[int];
    stab_bits_t inject_meas[NUM_TYPES][int];
    bit burst[int];  // flip a random half of the outcomes

    // One round: data flips, erasures with a random Pauli, then noisy measurement.
    function rk_syn_packet next_round(bit quiet = 0, bit final_round = 0);
      rk_syn_packet pkt = new();
      stab_bits_t meas_x = '0;
      stab_bits_t meas_z = '0;
      qubit_bits_t erased = '0;
      qubit_bits_t exists = qubit_mask(distance);
      int key = round;

      if (!quiet) begin
        for (int q = 0; q < 256; q++) begin
          if (!exists[q]) continue;
          if (p_data > 0 && rng.chance(p_data)) error_x[q] ^= 1;
          if (p_data > 0 && rng.chance(p_data)) error_z[q] ^= 1;
          if (p_erase > 0 && rng.chance(p_erase)) erased[q] = 1;
        end
        if (!final_round && p_meas > 0) begin
          for (int b = 0; b < 128; b++) begin
            if (plaq_exists(0, distance, b) && rng.chance(p_meas)) meas_x[b] = 1;
            if (plaq_exists(1, distance, b) && rng.chance(p_meas)) meas_z[b] = 1;
          end
        end
      end

      // Directed faults
      if (inject_x.exists(key)) error_x ^= inject_x[key] & exists;
      if (inject_z.exists(key)) error_z ^= inject_z[key] & exists;
      if (inject_erasure.exists(key)) erased |= inject_erasure[key] & exists;
      if (inject_meas[0].exists(key)) meas_x ^= inject_meas[0][key] & plaq_mask(0, distance);
      if (inject_meas[1].exists(key)) meas_z ^= inject_meas[1][key] & plaq_mask(1, distance);
      if (burst.exists(key)) begin
        for (int b = 0; b < 128; b++) begin
          if (plaq_exists(0, distance, b)) meas_x[b] = rng.next() >> 63;
          if (plaq_exists(1, distance, b)) meas_z[b] = rng.next() >> 63;
        end
      end

      // An erased qubit takes a uniformly random Pauli
      for (int q = 0; q < 256; q++) begin
        if (!erased[q]) continue;
        error_x[q] ^= rng.next() >> 63;
        error_z[q] ^= rng.next() >> 63;
      end

      pkt.patch = patch;
      pkt.round = round;
      pkt.final_round = final_round;
      pkt.outcomes[0] = syndrome(0, distance, error_z) ^ meas_x;
      pkt.outcomes[1] = syndrome(1, distance, error_x) ^ meas_z;
      pkt.erasures = erased;
      pkt.tag = log.add(patch, distance, error_x, error_z, meas_x, meas_z);
      round++;
      return pkt;
    endfunction

    function qubit_bits_t random_qubits(int count);
      qubit_bits_t picked = '0;
      while (count_bits(
          picked
      ) < count) begin
        int r = rng.below(distance);
        int c = rng.below(distance);
        picked[r*16+c] = 1;
      end
      return picked;
    endfunction
  endclass

  // FRAME CHECKER

  // Compares every update packet with the model, keeps its own frame and checks the residual.
  class rk_frame_checker;
    rk_block_model model;
    rk_plant_log log;
    qubit_bits_t frame[NUM_PATCHES][NUM_TYPES];
    longint latencies[$];
    int windows_checked;
    int windows_late_one;
    int windows_late_two;
    int residual_checks;
    int stream_ends;
    int logical_failures;
    int clean_points;
    int stream_flips[NUM_PATCHES];
    bit require_corrected;  // every clean point must leave the logical state alone
    int mismatches;
    int fd;
    string failures[$];
    int last_seq[NUM_PATCHES][NUM_TYPES];
    bit loose[NUM_PATCHES];  // header checks only, while an overload plays out
    int loose_status[NUM_PATCHES][NUM_TYPES][$];
    bit [31:0] loose_header[NUM_PATCHES][NUM_TYPES][$];
    longint loose_cycle[NUM_PATCHES][NUM_TYPES][$];  // TLAST handshake
    bit reanchor[NUM_PATCHES];  // go strict again at the first good window after a discard
    bit resync_watch[NUM_PATCHES];  // a discard the model did not predict makes that lane loose
    bit lane_loose[NUM_PATCHES][NUM_TYPES];
    bit resync_seen[NUM_PATCHES][NUM_TYPES];
    int anchor_round[NUM_PATCHES];
    stab_bits_t last_residual[NUM_PATCHES][NUM_TYPES];
    qubit_bits_t stream_base[NUM_PATCHES][NUM_TYPES];  // frame before the stream's first window
    int prepared_windows;
    int status_log[NUM_PATCHES][NUM_TYPES][$];  // every packet, strict or loose
    bit [31:0] header_log[NUM_PATCHES][NUM_TYPES][$];
    longint cycle_log[NUM_PATCHES][NUM_TYPES][$];  // TLAST handshake
    longint max_latency[NUM_PATCHES];
    int deadline = 1440;  // DEADLINE register as the host last wrote it
    longint deadline_from[$];  // first cycle in which each written DEADLINE is in force
    int deadline_values[$];
    int latency_deadlines[$];  // deadline in force at the TLAST of each entry of latencies
    longint latency_cycles[$];  // TLAST handshake of each entry of latencies
    longint latency_log[NUM_PATCHES][NUM_TYPES][$];  // -1 for a packet without a sample

    function new(rk_block_model block_model, rk_plant_log plant_log);
      model = block_model;
      log   = plant_log;
      for (int p = 0; p < NUM_PATCHES; p++) begin
        anchor_round[p] = -1;
        for (int s = 0; s < NUM_TYPES; s++) last_seq[p][s] = -1;
      end
    endfunction

    // Copy that checks against another model, used where the specification leaves an order free.
    // A field added to the class must be copied here as well.
    function rk_frame_checker clone(rk_block_model other_model);
      clone = new(other_model, log);
      clone.frame = frame;
      clone.latencies = latencies;
      clone.windows_checked = windows_checked;
      clone.windows_late_one = windows_late_one;
      clone.windows_late_two = windows_late_two;
      clone.residual_checks = residual_checks;
      clone.stream_ends = stream_ends;
      clone.logical_failures = logical_failures;
      clone.clean_points = clean_points;
      clone.stream_flips = stream_flips;
      clone.require_corrected = require_corrected;
      clone.mismatches = mismatches;
      clone.fd = fd;
      clone.failures = failures;
      clone.last_seq = last_seq;
      clone.loose = loose;
      clone.reanchor = reanchor;
      clone.resync_seen = resync_seen;
      clone.anchor_round = anchor_round;
      clone.last_residual = last_residual;
      clone.stream_base = stream_base;
      clone.prepared_windows = prepared_windows;
      clone.resync_watch = resync_watch;
      clone.lane_loose = lane_loose;
      clone.max_latency = max_latency;
      clone.deadline = deadline;
      clone.deadline_from = deadline_from;
      clone.deadline_values = deadline_values;
      clone.latency_deadlines = latency_deadlines;
      clone.latency_cycles = latency_cycles;
      for (int p = 0; p < NUM_PATCHES; p++)
      for (int s = 0; s < NUM_TYPES; s++) begin
        clone.loose_status[p][s] = loose_status[p][s];
        clone.loose_header[p][s] = loose_header[p][s];
        clone.loose_cycle[p][s] = loose_cycle[p][s];
        clone.status_log[p][s] = status_log[p][s];
        clone.header_log[p][s] = header_log[p][s];
        clone.cycle_log[p][s] = cycle_log[p][s];
        clone.latency_log[p][s] = latency_log[p][s];
      end
    endfunction

    // LATENCY SAMPLES

    // A DEADLINE write is in force from cycle H + 2, and a window is late against the value in
    // force in the cycle of its TLAST handshake.
    function void write_deadline(int value, longint taken);
      deadline = value;
      deadline_from.push_back(taken + 2);
      deadline_values.push_back(value);
    endfunction

    function int deadline_at(longint at);
      int value = 1440;
      foreach (deadline_from[k]) if (deadline_from[k] <= at) value = deadline_values[k];
      return value;
    endfunction

    // A STATS_CLEAR written in cycle H loses the packets whose TLAST handshake came before H.
    function void clear_latencies(longint taken);
      for (int k = latencies.size() - 1; k >= 0; k--) begin
        if (latency_cycles[k] >= taken) continue;
        latencies.delete(k);
        latency_deadlines.delete(k);
        latency_cycles.delete(k);
      end
    endfunction

    function void reset_latencies();
      latencies.delete();
      latency_deadlines.delete();
      latency_cycles.delete();
      deadline = 1440;
      deadline_from.delete();
      deadline_values.delete();
    endfunction

    bit silent;  // one of two outcomes the specification allows, reported once it is chosen

    function void fail(string message);
      mismatches++;
      if (failures.size() < 50) failures.push_back(message);
      if (!silent) $display("[%0t] MISMATCH %s", $time, message);
    endfunction

    // Returns the expected record, or null when the packet was not expected at all.
    function rk_update_exp check_packet(bit [31:0] words[$], longint tlast_cycle);
      bit [31:0] header = words[0];
      int p = header[25:24];
      int s = header[26];
      int status = header[28:27];
      rk_update_exp exp;
      qubit_bits_t seen = '0;
      string where;
      int previous_seq = last_seq[p][s];

      where = $sformatf("patch %0d type %0d seq %0d first %0d", p, s, header[23:16], header[15:0]);
      if (!header[31]) begin
        fail($sformatf("packet does not start with a header: %h", header));
        return null;
      end
      last_seq[p][s] = header[23:16];
      status_log[p][s].push_back(status);
      header_log[p][s].push_back(header);
      cycle_log[p][s].push_back(tlast_cycle);
      latency_log[p][s].push_back(-1);

      // Resynchronisation the model could not time, such as a ring overflow or a second failure
      if (resync_watch[p] && !loose[p] && !lane_loose[p][s] && status == STATUS_DISCARDED &&
          (!model.has_job(
              p, s
          ) || !model.peek_job(
              p, s
          ).discard)) begin
        lane_loose[p][s] = 1;
        reanchor[p] = 1;
      end

      if (loose[p] || lane_loose[p][s]) begin
        if (status == STATUS_FAILED && words.size() != 1)
          fail($sformatf("failed window carries %0d toggles (%s)", words.size() - 1, where));
        if (status == STATUS_DISCARDED) resync_seen[p][s] = 1;
        if (!(reanchor[p] && status == STATUS_OK && resync_seen[p][s])) begin
          loose_status[p][s].push_back(status);
          loose_header[p][s].push_back(header);
          loose_cycle[p][s].push_back(tlast_cycle);
          if (lane_loose[p][s]) count_loose(status);
          for (int k = 1; k < words.size(); k++) frame[p][s][words[k][7:0]] ^= 1;
          return null;
        end
        if (!reanchor_patch(p, header, previous_seq)) return null;
      end
      if (!model.has_job(p, s)) begin
        fail($sformatf("unexpected update packet, %s header %h", where, header));
        return null;
      end
      exp = model.next_update(p, s, status);
      windows_checked++;

      // Header and toggles
      if (header != exp.header())
        fail($sformatf("header %h, expected %h (%s)", header, exp.header(), where));
      for (int k = 1; k < words.size(); k++) begin
        int q = words[k][7:0];
        if (words[k][31])
          fail($sformatf("toggle word %0d has bit 31 set: %h (%s)", k, words[k], where));
        if (seen[q]) fail($sformatf("qubit %0d toggled twice (%s)", q, where));
        seen[q] = 1;
      end
      if (exp.free) begin
        if (status == STATUS_FAILED && seen != 0)
          fail($sformatf("failed window carries %0d toggles (%s)", words.size() - 1, where));
        model.take_free_toggles(exp, seen);
      end
      if (seen != exp.toggles)
        fail($sformatf(
             "toggles differ (%s): extra %s missing %s",
             where,
             qubit_list(
                 seen & ~exp.toggles
             ),
             qubit_list(
                 exp.toggles & ~seen
             )
             ));
      if (exp.new_stream) stream_base[p][s] = frame[p][s];
      if (exp.prepared) prepared_windows++;
      frame[p][s] ^= seen;
      if (fd != 0)
        $fdisplay(
            fd,
            "update %0d %0d %0d %0d %0d %h",
            p,
            s,
            exp.check_residual ? exp.residual_tag : -1,
            exp.status,
            exp.stream_end,
            seen
        );

      // Latency
      if (exp.close_cycle >= 0) begin
        longint latency = tlast_cycle - exp.close_cycle;
        longint period = 384 * ((exp.commit_len > 0) ? exp.commit_len : 1);
        latencies.push_back(latency);
        latency_deadlines.push_back(deadline_at(tlast_cycle));
        latency_cycles.push_back(tlast_cycle);
        latency_log[p][s][latency_log[p][s].size()-1] = latency;
        if (latency > max_latency[p]) max_latency[p] = latency;
        if (latency > period) windows_late_one++;
        if (latency > 2 * period) windows_late_two++;
      end

      if (exp.check_residual) check_residual(exp, where);
      return exp;
    endfunction

    // The first good window after a resynchronisation names the reference the design took, and the
    // model is rebuilt from that packet on. This packet and every later one are checked strictly.
    function bit reanchor_patch(int p, bit [31:0] header, int previous_seq);
      bit [15:0] reference = header[15:0] - 16'd1;
      qubit_bits_t frames[NUM_TYPES];
      if (!resync_seen[p][0] || !resync_seen[p][1]) begin
        fail($sformatf("patch %0d: good window %h before both lanes sent a discard", p, header));
        return 0;
      end
      for (int s = 0; s < NUM_TYPES; s++) frames[s] = frame[p][s];
      if (!model.replay_stream(p, reference, previous_seq + 1, frames)) begin
        fail($sformatf("patch %0d: no accepted packet of round %0d to restart from", p, reference));
        return 0;
      end
      anchor_round[p] = reference;
      loose[p] = 0;
      reanchor[p] = 0;
      for (int s = 0; s < NUM_TYPES; s++) begin
        lane_loose[p][s]  = 0;
        resync_seen[p][s] = 0;
      end
      return 1;
    endfunction

    // Packets of a loose lane still count as the design's counters see them.
    function void count_loose(int status);
      if (status == STATUS_OK) model.cnt_committed++;
      else model.cnt_failed++;
      if (status == STATUS_FAILED) model.cnt_overruns++;
    endfunction

    // Data errors XOR frame must leave exactly the syndrome the model still holds.
    function void check_residual(rk_update_exp exp, string where);
      int p = exp.patch;
      int s = exp.stype;
      int tag = exp.residual_tag;
      stab_bits_t residual;
      stab_bits_t syn_net;
      qubit_bits_t net;
      if (tag < 0) return;
      net = log.errors_for(s, tag) ^ frame[p][s];
      syn_net = syndrome(s, exp.distance, net);
      residual = syn_net ^ log.meas[s][tag];
      residual_checks++;
      last_residual[p][s] = residual;
      if (residual != exp.pending)
        fail($sformatf("residual syndrome %h, model pending %h (%s)", residual, exp.pending, where
             ));
      if (fd != 0) $fdisplay(fd, "check %0d %0d %0d %0d %h", p, s, tag, exp.distance, exp.pending);
      if (exp.status == STATUS_OK && syn_net == 0) begin
        bit flipped = ^(net & logical_support(s, exp.distance));
        clean_points++;
        if (exp.stream_end) begin
          stream_ends++;
          if (flipped) begin
            logical_failures++;
            stream_flips[p]++;
          end
        end
        if (require_corrected && flipped)
          fail($sformatf("logical flip after a clean commit (%s)", where));
      end
    endfunction

    function string qubit_list(qubit_bits_t bits);
      string text = "{";
      for (int q = 0; q < 256; q++) if (bits[q]) text = {text, $sformatf(" %0d", q)};
      return {text, " }"};
    endfunction
  endclass

  // LATENCY FIGURES

  function automatic void latency_figures(longint values[$], output real mean, output longint max,
                                          output longint p999);
    longint sorted[$] = values;
    longint total = 0;
    int index;
    mean = 0;
    max  = 0;
    p999 = 0;
    if (values.size() == 0) return;
    sorted.sort();
    foreach (sorted[k]) total += sorted[k];
    mean  = real'(total) / values.size();
    max   = sorted[$];
    index = (sorted.size() * 999 + 999) / 1000 - 1;
    if (index >= sorted.size()) index = sorted.size() - 1;
    p999 = sorted[index];
  endfunction

endpackage
