// Power controller with windows that wait past the stamp limit, and the window after them.
module tb_power_ctrl_past_limit
  import rk_pkg::*;
;

  localparam longint SPAN_32 = 64'd1 << 32;
  localparam int BUDGET = 100;
  localparam int DEADLINE = 1440;
  localparam int IO_RESERVE = 80;
  localparam int LIMIT_WAIT = 8;  // cycles from the job start past the first limit
  localparam int WATCHDOG = 100_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // DUT
  logic close_valid = 1'b0;
  window_id_t close_id = '0;
  stamp_t close_time = '0;
  logic [NUM_TYPES-1:0] job_start = '0;
  window_id_t [NUM_TYPES-1:0] job_id = '0;
  stamp_t [NUM_TYPES-1:0] job_close_time = '0;
  logic [NUM_TYPES-1:0] budget_run = '0;
  logic [NUM_TYPES-1:0][COUNT_W-1:0] touched = '0;
  logic [NUM_TYPES-1:0] commit_start = '0;
  window_id_t [NUM_TYPES-1:0] commit_id = '0;
  logic [NUM_TYPES-1:0][TIME_W-1:0] budget = {TIME_W'(BUDGET), TIME_W'(BUDGET)};
  logic [TIME_W-1:0] deadline = TIME_W'(DEADLINE);
  logic [NUM_UNITS-1:0] unit_en;
  logic [NUM_TYPES-1:0] overrun;
  stamp_t now;

  rk_power_ctrl u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_busy          ('0),
      .i_wake          ('0),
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

  int errors = 0;

  task automatic fail(string msg);
    errors++;
    $display("ERROR %0t: %s", $time, msg);
  endtask

  function automatic window_id_t id_of(int n);
    return '{patch: patch_t'(n % NUM_PATCHES), seq: seq_t'(n / NUM_PATCHES)};
  endfunction

  // STIMULUS
  // Every task starts and ends at a falling edge.
  task automatic close_ago(int n, int ago);
    close_valid = 1'b1;
    close_id = id_of(n);
    close_time = now - stamp_t'(ago);
    @(negedge clk);
    close_valid = 1'b0;
  endtask

  task automatic commit(int n);
    commit_start = '1;
    commit_id = {id_of(n), id_of(n)};
    @(negedge clk);
    commit_start = '0;
  endtask

  // The controller's own count check would fire on the jump, so it is off for that edge
  task automatic move_count(longint cycles);
    logic [STAMP_W:0] value;
    value = u_dut.now_r + (STAMP_W + 1)'(cycles);
    $assertoff(0, u_dut);
    force u_dut.now_r = value;
    release u_dut.now_r;
    #1;
    if (u_dut.now_r !== value)
      fail($sformatf("count %0h after its release, forced %0h", u_dut.now_r, value));
    @(negedge clk);
    $asserton(0, u_dut);
  endtask

  // CHECKS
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
    int limit;
    int count;
    limit = DEADLINE - age - IO_RESERVE;
    close_ago(n, age);
    job_start = '1;
    job_id = {id_of(n), id_of(n)};
    job_close_time = {now - stamp_t'(age), now - stamp_t'(age)};
    @(negedge clk);
    job_start = '0;
    repeat (LIMIT_WAIT) @(negedge clk);
    count = 0;
    while (count < limit + 1) begin
      budget_run = '1;
      @(negedge clk);
      count++;
      budget_run = '0;
      repeat (2) @(negedge clk);
      for (int lane = 0; lane < NUM_TYPES; lane++) begin
        if (overrun[lane] && count <= limit)
          fail($sformatf(
               "%s: lane %0d overran at count %0d, its own limit is %0d", name, lane, count, limit
               ));
        if (!overrun[lane] && count > limit)
          fail($sformatf(
               "%s: lane %0d did not overrun at count %0d past %0d", name, lane, count, limit));
      end
    end
    commit(n);
    repeat (4) @(negedge clk);
    expect_listed('{}, {name, ", after its commit"});
  endtask

  initial begin
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    expect_own_limit(1, 101, "window before the long waits");

    // Three windows listed with waits past 2^32 between them, so that the first is older than the
    // third by more than the stamp limit
    close_ago(11, 5);
    move_count(SPAN_32 / 2 + 10);
    close_ago(12, 3);
    move_count(SPAN_32 / 2 + 200);
    close_ago(13, 2);
    repeat (2) @(negedge clk);
    expect_listed('{11, 12, 13}, "windows past the stamp limit");

    commit(11);
    commit(12);
    commit(13);
    repeat (4) @(negedge clk);
    expect_listed('{}, "windows past the stamp limit, after their commits");
    expect_own_limit(2, 101, "window after the long waits");

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
