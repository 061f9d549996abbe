// Random windows on the predecoder harness in Verilator, which checks its concurrent assertions.
module predecoder_sim;
  import rk_pkg::*;

  localparam int CYCLES = 200000;
  localparam int RESET_EVERY = 50000;
  localparam int ROUNDS = 6;

  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  logic              start;
  logic              top_open;
  logic              bottom_open;
  logic              single_round;
  logic [       1:0] radius;
  logic [   T_W-1:0] commit_len;
  logic [ROUNDS-1:0] erasures;
  logic              defect_go;
  logic [       2:0] defect_t;
  logic [       1:0] defect_i;
  logic              window_end;

  predecoder_harness #(
      .SLOTS (8),
      .ROUNDS(ROUNDS)
  ) u_harness (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_start       (start),
      .i_top_open    (top_open),
      .i_bottom_open (bottom_open),
      .i_single_round(single_round),
      .i_radius      (radius),
      .i_commit_len  (commit_len),
      .i_erasures    (erasures),
      .i_defect_go   (defect_go),
      .i_defect_t    (defect_t),
      .i_defect_i    (defect_i),
      .i_end         (window_end)
  );

  always #1 clk = !clk;

  function automatic logic chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  // STIMULUS
  // Defects are drawn a few plaquettes above the last one taken, so that windows fill and overflow.
  int windows;
  int resolved;
  int unpairs;
  int overflows;
  int cuts;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_harness.window_done) windows++;
      if (u_harness.retire && u_harness.resolved) resolved++;
      if (u_harness.retire && u_harness.unpair) unpairs++;
      if (u_harness.overflow_hit) overflows++;
      if (u_harness.corr_valid && (u_harness.corr.kind == PRE_CUT)) cuts++;
    end
  end

  initial begin
    int next_index;
    void'($urandom(5));
    windows = 0;
    resolved = 0;
    unpairs = 0;
    overflows = 0;
    cuts = 0;
    next_index = 0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      rst_n = (cycle % RESET_EVERY) >= 4;
      start = chance(50);
      top_open = chance(60);
      bottom_open = chance(40);
      single_round = chance(10);
      radius = 2'($urandom_range(2));
      commit_len = T_W'($urandom_range(ROUNDS));
      erasures = chance(20) ? ROUNDS'(1 << $urandom_range(ROUNDS - 1)) : '0;
      if (u_harness.taken_count_r == '0) next_index = $urandom_range(3);
      else
        next_index = 4 * 32'(u_harness.last_taken_r[NODE_W-1-:T_W]) +
          32'(u_harness.last_taken_r[JJ_W+:2]) + (chance(
            60
        ) ? 1 : $urandom_range(
            2, 5
        ));
      defect_go  = chance(60);
      defect_t   = 3'(next_index / 4);
      defect_i   = 2'(next_index % 4);
      window_end = chance(4);
    end
    if (windows < 1000 || resolved < 1000 || unpairs < 10 || overflows < 10 || cuts < 10) begin
      $fatal(1, "TEST FAILED: %0d windows, %0d resolved, %0d unpaired, %0d overflows, %0d cuts",
             windows, resolved, unpairs, overflows, cuts);
    end
    $display("TEST PASSED: %0d windows, %0d resolved, %0d unpaired, %0d overflows, %0d cuts",
             windows, resolved, unpairs, overflows, cuts);
    $finish;
  end

endmodule
