// Union-find root table in the node RAM: find with path compression, union, parity and boundary contact.
module rk_uf_tracker
  import rk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n
);

endmodule
