// Unit testbench of the RAM wrappers, flop and macro builds against one behavioural array each.
module tb_sram;

  int seed = 3;  // +seed=N overrides
  localparam int CYCLES = 40_000;
  localparam int HOT_ADDRS = 6;  // addresses that most accesses go to, so reads meet recent writes

  logic clk = 1'b0;

  always #5 clk = !clk;

  int errors = 0;

  // ONE READ ONE WRITE
  sram_1r1w_check #(
      .DEPTH(32),
      .WIDTH(64)
  ) u_1r1w_flops (
      .i_clk (clk),
      .o_errs()
  );

  sram_1r1w_check #(
      .DEPTH(1024),
      .WIDTH(100)
  ) u_1r1w_rows8 (
      .i_clk (clk),
      .o_errs()
  );

  sram_1r1w_check #(
      .DEPTH(640),
      .WIDTH(64)
  ) u_1r1w_rows5 (
      .i_clk (clk),
      .o_errs()
  );

  // ONE PORT
  sram_1rw_check #(
      .DEPTH(64),
      .WIDTH(32)
  ) u_1rw_flops (
      .i_clk (clk),
      .o_errs()
  );

  sram_1rw_check #(
      .DEPTH(1280),
      .WIDTH(40)
  ) u_1rw_rows5 (
      .i_clk (clk),
      .o_errs()
  );

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    repeat (CYCLES + 4100) @(posedge clk);
    errors = u_1r1w_flops.errors + u_1r1w_rows8.errors + u_1r1w_rows5.errors +
        u_1rw_flops.errors + u_1rw_rows5.errors;
    $display("reads checked: %0d %0d %0d %0d %0d", u_1r1w_flops.checked, u_1r1w_rows8.checked,
             u_1r1w_rows5.checked, u_1rw_flops.checked, u_1rw_rows5.checked);
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule

module sram_1r1w_check #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic i_clk,
    output int   o_errs
);

  logic rst_n;

  logic rd_en = 1'b0;
  logic [ADDR_W-1:0] rd_addr = '0;
  logic [WIDTH-1:0] rd_data;
  logic wr_en = 1'b0;
  logic [ADDR_W-1:0] wr_addr = '0;
  logic [WIDTH-1:0] wr_data = '0;
  logic [WIDTH-1:0] wr_mask = '0;

  rk_sram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk    (i_clk),
      .i_rst_n  (rst_n),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data),
      .i_wr_mask(wr_mask)
  );

  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] expected;
  logic expect_valid = 1'b0;
  logic [ADDR_W-1:0] hot[tb_sram.HOT_ADDRS];
  int errors = 0;
  int checked = 0;

  assign o_errs = errors;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  function automatic logic [ADDR_W-1:0] pick_addr();
    if ($urandom_range(3) != 0) return hot[$urandom_range(tb_sram.HOT_ADDRS - 1)];
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  initial begin
    for (int index = 0; index < tb_sram.HOT_ADDRS; index++) begin
      hot[index] = ADDR_W'($urandom_range(DEPTH - 1));
    end

    // Reset
    rst_n = 1'b0;
    repeat (4) @(negedge i_clk);
    rst_n = 1'b1;

    // Fill
    for (int word = 0; word < DEPTH; word++) begin
      @(negedge i_clk);
      wr_en   = 1'b1;
      wr_addr = ADDR_W'(word);
      wr_data = random_word();
      wr_mask = '1;
    end
    @(negedge i_clk);
    wr_en = 1'b0;

    // Random traffic
    for (int cycle = 0; cycle < tb_sram.CYCLES; cycle++) begin
      @(negedge i_clk);
      rd_en   = $urandom_range(2) != 0;
      rd_addr = pick_addr();
      wr_en   = $urandom_range(2) != 0;
      wr_addr = ($urandom_range(3) == 0) ? rd_addr : pick_addr();
      wr_data = random_word();
      wr_mask = random_word();
    end
    @(negedge i_clk);
    rd_en = 1'b0;
    wr_en = 1'b0;
  end

  // Reference: a read returns the word before a write of the same edge
  always @(posedge i_clk) begin
    if (rd_en) begin
      expected <= model[rd_addr];
      expect_valid <= 1'b1;
    end
    if (wr_en) begin
      model[wr_addr] <= (model[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
    end
  end

  // Read data is compared before every edge, so it must also hold between reads
  always @(negedge i_clk) begin
    if (expect_valid) begin
      checked++;
      if (rd_data !== expected) begin
        errors++;
        if (errors <= 5) begin
          $error("1r1w %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rd_data, expected);
        end
      end
    end
  end

endmodule

module sram_1rw_check #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic i_clk,
    output int   o_errs
);

  logic rst_n;

  logic en = 1'b0;
  logic wr = 1'b0;
  logic [ADDR_W-1:0] addr = '0;
  logic [WIDTH-1:0] wr_data = '0;
  logic [WIDTH-1:0] rd_data;

  rk_sram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk    (i_clk),
      .i_rst_n  (rst_n),
      .i_en     (en),
      .i_wr     (wr),
      .i_addr   (addr),
      .i_wr_data(wr_data),
      .o_rd_data(rd_data)
  );

  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] expected;
  logic expect_valid = 1'b0;
  logic [ADDR_W-1:0] hot[tb_sram.HOT_ADDRS];
  int errors = 0;
  int checked = 0;

  assign o_errs = errors;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  function automatic logic [ADDR_W-1:0] pick_addr();
    if ($urandom_range(3) != 0) return hot[$urandom_range(tb_sram.HOT_ADDRS - 1)];
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  initial begin
    for (int index = 0; index < tb_sram.HOT_ADDRS; index++) begin
      hot[index] = ADDR_W'($urandom_range(DEPTH - 1));
    end

    // Reset
    rst_n = 1'b0;
    repeat (4) @(negedge i_clk);
    rst_n = 1'b1;

    // Fill
    for (int word = 0; word < DEPTH; word++) begin
      @(negedge i_clk);
      en = 1'b1;
      wr = 1'b1;
      addr = ADDR_W'(word);
      wr_data = random_word();
    end

    // Random traffic, with runs of reads that keep a write pending
    for (int cycle = 0; cycle < tb_sram.CYCLES; cycle++) begin
      @(negedge i_clk);
      en = $urandom_range(4) != 0;
      wr = $urandom_range(2) == 0;
      addr = pick_addr();
      wr_data = random_word();
    end
    @(negedge i_clk);
    en = 1'b0;
  end

  // Reference
  always @(posedge i_clk) begin
    if (en && !wr) begin
      expected <= model[addr];
      expect_valid <= 1'b1;
    end
    if (en && wr) begin
      model[addr] <= wr_data;
    end
  end

  always @(negedge i_clk) begin
    if (expect_valid) begin
      checked++;
      if (rd_data !== expected) begin
        errors++;
        if (errors <= 5) begin
          $error("1rw %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rd_data, expected);
        end
      end
    end
  end

endmodule
