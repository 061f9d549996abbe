// Decode of a node and its edges as they arrive from the RAMs during the peel.
module rk_peel_arrival
  import rk_pkg::*;
  import rk_lattice_pkg::*;
  import rk_peel_pkg::*;
#(
    parameter stype_e TYPE = TYPE_X
) (
    input  shape_t                                            i_shape,
    input  node_t                                             i_node,
    input  logic        [      NUM_DIRS-1:0][     BANK_W-1:0] i_bank,
    input  logic        [      NUM_DIRS-1:0][EDGE_SLOT_W-1:0] i_slot,
    input  logic        [    RAM_DATA_W-1:0]                  i_node_rd_data,
    input  logic        [NUM_EDGE_BANKS-1:0][ RAM_DATA_W-1:0] i_edge_rd_data,
    output node_entry_t                                       o_entry,
    output dir_mask_t                                         o_tree,
    output dir_mask_t                                         o_children,
    output dir_mask_t                                         o_exits
);

  localparam int ENTRY_W = 32;

  // LATTICE HELPERS
  function automatic dir_mask_t edge_exists(input node_t n, input shape_t shape);
    dir_mask_t mask;
    logic [T_W-1:0] t;
    logic [I_W-1:0] i;
    logic [JJ_W-1:0] jj;
    logic [T_W:0] above;
    {t, i, jj} = n;
    above = (T_W + 1)'(t) + 1'b1;
    mask[DIR_UP] = !shape.single_round &&
        ((above < (T_W + 1)'(shape.length)) || (above == (T_W + 1)'(shape.length) && shape.top_open));
    mask[DIR_DOWN] = !shape.single_round && ((t != '0) || shape.bottom_open);
    for (int d = int'(DIR_PP); d <= int'(DIR_MM); d++) begin
      mask[d] =
          diag_has_qubit(shape.distance, coord_t'(i), coord_t'(stab_j(TYPE, i, jj)), dir_e'(d));
    end
    return mask;
  endfunction

  function automatic dir_mask_t edge_boundary(input node_t n, input shape_t shape);
    dir_mask_t mask;
    logic [T_W-1:0] t;
    logic [I_W-1:0] i;
    logic [JJ_W-1:0] jj;
    {t, i, jj} = n;
    mask[DIR_UP] = !shape.single_round && shape.top_open &&
        ((T_W + 1)'(t) + 1'b1 == (T_W + 1)'(shape.length));
    mask[DIR_DOWN] = !shape.single_round && shape.bottom_open && (t == '0);
    for (int d = int'(DIR_PP); d <= int'(DIR_MM); d++) begin
      mask[d] = diag_is_boundary(TYPE, shape.distance, coord_t'(i), coord_t'(stab_j(TYPE, i, jj)),
                                 dir_e'(d));
    end
    return mask;
  endfunction

  // DECODE
  dir_mask_t exists;
  dir_mask_t boundary;

  always_comb begin
    o_entry = i_node[0] ? i_node_rd_data[2*ENTRY_W-1:ENTRY_W] : i_node_rd_data[ENTRY_W-1:0];
    for (int d = 0; d < NUM_DIRS; d++) begin
      o_tree[d] = i_edge_rd_data[i_bank[d]][i_slot[d]*$bits(edge_slot_t)+$bits(edge_slot_t)-1];
    end
    exists = edge_exists(i_node, i_shape);
    boundary = edge_boundary(i_node, i_shape);
    o_children = o_tree & exists & ~boundary;
    o_exits = o_tree & exists & boundary;
  end

endmodule
