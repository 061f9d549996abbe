// Activity dump of the netlist under the top-level testbench.
module tb_gls_dump;
  string vcd_name;

  // Dump from the start of the test, after the reset that the testbench applies itself
  initial begin
    if ($value$plusargs("VCD=%s", vcd_name)) begin
      wait (tb_top.test_go);
      $display("VCD %s from cycle %0d", vcd_name, tb_top.cycle);
      $dumpfile(vcd_name);
      $dumpvars(0, tb_top.dut);
    end
  end

  final begin
    if (vcd_name != "") $display("VCD ends at cycle %0d", tb_top.cycle);
  end

endmodule

bind tb_top tb_gls_dump u_gls_dump ();
