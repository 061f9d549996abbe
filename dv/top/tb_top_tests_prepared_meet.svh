// PREPARED START AGAINST CLOSES, BACK-TO-BACK REFERENCES AND GAPS

localparam int MEET_PATTERNS = PATTERN_BOUNDARY | PATTERN_ERASURE | PATTERN_OTHER;
localparam int COPIES_LIMIT = 40_000;  // cycles for both copies of the model to empty a patch

int meet_stream_rounds;  // window rounds sent in the current stream
int meet_stream_basis;  // basis the current stream's reference took

// Plaquette whose reference measurement error a closed bottom would match to column 0 or row 0 of
// the data qubits: Z (1,0) for basis Z, X (1,1) for basis X
function automatic stab_bits_t corner_reference_error(int basis);
  return (basis == BASIS_X) ? 128'(1) << stab(1, 1) : 128'(1) << stab(1, 0);
endfunction

// Reference of the next stream on qubits prepared for a basis, built but not offered. The prepared
// type's outcomes carry the given measurement noise, random noise when none is given.
function automatic rk_syn_packet prepared_reference(int p, int basis, int pattern,
                                                    stab_bits_t noise = '0);
  int d = model.cfg_active[p].distance;
  bit [15:0] key = plants[p].round;
  plants[p].set_distance(d);
  if (basis != BASIS_NONE && noise == 0) noise = random_outcomes(test_rng, prepared_type(basis), d);
  plants[p].prepare(basis, noise);
  place_first_window(p, d, basis, pattern, key);
  return plants[p].next_round(1, 0);
endfunction

// As prepared_end_flip, with the plant's errors taken at the stream's final round, so that the next
// stream's preparation may already have cleared them.
function automatic bit prepared_flip_from(int p, int basis, int d, qubit_bits_t errors,
                                          string what);
  int s = prepared_type(basis);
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

// String literals of a ?: are padded to the longer one, so names are chosen here.
function automatic string text_if(bit condition, string chosen, string otherwise = "");
  return condition ? chosen : otherwise;
endfunction

function automatic int alternate_basis(int index);
  return (index % 2 == 0) ? BASIS_Z : BASIS_X;
endfunction

// Window rounds of the current stream up to the given count, one round period apart
task automatic stream_rounds_to(int p, int count);
  if (meet_stream_rounds < count) send_rounds(p, count - meet_stream_rounds);
  meet_stream_rounds = count;
endtask

// Both copies of the model must have seen every window of the patch leave.
task automatic wait_copies(int p);
  int waited = 0;
  while (waited < COPIES_LIMIT && (model.has_job(
      p, 0
  ) || model.has_job(
      p, 1
  ) || (alt_model != null && (alt_model.has_job(
      p, 0
  ) || alt_model.has_job(
      p, 1
  ))))) begin
    @(negedge clk);
    waited++;
  end
  if (waited >= COPIES_LIMIT) error($sformatf("patch %0d: closed windows never left", p));
endtask

// TWO COPIES AND THE REGISTERS

// A copy of the model whose PATCH_CFG or PATCH_ACTIVE differs from the read is charged a mismatch,
// so that resolve_alternate weighs the reads with the update packets.
function automatic void charge_reads(rk_block_model copy, rk_frame_checker check, int p,
                                     bit [31:0] written, bit [31:0] active, string what);
  bit [31:0] expected = copy.patch_cfg_value(p) & CFG_READ_MASK;
  if ((written & CFG_READ_MASK) != expected)
    check.fail(
        $sformatf(
        "%s: PATCH_CFG %0d reads %04h, expected %04h", what, p, written & CFG_READ_MASK, expected));
  expected = copy.patch_active_value(p) & CFG_READ_MASK;
  if ((active & CFG_READ_MASK) != expected)
    check.fail(
        $sformatf(
        "%s: PATCH_ACTIVE %0d reads %04h, expected %04h", what, p, active & CFG_READ_MASK, expected
        ));
endfunction

task automatic judge_cfg_reads(int p, string what);
  bit [31:0] written;
  bit [31:0] active;
  if (selfcheck) return;
  read_reg(REG_PATCH_CFG + 12'(4 * p), written);
  read_reg(REG_PATCH_ACTIVE + 12'(4 * p), active);
  charge_reads(model, frame_check, p, written, active, what);
  if (alt_model != null) charge_reads(alt_model, alt_check, p, written, active, what);
endtask

// present_write that also returns H and the first cycle of o_axil_bvalid, which is H + 4 when the
// weight unit was awake and H + 5 when it woke for the write
task automatic present_timed_write(input bit [11:0] addr, input bit [31:0] data,
                                   output longint taken, output longint bvalid_at);
  bit aw_done = 0;
  bit w_done = 0;
  int expected = -1;
  taken = -1;
  axil_awvalid = 1;
  axil_awaddr = addr;
  axil_wvalid = 1;
  axil_wdata = data;
  axil_wstrb = 4'hF;
  forever begin
    #2;
    if (axil_awvalid && axil_awready) aw_done = 1;
    if (axil_wvalid && axil_wready) w_done = 1;
    if (aw_done && w_done) begin
      taken = cycle;
      expected = host_write_effect(addr, data, 4'hF);
    end
    @(negedge clk);
    if (aw_done) axil_awvalid = 0;
    if (w_done) axil_wvalid = 0;
    if (aw_done && w_done) break;
    #2;
  end
  axil_bready = 1;
  forever begin
    sample_point();
    if (axil_bvalid) break;
    @(negedge clk);
  end
  bvalid_at = cycle;
  expected  = response_expected(expected, axil_bresp);
  if (axil_bresp != expected)
    error($sformatf(
          "write %03h = %08h: response %0d, expected %0d", addr, data, axil_bresp, expected));
  @(negedge clk);
  axil_bready = 0;
endtask

// BASIS WRITE AT A CLOSE

// The order at a final round whose next reference follows back to back. The reference takes the
// basis when the write is pending in cycle L, in which the reference's first beat leaves the round
// buffer, and the start after it takes the basis otherwise. Behind a fast close L is T2 + 2, and
// H = L - 3 is in time only when the weight unit was awake. Otherwise L is T2 + 1 or later, and only
// a write in time for T2 + 1 is stated.
function automatic meet_order_e reference_order(rk_syn_packet final_round, rk_syn_packet reference,
                                                longint taken, bit awake, bit fast);
  longint lead;
  if (fast && reference.first_cycle == final_round.accept_cycle + 1) begin
    lead = reference.accept_cycle + 2 - taken;
    if (lead >= 4 || (lead == 3 && awake)) return ORDER_WRITE_FIRST;
    return ORDER_CLOSE_FIRST;
  end
  if (reference.accept_cycle + 1 - taken >= 4) return ORDER_WRITE_FIRST;
  return ORDER_FREE;
endfunction

// Closing round of the current stream's first window, with a basis write placed at an offset from
// its TLAST. The copies are told apart by PATCH_ACTIVE after the window's first update word, which
// shows the basis only when the closing window took the write. The rest of the stream follows, and
// the next stream's start must take the basis in either order.
task automatic basis_meets_window_close(int p, int basis, int offset, bit quiet, bit busy);
  int d = model.cfg_active[p].distance;
  string what = $sformatf(
      "basis %s at %s of a window close%s%s",
      basis_name(
          basis
      ),
      (offset == OFFSET_AFTER_HEADER) ? "the first update word" : offset_text(
          offset
      ),
      text_if(
          quiet, ", fast"
      ),
      text_if(
          busy, ", busy"
      )
  );
  rk_syn_packet pkt;
  rk_syn_packet reference;

  $display("[%0d] prepared meet: %s", cycle, what);
  stream_rounds_to(p, 2 * d - 1);
  if (busy) plants[p].inject_erasure[plants[p].round] = 256'(1) << qubit(2, 2);
  send_round_with_write(p, REG_PATCH_CFG + 12'(4 * p), cfg_word(
                        1, 0, d, predecoder_patches[p], 0, basis), offset);
  meet_stream_rounds = 2 * d;
  if (quiet && !tracked_fast) error({what, ": the closing round did not close fast"});
  if (busy && tracked_fast) error({what, ": the closing round closed fast"});

  while (first_header_after(p, tracked_seq, tracked_packet.accept_cycle) < 0) @(negedge clk);
  wait_cycles(4);
  judge_cfg_reads(p, what);
  wait_copies(p);
  resolve_alternate();

  // Final round and the next stream
  wait_cycles(ROUND_CYCLES);
  stream_rounds_to(p, 3 * d - 1);
  prepared_round(p, 1, pkt);
  wait_accepted_packet(pkt);
  wait_patch_windows(p);
  if (meet_stream_basis != BASIS_NONE) void'(prepared_end_flip(p, meet_stream_basis, d, what));
  if (model.cfg_active[p].basis != basis)
    error($sformatf(
          "%s: basis %0d in force after the final round, expected the written one",
          what,
          model.cfg_active[p].basis
          ));
  wait_cycles(ROUND_CYCLES);
  start_stream(p, basis, MEET_PATTERNS, reference);
  check_start(p, basis, reference, what);
  meet_stream_basis  = basis;
  meet_stream_rounds = 0;
  wait_cycles(ROUND_CYCLES);
endtask

// Final round of the current stream, closing its second window, with the next stream's reference
// right behind it and a basis write placed at an offset from the final round's TLAST. After the new
// stream's first close PATCH_CFG and PATCH_ACTIVE read none when that stream took the basis and
// the basis otherwise, which tells the copies apart. A basis left armed is taken by the stream after.
task automatic basis_meets_final(int p, int basis, int offset, bit busy);
  int d = model.cfg_active[p].distance;
  string what = $sformatf(
      "basis %s at %s of a final round%s",
      basis_name(
          basis
      ),
      offset_text(
          offset
      ),
      text_if(
          busy, ", busy", ", fast"
      )
  );
  rk_syn_packet final_round;
  rk_syn_packet reference;
  rk_syn_packet pkt;
  qubit_bits_t end_errors;
  int ended_basis = meet_stream_basis;
  longint taken;
  longint bvalid_at;

  $display("[%0d] prepared meet: %s", cycle, what);
  stream_rounds_to(p, 3 * d - 1);
  wait_patch_windows(p);
  plants[p].set_distance(d);
  final_round = plants[p].next_round(0, 1);
  if (busy) final_round.erasures |= 256'(1) << qubit(2, 2);
  if (ended_basis != BASIS_NONE) end_errors = plant_errors(p, prepared_type(ended_basis));
  reference = prepared_reference(p, basis, MEET_PATTERNS);

  // Write placed against the final round, reference right behind it
  tracked_packet = final_round;
  tracked_addr = REG_PATCH_CFG + 12'(4 * p);
  tracked_data = cfg_word(1, 0, d, predecoder_patches[p], 0, basis);
  tracked_packet_seen = 0;
  tracked_write_seen = 0;
  tracked_armed = 1;
  offer(final_round);
  offer(reference);
  forever begin
    @(negedge clk);
    #2;
    if (offset <= 0 && in_flight == final_round && in_flight_beat == 7 + offset) break;
    if (offset > 0 && final_round.accept_cycle != 0 && cycle >= final_round.accept_cycle + offset)
      break;
  end
  present_timed_write(tracked_addr, tracked_data, taken, bvalid_at);
  wait_accepted_packet(reference);
  if (taken != final_round.accept_cycle + offset)
    error($sformatf("%s: write taken at %s", what, offset_text(taken - final_round.accept_cycle)));
  if (reference.first_cycle != final_round.accept_cycle + 1)
    error($sformatf(
          "%s: reference not back to back (first beat at %s)",
          what,
          offset_text(
              reference.first_cycle - final_round.accept_cycle
          )
          ));
  if (busy == tracked_fast) error($sformatf("%s: fast close %0d", what, tracked_fast));
  tracked_order =
      reference_order(final_round, reference, taken, bvalid_at == taken + 4, tracked_fast);
  $display("[%0d] MEET basis write at %s, reference TLAST at %s, response at H + %0d: %s", cycle,
           offset_text(taken - final_round.accept_cycle), offset_text(
           reference.accept_cycle - final_round.accept_cycle), bvalid_at - taken,
           tracked_order.name());

  // The stream that ended, then the new stream's first window
  wait_patch_windows(p);
  if (ended_basis != BASIS_NONE) void'(prepared_flip_from(p, ended_basis, d, end_errors, what));
  meet_stream_rounds = 0;
  wait_cycles(ROUND_CYCLES);
  stream_rounds_to(p, 2 * d);
  wait_copies(p);
  judge_cfg_reads(p, {what, ", after the first close"});
  resolve_alternate();

  // The model that matched decides which start took the basis.
  if (model.start_basis[p] == basis) begin
    $display("[%0d] MEET the reference behind the final round took basis %s", cycle, basis_name(
             basis));
    meet_stream_basis = basis;
    return;
  end
  if (model.start_basis[p] != BASIS_NONE || model.cfg_active[p].basis != basis)
    error($sformatf(
          "%s: the reference took basis %0d and left %0d in force",
          what,
          model.start_basis[p],
          model.cfg_active[p].basis
          ));
  $display("[%0d] MEET basis %s left armed for the start after", cycle, basis_name(basis));
  stream_rounds_to(p, 3 * d - 1);
  prepared_round(p, 1, pkt);
  wait_accepted_packet(pkt);
  wait_patch_windows(p);
  wait_cycles(ROUND_CYCLES);
  start_stream(p, basis, MEET_PATTERNS, reference);
  check_start(p, basis, reference, {what, ", the start after"});
  meet_stream_basis  = basis;
  meet_stream_rounds = 0;
  wait_cycles(ROUND_CYCLES);
endtask

// Patch 0 alone at d = 5, every round quiet but for the first-window faults of each prepared start.
// Basis writes meet a mid-stream close (fast, and slowed by an erasure flag) and a final round with
// the next reference back to back. The bases alternate so that each write differs from the basis
// in force.
task automatic test_prepared_basis_meets_close();
  int p = 0;
  int d = 5;
  int window_offsets[] = '{-2, 0, 6, 11, 12, 13, 14, 15, 30, OFFSET_AFTER_HEADER};
  int busy_window_offsets[] = '{-1, 11, 12, 16};
  int final_offsets[] = '{-2, 3, 4, 5, 6, 7, 8, 9, 11, 12, 14};
  int busy_final_offsets[] = '{-2, 4, 5, 6, 7, 9};
  int index = 0;
  rk_syn_packet reference;
  rk_syn_packet pkt;
  if (watchdog_cycles < 4_000_000) watchdog_cycles = 4_000_000;
  configure(p, 1, 0, d);
  wait_ready();
  set_noise(p, 0, 0);
  start_stream(p, BASIS_NONE, 0, reference);
  check_start(p, BASIS_NONE, reference, "measured start");
  meet_stream_basis  = BASIS_NONE;
  meet_stream_rounds = 0;
  wait_cycles(ROUND_CYCLES);

  foreach (window_offsets[k]) begin
    basis_meets_window_close(p, alternate_basis(index), window_offsets[k], 1, 0);
    index++;
  end
  foreach (busy_window_offsets[k]) begin
    basis_meets_window_close(p, alternate_basis(index), busy_window_offsets[k], 0, 1);
    index++;
  end
  foreach (final_offsets[k]) begin
    basis_meets_final(p, alternate_basis(index), final_offsets[k], 0);
    index++;
  end
  foreach (busy_final_offsets[k]) begin
    basis_meets_final(p, alternate_basis(index), busy_final_offsets[k], 1);
    index++;
  end

  stream_rounds_to(p, 3 * d - 1);
  prepared_round(p, 1, pkt);
  wait_accepted_packet(pkt);
  drain();
  if (meet_stream_basis != BASIS_NONE)
    void'(prepared_end_flip(p, meet_stream_basis, d, "last stream"));
  $display("FIGURE basis writes meeting a close %0d, order free %0d, told apart %0d", meet_cases,
           meet_cases_free, meet_cases_told_apart);
  $display("FIGURE prepared streams %0d, first windows of a prepared type %0d", prepared_ends,
           frame_check.prepared_windows);
  if (meet_cases_told_apart != meet_cases)
    error($sformatf("only %0d of %0d meetings told apart", meet_cases_told_apart, meet_cases));
  if (prepared_flips != 0) error($sformatf("%0d prepared streams flipped", prepared_flips));
endtask

// BASIS IN THE LAST WINDOW, NEXT REFERENCE BACK TO BACK

// Design review case DR-15. The basis is written after the stream's last normal close, or just
// before its final round, and the next stream's reference follows the final round back to back. The
// write is pending in time, so the reference is held until the close and must take the basis: a
// zero reference and a closed bottom for the prepared type. The single reference measurement error
// at Z (1,0) (X (1,1) for basis X) would be matched through data (0,0) to the boundary by a closed
// bottom behind a measured reference, which flips the prepared type's readout.
task automatic test_prepared_last_window_back_to_back();
  int p = 0;
  int d = 7;
  int bases[5] = '{BASIS_Z, BASIS_Z, BASIS_Z, BASIS_X, BASIS_X};
  bit single_error[5] = '{1, 1, 0, 1, 0};
  bit late_write[5] = '{0, 1, 0, 0, 1};
  rk_syn_packet final_round;
  rk_syn_packet reference;
  qubit_bits_t end_errors;
  int previous = BASIS_NONE;
  int windows_before;
  configure(p, 1, 0, d);
  wait_ready();
  set_noise(p, 0, 0);
  start_stream(p, BASIS_NONE, 0, reference);
  check_start(p, BASIS_NONE, reference, "measured start");
  windows_before = frame_check.prepared_windows;
  wait_cycles(ROUND_CYCLES);

  foreach (bases[k]) begin
    string what = $sformatf(
        "basis %s written %s, %s",
        basis_name(
            bases[k]
        ),
        text_if(
            late_write[k], "just before the final round", "in the last window"
        ),
        text_if(
            single_error[k], "one reference measurement error", "random reference noise and faults"
        )
    );
    $display("[%0d] last window: %s", cycle, what);
    send_rounds(p, late_write[k] ? 3 * d - 1 : 2 * d + 2);
    write_reg(REG_PATCH_CFG + 12'(4 * p), cfg_word(1, 0, d, predecoder_patches[p], 0, bases[k]));
    if (!late_write[k]) begin
      check_cfg_reads(p, {what, ", pending"});
      send_rounds(p, d - 3);
    end

    // Final round and the reference back to back
    if (previous != BASIS_NONE) end_errors = plant_errors(p, prepared_type(previous));
    plants[p].set_distance(d);
    final_round = plants[p].next_round(0, 1);
    reference = single_error[k] ?
        prepared_reference(p, bases[k], 0, corner_reference_error(bases[k])) :
        prepared_reference(p, bases[k], MEET_PATTERNS);
    offer(final_round);
    offer(reference);
    wait_accepted_packet(reference);
    if (reference.first_cycle != final_round.accept_cycle + 1)
      error($sformatf("%s: reference not back to back", what));
    wait_patch_windows(p);
    if (previous != BASIS_NONE) void'(prepared_flip_from(p, previous, d, end_errors, what));
    check_start(p, bases[k], reference, what);
    if (!model.prepared[p][prepared_type(bases[k])] || model.prepared[p][1-prepared_type(bases[k])])
      error($sformatf("%s: the model prepared the wrong type", what));
    wait_cycles(ROUND_CYCLES);
    previous = bases[k];
  end

  send_rounds(p, 3 * d - 1);
  prepared_round(p, 1, final_round);
  wait_accepted_packet(final_round);
  drain();
  void'(prepared_end_flip(p, previous, d, "last stream"));
  if (frame_check.prepared_windows - windows_before != 5)
    error($sformatf(
          "%0d first windows of a prepared type after five prepared starts",
          frame_check.prepared_windows - windows_before
          ));
  if (prepared_ends != 5 || prepared_flips != 0)
    error($sformatf("%0d prepared streams checked, %0d flipped", prepared_ends, prepared_flips));
endtask

// ERASED QUBITS IN A PREPARED REFERENCE

// Design review case DR-16. At d = 7 the reference of a prepared start flags up to six data qubits
// as erased, and each of them takes an error that the prepared type sees in the reference round. The
// flags become erasures of window round 0 of that type, so the errors must be corrected along the
// erased edges. A qubit flagged again in round 0 loads once. The chain on column 3 (row 3 for basis
// X) reaches from the boundary to a plaquette nearer the other boundary, where a decode without the
// reference's flags would close the chain across the patch.
task automatic test_prepared_reference_erasures();
  int p = 0;
  int d = 7;
  int bases[4] = '{BASIS_Z, BASIS_Z, BASIS_X, BASIS_X};
  int again[4] = '{-1, qubit(2, 3), -1, qubit(3, 2)};
  qubit_bits_t erased[4];
  rk_syn_packet reference;
  erased[0] = '0;
  erased[2] = '0;
  for (int k = 0; k < 4; k++) begin
    erased[0][qubit(k, 3)] = 1;
    erased[2][qubit(3, k)] = 1;
  end
  erased[1] = erased[0] | (256'(1) << qubit(5, 5)) | (256'(1) << qubit(6, 5));
  erased[3] = erased[2] | (256'(1) << qubit(5, 5)) | (256'(1) << qubit(5, 6));
  configure(p, 1, 0, d);
  wait_ready();
  set_noise(p, 0, 0);

  foreach (bases[k]) begin
    string what = $sformatf(
        "basis %s, %0d erased qubits with errors%s",
        basis_name(
            bases[k]
        ),
        count_bits(
            erased[k]
        ),
        text_if(
            again[k] >= 0, ", one flagged again in round 0"
        )
    );
    bit [15:0] key = plants[p].round;
    $display("[%0d] reference erasures: %s", cycle, what);
    configure(p, 1, 0, d, 0, 0, bases[k]);
    check_cfg_reads(p, {what, ", armed"});

    plants[p].set_distance(d);
    plants[p].prepare(bases[k]);
    if (bases[k] == BASIS_Z) plants[p].inject_x[int'(key)] = erased[k];
    else plants[p].inject_z[int'(key)] = erased[k];
    if (again[k] >= 0) plants[p].inject_erasure[int'(key)+1] = 256'(1) << again[k];
    reference = plants[p].next_round(1, 0);
    reference.erasures = erased[k];
    offer(reference);
    check_start(p, bases[k], reference, what);
    if (model.reference_erasures[p] != erased[k])
      error($sformatf("%s: the model kept other reference erasures", what));
    prepared_stream_rounds(p);
    drain();
    void'(prepared_end_flip(p, bases[k], d, what));
  end
  if (prepared_ends != 4 || prepared_flips != 0)
    error($sformatf("%0d prepared streams checked, %0d flipped", prepared_ends, prepared_flips));
endtask

// GAP IN A PREPARED FIRST WINDOW

// The packet after a gap is the reference of a new stream, which takes no basis, so both types
// start from its measured outcomes with an open bottom and without its erasure flags.
task automatic gap_reference(int p, int skipped, int stype, stab_bits_t measurement,
                             qubit_bits_t flags, string what, output rk_syn_packet reference);
  int starts = model.starts[p];
  plants[p].round += 16'(skipped);
  plants[p].set_distance(model.cfg_active[p].distance);
  if (measurement != 0) plants[p].inject_meas[stype][plants[p].round] = measurement;
  reference = plants[p].next_round(1, 0);
  reference.erasures |= flags;
  offer(reference);
  wait_accepted_packet(reference);
  if (model.starts[p] != starts + 1 || model.start_basis[p] != -1)
    error($sformatf("%s: the model did not restart the stream at the gap", what));
  if (model.prepared[p][0] || model.prepared[p][1])
    error($sformatf("%s: the model prepared the stream after the gap", what));
endtask

// A prepared stream of the first basis resynchronises in its first window. The stream starts after
// an enable, a final round or a distance change from another distance. A basis written before the
// gap must stay pending through it, come into force at the new stream's first close and be taken
// after the next final round. The reference after a distance change carries measurement noise on
// the prepared type, which the defect counters count from its measured outcomes.
task automatic resync_case(int p, int d, int basis, start_cause_e cause, int pattern,
                           int before_gap, int skipped, int written, qubit_bits_t flags);
  int other = (d == 5) ? 7 : 5;
  string what = $sformatf(
      "prepared %s after %s, gap after %0d window rounds, basis %s written",
      basis_name(
          basis
      ),
      cause_name(
          cause
      ),
      before_gap,
      basis_name(
          written
      )
  );
  rk_syn_packet reference;
  rk_syn_packet pkt;
  $display("[%0d] resynchronisation: %s", cycle, what);
  case (cause)
    CAUSE_ENABLE: begin
      configure(p, 0, 0, d);
      configure(p, 1, 0, d, 0, 0, basis);
    end
    CAUSE_DISTANCE: begin
      configure(p, 1, 0, other);
      start_stream(p, BASIS_NONE, 0, reference);
      check_start(p, BASIS_NONE, reference, {what, ", measured stream before"});
      wait_cycles(ROUND_CYCLES);
      send_rounds(p, 2);
      wait_quiet();
      configure(p, 1, 0, d, 0, 0, basis);
      check_cfg_reads(p, {what, ", distance pending"});
      rounds_until_flush(p);
    end
    default: configure(p, 1, 0, d, 0, 0, basis);
  endcase
  reference = prepared_reference(p, basis, pattern);
  offer(reference);
  check_start(p, basis, reference, what);
  if (written != BASIS_NONE) begin
    write_reg(REG_PATCH_CFG + 12'(4 * p), cfg_word(1, 0, d, predecoder_patches[p], 0, written));
    check_cfg_reads(p, {what, ", pending"});
  end
  wait_cycles(ROUND_CYCLES);
  send_rounds(p, before_gap);

  // The reference after the gap carries a measurement error of the prepared type and flags
  gap_reference(p, skipped, prepared_type(basis), corner_reference_error(basis), flags, what,
                reference);
  while (cycle < reference.accept_cycle + SETTLED_READ_DELAY) @(negedge clk);
  check_cfg_reads(p, {what, ", after the gap"});
  if (model.cfg_active[p].basis != BASIS_NONE || model.cfg_written[p].basis != written)
    error($sformatf("%s: the model changed the basis at the gap", what));

  // New stream to its first close, then its final round
  wait_cycles(ROUND_CYCLES);
  send_rounds(p, 2 * d);
  wait_patch_windows(p);
  check_cfg_reads(p, {what, ", after the first close"});
  if (model.cfg_active[p].basis != written)
    error($sformatf("%s: basis %0d in force after the first close", what, model.cfg_active[p].basis
          ));
  send_rounds(p, d - 1);
  prepared_round(p, 1, pkt);
  wait_accepted_packet(pkt);
  wait_patch_windows(p);
  wait_quiet();
  check_cfg_reads(p, {what, ", after the final round"});
  if (written == BASIS_NONE) return;

  // The start after the final round takes the basis written before the gap.
  start_stream(p, written, PATTERN_BOUNDARY | PATTERN_ERASURE, reference);
  check_start(p, written, reference, {what, ", the start after"});
  prepared_stream_rounds(p);
  drain();
  void'(prepared_end_flip(p, written, d, what));
endtask

task automatic test_prepared_resync_first_window();
  int p = 0;
  int d = 5;
  configure(p, 1, 0, d);
  wait_ready();
  set_noise(p, 0, 0);
  resync_case(p, d, BASIS_Z, CAUSE_ENABLE, PATTERN_BOUNDARY | PATTERN_ERASURE, 3, 3, BASIS_X,
              256'(1) << qubit(2, 2));
  resync_case(p, d, BASIS_X, CAUSE_ENABLE, PATTERN_BOUNDARY | PATTERN_ERASURE, 2 * d - 1, 2,
              BASIS_NONE, '0);
  resync_case(p, d, BASIS_Z, CAUSE_FINAL, PATTERN_ERASURE, 0, 2, BASIS_Z, 256'(1) << qubit(1, 1));
  resync_case(p, d, BASIS_Z, CAUSE_DISTANCE, PATTERN_BOUNDARY, 2, 1, BASIS_X, '0);
  resync_case(p, d, BASIS_X, CAUSE_DISTANCE, PATTERN_BOUNDARY, 0, 4, BASIS_Z, 256'(1) << qubit(3, 1
              ));
  drain();
  if (prepared_flips != 0) error($sformatf("%0d prepared streams flipped", prepared_flips));
endtask

`RK_TEST("prepared_basis_meets_close", test_prepared_basis_meets_close())
`RK_TEST("prepared_last_window_back_to_back", test_prepared_last_window_back_to_back())
`RK_TEST("prepared_reference_erasures_d7", test_prepared_reference_erasures())
`RK_TEST("prepared_resync_first_window", test_prepared_resync_first_window())
