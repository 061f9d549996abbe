// HEAVY WINDOW

localparam int HEAVY_DISTANCE = 15;

// Measurement errors on the first n X plaquettes of a d = 15 patch, so that each of them has an
// event in the round of the error and in the next one.
function automatic stab_bits_t heavy_plaquettes(int n);
  stab_bits_t exists = plaq_mask(0, HEAVY_DISTANCE);
  stab_bits_t picked = '0;
  int taken = 0;
  for (int b = 0; b < 128 && taken < n; b++)
  if (exists[b]) begin
    picked[b] = 1;
    taken++;
  end
  return picked;
endfunction

// Sends a new stream of patch 0 up to the round before the close of its window 0, with the heavy
// pattern in window round 3, and returns the packet that closes window 0 without offering it.
task automatic heavy_stream_start(int plaquettes, output rk_syn_packet closing);
  plants[0].set_distance(HEAVY_DISTANCE);
  plants[0].inject_meas[0][stream_round(0, 3)] = heavy_plaquettes(plaquettes);
  for (int t = -1; t < 2 * HEAVY_DISTANCE - 1; t++) begin
    offer(plant_round(0));
    wait_cycles(ROUND_CYCLES);
  end
  closing = plant_round(0);
endtask

// Sends patch 1 (d = 3) up to the round before the close of its window 0, beside the heavy stream.
task automatic quiet_stream_start();
  for (int t = -1; t < 5; t++) begin
    offer(plant_round(1));
    wait_cycles(ROUND_CYCLES);
  end
endtask

task automatic wait_accepted_packet(rk_syn_packet pkt);
  while (pkt.accept_cycle == 0) @(negedge clk);
endtask

// ENGINE WINDOWS AND PORT LIMITS

function automatic int engine_window_closed_at(int s, longint close);
  foreach (engine_windows[s][w])
  if (engine_windows[s][w].close >= close - 1 && engine_windows[s][w].close <= close + 1) return w;
  return -1;
endfunction

// Index of a window's update packet in the frame checker's logs, found by its closing TLAST
function automatic int update_closed_at(int p, int s, longint close);
  foreach (frame_check.latency_log[p][s][k]) begin
    longint latency = frame_check.latency_log[p][s][k];
    longint logged = frame_check.cycle_log[p][s][k] - latency;
    if (latency >= 0 && logged >= close - 1 && logged <= close + 1) return k;
  end
  return -1;
endfunction

// TIME LEFT BEHIND THE ENGINE

// A window that closes while another window of its lane is counting must still be able to take a
// full budget of its own and meet its deadline. This holds only when the formula for the window
// ahead, with the late window among those waiting, stays at or above the budget register, and the
// check fails when the stimulus did not build that case. The time left is the deadline less the
// latency, plus the cycles the window itself counted.
task automatic check_time_left(string name, int p, int s, longint close);
  bit [31:0] budget;
  int update = update_closed_at(p, s, close);
  int own = engine_window_closed_at(s, close);
  int ahead = -1;
  longint least = longint'(1) << 40;
  longint latency;
  longint left;
  int own_count;

  read_reg(s == 0 ? REG_BUDGET_X : REG_BUDGET_Z, budget);
  if (update < 0) begin
    error($sformatf("%s: no update packet of patch %0d type %0d closed at %0d", name, p, s, close));
    return;
  end

  // Window ahead: the last engine window that closed earlier and still worked after this close
  foreach (engine_windows[s][w])
  if (engine_windows[s][w].close < close - 1 && engine_windows[s][w].finish >= close &&
      (ahead < 0 || engine_windows[s][w].start > engine_windows[s][ahead].start))
    ahead = w;
  if (ahead < 0) begin
    error($sformatf("%s: no engine window ahead of the window closed at %0d", name, close));
    return;
  end
  for (longint t = close + 5; t <= engine_windows[s][ahead].finish; t++) begin
    longint formula = port_formula(s, engine_windows[s][ahead], t);
    if (formula < least) least = formula;
  end

  latency = frame_check.latency_log[p][s][update];
  own_count = (own >= 0) ? engine_windows[s][own].count : 0;
  left = frame_check.deadline - latency + own_count;
  $display(
      "FIGURE %s: window ahead closed %0d started %0d counted %0d, least formula %0d, status %0d",
      name, engine_windows[s][ahead].close, engine_windows[s][ahead].start,
      engine_windows[s][ahead].count, least, first_status_closed(s, engine_windows[s][ahead].close));
  $display("FIGURE %s: header %h latency %0d own count %0d, left %0d of budget %0d, deadline %0d",
           name, frame_check.header_log[p][s][update], latency, own_count, left, budget,
           frame_check.deadline);
  if (least < budget) begin
    error($sformatf("%s: case not built, the formula ahead fell to %0d under the budget %0d", name,
                    least, budget));
    return;
  end
  if (frame_check.status_log[p][s][update] != STATUS_OK)
    error($sformatf("%s: header %h has status %0d", name, frame_check.header_log[p][s][update],
                    frame_check.status_log[p][s][update]));
  if (left < budget)
    error($sformatf(
          "%s: header %h closed at %0d committed at %0d, left %0d cycles for its budget of %0d",
          name,
          frame_check.header_log[p][s][update],
          close,
          frame_check.cycle_log[p][s][update],
          left,
          budget
          ));
endtask

// Status of the update packet of the lane's window that closed at the given cycle
function automatic int first_status_closed(int s, longint close);
  for (int p = 0; p < NUM_PATCHES; p++) begin
    int k = update_closed_at(p, s, close);
    if (k >= 0) return frame_check.status_log[p][s][k];
  end
  return -1;
endfunction

// CALIBRATION

// The charged count of the heavy window is taken from a first pass of the same stimulus at the
// reset deadline, and the deadline of the second pass is placed from it. Returns the charged count
// and the age.
task automatic heavy_figures(string name, longint close, output int count, output int age);
  int w = engine_window_closed_at(0, close);
  count = 0;
  age   = 0;
  if (w < 0) begin
    error($sformatf("%s: the heavy window closed at %0d never reached the engine", name, close));
    return;
  end
  count = charged_count(engine_windows[0][w]);
  age   = int'(engine_windows[0][w].start - engine_windows[0][w].close);
  $display("FIGURE %s: heavy window count %0d, touched %0d, charged count %0d, age %0d, status %0d",
           name, engine_windows[0][w].count, engine_windows[0][w].touched, count, age,
           first_status_closed(0, close));
  if (first_status_closed(0, close) != STATUS_OK)
    error($sformatf("%s: the heavy window failed in the calibration pass", name));
endtask

task automatic set_deadline(string name, int deadline);
  if (deadline < 1 || deadline > 65535) begin
    error($sformatf("%s: no deadline fits, %0d", name, deadline));
    deadline = 1440;
  end
  $display("FIGURE %s: deadline written as %0d", name, deadline);
  write_reg(REG_DEADLINE, deadline);
endtask

task automatic budget_setup();
  wait_ready();
  model.failures_allowed[0] = 1;
  fork
    watch_engine_windows();
  join_none
endtask

// FLUSH WINDOW BEHIND A HEAVY WINDOW

// Patch 0 (d = 15, no predecoder) has a heavy window 0 whose final round follows its closing round
// at once, so its flush window waits behind it in the X lane. Patch 1 (d = 3, predecoder, quiet)
// closes a window B + 10 cycles after the heavy close, which commits without the engine while the
// flush window still waits. The second pass places the deadline so that the heavy window, with the
// flush window counted, must stop half a budget before it ends.
task automatic flush_behind_heavy_pass(int plaquettes, output longint heavy_close,
                                       output longint flush_close);
  rk_syn_packet closing;
  rk_syn_packet final_packet;
  rk_syn_packet patch1_close;
  bit [31:0] budget;
  read_reg(REG_BUDGET_X, budget);
  plants[1].set_distance(3);
  fork
    heavy_stream_start(plaquettes, closing);
    quiet_stream_start();
  join
  offer(closing);
  final_packet = plant_round(0, 1);
  offer(final_packet);
  wait_accepted_packet(closing);
  wait_accepted_packet(final_packet);
  heavy_close = closing.accept_cycle;
  flush_close = final_packet.accept_cycle;

  while (cycle < heavy_close + budget + 10 - 8) @(negedge clk);
  patch1_close = plant_round(1);
  offer(patch1_close);
  wait_accepted_packet(patch1_close);
  $display("FIGURE flush_behind_heavy: heavy close %0d, flush close %0d, patch 1 close %0d",
           heavy_close, flush_close, patch1_close.accept_cycle);
  wait_cycles(4 * ROUND_CYCLES);
  run_patch(1, 3, 1, 0, 0);
  drain();
endtask

task automatic test_flush_behind_heavy();
  int plaquettes = 40;
  int count;
  int age;
  longint heavy_close;
  longint flush_close;
  bit [31:0] budget;
  void'($value$plusargs("HEAVY=%d", plaquettes));
  configure(0, 1, 0, HEAVY_DISTANCE, 0);
  configure(1, 1, 0, 3, 1);
  budget_setup();
  read_reg(REG_BUDGET_X, budget);

  flush_behind_heavy_pass(plaquettes, heavy_close, flush_close);
  heavy_figures("flush_behind_heavy", heavy_close, count, age);
  set_deadline("flush_behind_heavy", count - budget / 2 + age + 80 - int'(flush_close - heavy_close)
               + budget);

  flush_behind_heavy_pass(plaquettes, heavy_close, flush_close);
  check_time_left("flush_behind_heavy", 0, 0, flush_close);
  check_failures_against_limit();
endtask

// WINDOW CLOSED BEHIND A FULL ROUND BUFFER

// Patches 2 and 3 (d = 15, predecoder, quiet) take 15 packets with erasure flags right behind the
// closing round of the heavy window of patch 0, and the closing round of a window of patch 1 (d = 3,
// no predecoder) follows them. The erasures slow the compressor, so that round reaches the window
// manager long after its TLAST. No window of patches 2 and 3 closes in the burst.
localparam int BUFFER_PACKETS = 15;

function automatic rk_syn_packet erased_round(int p, int erasures);
  rk_syn_packet pkt = plant_round(p);
  qubit_bits_t exists = qubit_mask(HEAVY_DISTANCE);
  int marked = 0;
  for (int q = 0; q < 256 && marked < erasures; q++)
  if (exists[q]) begin
    pkt.erasures[q] = 1;
    marked++;
  end
  return pkt;
endfunction

task automatic close_behind_buffer_pass(int plaquettes, int erasures, output longint heavy_close,
                                        output longint late_close);
  rk_syn_packet closing;
  rk_syn_packet burst[$];
  rk_syn_packet late;
  plants[1].set_distance(3);
  for (int p = 2; p < 4; p++) plants[p].set_distance(HEAVY_DISTANCE);
  fork
    heavy_stream_start(plaquettes, closing);
    quiet_stream_start();
    begin
      wait_cycles(ROUND_CYCLES / 2);
      for (int t = -1; t < 2; t++) begin
        offer(plant_round(2));
        offer(plant_round(3));
        wait_cycles(ROUND_CYCLES);
      end
    end
  join

  for (int k = 0; k < BUFFER_PACKETS; k++) burst.push_back(erased_round(2 + k % 2, erasures));
  late = plant_round(1);
  back_to_back = 1;
  offer(closing);
  foreach (burst[k]) offer(burst[k]);
  offer(late);
  back_to_back = 0;
  wait_accepted_packet(closing);
  wait_accepted_packet(late);
  heavy_close = closing.accept_cycle;
  late_close  = late.accept_cycle;
  $display("FIGURE close_behind_buffer: heavy close %0d, late close %0d, %0d stall cycles so far",
           heavy_close, late_close, ingress_stall_cycles);

  fork
    run_patch(0, 2, 1, ROUND_CYCLES, 0);
    run_patch(1, 3, 1, ROUND_CYCLES, 0);
    run_patch(2, 2, 1, ROUND_CYCLES, 0);
    run_patch(3, 2, 1, ROUND_CYCLES, 0);
  join
  drain();
endtask

task automatic test_close_behind_buffer();
  int plaquettes = 40;
  int erasures = 24;
  int count;
  int age;
  int gap;
  longint heavy_close;
  longint late_close;
  bit [31:0] budget;
  void'($value$plusargs("HEAVY=%d", plaquettes));
  void'($value$plusargs("ERASURES=%d", erasures));
  configure(0, 1, 0, HEAVY_DISTANCE, 0);
  configure(1, 1, 0, 3, 0);
  configure(2, 1, 0, HEAVY_DISTANCE, 1);
  configure(3, 1, 0, HEAVY_DISTANCE, 1);
  budget_setup();
  read_reg(REG_BUDGET_X, budget);

  close_behind_buffer_pass(plaquettes, erasures, heavy_close, late_close);
  heavy_figures("close_behind_buffer", heavy_close, count, age);

  // The heavy window must stop before its count, halfway between the budget and the close of the
  // late window.
  gap = (budget - int'(late_close - heavy_close)) / 2;
  set_deadline("close_behind_buffer", count - gap + age + 80 - int'(late_close - heavy_close) +
               budget);

  close_behind_buffer_pass(plaquettes, erasures, heavy_close, late_close);
  check_time_left("close_behind_buffer", 1, 0, late_close);
  check_failures_against_limit();
endtask

// QUIET WINDOW BEHIND A HEAVY WINDOW

// The quiet window of patch 1 (d = 3, no predecoder) closes right behind the heavy window of patch 0.
// The second pass places the deadline 20 cycles above the heavy window's charged count, so the heavy
// window commits and the peel and clear of its touched list decide whether the quiet window keeps
// its budget.
task automatic quiet_after_heavy_pass(int plaquettes, output longint heavy_close,
                                      output longint quiet_close);
  rk_syn_packet closing;
  rk_syn_packet quiet;
  plants[1].set_distance(3);
  fork
    heavy_stream_start(plaquettes, closing);
    quiet_stream_start();
  join
  quiet = plant_round(1);
  offer(closing);
  offer(quiet);
  wait_accepted_packet(closing);
  wait_accepted_packet(quiet);
  heavy_close = closing.accept_cycle;
  quiet_close = quiet.accept_cycle;
  fork
    run_patch(0, 2, 1, ROUND_CYCLES, 0);
    run_patch(1, 3, 1, ROUND_CYCLES, 0);
  join
  drain();
endtask

localparam int CALIBRATION_DEADLINE = 65535;

task automatic test_quiet_after_touched();
  int plaquettes = 40;
  int count;
  int age;
  longint heavy_close;
  longint quiet_close;
  bit [31:0] budget;
  void'($value$plusargs("HEAVY=%d", plaquettes));
  configure(0, 1, 0, HEAVY_DISTANCE, 0);
  configure(1, 1, 0, 3, 0);
  budget_setup();
  read_reg(REG_BUDGET_X, budget);

  // A heavy window with a long touched list runs past its limit at the reset deadline, so the
  // calibration pass runs at the largest deadline.
  set_deadline("quiet_after_touched", CALIBRATION_DEADLINE);
  quiet_after_heavy_pass(plaquettes, heavy_close, quiet_close);
  heavy_figures("quiet_after_touched", heavy_close, count, age);
  set_deadline("quiet_after_touched", count + 20 + age + 80 - int'(quiet_close - heavy_close) +
               budget);

  quiet_after_heavy_pass(plaquettes, heavy_close, quiet_close);
  check_time_left("quiet_after_touched", 1, 0, quiet_close);
  check_failures_against_limit();
endtask

// LONG WAIT WITH A FAR WINDOW BEHIND

// The deadline register is 65,535 and egress is held from the start. Four windows of patch 1 (d = 3,
// no predecoder) close ahead of the heavy window of patch 0. Three of them fill the X lane's commit
// path and the held egress stops the peel of the fourth, so the heavy window waits for the engine.
// The next patch 1 window closes 35,000 cycles after the heavy one, and egress is let go 40,000
// cycles after it. Every failed window must have run past a limit that the ports allow. The test
// fails as not built when the heavy window did not start at least 40,000 cycles after its close
// with the patch 1 window waiting, more than 32,767 cycles behind it, or when it committed with a
// charged count that the budget register alone would have allowed.
localparam int FAR_BEHIND = 35000;
localparam int LONG_WAIT = 40000;

task automatic test_long_wait_far_behind();
  int plaquettes = 40;
  int blockers = 4;
  int w;
  int far;
  int lead;
  rk_syn_packet closing;
  rk_syn_packet far_packet;
  longint heavy_close;
  longint far_close;
  bit [31:0] budget;
  void'($value$plusargs("HEAVY=%d", plaquettes));
  void'($value$plusargs("BLOCKERS=%d", blockers));
  configure(0, 1, 0, HEAVY_DISTANCE, 0);
  configure(1, 1, 0, 3, 0);
  budget_setup();
  read_reg(REG_BUDGET_X, budget);
  write_reg(REG_DEADLINE, 65535);
  plants[1].set_distance(3);

  // Patch 1 closes its blocking windows in the rounds before the heavy close
  lead = 2 * HEAVY_DISTANCE - 3 * blockers - 4;
  if (lead < 0) error($sformatf("no room for %0d windows of patch 1", blockers));
  egress_hold = 1;
  fork
    heavy_stream_start(plaquettes, closing);
    begin
      wait_cycles(lead * ROUND_CYCLES + ROUND_CYCLES / 2);
      for (int t = 0; t < 3 * blockers + 4; t++) begin
        offer(plant_round(1));
        wait_cycles(ROUND_CYCLES);
      end
    end
  join
  offer(closing);
  wait_accepted_packet(closing);
  heavy_close = closing.accept_cycle;

  // Far window behind, then egress let go
  for (int t = 0; t < 2; t++) offer(plant_round(1));
  far_packet = plant_round(1);
  while (cycle < heavy_close + FAR_BEHIND) @(negedge clk);
  offer(far_packet);
  wait_accepted_packet(far_packet);
  far_close = far_packet.accept_cycle;
  while (cycle < heavy_close + LONG_WAIT) @(negedge clk);
  egress_hold = 0;
  $display("FIGURE long_wait_far_behind: heavy close %0d, far close %0d, egress let go at %0d",
           heavy_close, far_close, cycle);

  fork
    run_patch(0, 2, 1, ROUND_CYCLES, 0);
    run_patch(1, 3, 1, ROUND_CYCLES, 0);
  join
  drain();

  // Case built
  w = engine_window_closed_at(0, heavy_close);
  if (w < 0) begin
    error("long_wait_far_behind: the heavy window never reached the engine");
  end else begin
    longint age = engine_windows[0][w].start - engine_windows[0][w].close;
    far = update_closed_at(1, 0, far_close);
    $display("FIGURE long_wait_far_behind: heavy age %0d, count %0d, charged %0d, status %0d",
             age, engine_windows[0][w].count, charged_count(engine_windows[0][w]),
             first_status_closed(0, heavy_close));
    $display("FIGURE long_wait_far_behind: own limit %0d, formula at the start %0d",
             own_port_limit(engine_windows[0][w]),
             port_formula(0, engine_windows[0][w], engine_windows[0][w].start));
    if (age < LONG_WAIT)
      error($sformatf("long_wait_far_behind: case not built, heavy window age %0d", age));
    if (far_close - heavy_close <= 32767 || far_close >= engine_windows[0][w].start ||
        far < 0 || frame_check.cycle_log[1][0][far] <= engine_windows[0][w].finish)
      error($sformatf(
            "long_wait_far_behind: case not built, the window closed at %0d did not wait behind",
            far_close));
    if (first_status_closed(0, heavy_close) == STATUS_OK &&
        charged_count(engine_windows[0][w]) <= budget)
      error($sformatf("long_wait_far_behind: case not built, heavy window charged %0d within %0d",
                      charged_count(engine_windows[0][w]), budget));
  end
  check_failures_against_limit();
endtask

// HELD ROUND PASSED BY ANOTHER PATCH

// Patch 1 (d = 3, no predecoder) has a change to single-round mode pending, so the closing round
// of its window 0 leaves the round buffer only after the window manager has taken the round before
// it. BURST_PACKETS packets of patch 3 (d = 15, predecoder on, no defects) with +ERASURES erasure
// flags each keep the compressor busy ahead of both rounds. The closing round of a patch 2 window
// (d = 3, no predecoder) comes +SPACING cycles after the held round and passes it, so the patch 2
// window is listed first although it closed later. Both wait in the X lane behind the heavy window
// of patch 0. No other window closes until that window has committed.
localparam int BURST_PACKETS = 2;
localparam int HELD_BUDGET = 100;

task automatic held_round_pass(int plaquettes, int erasures, int spacing, output longint heavy_close,
                               output longint held_close, output longint passing_close);
  rk_syn_packet closing;
  rk_syn_packet burst[$];
  rk_syn_packet previous;
  rk_syn_packet held;
  rk_syn_packet passing;
  plants[1].set_distance(3);
  plants[2].set_distance(3);
  plants[3].set_distance(HEAVY_DISTANCE);
  fork
    heavy_stream_start(plaquettes, closing);
    begin
      for (int t = -1; t < 4; t++) begin
        offer(plant_round(1));
        offer(plant_round(2));
        wait_cycles(ROUND_CYCLES);
      end
      offer(plant_round(2));
      wait_cycles(ROUND_CYCLES / 2);
      for (int t = -1; t < 2; t++) begin
        offer(plant_round(3));
        wait_cycles(ROUND_CYCLES);
      end
    end
  join

  // Change pending before the burst, so it holds the closing round of patch 1
  configure(1, 1, 1, 3, 0);
  for (int k = 0; k < BURST_PACKETS; k++) burst.push_back(erased_round(3, erasures));
  previous = plant_round(1);
  held = plant_round(1);
  back_to_back = 1;
  offer(closing);
  foreach (burst[k]) offer(burst[k]);
  offer(previous);
  offer(held);
  back_to_back = 0;
  wait_accepted_packet(held);
  passing = plant_round(2);
  while (cycle < held.accept_cycle + spacing - 9) @(negedge clk);
  offer(passing);
  wait_accepted_packet(closing);
  wait_accepted_packet(passing);
  heavy_close   = closing.accept_cycle;
  held_close    = held.accept_cycle;
  passing_close = passing.accept_cycle;
  $display("FIGURE held_round_listed_first: heavy close %0d, held close C + %0d, passing close C + %0d",
           heavy_close, held_close - heavy_close, passing_close - heavy_close);

  // Rest of the streams once the heavy window has committed
  wait_cycles(8 * ROUND_CYCLES);
  fork
    run_patch(0, 2, 1, 0, 0);
    run_patch(1, 2, 1, 0, 0);
    run_patch(2, 4, 1, 0, 0);
    run_patch(3, 2, 1, 0, 0);
  join
  drain();
  configure(1, 1, 0, 3, 0);
endtask

// Least term of the formula with the stamps of the windows behind taken in the order given
function automatic longint least_term(longint close, int budget, longint stamps[$]);
  longint least = longint'(1) << 40;
  foreach (stamps[k])
  if (stamps[k] - close - (k + 1) * budget < least) least = stamps[k] - close - (k + 1) * budget;
  return least;
endfunction

// The passing window must reach the engine first, which shows that it was listed first
function automatic bit passed_first(longint held_close, longint passing_close);
  int held = engine_window_closed_at(0, held_close);
  int passing = engine_window_closed_at(0, passing_close);
  if (held < 0 || passing < 0) return 0;
  return engine_windows[0][passing].start < engine_windows[0][held].start;
endfunction

// The charged count of the calibration pass must lie above the limit with the terms in listing
// order and at or below the limit in close order, and the count within the own limit.
task automatic check_held_round(longint heavy_close, longint held_close, longint passing_close,
                                int charged, int count);
  int w = engine_window_closed_at(0, heavy_close);
  engine_window_t heavy;
  longint stamps[$];
  longint base;
  longint listed;
  longint closed;
  if (w < 0) begin
    error("held_round_listed_first: the heavy window never reached the engine");
    return;
  end
  heavy = engine_windows[0][w];
  base = heavy.deadline - (heavy.start - heavy.close) - 80;
  stamps = '{passing_close, held_close};
  listed = base + least_term(heavy_close, heavy.budget, stamps);
  stamps = '{held_close, passing_close};
  closed = base + least_term(heavy_close, heavy.budget, stamps);
  if (listed < heavy.budget) listed = heavy.budget;
  if (closed < heavy.budget) closed = heavy.budget;
  $display(
      "FIGURE held_round_listed_first: age %0d, calibrated count %0d charged %0d, limit in listing order %0d, in close order %0d, own limit %0d, status %0d",
      heavy.start - heavy.close, count, charged, listed, closed, own_port_limit(heavy),
      first_status_closed(0, heavy_close));
  if (!passed_first(held_close, passing_close))
    error("held_round_listed_first: case not built, the held window reached the engine first");
  if (passing_close >= heavy.finish)
    error($sformatf(
          "held_round_listed_first: case not built, the passing window closed at %0d after the heavy count stopped at %0d",
          passing_close, heavy.finish));
  if (charged <= listed || charged > closed || count > own_port_limit(heavy))
    error($sformatf(
          "held_round_listed_first: case not built, charged count %0d outside %0d to %0d or count %0d over %0d",
          charged, listed + 1, closed, count, own_port_limit(heavy)));
endtask

// The first pass runs at the largest deadline and places the deadline of the second, so that the
// heavy window's charged count lies halfway between the two limits.
task automatic test_held_round_listed_first();
  int plaquettes = 40;
  int erasures = 90;
  int spacing = 120;
  int charged;
  int count;
  int age;
  int w;
  longint heavy_close;
  longint held_close;
  longint passing_close;
  longint stamps[$];
  longint listed;
  longint closed;
  void'($value$plusargs("HEAVY=%d", plaquettes));
  void'($value$plusargs("ERASURES=%d", erasures));
  void'($value$plusargs("SPACING=%d", spacing));
  configure(0, 1, 0, HEAVY_DISTANCE, 0);
  configure(1, 1, 0, 3, 0);
  configure(2, 1, 0, 3, 0);
  configure(3, 1, 0, HEAVY_DISTANCE, 1);
  budget_setup();
  write_reg(REG_BUDGET_X, HELD_BUDGET);
  write_reg(REG_BUDGET_Z, HELD_BUDGET);

  set_deadline("held_round_listed_first", CALIBRATION_DEADLINE);
  held_round_pass(plaquettes, erasures, spacing, heavy_close, held_close, passing_close);
  heavy_figures("held_round_listed_first", heavy_close, charged, age);
  w = engine_window_closed_at(0, heavy_close);
  count = (w >= 0) ? engine_windows[0][w].count : 0;
  $display("FIGURE held_round_listed_first: passing window first in the engine %0d",
           passed_first(held_close, passing_close));
  stamps = '{passing_close, held_close};
  listed = least_term(heavy_close, HELD_BUDGET, stamps);
  stamps = '{held_close, passing_close};
  closed = least_term(heavy_close, HELD_BUDGET, stamps);
  set_deadline("held_round_listed_first", charged + age + 80 - int'((listed + closed) / 2));

  held_round_pass(plaquettes, erasures, spacing, heavy_close, held_close, passing_close);
  check_held_round(heavy_close, held_close, passing_close, charged, count);
  check_failures_against_limit();
endtask

// BUDGET TRACE

// Closed windows of a lane whose update packet has not finished, as patch:seq@close
function automatic string waiting_closes(int s);
  string text = "";
  for (int p = 0; p < NUM_PATCHES; p++)
  foreach (model.jobs[p][s][k])
  if (!model.jobs[p][s][k].discard)
    text = {text, $sformatf(" %0d:%0d@%0d", p, model.jobs[p][s][k].seq & 255,
                            model.jobs[p][s][k].close_cycle)};
  return text;
endfunction

// With +BUDGET_TRACE every engine start, change of the waiting windows, overrun and peel of a lane
// is printed with the design's count, charge and limit and the windows that the ports show waiting.
`ifndef RK_GATE_LEVEL
function automatic int listed_behind(int s);
  return int'(dut.u_power.used_r[s]) - int'(|dut.u_power.engine_r[s]);
endfunction

function automatic bit peel_active(int s);
  return (s == 0) ? dut.g_lane[0].u_lane.u_backend.peel_active :
      dut.g_lane[1].u_lane.u_backend.peel_active;
endfunction
`endif

task automatic trace_budget();
  int behind[NUM_TYPES] = '{0, 0};
  bit overrun[NUM_TYPES] = '{0, 0};
  bit peeling[NUM_TYPES] = '{0, 0};
  longint peel_from[NUM_TYPES];
`ifdef RK_GATE_LEVEL
  error("the budget trace reads inside the design, which the netlist does not keep");
`else
  forever begin
    @(posedge clk);
    sample_point();
    for (int s = 0; s < NUM_TYPES; s++) begin
      if (!rst_n) continue;
      if (dut.u_power.i_job_start[s])
        $display("[%0d] BUDGET lane %0d start, age %0d, behind %0d, waiting%s", cycle, s,
                 stamp_t'(dut.u_power.o_now - dut.u_power.i_job_close_time[s]), listed_behind(s),
                 waiting_closes(s));
      if (listed_behind(s) != behind[s]) begin
        behind[s] = listed_behind(s);
        $display("[%0d] BUDGET lane %0d behind %0d, count %0d charge %0d own %0d limit %0d, waiting%s",
                 cycle, s, behind[s], dut.u_power.count_r[s], dut.u_power.charge_r[s],
                 dut.u_power.own_limit_r[s], dut.u_power.limit_r[s], waiting_closes(s));
      end
      if (dut.u_power.o_overrun[s] && !overrun[s])
        $display("[%0d] BUDGET lane %0d overrun, count %0d charge %0d own %0d limit %0d, waiting%s",
                 cycle, s, dut.u_power.count_r[s], dut.u_power.charge_r[s],
                 dut.u_power.own_limit_r[s], dut.u_power.limit_r[s], waiting_closes(s));
      overrun[s] = dut.u_power.o_overrun[s];
      if (peel_active(s) && !peeling[s]) peel_from[s] = cycle;
      if (!peel_active(s) && peeling[s])
        $display("[%0d] BUDGET lane %0d peel and clear %0d cycles, %0d touched, charge %0d", cycle,
                 s, cycle - peel_from[s], dut.u_power.i_touched[s], dut.u_power.charge_r[s]);
      peeling[s] = peel_active(s);
    end
  end
`endif
endtask

initial begin : budget_trace
  wait (test_go);
  if ($test$plusargs("BUDGET_TRACE")) trace_budget();
end

// DISPATCH

`RK_TEST("flush_behind_heavy_d15", test_flush_behind_heavy())
`RK_TEST("close_behind_buffer_d15", test_close_behind_buffer())
`RK_TEST("quiet_after_touched_d15", test_quiet_after_touched())
`RK_TEST("long_wait_far_behind_d15", test_long_wait_far_behind())
`RK_TEST("held_round_listed_first_d15", test_held_round_listed_first())
