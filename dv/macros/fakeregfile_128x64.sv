// Simulation model of the ASAP7 fakeregfile_128x64 macro, pins as in its LEF.
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] mem[128];

  // Contents start random, because the macro is never initialised. The gate-level run leaves them
  // at X instead.
`ifndef RK_GATE_LEVEL
  initial begin
    for (int w = 0; w < 128; w++) begin
      mem[w] = {$urandom(), $urandom()};
    end
    rdata_out = {$urandom(), $urandom()};
  end
`endif

  // Read returns the contents before a same-cycle write.
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

endmodule
