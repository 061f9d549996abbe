// SWEEPS

// Outcomes of one request placed at a range of offsets from the port event that leads to the
// meeting. Outcome 1 means the request acted before the event, 0 after it, and -1 that the two
// outcomes could not be told apart. The stated outcome is the one that the specification gives at
// that offset, or -1 where it leaves the order free.
class rk_sweep;
  string name;
  int offsets[$];
  int outcomes[$];
  int stated[$];

  function new(string sweep_name);
    name = sweep_name;
  endfunction

  function void add(int offset, int outcome, int stated_value);
    offsets.push_back(offset);
    outcomes.push_back(outcome);
    stated.push_back(stated_value);
  endfunction

  function int outcome_at(int offset);
    foreach (offsets[k]) if (offsets[k] == offset) return outcomes[k];
    return -2;
  endfunction
endclass

// Outcome 1 up to the last offset at which the request is stated to act first, 0 from the first
// offset at which it is stated to act after the event, free between them.
function automatic int stated_outcome(longint offset, longint last_first, longint first_after);
  if (offset <= last_first) return 1;
  if (offset >= first_after) return 0;
  return -1;
endfunction

// Every offset with a stated outcome must show it, and the sweep must reach both stated outcomes.
function automatic void judge_sweep(rk_sweep sweep);
  int order[$];
  int reached[2] = '{0, 0};
  int free_offsets = 0;
  int wrong = 0;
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
    string mark = (sweep.stated[k] < 0) ? "free" : $sformatf("%0d", sweep.stated[k]);
    text = {text, $sformatf(" %0d:%0d/%s", sweep.offsets[k], sweep.outcomes[k], mark)};
    if (sweep.stated[k] < 0) begin
      free_offsets++;
      continue;
    end
    reached[sweep.stated[k]]++;
    if (sweep.outcomes[k] != sweep.stated[k]) begin
      wrong++;
      error($sformatf(
            "%s: at offset %0d the request acted %s the event, the specification gives %s",
            sweep.name,
            sweep.offsets[k],
            (sweep.outcomes[k] == 1) ? "before" : (sweep.outcomes[k] == 0) ? "after" : "unclearly",
            (sweep.stated[k] == 1) ? "before" : "after"
            ));
    end
  end
  $display("FIGURE sweep %s (offset:outcome/stated)%s", sweep.name, text);
  $display("FIGURE sweep %s: %0d offsets stated before, %0d stated after, %0d free, %0d wrong",
           sweep.name, reached[1], reached[0], free_offsets, wrong);
  if (reached[0] == 0 || reached[1] == 0)
    error($sformatf("%s: the sweep did not reach both stated outcomes", sweep.name));
endfunction

// PORT EVENTS

// Update packets and rises of o_irq as the ports show them, the last 256 and 64
typedef struct {
  int patch;
  int lane;
  int status;
  longint header;
  longint tlast;
} port_update_t;

port_update_t port_updates[$];
longint irq_rises[$];

initial begin : port_event_monitor
  bit inside_packet = 0;
  bit irq_was_high = 0;
  port_update_t update;
  forever begin
    @(negedge clk);
    sample_point();
    if (!rst_n) begin
      inside_packet = 0;
      irq_was_high  = 0;
      continue;
    end
    if (irq === 1'b1 && !irq_was_high) begin
      irq_rises.push_back(cycle);
      if (irq_rises.size() > 64) void'(irq_rises.pop_front());
    end
    irq_was_high = irq === 1'b1;

    if (frm_tvalid && frm_tready) begin
      if (!inside_packet) begin
        update.patch  = frm_tdata[25:24];
        update.lane   = frm_tdata[26];
        update.status = frm_tdata[28:27];
        update.header = cycle;
      end
      if (frm_tlast) begin
        update.tlast = cycle;
        port_updates.push_back(update);
        if (port_updates.size() > 256) void'(port_updates.pop_front());
      end
      inside_packet = !frm_tlast;
    end
  end
end

// First update packet of a patch and lane (-1 for either) whose header, or TLAST, handshake came
// at or after a cycle. Returns its index in port_updates, -1 when none has finished.
function automatic int update_after(int p, int s, longint since, bit by_tlast = 0);
  foreach (port_updates[k])
  if (port_updates[k].patch == p && (s < 0 || port_updates[k].lane == s) &&
      (by_tlast ? port_updates[k].tlast : port_updates[k].header) >= since)
    return k;
  return -1;
endfunction

function automatic longint irq_rise_after(longint since);
  foreach (irq_rises[k]) if (irq_rises[k] >= since) return irq_rises[k];
  return -1;
endfunction

// Only one cause is enabled, and its bit starts clear, so o_irq rises in the cycle its bit is set.
task automatic arm_irq(int cause, output longint armed);
  write_reg(REG_IRQ_ENABLE, 0);
  write_reg(REG_IRQ_STATUS, 32'hFF);
  write_reg(REG_IRQ_ENABLE, 32'(1) << cause);
  wait_cycles(2);
  armed = cycle;
  if (irq !== 1'b0)
    error($sformatf("o_irq is high after IRQ_STATUS was cleared, cause %0d", cause));
endtask

// Read whose AR handshake is placed in a chosen cycle. The AR channel is idle, so the handshake
// comes in that cycle unless the slave holds it off.
task automatic read_reg_at(input bit [11:0] addr, input longint at, output bit [31:0] data,
                           output longint ar_cycle);
  int resp;
  if (cycle >= at) begin
    error($sformatf("no time left to place the read of %03h at cycle %0d", addr, at));
    data = 0;
    ar_cycle = -1;
    return;
  end
  while (cycle < at) @(negedge clk);
  present_read(addr, data, resp, ar_cycle);
  if (resp != RESP_OKAY) error($sformatf("read %03h: response %0d", addr, resp));
  if (ar_cycle != at)
    error($sformatf("read %03h: AR handshake in cycle %0d, presented in %0d", addr, ar_cycle, at));
endtask

int total_reads_checked;

// A read of total cycles with its AR handshake in cycle A >= H + 1 returns A - H - 1.
function automatic void check_total_after_clear(bit [31:0] total, longint ar_cycle,
                                                longint clear_taken);
  if (ar_cycle < clear_taken + 1) return;
  total_reads_checked++;
  if (total != ar_cycle - clear_taken - 1)
    error($sformatf(
          "total cycles read with its AR handshake in H + %0d returns %0d, expected %0d",
          ar_cycle - clear_taken,
          total,
          ar_cycle - clear_taken - 1
          ));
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

// TLAST handshake of the held packet, which must come in the granted cycle
function automatic longint granted_tlast(int p, int s, longint grant);
  int k = update_after(p, s, grant - 1, 1);
  longint tlast = (k >= 0) ? port_updates[k].tlast : -1;
  if (tlast != grant)
    error($sformatf(
          "the held TLAST of patch %0d lane %0d was taken in cycle %0d, granted in %0d",
          p,
          s,
          tlast,
          grant
          ));
  return tlast;
endfunction

// Window latency at the grant, placed well inside bin 3 so that the packet released after the
// probe lands in the same bin.
localparam int GRANT_LATENCY = 400;

function automatic int latency_bin(longint latency);
  return (latency >> HIST_BIN_SHIFT) >= HIST_BINS ? HIST_BINS - 1 : int'(latency >> HIST_BIN_SHIFT);
endfunction

// A counter after a clear that met one event reads the event's own count when the event was
// counted after the clear, and 0 when the clear took it. The counter must hold a nonzero count
// before the probe, because otherwise a clear that did nothing would look like a counted event.
// Returns the outcome, -1 for a value outside both.
function automatic int counter_outcome(string name, int offset, bit [31:0] count_before,
                                       bit [31:0] count_after, int events);
  if (count_before == 0) begin
    error($sformatf("%s: the counter held 0 before the probe at offset %0d", name, offset));
    return -1;
  end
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

// The bit of an event is set in cycle X, and the event is counted exactly when X >= H + 3.
function automatic void check_irq_rise(string name, longint rise, longint expected);
  if (rise != expected)
    error($sformatf("%s: o_irq rose in cycle %0d, expected %0d", name, rise, expected));
endfunction

// STATS_CLEAR AGAINST EGRESS EVENTS

// An update packet waits at egress with its TLAST, and the clear's AW and W handshake is placed at
// an offset H - T from the one cycle T in which that word is granted. The packet is counted when
// T >= H, and its late-window bit is set in T + 3. Total cycles is read from H + 1 to H + 13.
task automatic stats_probe_commit(rk_sweep committed, rk_sweep late, rk_sweep binned, int offset);
  bit found;
  longint grant;
  longint taken;
  longint tlast;
  longint armed;
  longint ar_cycle;
  bit [31:0] total;
  bit [31:0] count_before[3];
  bit [31:0] count_after[3];
  bit [11:0] bin_addr;
  int s;
  int stated;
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
  arm_irq(IRQ_LATE_WINDOW, armed);
  @(negedge clk);
  if (cycle + 2 > grant + offset) begin
    error($sformatf("no time left to place the clear at offset %0d", offset));
    release_egress();
    return;
  end
  egress_grant_cycle = grant;
  fork
    axil_write_at(REG_STATS_CLEAR, 1, grant + offset, taken);
    read_reg_at(REG_CNT_TOTAL_CYCLES, grant + 2 * offset + 7, total, ar_cycle);
  join
  while (cycle < grant + 30) @(negedge clk);
  tlast = granted_tlast(0, s, grant);
  check_total_after_clear(total, ar_cycle, taken);
  check_irq_rise("late window", irq_rise_after(armed), tlast + 3);

  read_reg(REG_CNT_COMMITTED_WINDOWS, count_after[0]);
  read_reg(REG_CNT_LATE_WINDOWS, count_after[1]);
  read_reg(bin_addr, count_after[2]);
  stated = stated_outcome(taken - tlast, 0, 1);
  committed.add(offset, counter_outcome(
                "committed windows", offset, count_before[0], count_after[0], 1), stated);
  late.add(offset, counter_outcome("late windows", offset, count_before[1], count_after[1], 1),
           stated);
  binned.add(offset, counter_outcome("histogram bin", offset, count_before[2], count_after[2], 1),
             stated);
  release_egress();
endtask

// A gap discards the rest of the stream, and one of the two discard packets is granted. It is
// counted when T >= H, and its failed-window bit is set in T + 3.
task automatic stats_probe_discard(rk_sweep failed, int offset);
  bit found;
  longint grant;
  longint taken;
  longint tlast;
  longint armed;
  longint ar_cycle;
  bit [31:0] total;
  bit [31:0] count_before;
  bit [31:0] count_after;
  int s;
  void'(plants[0].next_round());
  send_and_wait(plant_round(0));
  hold_tlast_of(0, -1, found);
  if (!found) return;
  s = egress_header[26];
  if (egress_header[28:27] != STATUS_DISCARDED)
    error($sformatf("header %h is not a discard", egress_header));
  read_reg(REG_CNT_FAILED_WINDOWS, count_before);
  arm_irq(IRQ_FAILED_WINDOW, armed);
  grant = cycle + 8;
  egress_grant_cycle = grant;
  fork
    axil_write_at(REG_STATS_CLEAR, 1, grant + offset, taken);
    read_reg_at(REG_CNT_TOTAL_CYCLES, grant + 2 * offset + 7, total, ar_cycle);
  join
  while (cycle < grant + 30) @(negedge clk);
  tlast = granted_tlast(0, s, grant);
  check_total_after_clear(total, ar_cycle, taken);
  check_irq_rise("failed window", irq_rise_after(armed), tlast + 3);
  read_reg(REG_CNT_FAILED_WINDOWS, count_after);
  failed.add(offset, counter_outcome("failed windows", offset, count_before, count_after, 1),
             stated_outcome(taken - tlast, 0, 1));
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

  // One event of each kind before the sweeps, so the first probes start loaded. The held packets
  // reach the histogram bin of the probes.
  send_and_wait(plant_round(0));
  wait_cycles(GRANT_LATENCY);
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
  $display("FIGURE total cycles read after a clear: %0d reads checked", total_reads_checked);
  if (total_reads_checked != 26)
    error($sformatf("only %0d of 26 total-cycle reads came after the clear", total_reads_checked));

  // The model's counters are resynchronised by a clear that meets nothing
  write_reg(REG_IRQ_ENABLE, 0);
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

// Defects are counted when T >= H - 6 and escalations when T >= H - 15, with T the TLAST of the
// round. Both are lost when F <= H + 1. F is the first header of the window the round closes, in
// either lane for defects and in the counter's own lane for escalations.
task automatic stats_probe_defects(rk_sweep sweeps[4], int offset);
  rk_syn_packet pkt;
  longint taken;
  longint ar_cycle;
  bit [31:0] total;
  bit [31:0] count_before[4];
  bit [31:0] count_after[4];
  string names[4] = '{"defects X", "defects Z", "escalations X", "escalations Z"};
  send_and_wait(corner_round(0));
  wait_cycles(150);
  foreach (LANE_COUNTERS[k]) read_reg(LANE_COUNTERS[k], count_before[k]);

  pkt = corner_round(0);
  send_and_wait(pkt);
  fork
    axil_write_at(REG_STATS_CLEAR, 1, pkt.accept_cycle + offset, taken);
    read_reg_at(REG_CNT_TOTAL_CYCLES, pkt.accept_cycle + offset + 1 + offset % 4, total, ar_cycle);
  join
  wait_cycles(150);
  check_total_after_clear(total, ar_cycle, taken);
  foreach (LANE_COUNTERS[k]) begin
    int u = update_after(0, (k < 2) ? -1 : k - 2, pkt.accept_cycle);
    int last_first = (k < 2) ? 6 : 15;
    longint first_after;
    read_reg(LANE_COUNTERS[k], count_after[k]);
    if (u < 0) begin
      error($sformatf("%s: no update packet after the round at %0d", names[k], pkt.accept_cycle));
      continue;
    end
    first_after = port_updates[u].header - 1 - pkt.accept_cycle;
    if (first_after <= last_first)
      error($sformatf(
            "%s: header at T + %0d, before the counted bound",
            names[k],
            port_updates[u].header - pkt.accept_cycle
            ));
    sweeps[k].add(offset, counter_outcome(names[k], offset, count_before[k], count_after[k], 1),
                  stated_outcome(taken - pkt.accept_cycle, last_first, first_after));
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

// The overrun is counted exactly when its bit is set in X >= H + 3. X itself must lie between the
// bounds, from T + 18 (counted for every H <= T + 15) to F + 1 (lost for every H >= F - 1), with F
// the header of the failed X update packet.
task automatic stats_probe_overrun(rk_sweep overruns, int offset);
  rk_syn_packet heavy;
  longint taken;
  longint armed;
  longint rise;
  longint header;
  int u;
  int stated = -1;
  bit [31:0] count_before;
  bit [31:0] count_after;
  overrun_pair(1, heavy);
  wait_cycles(ROUND_CYCLES);
  finish_overrun_pair(1);
  read_reg(REG_CNT_OVERRUNS, count_before);
  arm_irq(IRQ_OVERRUN, armed);

  overrun_pair(1, heavy);
  axil_write_at(REG_STATS_CLEAR, 1, heavy.accept_cycle + offset, taken);
  while (cycle < heavy.accept_cycle + ROUND_CYCLES) @(negedge clk);
  finish_overrun_pair(1);
  read_reg(REG_CNT_OVERRUNS, count_after);

  rise = irq_rise_after(armed);
  u = update_after(1, 0, heavy.accept_cycle);
  header = (u >= 0) ? port_updates[u].header : -1;
  if (u < 0 || port_updates[u].status != STATUS_FAILED)
    error($sformatf("the heavy window closed at %0d sent no failed X update", heavy.accept_cycle));
  if (rise < 0) error($sformatf("no overrun bit for the window closed at %0d", heavy.accept_cycle));
  else begin
    if (rise < heavy.accept_cycle + 18 || (header >= 0 && rise > header + 1))
      error($sformatf(
            "overrun bit set in T + %0d, outside T + 18 to the header plus 1 (T + %0d)",
            rise - heavy.accept_cycle,
            header + 1 - heavy.accept_cycle
            ));
    stated = (rise >= taken + 3);
  end
  overruns.add(offset, counter_outcome("overruns", offset, count_before, count_after, 1), stated);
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
  $display("FIGURE total cycles read after a clear: %0d reads checked", total_reads_checked);
  if (total_reads_checked != 100)
    error($sformatf("only %0d of 100 total-cycle reads came after the clear", total_reads_checked));

  write_reg(REG_BUDGET_X, 300);
  write_reg(REG_BUDGET_Z, 300);
  write_reg(REG_DEADLINE, 300);
  model.failures_allowed[1] = 1;
  plants[1].set_distance(15);
  run_patch(1, 2, 0);
  drain();
  overrun_sweep(overruns);
  judge_sweep(overruns);

  write_reg(REG_IRQ_ENABLE, 0);
  write_reg(REG_BUDGET_X, 340);
  write_reg(REG_BUDGET_Z, 340);
  write_reg(REG_DEADLINE, 1440);
  wait_cycles(100);
  write_reg(REG_STATS_CLEAR, 1);
  run_patch(0, 3, 1, 0, 0);
  run_patch(1, 3, 1, 0, 0);
  drain();
endtask

// STATS_CLEAR AND W1C AGAINST A GAP

// Port cycles of the probed gaps, each taken relative to the TLAST handshake of its gap packet
class rk_gap_spread;
  int least[string];
  int most[string];

  function void add(string name, longint value);
    if (!least.exists(name) || value < least[name]) least[name] = int'(value);
    if (!most.exists(name) || value > most[name]) most[name] = int'(value);
  endfunction

  function string text(string name);
    if (!least.exists(name)) return "none";
    if (least[name] == most[name]) return $sformatf("T + %0d", least[name]);
    return $sformatf("T + %0d to T + %0d", least[name], most[name]);
  endfunction
endclass

localparam int GAP_LEAD = 40;  // cycles from the probe's start to the gap packet's first beat

// Patch 0 runs single-round windows at d = 3. A gap packet with its TLAST handshake in T is
// followed back to back by the next round, which closes the first window after it, so that F is
// the first header of that window. The probe's write (STATS_CLEAR, or a W1C of the lost-rounds
// bit) is placed at H = T + offset. A loading gap first leaves the counter nonzero. The ingress may
// take a wake cycle, so T is learned from the previous probe and the offset as placed is returned.
task automatic gap_probe(rk_sweep sweep, rk_gap_spread spread, bit w1c, int offset, inout int lead,
                         output longint placed);
  rk_syn_packet gap_packet;
  rk_syn_packet next_packet;
  rk_syn_packet packets[$];
  longint start;
  longint taken;
  longint armed;
  longint ar_cycle;
  longint tlast;
  longint rise;
  longint header = -1;
  longint discard = -1;
  longint lost_before;
  longint events;
  bit [31:0] total;
  bit [31:0] count_before;
  bit [31:0] count_after;
  bit [31:0] status;
  int skipped = 1 + test_rng.below(24);
  int outcome;
  int stated;
  string name;

  // Loading gap
  void'(plants[0].next_round());
  send_and_wait(plant_round(0));
  wait_cycles(200);
  read_reg(REG_CNT_LOST_ROUNDS, count_before);
  arm_irq(IRQ_LOST_ROUNDS, armed);

  // Gap packet and the round after it
  repeat (skipped) void'(plants[0].next_round());
  gap_packet = plant_round(0);
  next_packet = plant_round(0);
  packets = '{gap_packet, next_packet};
  lost_before = model.cnt_lost_rounds;
  @(negedge clk);
  start = cycle + GAP_LEAD;
  fork
    offer_at(packets, start);
    if (w1c) axil_write_at(REG_IRQ_STATUS, 32'(1) << IRQ_LOST_ROUNDS, start + lead + offset, taken);
    else
      fork
        axil_write_at(REG_STATS_CLEAR, 1, start + lead + offset, taken);
        read_reg_at(REG_CNT_TOTAL_CYCLES, start + lead + offset + 1 + (offset & 7), total,
                    ar_cycle);
      join
  join
  wait_cycles(200);

  // Port cycles of the probe
  tlast  = gap_packet.accept_cycle;
  lead   = int'(tlast - start);
  placed = taken - tlast;
  rise   = irq_rise_after(armed);
  foreach (port_updates[k]) begin
    if (port_updates[k].patch != 0 || port_updates[k].header < tlast) continue;
    if (port_updates[k].status == STATUS_DISCARDED) begin
      if (discard < 0) discard = port_updates[k].header;
    end else if (header < 0) header = port_updates[k].header;
  end
  name   = $sformatf("%s at H = T%s%0d", sweep.name, (placed < 0) ? "" : "+", placed);
  events = model.cnt_lost_rounds - lost_before;
  if (events != skipped)
    error($sformatf("%s: the model counted %0d of %0d skipped rounds", name, events, skipped));
  if (header < 0 || discard < 0) begin
    error($sformatf("%s: no discard or window header after the gap packet at %0d", name, tlast));
    return;
  end
  spread.add("discard header", discard - tlast);
  spread.add("window header F", header - tlast);

  // The event reaches the counters in rise - 1, which must lie from T + 16 to F
  if (rise < 0) error($sformatf("%s: o_irq never rose for the gap", name));
  else begin
    spread.add("counters reached", rise - 1 - tlast);
    if (rise < tlast + 17 || rise > header + 1)
      error($sformatf(
            "%s: lost-rounds bit set in T + %0d, outside T + 17 to F + 1 (T + %0d)",
            name,
            rise - tlast,
            header + 1 - tlast
            ));
  end

  // A STATS_CLEAR counts the event when its bit is set in H + 3 or later, and a W1C keeps it
  // when the bit is set in H + 2 or later.
  read_reg(REG_CNT_LOST_ROUNDS, count_after);
  if (w1c) begin
    read_reg(REG_IRQ_STATUS, status);
    if (count_after != count_before + events)
      error($sformatf(
            "%s: %0d lost rounds after %0d, expected %0d more",
            name,
            count_after,
            count_before,
            events
            ));
    if (status[IRQ_LOST_ROUNDS]) outcome = 1;
    else if (rise >= 0) outcome = 0;
    else outcome = -1;
    if (rise >= 0 && outcome != (rise >= taken + 2))
      error($sformatf(
            "%s: the bit, set in H + %0d, was %s", name, rise - taken, outcome ? "kept" : "cleared"
            ));
    stated = stated_outcome(placed, 15, header - tlast);
  end else begin
    check_total_after_clear(total, ar_cycle, taken);
    outcome = counter_outcome(sweep.name, int'(placed), count_before, count_after, int'(events));
    if (rise >= 0 && outcome >= 0 && outcome != (rise >= taken + 3))
      error($sformatf(
            "%s: the bit was set in H + %0d and the event %s",
            name,
            rise - taken,
            outcome ? "counted" : "lost"
            ));
    stated = stated_outcome(placed, 14, header - 1 - tlast);
  end
  sweep.add(int'(placed), outcome, stated);
endtask

// Offsets from well before T to past the latest F seen. A probe placed off its offset by the
// ingress wake cycle is kept and the offset tried again.
task automatic gap_sweep(rk_sweep sweep, rk_gap_spread spread, bit w1c, inout int lead);
  int offset = -24;
  int last = 0;
  int misses = 0;
  longint placed;
  while (offset <= last + 3) begin
    gap_probe(sweep, spread, w1c, offset, lead, placed);
    if (spread.most.exists("window header F")) last = spread.most["window header F"];
    if (placed == offset) offset++;
    else if (++misses > 8) begin
      error($sformatf("%s: the write missed its offset %0d times", sweep.name, misses));
      return;
    end
    if (offset > 400) begin
      error($sformatf("%s: no window header within 400 cycles of the gap", sweep.name));
      return;
    end
  end
endtask

// Earliest and latest offsets of each outcome
function automatic void gap_sweep_extent(rk_sweep sweep, string first_word, string after_word);
  int low[2] = '{1_000_000, 1_000_000};
  int high[2] = '{-1_000_000, -1_000_000};
  string text[2];
  foreach (sweep.offsets[k]) begin
    int o = sweep.outcomes[k];
    if (o < 0) continue;
    if (sweep.offsets[k] < low[o]) low[o] = sweep.offsets[k];
    if (sweep.offsets[k] > high[o]) high[o] = sweep.offsets[k];
  end
  foreach (text[o]) begin
    if (low[o] > high[o]) text[o] = "at no offset";
    else text[o] = $sformatf("at offsets %0d to %0d", low[o], high[o]);
  end
  $display("FIGURE sweep %s: %s %s, %s %s (offset H - T)", sweep.name, first_word, text[1],
           after_word, text[0]);
endfunction

task automatic test_stats_clear_lost_rounds();
  rk_sweep cleared = new("lost rounds against STATS_CLEAR");
  rk_sweep kept = new("W1C of the lost-rounds bit");
  rk_gap_spread spread = new();
  int lead = 8;
  configure(0, 1, 1, 3);
  wait_ready();
  run_patch(0, 3, 0);
  drain();
  total_reads_checked = 0;

  gap_sweep(cleared, spread, 0, lead);
  gap_sweep(kept, spread, 1, lead);
  judge_sweep(cleared);
  judge_sweep(kept);
  gap_sweep_extent(cleared, "counted", "lost");
  gap_sweep_extent(kept, "kept", "cleared");
  $display("FIGURE gap probes: counters reached %s", spread.text("counters reached"));
  $display("FIGURE gap probes: discard header %s", spread.text("discard header"));
  $display("FIGURE gap probes: window header F %s", spread.text("window header F"));
  if (total_reads_checked != cleared.offsets.size())
    error($sformatf(
          "only %0d of %0d total-cycle reads came after the clear",
          total_reads_checked,
          cleared.offsets.size()
          ));

  // The model's counters are resynchronised by a clear that meets nothing
  write_reg(REG_IRQ_ENABLE, 0);
  write_reg(REG_IRQ_STATUS, 32'hFF);
  wait_cycles(100);
  write_reg(REG_STATS_CLEAR, 1);
  run_patch(0, 3, 1, 0, 0);
  drain();
endtask

// FRAME_CLEAR AGAINST A COMMIT

// The design must match one of two copies of the model: the window applied and then cleared, or
// cleared and then applied. Frame words and a logical response of the patch decide which one.
task automatic compare_copies(int p, int basis, bit [15:0] round, output bit window_first,
                              output bit clear_first, output bit invalid_seen);
  bit [31:0] data;
  bit [31:0] resp;
  bit raw = test_rng.below(2);
  bit result;
  bit invalid;
  bit expired;
  longint valid_from;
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
  invalid_seen = resp[LRESP_INVALID_BIT];
  if (!model.logical_response(
          result, invalid, expired, valid_from
      ) || resp[LRESP_RESULT_BIT] != result || resp[LRESP_INVALID_BIT] != invalid ||
          resp[LRESP_EXPIRED_BIT] != expired)
    window_first = 0;
  if (!alt_model.logical_response(
          result, invalid, expired, valid_from
      ) || resp[LRESP_RESULT_BIT] != result || resp[LRESP_INVALID_BIT] != invalid ||
          resp[LRESP_EXPIRED_BIT] != expired)
    clear_first = 0;
endtask

// Holds the last waiting packet of patch 0 at its TLAST and places FRAME_CLEAR at an offset H - T
// from the grant T of that word. The clear acts first when T >= H + 2 and takes the packet when
// T <= H + 1. A discard applied after the clear leaves the invalid flag set, one that the clear
// takes leaves it clear, and a window with toggles leaves it clear either way.
task automatic frame_clear_probe(rk_sweep sweep, int offset, bit discard);
  bit found;
  bit window_first;
  bit clear_first;
  bit invalid_seen;
  longint grant;
  longint taken;
  longint tlast;
  int stated;
  int outcome;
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
  tlast  = granted_tlast(0, egress_header[26], grant);
  stated = stated_outcome(taken - tlast, -2, -1);

  compare_copies(0, 0, round, window_first, clear_first, invalid_seen);
  if (window_first == clear_first) begin
    error($sformatf(
          "FRAME_CLEAR at offset %0d from the %s TLAST matches %s order",
          offset,
          discard ? "discard" : "window",
          window_first ? "both the one and the other" : "neither"
          ));
    outcome = -1;
  end else begin
    outcome = clear_first;
  end
  if (invalid_seen != (discard && stated == 1))
    error($sformatf(
          "FRAME_CLEAR at offset %0d from the %s TLAST leaves the invalid flag %0d",
          offset,
          discard ? "discard" : "window",
          invalid_seen
          ));
  sweep.add(offset, outcome, stated);

  // Later probes go on from the copy that matches, or from the stated one
  if ((outcome == 1) || (outcome < 0 && stated == 1)) begin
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
// the Z-basis parity of round r. A request for round r is placed at k = H - t from the grant t of
// that window's TLAST, so a request taken before the commit must wait for it. LOGICAL_RESP is valid
// and IRQ_LOGICAL_DONE set from t + 4 when k <= -1 and from H + 5 when k >= 0. A read with its AR
// handshake in the cycle before returns the response, and one two cycles before returns busy.
int logical_reads_checked[2];

task automatic logical_probe(int offset, bit read_early, ref int flipped);
  bit found;
  bit [31:0] resp;
  bit [31:0] timed_resp;
  bit result;
  bit invalid;
  bit expired;
  bit raw = test_rng.below(2);
  longint grant;
  longint taken;
  longint tlast;
  longint armed;
  longint ar_cycle;
  longint valid_from;
  longint model_valid;
  bit [15:0] round = plants[0].round;
  plants[0].inject_x[round] = 256'(1) << qubit(0, 0);
  send_and_wait(plant_round(0));
  hold_tlast_of(0, 1, found);
  if (!found) return;
  arm_irq(IRQ_LOGICAL_DONE, armed);
  grant = cycle + 8;
  egress_grant_cycle = grant;
  valid_from = (offset <= -1) ? grant + 4 : grant + offset + 5;
  fork
    axil_write_at(REG_LOGICAL_REQ, logical_word(0, 0, raw, round), grant + offset, taken, 1);
    read_reg_at(REG_LOGICAL_RESP, valid_from - (read_early ? 2 : 1), timed_resp, ar_cycle);
  join
  while (cycle < grant + 2) @(negedge clk);
  flipped += model.history[0][1].parities[$];
  poll_logical(resp);

  tlast = granted_tlast(0, 1, grant);
  valid_from = (taken - tlast <= -1) ? tlast + 4 : taken + 5;
  check_irq_rise($sformatf("logical response at k = %0d", taken - tlast), irq_rise_after(armed),
                 valid_from);
  if (!model.logical_response(result, invalid, expired, model_valid)) begin
    error($sformatf("the model has not committed round %0d", round));
    release_egress();
    return;
  end
  if (resp[LRESP_RESULT_BIT] != result || resp[LRESP_INVALID_BIT] != invalid ||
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

  // The read placed next to the valid cycle
  if (ar_cycle >= valid_from - 1) begin
    logical_reads_checked[1]++;
    if (timed_resp[4:0] != resp[4:0])
      error($sformatf(
            "LOGICAL_RESP read with AR in the cycle before the valid cycle, k = %0d: %h, expected %h",
            taken - tlast,
            timed_resp,
            resp
            ));
  end else if (ar_cycle >= taken + 1) begin
    logical_reads_checked[0]++;
    if (timed_resp[LRESP_VALID_BIT] || !timed_resp[LRESP_BUSY_BIT])
      error($sformatf(
            "LOGICAL_RESP read with AR %0d cycles before the valid cycle, k = %0d: %h, expected busy",
            valid_from - ar_cycle,
            taken - tlast,
            timed_resp
            ));
  end
  release_egress();
endtask

task automatic test_logical_meets_commit();
  int flipped = 0;
  configure(0, 1, 1, 3);
  wait_ready();
  run_patch(0, 4, 0);
  drain();
  egress_hold = 1;
  for (int pass = 0; pass < 2; pass++)
    for (int offset = -5; offset <= 4; offset++) logical_probe(offset, pass == 0, flipped);
  egress_hold = 0;
  write_reg(REG_IRQ_ENABLE, 0);
  if (flipped != 20)
    error($sformatf("only %0d of 20 windows flipped the parity of their round", flipped));
  $display(
      "FIGURE logical requests around a commit 20, parity flipped by the window %0d, reads busy %0d, valid %0d",
      flipped, logical_reads_checked[0], logical_reads_checked[1]);
  if (logical_reads_checked[0] != 10 || logical_reads_checked[1] != 10)
    error("a LOGICAL_RESP read missed its cycle");
  run_patch(0, 3, 1, 0, 0);
  drain();
endtask

// FRAME_CLEAR AGAINST A FRAME_DATA READ

// A read with its AR handshake in cycle A returns the cleared word when A >= H + 2 and the word
// before the clear when A <= H + 1. Each probe starts from a frame loaded by a committed window.
task automatic frame_clear_read_probe(rk_sweep sweep, int offset);
  bit [31:0] loaded;
  bit [31:0] cleared;
  bit [31:0] data;
  longint at;
  longint taken;
  longint ar_cycle;
  int f = -1;
  int w = -1;
  int stated;
  int outcome;

  // Load the frame
  send_and_wait(corner_round(0));
  drain();
  for (int k = 0; k < NUM_TYPES * FRAME_WORDS && f < 0; k++) begin
    int select = (k / FRAME_WORDS + offset + 3) % NUM_TYPES;
    if (model.frame_word(0, select, k % FRAME_WORDS) != 0) begin
      f = select;
      w = k % FRAME_WORDS;
    end
  end
  if (f < 0) begin
    error($sformatf("offset %0d: the frame of patch 0 holds no set bit to clear", offset));
    return;
  end
  loaded = model.frame_word(0, f, w);
  write_reg(REG_FRAME_ADDR, frame_addr_word(0, f, w));

  // Clear and read
  at = cycle + 10;
  fork
    axil_write_at(REG_FRAME_CLEAR, 32'b0001, at + offset, taken, 1);
    read_reg_at(REG_FRAME_DATA, at, data, ar_cycle);
  join
  check_read_valid("FRAME_DATA", REG_FRAME_DATA, ar_cycle);
  wait_cycles(4);
  cleared = model.frame_word(0, f, w);
  if (cleared != 0)
    error($sformatf("the model holds %08h in frame %0d word %0d after the clear", cleared, f, w));

  stated = stated_outcome(taken - ar_cycle, -2, -1);
  outcome = (data == cleared) ? 1 : (data == loaded) ? 0 : -1;
  if (outcome < 0 || outcome != stated)
    error($sformatf(
          "FRAME_DATA of frame %0d word %0d with AR in H%s%0d reads %08h, expected %08h",
          f,
          w,
          (ar_cycle >= taken) ? "+" : "-",
          (ar_cycle >= taken) ? ar_cycle - taken : taken - ar_cycle,
          data,
          (stated == 1) ? cleared : loaded
          ));
  sweep.add(int'(taken - ar_cycle), outcome, stated);
endtask

task automatic test_frame_clear_meets_read();
  rk_sweep sweep = new("frame clear against a frame read");
  configure(0, 1, 1, 3);
  wait_ready();
  run_patch(0, 4, 0);
  drain();
  for (int pass = 0; pass < 2; pass++)
    for (int offset = -3; offset <= 1; offset++) frame_clear_read_probe(sweep, offset);
  judge_sweep(sweep);
  run_patch(0, 3, 1, 0, 0);
  drain();
  check_frames("after the sweep");
endtask

// FRAME_CLEAR AGAINST A WAITING LOGICAL REQUEST

// A Z-basis request for round r waits for the Z lane window of r, whose X error on data (0, 0)
// flips the parity of r. FRAME_CLEAR is placed at H - T from -3 to 2, T being the granted TLAST of
// that window. The response is taken after the clear when H <= T - 1, where the packet survives
// only for H <= T - 2, and before it when H >= T. Each probe starts from a cleared frame, and with
// prior set one more window has flipped an earlier round, so that every offset is told apart in
// one of the two passes.
int clear_logical_cases;

task automatic frame_clear_logical_probe(rk_sweep sweep, int offset, bit prior);
  bit found;
  bit [31:0] resp;
  bit result;
  bit invalid;
  bit expired;
  bit raw = test_rng.below(2);
  bit after_clear;
  bit before_clear;
  bit stated_result;
  longint grant;
  longint request_taken;
  longint taken;
  longint tlast;
  longint valid_from;
  bit [15:0] round;
  int stated;
  int outcome;

  // Known state
  write_reg(REG_FRAME_CLEAR, 32'b0001);
  wait_cycles(10);
  if (prior) begin
    plants[0].inject_x[plants[0].round] = 256'(1) << qubit(0, 0);
    send_and_wait(plant_round(0));
    release_egress();
    if (model.history[0][1].parities.size() == 0 || !model.history[0][1].parities[$])
      error($sformatf("offset %0d: the earlier window left no flip in the model", offset));
  end

  // Hold the completing window
  round = plants[0].round;
  plants[0].inject_x[round] = 256'(1) << qubit(0, 0);
  send_and_wait(plant_round(0));
  hold_tlast_of(0, 1, found);
  if (!found) return;
  grant = cycle + 16;
  egress_grant_cycle = grant;
  axil_write_at(REG_LOGICAL_REQ, logical_word(0, 0, raw, round), grant - 12, request_taken, 1);
  axil_write_at(REG_FRAME_CLEAR, 32'b0001, grant + offset, taken, 1);
  while (cycle < grant + 4) @(negedge clk);
  poll_logical(resp);
  tlast = granted_tlast(0, 1, grant);

  // Expected by the rule
  after_clear = (taken - tlast <= -2) ? !raw : raw;
  before_clear = raw ^ prior ^ 1'b1;
  stated = stated_outcome(taken - tlast, -1, 0);
  stated_result = (stated == 1) ? after_clear : before_clear;
  if (!model.logical_response(result, invalid, expired, valid_from)) begin
    error($sformatf("the model has not answered the request for round %0d", round));
    release_egress();
    return;
  end
  if (result != stated_result)
    error($sformatf(
          "FRAME_CLEAR at H - T = %0d: the model answers %0d, the rule gives %0d",
          taken - tlast,
          result,
          stated_result
          ));
  if (resp[LRESP_RESULT_BIT] != stated_result || resp[LRESP_INVALID_BIT] ||
      resp[LRESP_EXPIRED_BIT] || resp[LRESP_BUSY_BIT] || resp[LRESP_RESULT_BIT] != result)
    error($sformatf(
          "FRAME_CLEAR at H - T = %0d, earlier flip %0d, raw %0d: response %h, expected result %0d invalid 0 expired 0",
          taken - tlast,
          prior,
          raw,
          resp,
          stated_result
          ));
  clear_logical_cases++;

  // Only offsets whose two orders give different results enter the sweep
  if (after_clear != before_clear) begin
    outcome = (resp[LRESP_RESULT_BIT] == after_clear) ? 1 : 0;
    sweep.add(int'(taken - tlast), outcome, stated);
  end
  release_egress();
endtask

task automatic test_frame_clear_meets_logical();
  rk_sweep sweep = new("frame clear against a waiting logical request");
  configure(0, 1, 1, 3);
  wait_ready();
  run_patch(0, 4, 0);
  drain();
  egress_hold = 1;
  for (int pass = 0; pass < 2; pass++)
    for (int offset = -3; offset <= 2; offset++) frame_clear_logical_probe(sweep, offset, pass == 1);
  egress_hold = 0;
  judge_sweep(sweep);
  $display("FIGURE frame clears around a waiting logical request %0d, told apart %0d",
           clear_logical_cases, sweep.offsets.size());
  if (clear_logical_cases != 12) error("a probe did not finish");
  run_patch(0, 3, 1, 0, 0);
  drain();
  check_frames("after the sweep");
endtask

// HELD WINDOWS

// The waiting count is the length of the lane's stamp list in the power controller, less the entry
// of the engine's own window. It is compared with the model every cycle. The design may take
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
      queued = (s == 0) ? int'(dut.u_power.used_r[0]) - int'(|dut.u_power.engine_r[0]) :
          int'(dut.u_power.used_r[1]) - int'(|dut.u_power.engine_r[1]);
      bound = model.held_windows(s, cycle);
      n = held_model[s].size();
      held_design[s].push_back(queued);
      held_model[s].push_back(bound);
      for (int k = 1; k <= 2 && k <= n; k++)
      if (held_model[s][n-k] > bound) bound = held_model[s][n-k];
      if (queued > bound && held_limit_errors++ < 8)
        error($sformatf(
              "cycle %0d lane %0d: %0d windows listed behind the engine, but only %0d closed and waiting",
              cycle,
              s,
              queued,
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

// DISCARD BEHIND A HEAVY WINDOW

// Patch 0 (d = 15, no predecoder) closes the heavy window of the budget tests, and the packet right
// behind its closing round skips a round of patch 1 (d = 3, no predecoder), whose stream has closed
// no window yet. The gap discards that stream, so a discard of patch 1 waits in the X lane while
// the heavy window is in the engine.
task automatic discard_behind_heavy_pass(int plaquettes, output longint heavy_close,
                                         output longint discard_close);
  rk_syn_packet closing;
  rk_syn_packet gap;
  plants[1].set_distance(3);
  fork
    heavy_stream_start(plaquettes, closing);
    quiet_stream_start();
  join
  void'(plants[1].next_round());
  gap = plant_round(1);
  offer(closing);
  offer(gap);
  wait_accepted_packet(closing);
  wait_accepted_packet(gap);
  heavy_close   = closing.accept_cycle;
  discard_close = gap.accept_cycle;
  $display("FIGURE discard_behind_heavy: heavy close %0d, discard close %0d", heavy_close,
           discard_close);
  fork
    run_patch(0, 2, 1, ROUND_CYCLES, 0);
    run_patch(1, 3, 1, ROUND_CYCLES, 0);
  join
  drain();
endtask

// The heavy window must commit within the least formula that the ports give without the discard.
// The case is built only when the discard closed while the heavy window was counting and the
// formula with the discard counted from its close falls below the calibrated count.
task automatic check_discard_behind_heavy(longint heavy_close, longint discard_close, int count,
                                          int budget);
  int w = engine_window_closed_at(0, heavy_close);
  int u = update_closed_at(0, 0, heavy_close);
  int discard = update_after(1, 0, discard_close);
  engine_window_t heavy;
  longint least;
  longint with_discard;
  if (w < 0 || u < 0 || discard < 0) begin
    error($sformatf(
          "discard_behind_heavy: engine window %0d, heavy update %0d, discard update %0d not found",
          w,
          u,
          discard
          ));
    return;
  end
  heavy = engine_windows[0][w];
  least = least_port_limit(0, heavy, frame_check.cycle_log[0][0][u]);
  with_discard = discard_close - heavy_close - heavy.budget;
  if (with_discard > 0) with_discard = 0;
  with_discard += heavy.deadline - (heavy.start - heavy.close) - 80;
  $display(
      "FIGURE discard_behind_heavy: heavy window started %0d counted %0d to %0d, status %0d, least formula without the discard %0d, with it %0d",
      heavy.start, heavy.count, heavy.finish, frame_check.status_log[0][0][u], least, with_discard);
  $display("FIGURE discard_behind_heavy: discard header %0d, heavy update TLAST %0d",
           port_updates[discard].header, frame_check.cycle_log[0][0][u]);

  if (port_updates[discard].status != STATUS_DISCARDED)
    error($sformatf(
          "discard_behind_heavy: the X update of patch 1 after the gap has status %0d",
          port_updates[discard].status
          ));
  if (discard_close + 5 >= heavy.finish || discard_close < heavy.close)
    error($sformatf(
          "discard_behind_heavy: case not built, the discard closed at %0d outside the count of the heavy window (%0d to %0d)",
          discard_close,
          heavy.start,
          heavy.finish
          ));
  if (with_discard >= count || least < count)
    error($sformatf(
          "discard_behind_heavy: case not built, count %0d against the formula %0d without the discard and %0d with it",
          count,
          least,
          with_discard
          ));
  if (frame_check.status_log[0][0][u] != STATUS_OK)
    error($sformatf(
          "discard_behind_heavy: the heavy window failed at count %0d with the discard behind it, while the formula without the discard is %0d",
          heavy.count,
          least
          ));
endtask

task automatic test_discard_behind_heavy();
  int plaquettes = 40;
  int count;
  int age;
  longint heavy_close;
  longint discard_close;
  bit [31:0] budget;
  void'($value$plusargs("HEAVY=%d", plaquettes));
  configure(0, 1, 0, 15, 0);
  configure(1, 1, 0, 3, 0);
  budget_setup();
  read_reg(REG_BUDGET_X, budget);

  discard_behind_heavy_pass(plaquettes, heavy_close, discard_close);
  heavy_figures("discard_behind_heavy", heavy_close, count, age);

  // The formula without the discard lies half a budget above the count
  set_deadline("discard_behind_heavy", count + budget / 2 + age + 80);

  discard_behind_heavy_pass(plaquettes, heavy_close, discard_close);
  check_discard_behind_heavy(heavy_close, discard_close, count, budget);
  check_failures_against_limit();
endtask

// CONFIGURATION WRITES THAT MEET

task automatic expect_active(int p);
  expect_reg(REG_PATCH_ACTIVE + 12'(4 * p), model.cfg_active[p].pack(), 32'hFFF);
endtask

// The dropped-packet counter against the model, and its interrupt bit, which is then cleared.
task automatic expect_drops(string where, longint dropped_before);
  bit [31:0] value;
  read_reg(REG_CNT_DROPPED_PACKETS, value);
  if (value != 32'(model.cnt_dropped))
    error($sformatf("%s: %0d dropped packets, expected %0d", where, value, model.cnt_dropped));
  read_reg(REG_IRQ_STATUS, value);
  if (value[IRQ_DROPPED_PACKET] != (model.cnt_dropped != dropped_before))
    error($sformatf(
          "%s: dropped-packet bit %0d after %0d drops",
          where,
          value[IRQ_DROPPED_PACKET],
          model.cnt_dropped - dropped_before
          ));
  write_reg(REG_IRQ_STATUS, 32'(1) << IRQ_DROPPED_PACKET);
endtask

// The model must see the case that the test builds, so a model that strays from the
// specification is caught here rather than agreed with.
function automatic void expect_model_drops(string where, longint dropped_before, int drops);
  if (model.cnt_dropped - dropped_before != drops)
    error($sformatf(
          "%s: the model dropped %0d packets, the case needs %0d",
          where,
          model.cnt_dropped - dropped_before,
          drops
          ));
endfunction

function automatic void expect_model_job(string where, int p, bit flush, bit top_open,
                                         int distance);
  rk_job job;
  if (!model.has_job(p, 0)) begin
    error($sformatf("%s: the model closed no window", where));
    return;
  end
  job = model.jobs[p][0][$];
  if (job.flush != flush || job.top_open != top_open || job.distance != distance)
    error($sformatf(
          "%s: the model closed a window with flush %0d, open top %0d, d = %0d, the case needs %0d, %0d, %0d",
          where,
          job.flush,
          job.top_open,
          job.distance,
          flush,
          top_open,
          distance
          ));
endfunction

// Offers packets at once to an idle ingress, the first beat presented in cycle at. The ingress may
// take one wake cycle, so the first beat handshake comes in that cycle or the next.
task automatic offer_at(rk_syn_packet packets[$], longint at);
  @(negedge clk);
  if (cycle >= at) error($sformatf("no time left to offer a packet at cycle %0d", at));
  while (cycle < at - 1) @(negedge clk);
  #1;
  foreach (packets[k]) offer(packets[k]);
  foreach (packets[k]) while (packets[k].accept_cycle == 0) @(negedge clk);
  if (packets[0].first_cycle != at && packets[0].first_cycle != at + 1)
    error(
        $sformatf(
        "packet presented in cycle %0d had its first beat taken in %0d", at, packets[0].first_cycle
        ));
endtask

// A PATCH_CFG write with its AW and W handshake in cycle H = F + offset, F being the first beat
// handshake of the first packet. The packets go out back to back. Returns H - F.
task automatic cfg_write_before_packet(int p, bit [31:0] value, rk_syn_packet packets[$],
                                       int offset, output longint placed);
  longint start;
  longint taken;
  @(negedge clk);
  start = cycle + 16;
  fork
    axil_write_at(REG_PATCH_CFG + 12'(4 * p), value, start + offset, taken, 1);
    offer_at(packets, start);
  join
  placed = taken - packets[0].first_cycle;
  $display("[%0d] PATCH_CFG %0d = %03h at H = F%0d, first beat %0d, TLAST %0d", cycle, p,
           value[11:0], placed, packets[0].first_cycle, packets[0].accept_cycle);
  if ((offset <= -6) ? placed > -6 : placed < -3)
    error($sformatf("PATCH_CFG write aimed at F%0d came at F%0d", offset, placed));
endtask

function automatic rk_syn_packet round_at(int p, int d, bit quiet = 0, bit final_round = 0);
  plants[p].set_distance(d);
  return plants[p].next_round(quiet, final_round);
endfunction

// Window rounds of an open stream up to the round that closes the next window.
task automatic stream_to_close(int p, int rounds_before = 0);
  repeat (rounds_before) begin
    send_round(p);
    wait_cycles(ROUND_CYCLES);
  end
  advance_to_close(p);
endtask

// The closing round of a window with a disable pending, or a final round with a disable pending,
// is followed back to back by three more rounds of the patch. The flush window closes with the old
// configuration and the three rounds are dropped. A later enable is in force for the next stream.
task automatic disable_meets_close_pass(int p, bit final_close);
  rk_syn_packet packets[$];
  longint dropped_before;
  string name = final_close ? "final round, disable pending" : "window close, disable pending";
  write_reg(REG_IRQ_STATUS, 32'hFF);
  send_round(p, 1);
  wait_cycles(ROUND_CYCLES);
  stream_to_close(p, 3);
  configure(p, 0, 0, 3);
  wait_cycles(ROUND_CYCLES);
  dropped_before = model.cnt_dropped;

  // A measurement error in the closing round tells the open top from a closed one
  plants[p].inject_meas[0][plants[p].round] = 128'(1) << stab(1, 1);
  packets.push_back(round_at(p, 3, 0, final_close));
  repeat (3) packets.push_back(round_at(p, 3));
  foreach (packets[k]) offer(packets[k]);
  while (packets[0].accept_cycle == 0) @(negedge clk);
  expect_model_job(name, p, 1, !final_close, 3);
  foreach (packets[k]) while (packets[k].accept_cycle == 0) @(negedge clk);
  $display("[%0d] %s: closing TLAST %0d, next first beat %0d", cycle, name,
           packets[0].accept_cycle, packets[1].first_cycle);
  if (packets[1].first_cycle != packets[0].accept_cycle + 1)
    error($sformatf(
          "%s: the next packet's first beat came %0d cycles after the closing TLAST, not 1",
          name,
          packets[1].first_cycle - packets[0].accept_cycle
          ));
  expect_model_drops(name, dropped_before, 3);
  drain(30_000);
  expect_drops(name, dropped_before);
  expect_active(p);

  // Enable again, well before the next stream
  configure(p, 1, 0, 3);
  wait_cycles(20);
  expect_active(p);
  dropped_before = model.cnt_dropped;
  run_patch(p, 14, 1, 0, 1);
  expect_model_drops({name, ", stream after the enable"}, dropped_before, 0);
  drain(30_000);
  expect_drops({name, ", stream after the enable"}, dropped_before);
endtask

// A reset between the two cases keeps the second one apart from whatever the first one left.
task automatic test_disable_then_packet();
  configure(0, 1, 0, 3);
  wait_ready();
  set_noise(0, 0.005, 0.005);
  disable_meets_close_pass(0, 0);
  apply_reset();
  configure(0, 1, 0, 3);
  wait_ready();
  disable_meets_close_pass(0, 1);
endtask

// Writes to an idle patch placed against the first beat F of its next packet. H = F - 7 is in
// force for the packet and H = F - 2 is not. A write that a dropped packet did not see is in force
// for a next packet from T + 3 on and not for one at T + 1, T being the dropped packet's TLAST.
// The writes are aimed one cycle later than that, because the ingress takes a cycle to wake from
// idle. Without that cycle they land at F - 6 and F - 1, which are stated the same way.
task automatic test_cfg_before_first_packet();
  rk_syn_packet packets[$];
  longint placed;
  longint dropped_before;
  wait_ready();
  set_noise(0, 0.003, 0.003);

  // Enable at F - 7: the packet opens the stream
  dropped_before = model.cnt_dropped;
  packets = '{round_at(0, 5, 1)};
  cfg_write_before_packet(0, cfg_word(1, 0, 5), packets, -6, placed);
  expect_model_drops("enable at F - 7", dropped_before, 0);
  expect_active(0);
  run_patch(0, 16, 1, 0, 0);
  drain(30_000);
  expect_drops("enable at F - 7", dropped_before);

  // Disable at F - 2: the packet opens the stream, the first close is a flush window, later
  // rounds are dropped
  dropped_before = model.cnt_dropped;
  packets = '{round_at(0, 5, 1)};
  cfg_write_before_packet(0, cfg_word(0, 0, 5), packets, -1, placed);
  expect_model_drops("disable at F - 2", dropped_before, 0);
  expect_active(0);
  wait_cycles(ROUND_CYCLES);
  stream_to_close(0);
  send_and_wait(plant_round(0));
  expect_model_job("disable at F - 2", 0, 1, 1, 5);
  wait_cycles(ROUND_CYCLES);
  run_patch(0, 3, 0, 0, 0);
  expect_model_drops("disable at F - 2", dropped_before, 3);
  drain(30_000);
  expect_drops("disable at F - 2", dropped_before);
  expect_active(0);

  // Enable at F - 2 on a disabled patch: the packet is dropped, and the next one at T + 3 opens
  dropped_before = model.cnt_dropped;
  packets = '{round_at(0, 5, 1)};
  cfg_write_before_packet(0, cfg_word(1, 0, 5), packets, -1, placed);
  expect_model_drops("enable at F - 2", dropped_before, 1);
  begin
    rk_syn_packet next[$] = '{round_at(0, 5, 1)};
    offer_at(next, packets[0].accept_cycle + 3);
  end
  expect_model_drops("enable at F - 2, next packet at T + 3", dropped_before, 1);
  expect_active(0);
  run_patch(0, 12, 1, ROUND_CYCLES, 0);
  drain(30_000);
  expect_drops("enable at F - 2, next packet at T + 3", dropped_before);

  // The same with the next packet at T + 1, which is dropped too
  configure(0, 0, 0, 5);
  wait_cycles(20);
  dropped_before = model.cnt_dropped;
  packets = '{round_at(0, 5, 1), round_at(0, 5, 1)};
  cfg_write_before_packet(0, cfg_word(1, 0, 5), packets, -1, placed);
  if (packets[1].first_cycle != packets[0].accept_cycle + 1)
    error($sformatf(
          "enable at F - 2: the next packet came at T + %0d, not T + 1",
          packets[1].first_cycle - packets[0].accept_cycle
          ));
  expect_model_drops("enable at F - 2, next packet at T + 1", dropped_before, 2);
  begin
    rk_syn_packet next[$] = '{round_at(0, 5, 1)};
    offer_at(next, packets[1].accept_cycle + 3);
  end
  expect_model_drops("enable at F - 2, third packet", dropped_before, 2);
  run_patch(0, 12, 1, ROUND_CYCLES, 0);
  drain(30_000);
  expect_drops("enable at F - 2, next packet at T + 1", dropped_before);

  // Distance 5 to 7 at F - 7: the packet is the reference at d = 7
  packets = '{round_at(0, 7, 1)};
  cfg_write_before_packet(0, cfg_word(1, 0, 7), packets, -6, placed);
  expect_active(0);
  run_patch(0, 20, 1, ROUND_CYCLES, 0);
  drain(30_000);

  // Distance 7 to 3 at F - 2: the stream opens at d = 7 and its first close is a flush window
  packets = '{round_at(0, 7, 1)};
  cfg_write_before_packet(0, cfg_word(1, 0, 3), packets, -1, placed);
  expect_active(0);
  wait_cycles(ROUND_CYCLES);
  stream_to_close(0);
  send_and_wait(plant_round(0));
  expect_model_job("distance at F - 2", 0, 1, 1, 7);
  wait_cycles(ROUND_CYCLES);
  expect_active(0);
  run_patch(0, 10, 1, 0, 0);
  drain(30_000);

  // Single-round mode at F - 2: the first close of the windowed stream is a mode-change flush
  packets = '{round_at(0, 3, 1)};
  cfg_write_before_packet(0, cfg_word(1, 1, 3), packets, -1, placed);
  expect_active(0);
  wait_cycles(ROUND_CYCLES);
  stream_to_close(0);
  send_and_wait(plant_round(0));
  expect_model_job("single-round mode at F - 2", 0, 1, 1, 3);
  wait_cycles(ROUND_CYCLES);
  expect_active(0);
  run_patch(0, 8, 1, 0, 0);
  drain(30_000);

  // Windowed mode again at F - 7: the first packet's stream is windowed
  packets = '{round_at(0, 3, 1)};
  cfg_write_before_packet(0, cfg_word(1, 0, 3), packets, -6, placed);
  expect_active(0);
  run_patch(0, 10, 1, ROUND_CYCLES, 0);
  drain(30_000);
  if (model.idle_free_placements != 0)
    error($sformatf("%0d writes fell where the order is free", model.idle_free_placements));
endtask

// A pending change whose flush window a final round closes. The final round decides, so the window
// has a closed top and the old configuration. A measurement error in the final round goes to the
// open top of a flush window but across the lattice under a closed top.
task automatic final_meets_change_pass(string name, bit [31:0] change, int meas_i, int meas_j,
                                       bit at_close);
  int d = model.cfg_active[0].distance;
  send_round(0, 1);
  wait_cycles(ROUND_CYCLES);
  stream_to_close(0, 2);
  send_round(0);
  wait_cycles(ROUND_CYCLES);
  send_round(0);
  wait_cycles(ROUND_CYCLES);
  write_reg(REG_PATCH_CFG, change);
  if (at_close) advance_to_close(0);
  plants[0].inject_meas[0][plants[0].round] = 128'(1) << stab(meas_i, meas_j);
  send_and_wait(plant_round(0, 1));
  expect_model_job(name, 0, 1, 0, d);
  drain(30_000);
  expect_active(0);
endtask

task automatic test_final_meets_pending_change();
  configure(0, 1, 0, 7);
  wait_ready();
  set_noise(0, 0.003, 0.003);
  final_meets_change_pass("distance 7 to 5, final round closes the window", cfg_word(1, 0, 5), 4, 4,
                          1);
  run_patch(0, 14, 1, 0, 1);
  drain(30_000);
  final_meets_change_pass("distance 5 to 7, final round inside the window", cfg_word(1, 0, 7), 2, 2,
                          0);
  run_patch(0, 20, 1, 0, 1);
  drain(30_000);
  final_meets_change_pass("single-round mode, final round closes the window", cfg_word(1, 1, 7), 4,
                          4, 1);
  run_patch(0, 6, 1, 0, 1);
  drain(30_000);
endtask

// Two PATCH_CFG writes before one close. Only the last one counts against the configuration in
// force, so a write that restores it leaves a normal close, and a mode change with a distance
// change follows the rules of a distance change.
task automatic two_writes_pass(string name, bit [31:0] first, bit [31:0] second, bit flush,
                               bit top_open, int distance);
  stream_to_close(0, 2);
  write_reg(REG_PATCH_CFG, first);
  write_reg(REG_PATCH_CFG, second);
  wait_cycles(ROUND_CYCLES - 40);
  send_and_wait(plant_round(0));
  expect_model_job(name, 0, flush, top_open, distance);
  wait_cycles(ROUND_CYCLES);
  expect_active(0);
  repeat (3) begin
    send_round(0);
    wait_cycles(ROUND_CYCLES);
  end
endtask

task automatic test_two_cfg_writes_one_close();
  configure(0, 1, 0, 5);
  wait_ready();
  set_noise(0, 0.003, 0.003);
  run_patch(0, 12, 0);
  two_writes_pass("distance written and restored", cfg_word(1, 0, 7), cfg_word(1, 0, 5), 0, 1, 5);
  two_writes_pass("mode written and restored", cfg_word(1, 1, 5), cfg_word(1, 0, 5), 0, 1, 5);
  two_writes_pass("configuration in force", cfg_word(1, 0, 5), cfg_word(1, 0, 5), 0, 1, 5);
  two_writes_pass("enable cleared and set", cfg_word(0, 0, 5), cfg_word(1, 0, 5, 1), 0, 1, 5);
  two_writes_pass("distance then mode alone", cfg_word(1, 0, 7), cfg_word(1, 1, 5), 1, 1, 5);
  run_patch(0, 6, 0, 0, 0);
  two_writes_pass("mode back with a distance change", cfg_word(1, 1, 3), cfg_word(1, 0, 7), 1, 0,
                  5);
  run_patch(0, 16, 0, 0, 0);
  two_writes_pass("mode and distance in one write", cfg_word(1, 1, 5), cfg_word(1, 1, 5), 1, 1, 7);
  run_patch(0, 8, 1, 0, 0);
  drain(30_000);
endtask

// A gap discards the stream while a distance change, a predecoder change and sixteen weight updates
// are pending. The discard is no close for them: the new stream opens with the old configuration,
// the pending buffer stays full, and everything takes effect at the new stream's first close.
task automatic test_discard_keeps_pending();
  int resp;
  configure(0, 1, 0, 5);
  wait_ready();
  set_noise(0, 0.003, 0.003);
  run_patch(0, 14, 0);
  wait_cycles(ROUND_CYCLES);
  write_random_weights(0, 5, 16);
  configure(0, 1, 0, 7, 1, 1);
  void'(plants[0].next_round());
  send_round(0);
  wait_cycles(ROUND_CYCLES);
  expect_active(0);
  axil_write(REG_WEIGHT_CMD, weight_word(0, 0, 0, qubit(1, 1), 5), resp);
  if (resp != RESP_SLVERR)
    error($sformatf("17th weight update after the discard answered %0d", resp));
  write_reg(REG_STATUS, 32'h100);
  write_reg(REG_IRQ_STATUS, 32'hFF);

  // The new stream is at d = 5, and its first close is the flush window of the distance change
  stream_to_close(0, 1);
  expect_active(0);
  send_and_wait(plant_round(0));
  expect_model_job("first close after the discard", 0, 1, 1, 5);
  wait_cycles(ROUND_CYCLES);
  expect_active(0);
  write_random_weights(0, 7, 16);
  run_patch(0, 20, 1, 0, 0);
  drain(30_000);
endtask

// DEADLINE AGAINST AN UPDATE PACKET

// A window waits at egress with its TLAST word, which is granted in cycle T at a latency of
// GRANT_LATENCY. DEADLINE moves from one side of that latency to the other with its handshake in
// cycle H. The value is used from H + 2, so the window is judged by the new value when H <= T - 2.
// Outcome 1 means that the new value was used.
task automatic deadline_probe(rk_sweep sweep, int offset, int old_deadline, int new_deadline);
  bit found;
  longint close;
  longint grant;
  longint taken;
  longint tlast;
  longint armed;
  longint rise;
  bit [31:0] count_before;
  bit [31:0] count_after;
  bit late;
  bit late_expected;
  int s;
  write_reg(REG_DEADLINE, old_deadline);
  send_and_wait(plant_round(0));
  hold_tlast_of(0, -1, found);
  if (!found) return;
  s = egress_header[26];
  close = model.peek_job(0, s).close_cycle;
  grant = close + GRANT_LATENCY;
  read_reg(REG_CNT_LATE_WINDOWS, count_before);
  arm_irq(IRQ_LATE_WINDOW, armed);
  @(negedge clk);
  if (cycle + 2 > grant + offset) begin
    error($sformatf("no time left to place the deadline write at offset %0d", offset));
    release_egress();
    return;
  end
  egress_grant_cycle = grant;
  axil_write_at(REG_DEADLINE, new_deadline, grant + offset, taken, 1);
  while (cycle < grant + 30) @(negedge clk);
  tlast = granted_tlast(0, s, grant);
  read_reg(REG_CNT_LATE_WINDOWS, count_after);
  rise = irq_rise_after(armed);

  late_expected = tlast - close > frame_check.deadline_at(tlast);
  late = count_after != count_before;
  if (count_after - count_before > 1)
    error($sformatf(
          "deadline at offset %0d: %0d late windows from one packet",
          offset,
          count_after - count_before
          ));
  if (late != late_expected)
    error($sformatf(
          "DEADLINE %0d to %0d at H = T%0d: latency %0d counted %s, expected %s",
          old_deadline,
          new_deadline,
          taken - tlast,
          tlast - close,
          late ? "late" : "on time",
          late_expected ? "late" : "on time"
          ));
  if (late_expected) check_irq_rise("late window", rise, tlast + 3);
  else if (rise >= 0)
    error($sformatf(
          "deadline at offset %0d: late-window bit set in cycle %0d for a window on time",
          offset,
          rise
          ));
  sweep.add(offset, (late == (GRANT_LATENCY > new_deadline)) ? 1 : 0, stated_outcome(
            taken - tlast, -2, -1));
  release_egress();
endtask

task automatic test_deadline_write_meets_tlast();
  rk_sweep later = new("DEADLINE lowered below the latency");
  rk_sweep earlier = new("DEADLINE raised above the latency");
  configure(0, 1, 1, 3);
  wait_ready();
  run_patch(0, 3, 0);
  drain();
  egress_hold = 1;
  for (int offset = -5; offset <= 2; offset++) begin
    deadline_probe(later, offset, GRANT_LATENCY + 100, GRANT_LATENCY - 100);
    deadline_probe(earlier, offset, GRANT_LATENCY - 100, GRANT_LATENCY + 100);
  end
  egress_hold = 0;
  judge_sweep(later);
  judge_sweep(earlier);
  write_reg(REG_IRQ_ENABLE, 0);
  write_reg(REG_DEADLINE, 1440);
  run_patch(0, 3, 1, 0, 0);
  drain();
endtask

// INTERRUPT CLEAR AGAINST AN EVENT

// A W1C of the late-window bit is placed at an offset H - T from the granted TLAST T of a late
// update packet. The bit is set in T + 3, so the clear keeps it when T >= H - 1 and takes it when
// T <= H - 2. With only that bit enabled, o_irq rises in T + 3 either way.
task automatic irq_clear_probe(rk_sweep sweep, int offset);
  bit found;
  longint grant;
  longint taken;
  longint tlast;
  longint armed;
  bit [31:0] value;
  int s;
  send_and_wait(plant_round(0));
  hold_tlast_of(0, -1, found);
  if (!found) return;
  s = egress_header[26];
  arm_irq(LATE_WINDOW_BIT, armed);
  grant = cycle + 8;
  egress_grant_cycle = grant;
  axil_write_at(REG_IRQ_STATUS, 32'(1) << LATE_WINDOW_BIT, grant + offset, taken);
  while (cycle < grant + 30) @(negedge clk);
  tlast = granted_tlast(0, s, grant);
  check_irq_rise($sformatf("late window, W1C at H - T = %0d", taken - tlast), irq_rise_after(armed),
                 tlast + 3);
  read_reg(REG_IRQ_STATUS, value);
  sweep.add(offset, value[LATE_WINDOW_BIT], stated_outcome(taken - tlast, 1, 2));
  release_egress();
endtask

// A refused WEIGHT_CMD with STATUS read at H + read_offset. The weight error is set in the cycle X
// in which o_axil_bvalid rises, so the read returns it when its AR handshake is in X - 1 or later,
// and o_irq rises in X with only that bit enabled. A W1C of STATUS follows at once, with a read
// at H + clear_offset of its own.
task automatic weight_error_probe(string name, bit [31:0] command, int read_offset,
                                  int bvalid_first, int bvalid_last, int clear_offset);
  longint armed;
  longint at;
  longint taken;
  longint bvalid_at;
  longint ar_cycle;
  int resp;
  bit [31:0] status;
  write_reg(REG_STATUS, 32'h100);
  arm_irq(WEIGHT_ERROR_BIT, armed);
  @(negedge clk);
  at = cycle + 4;
  fork
    place_write(REG_WEIGHT_CMD, command, at, taken, bvalid_at, resp);
    read_reg_at(REG_STATUS, at + read_offset, status, ar_cycle);
  join
  if (resp != RESP_SLVERR) error($sformatf("%s: response %0d, expected SLVERR", name, resp));
  check_bvalid(name, taken, bvalid_at, bvalid_first, bvalid_last);
  check_irq_rise(name, irq_rise_after(armed), bvalid_at);
  if (status[8] != (ar_cycle + 1 >= bvalid_at))
    error($sformatf(
          "%s: STATUS read with AR at H + %0d, o_axil_bvalid from H + %0d, returns weight error %0d",
          name,
          ar_cycle - taken,
          bvalid_at - taken,
          status[8]
          ));
  expect_reg(REG_IRQ_STATUS, 32'(1) << WEIGHT_ERROR_BIT, 32'hFF);

  @(negedge clk);
  at = cycle + 2;
  fork
    place_write(REG_STATUS, 32'h100, at, taken, bvalid_at, resp);
    read_reg_at(REG_STATUS, at + clear_offset, status, ar_cycle);
  join
  if (status[8] != (clear_offset <= 0))
    error($sformatf(
          "%s: STATUS read with AR at H + %0d of its W1C returns weight error %0d",
          name,
          clear_offset,
          status[8]
          ));
  expect_reg(REG_STATUS, 0, 32'h100);
endtask

task automatic test_irq_clear_meets_event();
  rk_sweep late = new("W1C of the late-window bit");
  configure(0, 1, 1, 3);
  wait_ready();
  write_reg(REG_DEADLINE, 20);
  run_patch(0, 3, 0);
  drain();
  egress_hold = 1;
  for (int offset = -2; offset <= 4; offset++) irq_clear_probe(late, offset);
  egress_hold = 0;
  judge_sweep(late);
  write_reg(REG_DEADLINE, 1440);

  // Weight error from a weight of 0, then from a full pending buffer of the idle patch 2
  weight_error_probe("weight 0, STATUS at H + 1", weight_word(0, 0, 0, qubit(1, 1), 0), 1, 2, 2, 0);
  weight_error_probe("weight 0, STATUS at H", weight_word(0, 0, 0, qubit(1, 1), 0), 0, 2, 2, 1);
  for (int k = 0; k < 16; k++) write_reg(REG_WEIGHT_CMD, weight_word(2, 0, 0, qubit(1, 1), 2));
  weight_error_probe("full buffer, STATUS at H + 3", weight_word(2, 0, 0, qubit(2, 2), 3), 3, 4, 5,
                     1);
  weight_error_probe("full buffer, STATUS at H + 2", weight_word(2, 0, 0, qubit(2, 2), 3), 2, 4, 5,
                     1);
  write_reg(REG_IRQ_ENABLE, 0);
  write_reg(REG_IRQ_STATUS, 32'hFF);
  run_patch(0, 2, 1, 0, 0);
  drain();
endtask

// LOGICAL_REQ AGAINST THE PREVIOUS RESPONSE

// The first request waits for the Z lane window of its round, whose TLAST is granted in t, so its
// response is valid from V = t + 4. A second request with the other raw outcome is placed at
// H = V + second_offset, and LOGICAL_RESP is read with its AR handshake at V + read_offset. At
// V - 2 the second request gets SLVERR and the first response stays. At V - 1 it is taken, a read
// at V - 1 still returns the first response, one at V returns busy, and the second response follows.
task automatic spacing_probe(int second_offset, int read_offset);
  bit found;
  bit raw = test_rng.below(2);
  bit [15:0] round = plants[0].round;
  bit first_result;
  bit first_invalid;
  bit first_expired;
  bit taken_second = second_offset >= -1;
  longint grant;
  longint valid_from;
  longint taken;
  longint bvalid_at;
  longint armed;
  longint ar_cycle;
  longint model_valid;
  int resp;
  bit [31:0] timed_resp;
  bit [31:0] expected;
  bit [4:0] compared;
  bit [31:0] final_resp;
  string name = $sformatf("second LOGICAL_REQ at V - %0d", -second_offset);

  plants[0].inject_x[round] = 256'(1) << qubit(0, 0);
  send_and_wait(plant_round(0));
  hold_tlast_of(0, 1, found);
  if (!found) return;
  arm_irq(LOGICAL_DONE_BIT, armed);
  @(negedge clk);
  grant = cycle + 12;
  valid_from = grant + 4;
  egress_grant_cycle = grant;
  place_write(REG_LOGICAL_REQ, logical_word(0, 0, raw, round), grant - 4, taken, bvalid_at, resp);
  check_bvalid("first LOGICAL_REQ", taken, bvalid_at, 3, 3);
  fork
    place_write(REG_LOGICAL_REQ, logical_word(0, 0, !raw, round), valid_from + second_offset, taken,
                bvalid_at, resp);
    read_reg_at(REG_LOGICAL_RESP, valid_from + read_offset, timed_resp, ar_cycle);
    begin
      while (cycle < grant + 1) @(negedge clk);
      if (!model.logical_response(first_result, first_invalid, first_expired, model_valid))
        error($sformatf("%s: the model has not answered the first request", name));
    end
  join
  void'(granted_tlast(0, 1, grant));
  check_irq_rise(name, irq_rise_after(armed), valid_from);

  // Response and its cycle
  if (resp != (taken_second ? RESP_OKAY : RESP_SLVERR))
    error($sformatf("%s: response %0d", name, resp));
  check_bvalid(name, taken, bvalid_at, taken_second ? 3 : 2, taken_second ? 3 : 2);

  // The read placed next to V. A busy read returns 0 in valid, result, invalid and expired.
  expected = '0;
  compared = 5'h1F;
  if (taken_second && ar_cycle >= taken + 1) begin
    expected[LRESP_BUSY_BIT] = 1;
  end else begin
    expected[LRESP_VALID_BIT]   = 1;
    expected[LRESP_RESULT_BIT]  = first_result;
    expected[LRESP_INVALID_BIT] = first_invalid;
    expected[LRESP_EXPIRED_BIT] = first_expired;
  end
  if ((timed_resp[4:0] & compared) != expected[4:0])
    error($sformatf(
          "%s: LOGICAL_RESP read with AR at V %s %0d returns %h, expected %h",
          name,
          (ar_cycle < valid_from) ? "-" : "+",
          (ar_cycle < valid_from) ? valid_from - ar_cycle : ar_cycle - valid_from,
          timed_resp[4:0] & compared,
          expected[4:0]
          ));

  // Well after both, the response of the request that was taken last
  while (cycle < valid_from + 12) @(negedge clk);
  read_reg(REG_LOGICAL_RESP, final_resp);
  if (!final_resp[LRESP_VALID_BIT])
    error($sformatf("%s: LOGICAL_RESP %h not valid", name, final_resp));
  else void'(check_logical_resp(final_resp, name));
  release_egress();
endtask

task automatic test_logical_req_spacing();
  configure(0, 1, 1, 3);
  wait_ready();
  run_patch(0, 4, 0);
  drain();
  egress_hold = 1;
  spacing_probe(-2, -1);
  spacing_probe(-2, 0);
  spacing_probe(-1, -1);
  spacing_probe(-1, 0);
  egress_hold = 0;
  write_reg(REG_IRQ_ENABLE, 0);
  run_patch(0, 3, 1, 0, 0);
  drain();
endtask

// DISPATCH

`RK_TEST("stats_clear_egress", test_stats_clear_egress())
`RK_TEST("stats_clear_lane", test_stats_clear_lane())
`RK_TEST("stats_clear_lost_rounds", test_stats_clear_lost_rounds())
`RK_TEST("frame_clear_meets_commit", test_frame_clear_meets_commit())
`RK_TEST("logical_meets_commit", test_logical_meets_commit())
`RK_TEST("frame_clear_meets_read", test_frame_clear_meets_read())
`RK_TEST("frame_clear_meets_logical", test_frame_clear_meets_logical())
`RK_TEST("held_count", test_held_count())
`RK_TEST("discard_behind_heavy_d15", test_discard_behind_heavy())
`RK_TEST("irq_clear_meets_event", test_irq_clear_meets_event())
`RK_TEST("logical_req_spacing", test_logical_req_spacing())
`RK_TEST("disable_then_packet_d3", test_disable_then_packet())
`RK_TEST("cfg_before_first_packet", test_cfg_before_first_packet())
`RK_TEST("final_meets_pending_change", test_final_meets_pending_change())
`RK_TEST("two_cfg_writes_one_close", test_two_cfg_writes_one_close())
`RK_TEST("discard_keeps_pending", test_discard_keeps_pending())
`RK_TEST("deadline_write_meets_tlast", test_deadline_write_meets_tlast())
