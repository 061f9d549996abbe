// Random run of the ingress harness in Verilator at the shipped round buffer size.
module ingress_sim;
  import rk_pkg::*;

  localparam int CYCLES = 60000;
  localparam int RESET_EVERY = 15000;
  localparam int USED_PATCHES = 2;

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic                      syn_go;
  logic                      syn_patch;
  logic   [             1:0] round_step;
  logic                      round_any;
  round_t                    round_free;
  logic                      syn_final;
  logic                      length_flip;
  logic   [  SYN_DATA_W-1:0] syn_data;
  round_t                    start_round;
  logic   [USED_PATCHES-1:0] enable_flip;
  logic                      det_ready;
  stamp_t                    now;

  ingress_harness #(
      .NUM_SLOTS   (16),
      .USED_PATCHES(USED_PATCHES),
      .MODEL_DEPTH (32)
  ) u_harness (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_syn_go     (syn_go),
      .i_syn_patch  (syn_patch),
      .i_round_step (round_step),
      .i_round_any  (round_any),
      .i_round_free (round_free),
      .i_syn_final  (syn_final),
      .i_length_flip(length_flip),
      .i_syn_data   (syn_data),
      .i_start_round(start_round),
      .i_enable_flip(enable_flip),
      .i_det_ready  (det_ready),
      .i_now        (now)
  );

  always #1 clk = !clk;

  function automatic logic chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  // STIMULUS
  // The sink stalls in long stretches so that the round buffer fills and the source waits.
  int rounds_left;
  int read_drops;
  int write_drops;
  int gaps;
  int full_cycles;
  int sink_percent;

  always @(posedge clk) begin
    if (rst_n) begin
      rounds_left += int'(u_harness.out_start);
      read_drops += int'(u_harness.read_drops);
      write_drops += int'(u_harness.write_drop);
      gaps += int'(u_harness.out_start && u_harness.det_beat.gap);
      full_cycles += int'(u_harness.syn_valid_r && !u_harness.syn_ready);
    end
  end

  initial begin
    void'($urandom(11));
    rounds_left = 0;
    read_drops = 0;
    write_drops = 0;
    gaps = 0;
    full_cycles = 0;
    sink_percent = 90;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      rst_n = (cycle % RESET_EVERY) >= 4;
      if ((cycle % 500) == 0) begin
        sink_percent = chance(30) ? 5 : 90;
      end
      syn_go = chance(80);
      syn_patch = chance(50);
      round_step = chance(85) ? 2'd0 : 2'($urandom_range(3));
      round_any = chance(1);
      round_free = round_t'($urandom_range(65535));
      syn_final = chance(2);
      length_flip = chance(2);
      syn_data = {$urandom, $urandom};
      start_round = round_t'($urandom_range(65535));
      for (int p = 0; p < USED_PATCHES; p++) begin
        enable_flip[p] = u_harness.enable_r[p] ? (chance(1) && chance(30)) : chance(5);
      end
      det_ready = chance(sink_percent);
      now = stamp_t'(cycle);
    end
    if (rounds_left < 1000 || read_drops < 20 || write_drops < 100 || gaps < 20 ||
        full_cycles < 1000) begin
      $fatal(1, "TEST FAILED: %0d rounds left, %0d read drops, %0d write drops, %0d gaps, %0d full",
             rounds_left, read_drops, write_drops, gaps, full_cycles);
    end
    $display("TEST PASSED: %0d rounds left, %0d read drops, %0d write drops, %0d gaps, %0d full",
             rounds_left, read_drops, write_drops, gaps, full_cycles);
    $finish;
  end

endmodule
