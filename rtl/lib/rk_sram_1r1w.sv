// One-read one-write RAM with bit write mask, flops up to 4,096 bits and fakeregfile_128x64 tiles above.
module rk_sram_1r1w #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic [ WIDTH-1:0] i_wr_mask
);

  localparam int TILE_DEPTH = 128;
  localparam int TILE_WIDTH = 64;
  localparam int TILE_ADDR_W = 7;
  localparam int FLOP_LIMIT = 4096;

  if (DEPTH * WIDTH <= FLOP_LIMIT) begin : g_flops

    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem_r[i_wr_addr] <= (mem_r[i_wr_addr] & ~i_wr_mask) | (i_wr_data & i_wr_mask);
      end
      if (i_rd_en) begin
        rd_data_r <= mem_r[i_rd_addr];
      end
    end

    assign o_rd_data = rd_data_r;

    // Flop arrays hold no write in flight, so they need no reset
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_rst_n;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_rst_n = i_rst_n;

  end else begin : g_macros

    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PAD_WIDTH = COLS * TILE_WIDTH;
    localparam int GROUP_SHIFT = 2;
    localparam int GROUP_ROWS = 1 << GROUP_SHIFT;
    localparam int GROUPS = (ROWS + GROUP_ROWS - 1) / GROUP_ROWS;
    localparam int GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;

    logic [ADDR_W+TILE_ADDR_W-1:0] rd_addr_ext;
    logic [ADDR_W+TILE_ADDR_W-1:0] wr_addr_ext;
    logic [ROW_W-1:0] rd_row;
    logic [ROW_W-1:0] wr_row;
    logic [GROUP_W-1:0] wr_group;
    logic [ROW_W-1:0] rd_row_r;
    logic [PAD_WIDTH-1:0] row_data[ROWS];
    logic [WIDTH-1:0] macro_data;

    assign rd_addr_ext = (ADDR_W + TILE_ADDR_W)'(i_rd_addr);
    assign wr_addr_ext = (ADDR_W + TILE_ADDR_W)'(i_wr_addr);
    assign rd_row = ROW_W'(rd_addr_ext >> TILE_ADDR_W);
    assign wr_row = ROW_W'(wr_addr_ext >> TILE_ADDR_W);
    assign wr_group = GROUP_W'(wr_addr_ext >> (TILE_ADDR_W + GROUP_SHIFT));

    // WRITE REGISTERS
    // A write reaches the macros one cycle after it is presented. Every group of four rows has its
    // own copy of the write, loaded only for its rows, so synthesis cannot merge the copies and no
    // flop drives more than four macros.
    logic [ROWS-1:0] row_wr_en_r;
    logic [TILE_ADDR_W-1:0] group_addr_r[GROUPS];
    logic [PAD_WIDTH-1:0] group_data_r[GROUPS];
    logic [PAD_WIDTH-1:0] group_mask_r[GROUPS];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        row_wr_en_r <= '0;
      end else begin
        for (int row = 0; row < ROWS; row++) begin
          row_wr_en_r[row] <= i_wr_en && (wr_row == ROW_W'(row));
        end
      end
    end

    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      always_ff @(posedge i_clk) begin
        if (i_wr_en && (wr_group == GROUP_W'(group))) begin
          group_addr_r[group] <= wr_addr_ext[TILE_ADDR_W-1:0];
          group_data_r[group] <= PAD_WIDTH'(i_wr_data);
          group_mask_r[group] <= PAD_WIDTH'(i_wr_mask);
        end
      end
    end

    // LATE WRITE BYPASS
    // A read in the cycle after a write meets the macro write of that same edge and returns the old
    // word, so the written bits are merged into the read data here.
    logic last_wr_en_r;
    logic [ADDR_W-1:0] last_wr_addr_r;
    logic [GROUP_W-1:0] last_wr_group_r;
    logic [WIDTH-1:0] bypass_mask_r;
    logic [WIDTH-1:0] bypass_data_r;
    logic bypass_hit;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        last_wr_en_r <= 1'b0;
      end else begin
        last_wr_en_r <= i_wr_en;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        last_wr_addr_r  <= i_wr_addr;
        last_wr_group_r <= wr_group;
      end
    end

    assign bypass_hit = last_wr_en_r && (i_rd_addr == last_wr_addr_r);

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_row_r <= rd_row;
        bypass_mask_r <= bypass_hit ? group_mask_r[last_wr_group_r][WIDTH-1:0] : '0;
        bypass_data_r <= bypass_hit ?
            (group_data_r[last_wr_group_r][WIDTH-1:0] & group_mask_r[last_wr_group_r][WIDTH-1:0]) :
            '0;
      end
    end

    // MACROS
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeregfile_128x64 u_macro (
            .rclk     (i_clk),
            .ren_in   (i_rd_en && (rd_row == ROW_W'(row))),
            .raddr_in (rd_addr_ext[TILE_ADDR_W-1:0]),
            .rdata_out(row_data[row][col*TILE_WIDTH+:TILE_WIDTH]),
            .wclk     (i_clk),
            .wen_in   (row_wr_en_r[row]),
            .waddr_in (group_addr_r[row/GROUP_ROWS]),
            .wdata_in (group_data_r[row/GROUP_ROWS][col*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in (group_mask_r[row/GROUP_ROWS][col*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    assign macro_data = row_data[rd_row_r][WIDTH-1:0];
    assign o_rd_data  = (macro_data & ~bypass_mask_r) | bypass_data_r;

  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (WIDTH <= 4 * TILE_WIDTH)
    else $fatal(1, "rk_sram_1r1w: width %0d too wide", WIDTH);
  end

  a_rd_addr_known :
  assert property (@(posedge i_clk) i_rd_en |-> !$isunknown(i_rd_addr));
  a_wr_addr_known :
  assert property (@(posedge i_clk) i_wr_en |-> !$isunknown(i_wr_addr));
  a_rd_addr_range :
  assert property (@(posedge i_clk) i_rd_en |-> (32'(i_rd_addr) < DEPTH));
  a_wr_addr_range :
  assert property (@(posedge i_clk) i_wr_en |-> (32'(i_wr_addr) < DEPTH));
`endif

endmodule
