// ROUND ORDER AFTER A DISTANCE-CHANGE FLUSH

// Discard packets of a patch whose header handshake came at or after a cycle
function automatic int discards_after(int p, longint since);
  int n = 0;
  foreach (port_updates[k])
  n += port_updates[k].patch == p && port_updates[k].status == STATUS_DISCARDED &&
      port_updates[k].header >= since;
  return n;
endfunction

// A distance change is pending when the closing round of patch 0 arrives, so that round closes a
// flush window. The packets after it are still checked against the old stream's next round. Copies
// of the closing round and of the round before it are dropped, skipped rounds count as lost without
// a discard packet, and the first packet taken is the reference of the new stream, which the first
// round in the headers of its windows shows.
task automatic flush_order_pass(string name, int skipped, int stale);
  int d = model.cfg_active[0].distance;
  int next_distance = (d == 5) ? 7 : 5;
  longint lost_before = model.cnt_lost_rounds;
  longint dropped_before = model.cnt_dropped;
  rk_syn_packet closing;
  bit [31:0] value;

  stream_to_close(0, 2);
  write_reg(REG_PATCH_CFG, cfg_word(1, 0, next_distance));
  clear_irq();
  wait_cycles(ROUND_CYCLES);
  closing = plant_round(0);
  send_and_wait(closing);
  expect_model_job(name, 0, 1, 1, d);
  wait_cycles(ROUND_CYCLES);

  // Repeated and late rounds of the old stream
  for (int k = 0; k < stale; k++) begin
    rk_syn_packet old = copy_packet(closing);
    old.round = closing.round - 16'(k);
    send_and_wait(old);
    wait_cycles(ROUND_CYCLES);
  end

  // Skipped rounds, then the new stream at the new distance
  repeat (skipped) void'(plant_round(0));
  run_patch(0, 3 * next_distance, 0, 0, 0);
  drain(30_000);

  if (model.cnt_lost_rounds - lost_before != skipped || model.cnt_dropped - dropped_before != stale)
    error($sformatf(
          "%s: the model counted %0d lost rounds and %0d drops, the case needs %0d and %0d",
          name,
          model.cnt_lost_rounds - lost_before,
          model.cnt_dropped - dropped_before,
          skipped,
          stale
          ));
  expect_reg(REG_CNT_LOST_ROUNDS, 32'(model.cnt_lost_rounds));
  expect_reg(REG_CNT_DROPPED_PACKETS, 32'(model.cnt_dropped));
  read_reg(REG_IRQ_STATUS, value);
  if (value[IRQ_LOST_ROUNDS] != (skipped != 0) || value[IRQ_DROPPED_PACKET] != (stale != 0))
    error($sformatf(
          "%s: IRQ_STATUS %02h, expected lost rounds %0d and dropped packet %0d",
          name,
          value[7:0],
          skipped != 0,
          stale != 0
          ));
  if (discards_after(0, closing.accept_cycle) != 0)
    error($sformatf("%s: %0d discard packets after the flush window", name,
                    discards_after(0, closing.accept_cycle)));
  expect_active(0);
  $display("[%0d] %s: flush closed at %0d, %0d rounds skipped, %0d stale rounds", cycle, name,
           closing.accept_cycle, skipped, stale);
endtask

task automatic test_distance_flush_round_order();
  configure(0, 1, 0, 5);
  wait_ready();
  set_noise(0, 0.003, 0.003);
  run_patch(0, 12, 0);
  flush_order_pass("next round in order", 0, 0);
  flush_order_pass("three rounds skipped", 3, 0);
  flush_order_pass("closing round repeated, then the round before it", 0, 2);
  flush_order_pass("stale rounds, then two rounds skipped", 2, 2);
  run_patch(0, 6, 1, 0, 0);
  drain(30_000);
endtask

// WEIGHT SLOTS AGAINST THE HEADER HANDSHAKE

// Grants egress words one at a time until the header of an update packet of the patch waits at the
// port with TREADY low. A lane of -1 takes either lane.
task automatic hold_header_of(int p, int s, output bit found);
  int waited = 0;
  found = 0;
  while (
  waited++
  < 20_000) begin
    @(negedge clk);
    sample_point();
    if (!frm_tvalid || frm_tready) continue;
    if (egress_words.size() == 0 && frm_tdata[31] && frm_tdata[25:24] == p &&
        (s < 0 || frm_tdata[26] == s)) begin
      found = 1;
      return;
    end
    egress_grant_cycle = cycle + 1;
  end
  error($sformatf("no header of patch %0d lane %0d reached egress", p, s));
endtask

// Seals what is pending, lets every update packet out, and then fills the 16 slots of patch 0 with
// entries of the reset weight, so that decoding does not change.
task automatic fill_slots(int x_entries);
  egress_hold = 0;
  send_and_wait(plant_round(0));
  drain(30_000);
  if (model.weight_pending[0].size() != 0 || model.weight_slots_sealed(0) != 0)
    error($sformatf(
          "the model still holds %0d pending and %0d sealed weight entries",
          model.weight_pending[0].size(),
          model.weight_slots_sealed(0)
          ));
  for (int k = 0; k < PENDING_WEIGHTS; k++)
  write_reg(REG_WEIGHT_CMD, weight_word(0, (k < x_entries) ? 0 : 1, 0, qubit(k / 3 % 3, k % 3), 2));
  egress_hold = 1;
endtask

int slot_probes_either;
int slot_probes_refused;

// The next round closes a window that seals the 16 entries. A 17th WEIGHT_CMD then comes at
// H = T + offset from the closing TLAST, or at H = F + offset from the header handshake F of the
// first update packet of the lane (either lane for -1), which egress holds until the granted cycle.
// A write that still belongs to the closing window is refused, and one at or after the header
// handshake of a lane whose entries are sealed finds their slots free. Otherwise either response
// is allowed and is counted.
task automatic slot_probe(string name, int x_entries, int lane, bit from_header, int offset);
  rk_syn_packet closing;
  bit found;
  longint grant = -1;
  longint taken;
  longint bvalid_at;
  int freed = 0;
  int resp;
  int stated;
  string headers = "";

  fill_slots(x_entries);
  closing = plant_round(0);
  send_and_wait(closing);
  if (!from_header) begin
    place_write(REG_WEIGHT_CMD, weight_word(0, 0, 0, qubit(1, 1), 2), closing.accept_cycle + offset,
                taken, bvalid_at, resp);
  end else begin
    hold_header_of(0, lane, found);
    if (!found) return;
    @(negedge clk);
    grant = cycle + 4 + ((offset < 0) ? -offset : 0);
    egress_grant_cycle = grant;
    place_write(REG_WEIGHT_CMD, weight_word(0, 0, 0, qubit(1, 1), 2), grant + offset, taken,
                bvalid_at, resp);
    while (cycle <= grant + 1) @(negedge clk);
  end
  egress_hold = 0;
  drain(30_000);

  // Lanes whose header handshake came at or before H
  for (int s = 0; s < NUM_TYPES; s++) begin
    int k = update_after(0, s, closing.accept_cycle);
    int entries = (s == 0) ? x_entries : PENDING_WEIGHTS - x_entries;
    if (k < 0) begin
      error($sformatf("%s: no update packet of lane %0d after the close", name, s));
      continue;
    end
    headers = {headers, $sformatf(" lane %0d at H%s%0d", s, (port_updates[k].header < taken) ?
                                  "-" : "+", (port_updates[k].header < taken) ?
                                  taken - port_updates[k].header : port_updates[k].header - taken)};
    if (port_updates[k].header <= taken) freed += entries;
  end
  if (grant >= 0 && update_after(0, lane, closing.accept_cycle) >= 0 &&
      port_updates[update_after(0, lane, closing.accept_cycle)].header != grant)
    error($sformatf("%s: the held header was not taken in the granted cycle %0d", name, grant));

  if (taken <= closing.accept_cycle + MEET_LAST_EARLY) stated = RESP_SLVERR;
  else if (freed > 0) stated = RESP_OKAY;
  else stated = RESP_EITHER;
  if (stated == RESP_EITHER) begin
    slot_probes_either++;
    slot_probes_refused += resp == RESP_SLVERR;
  end
  $display("FIGURE %s: H = T + %0d, headers%s, response %0d, stated %s", name,
           taken - closing.accept_cycle, headers, resp, (stated == RESP_EITHER) ? "either" :
           $sformatf("%0d", stated));
  if (stated != RESP_EITHER && resp != stated)
    error($sformatf("%s: WEIGHT_CMD answered %0d, the specification gives %0d", name, resp, stated));
endtask

task automatic test_weight_slots_at_header();
  configure(0, 1, 1, 3);
  wait_ready();
  send_and_wait(plant_round(0));
  wait_cycles(ROUND_CYCLES);
  slot_probe("16 X entries, H = T + 2", 16, 0, 0, 2);
  slot_probe("16 X entries, H = T + 11", 16, 0, 0, MEET_LAST_EARLY);
  slot_probe("16 X entries, H = F - 40", 16, 0, 1, -40);
  slot_probe("16 X entries, H = F - 1", 16, 0, 1, -1);
  slot_probe("16 X entries, H = F", 16, 0, 1, 0);
  slot_probe("16 X entries, H = F + 1", 16, 0, 1, 1);
  slot_probe("16 Z entries, first header of either lane, H = F", 0, -1, 1, 0);
  slot_probe("8 X and 8 Z entries, first header of either lane, H = F - 1", 8, -1, 1, -1);
  slot_probe("8 X and 8 Z entries, first header of either lane, H = F", 8, -1, 1, 0);
  egress_hold = 0;
  run_patch(0, 3, 1, 0, 0);
  drain(30_000);
  $display("FIGURE WEIGHT_CMD probes where either response is allowed %0d, refused %0d",
           slot_probes_either, slot_probes_refused);
endtask

// BUDGET AND DEADLINE WRITES AROUND AN ENGINE START

localparam int START_DISTANCE = 15;
localparam int START_MARGIN = 30;  // count above or below the limit in force
localparam int START_LOW = 16;  // register value far below every count

// Every round restarts the block, so each heavy window meets empty lanes. In its round every
// plaquette of one type reads flipped, so that lane's single-round window holds 112 defects.
task automatic heavy_start_round(int s, int budget_x, int budget_z, int deadline,
                                 output rk_syn_packet heavy);
  apply_reset();
  model.failures_allowed[0] = 1;
  configure(0, 1, 1, START_DISTANCE);
  wait_ready();
  write_reg(REG_BUDGET_X, budget_x);
  write_reg(REG_BUDGET_Z, budget_z);
  write_reg(REG_DEADLINE, deadline);
  send_and_wait(plant_round(0));
  wait_cycles(ROUND_CYCLES);
  plants[0].inject_meas[s][plants[0].round] = plaq_mask(s, START_DISTANCE);
  heavy = plant_round(0);
  send_and_wait(heavy);
endtask

// Count, engine start less the closing TLAST, and age of the heavy window at registers that no
// count reaches
task automatic calibrate_start(int s, output int count, output int lead, output int age);
  rk_syn_packet heavy;
  int w;
  heavy_start_round(s, 65535, 65535, 65535, heavy);
  drain(30_000);
  w = engine_window_closed_at(s, heavy.accept_cycle);
  count = 0;
  lead  = 0;
  age   = 0;
  if (w < 0) begin
    error($sformatf("lane %0d: the heavy window never reached the engine", s));
    return;
  end
  count = engine_windows[s][w].count;
  lead  = int'(engine_windows[s][w].start - heavy.accept_cycle);
  age   = int'(engine_windows[s][w].start - engine_windows[s][w].close);
  $display("FIGURE lane %0d heavy window: count %0d, engine start T + %0d, age %0d", s, count, lead,
           age);
  if (count <= START_LOW + 2 * START_MARGIN)
    error($sformatf("lane %0d: a count of %0d leaves no room for the limits", s, count));
endtask

// The register moves from old_value to new_value with its AW and W handshake at H = S + offset, S
// being the predicted engine start. The status tells which value the window ran with, and the
// sweep places it by the real start. Outcome 1 means that the new value was used.
task automatic start_write_probe(rk_sweep sweep, int s, bit [11:0] addr, int budget_x, int budget_z,
                                 int deadline, int new_value, bit new_fails, int lead, int offset);
  rk_syn_packet heavy;
  longint taken;
  longint start;
  int w;
  int k;
  bit failed;
  heavy_start_round(s, budget_x, budget_z, deadline, heavy);
  axil_write_at(addr, new_value, heavy.accept_cycle + lead + offset, taken, 1);
  drain(30_000);
  w = engine_window_closed_at(s, heavy.accept_cycle);
  k = update_closed_at(0, s, heavy.accept_cycle);
  if (w < 0 || k < 0) begin
    error($sformatf("%s: no engine window or update packet for the close at %0d", sweep.name,
                    heavy.accept_cycle));
    return;
  end
  start  = engine_windows[s][w].start;
  failed = frame_check.status_log[0][s][k] == STATUS_FAILED;
  $display("FIGURE %s: H = S%s%0d, count %0d, header %h", sweep.name, (taken < start) ? "-" : "+",
           (taken < start) ? start - taken : taken - start, engine_windows[s][w].count,
           frame_check.header_log[0][s][k]);
  sweep.add(int'(taken - start), (failed == new_fails) ? 1 : 0, stated_outcome(taken - start, -2,
                                                                                 -1));
endtask

task automatic test_budget_write_at_start();
  int offsets[] = '{-3, -2, -1, 0, 1, 40};
  int count[NUM_TYPES];
  int lead[NUM_TYPES];
  int age[NUM_TYPES];
  rk_sweep budget_x = new("BUDGET_X at the X engine start");
  rk_sweep budget_z = new("BUDGET_Z at the Z engine start");
  rk_sweep deadline = new("DEADLINE at the X engine start");
  model.failures_allowed[0] = 1;
  fork
    watch_engine_windows();
  join_none
  for (int s = 0; s < NUM_TYPES; s++) calibrate_start(s, count[s], lead[s], age[s]);
  if (lead[0] + offsets[0] < 3 || lead[1] + offsets[0] < 3) begin
    error("the engine starts too soon after the closing TLAST to place the writes");
    return;
  end

  // The new budget is below the count, the old one above
  foreach (offsets[n])
  start_write_probe(budget_x, 0, REG_BUDGET_X, count[0] + START_MARGIN, 65535, START_LOW,
                    count[0] - START_MARGIN, 1, lead[0], offsets[n]);

  // The old budget is below the count, the new one above
  foreach (offsets[n])
  start_write_probe(budget_z, 1, REG_BUDGET_Z, 65535, count[1] - START_MARGIN, START_LOW,
                    count[1] + START_MARGIN, 0, lead[1], offsets[n]);

  // The old deadline leaves an own limit below the count, the new one above
  foreach (offsets[n])
  start_write_probe(deadline, 0, REG_DEADLINE, START_LOW, 65535,
                    age[0] + 80 + count[0] - START_MARGIN, age[0] + 80 + count[0] + START_MARGIN, 0,
                    lead[0], offsets[n]);

  judge_sweep(budget_x);
  judge_sweep(budget_z);
  judge_sweep(deadline);
endtask

// LIMITS IN FORCE AGAINST THE LAST WRITES

// Registers of one pass of limits_in_force_d15. The edge write lands with H = S + offset, S the
// engine start, and the lane's budget and then DEADLINE are written again right after it, while
// the window counts.
typedef struct {
  string name;
  int s;
  int budget;
  int deadline;
  bit [11:0] edge_addr;
  int edge_value;
  int offset;
  int last_budget;
  int last_deadline;
  bit fails;  // the window must fail under the values in force
} in_force_case_t;

function automatic int own_limit_of(int budget, int deadline, int age);
  return (deadline - age - 80 > budget) ? deadline - age - 80 : budget;
endfunction

task automatic in_force_pass(in_force_case_t pass, int lead);
  bit [11:0] budget_addr = (pass.s == 0) ? REG_BUDGET_X : REG_BUDGET_Z;
  int budget_x = (pass.s == 0) ? pass.budget : 65535;
  int budget_z = (pass.s == 1) ? pass.budget : 65535;
  int budget = pass.budget;
  int deadline = pass.deadline;
  rk_syn_packet heavy;
  longint taken;
  int w;
  int k;
  int age;
  int count;
  bit failed;
  bit allowed;
  bit allowed_last;

  heavy_start_round(pass.s, budget_x, budget_z, pass.deadline, heavy);
  axil_write_at(pass.edge_addr, pass.edge_value, heavy.accept_cycle + lead + pass.offset, taken, 1);
  write_reg(budget_addr, pass.last_budget);
  write_reg(REG_DEADLINE, pass.last_deadline);
  drain(30_000);

  w = engine_window_closed_at(pass.s, heavy.accept_cycle);
  k = update_closed_at(0, pass.s, heavy.accept_cycle);
  if (w < 0 || k < 0) begin
    error($sformatf("%s: no engine window or update packet for the close at %0d", pass.name,
                    heavy.accept_cycle));
    return;
  end

  // Values in force at the engine start
  if (taken - engine_windows[pass.s][w].start <= -2) begin
    if (pass.edge_addr == REG_DEADLINE) deadline = pass.edge_value;
    else budget = pass.edge_value;
  end
  age = int'(engine_windows[pass.s][w].start - engine_windows[pass.s][w].close);
  count = engine_windows[pass.s][w].count;
  failed = frame_check.status_log[0][pass.s][k] == STATUS_FAILED;
  allowed = count > own_port_limit(engine_windows[pass.s][w]);
  allowed_last = count > own_limit_of(pass.last_budget, pass.last_deadline, age);
  $display(
      "FIGURE %s: H = S%s%0d, count %0d, status %0d, in force B %0d D %0d own limit %0d, last written B %0d D %0d own limit %0d",
      pass.name, (taken < engine_windows[pass.s][w].start) ? "-" : "+",
      (taken < engine_windows[pass.s][w].start) ? engine_windows[pass.s][w].start - taken :
      taken - engine_windows[pass.s][w].start, count, frame_check.status_log[0][pass.s][k], budget,
      deadline, own_port_limit(engine_windows[pass.s][w]), pass.last_budget, pass.last_deadline,
      own_limit_of(pass.last_budget, pass.last_deadline, age));

  if (taken - engine_windows[pass.s][w].start != pass.offset)
    error($sformatf("%s: case not built, the write landed at H = S + %0d instead of S + %0d",
                    pass.name, taken - engine_windows[pass.s][w].start, pass.offset));
  if (engine_windows[pass.s][w].budget != budget || engine_windows[pass.s][w].deadline != deadline)
    error($sformatf("%s: the window holds B %0d and D %0d, the values in force are %0d and %0d",
                    pass.name, engine_windows[pass.s][w].budget, engine_windows[pass.s][w].deadline,
                    budget, deadline));
  if (allowed == allowed_last)
    error($sformatf("%s: case not built, the last written values give the same verdict",
                    pass.name));
  if (failed != pass.fails || allowed != pass.fails)
    error($sformatf("%s: status %0d at count %0d against the own limit %0d in force", pass.name,
                    frame_check.status_log[0][pass.s][k], count,
                    own_port_limit(engine_windows[pass.s][w])));
endtask

// A heavy single-round window runs alone in its lane, so only its own limit applies. In every pass
// one write lands in the last cycle that still reaches the window's engine start or in the first
// that misses it, and both registers are written again while the window counts. Two windows must
// commit where the last written values would allow them to fail, and two must fail where the last
// written values would not allow it, so a check that took the last writes would miss the first
// pair and flag the second.
task automatic test_limits_in_force();
  int count[NUM_TYPES];
  int lead[NUM_TYPES];
  int age[NUM_TYPES];
  in_force_case_t passes[$];
  model.failures_allowed[0] = 1;
  fork
    watch_engine_windows();
  join_none
  for (int s = 0; s < NUM_TYPES; s++) calibrate_start(s, count[s], lead[s], age[s]);
  if (lead[0] < 5 || lead[1] < 5) begin
    error("the engine starts too soon after the closing TLAST to place the writes");
    return;
  end

  passes.push_back('{"DEADLINE raised at S - 2", 0, START_LOW,
                     age[0] + 80 + count[0] - START_MARGIN, REG_DEADLINE,
                     age[0] + 80 + count[0] + START_MARGIN, -2, START_LOW + 1,
                     age[0] + 80 + count[0] - START_MARGIN, 0});
  passes.push_back('{"BUDGET_Z lowered at S - 1", 1, count[1] + START_MARGIN, START_LOW,
                     REG_BUDGET_Z, START_LOW, -1, START_LOW + 1, START_LOW + 1, 0});
  passes.push_back('{"BUDGET_X lowered at S - 2", 0, count[0] + START_MARGIN, START_LOW,
                     REG_BUDGET_X, START_LOW, -2, count[0] + START_MARGIN + 1,
                     age[0] + 80 + count[0] + START_MARGIN, 1});
  passes.push_back('{"DEADLINE raised at S - 1", 1, START_LOW,
                     age[1] + 80 + count[1] - START_MARGIN, REG_DEADLINE,
                     age[1] + 80 + count[1] + START_MARGIN, -1, START_LOW + 1,
                     age[1] + 80 + count[1] + START_MARGIN + 1, 1});
  foreach (passes[n]) in_force_pass(passes[n], lead[passes[n].s]);
  check_failures_against_limit();
endtask

// LOGICAL_RESP WHILE BUSY

// A response with valid, result, invalid and expired all set: an expired round after a discard,
// asked again with the other raw outcome when its result came out 0.
task automatic stale_response(bit [15:0] round);
  logical_request(0, 0, 0, round);
  if (!last_logical_resp[LRESP_RESULT_BIT]) logical_request(0, 0, 1, round);
  if (last_logical_resp[3:0] != 4'hF)
    error($sformatf("the response before the busy reads is %h, the case needs valid, result, invalid and expired",
                    last_logical_resp[4:0]));
endtask

function automatic void check_busy_resp(string name, bit [31:0] data, longint offset);
  if (!data[LRESP_BUSY_BIT] || data[3:0] != 0)
    error($sformatf(
          "%s: LOGICAL_RESP read with AR at H + %0d returns %h, expected busy and bits 3:0 clear",
          name,
          offset,
          data[4:0]
          ));
endfunction

int busy_reads_checked;

// A request with its AW and W handshake in cycle H and a LOGICAL_RESP read with its AR handshake
// in H + read_offset. Reads then follow back to back until the response is valid, and every read
// before the cycle before V must show busy alone.
task automatic busy_probe(string name, bit [15:0] round, int basis, bit raw, int read_offset);
  longint at;
  longint taken;
  longint bvalid_at;
  longint ar_cycle;
  longint valid_from;
  int resp;
  bit result;
  bit invalid;
  bit expired;
  bit [31:0] data;
  bit answered;
  @(negedge clk);
  at = cycle + 8;
  fork
    place_write(REG_LOGICAL_REQ, logical_word(0, basis, raw, round), at, taken, bvalid_at, resp);
    read_reg_at(REG_LOGICAL_RESP, at + read_offset, data, ar_cycle);
  join
  check_read_valid(name, REG_LOGICAL_RESP, ar_cycle);
  if (resp != RESP_OKAY) error($sformatf("%s: LOGICAL_REQ answered %0d", name, resp));
  forever begin
    answered = model.logical_response(result, invalid, expired, valid_from);
    if (answered && ar_cycle >= valid_from - 1) break;
    check_busy_resp(name, data, ar_cycle - taken);
    busy_reads_checked++;
    @(negedge clk);
    present_read(REG_LOGICAL_RESP, data, resp, ar_cycle);
    if (cycle > taken + 40_000) begin
      error($sformatf("%s: no response", name));
      return;
    end
  end
  if (!data[LRESP_VALID_BIT])
    error($sformatf("%s: LOGICAL_RESP %h at AR V - %0d, expected the response", name, data[4:0],
                    valid_from - ar_cycle));
  else void'(check_logical_resp(data, name));
endtask

task automatic test_logical_resp_busy();
  bit [15:0] old_round;
  bit [15:0] later_round;
  configure(0, 1, 1, 3);
  wait_ready();
  set_noise(0, 0.02, 0.01);
  run_patch(0, 40, 0);
  old_round = plants[0].round - 38;

  // A skipped round discards the stream, so the invalid flag is set from here on
  void'(plant_round(0));
  run_patch(0, 4, 0, 0, 0);
  drain();

  // Committed rounds, answered at once
  for (int offset = 1; offset <= 4; offset++) begin
    stale_response(old_round);
    busy_probe($sformatf("committed round, first read at H + %0d", offset), plants[0].round - 2,
               offset % 2, offset % 2, offset);
  end

  // A round still to come, answered once its window commits
  stale_response(old_round);
  later_round = plants[0].round + 1;
  fork
    busy_probe("round still to come", later_round, 1, 0, 1);
    run_patch(0, 3, 0, 0, 0);
  join
  $display("FIGURE busy LOGICAL_RESP reads checked %0d", busy_reads_checked);
  run_patch(0, 2, 1, 0, 0);
  drain();
endtask

// DISPATCH

`RK_TEST("distance_flush_round_order", test_distance_flush_round_order())
`RK_TEST("weight_slots_at_header", test_weight_slots_at_header())
`RK_TEST("budget_write_at_start", test_budget_write_at_start())
`RK_TEST("limits_in_force_d15", test_limits_in_force())
`RK_TEST("logical_resp_busy", test_logical_resp_busy())
