// Unit testbench of the power and deadline controller.
module tb_power_ctrl;
  import rk_pkg::*;

  int seed = 11;  // +seed=N overrides
  localparam int WATCHDOG = 1_000_000;
  localparam int JOBS = 2000;  // per lane
  localparam int IO_RESERVE = 80;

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
  int count[NUM_TYPES];
  bit expect_overrun[NUM_TYPES];
  bit job_seen[NUM_TYPES];
  int overruns[NUM_TYPES];
  int floor_wins = 0;
  int formula_wins = 0;
  int future_close = 0;
  int gated_cycles = 0;
  int unit_low[NUM_UNITS];
  int unit_high[NUM_UNITS];
  int lane_split[NUM_TYPES];  // engine gated while the predecoder or the peeler runs

  task automatic fail(string msg);
    $display("ERROR @%0d: %s", cycles, msg);
    errors++;
    if (errors > 10) $fatal(1, "TEST FAILED: too many errors");
  endtask

  // Budget rule written out in plain integers
  function automatic int budget_limit(int lane);
    int age = (int'(now) - int'(job_close_time[lane])) & 16'hffff;
    int slack = int'(deadline) - age - IO_RESERVE - int'(budget[lane]) * int'(queued[lane]);
    return (slack > int'(budget[lane])) ? slack : int'(budget[lane]);
  endfunction

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG) $fatal(1, "TEST FAILED: watchdog at %0d cycles", cycles);

    if (!rst_n) begin
      if (unit_en !== '1) fail("enables low in reset");
      expect_en   = '1;
      since_reset = 0;
      foreach (count[l]) begin
        count[l] = 0;
        expect_overrun[l] = 1'b0;
        job_seen[l] = 1'b0;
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
        if (job_start[lane]) begin
          limit[lane] = budget_limit(lane);
          if (limit[lane] == budget[lane]) floor_wins++;
          else formula_wins++;
          if (((int'(now) - int'(job_close_time[lane])) & 16'hffff) > 32767) future_close++;
          job_seen[lane] = 1'b1;
          expect_overrun[lane] = 1'b0;
          count[lane] = 0;
        end else begin
          if (job_seen[lane] && count[lane] > limit[lane] && !expect_overrun[lane]) begin
            expect_overrun[lane] = 1'b1;
            overruns[lane]++;
          end
          if (budget_run[lane] && count[lane] < 65535) count[lane]++;
        end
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

  // One job at a time per lane: start, a run of random length around the limit, then idle
  for (genvar lane = 0; lane < NUM_TYPES; lane++) begin : g_lane
    initial begin
      @(posedge rst_n);
      while (jobs_done[lane] < JOBS) begin
        automatic int pick = $urandom_range(0, 99);
        automatic int length;
        automatic int expected_limit;
        @(negedge clk);
        budget[lane] = (pick < 20) ? 16'd340 : 16'($urandom_range(0, 150));
        deadline = (pick < 10) ? 16'($urandom_range(0, 100)) : 16'($urandom_range(200, 1440));
        queued[lane] = 3'($urandom_range(0, NUM_PATCHES));
        job_close_time[lane] = now - stamp_t'($urandom_range(0, 800));
        if (pick > 95) job_close_time[lane] = now + stamp_t'($urandom_range(1, 500));
        if (pick > 90 && pick <= 95) budget[lane] = 16'($urandom_range(0, 2));
        if (jobs_done[lane] == JOBS - 1) begin
          // Largest load: 4 x budget alone exceeds 2^17, so the slack needs its full width.
          budget[lane] = 16'($urandom_range(33000, 40000));
          queued[lane] = 3'(NUM_PATCHES);
        end
        job_start[lane]  = 1'b1;
        budget_run[lane] = logic'($urandom_range(0, 1));
        expected_limit   = budget_limit(lane);
        @(negedge clk);
        job_start[lane] = 1'b0;
        length = expected_limit + $urandom_range(0, 12) - 6;
        if (length < 1) length = 1;
        if (jobs_done[lane] == JOBS - 1) length = expected_limit + 20;
        while (length > 0) begin
          budget_run[lane] = ($urandom_range(0, 9) != 0);
          if (budget_run[lane]) length--;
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
    $display("gated unit-cycles %0d of %0d", gated_cycles, cycles * NUM_UNITS);
    if (overruns[0] == 0 || overruns[1] == 0 || floor_wins == 0 || formula_wins == 0 ||
        future_close == 0)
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
