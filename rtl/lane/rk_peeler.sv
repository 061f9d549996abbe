// Spanning-forest walk, leaf peeling, region filter and the commit of one window.
module rk_peeler
  import rk_pkg::*;
  import rk_lattice_pkg::*;
  import rk_peel_pkg::*;
#(
    parameter stype_e TYPE = TYPE_X
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    // Start from the engine
    input  logic                                          i_start,
    input  job_t                                          i_job,
    input  status_e                                       i_status,
    input  logic    [       COUNT_W-1:0]                  i_touched_count,
    output logic                                          o_done,
    // Node RAM
    output logic                                          o_node_rd_en,
    output logic    [   NODE_WORD_W-1:0]                  o_node_rd_addr,
    input  logic    [    RAM_DATA_W-1:0]                  i_node_rd_data,
    output logic                                          o_node_wr_en,
    output logic    [   NODE_WORD_W-1:0]                  o_node_wr_addr,
    output logic    [    RAM_DATA_W-1:0]                  o_node_wr_data,
    output logic    [    RAM_DATA_W-1:0]                  o_node_wr_mask,
    // Edge banks, read only
    output logic    [NUM_EDGE_BANKS-1:0]                  o_edge_rd_en,
    output logic    [NUM_EDGE_BANKS-1:0][EDGE_WORD_W-1:0] o_edge_rd_addr,
    input  logic    [NUM_EDGE_BANKS-1:0][ RAM_DATA_W-1:0] i_edge_rd_data,
    // Touched list, read only
    output logic                                          o_touched_rd_en,
    output logic    [     TOUCHED_W-1:0]                  o_touched_rd_addr,
    input  node_t                                         i_touched_rd_data,
    // Commit to the Pauli frame
    output logic                                          o_commit_valid,
    input  logic                                          i_commit_ready,
    output commit_t                                       o_commit,
    // Cut toggles and done to the window manager
    output logic                                          o_cut_valid,
    input  logic                                          i_cut_ready,
    output cut_t                                          o_cut,
    output logic                                          o_busy
);

  // SIZES
  localparam int STACK_DEPTH = 4096;
  localparam int FRAMES_PER_WORD = 4;
  localparam int FRAME_SLOT_W = 2;
  localparam int STACK_WORDS = STACK_DEPTH / FRAMES_PER_WORD;
  localparam int STACK_ADDR_W = $clog2(STACK_WORDS);
  localparam int FRAME_INDEX_W = $clog2(STACK_DEPTH);
  localparam int SP_W = FRAME_INDEX_W + 1;
  localparam int ENTRY_W = 32;

  // A stack frame does not hold its node. The node is recomputed from the child above it.
  typedef struct packed {
    logic [2:0] pdir;    // direction towards the parent
    dir_mask_t  mask;    // children not yet visited
    logic       parity;  // defect parity of the finished part of the subtree
  } frame_t;

  localparam int FRAME_W = $bits(frame_t);
  localparam int STACK_WIDTH = FRAME_W * FRAMES_PER_WORD;

  // Word of every bank and the bank and slot of every direction for one node
  typedef struct packed {
    logic [NUM_EDGE_BANKS-1:0][EDGE_WORD_W-1:0] word;
    logic [NUM_DIRS-1:0][BANK_W-1:0]            bank;
    logic [NUM_DIRS-1:0][EDGE_SLOT_W-1:0]       slot;
  } fetch_plan_t;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SCAN,
    ST_FINISH,
    ST_DRAIN
  } state_e;

  // LATTICE HELPERS
  function automatic fetch_plan_t fetch_plan(input node_t n);
    fetch_plan_t plan;
    edge_loc_t   loc;
    plan = '0;
    for (int d = 0; d < NUM_DIRS; d++) begin
      loc = node_edge_loc(TYPE, n, dir_e'(d));
      plan.bank[d] = loc.bank;
      plan.slot[d] = edge_slot(loc.addr);
      plan.word[loc.bank] = edge_word(loc.addr);
    end
    return plan;
  endfunction

  function automatic node_t neighbour(input node_t n, input logic [2:0] dir, input dist_t d);
    logic [T_W-1:0] t;
    stab_t s;
    {t, s} = n;
    case (dir)
      DIR_UP:   return {t + 1'b1, s};
      DIR_DOWN: return {t - 1'b1, s};
      default:  return diag_neighbour(TYPE, d, n, dir_e'(dir));
    endcase
  endfunction

  function automatic logic [2:0] opposite(input logic [2:0] dir);
    case (dir)
      DIR_UP:   return DIR_DOWN;
      DIR_DOWN: return DIR_UP;
      DIR_PP:   return DIR_MM;
      DIR_PM:   return DIR_MP;
      DIR_MP:   return DIR_PM;
      default:  return DIR_PP;
    endcase
  endfunction

  function automatic dir_mask_t dir_bit(input logic [2:0] dir);
    return (dir == NO_DIR) ? '0 : dir_mask_t'(1) << dir;
  endfunction

  function automatic logic [2:0] lowest_dir(input dir_mask_t mask);
    for (int d = 0; d < NUM_DIRS; d++) begin
      if (mask[d]) return 3'(d);
    end
    return NO_DIR;
  endfunction

  // CONTROL STATE
  state_e state_r;
  /* verilator lint_off UNUSEDSIGNAL */
  job_t job_r;  // predecoder and erasure fields unused
  /* verilator lint_on UNUSEDSIGNAL */
  status_e status_r;
  logic [COUNT_W-1:0] count_r;

  // SCAN PIPELINE
  logic [COUNT_W-1:0] scan_index_r;
  logic list_valid_r;  // touched entry on the RAM output
  logic plan_valid_r;  // node waiting for its fetch
  node_t plan_node_r;

  // FETCH IN FLIGHT
  logic fetch_valid_r;
  logic fetch_walk_r;  // fetched by the walk, otherwise by the scan
  node_t fetch_node_r;
  logic [NUM_DIRS-1:0][BANK_W-1:0] fetch_bank_r;
  logic [NUM_DIRS-1:0][EDGE_SLOT_W-1:0] fetch_slot_r;

  // WALK
  logic walk_r;
  node_t top_node_r;
  logic [2:0] top_pdir_r;
  dir_mask_t top_mask_r;
  logic top_parity_r;
  logic [SP_W-1:0] sp_r;  // frames below the top
  logic bypass_r;
  frame_t bypass_frame_r;
  logic [FRAME_SLOT_W-1:0] under_slot_r;

  // EXIT PATH AND REPLAY
  logic exit_found_r;
  node_t exit_node_r;
  logic [2:0] exit_dir_r;
  logic [SP_W-1:0] path_low_r;  // path nodes still on the stack
  logic [SP_W-1:0] path_count_r;  // path entries written from the top of the stack RAM
  logic replay_r;
  logic replay_first_r;
  logic [SP_W-1:0] replay_left_r;
  logic [FRAME_INDEX_W-1:0] replay_index_r;
  logic tree_parity_r;

  // STACK RAM
  logic stack_rd_en;
  logic [FRAME_INDEX_W-1:0] stack_rd_index;
  logic [STACK_WIDTH-1:0] stack_rd_data;
  logic stack_wr_en;
  logic [FRAME_INDEX_W-1:0] stack_wr_index;
  frame_t stack_wr_frame;
  logic [STACK_WIDTH-1:0] stack_wr_data;
  logic [STACK_WIDTH-1:0] stack_wr_mask;

  // ARRIVAL DECODE
  shape_t shape;
  /* verilator lint_off UNUSEDSIGNAL */
  node_entry_t arrival_entry;  // only the walk flags are read
  /* verilator lint_on UNUSEDSIGNAL */
  dir_mask_t arrival_tree;
  dir_mask_t arrival_children;
  dir_mask_t arrival_exits;  // tree edges to the boundary node

  assign shape = '{
          distance: job_r.distance,
          length: job_r.length,
          top_open: job_r.top_open,
          bottom_open: job_r.bottom_open,
          single_round: job_r.single_round
      };

  rk_peel_arrival #(
      .TYPE(TYPE)
  ) u_arrival (
      .i_shape       (shape),
      .i_node        (fetch_node_r),
      .i_bank        (fetch_bank_r),
      .i_slot        (fetch_slot_r),
      .i_node_rd_data(i_node_rd_data),
      .i_edge_rd_data(i_edge_rd_data),
      .o_entry       (arrival_entry),
      .o_tree        (arrival_tree),
      .o_children    (arrival_children),
      .o_exits       (arrival_exits)
  );

  // WALK STEP
  logic tree_start;
  logic fresh;
  logic out_room;
  logic out_empty;
  logic walk_go;
  dir_mask_t step_mask;
  logic step_parity;
  logic do_push;
  logic do_pop;
  logic root_pop;
  logic last_leaf_pop;
  logic exit_here;
  logic on_path;
  logic path_pop;
  logic replay_start;
  logic replay_step;
  logic replay_end;
  logic [2:0] push_dir;
  node_t neighbours[NUM_DIRS];
  fetch_plan_t child_plans[NUM_DIRS];
  node_t child_node;
  fetch_plan_t child_plan;
  node_t parent_node;
  frame_t push_frame;
  frame_t under_frame;
  logic [SP_W-1:0] sp_nxt;

  // The cycle that starts a tree is also the first step of its walk, on the data the scan fetched.
  assign fresh = (fetch_valid_r && fetch_walk_r) || tree_start;
  assign walk_go = (walk_r && !replay_r && out_room) || tree_start;
  assign step_mask = fresh ? (arrival_children & ~dir_bit(top_pdir_r)) : top_mask_r;
  assign step_parity = fresh ? arrival_entry.defect : top_parity_r;
  assign do_push = walk_go && (step_mask != '0);
  assign do_pop = walk_go && (step_mask == '0);
  assign root_pop = do_pop && (sp_r == '0);

  // A leaf under a root with no child left ends the walk at once, unless the tree has a boundary
  // edge to replay. Only the frame just pushed is looked at, so the stack RAM is not on this path.
  assign last_leaf_pop = do_pop && (sp_r == SP_W'(1)) && bypass_r && (bypass_frame_r.mask == '0) &&
      !exit_found_r && !exit_here;
  assign push_dir = lowest_dir(step_mask);

  // A tree is walked from the first listed node it holds. If its boundary edge turns up at another
  // node, the edges on the path between the two are held back, because which side of them faces the
  // boundary is only settled by the parity of the whole tree.
  assign exit_here = fresh && (arrival_exits != '0);
  assign on_path = exit_here || (exit_found_r && (sp_r + 1'b1 == path_low_r));
  assign path_pop = do_pop && !root_pop && on_path;
  assign replay_start = root_pop && (exit_found_r || exit_here);
  assign replay_step = replay_r && out_room;
  assign replay_end = replay_step && (replay_left_r == '0);

  // Every candidate child is planned from the top register, so only the pick follows the RAM.
  always_comb begin
    for (int d = 0; d < NUM_DIRS; d++) begin
      neighbours[d]  = neighbour(top_node_r, 3'(d), job_r.distance);
      child_plans[d] = fetch_plan(neighbours[d]);
    end
    child_node = '0;
    child_plan = '0;
    for (int d = 0; d < NUM_DIRS; d++) begin
      if (push_dir == 3'(d)) begin
        child_node = neighbours[d];
        child_plan = child_plans[d];
      end
    end
    parent_node = '0;
    for (int d = 0; d < NUM_DIRS; d++) begin
      if (top_pdir_r == 3'(d)) parent_node = neighbours[d];
    end
  end

  assign push_frame = '{
          pdir: top_pdir_r,
          mask: step_mask & ~dir_bit(push_dir),
          parity: step_parity
      };
  assign under_frame = bypass_r ? bypass_frame_r : stack_rd_data[under_slot_r*FRAME_W+:FRAME_W];

  always_comb begin
    sp_nxt = sp_r;
    if (do_push) sp_nxt = sp_r + 1'b1;
    else if (do_pop && !root_pop) sp_nxt = sp_r - 1'b1;
  end

  // REGION FILTER
  logic edge_parity;

  assign edge_parity = replay_r ? (replay_step && top_parity_r) : (do_pop && step_parity && !on_path);

  // SCAN
  logic scanning;
  logic scan_go;
  logic scan_arrival;
  logic list_read;
  logic plan_fetch;
  logic scan_empty;
  fetch_plan_t scan_plan;

  // The scan also moves in the cycle that ends a walk, because that pop reads nothing. It waits
  // for a replay, which needs the top registers that a scan fetch loads.
  assign scanning = (state_r == ST_SCAN) && !walk_r && !replay_r;
  assign scan_go = scanning || (root_pop && !replay_start) || last_leaf_pop;
  assign scan_arrival = scanning && fetch_valid_r && !fetch_walk_r;
  assign tree_start = scan_arrival && !arrival_entry.visited;
  assign list_read = scan_go && !tree_start && (scan_index_r < count_r);
  assign plan_fetch = scan_go && !tree_start && plan_valid_r;
  assign scan_empty = scanning && (scan_index_r == count_r) && !list_valid_r && !plan_valid_r &&
      !fetch_valid_r;
  assign scan_plan = fetch_plan(plan_node_r);

  // RAM PORTS
  logic fetch_issue;
  node_t fetch_node;
  fetch_plan_t fetch_plan_sel;

  assign fetch_issue = do_push || plan_fetch;
  assign fetch_node = do_push ? child_node : plan_node_r;
  assign fetch_plan_sel = do_push ? child_plan : scan_plan;

  assign o_node_rd_en = fetch_issue;
  assign o_node_rd_addr = node_word(fetch_node);
  assign o_edge_rd_en = {NUM_EDGE_BANKS{fetch_issue}};
  assign o_edge_rd_addr = fetch_plan_sel.word;

  // Visited marks: the child as it is pushed, a root as its walk starts. A root that pushes at once
  // is marked in the next cycle without a push, which comes before the walk ends.
  logic  root_mark_r;
  node_t root_mark_node_r;
  logic  root_mark;

  assign root_mark = (tree_start || root_mark_r) && !do_push;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      root_mark_r <= 1'b0;
    end else if (tree_start && do_push) begin
      root_mark_r <= 1'b1;
    end else if (root_mark) begin
      root_mark_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tree_start) root_mark_node_r <= fetch_node_r;
  end

  always_comb begin
    node_entry_t mark;
    node_t marked;
    mark = '0;
    mark.visited = 1'b1;
    marked = do_push ? child_node : root_mark_r ? root_mark_node_r : fetch_node_r;
    o_node_wr_en = do_push || root_mark;
    o_node_wr_addr = node_word(marked);
    o_node_wr_data = marked[0] ? {mark, ENTRY_W'(0)} : {ENTRY_W'(0), mark};
    o_node_wr_mask = o_node_wr_data;
  end

  assign o_touched_rd_en   = list_read;
  assign o_touched_rd_addr = scan_index_r[TOUCHED_W-1:0];

  // The stack grows up from frame 0 and the held-back path grows down from the last frame. The RAM
  // output is always the frame under the top. A push writes the frame being read, so the pushed
  // frame is kept aside for the next cycle.
  always_comb begin
    stack_rd_en = 1'b0;
    stack_rd_index = FRAME_INDEX_W'(sp_nxt - 1'b1);
    if (replay_start || replay_r) begin
      stack_rd_index = replay_start ? '1 : replay_index_r - 1'b1;
      stack_rd_en = replay_start ? (path_count_r != '0) :
          (replay_step && !replay_end && (replay_left_r != SP_W'(1)));
    end else begin
      stack_rd_en = walk_go && (sp_nxt != '0);
    end
  end

  assign stack_wr_en = do_push || path_pop;
  assign stack_wr_index = do_push ? FRAME_INDEX_W'(sp_r) : ~FRAME_INDEX_W'(path_count_r);
  assign stack_wr_frame = do_push ? push_frame : '{
          pdir: top_pdir_r,
          mask: '0,
          parity: step_parity
      };
  assign stack_wr_data = STACK_WIDTH'(stack_wr_frame) << (stack_wr_index[FRAME_SLOT_W-1:0] * FRAME_W);
  assign stack_wr_mask = STACK_WIDTH'({FRAME_W{1'b1}}) << (stack_wr_index[FRAME_SLOT_W-1:0] * FRAME_W);

  rk_sram_1r1w #(
      .DEPTH(STACK_WORDS),
      .WIDTH(STACK_WIDTH)
  ) u_stack (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (stack_rd_en),
      .i_rd_addr(stack_rd_index[FRAME_SLOT_W+:STACK_ADDR_W]),
      .o_rd_data(stack_rd_data),
      .i_wr_en  (stack_wr_en),
      .i_wr_addr(stack_wr_index[FRAME_SLOT_W+:STACK_ADDR_W]),
      .i_wr_data(stack_wr_data),
      .i_wr_mask(stack_wr_mask)
  );

  // SEQUENCE
  logic header_push;
  status_e start_status;
  logic finish_push;

  assign header_push  = (state_r == ST_IDLE) && i_start;
  assign start_status = i_job.discard ? STATUS_DISCARDED : i_status;
  assign finish_push  = (state_r == ST_FINISH) && out_room;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      case (state_r)
        ST_IDLE: begin
          if (i_start)
            state_r <= (start_status == STATUS_OK) && (i_touched_count != '0) ? ST_SCAN : ST_FINISH;
        end
        ST_SCAN: begin
          if (scan_empty) state_r <= ST_FINISH;
        end
        ST_FINISH: begin
          if (finish_push) state_r <= ST_DRAIN;
        end
        ST_DRAIN: begin
          if (o_done) state_r <= ST_IDLE;
        end
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_start) begin
      job_r <= i_job;
      status_r <= start_status;
      count_r <= i_touched_count;
    end
  end

  // Scan pipeline: touched list, then node and edge fetch, then the start decision. It holds still
  // while a tree is walked, and the touched-list output holds with it because nothing reads it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_index_r <= '0;
      list_valid_r <= 1'b0;
      plan_valid_r <= 1'b0;
    end else if (state_r == ST_IDLE) begin
      scan_index_r <= '0;
      list_valid_r <= 1'b0;
      plan_valid_r <= 1'b0;
    end else if (scan_go && !tree_start) begin
      if (list_read) scan_index_r <= scan_index_r + 1'b1;
      list_valid_r <= list_read;

      // The boundary node is never walked, even if it was listed as touched.
      plan_valid_r <= list_valid_r && (i_touched_rd_data != BOUNDARY_NODE);
    end
  end

  always_ff @(posedge i_clk) begin
    if (scan_go && !tree_start && list_valid_r) plan_node_r <= i_touched_rd_data;
  end

  // Fetch tracking. A stalled or starting step issues no read, so the RAM outputs hold their data.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_valid_r <= 1'b0;
      fetch_walk_r  <= 1'b0;
    end else if (fetch_issue) begin
      fetch_valid_r <= 1'b1;
      fetch_walk_r  <= do_push;
    end else if (walk_go || scan_arrival) begin
      fetch_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_issue) begin
      fetch_node_r <= fetch_node;
      fetch_bank_r <= fetch_plan_sel.bank;
      fetch_slot_r <= fetch_plan_sel.slot;
    end
  end

  // Walk and replay control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_r <= 1'b0;
      sp_r <= '0;
      bypass_r <= 1'b0;
      exit_found_r <= 1'b0;
      path_count_r <= '0;
      replay_r <= 1'b0;
    end else if (replay_r) begin
      if (replay_end) begin
        replay_r <= 1'b0;
        walk_r <= 1'b0;
        exit_found_r <= 1'b0;
        path_count_r <= '0;
      end
    end else if (walk_go) begin
      sp_r <= sp_nxt;
      bypass_r <= do_push;
      if (tree_start) walk_r <= 1'b1;
      if (exit_here) exit_found_r <= 1'b1;
      if (path_pop) path_count_r <= path_count_r + 1'b1;
      if (root_pop) begin
        walk_r   <= replay_start;
        replay_r <= replay_start;
      end
      if (last_leaf_pop) begin
        walk_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_go && exit_here) begin
      exit_node_r <= top_node_r;
      exit_dir_r  <= lowest_dir(arrival_exits);
    end
    if (walk_go) begin
      if (exit_here) path_low_r <= path_pop ? sp_r : sp_r + 1'b1;
      else if (path_pop) path_low_r <= path_low_r - 1'b1;
    end
  end

  // Every scan fetch loads the top registers, so that a tree can start on its arrival.
  always_ff @(posedge i_clk) begin
    if (plan_fetch) begin
      top_node_r <= plan_node_r;
      top_pdir_r <= NO_DIR;
    end else if (replay_start) begin
      top_node_r <= exit_found_r ? exit_node_r : top_node_r;
      top_pdir_r <= exit_found_r ? exit_dir_r : lowest_dir(arrival_exits);
      top_parity_r <= step_parity;
      tree_parity_r <= step_parity;
      replay_first_r <= 1'b1;
      replay_left_r <= path_count_r;
      replay_index_r <= '1;
    end else if (replay_step && !replay_end) begin
      top_node_r <= replay_first_r ? top_node_r : parent_node;
      top_pdir_r <= under_frame.pdir;
      top_parity_r <= under_frame.parity ^ tree_parity_r;
      replay_first_r <= 1'b0;
      replay_left_r <= replay_left_r - 1'b1;
      replay_index_r <= replay_index_r - 1'b1;
    end else if (do_push) begin
      top_node_r <= child_node;
      top_pdir_r <= opposite(push_dir);
      bypass_frame_r <= push_frame;
    end else if (do_pop && !root_pop) begin
      top_node_r   <= parent_node;
      top_pdir_r   <= under_frame.pdir;
      top_mask_r   <= under_frame.mask;
      top_parity_r <= under_frame.parity ^ step_parity;
    end
    if (stack_rd_en) under_slot_r <= stack_rd_index[FRAME_SLOT_W-1:0];
  end

  // OUTPUT QUEUES
  rk_peel_output #(
      .TYPE(TYPE)
  ) u_output (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_job         (job_r),
      .i_status      (status_r),
      .i_header_push (header_push),
      .i_finish_push (finish_push),
      .i_edge_parity (edge_parity),
      .i_top_node    (top_node_r),
      .i_top_pdir    (top_pdir_r),
      .o_room        (out_room),
      .o_empty       (out_empty),
      .o_commit_valid(o_commit_valid),
      .i_commit_ready(i_commit_ready),
      .o_commit      (o_commit),
      .o_cut_valid   (o_cut_valid),
      .i_cut_ready   (i_cut_ready),
      .o_cut         (o_cut)
  );

  // OUTPUTS
  assign o_done = (state_r == ST_DRAIN) && out_empty;
  assign o_busy = (state_r != ST_IDLE);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (state_r == ST_IDLE));
  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);

  // Acyclic forest: a walk reaches every node once, through the edge it came by.
  a_walk_unvisited :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fresh && walk_r |-> !arrival_entry.visited);
  a_walk_member :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fresh && walk_r |-> arrival_entry.member);
  a_walk_parent_edge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fresh && walk_r && (top_pdir_r != NO_DIR) |-> arrival_tree[top_pdir_r]);
  a_one_exit_per_node :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exit_here |-> $onehot(arrival_exits));
  a_one_exit_per_tree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exit_here |-> !exit_found_r);
  a_stack_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stack_wr_en |-> (32'(sp_r) + 32'(path_count_r) < STACK_DEPTH));
  a_replay_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      replay_r |-> !(fresh || fetch_issue || stack_wr_en || tree_start));
  a_idle_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_busy |-> !(o_node_rd_en || o_node_wr_en || o_touched_rd_en || (o_edge_rd_en != '0)));
  a_status_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_SCAN) |-> status_r == STATUS_OK);
  a_tree_start_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tree_start |-> (sp_r == '0) && !exit_found_r && (path_count_r == '0) && !root_mark_r &&
      (top_node_r == fetch_node_r) && (top_pdir_r == NO_DIR));
  a_root_marked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) root_mark_r |-> walk_r);
  a_child_real :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) do_push |-> child_node != BOUNDARY_NODE);
`endif

endmodule
