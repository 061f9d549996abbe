// Unit testbench of the power and deadline controller on closes offered out of stamp order.
module tb_power_ctrl_close_order;

  tb_power_ctrl #(.CLOSE_ORDER(1'b1)) u_bench ();

endmodule
