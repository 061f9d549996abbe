// Unit testbench of the power and deadline controller.
module tb_power_ctrl
  import rk_pkg::*;
#(
    parameter bit LONG_WAITS = 1'b0,  // only the cases with waits and stamp distances past 2^15
    parameter bit WRAP_MARKS = 1'b0,  // with LONG_WAITS, only the cases of R6-1 and R6-2
    parameter bit CLOSE_ORDER = 1'b0,  // closes offered out of stamp order
    parameter bit COUNT_CARRY = 1'b0,  // the count started below 2^32 and 2^33
    parameter bit PAST_LIMIT = 1'b0  // only the windows listed across the stamp limit, no model
);

  int seed = 11;  // +seed=N overrides
  localparam int WATCHDOG =
      PAST_LIMIT ? 100_000 : (LONG_WAITS || COUNT_CARRY) ? 4_000_000 : 2_000_000;
  localparam int ERROR_LIMIT = (LONG_WAITS || CLOSE_ORDER || COUNT_CARRY || PAST_LIMIT) ? 200 : 10;
  localparam int JOBS = 2000;  // per lane
  localparam int IO_RESERVE = 80;
  localparam int BEHIND = 7;  // waiting windows that the limit counts
  localparam int LIST_DELAY = 4;  // list inputs to the limit that the count is compared with
  localparam int FIRST_LIMIT = 4;  // cycles from the job start to the first limit
  localparam int STAMP_DEPTH = 13;
  localparam int CHARGE_NUM = 45;  // cycles per touched entry, times 16
  localparam int CHARGE_DEN = 16;
  localparam int LIMIT_MAX = 65535;  // the limit of the windows behind is held here
  localparam int NO_LIMIT = 1 << 30;  // no window behind
  localparam int SPAN_16 = 1 << 16;  // where a 16-bit stamp would wrap
  localparam longint CARRY = 64'd1 << 32;  // the count's low bits wrap
  localparam longint COUNT_WRAP = 64'd1 << 33;  // the whole count wraps

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // DUT
  logic [NUM_UNITS-1:0] busy = '0;
  logic [NUM_UNITS-1:0] wake = '0;
  logic [NUM_UNITS-1:0] unit_en;
  logic close_valid = 1'b0;
  window_id_t close_id = '0;
  stamp_t close_time = '0;
  int close_cycle = 0;  // close_time as a cycle count from reset
  logic [NUM_TYPES-1:0] job_start = '0;
  window_id_t [NUM_TYPES-1:0] job_id = '0;
  stamp_t [NUM_TYPES-1:0] job_close_time = '0;
  logic [NUM_TYPES-1:0] budget_run = '0;
  logic [NUM_TYPES-1:0][COUNT_W-1:0] touched = '0;
  logic [NUM_TYPES-1:0] commit_start = '0;
  window_id_t [NUM_TYPES-1:0] commit_id = '0;
  logic [NUM_TYPES-1:0][TIME_W-1:0] budget = '0;
  logic [TIME_W-1:0] deadline = 16'd1440;
  logic [NUM_TYPES-1:0] overrun;
  stamp_t now;

  rk_power_ctrl #(
      .STAMP_DEPTH(STAMP_DEPTH)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_busy          (busy),
      .i_wake          (wake),
      .o_unit_en       (unit_en),
      .i_close_valid   (close_valid),
      .i_close_id      (close_id),
      .i_close_time    (close_time),
      .i_job_start     (job_start),
      .i_job_id        (job_id),
      .i_job_close_time(job_close_time),
      .i_budget_run    (budget_run),
      .i_touched       (touched),
      .i_commit_start  (commit_start),
      .i_commit_id     (commit_id),
      .i_budget        (budget),
      .i_deadline      (deadline),
      .o_overrun       (overrun),
      .o_now           (now)
  );

  // MODEL
  // Closes and ages are counted in cycles from reset and never wrap, as in the Budget formula.
  typedef struct {
    int id;
    int close;
    bit engine;
    int offer;  // offers since the start, for the listing order
  } entry_t;

  int errors = 0;
  int cycles = 0;
  int since_reset = 0;
  int reset_cycles = 0;  // of the current reset, this cycle included
  int last_close = 0;  // latest close listed since reset
  longint time_offset = 0;  // count less since_reset, set when the count is forced
  int offers = 0;
  logic [NUM_UNITS-1:0] expect_en = '1;
  entry_t listed[NUM_TYPES][$];  // waiting windows, oldest close first, ties in offer order
  int snapshots[NUM_TYPES][$];  // behind the engine per cycle: size, close order, offer order
  int own[NUM_TYPES];  // own deadline, for the count alone
  int limit[NUM_TYPES];  // windows behind, for the charged count
  int first_limit[NUM_TYPES];
  int age[NUM_TYPES];
  int count[NUM_TYPES];
  int charge[NUM_TYPES];
  int close_at_start[NUM_TYPES];
  int since_start[NUM_TYPES];
  bit limit_held[NUM_TYPES];  // a limit has been taken for the window
  bit ran_last[NUM_TYPES];  // the count moved in the cycle before
  bit expect_overrun[NUM_TYPES];
  bit mismatch_told[NUM_TYPES];  // one overrun mismatch reported per window
  bit job_seen[NUM_TYPES];
  bit first_eval[NUM_TYPES];
  bit took_floor[NUM_TYPES];
  bit took_formula[NUM_TYPES];
  int overruns[NUM_TYPES];
  int floor_wins = 0;
  int formula_wins = 0;
  int largest_age = 0;
  int queue_overruns = 0;  // raised by a close, not by the count
  int rescued = 0;  // ran past the limit it started with, saved by a commit start
  int charge_overruns = 0;  // the count alone was within the own deadline
  int charge_spared = 0;  // the charged count passed the own deadline with no window behind
  int out_of_order = 0;  // commit starts of a window behind an older waiting one
  int full_lists = 0;
  int beyond_seven = 0;  // limits taken with more than seven windows behind
  int gated_cycles = 0;
  int unit_low[NUM_UNITS];
  int unit_high[NUM_UNITS];
  int lane_split[NUM_TYPES];  // engine gated while the predecoder or the peeler runs
  int late_offers = 0;  // closes placed ahead of a waiting window
  int late_with_start = 0;
  int late_with_commit = 0;
  int late_before_engine = 0;  // placed ahead of the window in the engine
  int order_decides = 0;  // counted cycles whose limit differs in offer order
  int order_flips = 0;  // overrun decisions that differ in offer order
  int carries = 0;  // cycles with the count's low bits at 0
  int high_cycles = 0;  // cycles with the count's carry bit set
  int limits_above = 0;  // limits taken with a stamp above the count's low bits

  task automatic fail(string msg);
    $display("ERROR @%0d: %s", cycles, msg);
    errors++;
    if (errors > ERROR_LIMIT) $fatal(1, "TEST FAILED: too many errors");
  endtask

  function automatic int charge_of(int entries);
    return entries * CHARGE_NUM / CHARGE_DEN;
  endfunction

  function automatic stamp_t stamp_of(int cycle);
    return stamp_t'(longint'(cycle) + time_offset);
  endfunction

  // Budget rule written out in plain integers. The count alone is held to the own deadline.
  function automatic int own_limit(int lane, int window_age);
    int slack = int'(deadline) - window_age - IO_RESERVE;
    return (slack > int'(budget[lane])) ? slack : int'(budget[lane]);
  endfunction

  // The charged count is held to the terms of the windows behind, their closes oldest first
  function automatic int budget_limit(int lane, int window_age, int close, int behind[$]);
    int tightest = NO_LIMIT;
    int slack;
    if (behind.size() == 0) return NO_LIMIT;
    foreach (behind[k]) begin
      int term = behind[k] - close - (k + 1) * int'(budget[lane]);
      if (term < tightest) tightest = term;
    end
    slack = int'(deadline) - window_age - IO_RESERVE + tightest;
    if (slack > LIMIT_MAX) slack = LIMIT_MAX;
    return (slack > int'(budget[lane])) ? slack : int'(budget[lane]);
  endfunction

  function automatic bit past_limits(int lane, int own_at, int limit_at);
    return count[lane] > own_at || count[lane] + charge[lane] > limit_at;
  endfunction

  function automatic void behind_now(int lane, output int behind[$]);
    behind.delete();
    foreach (listed[lane][k])
    if (!listed[lane][k].engine && behind.size() < BEHIND) behind.push_back(listed[lane][k].close);
  endfunction

  function automatic void behind_offered(int lane, output int behind[$]);
    int last = -1;
    behind.delete();
    while (behind.size() < BEHIND) begin
      int pick = -1;
      foreach (listed[lane][k]) begin
        if (!listed[lane][k].engine && listed[lane][k].offer > last &&
            (pick < 0 || listed[lane][k].offer < listed[lane][pick].offer))
          pick = k;
      end
      if (pick < 0) break;
      behind.push_back(listed[lane][pick].close);
      last = listed[lane][pick].offer;
    end
  endfunction

  function automatic int find_listed(int lane, int id);
    foreach (listed[lane][k]) if (listed[lane][k].id == id) return k;
    return -1;
  endfunction

  function automatic int close_of(int lane, window_id_t id);
    int at = find_listed(lane, int'(id));
    return (at < 0) ? 0 : listed[lane][at].close;
  endfunction

  // Lane protocol. The window manager lists windows after their close, in close order unless
  // CLOSE_ORDER is set, and a job start comes before its counted cycles. Every window commits far
  // less than 2^32 cycles after its close.
  task automatic check_protocol();
    if (close_valid) begin
      if (close_time !== stamp_of(close_cycle))
        fail($sformatf("stimulus: stamp %0d is not close %0d", close_time, close_cycle));
      if ((!CLOSE_ORDER && close_cycle < last_close) || close_cycle > since_reset)
        fail($sformatf("stimulus: close %0d listed at %0d after close %0d", close_cycle,
                       since_reset, last_close));
    end
    for (int lane = 0; lane < NUM_TYPES; lane++) begin
      if (job_start[lane] && budget_run[lane])
        fail($sformatf("stimulus: lane %0d counts in its job start cycle", lane));
      if (job_start[lane] && (find_listed(lane, int'(job_id[lane])) < 0 ||
                              job_close_time[lane] !== stamp_of(close_of(lane, job_id[lane]))))
        fail($sformatf("stimulus: lane %0d starts a window not listed with this stamp", lane));
    end
  endtask

  // The list inputs of this cycle: the engine mark and the commit start on the entries already
  // listed, then the close at the end.
  task automatic track_list(int lane);
    int behind[$];
    if (job_start[lane]) begin
      int at = find_listed(lane, int'(job_id[lane]));
      foreach (listed[lane][k]) listed[lane][k].engine = (k == at);
    end
    if (commit_start[lane]) begin
      int at = find_listed(lane, int'(commit_id[lane]));
      if (at >= 0) begin
        for (int k = 0; k < at; k++) if (!listed[lane][k].engine) out_of_order++;
        listed[lane].delete(at);
      end
    end
    if (close_valid) begin
      int at = listed[lane].size();
      while (at > 0 && listed[lane][at-1].close > close_cycle) at--;
      if (at < listed[lane].size()) begin
        late_offers++;
        if (job_start[lane]) late_with_start++;
        if (commit_start[lane]) late_with_commit++;
        for (int k = at; k < listed[lane].size(); k++)
        if (listed[lane][k].engine) late_before_engine++;
      end
      listed[lane].insert(at, '{int'(close_id), close_cycle, 1'b0, offers});
      if (listed[lane].size() > STAMP_DEPTH) fail($sformatf("lane %0d list overfilled", lane));
      if (listed[lane].size() == STAMP_DEPTH) full_lists++;
    end
    behind_now(lane, behind);
    snapshots[lane].push_back(behind.size());
    foreach (behind[k]) snapshots[lane].push_back(behind[k]);
    behind_offered(lane, behind);
    foreach (behind[k]) snapshots[lane].push_back(behind[k]);
  endtask

  // Stamps behind the engine as the list stood LIST_DELAY cycles before, in close order and in
  // offer order
  function automatic void behind_seen(int lane, output int behind[$], output int offered[$]);
    int at = 0;
    int starts[$];
    while (at < snapshots[lane].size()) begin
      starts.push_back(at);
      at += 1 + 2 * snapshots[lane][at];
    end
    behind.delete();
    offered.delete();
    if (starts.size() <= LIST_DELAY) return;
    at = starts[starts.size()-1-LIST_DELAY];
    for (int k = 1; k <= snapshots[lane][at]; k++) begin
      behind.push_back(snapshots[lane][at+k]);
      offered.push_back(snapshots[lane][at+snapshots[lane][at]+k]);
    end
    if (starts.size() > 2 * LIST_DELAY)
      snapshots[lane] = snapshots[lane][starts[starts.size()-1-LIST_DELAY]:$];
  endfunction

  task automatic close_window(int lane);
    if (!job_seen[lane]) return;
    if (took_floor[lane]) floor_wins++;
    if (took_formula[lane]) formula_wins++;
    if (!expect_overrun[lane] && !first_eval[lane] && past_limits(lane, own[lane], first_limit[lane]))
      rescued++;
  endtask

  always @(posedge clk) begin
    int last_limit;

    cycles++;
    reset_cycles = rst_n ? 0 : reset_cycles + 1;
    if (cycles > WATCHDOG)
      $fatal(1, "TEST FAILED: watchdog at %0d cycles, jobs %0d and %0d", cycles, jobs_done[0],
             jobs_done[1]);

    // The past-limit cases check the controller without the model
    if (!PAST_LIMIT) begin
      if (!rst_n) begin
        // The first reset cycle keeps the enables of the cycle before
        if (reset_cycles > 1 && unit_en !== '1) fail("enables low in reset");
        expect_en   = '1;
        since_reset = 0;
        last_close  = 0;
        foreach (count[l]) begin
          close_window(l);
          count[l] = 0;
          charge[l] = 0;
          expect_overrun[l] = 1'b0;
          job_seen[l] = 1'b0;
          mismatch_told[l] = 1'b0;
          ran_last[l] = 1'b0;
          listed[l].delete();
          snapshots[l].delete();
        end
      end else begin
        if (unit_en !== expect_en) fail($sformatf("enables %b, expected %b", unit_en, expect_en));
        if (now !== stamp_of(since_reset))
          fail($sformatf("now %0d, expected %0d", now, stamp_of(since_reset)));
        if (CLOSE_ORDER || COUNT_CARRY) begin
          if (u_dut.now_r !== 33'(longint'(since_reset) + time_offset))
            fail($sformatf("count %0d, expected %0d", u_dut.now_r,
                           33'(longint'(since_reset) + time_offset)));
          if (now == '0) carries++;
          if (u_dut.now_r[32]) high_cycles++;
        end
        for (int lane = 0; lane < NUM_TYPES; lane++) begin
          if (overrun[lane] !== expect_overrun[lane] && !mismatch_told[lane]) begin
            fail($sformatf(
                 {"lane %0d overrun %0d, expected %0d ",
                  "(age %0d count %0d charge %0d own %0d limit %0d)"},
                 lane,
                 overrun[lane],
                 expect_overrun[lane],
                 age[lane],
                 count[lane],
                 charge[lane],
                 own[lane],
                 limit[lane]
                 ));
            mismatch_told[lane] = 1'b1;
          end
        end
        gated_cycles += NUM_UNITS - $countones(unit_en);
        for (int unit = 0; unit < NUM_UNITS; unit++) begin
          if (unit_en[unit]) unit_high[unit]++;
          else unit_low[unit]++;
        end
        for (int lane = 0; lane < NUM_TYPES; lane++) begin
          if (!unit_en[int'(UNIT_ENGINE_X)+lane] &&
              (unit_en[int'(UNIT_PRE_X)+lane] || unit_en[int'(UNIT_PEEL_X)+lane]))
            lane_split[lane]++;
        end

        check_protocol();
        for (int lane = 0; lane < NUM_TYPES; lane++) begin
          int behind[$];
          int offered[$];
          if (job_start[lane]) close_at_start[lane] = close_of(lane, job_id[lane]);
          track_list(lane);
          behind_seen(lane, behind, offered);
          if (job_start[lane]) begin
            close_window(lane);
            age[lane] = since_reset - close_at_start[lane];
            if (age[lane] > largest_age) largest_age = age[lane];
            job_seen[lane] = 1'b1;
            mismatch_told[lane] = 1'b0;
            first_eval[lane] = 1'b1;
            limit_held[lane] = 1'b0;
            since_start[lane] = 0;
            took_floor[lane] = 1'b0;
            took_formula[lane] = 1'b0;
            expect_overrun[lane] = 1'b0;
            count[lane] = 0;
            charge[lane] = 0;
          end else if (job_seen[lane]) begin
            since_start[lane]++;

            // The limit is taken once at the fourth cycle and then whenever the count has moved
            if (since_start[lane] >= FIRST_LIMIT && (ran_last[lane] || !limit_held[lane])) begin
              last_limit  = limit[lane];
              own[lane]   = own_limit(lane, age[lane]);
              limit[lane] = budget_limit(lane, age[lane], close_at_start[lane], behind);
              if (first_eval[lane]) first_limit[lane] = limit[lane];
              if (CLOSE_ORDER || COUNT_CARRY) begin
                int in_offer_order;
                bit above;
                in_offer_order = budget_limit(lane, age[lane], close_at_start[lane], offered);
                above = stamp_of(close_at_start[lane]) > stamp_of(since_reset);
                foreach (behind[k]) above |= stamp_of(behind[k]) > stamp_of(since_reset);
                if (above) limits_above++;
                if (budget_run[lane] && in_offer_order != limit[lane]) order_decides++;
                if (past_limits(lane, own[lane], in_offer_order) !=
                    past_limits(lane, own[lane], limit[lane]))
                  order_flips++;
              end
              if (budget_run[lane]) begin
                if (own[lane] == int'(budget[lane]) || limit[lane] == int'(budget[lane]))
                  took_floor[lane] = 1'b1;
                else took_formula[lane] = 1'b1;
              end
              if (past_limits(lane, own[lane], limit[lane]) && !expect_overrun[lane]) begin
                expect_overrun[lane] = 1'b1;
                overruns[lane]++;
                if (count[lane] <= own[lane]) charge_overruns++;
                if (!first_eval[lane] && !past_limits(lane, own[lane], last_limit))
                  queue_overruns++;
              end
              if (limit[lane] == NO_LIMIT && count[lane] <= own[lane] &&
                  count[lane] + charge[lane] > own[lane])
                charge_spared++;
              first_eval[lane] = 1'b0;
              limit_held[lane] = 1'b1;
            end
            if (budget_run[lane]) begin
              count[lane]++;
              charge[lane] = charge_of(int'(touched[lane]));
            end
          end
          ran_last[lane] = job_seen[lane] && !job_start[lane] && budget_run[lane];
          if (listed[lane].size() > BEHIND + 1) beyond_seven++;
        end
        if (close_valid && close_cycle > last_close) last_close = close_cycle;
        if (close_valid) offers++;
        expect_en = busy | wake;
        since_reset++;
      end
    end
  end


  // QUIET LANE
  // A lane with no window listed leaves its stamp, term and least-term registers still.
  int quiet_checks = 0;
  bit quiet_last[NUM_TYPES] = '{0, 0};
  longint held_tightest[NUM_TYPES];
  longint held_terms[NUM_TYPES][BEHIND];
  longint held_stamps[NUM_TYPES][STAMP_DEPTH];

  always @(posedge clk) begin
    for (int lane = 0; lane < NUM_TYPES; lane++) begin
      bit quiet;
      bit moved;
      quiet = !PAST_LIMIT && rst_n && (u_dut.used_r[lane] == '0);
      if (quiet && quiet_last[lane]) begin
        moved = (held_tightest[lane] != longint'(u_dut.tightest_r[lane]));
        for (int k = 0; k < BEHIND; k++)
        moved |= held_terms[lane][k] != longint'(u_dut.term_r[lane][k+1]);
        for (int k = 0; k < STAMP_DEPTH; k++)
        moved |= held_stamps[lane][k] != longint'(u_dut.stamp_r[lane][k]);
        if (moved) fail($sformatf("lane %0d: budget registers moved with no window listed", lane));
        quiet_checks++;
      end
      held_tightest[lane] = longint'(u_dut.tightest_r[lane]);
      for (int k = 0; k < BEHIND; k++) held_terms[lane][k] = longint'(u_dut.term_r[lane][k+1]);
      for (int k = 0; k < STAMP_DEPTH; k++) held_stamps[lane][k] = longint'(u_dut.stamp_r[lane][k]);
      quiet_last[lane] = quiet;
    end
  end

  // STIMULUS
  int jobs_done[NUM_TYPES] = '{0, 0};
  int next_window = 0;

  always @(negedge clk) begin
    if (!PAST_LIMIT) begin
      busy = NUM_UNITS'($urandom()) & NUM_UNITS'($urandom());
      wake = NUM_UNITS'($urandom()) & NUM_UNITS'($urandom()) & NUM_UNITS'($urandom());
    end
  end

  function automatic window_id_t new_id();
    window_id_t id;
    id.patch = patch_t'(next_window % NUM_PATCHES);
    id.seq = seq_t'(next_window / NUM_PATCHES);
    next_window++;
    return id;
  endfunction

  function automatic void set_close(int close);
    close_cycle = close;
    close_time  = stamp_of(close);
  endfunction

  // Lists one window in the next cycle with the given close
  task automatic close_at(int close, output window_id_t id);
    @(negedge clk);
    id = new_id();
    close_valid = 1'b1;
    close_id = id;
    set_close(close);
    @(negedge clk);
    close_valid = 1'b0;
  endtask

  task automatic commit_one(int lane, window_id_t id);
    @(negedge clk);
    commit_start[lane] = 1'b1;
    commit_id[lane] = id;
    @(negedge clk);
    commit_start[lane] = 1'b0;
  endtask

  // Commit starts every listed window of both lanes
  task automatic empty_lists();
    for (int lane = 0; lane < NUM_TYPES; lane++) begin
      while (listed[lane].size() != 0) commit_one(lane, window_id_t'(listed[lane][0].id));
    end
    repeat (LIST_DELAY + 2) @(negedge clk);
  endtask

  // DIRECTED CASES
  int directed_checks = 0;
  bit directed_done = 1'b0;

  // Lists the engine window at position engine_at among windows closed at its close plus the
  // given offsets, and starts it window_age cycles after its close.
  task automatic start_window(int lane, int window_budget, int window_age, int offsets[$],
                              int engine_at, output window_id_t engine);
    window_id_t other;
    int close;
    int earliest = 0;
    foreach (offsets[k]) if (offsets[k] < earliest) earliest = offsets[k];
    empty_lists();
    while (since_reset + 2 * offsets.size() + 3 - window_age + earliest < last_close)
      @(negedge clk);
    close = since_reset + 2 * offsets.size() + 3 - window_age;
    for (int k = 0; k <= offsets.size(); k++) begin
      if (k == engine_at) close_at(close, engine);
      else close_at(close + offsets[(k < engine_at) ? k : k - 1], other);
    end
    @(negedge clk);
    take_job(lane, window_budget, engine, close);
  endtask

  task automatic take_job(int lane, int window_budget, window_id_t engine, int close);
    budget[lane] = 16'(window_budget);
    touched[lane] = '0;
    job_id[lane] = engine;
    job_close_time[lane] = stamp_of(close);
    job_start[lane] = 1'b1;
    budget_run[lane] = 1'b0;
    @(negedge clk);
    job_start[lane] = 1'b0;
  endtask

  // Lists the engine window and the others at their offsets from its close, in close order and
  // each a few cycles after it closes, and starts the engine window window_age cycles after its
  // close. The engine window sits at position engine_at.
  localparam int LIST_LAG = 20;

  task automatic start_after_wait(int lane, int window_budget, int window_age, int offsets[$],
                                  int engine_at, output window_id_t engine, output int close);
    window_id_t other;
    int closes[$];
    empty_lists();
    close = since_reset + LIST_LAG;
    if (engine_at > 0) close -= offsets[0];
    for (int k = 0; k <= offsets.size(); k++)
      closes.push_back((k == engine_at) ? close : close + offsets[(k < engine_at) ? k : k - 1]);
    foreach (closes[k]) begin
      while (since_reset + 1 < closes[k] + LIST_LAG) @(negedge clk);
      if (k == engine_at) close_at(closes[k], engine);
      else close_at(closes[k], other);
    end
    if (since_reset > close + window_age) fail("long wait: the engine start has passed");
    while (since_reset < close + window_age) @(negedge clk);
    take_job(lane, window_budget, engine, close);
  endtask

  task automatic run_for(int lane, int length);
    budget_run[lane] = 1'b1;
    repeat (length) @(negedge clk);
    budget_run[lane] = 1'b0;
  endtask

  task automatic expect_overrun_flag(int lane, bit expected, string name);
    repeat (3) @(negedge clk);
    directed_checks++;
    if (overrun[lane] !== expected)
      fail($sformatf(
           "lane %0d %s: overrun %0d, expected %0d", lane, name, overrun[lane], 32'(expected)));
  endtask

  // The deadline register stays at 1440 throughout, so a window alone with age 300 gets
  // 1440 - 300 - 80 = 1060 cycles. List changes are made only while the count runs or before it
  // resumes, because once i_budget_run stays low the commit may have started and no overrun is due.
  task automatic directed_cases(int lane);
    window_id_t engine;
    window_id_t late;

    // Alone, at the limit and one past
    start_window(lane, 100, 300, '{}, 0, engine);
    run_for(lane, 1060);
    expect_overrun_flag(lane, 1'b0, "alone at the limit");
    start_window(lane, 100, 300, '{}, 0, engine);
    run_for(lane, 1061);
    expect_overrun_flag(lane, 1'b1, "alone one past the limit");

    // Stall holds the count
    start_window(lane, 100, 300, '{}, 0, engine);
    run_for(lane, 500);
    repeat (700) @(negedge clk);
    run_for(lane, 560);
    repeat (300) @(negedge clk);
    expect_overrun_flag(lane, 1'b0, "at the limit after a stall");
    run_for(lane, 1);
    expect_overrun_flag(lane, 1'b1, "one past the limit after a stall");

    // Commit start stops the count
    start_window(lane, 100, 300, '{}, 0, engine);
    run_for(lane, 1000);
    repeat (1200) @(negedge clk);
    expect_overrun_flag(lane, 1'b0, "long after commit start");

    // Four waiting at the start, closed 288 after the engine window: 1060 + 288 - 4 x 100 = 948
    start_window(lane, 100, 300, '{288, 288, 288, 288}, 0, engine);
    run_for(lane, 948);
    expect_overrun_flag(lane, 1'b0, "waiting at the start, at the limit");
    run_for(lane, 1);
    expect_overrun_flag(lane, 1'b1, "waiting at the start, one past the limit");

    // Touched entries are not charged against the own deadline: 160 entries (450 cycles) alone
    start_window(lane, 100, 300, '{}, 0, engine);
    touched[lane] = 13'd160;
    run_for(lane, 1060);
    expect_overrun_flag(lane, 1'b0, "charged alone, at the limit");
    run_for(lane, 1);
    expect_overrun_flag(lane, 1'b1, "charged alone, one past the limit");

    // They are charged against a window behind: one closed with the engine window leaves
    // 1060 - 100 = 960 for the count and its 450
    start_window(lane, 100, 300, '{0}, 0, engine);
    touched[lane] = 13'd160;
    run_for(lane, 510);
    expect_overrun_flag(lane, 1'b0, "charged behind, at the limit");
    run_for(lane, 1);
    expect_overrun_flag(lane, 1'b1, "charged behind, one past the limit");

    // A window behind that closed 400 later, with an age of 500, gives 860 + 300 = 1160, above the
    // own 860, and the charged count still meets it first
    start_window(lane, 100, 500, '{400}, 0, engine);
    touched[lane] = 13'd160;
    run_for(lane, 710);
    expect_overrun_flag(lane, 1'b0, "charged behind a later window, at the limit");
    run_for(lane, 1);
    expect_overrun_flag(lane, 1'b1, "charged behind a later window, one past the limit");

    // A window listed long after its close keeps its close as stamp: 1440 - 100 - 80 + 50 - 200
    start_window(lane, 200, 100, '{}, 0, engine);
    run_for(lane, 300);
    budget_run[lane] = 1'b1;
    close_at(close_of(lane, engine) + 50, late);
    run_for(lane, 808);
    expect_overrun_flag(lane, 1'b0, "listed late, at the limit");
    run_for(lane, 1);
    expect_overrun_flag(lane, 1'b1, "listed late, one past the limit");

    // The window behind that commits first leaves, and the older one keeps its term: the first
    // closes with the engine window (0 - 100), the second 110 later (110 - 200), so the limit
    // stays 960 when the second leaves.
    start_window(lane, 100, 300, '{0}, 0, engine);
    run_for(lane, 100);
    budget_run[lane] = 1'b1;
    close_at(close_of(lane, engine) + 110, late);
    commit_one(lane, late);
    run_for(lane, 856);
    expect_overrun_flag(lane, 1'b0, "later window leaves first, at the limit");
    run_for(lane, 1);
    expect_overrun_flag(lane, 1'b1, "later window leaves first, one past the limit");

    // The engine window need not be the oldest. It is skipped, and the two listed before it count:
    // 1060 + min(-100 - 100, -50 - 200) = 810
    start_window(lane, 100, 300, '{-100, -50}, 2, engine);
    run_for(lane, 810);
    expect_overrun_flag(lane, 1'b0, "engine behind older windows, at the limit");
    run_for(lane, 1);
    expect_overrun_flag(lane, 1'b1, "engine behind older windows, one past the limit");

    // Only the seven oldest count: eight wait 200 after the close with a budget of 100, so the
    // seventh gives 200 - 700 and the eighth, which would give 200 - 800, is left out.
    start_window(lane, 100, 300, '{200, 200, 200, 200, 200, 200, 200, 200}, 0, engine);
    run_for(lane, 560);
    expect_overrun_flag(lane, 1'b0, "eight waiting, at the limit");
    run_for(lane, 1);
    expect_overrun_flag(lane, 1'b1, "eight waiting, one past the limit");

    // Rise down to the register
    start_window(lane, 200, 100, '{}, 0, engine);
    run_for(lane, 200);
    for (int k = 0; k < BEHIND; k++) close_at(since_reset, late);  // about 1260 + 300 - 7 x 200
    repeat (20) @(negedge clk);
    expect_overrun_flag(lane, 1'b0, "at the register after a rise");
    run_for(lane, 1);
    expect_overrun_flag(lane, 1'b1, "one past the register after a rise");

    // Fall during the window
    start_window(lane, 100, 300, '{288, 288, 288, 288}, 0, engine);  // 948 at the start
    run_for(lane, 600);
    budget_run[lane] = 1'b1;
    for (int k = 0; k < 3; k++) commit_one(lane, window_id_t'(listed[lane][1].id));  // 1060
    run_for(lane, 294);
    expect_overrun_flag(lane, 1'b0, "commit starts during the window");
    run_for(lane, 160);
    expect_overrun_flag(lane, 1'b0, "at the limit after commit starts");
    run_for(lane, 1);
    expect_overrun_flag(lane, 1'b1, "one past the limit after commit starts");
    empty_lists();
  endtask

  // LONG WAITS

  task automatic check_at_limit(int lane, int length, string name);
    run_for(lane, length);
    expect_overrun_flag(lane, 1'b0, {name, ", at the limit"});
    run_for(lane, 1);
    expect_overrun_flag(lane, 1'b1, {name, ", one past the limit"});
  endtask

  // Ages and stamp distances past 2^15 and 2^16 cycles, with the deadline register at 65,535
  // unless noted. Each window waits in real cycles, so a lane takes about a million of them.
  // R6-1 and R6-2 of the design review
  task automatic wrapped_mark_cases(int lane);
    window_id_t held;
    window_id_t first;
    window_id_t second;
    window_id_t third;
    int close;

    // One window waits over 65,536 cycles, and two more are listed behind it in turn while the one
    // ahead still waits. The third waits 100 cycles behind windows that waited a few dozen, so
    // its own limit is 1,440 - 100 - 80 = 1,260.
    deadline = 16'd1440;
    empty_lists();
    close = since_reset;
    close_at(close, held);
    commit_one(1 - lane, held);
    while (since_reset < close + SPAN_16 + 20) @(negedge clk);
    close_at(since_reset - 5, first);
    commit_one(lane, held);
    repeat (20) @(negedge clk);
    close_at(since_reset - 5, second);
    commit_one(lane, first);
    commit_one(1 - lane, first);
    repeat (20) @(negedge clk);
    close = since_reset - 5;
    close_at(close, third);
    commit_one(lane, second);
    commit_one(1 - lane, second);
    while (since_reset < close + 100) @(negedge clk);
    take_job(lane, 340, third, close);
    check_at_limit(lane, 1260, "mark passed on to a window of age 100");
    empty_lists();

    // Two windows are listed 65,736 cycles after the first closes, while no window waits. The
    // second starts 65,664 cycles after its close and is held to the register.
    deadline = 16'd65535;
    close = since_reset;
    while (since_reset < close + SPAN_16 + 200) @(negedge clk);
    close_at(close, first);
    close_at(close + 100, second);
    commit_one(lane, first);
    commit_one(1 - lane, first);
    repeat (20) @(negedge clk);
    take_job(lane, 340, second, close + 100);
    check_at_limit(lane, 340, "listed late behind a window listed late");

    deadline = 16'd1440;
    empty_lists();
  endtask

  task automatic long_wait_cases(int lane);
    window_id_t engine;
    window_id_t late;
    int close;
    deadline = 16'd65535;

    // R5-2: own limit 65,535 - 40,000 - 80 = 25,455, limit behind 25,455 + 35,000 - 340 = 60,115,
    // which the charged count of 25,455 + 22,500 stays under
    start_after_wait(lane, 340, 40000, '{35000}, 0, engine, close);
    touched[lane] = 13'd8000;
    check_at_limit(lane, 25455, "R5-2 behind 35,000 later");

    // The same distance decides with a budget of 20,000: 25,455 + 35,000 - 20,000 = 40,455, less
    // a charge of 16,875
    start_after_wait(lane, 20000, 40000, '{35000}, 0, engine, close);
    touched[lane] = 13'd6000;
    check_at_limit(lane, 23580, "behind 35,000 later, charged");

    // Either side of 2^15
    start_after_wait(lane, 20000, 40000, '{32767}, 0, engine, close);
    touched[lane] = 13'd6000;
    check_at_limit(lane, 21347, "behind 32,767 later, charged");
    start_after_wait(lane, 20000, 40000, '{32768}, 0, engine, close);
    touched[lane] = 13'd6000;
    check_at_limit(lane, 21348, "behind 32,768 later, charged");
    start_after_wait(lane, 20000, 40000, '{32769}, 0, engine, close);
    touched[lane] = 13'd6000;
    check_at_limit(lane, 21349, "behind 32,769 later, charged");

    // Older windows behind an engine window of age 20,000 (own limit 45,455): closed 30,000 and
    // 40,000 before it, 45,455 - 30,340 and 45,455 - 40,340
    start_after_wait(lane, 340, 20000, '{-30000}, 1, engine, close);
    check_at_limit(lane, 15115, "behind 30,000 earlier");
    start_after_wait(lane, 340, 20000, '{-40000}, 1, engine, close);
    check_at_limit(lane, 5115, "behind 40,000 earlier");

    // An older window that has waited 70,000 cycles leaves the register
    start_after_wait(lane, 340, 30000, '{-40000}, 1, engine, close);
    check_at_limit(lane, 340, "behind a window that waited 70,000");

    // Ages alone on either side of 2^16
    start_after_wait(lane, 340, 65000, '{}, 0, engine, close);
    check_at_limit(lane, 455, "alone at age 65,000");
    start_after_wait(lane, 340, 65535, '{}, 0, engine, close);
    check_at_limit(lane, 340, "alone at age 65,535");
    start_after_wait(lane, 340, 65536, '{}, 0, engine, close);
    check_at_limit(lane, 340, "alone at age 65,536");
    start_after_wait(lane, 340, 65537, '{}, 0, engine, close);
    check_at_limit(lane, 340, "alone at age 65,537");

    // R5-3: at the reset deadline a wrapped age of 200 would give 1,160
    deadline = 16'd1440;
    start_after_wait(lane, 340, 65736, '{}, 0, engine, close);
    check_at_limit(lane, 340, "R5-3 alone at age 65,736");
    deadline = 16'd65535;

    // Age 66,000 with a window behind 20,000 later: -545 + 19,660 = 19,115, less a charge of
    // 18,843, under the own limit of 340
    start_after_wait(lane, 340, 66000, '{20000}, 0, engine, close);
    touched[lane] = 13'd6700;
    check_at_limit(lane, 272, "age 66,000 behind 20,000 later, charged");

    // The limit behind is held at 65,535. A window closes 35,000 after the engine window of age
    // 100 while it counts, which would give 65,355 + 34,660, and the charged count reaches 65,536
    // one past the limit.
    start_after_wait(lane, 340, 100, '{}, 0, engine, close);
    touched[lane] = 13'd8000;
    run_for(lane, 35000);
    budget_run[lane] = 1'b1;
    close_at(close + 35000, late);
    check_at_limit(lane, 43035 - 35002, "held at 65,535 behind 35,000 later");

    // Alone the charge counts for nothing, and the count meets its own limit of 65,355
    start_after_wait(lane, 340, 100, '{}, 0, engine, close);
    touched[lane] = 13'd8000;
    check_at_limit(lane, 65355, "alone with age 100, charged");

    deadline = 16'd1440;
    empty_lists();
  endtask


  // CLOSE ORDER

  // Offers the engine window at position engine_at among windows closed at its close plus the
  // offsets, in the order given, and returns in the cycle window_age after its close.
  task automatic offer_windows(int window_age, int offsets[$], int engine_at,
                               output window_id_t engine, output int close);
    window_id_t other;
    close = since_reset + 2 * offsets.size() + 3 - window_age;
    for (int k = 0; k <= offsets.size(); k++) begin
      if (k == engine_at) close_at(close, engine);
      else close_at(close + offsets[(k < engine_at) ? k : k - 1], other);
    end
    @(negedge clk);
  endtask

  // Offers windows closed at the given cycles in the order given, each at least LIST_LAG cycles
  // after its close, and starts the one at engine_at in cycle start.
  task automatic offer_and_start(int lane, int window_budget, int closes[$], int engine_at,
                                 int start, output window_id_t engine);
    window_id_t other;
    foreach (closes[k]) begin
      while (since_reset + 1 < closes[k] + LIST_LAG) @(negedge clk);
      if (k == engine_at) close_at(closes[k], engine);
      else close_at(closes[k], other);
    end
    if (since_reset > start) fail("the engine start has passed");
    while (since_reset < start) @(negedge clk);
    take_job(lane, window_budget, engine, closes[engine_at]);
  endtask

  task automatic take_job_offering(int lane, int window_budget, window_id_t engine, int close,
                                   int late_close);
    close_valid = 1'b1;
    close_id = new_id();
    set_close(late_close);
    take_job(lane, window_budget, engine, close);
    close_valid = 1'b0;
  endtask

  task automatic commit_offering(int lane, window_id_t id, int late_close);
    @(negedge clk);
    commit_start[lane] = 1'b1;
    commit_id[lane] = id;
    close_valid = 1'b1;
    close_id = new_id();
    set_close(late_close);
    @(negedge clk);
    commit_start[lane] = 1'b0;
    close_valid = 1'b0;
  endtask

  function automatic window_id_t waiting_closed_at(int lane, int close);
    foreach (listed[lane][k])
    if (listed[lane][k].close == close && !listed[lane][k].engine)
      return window_id_t'(listed[lane][k].id);
    $display("ERROR @%0d: lane %0d: no window waits with close %0d", cycles, lane, close);
    errors++;
    return '0;
  endfunction

  // The counted cycle that passes the limit shows in the count in the next cycle, and the overrun
  // follows in the cycle after that.
  task automatic check_exact(int lane, int length, string name);
    run_for(lane, length);
    expect_overrun_flag(lane, 1'b0, {name, ", at the limit"});
    run_for(lane, 1);
    directed_checks++;
    if (overrun[lane] !== 1'b0)
      fail($sformatf("lane %0d %s: overrun in the cycle after the counted cycle", lane, name));
    @(negedge clk);
    directed_checks++;
    if (overrun[lane] !== 1'b1)
      fail($sformatf("lane %0d %s: no overrun two cycles after the counted cycle", lane, name));
  endtask

  task automatic check_until(int lane, int length, int limit_count, string name);
    run_for(lane, length);
    expect_overrun_flag(lane, 1'b0,
                        $sformatf("%s, %0d below the limit", name, limit_count - length));
    check_exact(lane, limit_count - length, name);
  endtask

  // The deadline register stays at 1440 and the budget register at 100. The own limit is 1,259
  // at age 101 and 1,060 at age 300.
  task automatic close_order_cases(int lane);
    window_id_t engine;
    window_id_t late;
    int close;

    // Closes 50 and 20 after the engine window offered in that order: 1,259 + min(20 - 100,
    // 50 - 200) = 1,109, where the offer order would give 1,079
    empty_lists();
    offer_windows(101, '{50, 20}, 0, engine, close);
    take_job(lane, 100, engine, close);
    check_until(lane, 1080, 1109, "offered 50 then 20");

    // The same with 160 touched entries, charged 450
    empty_lists();
    offer_windows(101, '{50, 20}, 0, engine, close);
    take_job(lane, 100, engine, close);
    touched[lane] = 13'd160;
    check_until(lane, 630, 659, "offered 50 then 20, charged");

    // The engine window offered between them
    empty_lists();
    offer_windows(101, '{50, 20}, 1, engine, close);
    take_job(lane, 100, engine, close);
    check_until(lane, 1080, 1109, "engine window offered between 50 and 20");

    // Offered last, after an older window that came after a younger one: 1,060 + min(-40 - 100,
    // 30 - 200) = 890 (820 in offer order)
    empty_lists();
    offer_windows(300, '{30, -40}, 2, engine, close);
    take_job(lane, 100, engine, close);
    check_exact(lane, 890, "engine window offered last, behind 30 then -40");

    // The window at 20 offered in the cycle of the engine start
    empty_lists();
    offer_windows(101, '{50}, 0, engine, close);
    take_job_offering(lane, 100, engine, close, close + 20);
    check_until(lane, 1080, 1109, "offered with the engine start");

    // Offered in the cycle of a commit start. Closes 50 and 80 give 1,259 - 120 = 1,139, and the
    // window at 80 leaves as the one at 20 is offered.
    empty_lists();
    offer_windows(101, '{50, 80}, 0, engine, close);
    take_job(lane, 100, engine, close);
    run_for(lane, 300);
    commit_offering(lane, waiting_closed_at(lane, close + 80), close + 20);
    check_until(lane, 780, 809, "offered with a commit start");

    // Older than the engine window and offered during its count, behind one at 50:
    // 1,259 + min(-30 - 100, 50 - 200) = 1,109 (1,029 in offer order)
    empty_lists();
    offer_windows(101, '{50}, 0, engine, close);
    take_job(lane, 100, engine, close);
    run_for(lane, 400);
    close_at(close - 30, late);
    check_until(lane, 680, 709, "offered during the count, older than the engine window");

    // Equal stamps behind a later window: 1,259 + min(20 - 100, 20 - 200, 60 - 300) = 1,019
    // (979 in offer order)
    empty_lists();
    offer_windows(101, '{60, 20, 20}, 0, engine, close);
    take_job(lane, 100, engine, close);
    check_exact(lane, 1019, "equal stamps offered after a later one");

    // A window leaves from the middle: 20, 35 and 50 give 1,259 - 250 = 1,009, and 20 and 50
    // give 1,109 (1,079 in offer order)
    empty_lists();
    offer_windows(101, '{50, 20, 35}, 0, engine, close);
    take_job(lane, 100, engine, close);
    run_for(lane, 500);
    commit_one(lane, waiting_closed_at(lane, close + 35));
    check_until(lane, 580, 609, "window left from the middle");

    // Nine offered newest first, of which the seven oldest count: 1,060 + 180 - 700 = 540
    // (420 in offer order)
    empty_lists();
    offer_windows(300, '{240, 210, 180, 150, 120, 90, 60, 30, 0}, 0, engine, close);
    take_job(lane, 100, engine, close);
    check_exact(lane, 540, "nine offered newest first");
    empty_lists();
  endtask

  // COUNT CARRY
  localparam int TRAFFIC_LEAD = 20000;  // cycles of random traffic before a forced carry

  // Forces the count to the given value. A released count keeps the forced value until the next
  // clock edge. The controller's assertions are off for the edge that sees the jump, because its
  // own count check would fire there. With leave_reset the count is held over the last edge of a
  // reset, and the reset is left with it.
  task automatic move_count(longint value, bit leave_reset = 1'b0);
    $assertoff(0, u_dut);
    force u_dut.now_r = 33'(value);
    if (leave_reset) @(negedge clk);
    release u_dut.now_r;
    time_offset = value - longint'(since_reset);
    if (leave_reset) rst_n = 1'b1;
    #1;
    if (u_dut.now_r !== 33'(value) || now !== stamp_t'(value))
      fail($sformatf("count %0h after its release, forced %0h", u_dut.now_r, value));
    @(negedge clk);
    $asserton(0, u_dut);
  endtask

  // Empties the lists and forces the count lead cycles below wrap, given as a cycle from reset
  task automatic aim_carry(longint wrap, int lead, output int carry);
    empty_lists();
    move_count(wrap - lead);
    carry = int'(wrap - time_offset);
  endtask

  // Closes in close order around the carry (2^32) or the wrap (2^33) of the count
  task automatic carry_cases(int lane, longint wrap);
    window_id_t engine;
    window_id_t late;
    int carry;
    int close;
    string where = (wrap == CARRY) ? "the carry" : "the wrap";

    // Closed 300 before and started 100 after, behind windows closed 50 and 350 after it:
    // 1,440 - 400 - 80 + min(50 - 100, 350 - 200) = 910
    aim_carry(wrap, 400, carry);
    close = carry - 300;
    offer_and_start(lane, 100, '{close, close + 50, close + 350}, 0, close + 400, engine);
    check_exact(lane, 910, {"closed before ", where, " and started after it"});

    // The count runs across. Started 300 before at age 100 behind a window at 30, with 450
    // charged. A window closed 5 after is listed and the one at 30 leaves, so the count is held
    // to 1,260 + 405 - 100 - 450 = 1,115.
    aim_carry(wrap, 500, carry);
    close = carry - 400;
    offer_and_start(lane, 100, '{close, close + 30}, 0, close + 100, engine);
    touched[lane] = 13'd160;
    run_for(lane, 400);
    close_at(carry + 5, late);
    commit_one(lane, waiting_closed_at(lane, close + 30));
    check_exact(lane, 715, {"count across ", where});

    // Closed 50 after, behind a window closed 200 before: 1,260 - 250 - 100 = 910
    aim_carry(wrap, 300, carry);
    close = carry + 50;
    offer_and_start(lane, 100, '{carry - 200, close}, 1, close + 100, engine);
    check_exact(lane, 910, {"closed after ", where, " behind a window closed before it"});

    // Waits 40,000 cycles across, behind a window closed 35,000 after it, with 22,500 charged:
    // own limit 65,535 - 40,000 - 80 = 25,455, and 60,115 behind
    deadline = 16'd65535;
    aim_carry(wrap, 20100, carry);
    close = carry - 20000;
    offer_and_start(lane, 340, '{close, close + 35000}, 0, close + 40000, engine);
    touched[lane] = 13'd8000;
    check_exact(lane, 25455, {"wait of 40,000 across ", where});
    deadline = 16'd1440;
    empty_lists();
  endtask

  // Closes offered out of stamp order around the carry or the wrap
  task automatic close_order_carry_cases(int lane, longint wrap);
    window_id_t engine;
    window_id_t late;
    int carry;
    int close;
    string where = (wrap == CARRY) ? "the carry" : "the wrap";

    // The first case above with the engine window closed 40 before: the window at 20 has its stamp
    // above the count's low bits and is offered after the one at 50, whose stamp is below them
    aim_carry(wrap, 100, carry);
    close = carry - 40;
    offer_and_start(lane, 100, '{close, close + 50, close + 20}, 0, close + 101, engine);
    check_until(lane, 1080, 1109, {"offered 50 then 20 across ", where});

    // Closed 30 after, and a window closed 60 before the engine window is offered during the
    // count behind one at 50: 1,259 + min(-60 - 100, 50 - 200) = 1,099 (999 in offer order)
    aim_carry(wrap, 100, carry);
    close = carry + 30;
    offer_and_start(lane, 100, '{close, close + 50}, 0, close + 101, engine);
    run_for(lane, 400);
    close_at(close - 60, late);
    check_until(lane, 680, 699, {"offered during the count, closed before ", where});

    // Closed 10 after and offered last, behind windows at 30 and -40: 890 as above
    aim_carry(wrap, 100, carry);
    close = carry + 10;
    offer_and_start(lane, 100, '{close + 30, close - 40, close}, 2, close + 300, engine);
    check_exact(lane, 890, {"engine window offered last across ", where});
    empty_lists();
  endtask

  // PAST LIMIT
  // Every task below starts and ends at a falling edge.
  localparam int LIMIT_WAIT = 8;  // cycles from the job start past the first limit

  function automatic window_id_t id_of(int n);
    return '{patch: patch_t'(n % NUM_PATCHES), seq: seq_t'(n / NUM_PATCHES)};
  endfunction

  task automatic close_ago(int n, int ago);
    close_valid = 1'b1;
    close_id = id_of(n);
    close_time = now - stamp_t'(ago);
    @(negedge clk);
    close_valid = 1'b0;
  endtask

  task automatic commit_both(int n);
    commit_start = '1;
    commit_id = {id_of(n), id_of(n)};
    @(negedge clk);
    commit_start = '0;
  endtask

  // Both lanes must hold exactly the given windows, in any order
  task automatic expect_listed(int windows[$], string name);
    for (int lane = 0; lane < NUM_TYPES; lane++) begin
      if (int'(u_dut.used_r[lane]) != windows.size())
        fail($sformatf(
             "%s: lane %0d lists %0d windows, expected %0d",
             name,
             lane,
             u_dut.used_r[lane],
             windows.size()
             ));
      foreach (windows[w]) begin
        int seen;
        seen = 0;
        for (int k = 0; k < int'(u_dut.used_r[lane]); k++)
        if (u_dut.id_r[lane][k] == id_of(windows[w])) seen++;
        if (seen != 1)
          fail($sformatf("%s: lane %0d lists window %0d %0d times", name, lane, windows[w], seen));
      end
    end
  endtask

  // A window alone in its lane, with the given age at its start, is held to its own deadline and
  // must pass it exactly.
  task automatic expect_own_limit(int n, int age, string name);
    int allowed;
    int counted;
    allowed = int'(deadline) - age - IO_RESERVE;
    close_ago(n, age);
    job_start = '1;
    job_id = {id_of(n), id_of(n)};
    job_close_time = {now - stamp_t'(age), now - stamp_t'(age)};
    @(negedge clk);
    job_start = '0;
    repeat (LIMIT_WAIT) @(negedge clk);
    counted = 0;
    while (counted < allowed + 1) begin
      budget_run = '1;
      @(negedge clk);
      counted++;
      budget_run = '0;
      repeat (2) @(negedge clk);
      for (int lane = 0; lane < NUM_TYPES; lane++) begin
        if (overrun[lane] && counted <= allowed)
          fail($sformatf(
               "%s: lane %0d overran at count %0d, its own limit is %0d",
               name,
               lane,
               counted,
               allowed
               ));
        if (!overrun[lane] && counted > allowed)
          fail($sformatf(
               "%s: lane %0d did not overrun at count %0d past %0d", name, lane, counted, allowed));
      end
    end
    commit_both(n);
    repeat (4) @(negedge clk);
    expect_listed('{}, {name, ", after its commit"});
  endtask

  // The deadline register stays at 1440 and the budget register at 100
  task automatic past_limit_cases();
    budget = {TIME_W'(100), TIME_W'(100)};
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    expect_own_limit(1, 101, "window before the long waits");

    // Three windows listed with waits past 2^31 between them, so that the first is older than the
    // third by more than the stamp limit
    close_ago(11, 5);
    move_count(u_dut.now_r + CARRY / 2 + 10);
    close_ago(12, 3);
    move_count(u_dut.now_r + CARRY / 2 + 200);
    close_ago(13, 2);
    repeat (2) @(negedge clk);
    expect_listed('{11, 12, 13}, "windows past the stamp limit");

    commit_both(11);
    commit_both(12);
    commit_both(13);
    repeat (4) @(negedge clk);
    expect_listed('{}, "windows past the stamp limit, after their commits");
    expect_own_limit(2, 101, "window after the long waits");
  endtask

  // RANDOM TRAFFIC
  localparam int DEADLINE_EVERY = 8;  // jobs per lane between deadline changes
  int barrier[NUM_TYPES] = '{0, 0};
  logic [TIME_W-1:0] next_deadline;
  window_id_t fresh[NUM_TYPES][$];  // listed and not yet started or committed in the lane
  bit traffic_on = 1'b0;

  function automatic int random_close(int lag);
    int close = since_reset - $urandom_range(15, lag);
    if (CLOSE_ORDER) begin
      if ($urandom_range(0, 2) == 0) return (close < 0) ? 0 : close;
    end
    return (close < last_close) ? last_close : close;
  endfunction

  // Windows close at random and are listed up to 600 cycles later in close order, while both
  // lists have room. Every close reaches both lanes. With CLOSE_ORDER one close in three is
  // offered without waiting for the later closes already listed.
  initial begin : closer
    window_id_t closed[$];
    wait (directed_done);
    traffic_on = 1'b1;
    while (jobs_done[0] < JOBS || jobs_done[1] < JOBS) begin
      @(negedge clk);
      close_valid = 1'b0;

      // A lane may take a window once the list holds it
      foreach (closed[k]) for (int lane = 0; lane < NUM_TYPES; lane++) fresh[lane].push_back(closed[k]);
      closed.delete();
      if (!rst_n) continue;

      if (listed[0].size() < STAMP_DEPTH - 1 && listed[1].size() < STAMP_DEPTH - 1 &&
          $urandom_range(0, (listed[0].size() < 4 || listed[1].size() < 4) ? 59 : 299) == 0) begin
        closed.push_back(new_id());
        close_valid = 1'b1;
        close_id = closed[0];
        set_close(random_close(600));
      end

      // Bursts fill the lists up to the last entry
      if (!close_valid && $urandom_range(0, 19999) == 0) begin
        while (listed[0].size() < STAMP_DEPTH && listed[1].size() < STAMP_DEPTH) begin
          closed.push_back(new_id());
          close_valid = 1'b1;
          close_id = closed[$];
          set_close(random_close(100));
          @(negedge clk);
        end
        close_valid = 1'b0;
      end
    end
    close_valid = 1'b0;
  end

  // A lane takes the oldest fresh window, or now and then a later one, and commits others
  // without the engine while its count runs. The engine window commits after the run. The
  // deadline is written only in a cycle where both lanes start a job, because the rule does not
  // say whether a running window follows a register write.
  for (genvar lane = 0; lane < NUM_TYPES; lane++) begin : g_lane
    initial begin
      wait (traffic_on);
      while (jobs_done[lane] < JOBS) begin
        automatic int pick = $urandom_range(0, 99);
        automatic int shape = $urandom_range(0, 9);
        automatic int length;
        automatic int at;
        automatic int expected_limit;
        automatic int behind[$];
        automatic window_id_t engine;

        if (jobs_done[lane] % DEADLINE_EVERY == 0) begin
          barrier[lane]++;
          if (barrier[0] == barrier[1]) begin
            if (pick < 15) next_deadline = 16'($urandom_range(0, 100));
            else next_deadline = 16'($urandom_range(200, 1440));
          end
          // A lane that waits commits windows without the engine, so that the closes go on
          while (barrier[0] != barrier[1]) begin
            commit_start[lane] = 1'b0;
            if (fresh[lane].size() != 0 && $urandom_range(0, 15) == 0) begin
              commit_start[lane] = 1'b1;
              commit_id[lane] = fresh[lane].pop_front();
            end
            @(negedge clk);
          end
          commit_start[lane] = 1'b0;
          @(negedge clk);
          deadline = next_deadline;
        end else begin
          @(negedge clk);
        end
        while (fresh[lane].size() == 0) @(negedge clk);

        at = 0;
        if (fresh[lane].size() > 1 && $urandom_range(0, 3) == 0)
          at = $urandom_range(1, fresh[lane].size() - 1);
        engine = fresh[lane][at];
        fresh[lane].delete(at);

        budget[lane] = (pick < 20) ? 16'd340 : 16'($urandom_range(0, 150));
        if (pick > 90 && pick <= 95) budget[lane] = 16'($urandom_range(0, 2));
        if (jobs_done[lane] == JOBS - 1) begin
          // Largest load: 4 x budget alone exceeds 2^17, so the slack needs its full width.
          budget[lane] = 16'($urandom_range(33000, 40000));
          shape = 0;
        end
        touched[lane] = '0;
        job_id[lane] = engine;
        at = find_listed(lane, int'(engine));
        job_close_time[lane] = stamp_of(listed[lane][at].close);
        job_start[lane] = 1'b1;
        budget_run[lane] = 1'b0;
        foreach (listed[lane][k])
        if (k != at && behind.size() < BEHIND) behind.push_back(listed[lane][k].close);
        expected_limit = budget_limit(lane, since_reset - listed[lane][at].close,
                                      listed[lane][at].close, behind);
        if (own_limit(lane, since_reset - listed[lane][at].close) < expected_limit)
          expected_limit = own_limit(lane, since_reset - listed[lane][at].close);
        @(negedge clk);
        job_start[lane] = 1'b0;

        length = expected_limit + $urandom_range(0, 12) - 6;
        if (shape >= 5) length -= $urandom_range(0, 200);
        if (length < 1) length = 1;
        if (jobs_done[lane] == JOBS - 1) length = expected_limit + 20;
        while (length > 0) begin
          budget_run[lane] = ($urandom_range(0, 9) != 0);
          if (budget_run[lane]) begin
            length--;
            if (shape >= 3 && $urandom_range(0, 2) == 0 && touched[lane] < 13'd4000)
              touched[lane] = touched[lane] + 1'b1;
          end
          commit_start[lane] = 1'b0;
          if (shape >= 4 && fresh[lane].size() != 0 && $urandom_range(0, 255) == 0) begin
            at = $urandom_range(0, fresh[lane].size() - 1);
            commit_start[lane] = 1'b1;
            commit_id[lane] = fresh[lane][at];
            fresh[lane].delete(at);
          end
          @(negedge clk);
        end
        commit_start[lane] = 1'b0;
        budget_run[lane] = 1'b0;
        repeat ($urandom_range(0, 12)) @(negedge clk);
        commit_start[lane] = 1'b1;
        commit_id[lane] = engine;
        @(negedge clk);
        commit_start[lane] = 1'b0;
        repeat ($urandom_range(0, 4)) @(negedge clk);
        jobs_done[lane]++;
      end

      // A lane that has finished commits its windows without the engine until the other finishes,
      // because its full list would stop the closes that the other lane waits for
      while (jobs_done[0] < JOBS || jobs_done[1] < JOBS) begin
        commit_start[lane] = 1'b0;
        if (fresh[lane].size() != 0 && $urandom_range(0, 15) == 0) begin
          commit_start[lane] = 1'b1;
          commit_id[lane] = fresh[lane].pop_front();
        end
        @(negedge clk);
      end
      commit_start[lane] = 1'b0;
    end
  end

  initial begin
    foreach (unit_low[unit]) begin
      unit_low[unit]  = 0;
      unit_high[unit] = 0;
    end
    foreach (lane_split[lane]) lane_split[lane] = 0;
    void'($value$plusargs("seed=%d", seed));
    $display("tb_power_ctrl: seed %0d", seed);
    void'($urandom(seed));

    // The past-limit cases run alone, from their own reset
    if (PAST_LIMIT) begin
      past_limit_cases();
      if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
      $display("TEST PASSED");
      $finish;
    end

    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Long waits alone
    if (LONG_WAITS) begin
      for (int lane = 0; lane < NUM_TYPES; lane++) begin
        if (WRAP_MARKS) wrapped_mark_cases(lane);
        else long_wait_cases(lane);
      end
      repeat (10) @(negedge clk);
      $display("directed checks %0d, largest age %0d", directed_checks, largest_age);
      if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
      $display("TEST PASSED");
      $finish;
    end

    // The random traffic of COUNT_CARRY crosses the carry in its first half and the wrap in its
    // second, and that of CLOSE_ORDER the carry in its second half.
    if (COUNT_CARRY) begin
      for (int lane = 0; lane < NUM_TYPES; lane++) carry_cases(lane, CARRY);
      for (int lane = 0; lane < NUM_TYPES; lane++) carry_cases(lane, COUNT_WRAP);
      move_count(CARRY - TRAFFIC_LEAD);
    end else if (CLOSE_ORDER) begin
      for (int lane = 0; lane < NUM_TYPES; lane++) close_order_cases(lane);
      for (int lane = 0; lane < NUM_TYPES; lane++) close_order_carry_cases(lane, CARRY);
      for (int lane = 0; lane < NUM_TYPES; lane++) close_order_carry_cases(lane, COUNT_WRAP);
    end else begin
      for (int lane = 0; lane < NUM_TYPES; lane++) directed_cases(lane);
    end
    directed_done = 1'b1;

    // Reset in mid-traffic. The lanes' fresh windows are lost with the lists, as at the top.
    wait (jobs_done[0] >= JOBS / 2);
    @(negedge clk);
    rst_n = 1'b0;
    time_offset = 0;
    repeat (4) @(negedge clk);
    for (int lane = 0; lane < NUM_TYPES; lane++) fresh[lane].delete();
    if (COUNT_CARRY) move_count(.value(COUNT_WRAP - TRAFFIC_LEAD), .leave_reset(1'b1));
    else if (CLOSE_ORDER) move_count(.value(CARRY - TRAFFIC_LEAD), .leave_reset(1'b1));
    else rst_n = 1'b1;

    wait (jobs_done[0] >= JOBS && jobs_done[1] >= JOBS);
    repeat (10) @(negedge clk);

    $display("overruns X %0d Z %0d, budget floor taken %0d, formula taken %0d, largest age %0d",
             overruns[0], overruns[1], floor_wins, formula_wins, largest_age);
    $display("overruns raised by a close %0d, by the charge %0d, windows saved by a commit start %0d",
             queue_overruns, charge_overruns, rescued);
    $display("charged counts past the own deadline with no window behind %0d", charge_spared);
    $display("commit starts behind an older waiting window %0d, full lists %0d, cycles with more than seven behind %0d",
             out_of_order, full_lists, beyond_seven);
    $display("directed checks %0d, quiet-lane cycles checked %0d", directed_checks, quiet_checks);
    $display("gated unit-cycles %0d of %0d", gated_cycles, cycles * NUM_UNITS);
    if (CLOSE_ORDER || COUNT_CARRY) begin
      $display("closes placed ahead of a waiting window %0d, ahead of the engine window %0d",
               late_offers, late_before_engine);
      $display("closes placed ahead with a job start %0d, with a commit start %0d",
               late_with_start, late_with_commit);
      $display("counted cycles whose limit differs in offer order %0d, overrun decisions %0d",
               order_decides, order_flips);
      $display("count carries %0d, cycles with the carry bit set %0d", carries, high_cycles);
      $display("limits with a stamp above the count's low bits %0d", limits_above);
      if (carries < 4 || high_cycles == 0 || limits_above == 0) fail("coverage goal missed");
    end
    if (CLOSE_ORDER && (late_offers == 0 || late_with_start == 0 || late_with_commit == 0 ||
                        late_before_engine == 0 || order_decides == 0 || order_flips == 0))
      fail("coverage goal missed");
    if (overruns[0] == 0 || overruns[1] == 0 || floor_wins == 0 || formula_wins == 0 ||
        queue_overruns == 0 || rescued == 0 || charge_overruns == 0 ||
        charge_spared == 0 ||
        out_of_order == 0 || full_lists == 0 || beyond_seven == 0 || quiet_checks == 0)
      fail("coverage goal missed");
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      unit_e name = unit_e'(unit);
      if (unit_low[unit] == 0 || unit_high[unit] == 0)
        fail($sformatf("enable of %s never %s", name.name(), unit_low[unit] == 0 ? "low" : "high"));
    end
    for (int lane = 0; lane < NUM_TYPES; lane++) begin
      if (lane_split[lane] == 0)
        fail($sformatf("lane %0d engine enable never low beside its other enables", lane));
    end
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
