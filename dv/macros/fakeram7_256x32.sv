// Simulation model of the ASAP7 fakeram7_256x32 macro, pins as in its LEF.
module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  logic [31:0] mem[256];

  // Contents start random. The gate-level reset run leaves them at X instead.
`ifndef RK_GATE_LEVEL
  initial begin
    for (int w = 0; w < 256; w++) begin
      mem[w] = $urandom();
    end
    rd_out = $urandom();
  end
`endif

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
