// Unit testbench of the power and deadline controller on windows marked as wrapped.
module tb_power_ctrl_wrap_marks;

  tb_power_ctrl #(
      .LONG_WAITS(1'b1),
      .WRAP_MARKS(1'b1)
  ) u_bench ();

endmodule
