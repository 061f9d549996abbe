// Random jobs on the union-find harness in Verilator, which checks its concurrent assertions.
module uf_merge_sim;
  import rk_pkg::*;
  import rk_lattice_pkg::*;

  localparam int JOBS = 400;
  localparam int JOB_CYCLES = 120;
  localparam int NODES = 13;
  localparam logic [RAM_DATA_W-1:0] MEMBER_BITS = 64'h8000_0000_8000_0000;

  logic       clk = 1'b0;
  logic       rst_n = 1'b0;
  logic       create_go;
  logic [3:0] create_pick;
  logic       merge_phase;
  logic       merge_go;
  logic [3:0] merge_pick_x;
  logic [3:0] merge_pick_y;
  logic [3:0] watch_a;
  logic [3:0] watch_b;

  uf_merge_harness #(
      .ROUNDS(3)
  ) u_harness (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_create_go   (create_go),
      .i_create_pick (create_pick),
      .i_merge_phase (merge_phase),
      .i_merge_go    (merge_go),
      .i_merge_pick_x(merge_pick_x),
      .i_merge_pick_y(merge_pick_y),
      .i_watch_a     (watch_a),
      .i_watch_b     (watch_b)
  );

  always #1 clk = !clk;

  // The RAM model starts each job with every member bit clear, as the lane leaves it.
  task automatic clear_members();
    for (int k = 0; k < NODES; k++) begin
      u_harness.mem_r[k] = {$urandom(), $urandom()} & ~MEMBER_BITS;
    end
  endtask

  // STIMULUS
  int unions;

  always @(posedge clk) begin
    if (rst_n && u_harness.tree_valid) unions++;
  end

  initial begin
    void'($urandom(11));
    unions = 0;
    for (int job = 0; job < JOBS; job++) begin
      @(negedge clk);
      rst_n = 1'b0;
      @(negedge clk);
      clear_members();
      for (int cycle = 0; cycle < JOB_CYCLES; cycle++) begin
        @(negedge clk);
        rst_n = 1'b1;
        create_go = $urandom_range(99) < 60;
        create_pick = 4'($urandom_range(NODES - 2));
        merge_phase = (cycle > 8) && ($urandom_range(99) < 30);
        merge_go = $urandom_range(99) < 70;
        merge_pick_x = 4'($urandom_range(NODES - 1));
        merge_pick_y = 4'($urandom_range(NODES - 1));
        watch_a = 4'($urandom_range(NODES - 1));
        watch_b = 4'($urandom_range(NODES - 1));
      end
    end
    if (unions < JOBS) begin
      $fatal(1, "TEST FAILED: only %0d unions in %0d jobs", unions, JOBS);
    end
    $display("TEST PASSED: %0d unions in %0d jobs", unions, JOBS);
    $finish;
  end

endmodule
