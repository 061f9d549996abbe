// One-read one-write RAM with bit write mask, flops up to 4,096 bits and fakeregfile_128x64 tiles above.
module rk_sram_1r1w #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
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

  end else begin : g_macros

    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PAD_WIDTH = COLS * TILE_WIDTH;

    logic [ADDR_W+TILE_ADDR_W-1:0] rd_addr_ext;
    logic [ADDR_W+TILE_ADDR_W-1:0] wr_addr_ext;
    logic [ROW_W-1:0] rd_row;
    logic [ROW_W-1:0] wr_row;
    logic [ROW_W-1:0] rd_row_r;
    logic [PAD_WIDTH-1:0] wr_data_pad;
    logic [PAD_WIDTH-1:0] wr_mask_pad;
    logic [PAD_WIDTH-1:0] row_data[ROWS];

    assign rd_addr_ext = (ADDR_W + TILE_ADDR_W)'(i_rd_addr);
    assign wr_addr_ext = (ADDR_W + TILE_ADDR_W)'(i_wr_addr);
    assign rd_row = ROW_W'(rd_addr_ext >> TILE_ADDR_W);
    assign wr_row = ROW_W'(wr_addr_ext >> TILE_ADDR_W);
    assign wr_data_pad = PAD_WIDTH'(i_wr_data);
    assign wr_mask_pad = PAD_WIDTH'(i_wr_mask);

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_row_r <= rd_row;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeregfile_128x64 u_macro (
            .rclk     (i_clk),
            .ren_in   (i_rd_en && (rd_row == ROW_W'(row))),
            .raddr_in (rd_addr_ext[TILE_ADDR_W-1:0]),
            .rdata_out(row_data[row][col*TILE_WIDTH+:TILE_WIDTH]),
            .wclk     (i_clk),
            .wen_in   (i_wr_en && (wr_row == ROW_W'(row))),
            .waddr_in (wr_addr_ext[TILE_ADDR_W-1:0]),
            .wdata_in (wr_data_pad[col*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in (wr_mask_pad[col*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    assign o_rd_data = row_data[rd_row_r][WIDTH-1:0];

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
