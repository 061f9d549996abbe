// SWEEPS

// Outcomes of one request placed at a range of offsets from the port event that leads to the
// meeting. Outcome 1 means the request was taken before the event, 0 after it or in the same cycle,
// and -1 that the two outcomes could not be told apart.
class rk_sweep;
  string name;
  int offsets[$];
  int outcomes[$];
  bit loaded[$];  // a counter held a nonzero value before the probe

  function new(string sweep_name);
    name = sweep_name;
  endfunction

  function void add(int offset, int outcome, bit was_loaded = 1);
    offsets.push_back(offset);
    outcomes.push_back(outcome);
    loaded.push_back(was_loaded);
  endfunction

  function int outcome_at(int offset);
    foreach (offsets[k]) if (offsets[k] == offset) return outcomes[k];
    return -2;
  endfunction
endclass

// The outcome may change once, from 1 to 0, and that change must be seen between two consecutive
// offsets. For a counter both probes must start from a nonzero count, so that an event that beat
// the clear would have left a value the specification does not allow.
function automatic void judge_sweep(rk_sweep sweep);
  int order[$];
  bit changed = 0;
  int change;
  int last_one = -1_000_000;
  int first_zero = 1_000_000;
  string text = "";

  // Offsets in ascending order
  foreach (sweep.offsets[k]) begin
    int at = order.size();
    for (int n = 0; n < order.size(); n++)
    if (sweep.offsets[order[n]] > sweep.offsets[k]) begin
      at = n;
      break;
    end
    order.insert(at, k);
  end

  foreach (order[n]) begin
    int k = order[n];
    text = {text, $sformatf(" %0d:%0d", sweep.offsets[k], sweep.outcomes[k])};
    if (sweep.outcomes[k] == 1 && sweep.offsets[k] > last_one) last_one = sweep.offsets[k];
    if (sweep.outcomes[k] == 0 && sweep.offsets[k] < first_zero) first_zero = sweep.offsets[k];
  end
  $display("FIGURE sweep %s (offset:outcome)%s", sweep.name, text);
  if (last_one > first_zero) begin
    error($sformatf(
          "%s: taken after the event at offset %0d but before it at offset %0d",
          sweep.name,
          first_zero,
          last_one
          ));
    return;
  end

  // Change seen between two consecutive offsets
  for (int n = 0; n + 1 < order.size(); n++) begin
    int a = order[n];
    int b = order[n+1];
    if (sweep.offsets[b] != sweep.offsets[a] + 1) continue;
    if (sweep.outcomes[a] != 1 || sweep.outcomes[b] != 0) continue;
    if (!sweep.loaded[a] || !sweep.loaded[b]) continue;
    changed = 1;
    change  = sweep.offsets[a];
  end
  if (!changed) error($sformatf("%s: no two consecutive offsets show both outcomes", sweep.name));
  else
    $display("FIGURE sweep %s changes between offsets %0d and %0d", sweep.name, change, change + 1);
endfunction

// EGRESS CONTROL

bit [31:0] egress_header;

// Grants egress words one at a time until the TLAST word of an update packet of the patch waits at
// the port with TREADY low. A lane of -1 takes either lane. Decisions are made only in cycles
// without a transfer, once the frame consumer has taken the previous word.
task automatic hold_tlast_of(int p, int s, output bit found);
  int waited = 0;
  found = 0;
  while (
  waited++
  < 20_000) begin
    @(negedge clk);
    sample_point();
    if (!frm_tvalid || frm_tready) continue;
    egress_header = (egress_words.size() != 0) ? egress_words[0] : frm_tdata;
    if (frm_tlast && egress_header[25:24] == p && (s < 0 || egress_header[26] == s)) begin
      found = 1;
      return;
    end
    egress_grant_cycle = cycle + 1;
  end
  error($sformatf("no update packet of patch %0d lane %0d reached egress", p, s));
endtask

task automatic release_egress();
  int waited = 0;
  egress_hold = 0;
  while (model.total_pending_jobs() != 0 && waited++ < 40_000) @(negedge clk);
  wait_cycles(20);
  egress_hold = 1;
endtask

// Window latency at the grant, placed well inside bin 3 so that the packet released after the
// probe lands in the same bin.
localparam int GRANT_LATENCY = 400;

function automatic int latency_bin(longint latency);
  return (latency >> HIST_BIN_SHIFT) >= HIST_BINS ? HIST_BINS - 1 : int'(latency >> HIST_BIN_SHIFT);
endfunction

// A counter after a clear that met one event may read 0 (clear first or same cycle) or the
// event's own count (clear first). Returns the outcome, -1 for a value outside both.
function automatic int counter_outcome(string name, int offset, bit [31:0] count_after, int events);
  if (count_after == 0) return 0;
  if (count_after == events) return 1;
  error($sformatf(
        "%s: STATS_CLEAR at offset %0d leaves %0d, expected 0 or %0d",
        name,
        offset,
        count_after,
        events
        ));
  return -1;
endfunction

// STATS_CLEAR AGAINST EGRESS EVENTS

// An update packet waits at egress with its TLAST, and the clear's AW and W handshake is placed at
// an offset from the one cycle in which that word is granted.
task automatic stats_probe_commit(rk_sweep committed, rk_sweep late, rk_sweep binned, int offset);
  bit found;
  longint grant;
  longint taken;
  bit [31:0] count_before[3];
  bit [31:0] count_after[3];
  bit [11:0] bin_addr;
  int s;
  send_and_wait(plant_round(0));
  hold_tlast_of(0, -1, found);
  if (!found) return;
  s = egress_header[26];
  if (egress_header[28:27] != STATUS_OK) error($sformatf("header %h is not ok", egress_header));

  grant = model.peek_job(0, s).close_cycle + GRANT_LATENCY;
  bin_addr = REG_HIST_BASE + 12'(4 * latency_bin(GRANT_LATENCY));
  read_reg(REG_CNT_COMMITTED_WINDOWS, count_before[0]);
  read_reg(REG_CNT_LATE_WINDOWS, count_before[1]);
  read_reg(bin_addr, count_before[2]);
  @(negedge clk);
  if (cycle + 2 > grant + offset) begin
    error($sformatf("no time left to place the clear at offset %0d", offset));
    release_egress();
    return;
  end
  egress_grant_cycle = grant;
  axil_write_at(REG_STATS_CLEAR, 1, grant + offset, taken);
  while (cycle < grant + 30) @(negedge clk);
  if (model.has_job(0, s) && model.peek_job(0, s).close_cycle < grant - 64)
    error("the granted packet did not leave");

  read_reg(REG_CNT_COMMITTED_WINDOWS, count_after[0]);
  read_reg(REG_CNT_LATE_WINDOWS, count_after[1]);
  read_reg(bin_addr, count_after[2]);
  committed.add(offset, counter_outcome("committed windows", offset, count_after[0], 1),
                count_before[0] != 0);
  late.add(offset, counter_outcome("late windows", offset, count_after[1], 1),
           count_before[1] != 0);
  binned.add(offset, counter_outcome("histogram bin", offset, count_after[2], 1),
             count_before[2] != 0);
  release_egress();
endtask

// A gap discards the rest of the stream, and one of the two discard packets is granted.
task automatic stats_probe_discard(rk_sweep failed, int offset);
  bit found;
  longint grant;
  longint taken;
  bit [31:0] count_before;
  bit [31:0] count_after;
  void'(plants[0].next_round());
  send_and_wait(plant_round(0));
  hold_tlast_of(0, -1, found);
  if (!found) return;
  if (egress_header[28:27] != STATUS_DISCARDED)
    error($sformatf("header %h is not a discard", egress_header));
  read_reg(REG_CNT_FAILED_WINDOWS, count_before);
  grant = cycle + 8;
  egress_grant_cycle = grant;
  axil_write_at(REG_STATS_CLEAR, 1, grant + offset, taken);
  while (cycle < grant + 30) @(negedge clk);
  read_reg(REG_CNT_FAILED_WINDOWS, count_after);
  failed.add(offset, counter_outcome("failed windows", offset, count_after, 1), count_before != 0);
  release_egress();

  // The packet that showed the gap was the reference, so one more round opens a window
  send_and_wait(plant_round(0));
  wait_cycles(200);
  release_egress();
endtask

task automatic test_stats_clear_egress();
  rk_sweep committed = new("committed windows");
  rk_sweep late = new("late windows");
  rk_sweep binned = new("histogram bin");
  rk_sweep failed = new("failed windows");
  configure(0, 1, 1, 3);
  wait_ready();
  write_reg(REG_DEADLINE, 20);
  run_patch(0, 3, 0);
  drain();
  egress_hold = 1;

  // One event of each kind before the sweeps, so the first probes start loaded
  send_and_wait(plant_round(0));
  wait_cycles(200);
  release_egress();
  for (int offset = -6; offset <= 6; offset++) stats_probe_commit(committed, late, binned, offset);
  void'(plants[0].next_round());
  send_and_wait(plant_round(0));
  wait_cycles(200);
  release_egress();
  send_and_wait(plant_round(0));
  wait_cycles(200);
  release_egress();
  for (int offset = -6; offset <= 6; offset++) stats_probe_discard(failed, offset);
  egress_hold = 0;

  judge_sweep(committed);
  judge_sweep(late);
  judge_sweep(binned);
  judge_sweep(failed);

  // The model's counters are resynchronised by a clear that meets nothing
  write_reg(REG_DEADLINE, 1440);
  wait_cycles(100);
  write_reg(REG_STATS_CLEAR, 1);
  run_patch(0, 4, 1, 0, 0);
  drain();
endtask

// STATS_CLEAR AGAINST LANE EVENTS

// An X and a Z error on data (0, 0) give exactly one event of each type, and every event of a
// single-round window without the predecoder escalates.
function automatic rk_syn_packet corner_round(int p);
  plants[p].inject_x[plants[p].round] = 256'(1) << qubit(0, 0);
  plants[p].inject_z[plants[p].round] = 256'(1) << qubit(0, 0);
  return plant_round(p);
endfunction

localparam bit [11:0] LANE_COUNTERS[4] = '{
    REG_CNT_DEFECTS_X,
    REG_CNT_DEFECTS_Z,
    REG_CNT_ESCALATIONS_X,
    REG_CNT_ESCALATIONS_Z
};

task automatic stats_probe_defects(rk_sweep sweeps[4], int offset);
  rk_syn_packet pkt;
  longint taken;
  bit [31:0] count_before[4];
  bit [31:0] count_after[4];
  string names[4] = '{"defects X", "defects Z", "escalations X", "escalations Z"};
  send_and_wait(corner_round(0));
  wait_cycles(150);
  foreach (LANE_COUNTERS[k]) read_reg(LANE_COUNTERS[k], count_before[k]);

  pkt = corner_round(0);
  send_and_wait(pkt);
  axil_write_at(REG_STATS_CLEAR, 1, pkt.accept_cycle + offset, taken);
  wait_cycles(150);
  foreach (LANE_COUNTERS[k]) begin
    read_reg(LANE_COUNTERS[k], count_after[k]);
    sweeps[k].add(offset, counter_outcome(names[k], offset, count_after[k], 1),
                  count_before[k] != 0);
  end
endtask

// A round that sets every X plaquette of a d = 15 patch runs out of a 300-cycle budget. The same
// errors in the next round cancel it, so the folded cut leaves that window empty.
task automatic overrun_pair(int p, output rk_syn_packet heavy);
  qubit_bits_t pattern = every_x_plaquette_d15();
  plants[p].inject_z[plants[p].round] = pattern;
  plants[p].inject_z[plants[p].round+1] = pattern;
  heavy = plant_round(p);
  send_and_wait(heavy);
endtask

task automatic finish_overrun_pair(int p);
  int waited = 0;
  send_and_wait(plant_round(p));
  while (model.total_pending_jobs() != 0 && waited++ < 20_000) @(negedge clk);
  wait_cycles(40);
endtask

task automatic stats_probe_overrun(rk_sweep overruns, int offset);
  rk_syn_packet heavy;
  longint taken;
  bit [31:0] count_before;
  bit [31:0] count_after;
  overrun_pair(1, heavy);
  wait_cycles(ROUND_CYCLES);
  finish_overrun_pair(1);
  read_reg(REG_CNT_OVERRUNS, count_before);

  overrun_pair(1, heavy);
  axil_write_at(REG_STATS_CLEAR, 1, heavy.accept_cycle + offset, taken);
  while (cycle < heavy.accept_cycle + ROUND_CYCLES) @(negedge clk);
  finish_overrun_pair(1);
  read_reg(REG_CNT_OVERRUNS, count_after);
  overruns.add(offset, counter_outcome("overruns", offset, count_after, 1), count_before != 0);
endtask

// The overrun cycle is found by bisection between two offsets with different outcomes, and the
// offsets next to the change are probed again.
task automatic overrun_sweep(rk_sweep overruns);
  int low = 1;
  int high = 1400;
  stats_probe_overrun(overruns, low);
  stats_probe_overrun(overruns, high);
  if (overruns.outcome_at(low) != 1 || overruns.outcome_at(high) != 0) begin
    error($sformatf("overrun not placed between offsets %0d and %0d", low, high));
    return;
  end
  while (high - low > 1) begin
    int middle = (low + high) / 2;
    stats_probe_overrun(overruns, middle);
    if (overruns.outcome_at(middle) == 1) low = middle;
    else if (overruns.outcome_at(middle) == 0) high = middle;
    else return;
  end
  if (low > 1) stats_probe_overrun(overruns, low - 1);
  stats_probe_overrun(overruns, high + 1);
endtask

task automatic test_stats_clear_lane();
  rk_sweep lane[4];
  rk_sweep overruns = new("overruns");
  lane[0] = new("defects X");
  lane[1] = new("defects Z");
  lane[2] = new("escalations X");
  lane[3] = new("escalations Z");
  configure(0, 1, 1, 3);
  configure(1, 1, 1, 15);
  wait_ready();
  run_patch(0, 2, 0);
  drain();
  for (int offset = 1; offset <= 100; offset++) stats_probe_defects(lane, offset);
  foreach (lane[k]) judge_sweep(lane[k]);

  write_reg(REG_BUDGET_X, 300);
  write_reg(REG_BUDGET_Z, 300);
  write_reg(REG_DEADLINE, 300);
  model.failures_allowed[1] = 1;
  plants[1].set_distance(15);
  run_patch(1, 2, 0);
  drain();
  overrun_sweep(overruns);
  judge_sweep(overruns);

  write_reg(REG_BUDGET_X, 340);
  write_reg(REG_BUDGET_Z, 340);
  write_reg(REG_DEADLINE, 1440);
  wait_cycles(100);
  write_reg(REG_STATS_CLEAR, 1);
  run_patch(0, 3, 1, 0, 0);
  run_patch(1, 3, 1, 0, 0);
  drain();
endtask

// FRAME_CLEAR AGAINST A COMMIT

// The design must match one of two copies of the model: the window applied and then cleared, or
// cleared and then applied. Frame words and a logical response of the patch decide which one.
task automatic compare_copies(int p, int basis, bit [15:0] round, output bit window_first,
                              output bit clear_first);
  bit [31:0] data;
  bit [31:0] resp;
  bit raw = test_rng.below(2);
  int size_first = model.history_size(p, basis);
  int size_other = alt_model.history_size(p, basis);
  bit result;
  bit invalid;
  bit expired;
  window_first = 1;
  clear_first  = 1;
  for (int f = 0; f < NUM_TYPES; f++)
    for (int w = 0; w < FRAME_WORDS; w++) begin
      write_reg(REG_FRAME_ADDR, frame_addr_word(p, f, w));
      read_reg(REG_FRAME_DATA, data);
      if (data != model.frame_word(p, f, w)) window_first = 0;
      if (data != alt_model.frame_word(p, f, w)) clear_first = 0;
    end

  write_reg(REG_LOGICAL_REQ, logical_word(p, basis, raw, round));
  poll_logical(resp);
  logical_outstanding = 0;
  if (!model.logical_answer(
          p, basis, raw, round, size_first, result, invalid, expired
      ) || resp[LRESP_RESULT_BIT] != result || resp[LRESP_INVALID_BIT] != invalid ||
          resp[LRESP_EXPIRED_BIT] != expired)
    window_first = 0;
  if (!alt_model.logical_answer(
          p, basis, raw, round, size_other, result, invalid, expired
      ) || resp[LRESP_RESULT_BIT] != result || resp[LRESP_INVALID_BIT] != invalid ||
          resp[LRESP_EXPIRED_BIT] != expired)
    clear_first = 0;
endtask

// Holds the last waiting packet of patch 0 at its TLAST and places FRAME_CLEAR at an offset from
// the grant of that word. A discard is told apart by the invalid flag, a window with toggles by the
// frame bits.
task automatic frame_clear_probe(rk_sweep sweep, int offset, bit discard);
  bit found;
  bit window_first;
  bit clear_first;
  longint grant;
  longint taken;
  bit [15:0] round;
  if (discard) begin
    round = plants[0].round - 16'd1;
    void'(plants[0].next_round());
    send_and_wait(plant_round(0));
  end else begin
    round = plants[0].round;
    send_and_wait(corner_round(0));
  end
  do begin
    hold_tlast_of(0, -1, found);
    if (!found) return;
    if (model.jobs[0][0].size() + model.jobs[0][1].size() == 1) break;
    egress_grant_cycle = cycle + 1;
    wait_cycles(2);
  end while (1);
  if (egress_header[28:27] != (discard ? STATUS_DISCARDED : STATUS_OK))
    error($sformatf("header %h has the wrong status", egress_header));

  start_alternate();
  alt_model.frame_clear(4'b0001);
  grant = cycle + 8;
  egress_grant_cycle = grant;
  axil_write_at(REG_FRAME_CLEAR, 32'b0001, grant + offset, taken);
  while (cycle < grant + 2) @(negedge clk);
  model.frame_clear(4'b0001);
  wait_cycles(20);

  compare_copies(0, 0, round, window_first, clear_first);
  if (!window_first && !clear_first) begin
    error($sformatf(
          "FRAME_CLEAR at offset %0d from the %s TLAST matches neither order",
          offset,
          discard ? "discard" : "window"
          ));
    sweep.add(offset, -1);
  end else if (window_first && clear_first) begin
    error($sformatf("the two orders read the same at offset %0d", offset));
    sweep.add(offset, -1);
  end else begin
    sweep.add(offset, clear_first);
  end
  if (clear_first && !window_first) begin
    model = alt_model;
    frame_check = alt_check;
  end
  frame_check.silent = 0;
  alt_model = null;
  alt_check = null;
  release_egress();
  if (discard) begin
    send_and_wait(plant_round(0));
    wait_cycles(200);
    release_egress();
  end
endtask

task automatic test_frame_clear_meets_commit();
  rk_sweep toggled = new("frame clear against a window");
  rk_sweep discarded = new("frame clear against a discard");
  configure(0, 1, 1, 3);
  wait_ready();
  run_patch(0, 4, 0);
  drain();
  egress_hold = 1;
  for (int offset = -5; offset <= 4; offset++) frame_clear_probe(toggled, offset, 0);
  for (int offset = -5; offset <= 4; offset++) frame_clear_probe(discarded, offset, 1);
  egress_hold = 0;
  judge_sweep(toggled);
  judge_sweep(discarded);
  run_patch(0, 4, 1, 0, 0);
  drain();
  check_frames("after the sweeps");
endtask

// LOGICAL_REQ AGAINST A COMMIT

// The Z lane window of round r carries the correction of an X error on data (0, 0), which flips
// the Z-basis parity of round r. A request for round r is placed at an offset from the grant of
// that window's TLAST, so a request taken before the commit must wait for it.
task automatic logical_probe(int offset, ref int flipped);
  bit found;
  bit [31:0] resp;
  bit result;
  bit invalid;
  bit expired;
  bit raw = test_rng.below(2);
  longint grant;
  longint taken;
  bit [15:0] round = plants[0].round;
  int size_at_request;
  plants[0].inject_x[round] = 256'(1) << qubit(0, 0);
  send_and_wait(plant_round(0));
  hold_tlast_of(0, 1, found);
  if (!found) return;
  size_at_request = model.history_size(0, 0);
  grant = cycle + 8;
  egress_grant_cycle = grant;
  axil_write_at(REG_LOGICAL_REQ, logical_word(0, 0, raw, round), grant + offset, taken);
  while (cycle < grant + 2) @(negedge clk);
  flipped += model.history[0][1].parities[$];

  poll_logical(resp);
  if (!model.logical_answer(0, 0, raw, round, size_at_request, result, invalid, expired))
    error($sformatf("the model has not committed round %0d", round));
  else if (resp[LRESP_RESULT_BIT] != result || resp[LRESP_INVALID_BIT] != invalid ||
           resp[LRESP_EXPIRED_BIT] != expired || resp[LRESP_BUSY_BIT])
    error($sformatf(
          "LOGICAL_REQ at offset %0d from the TLAST of round %0d: response %h, expected result %0d invalid %0d expired %0d",
          offset,
          round,
          resp,
          result,
          invalid,
          expired
          ));
  release_egress();
endtask

task automatic test_logical_meets_commit();
  int flipped = 0;
  configure(0, 1, 1, 3);
  wait_ready();
  run_patch(0, 4, 0);
  drain();
  egress_hold = 1;
  for (int offset = -5; offset <= 4; offset++) logical_probe(offset, flipped);
  egress_hold = 0;
  if (flipped != 10)
    error($sformatf("only %0d of 10 windows flipped the parity of their round", flipped));
  $display("FIGURE logical requests around a commit 10, parity flipped by the window %0d", flipped);
  run_patch(0, 3, 1, 0, 0);
  drain();
endtask

// HELD WINDOWS

// The queued count at the power controller is the lane's held windows (o_held of the lane) plus
// the window manager's job list. It is compared with the model every cycle. The design may take
// the count up to two cycles late, so it must not exceed the model's count of the last three
// cycles. Inside a measured interval the exact count is known.
bit held_watch;
int held_limit_errors;
longint held_cycles[$];
int held_design[NUM_TYPES][$];
int held_model[NUM_TYPES][$];

initial begin : held_monitor
  bit inside_packet = 0;
  forever begin
    @(negedge clk);
    sample_point();
    if (!rst_n || !held_watch) begin
      inside_packet = 0;
      continue;
    end
    if (frm_tvalid && !inside_packet)
      model.mark_commit_start(frm_tdata[25:24], frm_tdata[26], frm_tdata[23:16], cycle);
    if (frm_tvalid && frm_tready) inside_packet = !frm_tlast;

    held_cycles.push_back(cycle);
`ifdef RK_GATE_LEVEL
    error("the held-window count is read inside the design, which the netlist does not keep");
    held_watch = 0;
`else
    for (int s = 0; s < NUM_TYPES; s++) begin
      int queued;
      int bound;
      int n;
      queued = (s == 0) ? int'(dut.u_power.i_queued[0]) : int'(dut.u_power.i_queued[1]);
      bound = model.held_windows(s, cycle);
      n = held_model[s].size();
      held_design[s].push_back(queued);
      held_model[s].push_back(bound);
      for (int k = 1; k <= 2 && k <= n; k++)
      if (held_model[s][n-k] > bound) bound = held_model[s][n-k];
      if (queued > bound && held_limit_errors++ < 8)
        error($sformatf(
              "cycle %0d lane %0d: queued %0d (lane %0d, job list %0d), but only %0d windows closed and waiting",
              cycle,
              s,
              queued,
              (s == 0) ? int'(dut.g_lane[0].u_lane.o_held) : int'(dut.g_lane[1].u_lane.o_held),
              (s == 0) ? int'(dut.u_window.o_queued[0]) : int'(dut.u_window.o_queued[1]),
              bound
              ));
    end
`endif
  end
end

// While the heavy window of patch 0 is in the X engine, the other three closed windows wait, so the
// X count is 3 from the closes of patches 1 to 3 until the heavy window's commit starts. With
// egress free that start is bounded by its header. With egress held the header may stay behind
// other packets, so the held pass ends the interval where the free pass saw the header.
task automatic held_pass(bit hold_egress, inout longint span);
  qubit_bits_t pattern = every_x_plaquette_d15();
  rk_syn_packet heavy;
  rk_syn_packet others[$];
  rk_job heavy_job;
  longint interval_start;
  longint interval_end;
  int checked = 0;
  int wrong = 0;
  int waited = 0;
  string name = hold_egress ? "egress held" : "egress free";

  plants[0].inject_z[plants[0].round] = pattern;
  plants[0].inject_z[plants[0].round+1] = pattern;
  heavy = plant_round(0);
  egress_hold = hold_egress;
  send_and_wait(heavy);
  while (!model.has_job(0, 0)) @(negedge clk);
  heavy_job = model.peek_job(0, 0);
  wait_cycles(200);
  for (int p = 1; p < NUM_PATCHES; p++) begin
    others.push_back(corner_round(p));
    offer(others[$]);
  end
  while (others[$].accept_cycle == 0) @(negedge clk);
  interval_start = others[$].accept_cycle + 60;

  if (hold_egress) begin
    interval_end = heavy.accept_cycle + span - 10;
    while (cycle < interval_end + 400) @(negedge clk);
  end else begin
    while (heavy_job.commit_start < 0 && waited++ < 20_000) @(negedge clk);
    interval_end = heavy_job.commit_start - 1;
    span = heavy_job.commit_start - heavy.accept_cycle;
  end
  foreach (held_cycles[k]) begin
    if (held_cycles[k] < interval_start || held_cycles[k] > interval_end) continue;
    checked++;
    if (held_model[0][k] != 4) begin
      error($sformatf(
            "%s, cycle %0d: the model holds %0d X windows, not 4",
            name,
            held_cycles[k],
            held_model[0][k]
            ));
      break;
    end
    if (held_design[0][k] != 3 && wrong++ < 4)
      error($sformatf(
            "%s, cycle %0d: X queued %0d while the heavy window is in the engine, expected 3",
            name,
            held_cycles[k],
            held_design[0][k]
            ));
  end
  $display("FIGURE held count, %s: %0d cycles with 3 windows waiting behind the engine, %0d wrong",
           name, checked, wrong);
  if (checked < 20)
    error($sformatf("%s: only %0d cycles with the heavy window in the engine", name, checked));

  // Every window leaves and the counts return to zero
  egress_hold = 0;
  send_and_wait(plant_round(0));
  drain();
  for (int s = 0; s < NUM_TYPES; s++)
    if (held_design[s][$] != 0)
      error($sformatf("%s: lane %0d queued %0d when idle", name, s, held_design[s][$]));
  held_cycles.delete();
  for (int s = 0; s < NUM_TYPES; s++) begin
    held_design[s].delete();
    held_model[s].delete();
  end
endtask

task automatic test_held_count();
  longint span = 0;
  configure(0, 1, 1, 15);
  for (int p = 1; p < NUM_PATCHES; p++) configure(p, 1, 1, 3);
  wait_ready();
  write_reg(REG_BUDGET_X, 4000);
  write_reg(REG_BUDGET_Z, 4000);
  write_reg(REG_DEADLINE, 8000);
  for (int p = 0; p < NUM_PATCHES; p++) run_patch(p, 2, 0);
  drain();
  held_watch = 1;
  held_pass(0, span);
  held_pass(1, span);
  held_watch = 0;
  write_reg(REG_BUDGET_X, 340);
  write_reg(REG_BUDGET_Z, 340);
  write_reg(REG_DEADLINE, 1440);
  for (int p = 0; p < NUM_PATCHES; p++) run_patch(p, 2, 1, 0, 0);
  drain();
endtask

// DISPATCH

`RK_TEST("stats_clear_egress", test_stats_clear_egress())
`RK_TEST("stats_clear_lane", test_stats_clear_lane())
`RK_TEST("frame_clear_meets_commit", test_frame_clear_meets_commit())
`RK_TEST("logical_meets_commit", test_logical_meets_commit())
`RK_TEST("held_count", test_held_count())
