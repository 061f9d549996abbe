// Unit testbench of the power and deadline controller on windows listed across the stamp limit.
module tb_power_ctrl_past_limit;

  tb_power_ctrl #(.PAST_LIMIT(1'b1)) u_bench ();

endmodule
