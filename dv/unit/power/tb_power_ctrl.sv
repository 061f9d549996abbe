// Unit testbench of the power and deadline controller.
module tb_power_ctrl;
  import rk_pkg::*;

  int seed = 11;  // +seed=N overrides
  localparam int WATCHDOG = 1_000_000;
  localparam int JOBS = 2000;  // per lane
  localparam int IO_RESERVE = 80;
  localparam int STAMP_BACK = 12;  // a stamp is this many cycles before the queued count rose
  localparam int QUEUE_MAX = 7;
  localparam int FIRST_LIMIT = 4;  // cycles from the job start to the first limit

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // DUT
  logic [NUM_UNITS-1:0] busy = '0;
  logic [NUM_UNITS-1:0] wake = '0;
  logic [NUM_UNITS-1:0] unit_en;
  logic [NUM_TYPES-1:0] job_start = '0;
  stamp_t [NUM_TYPES-1:0] job_close_time = '0;
  logic [NUM_TYPES-1:0] budget_run = '0;
  logic [NUM_TYPES-1:0][PATCH_W:0] queued = '0;
  logic [NUM_TYPES-1:0][TIME_W-1:0] budget = '0;
  logic [TIME_W-1:0] deadline = 16'd1440;
  logic [NUM_TYPES-1:0] overrun;
  stamp_t now;

  rk_power_ctrl u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_busy          (busy),
      .i_wake          (wake),
      .o_unit_en       (unit_en),
      .i_job_start     (job_start),
      .i_job_close_time(job_close_time),
      .i_budget_run    (budget_run),
      .i_queued        (queued),
      .i_budget        (budget),
      .i_deadline      (deadline),
      .o_overrun       (overrun),
      .o_now           (now)
  );

  // MODEL
  int errors = 0;
  int cycles = 0;
  int since_reset = 0;
  logic [NUM_UNITS-1:0] expect_en = '1;
  int limit[NUM_TYPES];
  int first_limit[NUM_TYPES];
  int age[NUM_TYPES];
  int count[NUM_TYPES];
  int close_at_start[NUM_TYPES];
  int since_start[NUM_TYPES];
  bit limit_held[NUM_TYPES];  // a limit has been taken for the window
  int queued_seen[NUM_TYPES][$];  // i_queued of the last cycles, newest last
  int stamps[NUM_TYPES][$];  // windows behind the engine, oldest first
  int stamps_seen[NUM_TYPES][$];  // one snapshot per cycle, newest last, entries then stamps
  bit ran_last[NUM_TYPES];  // the count moved in the cycle before
  bit reset_last[NUM_TYPES];
  bit expect_overrun[NUM_TYPES];
  bit job_seen[NUM_TYPES];
  bit first_eval[NUM_TYPES];
  bit took_floor[NUM_TYPES];
  bit took_formula[NUM_TYPES];
  int overruns[NUM_TYPES];
  int floor_wins = 0;
  int formula_wins = 0;
  int future_close = 0;
  int queue_overruns = 0;  // raised by a queued rise, not by the count
  int rescued = 0;  // ran past the limit it started with, saved by a queued fall
  int gated_cycles = 0;
  int unit_low[NUM_UNITS];
  int unit_high[NUM_UNITS];
  int lane_split[NUM_TYPES];  // engine gated while the predecoder or the peeler runs

  task automatic fail(string msg);
    $display("ERROR @%0d: %s", cycles, msg);
    errors++;
    if (errors > 10) $fatal(1, "TEST FAILED: too many errors");
  endtask

  // Budget rule written out in plain integers. The stamps are those of the windows queued five
  // cycles before, as the limit sees them.
  function automatic int budget_limit(int lane, int window_age, int close, int behind[$]);
    int tightest = 0;
    int slack;
    foreach (behind[k]) begin
      int gap = (behind[k] - close) & 16'hffff;
      if (gap > 32767) gap -= 65536;
      if (gap - (k + 1) * int'(budget[lane]) < tightest)
        tightest = gap - (k + 1) * int'(budget[lane]);
    end
    slack = int'(deadline) - window_age - IO_RESERVE + tightest;
    return (slack > int'(budget[lane])) ? slack : int'(budget[lane]);
  endfunction

  // Queued count of two cycles before against the stamps: a fall drops the oldest stamps, a rise
  // adds stamps of that cycle less 12.
  task automatic track_queued(int lane, bit in_reset);
    int behind[$];
    queued_seen[lane].push_back(int'(queued[lane]));
    if (queued_seen[lane].size() > 3) void'(queued_seen[lane].pop_front());
    if (in_reset) stamps[lane].delete();
    else if (queued_seen[lane].size() == 3) begin
      int target = queued_seen[lane][0];
      while (stamps[lane].size() > target) void'(stamps[lane].pop_front());
      while (stamps[lane].size() < target)
        stamps[lane].push_back((since_reset - 2 - STAMP_BACK) & 16'hffff);
    end
    stamps_seen[lane].push_back(stamps[lane].size());
    foreach (stamps[lane][k]) stamps_seen[lane].push_back(stamps[lane][k]);
  endtask

  // Stamps as they stood three cycles before
  function automatic void stamps_behind(int lane, output int behind[$]);
    int snapshot = 0;
    int at = 0;
    int starts[$];
    while (at < stamps_seen[lane].size()) begin
      starts.push_back(at);
      at += 1 + stamps_seen[lane][at];
    end
    behind.delete();
    if (starts.size() < 4) return;
    snapshot = starts[starts.size()-4];
    for (int k = 1; k <= stamps_seen[lane][snapshot]; k++)
      behind.push_back(stamps_seen[lane][snapshot+k]);
    if (starts.size() > 6) stamps_seen[lane] = stamps_seen[lane][starts[starts.size()-6]:$];
  endfunction

  function automatic int age_now(int lane);
    return (int'(now) - int'(job_close_time[lane])) & 16'hffff;
  endfunction

  task automatic close_window(int lane);
    if (!job_seen[lane]) return;
    if (took_floor[lane]) floor_wins++;
    if (took_formula[lane]) formula_wins++;
    if (!expect_overrun[lane] && !first_eval[lane] && count[lane] > first_limit[lane]) rescued++;
  endtask

  always @(posedge clk) begin
    int last_limit;

    cycles++;
    if (cycles > WATCHDOG) $fatal(1, "TEST FAILED: watchdog at %0d cycles", cycles);

    if (!rst_n) begin
      if (unit_en !== '1) fail("enables low in reset");
      expect_en   = '1;
      since_reset = 0;
      foreach (count[l]) begin
        close_window(l);
        count[l] = 0;
        expect_overrun[l] = 1'b0;
        job_seen[l] = 1'b0;
        ran_last[l] = 1'b0;
        track_queued(l, 1'b1);
        reset_last[l] = 1'b1;
      end
    end else begin
      if (unit_en !== expect_en) fail($sformatf("enables %b, expected %b", unit_en, expect_en));
      if (now !== stamp_t'(since_reset)) fail($sformatf("now %0d, expected %0d", now, since_reset));
      for (int lane = 0; lane < NUM_TYPES; lane++) begin
        if (overrun[lane] !== expect_overrun[lane])
          fail($sformatf(
               "lane %0d overrun %0d, expected %0d (count %0d limit %0d)",
               lane,
               overrun[lane],
               expect_overrun[lane],
               count[lane],
               limit[lane]
               ));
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

      for (int lane = 0; lane < NUM_TYPES; lane++) begin
        int behind[$];
        track_queued(lane, reset_last[lane]);
        reset_last[lane] = 1'b0;
        stamps_behind(lane, behind);
        if (job_start[lane]) begin
          close_window(lane);
          age[lane] = age_now(lane);
          close_at_start[lane] = int'(job_close_time[lane]);
          if (age[lane] > 32767) future_close++;
          job_seen[lane] = 1'b1;
          first_eval[lane] = 1'b1;
          limit_held[lane] = 1'b0;
          since_start[lane] = 0;
          took_floor[lane] = 1'b0;
          took_formula[lane] = 1'b0;
          expect_overrun[lane] = 1'b0;
          count[lane] = 0;
        end else if (job_seen[lane]) begin
          since_start[lane]++;

          // The limit is taken once at the fourth cycle and then whenever the count has moved
          if (since_start[lane] >= FIRST_LIMIT && (ran_last[lane] || !limit_held[lane])) begin
            last_limit  = limit[lane];
            limit[lane] = budget_limit(lane, age[lane], close_at_start[lane], behind);
            if (first_eval[lane]) first_limit[lane] = limit[lane];
            if (budget_run[lane]) begin
              if (limit[lane] == int'(budget[lane])) took_floor[lane] = 1'b1;
              else took_formula[lane] = 1'b1;
            end
            if (count[lane] > limit[lane] && !expect_overrun[lane]) begin
              expect_overrun[lane] = 1'b1;
              overruns[lane]++;
              if (!first_eval[lane] && count[lane] <= last_limit) queue_overruns++;
            end
            first_eval[lane] = 1'b0;
            limit_held[lane] = 1'b1;
          end
          if (budget_run[lane] && count[lane] < 65535) count[lane]++;
        end
        ran_last[lane] = job_seen[lane] && !job_start[lane] && budget_run[lane];
      end
      expect_en = busy | wake;
      since_reset++;
    end
  end


  // STIMULUS
  int jobs_done[NUM_TYPES] = '{0, 0};
  bit traffic = 1'b1;

  always @(negedge clk) begin
    busy = NUM_UNITS'($urandom()) & NUM_UNITS'($urandom());
    wake = NUM_UNITS'($urandom()) & NUM_UNITS'($urandom()) & NUM_UNITS'($urandom());
  end

  // DIRECTED CASES
  int directed_checks = 0;
  bit directed_done = 1'b0;

  task automatic start_window(int lane, int window_budget, int window_age, int waiting);

    // Empty the stamp queue first, so that the waiting windows are stamped in the start cycle
    @(negedge clk);
    queued[lane] = '0;
    repeat (3) @(negedge clk);
    budget[lane] = 16'(window_budget);
    queued[lane] = 3'(waiting);
    job_close_time[lane] = now - stamp_t'(window_age);
    job_start[lane] = 1'b1;
    budget_run[lane] = 1'b0;
    @(negedge clk);
    job_start[lane] = 1'b0;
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
  // 1440 - 300 - 80 = 1060 cycles. Windows waiting at the start are stamped 12 cycles after their
  // close time, and a rise during the window is stamped about age + count - 12 after the close.
  // Queued is changed only while the count runs or before it resumes, because once i_budget_run
  // stays low the commit may have started and no overrun is due.
  task automatic directed_cases(int lane);
    // Alone, at the limit and one past
    start_window(lane, 100, 300, 0);
    run_for(lane, 1060);
    expect_overrun_flag(lane, 1'b0, "alone at the limit");
    start_window(lane, 100, 300, 0);
    run_for(lane, 1061);
    expect_overrun_flag(lane, 1'b1, "alone one past the limit");

    // Stall holds the count
    start_window(lane, 100, 300, 0);
    run_for(lane, 500);
    repeat (700) @(negedge clk);
    run_for(lane, 560);
    repeat (300) @(negedge clk);
    expect_overrun_flag(lane, 1'b0, "at the limit after a stall");
    run_for(lane, 1);
    expect_overrun_flag(lane, 1'b1, "one past the limit after a stall");

    // Commit start stops the count
    start_window(lane, 100, 300, 0);
    run_for(lane, 1000);
    repeat (1200) @(negedge clk);
    expect_overrun_flag(lane, 1'b0, "long after commit start");

    // Waiting at the start, stamped 288 after the close: 1060 + 288 - 4 x 100 = 948
    start_window(lane, 100, 300, 4);
    run_for(lane, 948);
    expect_overrun_flag(lane, 1'b0, "waiting at the start, at the limit");
    run_for(lane, 1);
    expect_overrun_flag(lane, 1'b1, "waiting at the start, one past the limit");

    // Rise down to the register
    start_window(lane, 200, 100, 0);
    run_for(lane, 200);
    queued[lane] = 3'd7;  // about 1260 + 289 - 7 x 200, below 200
    repeat (20) @(negedge clk);
    expect_overrun_flag(lane, 1'b0, "at the register after a rise");
    run_for(lane, 1);
    expect_overrun_flag(lane, 1'b1, "one past the register after a rise");

    // Rise during the window
    start_window(lane, 400, 200, 0);
    run_for(lane, 400);
    queued[lane] = 3'd3;  // about 1160 + 589 - 3 x 400 = 549
    run_for(lane, 100);
    expect_overrun_flag(lane, 1'b0, "queued rise during the window, under the limit");
    run_for(lane, 100);
    expect_overrun_flag(lane, 1'b1, "queued rise during the window");

    // A late close leaves the own deadline in force
    start_window(lane, 300, 300, 0);
    run_for(lane, 300);
    queued[lane] = 3'd1;  // about 589 - 300, above zero
    run_for(lane, 760);
    expect_overrun_flag(lane, 1'b0, "late close, at the limit");
    run_for(lane, 1);
    expect_overrun_flag(lane, 1'b1, "late close, one past the limit");

    // Fall during the window
    start_window(lane, 100, 300, 4);  // 948 at the start
    run_for(lane, 600);
    queued[lane] = 3'd1;  // 1060
    run_for(lane, 300);
    expect_overrun_flag(lane, 1'b0, "queued fall during the window");
    run_for(lane, 160);
    expect_overrun_flag(lane, 1'b0, "at the limit after a fall");
    run_for(lane, 1);
    expect_overrun_flag(lane, 1'b1, "one past the limit after a fall");

    // Rise for a single cycle
    start_window(lane, 200, 300, 0);
    run_for(lane, 500);
    budget_run[lane] = 1'b1;
    queued[lane] = 3'd7;  // about 1060 + 789 - 7 x 200 = 449
    @(negedge clk);
    queued[lane] = 3'd0;
    run_for(lane, 8);
    expect_overrun_flag(lane, 1'b1, "queued rise for one cycle");

    // Fall just before the count reaches the old limit
    start_window(lane, 100, 300, 4);  // 948 at the start
    run_for(lane, 938);
    queued[lane] = 3'd1;
    run_for(lane, 20);
    expect_overrun_flag(lane, 1'b0, "queued fall before the old limit");
    queued[lane] = 3'd0;
  endtask


  // RANDOM TRAFFIC
  localparam int QUEUED_MAX = 2 ** (PATCH_W + 1) - 1;
  localparam int DEADLINE_EVERY = 8;  // jobs per lane between deadline changes
  int barrier[NUM_TYPES] = '{0, 0};
  logic [TIME_W-1:0] next_deadline;

  // Queued stays, drifts or steps while a window runs and is held once its commit starts. The
  // deadline is written only in a cycle where both lanes start a job, because the rule does not say
  // whether a running window follows a register write.
  for (genvar lane = 0; lane < NUM_TYPES; lane++) begin : g_lane
    initial begin
      wait (directed_done);
      while (jobs_done[lane] < JOBS) begin
        automatic int pick = $urandom_range(0, 99);
        automatic int shape = $urandom_range(0, 9);
        automatic int length;
        automatic int step_at;
        automatic bit stepped = 1'b0;
        automatic int expected_limit;

        if (jobs_done[lane] % DEADLINE_EVERY == 0) begin
          barrier[lane]++;
          if (barrier[0] == barrier[1]) begin
            if (pick < 15) next_deadline = 16'($urandom_range(0, 100));
            else next_deadline = 16'($urandom_range(200, 1440));
          end
          wait (barrier[0] == barrier[1]);
          @(negedge clk);
          deadline = next_deadline;
        end else begin
          @(negedge clk);
        end

        budget[lane] = (pick < 20) ? 16'd340 : 16'($urandom_range(0, 150));
        queued[lane] = 3'($urandom_range(0, NUM_PATCHES));
        job_close_time[lane] = now - stamp_t'($urandom_range(0, 800));
        if (pick > 95) job_close_time[lane] = now + stamp_t'($urandom_range(1, 500));
        if (pick > 90 && pick <= 95) budget[lane] = 16'($urandom_range(0, 2));
        if (jobs_done[lane] == JOBS - 1) begin
          // Largest load: 4 x budget alone exceeds 2^17, so the slack needs its full width.
          budget[lane] = 16'($urandom_range(33000, 40000));
          queued[lane] = 3'(NUM_PATCHES);
          shape = 0;
        end
        job_start[lane]  = 1'b1;
        budget_run[lane] = logic'($urandom_range(0, 1));
        expected_limit   = budget_limit(lane, age_now(lane), int'(job_close_time[lane]), stamps[lane]);
        @(negedge clk);
        job_start[lane] = 1'b0;

        length = expected_limit + $urandom_range(0, 12) - 6;
        if (length < 1) length = 1;
        if (jobs_done[lane] == JOBS - 1) length = expected_limit + 20;
        step_at = $urandom_range(1, length);
        while (length > 0) begin
          budget_run[lane] = ($urandom_range(0, 9) != 0);
          if (budget_run[lane]) length--;
          if (shape >= 4 && shape <= 6 && $urandom_range(0, 31) == 0) begin
            if (queued[lane] == 0) queued[lane]++;
            else if (int'(queued[lane]) == QUEUED_MAX || $urandom_range(0, 1) == 0) queued[lane]--;
            else queued[lane]++;
          end
          if (shape >= 7 && !stepped && length <= step_at) begin
            queued[lane] = 3'($urandom_range(0, QUEUED_MAX));
            stepped = 1'b1;
          end
          @(negedge clk);
        end
        budget_run[lane] = 1'b0;
        repeat ($urandom_range(0, 4)) @(negedge clk);
        jobs_done[lane]++;
      end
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
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    for (int lane = 0; lane < NUM_TYPES; lane++) directed_cases(lane);
    directed_done = 1'b1;

    // Reset in mid-traffic
    wait (jobs_done[0] >= JOBS / 2);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    wait (jobs_done[0] >= JOBS && jobs_done[1] >= JOBS);
    repeat (10) @(negedge clk);

    $display("overruns X %0d Z %0d, budget floor taken %0d, formula taken %0d, future close %0d",
             overruns[0], overruns[1], floor_wins, formula_wins, future_close);
    $display("overruns raised by a queued rise %0d, windows saved by a queued fall %0d",
             queue_overruns, rescued);
    $display("directed checks %0d", directed_checks);
    $display("gated unit-cycles %0d of %0d", gated_cycles, cycles * NUM_UNITS);
    if (overruns[0] == 0 || overruns[1] == 0 || floor_wins == 0 || formula_wins == 0 ||
        future_close == 0 || queue_overruns == 0 || rescued == 0)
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
