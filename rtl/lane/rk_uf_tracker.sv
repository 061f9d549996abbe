// Union-find root table in the node RAM: find with path compression, union, parity and boundary contact.
module rk_uf_tracker
  import rk_pkg::*;
  import rk_lattice_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // Job start and defects
    input  logic                        i_init,
    input  logic                        i_create_valid,
    output logic                        o_create_ready,
    input  node_t                       i_create_node,
    // Merge requests
    input  logic                        i_merge_valid,
    output logic                        o_merge_ready,
    input  node_t                       i_merge_x,
    input  node_t                       i_merge_y,
    input  edge_loc_t                   i_merge_edge,
    // Nodes that join a cluster for the first time
    output logic                        o_fresh_valid,
    output node_t                       o_fresh_node,
    output node_t                       o_fresh_root,
    // Tree mark
    output logic                        o_tree_valid,
    output edge_loc_t                   o_tree_edge,
    // Root that lost a union and its new parent
    output logic                        o_union_valid,
    output node_t                       o_union_loser,
    output node_t                       o_union_winner,
    // Node RAM
    output logic                        o_node_rd_en,
    output logic      [NODE_WORD_W-1:0] o_node_rd_addr,
    input  logic      [ RAM_DATA_W-1:0] i_node_rd_data,
    output logic                        o_node_wr_en,
    output logic      [NODE_WORD_W-1:0] o_node_wr_addr,
    output logic      [ RAM_DATA_W-1:0] o_node_wr_data,
    output logic      [ RAM_DATA_W-1:0] o_node_wr_mask,
    // Status
    output logic      [    COUNT_W-1:0] o_active_count,
    output logic                        o_idle
);

  localparam int ENTRY_W = $bits(node_entry_t);

  typedef enum logic [2:0] {
    T_IDLE,
    T_FIND_X,
    T_FIND_Y,
    T_UNION_LOSER
  } state_e;

  typedef struct packed {
    logic [COUNT_W-1:0] size;
    logic parity;
    logic boundary;
  } cluster_t;

  // ENTRY HELPERS
  function automatic node_entry_t parent_mask();
    node_entry_t m;
    m = '0;
    m.parent = '1;
    return m;
  endfunction

  function automatic node_entry_t cluster_mask();
    node_entry_t m;
    m = '0;
    m.size = '1;
    m.parity = 1'b1;
    m.boundary = 1'b1;
    return m;
  endfunction

  function automatic node_entry_t make_entry(input logic defect, input node_t parent,
                                             input cluster_t cluster);
    node_entry_t e;
    e = '0;
    e.member = 1'b1;
    e.defect = defect;
    e.parent = parent;
    e.size = cluster.size;
    e.parity = cluster.parity;
    e.boundary = cluster.boundary;
    return e;
  endfunction

  function automatic logic is_active(input logic parity, input logic boundary);
    return parity && !boundary;
  endfunction

  localparam cluster_t SINGLE = '{size: COUNT_W'(1), parity: 1'b0, boundary: 1'b0};
  localparam cluster_t SINGLE_ODD = '{size: COUNT_W'(1), parity: 1'b1, boundary: 1'b0};
  localparam cluster_t BOUNDARY_CLUSTER = '{size: COUNT_W'(1), parity: 1'b0, boundary: 1'b1};

  // STATE
  state_e state_r, state_nxt;
  node_t x_r, x_nxt;
  node_t y_r, y_nxt;
  edge_loc_t edge_r, edge_nxt;
  node_t cand_r, cand_nxt;  // node whose entry is being read
  logic chain_start_r, chain_start_nxt;
  logic prev_valid_r, prev_valid_nxt;
  node_t prev_r, prev_nxt;  // node that points at cand
  node_t root_x_r, root_x_nxt;
  cluster_t cluster_x_r, cluster_x_nxt;
  logic fresh_x_r, fresh_x_nxt;
  node_t root_y_r, root_y_nxt;
  cluster_t cluster_y_r, cluster_y_nxt;
  logic fresh_y_r, fresh_y_nxt;
  logic cache_valid_r, cache_valid_nxt;  // root_x_r is the root of x_r
  logic [COUNT_W-1:0] active_count_r, active_count_nxt;

  // The winner of a union is written in the cycle after the loser, while the next request makes
  // its first read. That read and the entry being examined in that cycle both see it merged in.
  logic win_valid_r, win_valid_nxt;
  node_t win_node_r, win_node_nxt;
  node_entry_t win_entry_r, win_entry_nxt;
  node_entry_t win_mask_r, win_mask_nxt;
  logic win_fresh_r, win_fresh_nxt;  // y joined with this union
  node_t win_fresh_node_r, win_fresh_node_nxt;

  // Last write, merged into the read data that was fetched in the same cycle
  logic wb_valid_r;
  logic [NODE_WORD_W-1:0] wb_addr_r;
  logic [RAM_DATA_W-1:0] wb_data_r;
  logic [RAM_DATA_W-1:0] wb_mask_r;

  // READ DATA
  logic [RAM_DATA_W-1:0] rd_word;
  node_entry_t rd_entry;
  logic unused_entry_bits;
  logic fresh_hit;
  logic root_hit;
  logic resolved;
  cluster_t rd_cluster;

  always_comb begin
    logic [RAM_DATA_W-1:0] win_word_mask;
    rd_word = i_node_rd_data;
    if (wb_valid_r && (wb_addr_r == node_word(cand_r))) begin
      rd_word = (i_node_rd_data & ~wb_mask_r) | (wb_data_r & wb_mask_r);
    end
    win_word_mask = win_node_r[0] ? {win_mask_r, ENTRY_W'(0)} : {ENTRY_W'(0), win_mask_r};
    if (win_valid_r && (node_word(win_node_r) == node_word(cand_r))) begin
      rd_word = (rd_word & ~win_word_mask) | ({2{win_entry_r}} & win_word_mask);
    end
    rd_entry = node_entry_t'(rd_word[ENTRY_W*cand_r[0]+:ENTRY_W]);
    fresh_hit = chain_start_r && !rd_entry.member;
    root_hit = rd_entry.member && (rd_entry.parent == cand_r);
    resolved = fresh_hit || root_hit;
    rd_cluster.size = rd_entry.size;
    rd_cluster.parity = rd_entry.parity;
    rd_cluster.boundary = rd_entry.boundary;
    if (fresh_hit) begin
      rd_cluster = SINGLE;
    end
  end

  assign unused_entry_bits = ^{rd_entry.defect, rd_entry.visited, rd_entry.spare};

  // UNION DECISION
  logic x_wins;
  node_t winner;
  node_t loser;
  logic loser_fresh;
  cluster_t merged;

  always_comb begin
    if (root_x_r == BOUNDARY_NODE) begin
      x_wins = 1'b1;
    end else if (root_y_r == BOUNDARY_NODE) begin
      x_wins = 1'b0;
    end else if (cluster_x_r.size != cluster_y_r.size) begin
      x_wins = cluster_x_r.size > cluster_y_r.size;
    end else begin
      x_wins = root_x_r < root_y_r;
    end
    winner = x_wins ? root_x_r : root_y_r;
    loser = x_wins ? root_y_r : root_x_r;
    loser_fresh = x_wins ? fresh_y_r : fresh_x_r;
    merged.size = cluster_x_r.size + cluster_y_r.size;
    merged.parity = cluster_x_r.parity ^ cluster_y_r.parity;
    merged.boundary = cluster_x_r.boundary | cluster_y_r.boundary;
  end

  // NEXT STATE
  logic accept;
  logic wr_en;
  node_t wr_node;
  node_entry_t wr_entry;
  node_entry_t wr_entry_mask;

  assign o_merge_ready = (state_r == T_IDLE && !i_init && !i_create_valid) ||
      (state_r == T_UNION_LOSER);
  assign o_create_ready = (state_r == T_IDLE) && !i_init && !win_valid_r;
  assign accept = i_merge_valid && o_merge_ready;

  always_comb begin
    state_nxt = state_r;
    x_nxt = x_r;
    y_nxt = y_r;
    edge_nxt = edge_r;
    cand_nxt = cand_r;
    chain_start_nxt = chain_start_r;
    prev_valid_nxt = prev_valid_r;
    prev_nxt = prev_r;
    root_x_nxt = root_x_r;
    cluster_x_nxt = cluster_x_r;
    fresh_x_nxt = fresh_x_r;
    root_y_nxt = root_y_r;
    cluster_y_nxt = cluster_y_r;
    fresh_y_nxt = fresh_y_r;
    cache_valid_nxt = cache_valid_r;
    win_valid_nxt = 1'b0;
    win_node_nxt = win_node_r;
    win_entry_nxt = win_entry_r;
    win_mask_nxt = win_mask_r;
    win_fresh_nxt = 1'b0;
    win_fresh_node_nxt = win_fresh_node_r;
    active_count_nxt = active_count_r;

    o_node_rd_en = 1'b0;
    o_node_rd_addr = '0;
    wr_en = 1'b0;
    wr_node = '0;
    wr_entry = '0;
    wr_entry_mask = '1;
    o_fresh_valid = 1'b0;
    o_fresh_node = '0;
    o_fresh_root = '0;
    o_tree_valid = 1'b0;
    o_tree_edge = edge_r;

    case (state_r)
      T_IDLE: begin
        if (i_init) begin
          wr_en = 1'b1;
          wr_node = BOUNDARY_NODE;
          wr_entry = make_entry(1'b0, BOUNDARY_NODE, BOUNDARY_CLUSTER);
          active_count_nxt = '0;
          cache_valid_nxt = 1'b0;
        end else if (i_create_valid) begin
          wr_en = 1'b1;
          wr_node = i_create_node;
          wr_entry = make_entry(1'b1, i_create_node, SINGLE_ODD);
          active_count_nxt = active_count_r + 1'b1;
        end
      end

      T_FIND_X, T_FIND_Y: begin
        if (!resolved) begin
          // Path splitting: the node that pointed here now skips to the grandparent.
          o_node_rd_en = 1'b1;
          o_node_rd_addr = node_word(rd_entry.parent);
          cand_nxt = rd_entry.parent;
          chain_start_nxt = 1'b0;
          prev_nxt = cand_r;
          prev_valid_nxt = 1'b1;
          if (prev_valid_r) begin
            wr_en = 1'b1;
            wr_node = prev_r;
            wr_entry.parent = rd_entry.parent;
            wr_entry_mask = parent_mask();
          end
        end else if (state_r == T_FIND_X) begin
          root_x_nxt = cand_r;
          cluster_x_nxt = rd_cluster;
          fresh_x_nxt = fresh_hit;
          cache_valid_nxt = 1'b1;
          o_node_rd_en = 1'b1;
          o_node_rd_addr = node_word(y_r);
          cand_nxt = y_r;
          chain_start_nxt = 1'b1;
          prev_valid_nxt = 1'b0;
          state_nxt = T_FIND_Y;
        end else begin
          root_y_nxt = cand_r;
          cluster_y_nxt = rd_cluster;
          fresh_y_nxt = fresh_hit;
          state_nxt = (!fresh_hit && (cand_r == root_x_r)) ? T_IDLE : T_UNION_LOSER;
        end
      end

      T_UNION_LOSER: begin
        wr_en   = 1'b1;
        wr_node = loser;
        if (loser_fresh) begin
          wr_entry = make_entry(1'b0, winner, SINGLE);
        end else begin
          wr_entry.parent = winner;
          wr_entry_mask   = parent_mask();
        end
        o_tree_valid = 1'b1;
        if (fresh_x_r) begin
          o_fresh_valid = 1'b1;
          o_fresh_node  = x_r;
          o_fresh_root  = winner;
        end
        active_count_nxt = active_count_r + COUNT_W'(is_active(merged.parity, merged.boundary)) -
            COUNT_W'(is_active(cluster_x_r.parity, cluster_x_r.boundary)) -
            COUNT_W'(is_active(cluster_y_r.parity, cluster_y_r.boundary));
        root_x_nxt = winner;
        cluster_x_nxt = merged;
        win_valid_nxt = 1'b1;
        win_node_nxt = winner;
        win_entry_nxt = '0;
        win_mask_nxt = cluster_mask();
        win_entry_nxt.size = merged.size;
        win_entry_nxt.parity = merged.parity;
        win_entry_nxt.boundary = merged.boundary;
        if (x_wins ? fresh_x_r : fresh_y_r) begin
          win_entry_nxt = make_entry(1'b0, winner, merged);
          win_mask_nxt  = '1;
        end
        win_fresh_nxt = fresh_y_r;
        win_fresh_node_nxt = y_r;
        fresh_x_nxt = 1'b0;
        fresh_y_nxt = 1'b0;
        state_nxt = T_IDLE;
      end

      default: state_nxt = T_IDLE;
    endcase

    // Winner write of the last union, in a cycle that has no other write
    if (win_valid_r) begin
      wr_en = 1'b1;
      wr_node = win_node_r;
      wr_entry = win_entry_r;
      wr_entry_mask = win_mask_r;
      o_fresh_valid = win_fresh_r;
      o_fresh_node = win_fresh_node_r;
      o_fresh_root = win_node_r;
    end

    // New request, read x unless its root is still held from the last request
    if (accept) begin
      x_nxt = i_merge_x;
      y_nxt = i_merge_y;
      edge_nxt = i_merge_edge;
      chain_start_nxt = 1'b1;
      prev_valid_nxt = 1'b0;
      fresh_x_nxt = 1'b0;
      fresh_y_nxt = 1'b0;
      o_node_rd_en = 1'b1;
      if (cache_valid_nxt && (i_merge_x == x_r)) begin
        o_node_rd_addr = node_word(i_merge_y);
        cand_nxt = i_merge_y;
        state_nxt = T_FIND_Y;
      end else begin
        o_node_rd_addr = node_word(i_merge_x);
        cand_nxt = i_merge_x;
        cache_valid_nxt = 1'b0;
        state_nxt = T_FIND_X;
      end
    end
  end

  assign o_node_wr_en = wr_en;
  assign o_node_wr_addr = node_word(wr_node);
  assign o_node_wr_data = {2{wr_entry}};
  assign o_node_wr_mask = wr_node[0] ? {wr_entry_mask, ENTRY_W'(0)} : {ENTRY_W'(0), wr_entry_mask};
  assign o_union_valid = (state_r == T_UNION_LOSER) && !loser_fresh;
  assign o_union_loser = loser;
  assign o_union_winner = winner;
  assign o_active_count = active_count_r;
  assign o_idle = (state_r == T_IDLE) && !win_valid_r;

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= T_IDLE;
      cache_valid_r <= 1'b0;
      fresh_x_r <= 1'b0;
      fresh_y_r <= 1'b0;
      win_valid_r <= 1'b0;
      win_fresh_r <= 1'b0;
      active_count_r <= '0;
      wb_valid_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      cache_valid_r <= cache_valid_nxt;
      fresh_x_r <= fresh_x_nxt;
      fresh_y_r <= fresh_y_nxt;
      win_valid_r <= win_valid_nxt;
      win_fresh_r <= win_fresh_nxt;
      active_count_r <= active_count_nxt;
      wb_valid_r <= wr_en;
    end
  end

  always_ff @(posedge i_clk) begin
    x_r <= x_nxt;
    y_r <= y_nxt;
    edge_r <= edge_nxt;
    cand_r <= cand_nxt;
    chain_start_r <= chain_start_nxt;
    prev_valid_r <= prev_valid_nxt;
    prev_r <= prev_nxt;
    root_x_r <= root_x_nxt;
    cluster_x_r <= cluster_x_nxt;
    root_y_r <= root_y_nxt;
    cluster_y_r <= cluster_y_nxt;
    win_node_r <= win_node_nxt;
    win_entry_r <= win_entry_nxt;
    win_mask_r <= win_mask_nxt;
    win_fresh_node_r <= win_fresh_node_nxt;
    wb_addr_r <= o_node_wr_addr;
    wb_data_r <= o_node_wr_data;
    wb_mask_r <= o_node_wr_mask;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_merge_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_merge_valid && !o_merge_ready |=> i_merge_valid && $stable(
      {i_merge_x, i_merge_y, i_merge_edge}
  ));
  a_merge_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_merge_valid |-> i_merge_x != i_merge_y);
  a_create_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_create_valid |-> o_create_ready && !i_merge_valid);
  a_chain_member :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == T_FIND_X || state_r == T_FIND_Y) && !chain_start_r |-> rd_entry.member);
  a_boundary_root :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == T_FIND_X || state_r == T_FIND_Y) && cand_r == BOUNDARY_NODE |-> root_hit);
  a_boundary_never_loses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == T_UNION_LOSER |-> loser != BOUNDARY_NODE);
  a_union_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == T_UNION_LOSER |-> root_x_r != root_y_r);
  a_merged_parity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == T_UNION_LOSER |=> cluster_x_r.parity == ($past(
      cluster_x_r.parity
  ) ^ $past(
      cluster_y_r.parity
  )));
  a_count_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == T_UNION_LOSER |-> active_count_r >= COUNT_W'(is_active(
      cluster_x_r.parity, cluster_x_r.boundary
  )) + COUNT_W'(is_active(
      cluster_y_r.parity, cluster_y_r.boundary
  )));
  a_winner_write_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      win_valid_r |-> !i_init && !i_create_valid && (state_r != T_UNION_LOSER) &&
      !(((state_r == T_FIND_X) || (state_r == T_FIND_Y)) && prev_valid_r));
  a_idle_writes_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_idle && o_node_wr_en |-> i_init || i_create_valid);
  a_one_fresh_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fresh_valid |-> o_fresh_node != BOUNDARY_NODE);

  // Reference partition
  // A request's union is applied when the tracker leaves T_UNION_LOSER, so that the reference
  // matches the RAM that the finds of the request read. Member bits are clear at init, as the lane
  // leaves the node RAM between jobs.
  logic ref_member_r[NUM_NODES];
  node_t ref_root_r[NUM_NODES];  // members only
  cluster_t ref_cluster_r[NUM_NODES];  // roots only
  logic [COUNT_W-1:0] ref_active_r;
  logic fresh_due_r[NUM_NODES];
  node_t fresh_due_root_r[NUM_NODES];
  logic [COUNT_W-1:0] fresh_due_count_r;
  logic req_valid_r;  // taken and not yet resolved
  node_t req_x_r;
  node_t req_y_r;
  edge_loc_t req_edge_r;

  function automatic node_t ref_root(input node_t n);
    return ref_member_r[n] ? ref_root_r[n] : n;
  endfunction

  function automatic cluster_t ref_cluster(input node_t n);
    return ref_member_r[n] ? ref_cluster_r[ref_root_r[n]] : SINGLE;
  endfunction

  node_t ref_x;
  node_t ref_y;
  cluster_t ref_cx;
  cluster_t ref_cy;
  logic ref_x_wins;
  node_t ref_winner;
  node_t ref_loser;
  cluster_t ref_merged;
  logic ref_union;
  logic find_node_ok;
  node_t find_root;
  logic fresh_due_now;
  node_t fresh_root_now;

  always_comb begin
    ref_x  = ref_root(req_x_r);
    ref_y  = ref_root(req_y_r);
    ref_cx = ref_cluster(req_x_r);
    ref_cy = ref_cluster(req_y_r);
    if (ref_x == BOUNDARY_NODE) begin
      ref_x_wins = 1'b1;
    end else if (ref_y == BOUNDARY_NODE) begin
      ref_x_wins = 1'b0;
    end else if (ref_cx.size != ref_cy.size) begin
      ref_x_wins = ref_cx.size > ref_cy.size;
    end else begin
      ref_x_wins = ref_x < ref_y;
    end
    ref_winner = ref_x_wins ? ref_x : ref_y;
    ref_loser = ref_x_wins ? ref_y : ref_x;
    ref_merged.size = ref_cx.size + ref_cy.size;
    ref_merged.parity = ref_cx.parity ^ ref_cy.parity;
    ref_merged.boundary = ref_cx.boundary | ref_cy.boundary;
    ref_union = req_valid_r && (state_r == T_UNION_LOSER);

    // Nodes on a find path belong to the cluster of the end being found
    find_root = (state_r == T_FIND_X) ? ref_x : ref_y;
    find_node_ok = (rd_entry.member == ref_member_r[cand_r]) &&
        (!rd_entry.member || (ref_root(cand_r) == find_root)) && (chain_start_r || rd_entry.member)
        && (!rd_entry.member || (root_hit == (ref_root_r[cand_r] == cand_r))) &&
        (!root_hit || (rd_cluster == ref_cluster_r[cand_r]));

    // A fresh end is reported with its root in the union or in the winner write after it
    fresh_due_now = fresh_due_r[o_fresh_node];
    fresh_root_now = fresh_due_root_r[o_fresh_node];
    if (ref_union && (o_fresh_node == req_x_r) && !ref_member_r[req_x_r]) begin
      fresh_due_now  = 1'b1;
      fresh_root_now = ref_winner;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      ref_active_r <= '0;
      fresh_due_count_r <= '0;
    end else begin
      if (i_init) begin
        for (int n = 0; n < NUM_NODES; n++) begin
          ref_member_r[n] <= 1'b0;
          fresh_due_r[n]  <= 1'b0;
        end
        ref_member_r[BOUNDARY_NODE] <= 1'b1;
        ref_root_r[BOUNDARY_NODE] <= BOUNDARY_NODE;
        ref_cluster_r[BOUNDARY_NODE] <= BOUNDARY_CLUSTER;
        ref_active_r <= '0;
        fresh_due_count_r <= '0;
      end else if (i_create_valid && o_create_ready) begin
        ref_member_r[i_create_node] <= 1'b1;
        ref_root_r[i_create_node] <= i_create_node;
        ref_cluster_r[i_create_node] <= SINGLE_ODD;
        ref_active_r <= ref_active_r + 1'b1;
      end

      if (ref_union) begin
        for (int n = 0; n < NUM_NODES; n++) begin
          if (ref_member_r[n] && (ref_root_r[n] == ref_loser)) begin
            ref_root_r[n] <= ref_winner;
          end
        end
        ref_member_r[req_x_r] <= 1'b1;
        ref_member_r[req_y_r] <= 1'b1;
        ref_root_r[req_x_r] <= ref_winner;
        ref_root_r[req_y_r] <= ref_winner;
        ref_cluster_r[ref_winner] <= ref_merged;
        ref_active_r <= ref_active_r + COUNT_W'(is_active(
            ref_merged.parity, ref_merged.boundary
        )) - COUNT_W'(is_active(
            ref_cx.parity, ref_cx.boundary
        )) - COUNT_W'(is_active(
            ref_cy.parity, ref_cy.boundary
        ));
        if (!ref_member_r[req_y_r]) begin
          fresh_due_r[req_y_r] <= 1'b1;
          fresh_due_root_r[req_y_r] <= ref_winner;
        end
      end
      if (o_fresh_valid) begin
        fresh_due_r[o_fresh_node] <= 1'b0;
      end
      fresh_due_count_r <= fresh_due_count_r
          + COUNT_W'(ref_union && !ref_member_r[req_x_r])
          + COUNT_W'(ref_union && !ref_member_r[req_y_r]) - COUNT_W'(o_fresh_valid);

      if (ref_union || ((state_r == T_FIND_Y) && resolved && (state_nxt == T_IDLE))) begin
        req_valid_r <= 1'b0;
      end
      if (accept) begin
        req_valid_r <= 1'b1;
        req_x_r <= i_merge_x;
        req_y_r <= i_merge_y;
        req_edge_r <= i_merge_edge;
      end
    end
  end

  a_find_in_cluster :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == T_FIND_X || state_r == T_FIND_Y) |-> find_node_ok);
  a_find_roots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == T_FIND_Y) && resolved |-> (root_x_r == ref_x) && (cand_r == ref_y) &&
      (cluster_x_r == ref_cx) && (rd_cluster == ref_cy) &&
      (fresh_x_r == !ref_member_r[req_x_r]) && (fresh_hit == !ref_member_r[req_y_r]));
  a_union_roots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == T_UNION_LOSER |-> (winner == ref_winner) && (loser == ref_loser) &&
      (merged == ref_merged));
  a_active_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_idle |-> o_active_count == ref_active_r);
  a_tree_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tree_valid |-> ref_union && (o_tree_edge == req_edge_r) && (ref_x != ref_y));
  a_fresh_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fresh_valid |-> fresh_due_now && (o_fresh_root == fresh_root_now));
  a_reports_before_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !req_valid_r || ref_union);
  a_reports_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_idle |-> !req_valid_r && (fresh_due_count_r == '0));
`endif

endmodule
