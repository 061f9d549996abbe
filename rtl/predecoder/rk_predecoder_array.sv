// Isolation array of the predecoder, holding 32 defects in load order and their near neighbours.
module rk_predecoder_array
  import rk_pkg::*;
  import rk_lattice_pkg::*;
#(
    parameter stype_e TYPE  = TYPE_X,
    parameter int     SLOTS = 32
) (
    input logic i_clk,
    input logic i_rst_n,
    // Job
    input dist_t i_distance,
    input logic [T_W-1:0] i_length,
    input logic [T_W-1:0] i_commit_len,
    input logic i_top_open,
    input logic i_bottom_open,
    input logic i_single_round,
    input radius_t i_radius,
    input radius_t i_horizon,  // max(R, (d-1)/2)
    input logic [(1<<T_W)-1:0] i_erased_rounds,  // bit t set by an erasure near round t
    input logic i_overflow,  // every leaving entry escalates
    // Incoming defects
    input logic i_defect_valid,
    input node_t i_defect,
    input logic i_drain,
    output logic o_insert,
    output logic o_overflow,
    output logic o_empty,
    // Leaving entries
    output logic o_retire,
    output node_t o_retire_node,
    output logic o_resolved,
    output logic o_corr_valid,
    output pre_corr_t o_corr,
    output logic o_unpair,  // earlier partner of this entry escalates
    output logic [$clog2(SLOTS)-1:0] o_unpair_back  // entries retired since that partner
);

  localparam int SLOT_W = $clog2(SLOTS);
  localparam int SLOT_COUNT_W = SLOT_W + 1;
  localparam int REACH_W = DIST_W;  // b + 1, at most (d+1)/2

  typedef struct packed {
    wround_t t;
    logic [I_W-1:0] i;
    logic [JJ_W-1:0] jj;
    logic [1:0] nearby;  // defects within R hops, saturating at 2
    logic [SLOT_W-1:0] partner;  // first defect within R hops
    logic adjacent;  // partner one hop away
    logic later;  // partner arrived after this entry
    dir_e dir;  // towards a later partner
    logic taken;  // paired when the partner retired
    logic erased;  // erasure in rounds t-1 to t+1
    logic boundary;
    dir_e boundary_dir;  // first boundary edge in direction order
    logic [1:0] reach;  // defects that reach this one, saturating at 2
    logic deferred;  // upper end of a time pair, records the pair's edge
  } slot_t;

  wround_t defect_t;
  logic [I_W-1:0] defect_i;
  logic [JJ_W-1:0] defect_jj;

  assign {defect_t, defect_i, defect_jj} = i_defect;

  // ENTRIES
  slot_t slots_r[SLOTS];
  logic [T_W:0] horizon_r[SLOTS];  // t + H + 1
  logic [REACH_W-1:0] reach_limit_r[SLOTS];  // own boundary distance b plus one
  logic [SLOTS-1:0] slot_valid_r;
  logic [SLOT_W-1:0] oldest_r;
  logic [SLOT_W-1:0] newest_r;
  logic [SLOT_COUNT_W-1:0] array_count_r;

  slot_t oldest;
  logic [1:0] partner_nearby;
  logic [1:0] partner_reach;
  logic partner_erased;
  logic array_full;
  logic array_empty;
  logic oldest_due;
  logic retire;
  logic insert;
  logic overflow_hit;

  assign oldest = slots_r[oldest_r];
  assign partner_nearby = slots_r[oldest.partner].nearby;
  assign partner_reach = slots_r[oldest.partner].reach;
  assign partner_erased = slots_r[oldest.partner].erased;
  assign array_full = (array_count_r == SLOT_COUNT_W'(SLOTS));
  assign array_empty = (array_count_r == '0);

  // An entry has every defect it depends on once a defect above its horizon is seen. Due entries
  // are the oldest ones and never lie within H + 1 hops of a later defect, so defects keep entering
  // while they leave. A full array without a due entry holds 32 defects in range.
  logic [SLOTS-1:0] due;

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      due[k] = slot_valid_r[k] && i_defect_valid && ((T_W + 1)'(defect_t) > horizon_r[k]);
    end
  end

  assign oldest_due = due[oldest_r];

  assign retire = (i_defect_valid && oldest_due) || (i_drain && !array_empty);
  assign insert = i_defect_valid && !array_full;
  assign overflow_hit = i_defect_valid && !oldest_due && array_full;

  // Boundary distance of the incoming defect
  logic [REACH_W-1:0] defect_reach;

  always_comb begin
    logic [T_W:0] across;
    logic [T_W:0] bound;
    logic [T_W:0] top_bound;
    logic [T_W:0] bottom_bound;
    across = (TYPE == TYPE_X) ?
        (T_W + 1)'(stab_j(TYPE, defect_i, defect_jj)) : (T_W + 1)'(defect_i);
    bound = (T_W + 1)'(i_distance) - across;
    if (across < bound) bound = across;
    top_bound = (T_W + 1)'(i_length) - (T_W + 1)'(defect_t);
    bottom_bound = (T_W + 1)'(defect_t) + 1'b1;
    if (!i_single_round && i_top_open && (top_bound < bound)) bound = top_bound;
    if (!i_single_round && i_bottom_open && (bottom_bound < bound)) bound = bottom_bound;
    defect_reach = REACH_W'(bound) + 1'b1;
  end

  // Hops to the incoming defect
  logic [SLOTS-1:0] near_hit;
  logic [SLOTS-1:0] adjacent_hit;
  logic [SLOTS-1:0] reaches_entry;  // incoming within b + 1 of its own
  logic [SLOTS-1:0] entry_reaches;  // incoming within b + 1 of the entry's
  dir_e toward[SLOTS];

  always_comb begin
    node_t slot_node;
    logic [T_W:0] hops;
    coord_t slot_j;
    coord_t defect_j;
    defect_j = coord_t'(stab_j(TYPE, defect_i, defect_jj));
    for (int k = 0; k < SLOTS; k++) begin
      slot_node = {slots_r[k].t, slots_r[k].i, slots_r[k].jj};
      slot_j = coord_t'(stab_j(TYPE, slots_r[k].i, slots_r[k].jj));
      hops = hop_distance(TYPE, i_defect, slot_node);
      near_hit[k] = slot_valid_r[k] && (hops <= (T_W + 1)'(i_radius));
      adjacent_hit[k] = (hops == (T_W + 1)'(1));
      reaches_entry[k] = slot_valid_r[k] && (hops <= (T_W + 1)'(defect_reach));
      entry_reaches[k] = slot_valid_r[k] && (hops <= (T_W + 1)'(reach_limit_r[k]));
      if (defect_t != slots_r[k].t) begin
        toward[k] = DIR_UP;
      end else if (defect_i > slots_r[k].i) begin
        toward[k] = (defect_j > slot_j) ? DIR_PP : DIR_PM;
      end else begin
        toward[k] = (defect_j > slot_j) ? DIR_MP : DIR_MM;
      end
    end
  end

  // New entry
  slot_t fresh;
  logic [NUM_DIRS-1:0] fresh_boundary;

  always_comb begin
    logic [SLOT_W-1:0] index;
    coord_t defect_row;
    coord_t defect_j;
    index = '0;
    for (int k = 0; k < SLOTS; k++) begin
      if (near_hit[k]) index |= SLOT_W'(k);
    end
    defect_row = coord_t'(defect_i);
    defect_j = coord_t'(stab_j(TYPE, defect_i, defect_jj));
    fresh_boundary[DIR_UP] = !i_single_round && i_top_open && (defect_t == i_length - 1'b1);
    fresh_boundary[DIR_DOWN] = !i_single_round && i_bottom_open && (defect_t == '0);
    for (int d = 2; d < NUM_DIRS; d++) begin
      fresh_boundary[d] = diag_is_boundary(TYPE, i_distance, defect_row, defect_j, dir_e'(d));
    end
    fresh.t = defect_t;
    fresh.i = defect_i;
    fresh.jj = defect_jj;
    fresh.nearby = (|(near_hit & (near_hit - 1'b1))) ? 2'd2 : 2'(|near_hit);
    fresh.partner = index;
    fresh.adjacent = |(near_hit & adjacent_hit);
    fresh.later = 1'b0;
    fresh.dir = DIR_UP;
    fresh.taken = 1'b0;
    fresh.erased = i_erased_rounds[defect_t];
    fresh.boundary = |fresh_boundary;
    fresh.boundary_dir = DIR_UP;
    for (int d = NUM_DIRS - 1; d >= 0; d--) begin
      if (fresh_boundary[d]) fresh.boundary_dir = dir_e'(d);
    end
    fresh.reach = (|(entry_reaches & (entry_reaches - 1'b1))) ? 2'd2 : 2'(|entry_reaches);
    fresh.deferred = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
      oldest_r <= '0;
      newest_r <= '0;
      array_count_r <= '0;
    end else begin
      if (insert) begin
        slot_valid_r[newest_r] <= 1'b1;
        newest_r <= newest_r + 1'b1;
      end
      if (retire) begin
        slot_valid_r[oldest_r] <= 1'b0;
        oldest_r <= oldest_r + 1'b1;
      end
      array_count_r <= array_count_r + SLOT_COUNT_W'(insert) - SLOT_COUNT_W'(retire);
    end
  end

  logic pair_first;
  logic pair_second;
  logic single;
  logic resolved;

  always_ff @(posedge i_clk) begin
    if (insert) begin
      slots_r[newest_r] <= fresh;
      horizon_r[newest_r] <= (T_W + 1)'(defect_t) + (T_W + 1)'(i_horizon) + 1'b1;
      reach_limit_r[newest_r] <= defect_reach;
      for (int k = 0; k < SLOTS; k++) begin
        if (reaches_entry[k]) begin
          slots_r[k].reach <= (slots_r[k].reach == 2'd0) ? 2'd1 : 2'd2;
        end
        if (near_hit[k]) begin
          slots_r[k].nearby <= (slots_r[k].nearby == 2'd0) ? 2'd1 : 2'd2;
          if (slots_r[k].nearby == 2'd0) begin
            slots_r[k].partner <= newest_r;
            slots_r[k].adjacent <= adjacent_hit[k];
            slots_r[k].later <= 1'b1;
            slots_r[k].dir <= toward[k];
          end
        end
      end
    end
    if (retire && pair_first) begin
      slots_r[oldest.partner].taken <= 1'b1;
      slots_r[oldest.partner].deferred <= (oldest.dir == DIR_UP);
    end
  end

  // RETIRE
  // A pair is decided by its first defect, when both have exactly one defect within R hops and are
  // reached by no defect but each other. The upper end of a time pair can still be reached by a
  // defect H + 1 rounds above it after the lower end has left. That entry then escalates both, and
  // o_unpair tells the store to escalate the lower end, so the time pair's edge is recorded only
  // when its upper end leaves.
  logic unpair;

  assign pair_first = (oldest.nearby == 2'd1) && oldest.adjacent && oldest.later &&
      (partner_nearby == 2'd1) && !oldest.erased && !partner_erased &&
      (oldest.reach == 2'd1) && (partner_reach == 2'd1);
  assign pair_second = (oldest.nearby == 2'd1) && oldest.adjacent && !oldest.later && oldest.taken &&
      (oldest.reach == 2'd1);
  assign single = (oldest.nearby == 2'd0) && (oldest.reach == 2'd0) && !oldest.erased &&
      oldest.boundary;
  assign resolved = !i_overflow && (pair_first || pair_second || single);
  assign unpair = !i_overflow && oldest.taken && !pair_second;

  dir_e edge_dir;
  logic edge_toggle;
  logic edge_cut;
  pre_corr_t edge_corr;

  always_comb begin
    logic [RC_W-1:0] column;
    edge_dir = pair_first ? oldest.dir : oldest.boundary_dir;
    column = {oldest.jj, oldest.i[0] ^ TYPE};
    edge_toggle = !i_overflow && (pair_first || single) && (edge_dir >= DIR_PP) &&
        (oldest.t < i_commit_len);
    edge_cut = !i_overflow && (
        (single && (edge_dir == DIR_UP) &&
         ((T_W + 1)'(oldest.t) + 1'b1 == (T_W + 1)'(i_commit_len))) ||
        (pair_second && oldest.deferred && (oldest.t == i_commit_len)));
    edge_corr = '0;
    if (edge_cut) begin
      edge_corr.kind = PRE_CUT;
      edge_corr.stab = {oldest.i, oldest.jj};
    end else begin
      edge_corr.kind = PRE_TOGGLE;
      edge_corr.t = oldest.t;
      edge_corr.qubit[QUBIT_W-1:RC_W] = oldest.i - RC_W'(edge_dir == DIR_MP || edge_dir == DIR_MM);
      edge_corr.qubit[RC_W-1:0] = column - RC_W'(edge_dir == DIR_PM || edge_dir == DIR_MM);
    end
  end

  // OUTPUTS
  assign o_insert = insert;
  assign o_overflow = overflow_hit;
  assign o_empty = array_empty;
  assign o_retire = retire;
  assign o_retire_node = {oldest.t, oldest.i, oldest.jj};
  assign o_resolved = resolved;
  assign o_corr_valid = retire && (edge_toggle || edge_cut);
  assign o_corr = edge_corr;
  assign o_unpair = retire && unpair;
  assign o_unpair_back = oldest_r - oldest.partner;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_array_occupancy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (array_count_r <= SLOT_COUNT_W'(SLOTS)) &&
      (32'(array_count_r) == $countones(
      slot_valid_r
  )));
  a_overflow_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) overflow_hit |-> !insert && !retire);
  a_defect_or_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_defect_valid && i_drain));
  a_load_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      insert && !array_empty |-> defect_t >= slots_r[newest_r-1'b1].t);
  a_partner_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retire && pair_first |-> slot_valid_r[oldest.partner] && !slots_r[oldest.partner].later &&
      !slots_r[oldest.partner].taken);
  a_unpair_time_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retire && unpair |-> oldest.deferred && (oldest.partner != oldest_r));
  a_reach_covers_partner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retire && oldest.taken |-> oldest.reach != 2'd0);
`endif

endmodule
