// PREPARED START

typedef enum {
  CAUSE_ENABLE,
  CAUSE_FINAL,
  CAUSE_DISTANCE,
  CAUSE_GAP
} start_cause_e;

localparam bit [31:0] CFG_READ_MASK = 32'h3FFF;
localparam int SETTLED_READ_DELAY = 100;  // cycles after a reference's TLAST

// Fault patterns of a prepared stream's first window
localparam int PATTERN_BOUNDARY = 1;  // lone defect at round 0 of the prepared type
localparam int PATTERN_ERASURE = 2;  // reference erasures, one of them again in round 0
localparam int PATTERN_OTHER = 4;  // lone defect and measurement flip of the other type

int prepared_ends;
int prepared_flips;
int measured_flips;
bit host_busy;

function automatic int prepared_type(int basis);
  return (basis == BASIS_X) ? 0 : 1;
endfunction

function automatic string basis_name(int basis);
  case (basis)
    BASIS_X: return "X";
    BASIS_Z: return "Z";
    default: return "none";
  endcase
endfunction

function automatic string cause_name(start_cause_e cause);
  case (cause)
    CAUSE_ENABLE: return "enable";
    CAUSE_FINAL: return "final round";
    CAUSE_DISTANCE: return "distance change";
    default: return "final round after a gap";
  endcase
endfunction

function automatic stab_bits_t random_outcomes(rk_rng rng, int s, int d);
  stab_bits_t bits = '0;
  for (int b = 0; b < 128; b++) if (plaq_exists(s, d, b)) bits[b] = rng.next() >> 63;
  return bits;
endfunction

function automatic qubit_bits_t plant_errors(int p, int s);
  return (s == 0) ? plants[p].error_z : plants[p].error_x;
endfunction

// Host accesses of the patches' own processes take turns.
task automatic host_lock();
  while (host_busy) @(negedge clk);
  host_busy = 1;
endtask

function automatic void host_unlock();
  host_busy = 0;
endfunction

task automatic wait_patch_windows(int p);
  while (model.has_job(p, 0) || model.has_job(p, 1)) @(negedge clk);
endtask

// A self-check run reads the model's value, so that a read-modify-write still writes it back.
task automatic read_patch_cfg(int p, output bit [31:0] value);
  if (selfcheck) value = model.patch_cfg_value(p);
  else read_reg(REG_PATCH_CFG + 12'(4 * p), value);
endtask

task automatic check_cfg_reads(int p, string when);
  bit [31:0] value;
  bit [31:0] written = model.patch_cfg_value(p) & CFG_READ_MASK;
  bit [31:0] active = model.patch_active_value(p) & CFG_READ_MASK;
  if (selfcheck) return;
  read_reg(REG_PATCH_CFG + 12'(4 * p), value);
  if ((value & CFG_READ_MASK) != written)
    error($sformatf(
          "%s: PATCH_CFG %0d reads %04h, expected %04h", when, p, value & CFG_READ_MASK, written));
  read_reg(REG_PATCH_ACTIVE + 12'(4 * p), value);
  if ((value & CFG_READ_MASK) != active)
    error($sformatf(
          "%s: PATCH_ACTIVE %0d reads %04h, expected %04h", when, p, value & CFG_READ_MASK, active
          ));
endtask

// Defect counters after each case, so that a difference names its case
task automatic check_defect_counters(string when);
  bit [31:0] value[NUM_TYPES];
  if (selfcheck) return;
  read_reg(REG_CNT_DEFECTS_X, value[0]);
  read_reg(REG_CNT_DEFECTS_Z, value[1]);
  for (int s = 0; s < NUM_TYPES; s++)
    if (value[s] != model.cnt_defects[s])
      error($sformatf(
            "%s: defects %s counter %0d, expected %0d",
            when,
            (s == 0) ? "X" : "Z",
            value[s],
            model.cnt_defects[s]
            ));
endtask

task automatic prepared_round(int p, bit final_round, output rk_syn_packet pkt);
  plants[p].set_distance(model.cfg_active[p].distance);
  pkt = plants[p].next_round(0, final_round);
  offer(pkt);
endtask

task automatic send_rounds(int p, int count);
  rk_syn_packet pkt;
  repeat (count) begin
    prepared_round(p, 0, pkt);
    wait_cycles(ROUND_CYCLES);
  end
endtask

// Sends rounds until the model has closed the patch's stream at a flush window.
task automatic rounds_until_flush(int p);
  rk_syn_packet pkt;
  int limit = 2 * model.cfg_active[p].distance + 1;
  while (model.stream_open[p] && limit > 0) begin
    prepared_round(p, 0, pkt);
    wait_accepted_packet(pkt);
    wait_cycles(ROUND_CYCLES);
    limit--;
  end
  if (model.stream_open[p]) error($sformatf("patch %0d: the pending change made no flush", p));
endtask

// Directed faults of a prepared stream's first window, keyed from the reference round. The prepared
// type gets at most one flip beside its erasures, and less than the distance in all, counting a flip
// twice.
function automatic void place_first_window(int p, int d, int basis, int pattern,
                                           bit [15:0] reference);
  int s = (basis == BASIS_NONE) ? 1 : prepared_type(basis);
  int key = int'(reference + 16'd1);
  qubit_bits_t flip;
  if (pattern & PATTERN_BOUNDARY) begin
    flip = 256'(1) << ((s == 1) ? qubit(0, d / 2) : qubit(d / 2, 0));
    if (s == 1) plants[p].inject_x[key] = flip;
    else plants[p].inject_z[key] = flip;
  end
  if (pattern & PATTERN_ERASURE) begin
    qubit_bits_t twice = (d == 3) ? 256'(1) << qubit(2, 1) : 256'(1) << qubit(2, 3);
    plants[p].inject_erasure[int'(reference)] = (256'(1) << qubit(1, 1)) | twice;
    plants[p].inject_erasure[key] = twice;
    if (d > 5) plants[p].inject_erasure[key] |= 256'(1) << qubit(d - 1, 1);
  end
  if (pattern & PATTERN_OTHER) begin
    flip = 256'(1) << ((s == 1) ? qubit(d / 2, 0) : qubit(0, d / 2));
    if (s == 1) plants[p].inject_z[key] = flip;
    else plants[p].inject_x[key] = flip;
    plants[p].inject_meas[1-s][key+1] = 128'(1) << stab(2, (s == 1) ? 2 : 1);
  end
endfunction

// Reference of a stream that the test expects to take the basis. The plant prepares the qubits,
// and the prepared type's reference outcomes carry measurement noise that the block must ignore.
task automatic start_stream(int p, int basis, int pattern, output rk_syn_packet reference);
  int d = model.cfg_active[p].distance;
  bit [15:0] key = plants[p].round;
  stab_bits_t noise = '0;
  plants[p].set_distance(d);
  if (basis != BASIS_NONE) noise = random_outcomes(test_rng, prepared_type(basis), d);
  plants[p].prepare(basis, noise);
  place_first_window(p, d, basis, pattern, key);
  reference = plants[p].next_round(1, 0);
  offer(reference);
endtask

// The reference must have taken the basis, and the registers must read it cleared.
task automatic check_start(int p, int basis, rk_syn_packet reference, string what);
  wait_accepted_packet(reference);
  if (model.start_basis[p] != basis)
    error($sformatf("%s: the model's start took basis %0d", what, model.start_basis[p]));
  if (model.cfg_active[p].basis != BASIS_NONE)
    error($sformatf("%s: the model left basis %0d in force", what, model.cfg_active[p].basis));
  while (cycle < reference.accept_cycle + SETTLED_READ_DELAY) @(negedge clk);
  check_cfg_reads(p, {what, ", after the reference"});
endtask

// The prepared type's qubits had no error at the start, so the errors since then times the
// corrections of the stream must leave no syndrome and no logical flip, in the frame built from the
// update packets and in the model's frame.
function automatic bit prepared_end_flip(int p, int basis, int d, string what);
  int s = prepared_type(basis);
  qubit_bits_t errors = plant_errors(p, s);
  qubit_bits_t net[2];
  bit flipped = 0;
  net[0] = errors ^ frame_check.frame[p][s] ^ frame_check.stream_base[p][s];
  net[1] = errors ^ model.frame[p][s] ^ model.stream_frame[p][s];
  prepared_ends++;
  for (int k = 0; k < 2; k++) begin
    string where = {what, ": basis ", basis_name(basis), (k == 0) ? ", design" : ", model"};
    if (syndrome(s, d, net[k]) != 0) error({where, " frame ends the stream with a syndrome"});
    if (^(net[k] & logical_support(s, d))) begin
      flipped = 1;
      error({where, " frame flips the logical"});
    end
  end
  prepared_flips += flipped;
  return flipped;
endfunction

// A stream of 3d window rounds whose last one is final, measured perfectly, after a reference.
task automatic prepared_stream_rounds(int p);
  rk_syn_packet pkt;
  int rounds = 3 * model.cfg_active[p].distance;
  wait_cycles(ROUND_CYCLES);
  for (int r = 0; r < rounds; r++) begin
    prepared_round(p, r == rounds - 1, pkt);
    wait_cycles(ROUND_CYCLES);
  end
endtask

function automatic int prepared_patterns(int d, int index);
  if (d == 3) return (index % 2 == 0) ? PATTERN_BOUNDARY : PATTERN_ERASURE;
  return PATTERN_BOUNDARY | PATTERN_ERASURE | PATTERN_OTHER;
endfunction

// EVERY START CAUSE WITH EVERY BASIS

// Patch 0 runs a measured stream, the cause of the next start, then the stream that takes the
// basis. The ways of arming it differ by basis: with the enable or with the pending disable before
// it (then kept by a read-modify-write), mid-stream or just before a final round whose next
// reference follows back to back, and with the distance change. The last case arms the basis
// before a gap, whose reference must leave it armed for the start after the next final round.
task automatic prepared_start_case(int d, start_cause_e cause, int basis, int index);
  int p = 0;
  int d_next = (basis == BASIS_X && d > 3) ? d - 2 : d + 2;
  int d_start = d;
  string what = $sformatf("d %0d, start by %s, basis %s", d, cause_name(cause), basis_name(basis));
  rk_syn_packet pkt;
  rk_syn_packet reference;
  bit [31:0] value;

  $display("[%0d] prepared start: %s", cycle, what);
  configure(p, 1, 0, d);
  set_noise(p, 0.002, 0.002);
  send_rounds(p, 1);

  case (cause)
    CAUSE_ENABLE: begin
      send_rounds(p, 2 * d);
      wait_quiet();
      configure(p, 0, 0, d, 0, 0, (basis == BASIS_X) ? basis : BASIS_NONE);
      rounds_until_flush(p);
      wait_quiet();
      if (basis == BASIS_X) begin
        read_patch_cfg(p, value);
        if (value[CFG_BASIS_LSB+:2] != basis || value[CFG_ENABLE_BIT])
          error($sformatf("%s: PATCH_CFG reads %04h after the disable", what, value & CFG_READ_MASK
                ));
        value[CFG_ENABLE_BIT] = 1'b1;
        write_reg(REG_PATCH_CFG + 12'(4 * p), value);
        wait_cycles(IDLE_WRITE_MARGIN);
      end else begin
        configure(p, 1, 0, d, 0, 0, basis);
      end
      check_cfg_reads(p, {what, ", armed"});
      set_noise(p, 0, 0);
      start_stream(p, basis, prepared_patterns(d, index), reference);
    end

    CAUSE_FINAL: begin
      int before_final = 3 * d - 1;
      if (basis == BASIS_X) begin
        send_rounds(p, 2);
        wait_quiet();
        configure(p, 1, 0, d, 0, 0, basis);
        check_cfg_reads(p, {what, ", pending"});
        send_rounds(p, 2 * d - 2);
        wait_patch_windows(p);
        check_cfg_reads(p, {what, ", in force"});
        before_final -= 2 * d;
      end
      send_rounds(p, before_final);
      wait_quiet();
      if (basis == BASIS_Z) begin
        configure(p, 1, 0, d, 0, 0, basis);
        check_cfg_reads(p, {what, ", pending at the final round"});
      end
      set_noise(p, 0, 0);
      prepared_round(p, 1, pkt);
      if (basis != BASIS_Z) begin
        wait_accepted_packet(pkt);
        wait_patch_windows(p);
        wait_quiet();
        check_cfg_reads(p, {what, ", after the final round"});
      end
      start_stream(p, basis, prepared_patterns(d, index), reference);
    end

    CAUSE_DISTANCE: begin
      send_rounds(p, d + 1);
      wait_quiet();
      configure(p, 1, 0, d_next, 0, 0, basis);
      check_cfg_reads(p, {what, ", pending"});
      rounds_until_flush(p);
      if (model.cfg_active[p].distance != d_next || !model.marked_reference[p])
        error($sformatf("%s: the model did not change the distance", what));
      d_start = d_next;
      set_noise(p, 0, 0);
      start_stream(p, basis, prepared_patterns(d_next, index), reference);
    end

    // The reference after the gap takes no basis, and the basis stays armed for the next start.
    default: begin
      send_rounds(p, d + 1);
      wait_quiet();
      configure(p, 1, 0, d, 0, 0, basis);
      send_rounds(p, d);
      wait_patch_windows(p);
      check_cfg_reads(p, {what, ", in force"});
      plants[p].round += 16'd3;
      prepared_round(p, 0, pkt);
      wait_accepted_packet(pkt);
      if (model.start_basis[p] != -1 || model.cfg_active[p].basis != basis)
        error($sformatf("%s: the model's reference after the gap took the basis", what));
      wait_cycles(SETTLED_READ_DELAY);
      check_cfg_reads(p, {what, ", after the gap"});
      wait_cycles(ROUND_CYCLES);
      send_rounds(p, 2 * d);
      set_noise(p, 0, 0);
      prepared_round(p, 1, pkt);
      wait_accepted_packet(pkt);
      wait_quiet();
      start_stream(p, basis, prepared_patterns(d, index), reference);
    end
  endcase

  check_start(p, basis, reference, what);
  prepared_stream_rounds(p);
  drain();
  if (basis != BASIS_NONE) void'(prepared_end_flip(p, basis, d_start, what));
  check_cfg_reads(p, {what, ", after the stream"});
  check_defect_counters(what);
endtask

task automatic test_prepared_starts(int d);
  int index = 0;
  start_cause_e causes[3] = '{CAUSE_ENABLE, CAUSE_FINAL, CAUSE_DISTANCE};
  int bases[3] = '{BASIS_NONE, BASIS_X, BASIS_Z};
  int resp;
  configure(0, 1, 0, d);
  wait_ready();
  axil_write(REG_PATCH_CFG, cfg_word(1, 0, d, 0, 0, 3), resp);
  check_cfg_reads(0, "basis 3 refused");
  foreach (causes[c])
    foreach (bases[b]) begin
      prepared_start_case(d, causes[c], bases[b], index);
      index++;
    end
  prepared_start_case(d, CAUSE_GAP, BASIS_Z, index);
  if (prepared_ends != 7 || prepared_flips != 0)
    error($sformatf("%0d prepared streams checked, %0d flipped", prepared_ends, prepared_flips));
  $display("FIGURE prepared streams %0d, first windows of a prepared type %0d", prepared_ends,
           frame_check.prepared_windows);
endtask

// FAULT SETS OF THE THRESHOLD RUN

// The stream of a threshold experiment (a quiet reference, 3d window rounds, the last one final
// and measured perfectly) with directed faults by window round. The prepared type must be
// corrected, and the other type must keep its logical parity after a readout decode.
task automatic prepared_fault_experiment(int p, int d, int basis, qubit_bits_t x_flips[int],
                                         qubit_bits_t z_flips[int], string what);
  int s = prepared_type(basis);
  bit [15:0] base = plants[p].round;
  rk_syn_packet reference;
  rk_syn_packet pkt;
  qubit_bits_t frame[2];
  qubit_bits_t readout[2];
  bit start_parity[2];
  bit end_parity[2];

  configure(p, 1, 0, d, 0, 0, basis);
  check_cfg_reads(p, {what, ", armed"});
  frame = frame_check.frame[p];
  threshold_parity(p, d, frame, start_parity, readout);

  foreach (x_flips[r]) plants[p].inject_x[int'(base)+1+r] = x_flips[r];
  foreach (z_flips[r]) plants[p].inject_z[int'(base)+1+r] = z_flips[r];
  plants[p].set_distance(d);
  plants[p].prepare(basis);
  reference = plants[p].next_round(1, 0);
  offer(reference);
  check_start(p, basis, reference, what);
  for (int r = 0; r < 3 * d; r++) begin
    plants[p].set_distance(d);
    pkt = plants[p].next_round(1, r == 3 * d - 1);
    offer(pkt);
    wait_cycles(ROUND_CYCLES);
  end
  drain();

  if (prepared_end_flip(p, basis, d, what))
    $display("FIGURE %s: the prepared type was not corrected", what);
  frame = frame_check.frame[p];
  threshold_parity(p, d, frame, end_parity, readout);
  if (end_parity[1-s] != start_parity[1-s])
    error($sformatf("%s: the measured type changed its logical parity", what));
  plants[p].error_z ^= readout[0];
  plants[p].error_x ^= readout[1];
endtask

// Both d = 7 experiments of the threshold run that failed with 4 faults, rounds counted from the
// first round after the reference
task automatic test_prepared_fault_sets();
  qubit_bits_t x_flips[int];
  qubit_bits_t z_flips[int];
  int d = 7;
  configure(0, 1, 0, d);
  wait_ready();
  set_noise(0, 0, 0);

  // X flips on the Z graph at the first round, under basis Z
  x_flips[0]  = (256'(1) << qubit(2, 1)) | (256'(1) << qubit(4, 3)) | (256'(1) << qubit(6, 3));
  z_flips[16] = 256'(1) << qubit(0, 3);
  prepared_fault_experiment(0, d, BASIS_Z, x_flips, z_flips, "fault set 1, basis Z");

  // Z flips on the X graph at the first round and one in round 8, under basis X
  x_flips.delete();
  z_flips.delete();
  z_flips[0] = (256'(1) << qubit(0, 2)) | (256'(1) << qubit(0, 4)) | (256'(1) << qubit(1, 5));
  z_flips[8] = 256'(1) << qubit(1, 0);
  prepared_fault_experiment(0, d, BASIS_X, x_flips, z_flips, "fault set 2, basis X");
  if (prepared_flips != 0) error($sformatf("%0d fault sets were not corrected", prepared_flips));
endtask

// RANDOM FAULTS IN THE FIRST WINDOW

// Faults of a first window: an X and a Z flip of every data qubit and a flip of every plaquette
// outcome in window rounds 0 to 2d - 1.
function automatic int first_window_locations(int d);
  return 2 * (2 * d) * d * d + (2 * d) * (d * d - 1);
endfunction

function automatic void first_window_place(int p, int d, bit [15:0] reference, int loc,
                                           int plaquettes[$]);
  int data_locations = 2 * (2 * d) * d * d;
  if (loc < data_locations) begin
    int r = loc / (2 * d * d);
    int q = loc % (d * d);
    int key = int'(reference) + 1 + r;
    qubit_bits_t flip = 256'(1) << qubit(q / d, q % d);
    if ((loc % (2 * d * d)) < d * d) begin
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
    int key = int'(reference) + 1 + m / (d * d - 1);
    if (!plants[p].inject_meas[s].exists(key)) plants[p].inject_meas[s][key] = '0;
    plants[p].inject_meas[s][key] ^= 128'(1) << (plaquette & 127);
  end
endfunction

// Window round and place of a fault, as the threshold run prints them
function automatic string first_window_text(int d, int loc, int plaquettes[$]);
  int data_locations = 2 * (2 * d) * d * d;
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

// Experiments p, p + 4 and so on, alternating the basis. Each arms the basis on the idle patch,
// places 1 to (d - 1)/2 faults in the first window and ends with a final round.
task automatic first_window_patch(int p, int d, int experiments, int plaquettes[$]);
  rk_rng rng = new(seed * 1_000_003 + d * 10_007 + 7 * 101 + p);
  for (int e = p; e < experiments; e += NUM_PATCHES) begin
    int basis = (e % 2 == 0) ? BASIS_Z : BASIS_X;
    int s = prepared_type(basis);
    int k = 1 + rng.below((d - 1) / 2);
    bit [15:0] base = plants[p].round;
    bit picked[int];
    rk_syn_packet pkt;
    qubit_bits_t net;
    qubit_bits_t readout;
    string what;

    host_lock();
    configure(p, 1, 0, d, 0, 0, basis);
    host_unlock();
    if (model.cfg_active[p].basis != basis) error($sformatf("patch %0d: basis not in force", p));

    while (picked.size() < k) picked[rng.below(first_window_locations(d))] = 1;
    foreach (picked[loc]) first_window_place(p, d, base, loc, plaquettes);
    what = $sformatf("d %0d patch %0d experiment %0d basis %s faults", d, p, e, basis_name(basis));
    foreach (picked[loc]) what = {what, " ", first_window_text(d, loc, plaquettes)};

    plants[p].set_distance(d);
    plants[p].prepare(basis, random_outcomes(rng, s, d));
    for (int r = 0; r <= 3 * d; r++) begin
      pkt = plants[p].next_round(1, r == 3 * d);
      offer(pkt);
      wait_cycles(ROUND_CYCLES);
    end
    while (pkt.accept_cycle == 0) @(negedge clk);
    wait_patch_windows(p);
    if (model.start_basis[p] != basis) error($sformatf("%s: the start took no basis", what));
    void'(prepared_end_flip(p, basis, d, what));

    // The measured type may end with a syndrome at its open bottom, which a readout decode
    // clears, so that the next experiment starts clean.
    net = plant_errors(p, 1 - s) ^ frame_check.frame[p][1-s];
    readout = threshold_readout(1 - s, d, syndrome(1 - s, d, net));
    measured_flips += ^((net ^ readout) & logical_support(1 - s, d));
    if (s == 0) plants[p].error_x ^= readout;
    else plants[p].error_z ^= readout;

    for (int r = 0; r <= 3 * d; r++) begin
      int key = int'(base) + r;
      plants[p].inject_x.delete(key);
      plants[p].inject_z.delete(key);
      plants[p].inject_meas[0].delete(key);
      plants[p].inject_meas[1].delete(key);
    end
  end
endtask

task automatic test_prepared_first_window_random();
  int distances[3] = '{5, 7, 9};
  int experiments = 192;
  void'($value$plusargs("EXPERIMENTS=%d", experiments));
  if (watchdog_cycles < 3 * experiments * 30 * ROUND_CYCLES)
    watchdog_cycles = 3 * experiments * 30 * ROUND_CYCLES;
  wait_ready();
  foreach (distances[k]) begin
    int d = distances[k];
    int plaquettes[$];
    int ends_start = prepared_ends;
    int flips_start = prepared_flips;
    measured_flips = 0;
    for (int s = 0; s < 2; s++)
    for (int b = 0; b < 128; b++) if (plaq_exists(s, d, b)) plaquettes.push_back(s * 128 + b);
    for (int p = 0; p < NUM_PATCHES; p++) set_noise(p, 0, 0);
    fork
      first_window_patch(0, d, experiments, plaquettes);
      first_window_patch(1, d, experiments, plaquettes);
      first_window_patch(2, d, experiments, plaquettes);
      first_window_patch(3, d, experiments, plaquettes);
    join
    $display(
        "FIGURE d %0d: %0d prepared streams, %0d prepared failures, %0d flips of the measured type",
        d, prepared_ends - ends_start, prepared_flips - flips_start, measured_flips);
  end
  drain();
endtask

// DISTANCE CHANGE AFTER A PREPARED START

// The start clears the basis, so a read-modify-write of PATCH_CFG for a distance change writes basis
// none and the next stream takes a measured reference. The plant's X errors, which the frame
// corrects, give that reference a nonzero Z syndrome, so a zero reference would not match.
task automatic test_prepared_rmw_distance();
  int p = 0;
  int d = 7;
  int d_next = 5;
  bit [15:0] key;
  bit [31:0] value;
  rk_syn_packet reference;
  rk_syn_packet pkt;
  configure(p, 1, 0, d, 0, 0, BASIS_Z);
  wait_ready();
  check_cfg_reads(p, "armed");
  set_noise(p, 0, 0);

  key = plants[p].round;
  plants[p].inject_x[int'(key)+3] = (256'(1) << qubit(1, 2)) | (256'(1) << qubit(3, 3));
  plants[p].inject_z[int'(key)+4] = 256'(1) << qubit(2, 2);
  start_stream(p, BASIS_Z, PATTERN_BOUNDARY, reference);
  check_start(p, BASIS_Z, reference, "prepared start");
  wait_cycles(ROUND_CYCLES);
  send_rounds(p, 2 * d + 2);
  wait_patch_windows(p);
  if (model.frame[p][1] == model.stream_frame[p][1])
    error("the prepared stream committed no X correction");

  // Read-modify-write of the distance
  wait_quiet();
  read_patch_cfg(p, value);
  if (value[CFG_BASIS_LSB+:2] != BASIS_NONE)
    error($sformatf("PATCH_CFG reads %04h after the start took the basis", value & CFG_READ_MASK));
  value[CFG_DISTANCE_LSB+:4] = 4'(d_next);
  write_reg(REG_PATCH_CFG + 12'(4 * p), value);
  check_cfg_reads(p, "distance pending");
  rounds_until_flush(p);

  if (syndrome(1, d_next, plants[p].error_x) == 0) error("the measured reference would be zero");
  plants[p].set_distance(d_next);
  plants[p].inject_meas[1][plants[p].round] = 128'(1) << stab(2, 1);
  reference = plants[p].next_round(0, 0);
  offer(reference);
  check_start(p, BASIS_NONE, reference, "distance change after a read-modify-write");
  if (model.prepared[p][0] || model.prepared[p][1])
    error("the model prepared the stream after the distance change");
  prepared_stream_rounds(p);
  drain();
  $display("FIGURE first windows of a prepared type %0d", frame_check.prepared_windows);
endtask

// SINGLE-ROUND MODE

// Prepared starts of both bases in single-round mode, then a mode change written with a basis on a
// single-round stream. The stream goes on in windowed mode and the basis waits for the next start.
task automatic test_prepared_single_round();
  int p = 0;
  int d = 5;
  int starts;
  rk_syn_packet reference;
  rk_syn_packet pkt;
  int bases[2] = '{BASIS_Z, BASIS_X};
  configure(p, 1, 1, d);
  wait_ready();
  set_noise(p, 0, 0);

  foreach (bases[b]) begin
    string what = $sformatf("single-round, basis %s", basis_name(bases[b]));
    configure(p, 1, 1, d, 0, 0, bases[b]);
    check_cfg_reads(p, {what, ", armed"});
    start_stream(p, bases[b], PATTERN_BOUNDARY | PATTERN_ERASURE, reference);
    check_start(p, bases[b], reference, what);
    prepared_stream_rounds(p);
    drain();
    void'(prepared_end_flip(p, bases[b], d, what));
  end

  // Mode change with a basis, then the start after the final round
  start_stream(p, BASIS_NONE, 0, reference);
  check_start(p, BASIS_NONE, reference, "single-round, measured");
  set_noise(p, 0.002, 0.002);
  send_rounds(p, 6);
  wait_quiet();
  starts = model.starts[p];
  configure(p, 1, 0, d, 0, 0, BASIS_Z);
  send_rounds(p, 1);
  wait_patch_windows(p);
  if (model.starts[p] != starts || !model.stream_open[p] || model.cfg_active[p].basis != BASIS_Z)
    error("the mode change did not keep the stream with the basis in force");
  check_cfg_reads(p, "after the mode change");
  send_rounds(p, 2 * d);
  set_noise(p, 0, 0);
  prepared_round(p, 1, pkt);
  wait_accepted_packet(pkt);
  wait_quiet();
  check_cfg_reads(p, "windowed, before the start");
  start_stream(p, BASIS_Z, PATTERN_BOUNDARY | PATTERN_ERASURE, reference);
  check_start(p, BASIS_Z, reference, "windowed after the mode change");
  prepared_stream_rounds(p);
  drain();
  void'(prepared_end_flip(p, BASIS_Z, d, "windowed after the mode change"));
  if (prepared_ends != 3 || prepared_flips != 0)
    error($sformatf("%0d prepared streams checked, %0d flipped", prepared_ends, prepared_flips));
endtask

`RK_TEST("prepared_starts_d3", test_prepared_starts(3))
`RK_TEST("prepared_starts_d7", test_prepared_starts(7))
`RK_TEST("prepared_fault_sets_d7", test_prepared_fault_sets())
`RK_TEST("prepared_first_window_random", test_prepared_first_window_random())
`RK_TEST("prepared_rmw_distance", test_prepared_rmw_distance())
`RK_TEST("prepared_single_round_d5", test_prepared_single_round())
