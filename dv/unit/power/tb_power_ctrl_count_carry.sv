// Unit testbench of the power and deadline controller across the carry and the wrap of its count.
module tb_power_ctrl_count_carry;

  tb_power_ctrl #(.COUNT_CARRY(1'b1)) u_bench ();

endmodule
