// One-port RAM without write mask, flops up to 4,096 bits and fakeram7_256x32 tiles above.
module rk_sram_1rw #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_wr,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    output logic [ WIDTH-1:0] o_rd_data
);

  localparam int TILE_DEPTH = 256;
  localparam int TILE_WIDTH = 32;
  localparam int TILE_ADDR_W = 8;
  localparam int FLOP_LIMIT = 4096;

  if (DEPTH * WIDTH <= FLOP_LIMIT) begin : g_flops

    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_wr) begin
        mem_r[i_addr] <= i_wr_data;
      end
      if (i_en && !i_wr) begin
        rd_data_r <= mem_r[i_addr];
      end
    end

    assign o_rd_data = rd_data_r;

  end else begin : g_macros

    localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int PAD_WIDTH = COLS * TILE_WIDTH;

    logic [ADDR_W+TILE_ADDR_W-1:0] addr_ext;
    logic [ROW_W-1:0] row_sel;
    logic [ROW_W-1:0] rd_row_r;
    logic [PAD_WIDTH-1:0] wr_data_pad;
    logic [PAD_WIDTH-1:0] row_data[ROWS];

    assign addr_ext = (ADDR_W + TILE_ADDR_W)'(i_addr);
    assign row_sel = ROW_W'(addr_ext >> TILE_ADDR_W);
    assign wr_data_pad = PAD_WIDTH'(i_wr_data);

    always_ff @(posedge i_clk) begin
      if (i_en && !i_wr) begin
        rd_row_r <= row_sel;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeram7_256x32 u_macro (
            .clk    (i_clk),
            .ce_in  (i_en && (row_sel == ROW_W'(row))),
            .we_in  (i_wr),
            .addr_in(addr_ext[TILE_ADDR_W-1:0]),
            .wd_in  (wr_data_pad[col*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (row_data[row][col*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    assign o_rd_data = row_data[rd_row_r][WIDTH-1:0];

  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_addr_known :
  assert property (@(posedge i_clk) i_en |-> !$isunknown({i_wr, i_addr}));
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> (32'(i_addr) < DEPTH));
`endif

endmodule
