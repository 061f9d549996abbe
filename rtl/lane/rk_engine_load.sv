// Load queue of the growth engine and the node and edge decode of each window entry.
module rk_engine_load
  import rk_pkg::*;
  import rk_lattice_pkg::*;
#(
    parameter stype_e TYPE = TYPE_X
) (
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  logic  i_start,
    input  dist_t i_distance,
    // Window contents
    input  logic  i_load_valid,
    output logic  o_load_ready,
    input  load_t i_load,
    // Entry to the sequencer
    output logic  o_valid,
    input  logic  i_ready,
    output load_t o_load,
    output node_t o_node,
    output node_t o_end_a,
    output node_t o_end_b
);

  localparam int LOAD_DEPTH = 2;
  localparam int LOAD_COUNT_W = $clog2(LOAD_DEPTH + 1);

  // LOAD QUEUE
  // The port ready is made of the queue count and a flag that is open from the first load cycle
  // until LOAD_END is taken, so that it comes from flops.
  logic load_open_r;
  logic load_push_ready;
  logic [LOAD_COUNT_W-1:0] load_count;

  assign o_load_ready = load_open_r && load_push_ready;

  rk_fifo #(
      .WIDTH($bits(load_t)),
      .DEPTH(LOAD_DEPTH)
  ) u_load_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_load_valid && load_open_r),
      .o_push_ready(load_push_ready),
      .i_push_data (i_load),
      .o_pop_valid (o_valid),
      .i_pop_ready (i_ready),
      .o_pop_data  (o_load),
      .o_count     (load_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_open_r <= 1'b0;
    end else if (i_start) begin
      load_open_r <= 1'b1;
    end else if (i_load_valid && o_load_ready && (i_load.kind == LOAD_END)) begin
      load_open_r <= 1'b0;
    end
  end

  // DECODE
  qubit_edge_t load_qubit;
  logic unused_load_dirs;

  assign o_node = {o_load.t, o_load.a, o_load.b[JJ_W-1:0]};
  assign load_qubit = qubit_edge(TYPE, o_load.a, o_load.b);
  assign unused_load_dirs = ^{load_qubit.a_dir, load_qubit.b_dir};
  assign o_end_a = plaq_exists(
      TYPE, i_distance, load_qubit.ai, load_qubit.aj
  ) ? {o_load.t, stab_of(
      load_qubit.ai, load_qubit.aj
  )} : BOUNDARY_NODE;
  assign o_end_b = plaq_exists(
      TYPE, i_distance, load_qubit.bi, load_qubit.bj
  ) ? {o_load.t, stab_of(
      load_qubit.bi, load_qubit.bj
  )} : BOUNDARY_NODE;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_load_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_valid && !o_load_ready |=> i_load_valid && $stable(
      i_load
  ));
  a_load_closed_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> !load_open_r && (load_count == '0));
`endif

endmodule
