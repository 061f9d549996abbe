// Integrated clock gate, latch on the low phase and an AND.
module rk_clock_gate (
    input  logic i_clk,
    input  logic i_en,
    input  logic i_test_en,
    output logic o_clk
);

`ifdef RK_ASAP7_CELLS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (i_clk),
      .ENA (i_en),
      .SE  (i_test_en),
      .GCLK(o_clk)
  );
`else
  logic en_latched;

  always_latch begin
    if (!i_clk) begin
      en_latched = i_en || i_test_en;
    end
  end

  assign o_clk = i_clk && en_latched;
`endif

endmodule
