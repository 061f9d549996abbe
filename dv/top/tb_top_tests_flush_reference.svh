// REFERENCE AFTER A DISTANCE-CHANGE FLUSH

typedef enum {
  ARM_NONE,
  ARM_BEFORE,  // basis in force from an earlier close of the same stream
  ARM_WITH_CHANGE  // basis written with the distance change
} arm_e;

localparam int LATE_CHANGE_FIRST = 5;  // L - 5 with L = T2 + 2 = T + 10
localparam int LATE_CHANGE_LAST = MEET_LAST_EARLY;

int flush_reference_cases;
int flush_reference_past;
int flush_reference_left_armed;

function automatic string arm_name(arm_e arm, int basis);
  case (arm)
    ARM_BEFORE: return $sformatf("basis %s in force before", basis_name(basis));
    ARM_WITH_CHANGE: return $sformatf("basis %s written with the change", basis_name(basis));
    default: return "no basis";
  endcase
endfunction

// Sends the stream's window 0 with a basis written after its third round, so that the basis comes
// into force at that close and is armed in the middle of the stream.
task automatic arm_basis_midstream(int p, int basis, string what);
  int d = model.cfg_active[p].distance;
  send_rounds(p, 3);
  wait_quiet();
  configure(p, 1, 0, d, 0, 0, basis);
  send_rounds(p, 2 * d - 2);
  wait_patch_windows(p);
  if (!model.stream_open[p] || model.cfg_active[p].basis != basis)
    error($sformatf(
          "%s: case not built, basis %0d in force mid-stream", what, model.cfg_active[p].basis));
  check_cfg_reads(p, {what, ", armed mid-stream"});
endtask

// The round behind the closing one. The plant measures it at d - 2, so that the new stream's
// rounds see the same lattice. It flips the outcome of X (d,1) and flags data (d-1, d-1), which only
// the old lattice has, and carries a measurement error on X (1,1) and a bit that no lattice has.
// Judged at the old distance the flip is a detection event and the flag no outside bit, judged at
// d - 2 both are outside bits. With a basis the plant prepares the qubits and the prepared type's
// outcomes carry noise.
function automatic rk_syn_packet late_reference_round(int d, rk_syn_packet closing, int basis);
  rk_syn_packet pkt;
  int key;
  plants[0].set_distance(d - 2);
  if (basis != BASIS_NONE)
    plants[0].prepare(basis, random_outcomes(test_rng, prepared_type(basis), d - 2));
  key = plants[0].round;
  if (!plants[0].inject_meas[0].exists(key)) plants[0].inject_meas[0][key] = '0;
  plants[0].inject_meas[0][key] ^= 128'(1) << stab(1, 1);
  pkt = plants[0].next_round(1);
  pkt.outcomes[0][stab(d, 1)] = !closing.outcomes[0][stab(d, 1)];
  pkt.outcomes[0][(d+1)*8] = 1'b1;
  pkt.erasures[qubit(d-1, d-1)] = 1'b1;
  return pkt;
endfunction

// CHANGE THAT COMES INTO FORCE LATE

// Patch 0 streams at d with no change pending when the quiet closing round of a window comes, and
// the next round follows back to back (T2 = T + 8). A distance change to d - 2 is written at
// H = T + offset, up to T + 11, so the closing window becomes its flush window. Behind the fast
// close the next round would leave the round buffer at L = T2 + 2. Up to T + 6, and at T + 7 when
// the weight unit was awake, the change holds it and it is the reference of the new stream at
// d - 2, which takes a basis in force. Later the round has passed the round buffer and is judged
// as a plain round at d. Its events and outside bits are counted at d, it takes no basis and the
// basis stays armed for the start after the new stream's final round.
task automatic late_change_probe(int d, int offset, arm_e arm, int basis);
  int d_next = d - 2;
  bit predecoder = predecoder_patches[0];
  int written_basis = (arm == ARM_NONE) ? BASIS_NONE : basis;
  bit [31:0] change = cfg_word(1, 0, d_next, predecoder, 0, written_basis);
  string name = $sformatf("d %0d to %0d at T+%0d, %s", d, d_next, offset, arm_name(arm, basis));
  rk_syn_packet closing;
  rk_syn_packet next;
  rk_syn_packet reference;
  rk_block_model specified;
  rk_frame_checker specified_check;
  rk_job job;
  int past_before;
  int past;
  bit past_needed;
  longint lead;  // L - H
  longint delay;  // of the change's response
  longint taken;
  int waited = 0;
  string verdict;

  $display("[%0d] late distance change: %s", cycle, name);
  apply_reset();
  configure(0, 1, 0, d);
  wait_ready();
  set_noise(0, 0.003, 0.003);
  if (arm == ARM_BEFORE) arm_basis_midstream(0, basis, name);
  race_to_close();
  while (model.total_pending_jobs() != 0 && waited++ < 20_000) @(negedge clk);
  wait_cycles(MEET_QUIET_CYCLES);

  set_noise(0, 0, 0);
  plants[0].set_distance(d);
  closing = plants[0].next_round(1);
  next = late_reference_round(d, closing, written_basis);
  if (!race_close_fast(closing))
    error($sformatf("%s: case not built, the closing round does not close fast", name));
  tracked_packet = closing;
  tracked_addr = REG_PATCH_CFG;
  tracked_data = change;
  tracked_packet_seen = 0;
  tracked_write_seen = 0;
  tracked_armed = 1;
  tracked_aim = offset;
  tracked_aimed = 1;
  cfg_response_delay = 0;
  offer(closing);
  offer(next);
  wait_accepted_packet(closing);

  // The copy that took the change ahead of the closing round is the one the specification gives
  specified = alt_model;
  specified_check = alt_check;
  past_before = specified.references_past_hold;
  expect_model_job(name, 0, 0, 1, d);
  job = specified.jobs[0][0][$];
  if (!job.flush || !job.top_open || job.distance != d)
    error($sformatf("%s: the model took no flush window with an open top at d = %0d", name, d));
  axil_write_at(REG_PATCH_CFG, change, closing.accept_cycle + offset, taken, 1);
  delay = cfg_response_delay;
  wait_accepted_packet(next);
  if (next.first_cycle != closing.accept_cycle + 1 || next.accept_cycle != closing.accept_cycle + 8)
    error($sformatf(
          "%s: the next round's beats came from T+%0d to T+%0d, not T+1 to T+8",
          name,
          next.first_cycle - closing.accept_cycle,
          next.accept_cycle - closing.accept_cycle
          ));

  // The flush window leaves, then the copy in the other order is let go.
  waited = 0;
  while (
  waited++
  < 40_000 && (specified.jobs[0][0].size() != 0 || specified.jobs[0][1].size() != 0))
    @(negedge clk);
  resolve_alternate();
  if (model != specified) begin
    model = specified;
    frame_check = specified_check;
    frame_check.silent = 0;
  end

  past = model.references_past_hold - past_before;
  lead = next.accept_cycle + 2 - taken;
  past_needed = lead <= 2 || (lead == 3 && delay == 5);
  if (past != past_needed)
    error($sformatf(
          "%s: the model put %0d references past the hold, the case needs %0d",
          name,
          past,
          past_needed
          ));
  if (model.reference_kind[0] != (past_needed ? REFERENCE_PAST_HOLD : REFERENCE_HELD) ||
      model.reference_armed[0] != (written_basis != BASIS_NONE) ||
      model.start_basis[0] != (past_needed ? -1 : written_basis))
    error($sformatf(
          "%s: the model judged the reference as kind %0d, armed %0d, taking basis %0d",
          name,
          model.reference_kind[0],
          model.reference_armed[0],
          model.start_basis[0]
          ));
  while (cycle < next.accept_cycle + SETTLED_READ_DELAY) @(negedge clk);
  check_cfg_reads(0, {name, ", after the reference"});
  check_defect_counters({name, ", after the reference"});
  expect_reg(REG_CNT_OUTSIDE_BITS, 32'(model.cnt_outside_bits));

  // The new stream to its first close and its final round
  wait_cycles(ROUND_CYCLES);
  send_rounds(0, 2 * d_next);
  wait_patch_windows(0);
  check_cfg_reads(0, {name, ", after the first close"});
  send_rounds(0, 1);
  prepared_round(0, 1, reference);
  wait_accepted_packet(reference);
  wait_patch_windows(0);
  if (!past_needed && written_basis != BASIS_NONE)
    void'(prepared_end_flip(0, written_basis, d_next, name));

  // A basis left armed is taken by the next start.
  wait_quiet();
  check_cfg_reads(0, {name, ", after the final round"});
  if (model.cfg_active[0].basis != (past_needed ? written_basis : BASIS_NONE))
    error($sformatf("%s: basis %0d in force after the final round", name, model.cfg_active[0].basis
          ));
  if (model.cfg_active[0].basis != BASIS_NONE) begin
    flush_reference_left_armed++;
    start_stream(0, written_basis, prepared_patterns(d_next, offset), reference);
    check_start(0, written_basis, reference, {name, ", the start after"});
    prepared_stream_rounds(0);
    wait_patch_windows(0);
    void'(prepared_end_flip(0, written_basis, d_next, {name, ", the start after"}));
  end
  drain(30_000);

  verdict = past_needed ? "past the hold" : "held";
  $display("FIGURE late distance change %s: response at H+%0d, reference %s", name, delay, verdict);
  flush_reference_cases++;
  flush_reference_past += past_needed;
  check_counters();
  expect_active(0);
endtask

// Patch 0 alone, from the distance given by +D to two less
task automatic test_late_distance_reference();
  int d = 5;
  void'($value$plusargs("D=%d", d));
  if (d < 5 || d > 13 || d % 2 == 0) begin
    error($sformatf("late_distance_reference runs at an odd distance from 5 to 13, not %0d", d));
    return;
  end
  if (watchdog_cycles < 4_000_000) watchdog_cycles = 4_000_000;
  for (int offset = LATE_CHANGE_FIRST; offset <= LATE_CHANGE_LAST; offset++)
    late_change_probe(d, offset, ARM_NONE, BASIS_NONE);
  for (int offset = LATE_CHANGE_FIRST; offset <= LATE_CHANGE_LAST; offset++)
    late_change_probe(d, offset, ARM_BEFORE, (offset % 2 == 0) ? BASIS_X : BASIS_Z);
  late_change_probe(d, 6, ARM_WITH_CHANGE, BASIS_Z);
  late_change_probe(d, 8, ARM_WITH_CHANGE, BASIS_X);
  late_change_probe(d, 11, ARM_WITH_CHANGE, BASIS_Z);
  $display(
      "FIGURE late_distance_reference: %0d cases, %0d references past the hold, %0d bases left armed, %0d prepared streams",
      flush_reference_cases, flush_reference_past, flush_reference_left_armed, prepared_ends);
  if (prepared_flips != 0) error($sformatf("%0d prepared streams flipped", prepared_flips));
endtask

// GAP ON THE REFERENCE AFTER A FLUSH

// A distance change from d to d - 2 is pending in good time and flushes patch 0's stream. The first
// packet after the flush skips rounds, so it counts lost rounds with IRQ_LOST_ROUNDS and is the
// reference of the new stream at d - 2 without a discard packet, and the frame stays valid. It
// flips an outcome and flags a qubit that only the old lattice has, which count as outside bits.
// It is a start after a resynchronisation, so it takes no basis. PATCH_CFG and PATCH_ACTIVE must
// read an armed basis until the start after the new stream's final round takes it.
task automatic flush_gap_probe(int d, arm_e arm, int basis, int skipped);
  int d_next = d - 2;
  int written_basis = (arm == ARM_NONE) ? BASIS_NONE : basis;
  string name = $sformatf(
      "d %0d to %0d, %0d rounds skipped, %s", d, d_next, skipped, arm_name(arm, basis)
  );
  rk_syn_packet reference;
  rk_syn_packet pkt;
  longint flush_close;
  longint lost_before;
  bit [31:0] value;
  bit [15:0] first_round;
  int taken;  // basis the reference took, -1 for none
  stab_bits_t noise;
  string outcome;

  $display("[%0d] flush gap: %s", cycle, name);
  apply_reset();
  configure(0, 1, 0, d);
  wait_ready();
  set_noise(0, 0.003, 0.003);
  if (arm == ARM_BEFORE) arm_basis_midstream(0, basis, name);
  else send_rounds(0, 1);
  send_rounds(0, 2);
  wait_quiet();
  configure(0, 1, 0, d_next, 0, 0, written_basis);
  check_cfg_reads(0, {name, ", distance pending"});
  rounds_until_flush(0);
  if (!model.marked_reference[0] || model.cfg_active[0].distance != d_next)
    error($sformatf("%s: the model made no distance-change flush", name));
  flush_close = last_accept_cycle;
  wait_patch_windows(0);
  write_reg(REG_FRAME_CLEAR, 32'h1);
  clear_irq();
  lost_before = model.cnt_lost_rounds;
  wait_cycles(ROUND_CYCLES);

  // The reference after the gap, on prepared qubits when a basis is armed. Its prepared type
  // carries a measurement error on the corner plaquette, so that a taken basis would also show in
  // the defect counters at the first close.
  set_noise(0, 0, 0);
  plants[0].round += 16'(skipped);
  if (written_basis != BASIS_NONE) begin
    noise = random_outcomes(test_rng, prepared_type(written_basis), d_next);
    noise |= corner_reference_error(written_basis);
    reference = prepared_reference(0, written_basis, prepared_patterns(d_next, skipped), noise);
  end else reference = round_at(0, d_next, 1);
  reference.outcomes[0][stab(d, 1)]   = 1'b1;
  reference.erasures[qubit(d-1, d-1)] = 1'b1;
  offer(reference);
  wait_accepted_packet(reference);
  first_round = reference.round + 16'd1;
  taken = model.start_basis[0];
  if (model.reference_kind[0] != REFERENCE_FLUSH_GAP || model.cnt_lost_rounds - lost_before != skipped)
    error($sformatf(
          "%s: the model judged the reference as kind %0d with %0d lost rounds",
          name,
          model.reference_kind[0],
          model.cnt_lost_rounds - lost_before
          ));
  if (taken != -1 || model.reference_armed[0] != (written_basis != BASIS_NONE) ||
      model.cfg_active[0].basis != written_basis)
    error($sformatf(
          "%s: the model's reference took basis %0d and left basis %0d in force",
          name,
          taken,
          model.cfg_active[0].basis
          ));
  while (cycle < reference.accept_cycle + SETTLED_READ_DELAY) @(negedge clk);
  check_cfg_reads(0, {name, ", after the reference"});
  expect_reg(REG_CNT_LOST_ROUNDS, 32'(model.cnt_lost_rounds));
  expect_reg(REG_CNT_OUTSIDE_BITS, 32'(model.cnt_outside_bits));
  check_defect_counters({name, ", after the reference"});
  read_reg(REG_IRQ_STATUS, value);
  if (!value[IRQ_LOST_ROUNDS] || value[IRQ_DROPPED_PACKET])
    error($sformatf(
          "%s: IRQ_STATUS %02h, expected lost rounds and no dropped packet", name, value[7:0]));

  // The new stream's first close
  wait_cycles(ROUND_CYCLES);
  send_rounds(0, 2 * d_next);
  wait_patch_windows(0);
  check_cfg_reads(0, {name, ", after the first close"});
  check_defect_counters({name, ", after the first close"});
  if (discards_after(0, flush_close) != 0)
    error($sformatf(
          "%s: %0d discard packets after the flush window", name, discards_after(0, flush_close)));
  if (model.frame_invalid[0]) error($sformatf("%s: the model flagged the frame invalid", name));
  logical_request(0, 0, 0, first_round);

  // The final round, and the start after it that takes the armed basis
  send_rounds(0, d_next - 1);
  prepared_round(0, 1, pkt);
  wait_accepted_packet(pkt);
  wait_patch_windows(0);
  wait_quiet();
  check_cfg_reads(0, {name, ", after the final round"});
  if (model.cfg_active[0].basis != written_basis)
    error($sformatf("%s: basis %0d in force after the final round", name, model.cfg_active[0].basis
          ));
  if (written_basis != BASIS_NONE) begin
    flush_reference_left_armed++;
    start_stream(0, written_basis, prepared_patterns(d_next, skipped + 1), reference);
    check_start(0, written_basis, reference, {name, ", the start after"});
    prepared_stream_rounds(0);
    wait_patch_windows(0);
    void'(prepared_end_flip(0, written_basis, d_next, {name, ", the start after"}));
  end
  drain(30_000);
  outcome = text_if(taken == -1, "no basis", {"basis ", basis_name(taken)});
  if (written_basis != BASIS_NONE)
    outcome = {outcome, ", basis ", basis_name(written_basis), " taken after the final round"};
  $display("FIGURE flush gap %s: the reference took %s", name, outcome);
  flush_reference_cases++;
  check_counters();
  expect_active(0);
endtask

task automatic test_flush_gap_reference();
  int d = 5;
  void'($value$plusargs("D=%d", d));
  if (d < 5 || d > 13 || d % 2 == 0) begin
    error($sformatf("flush_gap_reference runs at an odd distance from 5 to 13, not %0d", d));
    return;
  end
  if (watchdog_cycles < 4_000_000) watchdog_cycles = 4_000_000;
  flush_gap_probe(d, ARM_NONE, BASIS_NONE, 1);
  flush_gap_probe(d, ARM_NONE, BASIS_NONE, 3);
  flush_gap_probe(d, ARM_BEFORE, BASIS_Z, 2);
  flush_gap_probe(d, ARM_BEFORE, BASIS_X, 1);
  flush_gap_probe(d, ARM_WITH_CHANGE, BASIS_X, 3);
  flush_gap_probe(d, ARM_WITH_CHANGE, BASIS_Z, 1);
  $display(
      "FIGURE flush_gap_reference: %0d cases, %0d bases left armed by the reference and taken after the final round, %0d prepared streams",
      flush_reference_cases, flush_reference_left_armed, prepared_ends);
  if (prepared_flips != 0) error($sformatf("%0d prepared streams flipped", prepared_flips));
endtask

// OUTSIDE BITS BEFORE A CHANGE TO A LARGER DISTANCE

// Patch 0 at d = 3: reference 10 with all outcomes 0, then five rounds with every X and Z bit set
// that only the d = 5 lattice has. A change to d = 5 is pending when the sixth such round closes
// the flush window. The reference at d = 5 that follows has all outcomes 0, and its events are
// taken against previous outcomes that hold none of the ignored bits, so no defect is counted in
// the whole run.
task automatic test_flush_reference_outside();
  stab_bits_t outside[NUM_TYPES];
  rk_syn_packet pkt;
  configure(0, 1, 0, 3);
  wait_ready();
  for (int s = 0; s < NUM_TYPES; s++) outside[s] = plaq_mask(s, 5) & ~plaq_mask(s, 3);
  plants[0].set_distance(3);
  plants[0].round = 10;
  send_and_wait(plant_round(0));
  for (int k = 0; k < 6; k++) begin
    if (k == 5) begin
      wait_quiet();
      configure(0, 1, 0, 5);
    end
    pkt = plant_round(0);
    pkt.outcomes = outside;
    send_and_wait(pkt);
  end
  wait_patch_windows(0);
  if (!model.marked_reference[0] || model.cfg_active[0].distance != 5)
    error("flush_reference_outside: the model made no distance-change flush");
  wait_cycles(ROUND_CYCLES);

  send_and_wait(plant_round(0));
  wait_cycles(SETTLED_READ_DELAY);
  expect_counter(REG_CNT_DEFECTS_X, 0, model.cnt_defects[0], "defects X");
  expect_counter(REG_CNT_DEFECTS_Z, 0, model.cnt_defects[1], "defects Z");
  expect_counter(REG_CNT_OUTSIDE_BITS, 6 * 16, model.cnt_outside_bits, "outside bits");
  send_and_wait(plant_round(0, 1));
  drain();
endtask

`RK_TEST("late_distance_reference", test_late_distance_reference())
`RK_TEST("flush_gap_reference", test_flush_gap_reference())
`RK_TEST("flush_reference_outside_d3", test_flush_reference_outside())
