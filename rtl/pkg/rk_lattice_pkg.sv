// Lattice arithmetic: plaquette existence, neighbours, data qubits and edge addresses.
package rk_lattice_pkg;
  import rk_pkg::*;

  localparam int COORD_W = 5;  // signed room for i - 1 and j + 1
  localparam int EDGE_ADDR_W = 11;
  localparam int EDGE_SLOT_W = 4;  // 16 edges a word
  localparam int BANK_W = 3;
  localparam int WT_WORD_W = PATCH_W + I_W + 1;  // four nodes a word

  typedef logic signed [COORD_W:0] coord_t;

  typedef struct packed {
    logic [BANK_W-1:0] bank;  // 0 to 3 space by (r & 1, c & 1), 4 and 5 time by t & 1
    logic [EDGE_ADDR_W-1:0] addr;
  } edge_loc_t;

  // Weight table entry of one node
  typedef struct packed {
    weight_t time_w;
    weight_t mm;
    weight_t mp;
    weight_t pm;
    weight_t pp;
  } node_weights_t;

  // PLAQUETTES
  function automatic logic [COORD_W-1:0] stab_j(input logic stype, input logic [I_W-1:0] i,
                                                input logic [JJ_W-1:0] jj);
    return {1'b0, jj, 1'b0} | COORD_W'(i[0] ^ stype);
  endfunction

  // X plaquettes lie on 0 <= i <= d, 1 <= j <= d-1; Z plaquettes on 1 <= i <= d-1, 0 <= j <= d
  function automatic logic plaq_exists(input logic stype, input dist_t d, input coord_t i,
                                       input coord_t j);
    coord_t dd;
    dd = coord_t'(d);
    if (((i ^ j) & 1) != coord_t'(stype)) return 1'b0;
    if (stype == TYPE_X) return (i >= 0) && (i <= dd) && (j >= 1) && (j <= dd - 1);
    return (i >= 1) && (i <= dd - 1) && (j >= 0) && (j <= dd);
  endfunction

  function automatic logic stab_exists(input logic stype, input dist_t d, input stab_t s);
    logic [I_W-1:0] i;
    logic [JJ_W-1:0] jj;
    {i, jj} = s;
    return plaq_exists(stype, d, coord_t'(i), coord_t'(stab_j(stype, i, jj)));
  endfunction

  function automatic logic qubit_exists(input dist_t d, input qubit_t q);
    return (q[QUBIT_W-1:RC_W] < RC_W'(d)) && (q[RC_W-1:0] < RC_W'(d));
  endfunction

  // DIAGONALS
  function automatic coord_t dir_di(input dir_e dir);
    return (dir == DIR_PP || dir == DIR_PM) ? coord_t'(1) : coord_t'(-1);
  endfunction

  function automatic coord_t dir_dj(input dir_e dir);
    return (dir == DIR_PP || dir == DIR_MP) ? coord_t'(1) : coord_t'(-1);
  endfunction

  // Data qubit on a diagonal: (i, j), (i, j-1), (i-1, j), (i-1, j-1)
  function automatic coord_t diag_r(input coord_t i, input dir_e dir);
    return (dir == DIR_PP || dir == DIR_PM) ? i : i - 1;
  endfunction

  function automatic coord_t diag_c(input coord_t j, input dir_e dir);
    return (dir == DIR_PP || dir == DIR_MP) ? j : j - 1;
  endfunction

  function automatic logic diag_has_qubit(input dist_t d, input coord_t i, input coord_t j,
                                          input dir_e dir);
    coord_t r, c, dd;
    r  = diag_r(i, dir);
    c  = diag_c(j, dir);
    dd = coord_t'(d);
    return (r >= 0) && (r < dd) && (c >= 0) && (c < dd);
  endfunction

  // A diagonal whose data qubit exists but whose neighbour plaquette does not
  function automatic logic diag_is_boundary(input logic stype, input dist_t d, input coord_t i,
                                            input coord_t j, input dir_e dir);
    return diag_has_qubit(d, i, j, dir) &&
        !plaq_exists(stype, d, i + dir_di(dir), j + dir_dj(dir));
  endfunction

  function automatic stab_t stab_of(input coord_t i, input coord_t j);
    return {i[I_W-1:0], j[JJ_W:1]};
  endfunction

  // Neighbour node across a diagonal, or BOUNDARY_NODE
  function automatic node_t diag_neighbour(input logic stype, input dist_t d, input node_t n,
                                           input dir_e dir);
    logic [T_W-1:0] t;
    logic [I_W-1:0] i;
    logic [JJ_W-1:0] jj;
    coord_t ci, cj, ni, nj;
    {t, i, jj} = n;
    ci = coord_t'(i);
    cj = coord_t'(stab_j(stype, i, jj));
    ni = ci + dir_di(dir);
    nj = cj + dir_dj(dir);
    if (!plaq_exists(stype, d, ni, nj)) return BOUNDARY_NODE;
    return {t, stab_of(ni, nj)};
  endfunction

  // EDGE ADDRESSES
  function automatic edge_loc_t space_edge_loc(input wround_t t, input logic [RC_W-1:0] r,
                                               input logic [RC_W-1:0] c);
    edge_loc_t loc;
    loc.bank = {1'b0, r[0], c[0]};
    loc.addr = {t, r[3:1], c[3:1]};
    return loc;
  endfunction

  // Time edge e joins rounds e and e + 1; edge 31 is the open bottom below round 0.
  function automatic edge_loc_t time_edge_loc(input wround_t e, input stab_t s);
    edge_loc_t loc;
    loc.bank = e[0] ? 3'd5 : 3'd4;
    loc.addr = {e[T_W-1:1], s};
    return loc;
  endfunction

  function automatic edge_loc_t node_edge_loc(input logic stype, input node_t n, input dir_e dir);
    logic [T_W-1:0] t;
    logic [I_W-1:0] i;
    logic [JJ_W-1:0] jj;
    coord_t ci, cj, r, c;
    {t, i, jj} = n;
    case (dir)
      DIR_UP: return time_edge_loc(t, {i, jj});
      DIR_DOWN: return time_edge_loc(t - 1'b1, {i, jj});
      default: begin
        ci = coord_t'(i);
        cj = coord_t'(stab_j(stype, i, jj));
        r  = diag_r(ci, dir);
        c  = diag_c(cj, dir);
        return space_edge_loc(t, r[RC_W-1:0], c[RC_W-1:0]);
      end
    endcase
  endfunction

  function automatic logic [EDGE_WORD_W-1:0] edge_word(input logic [EDGE_ADDR_W-1:0] addr);
    return addr[EDGE_ADDR_W-1:EDGE_SLOT_W];
  endfunction

  function automatic logic [EDGE_SLOT_W-1:0] edge_slot(input logic [EDGE_ADDR_W-1:0] addr);
    return addr[EDGE_SLOT_W-1:0];
  endfunction

  // ERASED EDGE OF A TYPE: endpoint a with its direction towards b
  typedef struct packed {
    coord_t ai;
    coord_t aj;
    dir_e a_dir;
    coord_t bi;
    coord_t bj;
    dir_e b_dir;
  } qubit_edge_t;

  function automatic qubit_edge_t qubit_edge(input logic stype, input logic [RC_W-1:0] r,
                                             input logic [RC_W-1:0] c);
    qubit_edge_t e;
    if ((r[0] ^ c[0]) == stype) begin
      e.ai = coord_t'(r);
      e.aj = coord_t'(c);
      e.a_dir = DIR_PP;
      e.bi = coord_t'(r) + 1;
      e.bj = coord_t'(c) + 1;
      e.b_dir = DIR_MM;
    end else begin
      e.ai = coord_t'(r);
      e.aj = coord_t'(c) + 1;
      e.a_dir = DIR_PM;
      e.bi = coord_t'(r) + 1;
      e.bj = coord_t'(c);
      e.b_dir = DIR_MP;
    end
    return e;
  endfunction

  // HOPS: |dt| + max(|di|, |dj|) on plaquette coordinates
  function automatic logic [T_W:0] hop_distance(input logic stype, input node_t a, input node_t b);
    logic [T_W-1:0] ta, tb;
    logic [I_W-1:0] ia, ib;
    logic [JJ_W-1:0] jja, jjb;
    coord_t di, dj;
    logic [T_W-1:0] dt;
    {ta, ia, jja} = a;
    {tb, ib, jjb} = b;
    dt = (ta > tb) ? ta - tb : tb - ta;
    di = coord_t'(ia) - coord_t'(ib);
    dj = coord_t'(stab_j(stype, ia, jja)) - coord_t'(stab_j(stype, ib, jjb));
    if (di < 0) di = -di;
    if (dj < 0) dj = -dj;
    return (T_W + 1)'(dt) + (T_W + 1)'((di > dj) ? di : dj);
  endfunction

  // NODE RAM AND WEIGHT TABLE PACKING
  function automatic logic [NODE_WORD_W-1:0] node_word(input node_t n);
    return n[NODE_W-1:1];
  endfunction

  function automatic logic [WT_WORD_W-1:0] weight_word(input patch_t p, input stab_t s);
    return {p, s[STAB_W-1:2]};
  endfunction

  function automatic logic [1:0] weight_slot(input stab_t s);
    return s[1:0];
  endfunction

  function automatic weight_t dir_weight(input node_weights_t w, input dir_e dir);
    case (dir)
      DIR_UP, DIR_DOWN: return w.time_w;
      DIR_PP: return w.pp;
      DIR_PM: return w.pm;
      DIR_MP: return w.mp;
      default: return w.mm;
    endcase
  endfunction

endpackage
