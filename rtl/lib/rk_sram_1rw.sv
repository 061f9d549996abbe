// One-port RAM without write mask, flops up to 4,096 bits and fakeram7_256x32 tiles above.
module rk_sram_1rw #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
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

    logic [ADDR_W+TILE_ADDR_W-1:0] addr_ext;
    logic [ROW_W-1:0] row_sel;
    logic [GROUP_W-1:0] group_sel;
    logic [ROW_W-1:0] rd_row_r;
    logic [PAD_WIDTH-1:0] row_data[ROWS];
    logic rd;
    logic wr;

    assign addr_ext = (ADDR_W + TILE_ADDR_W)'(i_addr);
    assign row_sel = ROW_W'(addr_ext >> TILE_ADDR_W);
    assign group_sel = GROUP_W'(addr_ext >> (TILE_ADDR_W + GROUP_SHIFT));
    assign rd = i_en && !i_wr;
    assign wr = i_en && i_wr;

    // POSTED WRITE
    // A write is held in flops and reaches the macros in the next cycle without a read, because a
    // read owns the single port. Every group of four rows has its own copy of the write, loaded only
    // for its rows, so synthesis cannot merge the copies and no flop drives more than four macros.
    logic [ROWS-1:0] row_pend_r;
    logic pend_r;
    logic [ADDR_W-1:0] pend_addr_r;
    logic [GROUP_W-1:0] pend_group_r;
    logic [TILE_ADDR_W-1:0] group_addr_r[GROUPS];
    logic [PAD_WIDTH-1:0] group_data_r[GROUPS];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pend_r <= 1'b0;
        row_pend_r <= '0;
      end else begin
        if (wr) begin
          pend_r <= 1'b1;
        end else if (!rd) begin
          pend_r <= 1'b0;
        end
        for (int row = 0; row < ROWS; row++) begin
          if (wr) begin
            row_pend_r[row] <= (row_sel == ROW_W'(row));
          end else if (!rd) begin
            row_pend_r[row] <= 1'b0;
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (wr) begin
        pend_addr_r <= i_addr;
        pend_group_r <= group_sel;
      end
    end

    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      always_ff @(posedge i_clk) begin
        if (wr && (group_sel == GROUP_W'(group))) begin
          group_addr_r[group] <= addr_ext[TILE_ADDR_W-1:0];
          group_data_r[group] <= PAD_WIDTH'(i_wr_data);
        end
      end
    end

    // PENDING WRITE BYPASS
    logic bypass_r;
    logic [WIDTH-1:0] bypass_data_r;

    always_ff @(posedge i_clk) begin
      if (rd) begin
        rd_row_r <= row_sel;
        bypass_r <= pend_r && (i_addr == pend_addr_r);
        bypass_data_r <= group_data_r[pend_group_r][WIDTH-1:0];
      end
    end

    // MACROS
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeram7_256x32 u_macro (
            .clk    (i_clk),
            .ce_in  (rd ? (row_sel == ROW_W'(row)) : row_pend_r[row]),
            .we_in  (!rd),
            .addr_in(rd ? addr_ext[TILE_ADDR_W-1:0] : group_addr_r[row/GROUP_ROWS]),
            .wd_in  (group_data_r[row/GROUP_ROWS][col*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (row_data[row][col*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    assign o_rd_data = bypass_r ? bypass_data_r : row_data[rd_row_r][WIDTH-1:0];

  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_addr_known :
  assert property (@(posedge i_clk) i_en |-> !$isunknown({i_wr, i_addr}));
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> (32'(i_addr) < DEPTH));
`endif

endmodule
