// Random run of the window order harness in Verilator, which checks its concurrent assertions.
module window_order_sim;
  import rk_pkg::*;

  localparam int CYCLES = 40000;
  localparam int RESET_EVERY = 9000;

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic                      evt_go;
  logic                      evt_patch;
  evt_kind_e                 evt_kind;
  logic      [  QUBIT_W-1:0] evt_index;
  logic                      evt_final;
  logic                      evt_gap;
  logic      [          1:0] gap_skip;
  logic                      gap_wide;
  round_t                    start_round;
  round_t                    stream_jump;
  logic      [          1:0] mode_flip;
  logic      [          1:0] dist_flip;
  logic                      seal_ready;
  logic      [NUM_TYPES-1:0] job_ready;
  logic      [NUM_TYPES-1:0] load_ready;
  logic      [NUM_TYPES-1:0] cut_go;
  logic      [NUM_TYPES-1:0] cut_toggle;
  logic      [NUM_TYPES-1:0] cut_stab;
  logic      [NUM_TYPES-1:0] cut_fail;

  window_order_harness #(
      .USED_PATCHES(2)
  ) u_harness (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_evt_go     (evt_go),
      .i_evt_patch  (evt_patch),
      .i_evt_kind   (evt_kind),
      .i_evt_index  (evt_index),
      .i_evt_final  (evt_final),
      .i_evt_gap    (evt_gap),
      .i_gap_skip   (gap_skip),
      .i_gap_wide   (gap_wide),
      .i_start_round(start_round),
      .i_stream_jump(stream_jump),
      .i_mode_flip  (mode_flip),
      .i_dist_flip  (dist_flip),
      .i_seal_ready (seal_ready),
      .i_job_ready  (job_ready),
      .i_load_ready (load_ready),
      .i_cut_go     (cut_go),
      .i_cut_toggle (cut_toggle),
      .i_cut_stab   (cut_stab),
      .i_cut_fail   (cut_fail)
  );

  always #1 clk = !clk;

  function automatic logic chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  // STIMULUS
  int jobs_taken;
  int windows_done;

  always @(posedge clk) begin
    if (rst_n) begin
      jobs_taken += $countones(u_harness.job_take);
      windows_done += $countones(u_harness.done_take);
    end
  end

  initial begin
    void'($urandom(7));
    jobs_taken   = 0;
    windows_done = 0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      rst_n = (cycle % RESET_EVERY) >= 4;
      evt_go = chance(70);
      evt_patch = chance(50);
      evt_kind = evt_kind_e'($urandom_range(3));
      evt_index = QUBIT_W'($urandom_range(255));
      evt_final = chance(3);
      evt_gap = chance(2);
      gap_skip = 2'($urandom_range(3));
      gap_wide = chance(25);
      start_round = round_t'($urandom_range(65535));
      stream_jump = chance(50) ? round_t'($urandom_range(65535)) : '0;
      mode_flip = {chance(1), chance(1)};
      dist_flip = {chance(1), chance(1)};
      seal_ready = chance(70);
      for (int t = 0; t < NUM_TYPES; t++) begin
        job_ready[t] = chance(50);
        load_ready[t] = chance(70);
        cut_go[t] = chance(60);
        cut_toggle[t] = chance(30);
        cut_stab[t] = chance(50);
        cut_fail[t] = chance(10);
      end
    end
    if (jobs_taken < 100 || windows_done < 100) begin
      $fatal(1, "TEST FAILED: only %0d jobs taken and %0d finished", jobs_taken, windows_done);
    end
    $display("TEST PASSED: %0d jobs taken, %0d finished", jobs_taken, windows_done);
    $finish;
  end

endmodule
