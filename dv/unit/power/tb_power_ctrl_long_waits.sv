// Unit testbench of the power and deadline controller on waits past the range of its stamps.
module tb_power_ctrl_long_waits;

  tb_power_ctrl #(.LONG_WAITS(1'b1)) u_bench ();

endmodule
