// Growth pass over one frontier list, one node a cycle, with the six edges of a node read in parallel.
module rk_engine_grow
  import rk_pkg::*;
  import rk_lattice_pkg::*;
#(
    parameter stype_e TYPE = TYPE_X,
    parameter int LIST_ADDR_W = 10,
    localparam int LIST_COUNT_W = LIST_ADDR_W + 1,
    localparam int ENTRY_W = 2 * NODE_W
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    // Pass control
    input  logic                                            i_clear,
    input  logic                                            i_start,
    input  logic      [  LIST_COUNT_W-1:0]                  i_count,
    input  logic                                            i_stop,
    output logic                                            o_done,
    // Unions of the fuse, kept as root hints
    input  logic                                            i_union_valid,
    input  node_t                                           i_union_loser,
    input  node_t                                           i_union_winner,
    // Window of the job
    input  patch_t                                          i_patch,
    input  dist_t                                           i_distance,
    input  logic      [           T_W-1:0]                  i_length,
    input  logic                                            i_single_round,
    input  logic                                            i_top_open,
    input  logic                                            i_bottom_open,
    // Current frontier, entries {node, root hint}
    output logic                                            o_front_rd_en,
    output logic      [   LIST_ADDR_W-1:0]                  o_front_rd_addr,
    input  logic      [       ENTRY_W-1:0]                  i_front_rd_data,
    // Survivors and fusion records
    output logic                                            o_next_valid,
    output node_t                                           o_next_node,
    output node_t                                           o_next_root,
    output logic                                            o_fusion_valid,
    output node_t                                           o_fusion_node,
    output dir_mask_t                                       o_fusion_mask,
    // Node RAM, read only
    output logic                                            o_node_rd_en,
    output logic      [   NODE_WORD_W-1:0]                  o_node_rd_addr,
    input  logic      [    RAM_DATA_W-1:0]                  i_node_rd_data,
    // Weight table
    output logic                                            o_wt_rd_en,
    output logic      [     WT_ADDR_W-1:0]                  o_wt_rd_addr,
    input  logic      [    RAM_DATA_W-1:0]                  i_wt_rd_data,
    // Edge banks
    output logic      [NUM_EDGE_BANKS-1:0]                  o_edge_rd_en,
    output logic      [NUM_EDGE_BANKS-1:0][EDGE_WORD_W-1:0] o_edge_rd_addr,
    input  logic      [NUM_EDGE_BANKS-1:0][ RAM_DATA_W-1:0] i_edge_rd_data,
    output logic      [NUM_EDGE_BANKS-1:0]                  o_edge_wr_en,
    output logic      [NUM_EDGE_BANKS-1:0][EDGE_WORD_W-1:0] o_edge_wr_addr,
    output logic      [NUM_EDGE_BANKS-1:0][ RAM_DATA_W-1:0] o_edge_wr_data,
    output logic      [NUM_EDGE_BANKS-1:0][ RAM_DATA_W-1:0] o_edge_wr_mask
);

  localparam int ENTRY_BITS = $bits(node_entry_t);
  localparam int WEIGHTS_W = $bits(node_weights_t);
  localparam int SLOT_BITS = $bits(edge_slot_t);
  localparam int FIFO_DEPTH = 4;
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int CACHE_DEPTH = 8;  // stale hints and a newer ancestor
  localparam int CACHE_PTR_W = $clog2(CACHE_DEPTH);

  typedef logic [NUM_EDGE_BANKS-1:0][EDGE_ADDR_W-1:0] bank_addr_t;
  typedef logic [NUM_EDGE_BANKS-1:0][BANK_W-1:0] bank_dir_t;
  typedef logic [NUM_EDGE_BANKS-1:0][WEIGHT_W-1:0] bank_weight_t;

  // PASS CONTROL
  logic running_r;
  logic [LIST_COUNT_W-1:0] count_r;
  logic [LIST_COUNT_W-1:0] rd_idx_r;
  logic front_pending_r;
  logic pipe_empty;

  // FRONTIER FIFO
  logic fifo_push_ready;
  logic fifo_valid;
  logic fifo_pop;
  logic [ENTRY_W-1:0] fifo_data;
  logic [FIFO_COUNT_W-1:0] fifo_count;
  node_t head_node;
  node_t head_root;

  // The first entry is read in the start cycle.
  assign o_front_rd_en = ((running_r && (rd_idx_r < count_r)) || (i_start && (i_count != '0))) &&
      !i_stop && (32'(fifo_count) + 32'(front_pending_r) < FIFO_DEPTH - 1);
  assign o_front_rd_addr = i_start ? '0 : rd_idx_r[LIST_ADDR_W-1:0];

  rk_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(FIFO_DEPTH)
  ) u_front_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(front_pending_r),
      .o_push_ready(fifo_push_ready),
      .i_push_data (i_front_rd_data),
      .o_pop_valid (fifo_valid),
      .i_pop_ready (fifo_pop),
      .o_pop_data  (fifo_data),
      .o_count     (fifo_count)
  );

  assign {head_node, head_root} = fifo_data;

  // EDGE MAP OF THE HEAD NODE
  bank_addr_t head_addr;
  bank_dir_t head_dir;
  logic [NUM_EDGE_BANKS-1:0] head_exists;

  always_comb begin
    logic [T_W-1:0] t;
    logic [I_W-1:0] i;
    logic [JJ_W-1:0] jj;
    coord_t ci;
    coord_t cj;
    logic exists;
    edge_loc_t loc;
    {t, i, jj} = head_node;
    ci = coord_t'(i);
    cj = coord_t'(stab_j(TYPE, i, jj));
    head_addr = '0;
    head_dir = '0;
    head_exists = '0;
    for (int d = 0; d < NUM_DIRS; d++) begin
      case (dir_e'(d))
        DIR_UP:   exists = !i_single_round && ((32'(t) < 32'(i_length) - 1) || i_top_open);
        DIR_DOWN: exists = !i_single_round && ((t != '0) || i_bottom_open);
        default:  exists = diag_has_qubit(i_distance, ci, cj, dir_e'(d));
      endcase
      loc = node_edge_loc(TYPE, head_node, dir_e'(d));
      head_addr[loc.bank] = loc.addr;
      head_dir[loc.bank] = BANK_W'(d);
      head_exists[loc.bank] = exists;
    end
  end

  // ROOT STAGE
  // The root hint of a frontier entry is the root from the step that wrote it. A merge since then
  // leaves a chain, which is followed one read a cycle while the stages before stall. The cache maps
  // stale hints to a node further up the chain: the losers of the last unions and the last chains
  // resolved. An entry stays an ancestor of its hint for the whole job, because parents are only
  // moved up, so the cache is cleared at job start only and a hit is still checked by the read.
  logic root_valid_r;
  node_t root_node_r;
  node_t root_hint_r;
  node_t root_cand_r;
  bank_addr_t root_addr_r;
  bank_dir_t root_dir_r;
  logic [NUM_EDGE_BANKS-1:0] root_exists_r;
  logic root_chain_r;  // a stale hint was followed
  logic [CACHE_DEPTH-1:0] cache_valid_r;
  node_t [CACHE_DEPTH-1:0] cache_hint_r;
  node_t [CACHE_DEPTH-1:0] cache_root_r;
  logic [CACHE_PTR_W-1:0] cache_next_r;

  logic cache_write;
  node_t cache_write_hint;
  node_t cache_write_root;
  node_entry_t root_entry;
  logic root_resolved;
  logic root_go;
  node_t head_cand;

  logic unused_root_bits;

  assign root_entry = node_entry_t'(i_node_rd_data[ENTRY_BITS*root_cand_r[0]+:ENTRY_BITS]);
  assign unused_root_bits = ^{root_entry.defect, root_entry.visited, root_entry.size,
                              root_entry.spare};
  assign root_resolved = root_entry.parent == root_cand_r;
  assign root_go = root_valid_r && root_resolved;
  assign fifo_pop = fifo_valid && (!root_valid_r || root_resolved);
  assign cache_write = i_union_valid || (root_go && root_chain_r);
  assign cache_write_hint = i_union_valid ? i_union_loser : root_hint_r;
  assign cache_write_root = i_union_valid ? i_union_winner : root_cand_r;

  always_comb begin
    head_cand = head_root;
    if (root_valid_r && (head_root == root_hint_r)) begin
      head_cand = root_cand_r;
    end else begin
      for (int c = 0; c < CACHE_DEPTH; c++) begin
        if (cache_valid_r[c] && (head_root == cache_hint_r[c])) begin
          head_cand = cache_root_r[c];
        end
      end
    end
  end

  assign o_node_rd_en   = fifo_pop || (root_valid_r && !root_resolved);
  assign o_node_rd_addr = fifo_pop ? node_word(head_cand) : node_word(root_entry.parent);

  // Edge reads leave once the root is known
  always_comb begin
    for (int b = 0; b < NUM_EDGE_BANKS; b++) begin
      o_edge_rd_en[b]   = root_go && root_exists_r[b];
      o_edge_rd_addr[b] = edge_word(root_addr_r[b]);
    end
  end

  // Read the weight word in every cycle the root stage holds a node, so that the lane port comes
  // straight from a flop. A read made before the root resolves is repeated in the go cycle.
  assign o_wt_rd_en   = root_valid_r;
  assign o_wt_rd_addr = weight_word(i_patch, root_node_r[STAB_W-1:0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      root_valid_r  <= 1'b0;
      cache_valid_r <= '0;
      cache_next_r  <= '0;
    end else begin
      if (fifo_pop) begin
        root_valid_r <= 1'b1;
      end else if (root_go) begin
        root_valid_r <= 1'b0;
      end
      if (i_clear) begin
        cache_valid_r <= '0;
      end else if (cache_write) begin
        cache_valid_r[cache_next_r] <= 1'b1;
        cache_next_r <= cache_next_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fifo_pop) begin
      root_node_r <= head_node;
      root_hint_r <= head_root;
      root_cand_r <= head_cand;
      root_addr_r <= head_addr;
      root_dir_r <= head_dir;
      root_exists_r <= head_exists;
      root_chain_r <= 1'b0;
    end else if (root_valid_r && !root_resolved) begin
      root_cand_r  <= root_entry.parent;
      root_chain_r <= 1'b1;
    end
    if (cache_write) begin
      cache_hint_r[cache_next_r] <= cache_write_hint;
      cache_root_r[cache_next_r] <= cache_write_root;
    end

    // A loser that is the ancestor in other entries passes them on to its winner.
    for (int c = 0; c < CACHE_DEPTH; c++) begin
      if (i_union_valid && (cache_root_r[c] == i_union_loser) &&
          !(cache_write && (CACHE_PTR_W'(c) == cache_next_r))) begin
        cache_root_r[c] <= i_union_winner;
      end
    end
  end

  // EDGE WRITE HISTORY
  // A read misses the writes of the two cycles that follow it, so both stages after the read merge
  // the growth written in the cycle before them.
  logic [NUM_EDGE_BANKS-1:0] last_wr_valid_r;
  bank_addr_t last_wr_addr_r;
  logic [NUM_EDGE_BANKS-1:0][WEIGHT_W-1:0] last_wr_growth_r;

  // SLOT STAGE
  logic slot_valid_r;
  node_t slot_node_r;
  node_t slot_root_r;
  logic slot_active_r;
  bank_addr_t slot_addr_r;
  bank_dir_t slot_dir_r;
  logic [NUM_EDGE_BANKS-1:0] slot_exists_r;
  logic [1:0] slot_wt_sel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= 1'b0;
    end else begin
      slot_valid_r <= root_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (root_go) begin
      slot_node_r <= root_node_r;
      slot_root_r <= root_cand_r;
      slot_active_r <= root_entry.parity && !root_entry.boundary;
      slot_addr_r <= root_addr_r;
      slot_dir_r <= root_dir_r;
      slot_exists_r <= root_exists_r;
      slot_wt_sel_r <= weight_slot(root_node_r[STAB_W-1:0]);
    end
  end

  node_weights_t slot_weights;
  bank_weight_t slot_weight;
  logic [NUM_EDGE_BANKS-1:0][WEIGHT_W-1:0] slot_growth;

  always_comb begin
    slot_weights = node_weights_t'(i_wt_rd_data[WEIGHTS_W*slot_wt_sel_r+:WEIGHTS_W]);
    for (int b = 0; b < NUM_EDGE_BANKS; b++) begin
      slot_growth[b] = i_edge_rd_data[b][SLOT_BITS*edge_slot(slot_addr_r[b])+:WEIGHT_W];
      if (last_wr_valid_r[b] && (last_wr_addr_r[b] == slot_addr_r[b])) begin
        slot_growth[b] = last_wr_growth_r[b];
      end
      slot_weight[b] = dir_weight(slot_weights, dir_e'(slot_dir_r[b]));
    end
  end

  // GROW STAGE
  logic grow_valid_r;
  node_t grow_node_r;
  node_t grow_root_r;
  logic grow_active_r;
  bank_addr_t grow_addr_r;
  bank_dir_t grow_dir_r;
  logic [NUM_EDGE_BANKS-1:0] grow_exists_r;
  bank_weight_t grow_weight_r;
  logic [NUM_EDGE_BANKS-1:0][WEIGHT_W-1:0] grow_growth_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grow_valid_r <= 1'b0;
    end else begin
      grow_valid_r <= slot_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (slot_valid_r) begin
      grow_node_r <= slot_node_r;
      grow_root_r <= slot_root_r;
      grow_active_r <= slot_active_r;
      grow_addr_r <= slot_addr_r;
      grow_dir_r <= slot_dir_r;
      grow_exists_r <= slot_exists_r;
      grow_weight_r <= slot_weight;
      grow_growth_r <= slot_growth;
    end
  end

  logic [NUM_EDGE_BANKS-1:0] grow_inc;
  logic [NUM_EDGE_BANKS-1:0] grow_filled;
  logic [NUM_EDGE_BANKS-1:0] grow_open;
  logic [NUM_EDGE_BANKS-1:0][WEIGHT_W-1:0] grow_new;
  dir_mask_t grow_mask;

  always_comb begin
    logic [WEIGHT_W-1:0] g;
    grow_mask = '0;
    for (int b = 0; b < NUM_EDGE_BANKS; b++) begin
      g = grow_growth_r[b];
      if (last_wr_valid_r[b] && (last_wr_addr_r[b] == grow_addr_r[b])) begin
        g = last_wr_growth_r[b];
      end
      grow_inc[b] = grow_valid_r && grow_active_r && grow_exists_r[b] && (g < grow_weight_r[b]);
      grow_new[b] = g + WEIGHT_W'(grow_inc[b]);
      grow_filled[b] = grow_inc[b] && (grow_new[b] >= grow_weight_r[b]);
      grow_open[b] = grow_exists_r[b] && (grow_new[b] < grow_weight_r[b]);
      grow_mask[grow_dir_r[b]] = grow_filled[b];
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_EDGE_BANKS; b++) begin
      o_edge_wr_en[b]   = grow_inc[b];
      o_edge_wr_addr[b] = edge_word(grow_addr_r[b]);
      o_edge_wr_data[b] = RAM_DATA_W'(grow_new[b]) << (SLOT_BITS * edge_slot(grow_addr_r[b]));
      o_edge_wr_mask[b] = RAM_DATA_W'({WEIGHT_W{1'b1}}) << (SLOT_BITS * edge_slot(grow_addr_r[b]));
    end
  end

  assign o_next_valid = grow_valid_r && (grow_open != '0);
  assign o_next_node = grow_node_r;
  assign o_next_root = grow_root_r;
  assign o_fusion_valid = grow_valid_r && (grow_mask != '0);
  assign o_fusion_node = grow_node_r;
  assign o_fusion_mask = grow_mask;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_wr_valid_r <= '0;
    end else begin
      last_wr_valid_r <= grow_inc;
    end
  end

  always_ff @(posedge i_clk) begin
    last_wr_addr_r   <= grow_addr_r;
    last_wr_growth_r <= grow_new;
  end

  // PASS SEQUENCE
  // Done is given while the last node is in the grow stage, whose writes go out in that cycle.
  assign pipe_empty = !front_pending_r && !fifo_valid && !root_valid_r && !slot_valid_r &&
      !grow_valid_r;
  assign o_done = running_r && !i_start && !front_pending_r && !fifo_valid && !root_valid_r &&
      !slot_valid_r && (i_stop || (rd_idx_r == count_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      rd_idx_r <= '0;
      count_r <= '0;
      front_pending_r <= 1'b0;
    end else begin
      front_pending_r <= o_front_rd_en;
      if (i_start) begin
        running_r <= 1'b1;
        rd_idx_r  <= LIST_COUNT_W'(o_front_rd_en);
        count_r   <= i_count;
      end else if (o_done) begin
        running_r <= 1'b0;
      end else if (o_front_rd_en) begin
        rd_idx_r <= rd_idx_r + 1'b1;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_union_outside_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_union_valid |-> !(root_go && root_chain_r));
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !running_r && pipe_empty);
  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) front_pending_r |-> fifo_push_ready);
  a_root_member :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) root_valid_r |-> root_entry.member);
  a_bank_permutation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fifo_pop |-> (head_dir[0] ^ head_dir[1] ^ head_dir[2] ^ head_dir[3] ^ head_dir[4] ^
      head_dir[5]) == (3'd0 ^ 3'd1 ^ 3'd2 ^ 3'd3 ^ 3'd4 ^ 3'd5));
  a_growth_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grow_valid_r |-> grow_inc == (grow_inc & grow_exists_r));
`endif

endmodule
