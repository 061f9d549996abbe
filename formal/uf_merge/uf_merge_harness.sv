// Union-find tracker on the X plaquettes of a d = 3 window, checked against a reference partition.
module uf_merge_harness
  import rk_pkg::*;
  import rk_lattice_pkg::*;
#(
    parameter int ROUNDS = 3
) (
    input logic       i_clk,
    input logic       i_rst_n,
    // Engine choices
    input logic       i_create_go,
    input logic [3:0] i_create_pick,
    input logic       i_merge_phase,
    input logic       i_merge_go,
    input logic [3:0] i_merge_pick_x,
    input logic [3:0] i_merge_pick_y,
    // Nodes whose chains are checked, simulation only
    input logic [3:0] i_watch_a,
    input logic [3:0] i_watch_b
);

  localparam int PLAQUETTES = 4;
  localparam int NODES = PLAQUETTES * ROUNDS + 1;
  localparam int BOUNDARY = NODES - 1;  // index of the boundary node, the highest address
  localparam int INDEX_W = 4;
  localparam int SIZE_W = 5;
  localparam int ENTRY_W = $bits(node_entry_t);
  localparam int CHASE_STEPS = $clog2(NODES) + 1;

  typedef logic [INDEX_W-1:0] index_t;

  // Plaquettes (0, 2), (1, 1), (2, 2) and (3, 1), so node addresses rise with the index.
  function automatic node_t node_of(input int k);
    stab_t stab;
    if (k == BOUNDARY) return BOUNDARY_NODE;
    case (k % PLAQUETTES)
      0: stab = stab_t'(1);
      1: stab = stab_t'(8);
      2: stab = stab_t'(17);
      default: stab = stab_t'(24);
    endcase
    return node_t'((k / PLAQUETTES) << STAB_W) | node_t'(stab);
  endfunction

  // RESET
  // The first cycle must be in reset because nothing else is initialised.
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // DESIGN
  logic                        init;
  logic                        create_valid;
  logic                        create_ready;
  node_t                       create_node;
  logic                        merge_valid_r;
  logic                        merge_ready;
  index_t                      merge_x_r;
  index_t                      merge_y_r;
  edge_loc_t                   merge_edge_r;
  logic                        fresh_valid;
  node_t                       fresh_node;
  node_t                       fresh_root;
  logic                        tree_valid;
  edge_loc_t                   tree_edge;
  logic                        node_rd_en;
  logic      [NODE_WORD_W-1:0] node_rd_addr;
  logic      [ RAM_DATA_W-1:0] node_rd_data_r;
  logic                        node_wr_en;
  logic      [NODE_WORD_W-1:0] node_wr_addr;
  logic      [ RAM_DATA_W-1:0] node_wr_data;
  logic      [ RAM_DATA_W-1:0] node_wr_mask;
  logic      [    COUNT_W-1:0] active_count;
  logic                        idle;

  rk_uf_tracker u_tracker (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_init        (init),
      .i_create_valid(create_valid),
      .o_create_ready(create_ready),
      .i_create_node (create_node),
      .i_merge_valid (merge_valid_r),
      .o_merge_ready (merge_ready),
      .i_merge_x     (node_of(int'(merge_x_r))),
      .i_merge_y     (node_of(int'(merge_y_r))),
      .i_merge_edge  (merge_edge_r),
      .o_fresh_valid (fresh_valid),
      .o_fresh_node  (fresh_node),
      .o_fresh_root  (fresh_root),
      .o_tree_valid  (tree_valid),
      .o_tree_edge   (tree_edge),
      .o_node_rd_en  (node_rd_en),
      .o_node_rd_addr(node_rd_addr),
      .i_node_rd_data(node_rd_data_r),
      .o_node_wr_en  (node_wr_en),
      .o_node_wr_addr(node_wr_addr),
      .o_node_wr_data(node_wr_data),
      .o_node_wr_mask(node_wr_mask),
      .o_active_count(active_count),
      .o_idle        (idle)
  );

  // NODE RAM
  // One word per node of the set, read latency one cycle, a read in the cycle of a write returns
  // the old word. An access outside the set fails a_ram_in_set, so its read data is never used.
  logic [NODES-1:0][RAM_DATA_W-1:0] mem_r;
  logic rd_hit;
  index_t rd_index;
  logic wr_hit;
  index_t wr_index;

  always_comb begin
    rd_hit   = 1'b0;
    rd_index = '0;
    wr_hit   = 1'b0;
    wr_index = '0;
    for (int k = 0; k < NODES; k++) begin
      if (node_rd_addr == node_word(node_of(k))) begin
        rd_hit   = 1'b1;
        rd_index = index_t'(k);
      end
      if (node_wr_addr == node_word(node_of(k))) begin
        wr_hit   = 1'b1;
        wr_index = index_t'(k);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (node_rd_en) begin
      node_rd_data_r <= mem_r[rd_index];
    end
    if (node_wr_en && wr_hit) begin
      mem_r[wr_index] <= (mem_r[wr_index] & ~node_wr_mask) | (node_wr_data & node_wr_mask);
    end
  end

  // Entry of each node as the RAM holds it
  node_entry_t [NODES-1:0] entry;
  index_t [NODES-1:0] parent_index;
  logic [NODES-1:0] parent_in_set;

  always_comb begin
    for (int k = 0; k < NODES; k++) begin
      node_t node;
      node = node_of(k);
      entry[k] = node_entry_t'(mem_r[k][ENTRY_W*node[0]+:ENTRY_W]);
      parent_index[k] = '0;
      parent_in_set[k] = 1'b0;
      for (int m = 0; m < NODES; m++) begin
        if (entry[k].parent == node_of(m)) begin
          parent_index[k]  = index_t'(m);
          parent_in_set[k] = 1'b1;
        end
      end
    end
  end

  // ENGINE
  // One job: init in the first cycle after reset, then defects, then merge requests held until
  // taken. The lane clears the node RAM between jobs, so every member bit is clear at init.
  logic init_done_r;
  logic merging_r;
  logic merging;
  logic merge_take;
  logic merge_load;
  logic pick_ok;

  assign init = i_rst_n && !init_done_r;
  assign create_node = node_of(int'(i_create_pick));
  assign merge_take = merge_valid_r && merge_ready;
  assign pick_ok = (32'(i_merge_pick_x) < NODES) && (32'(i_merge_pick_y) < NODES) &&
      (i_merge_pick_x != i_merge_pick_y);
  assign merging = merging_r || (init_done_r && i_merge_phase);
  assign merge_load = merging && i_merge_go && pick_ok && (!merge_valid_r || merge_take);

`ifdef FORMAL
  always_comb begin
    assume (i_rst_n == started_r);
    if (init) begin
      for (int k = 0; k < NODES; k++) begin
        assume (!entry[k].member);
      end
    end
  end
`endif

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      merging_r <= 1'b0;
      merge_valid_r <= 1'b0;
    end else begin
      init_done_r <= 1'b1;
      merging_r   <= merging;
      if (merge_load) begin
        merge_valid_r <= 1'b1;
        merge_x_r <= i_merge_pick_x;
        merge_y_r <= i_merge_pick_y;
        merge_edge_r <= edge_loc_t'({i_merge_pick_x, i_merge_pick_y});  // one edge per pair
      end else if (merge_take) begin
        merge_valid_r <= 1'b0;
      end
    end
  end

  // REFERENCE PARTITION
  // Roots follow the same rule as the tracker: the boundary stays a root, otherwise the larger
  // cluster wins and equal sizes go to the lower node address.
  logic [NODES-1:0] member_m;
  index_t [NODES-1:0] root_m;
  logic [NODES-1:0] parity_m;  // valid at roots
  logic [NODES-1:0] boundary_m;
  logic [NODES-1:0][SIZE_W-1:0] size_m;
  logic create_new;

  assign create_new   = (32'(i_create_pick) < BOUNDARY) && !member_m[i_create_pick];
  assign create_valid = init_done_r && !merging && i_create_go && create_new && create_ready;

  index_t root_x;
  index_t root_y;
  logic parity_x;
  logic parity_y;
  logic boundary_x;
  logic boundary_y;
  logic [SIZE_W-1:0] size_x;
  logic [SIZE_W-1:0] size_y;
  logic joins;
  logic x_wins;
  index_t winner;
  index_t loser;

  always_comb begin
    root_x = member_m[merge_x_r] ? root_m[merge_x_r] : merge_x_r;
    root_y = member_m[merge_y_r] ? root_m[merge_y_r] : merge_y_r;
    parity_x = member_m[merge_x_r] && parity_m[root_x];
    parity_y = member_m[merge_y_r] && parity_m[root_y];
    boundary_x = member_m[merge_x_r] && boundary_m[root_x];
    boundary_y = member_m[merge_y_r] && boundary_m[root_y];
    size_x = member_m[merge_x_r] ? size_m[root_x] : SIZE_W'(1);
    size_y = member_m[merge_y_r] ? size_m[root_y] : SIZE_W'(1);
    joins = (root_x != root_y);
    if (32'(root_x) == BOUNDARY) begin
      x_wins = 1'b1;
    end else if (32'(root_y) == BOUNDARY) begin
      x_wins = 1'b0;
    end else if (size_x != size_y) begin
      x_wins = size_x > size_y;
    end else begin
      x_wins = root_x < root_y;
    end
    winner = x_wins ? root_x : root_y;
    loser  = x_wins ? root_y : root_x;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      member_m <= '0;
    end else if (init) begin
      member_m <= '0;
      member_m[BOUNDARY] <= 1'b1;
      root_m[BOUNDARY] <= index_t'(BOUNDARY);
      parity_m[BOUNDARY] <= 1'b0;
      boundary_m[BOUNDARY] <= 1'b1;
      size_m[BOUNDARY] <= SIZE_W'(1);
    end else if (create_valid) begin
      member_m[i_create_pick] <= 1'b1;
      root_m[i_create_pick] <= i_create_pick;
      parity_m[i_create_pick] <= 1'b1;
      boundary_m[i_create_pick] <= 1'b0;
      size_m[i_create_pick] <= SIZE_W'(1);
    end else if (merge_take && joins) begin
      for (int k = 0; k < NODES; k++) begin
        if (member_m[k] && (root_m[k] == loser)) begin
          root_m[k] <= winner;
        end
      end
      member_m[merge_x_r] <= 1'b1;
      member_m[merge_y_r] <= 1'b1;
      root_m[merge_x_r] <= winner;
      root_m[merge_y_r] <= winner;
      parity_m[winner] <= parity_x ^ parity_y;
      boundary_m[winner] <= boundary_x | boundary_y;
      size_m[winner] <= size_x + size_y;
    end
  end

  // REPORTS DUE
  // A fresh end may be reported after the next request has been taken, so dues are kept per node.
  logic tree_due_r;
  edge_loc_t tree_due_edge_r;
  logic tree_left;
  logic [NODES-1:0] fresh_due_r;
  index_t [NODES-1:0] fresh_root_r;
  logic fresh_hit;
  index_t fresh_index;

  assign tree_left = tree_due_r && !tree_valid;

  always_comb begin
    fresh_hit   = 1'b0;
    fresh_index = '0;
    for (int k = 0; k < NODES; k++) begin
      if (fresh_node == node_of(k)) begin
        fresh_hit   = 1'b1;
        fresh_index = index_t'(k);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tree_due_r  <= 1'b0;
      fresh_due_r <= '0;
    end else begin
      tree_due_r <= tree_left;
      if (fresh_valid && fresh_hit) begin
        fresh_due_r[fresh_index] <= 1'b0;
      end
      if (merge_take) begin
        tree_due_r <= joins;
        tree_due_edge_r <= merge_edge_r;
        if (!member_m[merge_x_r]) begin
          fresh_due_r[merge_x_r]  <= 1'b1;
          fresh_root_r[merge_x_r] <= winner;
        end
        if (!member_m[merge_y_r]) begin
          fresh_due_r[merge_y_r]  <= 1'b1;
          fresh_root_r[merge_y_r] <= winner;
        end
      end
    end
  end

  // CHECKS
  // The chain and cluster checks look at two watched nodes. The proof leaves them free and
  // constant, so it covers every pair, and the simulation picks them at random every cycle.
  localparam int WATCHED = 2;

  index_t [WATCHED-1:0] watch;
  logic check_on;
  index_t [WATCHED-1:0] found_root;
  logic [WATCHED-1:0] chain_ok;
  logic [WATCHED-1:0] root_ok;
  logic [WATCHED-1:0] cluster_ok;
  logic [NODES-1:0] member_ok;
  logic [COUNT_W-1:0] active_m;
  logic count_ok;
  logic boundary_ok;
  logic tree_ok;
  logic fresh_ok;
  logic reports_ok;
  logic taken_ok;
  logic ram_ok;

`ifdef FORMAL
  // A register that only holds itself starts free and never changes. The anyconst attribute is
  // not used because the frontend ties such a variable to x.
  index_t [WATCHED-1:0] watch_r;

  always_ff @(posedge i_clk) begin
    watch_r <= watch_r;
  end

  assign watch = watch_r;

  always_comb begin
    for (int w = 0; w < WATCHED; w++) begin
      assume (32'(watch[w]) < NODES);
    end
  end
`else
  assign watch = {i_watch_b, i_watch_a};
`endif

  assign check_on = i_rst_n && init_done_r && idle;

  // Union by size keeps every tree of a cluster without the boundary within log2 of its size, and
  // the boundary adds one level, so CHASE_STEPS reaches every root. A cycle, or a tree that breaks
  // the size rule, ends on a node that is not a root and fails a_one_root.
  always_comb begin
    for (int w = 0; w < WATCHED; w++) begin
      index_t cursor;
      index_t root;
      logic   in_set;
      cursor = watch[w];
      in_set = 1'b1;
      for (int step = 0; step < CHASE_STEPS; step++) begin
        in_set = in_set && parent_in_set[cursor];
        cursor = parent_index[cursor];
      end
      found_root[w] = cursor;
      root = root_m[watch[w]];
      chain_ok[w] = !member_m[watch[w]] || in_set;
      root_ok[w] = !member_m[watch[w]] || ((found_root[w] == root) &&
                                           (entry[root].parent == node_of(int'(root))));
      cluster_ok[w] = !member_m[watch[w]] ||
          ((entry[root].parity == parity_m[root]) && (entry[root].boundary == boundary_m[root]) &&
           (entry[root].size == COUNT_W'(size_m[root])));
    end
    active_m = '0;
    for (int k = 0; k < NODES; k++) begin
      member_ok[k] = (entry[k].member == member_m[k]);
      if (member_m[k] && (root_m[k] == index_t'(k)) && parity_m[k] && !boundary_m[k]) begin
        active_m = active_m + 1'b1;
      end
    end
    count_ok = (active_count == active_m);
    boundary_ok = (entry[BOUNDARY].parent == BOUNDARY_NODE);
    tree_ok = !tree_valid || (tree_due_r && (tree_edge == tree_due_edge_r));
    fresh_ok = !fresh_valid || (fresh_hit && fresh_due_r[fresh_index] &&
                                (fresh_root == node_of(int'(fresh_root_r[fresh_index]))));
    reports_ok = !tree_due_r && (fresh_due_r == '0);
    taken_ok = !merge_take || !tree_left;
    ram_ok = (!node_rd_en || rd_hit) && (!node_wr_en || wr_hit);
  end

`ifdef FORMAL
  a_chain_in_set :
  assert property (@(posedge i_clk) !check_on || (&chain_ok));
  a_member_match :
  assert property (@(posedge i_clk) !check_on || (&member_ok));
  a_one_root :
  assert property (@(posedge i_clk) !check_on || (&root_ok));
  a_cluster_fields :
  assert property (@(posedge i_clk) !check_on || (&cluster_ok));
  a_active_count :
  assert property (@(posedge i_clk) !check_on || count_ok);
  a_boundary_root :
  assert property (@(posedge i_clk) !check_on || boundary_ok);
  a_reports_done :
  assert property (@(posedge i_clk) !check_on || reports_ok);
  a_tree_once :
  assert property (@(posedge i_clk) !i_rst_n || tree_ok);
  a_fresh_once :
  assert property (@(posedge i_clk) !i_rst_n || fresh_ok);
  a_reports_before_next :
  assert property (@(posedge i_clk) !i_rst_n || taken_ok);
  a_ram_in_set :
  assert property (@(posedge i_clk) !i_rst_n || ram_ok);

  c_two_unions :
  cover property (@(posedge i_clk) check_on && member_m[watch[0]] &&
                  (size_m[root_m[watch[0]]] == SIZE_W'(3)));
  c_boundary_joined :
  cover property (@(posedge i_clk) check_on && (size_m[BOUNDARY] == SIZE_W'(2)));
`else
  a_chain_in_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_on |-> &chain_ok);
  a_member_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_on |-> &member_ok);
  a_one_root :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_on |-> &root_ok);
  a_cluster_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_on |-> &cluster_ok);
  a_active_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_on |-> active_count == active_m);
  a_boundary_root :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_on |-> entry[BOUNDARY].parent == BOUNDARY_NODE);
  a_reports_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_on |-> !tree_due_r && fresh_due_r == '0);
  a_tree_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tree_valid |-> tree_due_r && tree_edge == tree_due_edge_r);
  a_fresh_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fresh_valid |-> fresh_ok);
  a_reports_before_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) merge_take |-> !tree_left);
  a_ram_read_in_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) node_rd_en |-> rd_hit);
  a_ram_write_in_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) node_wr_en |-> wr_hit);
`endif

endmodule
