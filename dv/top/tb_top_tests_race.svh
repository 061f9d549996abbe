// ROUNDS BEHIND A FLUSH CLOSE

typedef enum {
  RACE_ENABLE,
  RACE_NO_ENABLE,
  RACE_DISTANCE
} race_e;

localparam int RACE_FIRST_OFFSET = 5;
localparam int RACE_LAST_OFFSET = 32;
localparam int LATE_DISABLE_FIRST = 5;  // L - 5 with L = T2 + 2 = T + 10
localparam int LATE_DISABLE_LAST = MEET_LAST_EARLY;
localparam int AWAKE_DISTANCE = 15;
localparam int AWAKE_BUDGET = 4000;

int race_probes;
int race_wrong;

// Streams patch 0 up to the round before a window close. The round before the closing one is sent
// quiet, so that a quiet closing round has no detection event and its close is fast.
task automatic race_to_close();
  if (next_round_closes(0)) begin
    send_round(0);
    wait_cycles(ROUND_CYCLES);
  end
  while (!next_round_closes(0)) begin
    int d = model.cfg_active[0].distance;
    bit quiet = model.stream_open[0] && model.buffered_tags[0].size() == 2 * d - 2;
    send_round(0, quiet);
    wait_cycles(ROUND_CYCLES);
  end
endtask

// The round behind the closing one carries a detection event, an outcome bit and an erasure flag
// outside the lattice, so that a round that is dropped and still counted shows in the counters.
function automatic rk_syn_packet race_round(int d);
  rk_syn_packet pkt;
  plants[0].set_distance(d);
  plants[0].inject_meas[0][plants[0].round] = 128'(1) << stab(1, 1);
  pkt = plants[0].next_round();
  pkt.outcomes[0][(d+1)*8] = 1'b1;
  pkt.erasures[qubit(d, 0)] = 1'b1;
  return pkt;
endfunction

// The conditions of a fast close as the model sees them before the closing round is offered. Every
// window the model holds counts as an entry of the job list.
function automatic bit race_close_fast(rk_syn_packet pkt);
  int d = model.cfg_active[0].distance;
  if (cycle - last_accept_cycle < MEET_QUIET_CYCLES) return 0;
  if (model.total_pending_jobs() >= JOB_LIST_ENTRIES) return 0;
  if ((pkt.erasures & qubit_mask(d)) != 0) return 0;
  for (int s = 0; s < NUM_TYPES; s++)
  if (((pkt.outcomes[s] & plaq_mask(s, d)) ^ model.previous[0][s]) != 0) return 0;
  return 1;
endfunction

// Counters that a dropped round must leave alone, as the design and the model hold them
task automatic race_figures(string name, string order);
  bit [31:0] dropped;
  bit [31:0] defects_x;
  bit [31:0] defects_z;
  bit [31:0] outside;
  read_reg(REG_CNT_DROPPED_PACKETS, dropped);
  read_reg(REG_CNT_DEFECTS_X, defects_x);
  read_reg(REG_CNT_DEFECTS_Z, defects_z);
  read_reg(REG_CNT_OUTSIDE_BITS, outside);
  $display(
      "FIGURE race %s, %s: dropped %0d of %0d, defects X %0d of %0d, Z %0d of %0d, outside bits %0d of %0d",
      name, order, dropped, model.cnt_dropped, defects_x, model.cnt_defects[0], defects_z,
      model.cnt_defects[1], outside, model.cnt_outside_bits);
  if (dropped != model.cnt_dropped || defects_x != model.cnt_defects[0] ||
      defects_z != model.cnt_defects[1] || outside != model.cnt_outside_bits)
    race_wrong++;
endtask

// A change is pending on patch 0 when the closing round of its window comes, and the next round
// follows back to back. For a disable, that round is dropped and none of its events or outside
// bits are counted, and an enable written at H = T + offset only decides whether the disable still
// stands. Up to T + 11 it restores the configuration in force before the close, so the window
// closes as usual and the round is a window round. After a fast close it is taken from T + 14 and
// the next round opens a new stream. For a distance change the round is the reference of the new
// stream at the new distance.
task automatic race_probe(race_e kind, int d, int offset);
  rk_syn_packet closing;
  rk_syn_packet next;
  bit predecoder = predecoder_patches[0];
  bit [31:0] enable = cfg_word(1, 0, d, predecoder);
  bit [31:0] change = (kind == RACE_DISTANCE) ? cfg_word(1, 0, d + 2, predecoder) :
      cfg_word(0, 0, d, predecoder);
  int next_distance = (kind == RACE_DISTANCE) ? d + 2 : d;
  int drops = (kind == RACE_NO_ENABLE) ? 2 : (kind == RACE_DISTANCE) ? 0 : -1;
  int waited = 0;
  longint taken;
  string name;
  string order = "no write";

  case (kind)
    RACE_ENABLE: name = $sformatf("d %0d, disable, enable at T+%0d", d, offset);
    RACE_NO_ENABLE: name = $sformatf("d %0d, disable, no enable", d);
    default: name = $sformatf("d %0d, distance %0d to %0d", d, d, next_distance);
  endcase

  // Every case starts from reset, so that a wrong outcome cannot carry into the next one
  apply_reset();
  configure(0, 1, 0, d);
  wait_ready();
  race_to_close();
  write_reg(REG_PATCH_CFG, change);
  while (model.total_pending_jobs() != 0 && waited++ < 20_000) @(negedge clk);
  wait_cycles(MEET_QUIET_CYCLES);

  plants[0].set_distance(d);
  closing = plants[0].next_round(1);
  next = race_round(next_distance);
  if (!race_close_fast(closing))
    error($sformatf("%s: case not built, the closing round does not close fast", name));
  if (kind == RACE_ENABLE) begin
    tracked_packet = closing;
    tracked_addr = REG_PATCH_CFG;
    tracked_data = enable;
    tracked_packet_seen = 0;
    tracked_write_seen = 0;
    tracked_armed = 1;
  end
  offer(closing);
  offer(next);
  wait_accepted_packet(closing);
  expect_model_job(name, 0, 1, 1, d);
  if (kind == RACE_ENABLE)
    axil_write_at(REG_PATCH_CFG, enable, closing.accept_cycle + offset, taken, 1);
  wait_accepted_packet(next);
  if (next.first_cycle != closing.accept_cycle + 1)
    error($sformatf(
          "%s: the next round's first beat came %0d cycles after the closing TLAST, not 1",
          name,
          next.first_cycle - closing.accept_cycle
          ));
  wait_cycles(ROUND_CYCLES);

  // With no enable a later round is dropped as well, and the enable comes after it
  if (kind == RACE_NO_ENABLE) begin
    send_and_wait(plant_round(0));
    wait_cycles(ROUND_CYCLES);
    configure(0, 1, 0, d);
  end

  // A window of the stream that follows, and its end
  run_patch(0, 2 * next_distance + 1, 1, 0, 0);
  settle_patch_zero();
  if (kind == RACE_ENABLE) begin
    order = tracked_order.name();
    if (!tracked_fast) error($sformatf("%s: case not built, the model saw no fast close", name));
    if (tracked_order == ORDER_WRITE_FIRST) drops = 0;
    if (tracked_order == ORDER_CLOSE_FIRST) drops = 1;
  end
  race_probes++;
  race_figures(name, order);
  if (drops >= 0) expect_model_drops(name, 0, drops);
  expect_drops(name, 0);
  check_counters();
  expect_active(0);
endtask

// PATCH_CFG write responses. The response comes at H + 5 when the weight unit wakes for the write
// and at H + 4 when it is awake, which decides a disable at H = L - 3.
longint cfg_response_delay;

function automatic void cfg_response(bit [11:0] addr, longint taken, longint delay);
  int p = (addr - REG_PATCH_CFG) >> 2;
  if (delay != 4 && delay != 5) return;
  cfg_response_delay = delay;
  model.settle_cfg_wake(p, taken, delay == 5);
  if (alt_model != null) alt_model.settle_cfg_wake(p, taken, delay == 5);
endfunction

initial begin : cfg_response_monitor
  longint aw_at = -1;
  longint w_at = -1;
  bit [11:0] addr;
  longint taken;
  forever begin
    @(negedge clk);
    sample_point();
    if (!rst_n) begin
      aw_at = -1;
      w_at  = -1;
      continue;
    end
    if (axil_awvalid && axil_awready) begin
      aw_at = cycle;
      addr  = {axil_awaddr[11:2], 2'b00};
    end
    if (axil_wvalid && axil_wready) w_at = cycle;
    if (axil_bvalid && aw_at >= 0 && w_at >= 0) begin
      taken = (aw_at > w_at) ? aw_at : w_at;
      if (addr >= REG_PATCH_CFG && addr < REG_PATCH_CFG + 16)
        cfg_response(addr, taken, cycle - taken);
      aw_at = -1;
      w_at  = -1;
    end
  end
end

// No change is pending when the closing round comes, and a disable is written at H = T + offset
// with the next round back to back (T2 = T + 8). Up to T + 11 the disable belongs to the closing
// window, which becomes its flush window. Behind a fast close the round would leave the round
// buffer in cycle L = T2 + 2. A disable up to L - 4 holds it, and it is dropped with none of its
// events or outside bits counted. From L - 2, and at L - 3 when the weight unit wakes for the
// write, the round is already past the round buffer, so its events and outside bits are counted
// before it is dropped. A further round is held and dropped, and after an enable the patch opens a
// new stream.
task automatic late_disable_probe(int d, int offset, bit awake);
  rk_syn_packet closing;
  rk_syn_packet next;
  rk_block_model specified;
  rk_frame_checker specified_check;
  rk_job job;
  bit predecoder = predecoder_patches[0];
  bit [31:0] disable_word = cfg_word(0, 0, d, predecoder);
  int past_before;
  int past;
  int past_needed;
  longint lead;  // L - H
  longint delay;  // of the disable's response
  int waited = 0;
  longint taken;
  rk_syn_packet chain;
  qubit_bits_t chain_errors = '0;
  string name = $sformatf("d %0d, disable at T+%0d", d, offset);
  string verdict;

  if (awake) name = {name, ", awake"};
  apply_reset();
  configure(0, 1, 0, d);
  wait_ready();
  if (awake) begin
    write_reg(REG_BUDGET_X, AWAKE_BUDGET);
    write_reg(REG_BUDGET_Z, AWAKE_BUDGET);
    configure(1, 1, 1, AWAKE_DISTANCE);
    plants[1].set_distance(AWAKE_DISTANCE);
    send_round(1);
    wait_cycles(ROUND_CYCLES);
  end
  race_to_close();
  while (model.total_pending_jobs() != 0 && waited++ < 20_000) @(negedge clk);

  // A chain of 7 errors on row 7 of patch 1 (single-round mode) keeps a growth engine busy for
  // about 470 cycles after its close, and the weight unit is clocked while it is. The budget
  // registers let the window run to its end. The disable's response at H + 4 shows that the unit
  // was awake.
  if (awake) begin
    for (int c = 4; c <= 10; c++) chain_errors[qubit(7, c)] = 1;
    plants[1].inject_z[plants[1].round] = chain_errors;
    chain = plants[1].next_round();
    offer(chain);
    wait_accepted_packet(chain);
  end
  wait_cycles(MEET_QUIET_CYCLES);

  plants[0].set_distance(d);
  closing = plants[0].next_round(1);
  next = race_round(d);
  if (!race_close_fast(closing))
    error($sformatf("%s: case not built, the closing round does not close fast", name));
  tracked_packet = closing;
  tracked_addr = REG_PATCH_CFG;
  tracked_data = disable_word;
  tracked_packet_seen = 0;
  tracked_write_seen = 0;
  tracked_armed = 1;
  tracked_aim = offset;
  tracked_aimed = 1;
  cfg_response_delay = 0;
  offer(closing);
  offer(next);
  wait_accepted_packet(closing);

  // The copy that took the disable ahead of the closing round is the one the specification gives
  specified = alt_model;
  specified_check = alt_check;
  past_before = specified.rounds_past_hold;
  expect_model_job(name, 0, 0, 1, d);
  job = specified.jobs[0][0][$];
  if (!job.flush || !job.top_open || job.distance != d)
    error($sformatf("%s: the model took no flush window with an open top at d = %0d", name, d));
  axil_write_at(REG_PATCH_CFG, disable_word, closing.accept_cycle + offset, taken, 1);
  delay = cfg_response_delay;
  if (awake && delay != 4)
    error($sformatf("%s: case not built, the disable was answered at H+%0d", name, delay));
  wait_accepted_packet(next);
  if (next.first_cycle != closing.accept_cycle + 1 || next.accept_cycle != closing.accept_cycle + 8)
    error($sformatf(
          "%s: the next round's beats came from T+%0d to T+%0d, not T+1 to T+8",
          name,
          next.first_cycle - closing.accept_cycle,
          next.accept_cycle - closing.accept_cycle
          ));
  wait_cycles(ROUND_CYCLES);

  // A later round is held and dropped, and the enable comes after it
  send_and_wait(plant_round(0));
  wait_cycles(ROUND_CYCLES);
  write_reg(REG_PATCH_CFG, cfg_word(1, 0, d, predecoder));
  wait_cycles(IDLE_WRITE_MARGIN);

  // A window of the new stream and its end. The copy in the other order may hold windows that
  // never come, so only the specified one is waited for.
  run_patch(0, 2 * d + 1, 1, 0, 0);
  waited = 0;
  while (waited++ < 20_000 && (specified.jobs[0][0].size() != 0 ||
                               specified.jobs[0][1].size() != 0))
    @(negedge clk);
  resolve_alternate();
  if (model != specified) begin
    model = specified;
    frame_check = specified_check;
    frame_check.silent = 0;
  end

  past = specified.rounds_past_hold - past_before;
  lead = next.accept_cycle + 2 - taken;
  past_needed = lead <= 2 || (lead == 3 && delay == 5);
  if (past != past_needed)
    error($sformatf("%s: the model counted %0d rounds past the hold, the case needs %0d", name,
                    past, past_needed));
  verdict = $sformatf("response at H+%0d, round held", delay);
  if (past) verdict = $sformatf("response at H+%0d, round past the hold", delay);
  race_probes++;
  race_figures(name, verdict);
  expect_model_drops(name, 0, 2);
  expect_drops(name, 0);
  check_counters();
  expect_active(0);
endtask

// Patch 0 alone at the distance given by +D
task automatic test_disable_race();
  int d = 3;
  void'($value$plusargs("D=%d", d));

  // The round behind the close marks bits one row past the lattice of d + 2
  if (d < 3 || d > 11 || d % 2 == 0) begin
    error($sformatf("disable_race runs at an odd distance from 3 to 11, not %0d", d));
    return;
  end
  set_noise(0, 0.003, 0.003);
  race_probe(RACE_NO_ENABLE, d, 0);
  for (int offset = RACE_FIRST_OFFSET; offset <= RACE_LAST_OFFSET; offset++)
    race_probe(RACE_ENABLE, d, offset);
  race_probe(RACE_DISTANCE, d, 0);
  drain(30_000);
  $display("FIGURE disable_race: %0d probes, %0d with a counter off the model, %0d writes meeting a close, %0d free",
           race_probes, race_wrong, meet_cases, meet_cases_free);
endtask

// Patch 0 at the distance given by +D, with no change pending at the close. With +AWAKE=1 a window
// of patch 1 keeps the weight unit awake.
task automatic test_late_disable();
  int d = 3;
  int awake = 0;
  void'($value$plusargs("D=%d", d));
  void'($value$plusargs("AWAKE=%d", awake));
  if (d < 3 || d > 11 || d % 2 == 0) begin
    error($sformatf("late_disable runs at an odd distance from 3 to 11, not %0d", d));
    return;
  end
  set_noise(0, 0.003, 0.003);
  for (int offset = LATE_DISABLE_FIRST; offset <= LATE_DISABLE_LAST; offset++)
    late_disable_probe(d, offset, awake != 0);
  drain(30_000);
  $display("FIGURE late_disable, awake %0d: %0d probes, %0d with a counter off the model, %0d past the hold",
           awake, race_probes, race_wrong, model.rounds_past_hold);
endtask

// DISPATCH

`RK_TEST("disable_race", test_disable_race())
`RK_TEST("late_disable", test_late_disable())
