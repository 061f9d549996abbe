// Lane sequencer with weighted growth from a frontier list, load, fuse through the tracker and clear.
module rk_cluster_engine
  import rk_pkg::*;
  import rk_lattice_pkg::*;
#(
    parameter stype_e TYPE = TYPE_X,
    parameter bit CLEAR_BY_LANE = 1'b0  // i_peel_done also reports the clear
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    // Jobs and window contents
    input  logic                                          i_job_valid,
    output logic                                          o_job_ready,
    input  job_t                                          i_job,
    input  logic                                          i_load_valid,
    output logic                                          o_load_ready,
    input  load_t                                         i_load,
    // Weight table
    output logic                                          o_wt_rd_en,
    output logic    [     WT_ADDR_W-1:0]                  o_wt_rd_addr,
    input  logic    [    RAM_DATA_W-1:0]                  i_wt_rd_data,
    // Node RAM
    output logic                                          o_node_rd_en,
    output logic    [   NODE_WORD_W-1:0]                  o_node_rd_addr,
    input  logic    [    RAM_DATA_W-1:0]                  i_node_rd_data,
    output logic                                          o_node_wr_en,
    output logic    [   NODE_WORD_W-1:0]                  o_node_wr_addr,
    output logic    [    RAM_DATA_W-1:0]                  o_node_wr_data,
    output logic    [    RAM_DATA_W-1:0]                  o_node_wr_mask,
    // Edge banks
    output logic    [NUM_EDGE_BANKS-1:0]                  o_edge_rd_en,
    output logic    [NUM_EDGE_BANKS-1:0][EDGE_WORD_W-1:0] o_edge_rd_addr,
    input  logic    [NUM_EDGE_BANKS-1:0][ RAM_DATA_W-1:0] i_edge_rd_data,
    output logic    [NUM_EDGE_BANKS-1:0]                  o_edge_wr_en,
    output logic    [NUM_EDGE_BANKS-1:0][EDGE_WORD_W-1:0] o_edge_wr_addr,
    output logic    [NUM_EDGE_BANKS-1:0][ RAM_DATA_W-1:0] o_edge_wr_data,
    output logic    [NUM_EDGE_BANKS-1:0][ RAM_DATA_W-1:0] o_edge_wr_mask,
    // Touched list
    output logic                                          o_touched_wr_en,
    output logic    [     TOUCHED_W-1:0]                  o_touched_wr_addr,
    output node_t                                         o_touched_wr_data,
    output logic                                          o_touched_rd_en,
    output logic    [     TOUCHED_W-1:0]                  o_touched_rd_addr,
    input  node_t                                         i_touched_rd_data,
    output logic    [       COUNT_W-1:0]                  o_touched_count,
    // Peeler hand-off
    output logic                                          o_peel_start,
    output job_t                                          o_peel_job,
    output status_e                                       o_peel_status,
    input  logic                                          i_peel_done,
    output logic                                          o_peel_active,
    // Budget
    output logic                                          o_job_start,
    output logic                                          o_budget_run,
    input  logic                                          i_overrun,
    // Status
    output logic                                          o_ready,
    output logic                                          o_ev_escalation,
    output logic                                          o_ev_overrun,
    output logic                                          o_busy
);

  localparam int FRONT_DEPTH = 1024;
  localparam int FRONT_ADDR_W = $clog2(FRONT_DEPTH);
  localparam int FRONT_COUNT_W = FRONT_ADDR_W + 1;
  localparam int FRONT_ENTRY_W = 2 * NODE_W;  // {node, root hint}
  localparam int FUSION_DEPTH = 512;
  localparam int ENTRY_BITS = $bits(node_entry_t);
  localparam int SLOT_BITS = $bits(edge_slot_t);
  localparam int SCRUB_W = NODE_WORD_W;
  localparam int EDGE_WORDS = 1 << EDGE_WORD_W;
  localparam logic [WEIGHT_W-1:0] ERASED_GROWTH = '1;  // full against any table weight
  localparam int LOAD_DEPTH = 2;
  localparam int LOAD_COUNT_W = $clog2(LOAD_DEPTH + 1);

  typedef enum logic [3:0] {
    S_SCRUB,
    S_IDLE,
    S_START,
    S_LOAD,
    S_STEP,
    S_GROW,
    S_FUSE,
    S_COMMIT,
    S_CLEAR
  } state_e;

  state_e state_r;
  job_t job_r;
  logic overrun_r;

  // LISTS
  logic sel_r;  // frontier list that holds F(k)
  logic step_sel;  // list of the pass that would start now
  logic step_ready;
  status_e step_status;
  logic [1:0][FRONT_COUNT_W-1:0] front_count_r;
  logic [COUNT_W-1:0] touched_count_r;
  logic append_sel;

  logic [1:0] front_rd_en;
  logic [1:0][FRONT_ADDR_W-1:0] front_rd_addr;
  logic [1:0][FRONT_ENTRY_W-1:0] front_rd_data;
  logic [1:0] front_wr_en;
  logic [FRONT_ADDR_W-1:0] front_wr_addr;
  logic [FRONT_ENTRY_W-1:0] front_wr_data;


  for (genvar k = 0; k < 2; k++) begin : g_front
    rk_sram_1r1w #(
        .DEPTH(FRONT_DEPTH),
        .WIDTH(FRONT_ENTRY_W)
    ) u_front (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_rd_en  (front_rd_en[k]),
        .i_rd_addr(front_rd_addr[k]),
        .o_rd_data(front_rd_data[k]),
        .i_wr_en  (front_wr_en[k]),
        .i_wr_addr(front_wr_addr),
        .i_wr_data(front_wr_data),
        .i_wr_mask('1)
    );
  end

  // TRACKER
  logic tracker_init;
  logic create_valid;
  logic create_ready;
  node_t create_node;
  logic req_valid_r;
  node_t req_x_r;
  node_t req_y_r;
  edge_loc_t req_edge_r;
  logic req_erasure_r;
  logic req_ready;
  logic req_take;
  logic fresh_valid;
  node_t fresh_node;
  node_t fresh_root;
  logic tree_valid;
  edge_loc_t tree_edge;
  logic union_valid;
  node_t union_loser;
  node_t union_winner;
  logic uf_rd_en;
  logic [NODE_WORD_W-1:0] uf_rd_addr;
  logic uf_wr_en;
  logic [NODE_WORD_W-1:0] uf_wr_addr;
  logic [RAM_DATA_W-1:0] uf_wr_data;
  logic [RAM_DATA_W-1:0] uf_wr_mask;
  logic [COUNT_W-1:0] active_count;
  logic tracker_idle;

  rk_uf_tracker u_tracker (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_init        (tracker_init),
      .i_create_valid(create_valid),
      .o_create_ready(create_ready),
      .i_create_node (create_node),
      .i_merge_valid (req_valid_r),
      .o_merge_ready (req_ready),
      .i_merge_x     (req_x_r),
      .i_merge_y     (req_y_r),
      .i_merge_edge  (req_edge_r),
      .o_fresh_valid (fresh_valid),
      .o_fresh_node  (fresh_node),
      .o_fresh_root  (fresh_root),
      .o_tree_valid  (tree_valid),
      .o_tree_edge   (tree_edge),
      .o_union_valid (union_valid),
      .o_union_loser (union_loser),
      .o_union_winner(union_winner),
      .o_node_rd_en  (uf_rd_en),
      .o_node_rd_addr(uf_rd_addr),
      .i_node_rd_data(i_node_rd_data),
      .o_node_wr_en  (uf_wr_en),
      .o_node_wr_addr(uf_wr_addr),
      .o_node_wr_data(uf_wr_data),
      .o_node_wr_mask(uf_wr_mask),
      .o_active_count(active_count),
      .o_idle        (tracker_idle)
  );

  assign req_take = req_valid_r && req_ready;

  // GROWTH
  logic grow_start;
  logic grow_done;
  logic grow_front_rd_en;
  logic [FRONT_ADDR_W-1:0] grow_front_rd_addr;
  logic next_valid;
  node_t next_node;
  node_t next_root;
  logic fusion_valid;
  node_t fusion_node;
  dir_mask_t fusion_mask;
  logic grow_node_rd_en;
  logic [NODE_WORD_W-1:0] grow_node_rd_addr;
  logic [NUM_EDGE_BANKS-1:0] grow_edge_rd_en;
  logic [NUM_EDGE_BANKS-1:0][EDGE_WORD_W-1:0] grow_edge_rd_addr;
  logic [NUM_EDGE_BANKS-1:0] grow_edge_wr_en;
  logic [NUM_EDGE_BANKS-1:0][EDGE_WORD_W-1:0] grow_edge_wr_addr;
  logic [NUM_EDGE_BANKS-1:0][RAM_DATA_W-1:0] grow_edge_wr_data;
  logic [NUM_EDGE_BANKS-1:0][RAM_DATA_W-1:0] grow_edge_wr_mask;

  rk_engine_grow #(
      .TYPE       (TYPE),
      .LIST_ADDR_W(FRONT_ADDR_W)
  ) u_grow (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (o_job_start),
      .i_start        (grow_start),
      .i_count        (front_count_r[step_sel]),
      .i_stop         (overrun_r),
      .o_done         (grow_done),
      .i_union_valid  (union_valid),
      .i_union_loser  (union_loser),
      .i_union_winner (union_winner),
      .i_patch        (job_r.patch),
      .i_distance     (job_r.distance),
      .i_length       (job_r.length),
      .i_single_round (job_r.single_round),
      .i_top_open     (job_r.top_open),
      .i_bottom_open  (job_r.bottom_open),
      .o_front_rd_en  (grow_front_rd_en),
      .o_front_rd_addr(grow_front_rd_addr),
      .i_front_rd_data(front_rd_data[sel_r]),
      .o_next_valid   (next_valid),
      .o_next_node    (next_node),
      .o_next_root    (next_root),
      .o_fusion_valid (fusion_valid),
      .o_fusion_node  (fusion_node),
      .o_fusion_mask  (fusion_mask),
      .o_node_rd_en   (grow_node_rd_en),
      .o_node_rd_addr (grow_node_rd_addr),
      .i_node_rd_data (i_node_rd_data),
      .o_wt_rd_en     (o_wt_rd_en),
      .o_wt_rd_addr   (o_wt_rd_addr),
      .i_wt_rd_data   (i_wt_rd_data),
      .o_edge_rd_en   (grow_edge_rd_en),
      .o_edge_rd_addr (grow_edge_rd_addr),
      .i_edge_rd_data (i_edge_rd_data),
      .o_edge_wr_en   (grow_edge_wr_en),
      .o_edge_wr_addr (grow_edge_wr_addr),
      .o_edge_wr_data (grow_edge_wr_data),
      .o_edge_wr_mask (grow_edge_wr_mask)
  );

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      front_rd_en[k]   = grow_front_rd_en && ((grow_start ? step_sel : sel_r) == 1'(k));
      front_rd_addr[k] = grow_front_rd_addr;
    end
  end

  // LOAD QUEUE
  // The port ready is made of the queue count and a flag that is open from the first load cycle
  // until LOAD_END is taken, so that it comes from flops.
  logic load_open_r;
  logic load_push_ready;
  logic load_in_valid;
  logic load_in_ready;
  load_t load_in;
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
      .o_pop_valid (load_in_valid),
      .i_pop_ready (load_in_ready),
      .o_pop_data  (load_in),
      .o_count     (load_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_open_r <= 1'b0;
    end else if (state_r == S_START) begin
      load_open_r <= 1'b1;
    end else if (i_load_valid && o_load_ready && (i_load.kind == LOAD_END)) begin
      load_open_r <= 1'b0;
    end
  end

  // LOAD
  logic loading;
  logic load_drop;
  logic load_take;
  logic load_defect;
  logic load_erasure;
  logic load_end;
  node_t load_node;
  qubit_edge_t load_qubit;
  node_t load_end_a;
  node_t load_end_b;
  logic unused_load_dirs;

  assign load_drop = job_r.discard || overrun_r;
  assign load_node = {load_in.t, load_in.a, load_in.b[JJ_W-1:0]};
  assign load_qubit = qubit_edge(TYPE, load_in.a, load_in.b);
  assign unused_load_dirs = ^{load_qubit.a_dir, load_qubit.b_dir};
  assign load_end_a = plaq_exists(
      TYPE, job_r.distance, load_qubit.ai, load_qubit.aj
  ) ? {load_in.t, stab_of(
      load_qubit.ai, load_qubit.aj
  )} : BOUNDARY_NODE;
  assign load_end_b = plaq_exists(
      TYPE, job_r.distance, load_qubit.bi, load_qubit.bj
  ) ? {load_in.t, stab_of(
      load_qubit.bi, load_qubit.bj
  )} : BOUNDARY_NODE;

  assign loading = (state_r == S_LOAD);

  always_comb begin
    load_in_ready = 1'b0;
    if (loading) begin
      case (load_in.kind)
        LOAD_DEFECT: load_in_ready = load_drop || (create_ready && !req_valid_r);
        LOAD_ERASURE: load_in_ready = load_drop || !req_valid_r;
        default: load_in_ready = !req_valid_r && tracker_idle;
      endcase
    end
  end

  assign load_take = load_in_valid && load_in_ready;
  assign load_defect = load_take && (load_in.kind == LOAD_DEFECT) && !load_drop;
  assign load_erasure = load_take && (load_in.kind == LOAD_ERASURE) && !load_drop;
  assign load_end = load_take && (load_in.kind == LOAD_END);
  assign create_valid = load_defect;
  assign create_node = load_node;

  // FUSION LIST
  logic  fusion_clear;
  logic  fusion_full;
  logic  fusion_empty;
  logic  fusion_fetch;
  logic  fuse_run;
  logic  req_free;
  logic  gen;
  node_t walk_node;
  dir_e  walk_dir;

  assign fusion_clear = o_job_start || grow_start || (state_r == S_STEP);
  assign fusion_fetch = ((state_r == S_GROW) || (state_r == S_FUSE)) && !overrun_r;
  assign fuse_run = (state_r == S_FUSE) && !overrun_r;
  assign req_free = !req_valid_r || req_take;

  rk_engine_fusion #(
      .DEPTH(FUSION_DEPTH)
  ) u_fusion (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (fusion_clear),
      .i_push_valid(fusion_valid),
      .i_push_node (fusion_node),
      .i_push_mask (fusion_mask),
      .o_full      (fusion_full),
      .i_fetch     (fusion_fetch),
      .i_run       (fuse_run),
      .i_req_free  (req_free),
      .o_gen       (gen),
      .o_node      (walk_node),
      .o_dir       (walk_dir),
      .o_empty     (fusion_empty)
  );

  function automatic node_t neighbour(input node_t n, input dir_e dir);
    logic [T_W-1:0] t;
    t = n[NODE_W-1-:T_W];
    case (dir)
      DIR_UP:   return (32'(t) == 32'(job_r.length) - 1) ? BOUNDARY_NODE : n + NODE_W'(1 << STAB_W);
      DIR_DOWN: return (t == '0) ? BOUNDARY_NODE : n - NODE_W'(1 << STAB_W);
      default:  return diag_neighbour(TYPE, job_r.distance, n, dir);
    endcase
  endfunction

  // SEQUENCER
  logic [SCRUB_W:0] scrub_idx_r;
  logic ready_r;
  logic peel_start_r;
  status_e status_r;
  logic overrun_set;
  logic overflow;
  logic front_full;
  logic fuse_idle;
  logic [COUNT_W-1:0] clear_idx_r;
  logic clear_data_valid_r;
  logic clear_node_valid_r;
  node_t clear_node_r;
  logic clear_done;

  assign append_sel = loading ? sel_r : !sel_r;
  assign front_full = front_count_r[append_sel] == FRONT_COUNT_W'(FRONT_DEPTH);
  assign fuse_idle = !req_valid_r && tracker_idle && (overrun_r || fusion_empty);
  assign clear_done = (clear_idx_r == touched_count_r) && !clear_data_valid_r &&
      !clear_node_valid_r;

  // Frontier and touched appends
  logic  touch;
  node_t touch_node;
  logic  front_push;
  node_t front_push_node;
  node_t front_push_root;

  always_comb begin
    touch = 1'b0;
    touch_node = fresh_node;
    front_push = 1'b0;
    front_push_node = fresh_node;
    front_push_root = fresh_root;
    if (load_defect) begin
      touch = 1'b1;
      touch_node = load_node;
      front_push = 1'b1;
      front_push_node = load_node;
      front_push_root = load_node;
    end else if (fresh_valid) begin
      touch = 1'b1;
      front_push = 1'b1;
    end else if (next_valid) begin
      front_push = 1'b1;
      front_push_node = next_node;
      front_push_root = next_root;
    end
  end

  assign overflow = (front_push && front_full) || (fusion_valid && fusion_full);
  assign overrun_set = o_budget_run && !job_r.discard && !overrun_r && (i_overrun || overflow);

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      front_wr_en[k] = front_push && !front_full && (append_sel == 1'(k));
    end
  end
  assign front_wr_addr = front_count_r[append_sel][FRONT_ADDR_W-1:0];
  assign front_wr_data = {front_push_node, front_push_root};

  assign o_touched_wr_en = touch;
  assign o_touched_wr_addr = touched_count_r[TOUCHED_W-1:0];
  assign o_touched_wr_data = touch_node;
  assign o_touched_count = touched_count_r;

  // State machine
  // A job is taken in S_IDLE and started in S_START one cycle later, so that the start pulse and
  // the close time reach the budget logic from flops.
  assign o_job_ready = (state_r == S_IDLE);
  assign o_job_start = (state_r == S_START);
  assign tracker_init = o_job_start;
  assign o_budget_run = (state_r == S_LOAD) || (state_r == S_STEP) || (state_r == S_GROW) ||
      (state_r == S_FUSE);
  // A pass may start straight from the end of the load or of a fuse, and the commit straight from
  // the end of a fuse, without a step cycle.
  assign step_sel = (state_r == S_FUSE) ? !sel_r : sel_r;
  assign step_ready = (state_r == S_STEP) || (loading && load_end) ||
      ((state_r == S_FUSE) && fuse_idle);
  assign grow_start = step_ready && !overrun_r && !overrun_set && !job_r.discard &&
      (active_count != '0) && (front_count_r[step_sel] != '0);

  always_comb begin
    if (job_r.discard) begin
      step_status = STATUS_DISCARDED;
    end else if (overrun_r || overrun_set || (active_count != '0)) begin
      step_status = STATUS_FAILED;
    end else begin
      step_status = STATUS_OK;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_SCRUB;
      scrub_idx_r <= '0;
      ready_r <= 1'b0;
      overrun_r <= 1'b0;
      sel_r <= 1'b0;
      front_count_r <= '0;
      touched_count_r <= '0;
      peel_start_r <= 1'b0;
      status_r <= STATUS_OK;
      clear_idx_r <= '0;
    end else begin
      peel_start_r <= 1'b0;

      if (overrun_set) begin
        overrun_r <= 1'b1;
      end
      if (front_wr_en[0]) begin
        front_count_r[0] <= front_count_r[0] + 1'b1;
      end
      if (front_wr_en[1]) begin
        front_count_r[1] <= front_count_r[1] + 1'b1;
      end
      if (touch) begin
        touched_count_r <= touched_count_r + 1'b1;
      end

      case (state_r)
        S_SCRUB: begin
          scrub_idx_r <= scrub_idx_r + 1'b1;
          if (scrub_idx_r == (SCRUB_W + 1)'((1 << SCRUB_W) - 1)) begin
            ready_r <= 1'b1;
            state_r <= S_IDLE;
          end
        end

        S_IDLE: begin
          if (i_job_valid) begin
            state_r <= S_START;
          end
        end

        S_START: begin
          overrun_r <= 1'b0;
          sel_r <= 1'b0;
          front_count_r <= '0;
          touched_count_r <= '0;
          state_r <= S_LOAD;
        end

        S_LOAD: begin
          if (grow_start) begin
            front_count_r[!sel_r] <= '0;
            state_r <= S_GROW;
          end else if (load_end) begin
            state_r <= S_STEP;
          end
        end

        S_STEP: begin
          if (grow_start) begin
            front_count_r[!sel_r] <= '0;
            state_r <= S_GROW;
          end else begin
            status_r <= step_status;
            peel_start_r <= 1'b1;
            state_r <= S_COMMIT;
          end
        end

        S_GROW: begin
          if (grow_done) begin
            state_r <= S_FUSE;
          end
        end

        S_FUSE: begin
          if (grow_start) begin
            sel_r <= !sel_r;
            front_count_r[sel_r] <= '0;
            state_r <= S_GROW;
          end else if (fuse_idle) begin
            status_r <= step_status;
            peel_start_r <= 1'b1;
            state_r <= S_COMMIT;
          end
        end

        S_COMMIT: begin
          if (i_peel_done) begin
            clear_idx_r <= '0;
            state_r <= CLEAR_BY_LANE ? S_IDLE : S_CLEAR;
          end
        end

        S_CLEAR: begin
          if (o_touched_rd_en) begin
            clear_idx_r <= clear_idx_r + 1'b1;
          end
          if (clear_done) begin
            state_r <= S_IDLE;
          end
        end

        default: state_r <= S_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_job_valid && o_job_ready) begin
      job_r <= i_job;
    end
  end

  // Merge request register, fed by erasures at load and by the fusion walk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else begin
      if (load_erasure || gen) begin
        req_valid_r <= 1'b1;
      end else if (req_take) begin
        req_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_erasure) begin
      req_x_r <= load_end_a;
      req_y_r <= load_end_b;
      req_edge_r <= space_edge_loc(load_in.t, load_in.a, load_in.b);
      req_erasure_r <= 1'b1;
    end else if (gen) begin
      req_x_r <= walk_node;
      req_y_r <= neighbour(walk_node, walk_dir);
      req_edge_r <= node_edge_loc(TYPE, walk_node, walk_dir);
      req_erasure_r <= 1'b0;
    end
  end

  // CLEAR
  assign o_touched_rd_en   = (state_r == S_CLEAR) && (clear_idx_r != touched_count_r);
  assign o_touched_rd_addr = clear_idx_r[TOUCHED_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_data_valid_r <= 1'b0;
      clear_node_valid_r <= 1'b0;
    end else begin
      clear_data_valid_r <= o_touched_rd_en;
      clear_node_valid_r <= clear_data_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (clear_data_valid_r) begin
      clear_node_r <= i_touched_rd_data;
    end
  end

  // NODE RAM PORTS
  always_comb begin
    o_node_rd_en   = 1'b0;
    o_node_rd_addr = uf_rd_addr;
    o_node_wr_en   = uf_wr_en;
    o_node_wr_addr = uf_wr_addr;
    o_node_wr_data = uf_wr_data;
    o_node_wr_mask = uf_wr_mask;
    if (state_r == S_GROW) begin
      o_node_rd_en   = grow_node_rd_en;
      o_node_rd_addr = grow_node_rd_addr;
    end else if (state_r != S_COMMIT) begin
      o_node_rd_en = uf_rd_en;
    end
    if (state_r == S_SCRUB) begin
      o_node_wr_en   = 1'b1;
      o_node_wr_addr = scrub_idx_r[SCRUB_W-1:0];
      o_node_wr_data = '0;
      o_node_wr_mask = '1;
    end else if (state_r == S_CLEAR) begin
      o_node_wr_en = clear_node_valid_r;
      o_node_wr_addr = node_word(clear_node_r);
      o_node_wr_data = '0;
      o_node_wr_mask = clear_node_r[0] ? {ENTRY_BITS'('1), ENTRY_BITS'(0)} :
          {ENTRY_BITS'(0), ENTRY_BITS'('1)};
    end else if (state_r == S_COMMIT) begin
      o_node_wr_en = 1'b0;
    end
  end

  // EDGE BANK PORTS
  // An erased edge is written in the cycle after its request is taken, because the tracker may mark
  // a tree edge in the cycle that takes it.
  logic erasure_growth;
  edge_loc_t erasure_loc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      erasure_growth <= 1'b0;
    end else begin
      erasure_growth <= req_take && req_erasure_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_take) begin
      erasure_loc_r <= req_edge_r;
    end
  end

  always_comb begin
    edge_loc_t loc;
    loc = '0;
    o_edge_rd_en = '0;
    o_edge_rd_addr = grow_edge_rd_addr;
    o_edge_wr_en = '0;
    o_edge_wr_addr = grow_edge_wr_addr;
    o_edge_wr_data = grow_edge_wr_data;
    o_edge_wr_mask = grow_edge_wr_mask;
    case (state_r)
      S_SCRUB: begin
        for (int b = 0; b < NUM_EDGE_BANKS; b++) begin
          o_edge_wr_en[b]   = (scrub_idx_r < (SCRUB_W + 1)'(EDGE_WORDS));
          o_edge_wr_addr[b] = scrub_idx_r[EDGE_WORD_W-1:0];
          o_edge_wr_data[b] = '0;
          o_edge_wr_mask[b] = '1;
        end
      end

      S_GROW: begin
        o_edge_rd_en = grow_edge_rd_en;
        o_edge_wr_en = grow_edge_wr_en;
      end

      S_CLEAR: begin
        for (int d = 0; d < NUM_DIRS; d++) begin
          loc = node_edge_loc(TYPE, clear_node_r, dir_e'(d));
          o_edge_wr_en[loc.bank] = clear_node_valid_r;
          o_edge_wr_addr[loc.bank] = edge_word(loc.addr);
          o_edge_wr_data[loc.bank] = '0;
          o_edge_wr_mask[loc.bank] = RAM_DATA_W'({SLOT_BITS{1'b1}}) <<
              (SLOT_BITS * edge_slot(loc.addr));
        end
      end

      S_LOAD, S_FUSE: begin
        if (tree_valid) begin
          loc = tree_edge;
          o_edge_wr_en[loc.bank] = 1'b1;
          o_edge_wr_addr[loc.bank] = edge_word(loc.addr);
          o_edge_wr_data[loc.bank] = RAM_DATA_W'(1 << WEIGHT_W) <<
              (SLOT_BITS * edge_slot(loc.addr));
          o_edge_wr_mask[loc.bank] = RAM_DATA_W'(1 << WEIGHT_W) <<
              (SLOT_BITS * edge_slot(loc.addr));
        end else if (erasure_growth) begin
          loc = erasure_loc_r;
          o_edge_wr_en[loc.bank] = 1'b1;
          o_edge_wr_addr[loc.bank] = edge_word(loc.addr);
          o_edge_wr_data[loc.bank] = RAM_DATA_W'(ERASED_GROWTH) <<
              (SLOT_BITS * edge_slot(loc.addr));
          o_edge_wr_mask[loc.bank] = RAM_DATA_W'({WEIGHT_W{1'b1}}) <<
              (SLOT_BITS * edge_slot(loc.addr));
        end
      end

      default: ;
    endcase
  end

  // OUTPUTS
  assign o_peel_start = peel_start_r;
  assign o_peel_job = job_r;
  assign o_peel_status = status_r;
  assign o_peel_active = (state_r == S_COMMIT);
  assign o_ready = ready_r;
  assign o_busy = (state_r != S_IDLE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ev_escalation <= 1'b0;
      o_ev_overrun <= 1'b0;
    end else begin
      o_ev_escalation <= load_take && (load_in.kind == LOAD_DEFECT) && !job_r.discard;
      o_ev_overrun <= overrun_set;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic seen_erasure_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || o_job_start) begin
      seen_erasure_r <= 1'b0;
    end else if (load_take && (load_in.kind == LOAD_ERASURE)) begin
      seen_erasure_r <= 1'b1;
    end
  end

  a_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job_valid && !o_job_ready |=> i_job_valid && $stable(
      i_job
  ));
  a_load_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_valid && !o_load_ready |=> i_load_valid && $stable(
      i_load
  ));
  a_defects_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_take && (load_in.kind == LOAD_DEFECT) |-> !seen_erasure_r);
  a_erased_qubit_exists :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_erasure |-> qubit_exists(
      job_r.distance, {load_in.a, load_in.b}
  ));
  a_defect_node_exists :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_defect |-> stab_exists(
      TYPE, job_r.distance, load_node[STAB_W-1:0]
  ) && (32'(load_in.t) < 32'(job_r.length)));
  a_load_in_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_in_valid |-> state_r == S_LOAD);
  a_load_closed_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_start |-> !load_open_r && (load_count == '0));
  a_peel_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_peel_done |-> state_r == S_COMMIT);
  a_overflow_noticed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      overflow && o_budget_run && !job_r.discard |-> overrun_r || overrun_set);
  a_one_append :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {load_defect, fresh_valid, next_valid}
  ));
  a_tree_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(tree_valid && erasure_growth));
  a_erasure_in_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) erasure_growth |-> state_r == S_LOAD);
  a_frontier_not_stuck :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_ready && !overrun_r && !job_r.discard && active_count != '0 |->
      front_count_r[step_sel] != '0);
  a_touched_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) touched_count_r <= COUNT_W'(NUM_NODES));
  a_ready_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ready |=> o_ready);
  a_one_overrun_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ev_overrun |-> !$past(o_ev_overrun));
`endif

endmodule
