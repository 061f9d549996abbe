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
  localparam int FUSION_DEPTH = 512;
  localparam int SCRUB_W = NODE_WORD_W;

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

  // FRONTIER LISTS
  logic sel_r;  // frontier list that holds F(k)
  logic step_sel;  // list of the pass that would start now
  logic step_ready;
  status_e step_status;
  logic [FRONT_COUNT_W-1:0] step_count;
  logic [2*NODE_W-1:0] front_rd_data;
  logic [COUNT_W-1:0] touched_count;
  logic front_overflow;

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
      .i_count        (step_count),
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
      .i_front_rd_data(front_rd_data),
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

  // LOAD
  logic  loading;
  logic  load_drop;
  logic  load_in_valid;
  logic  load_in_ready;
  logic  load_take;
  logic  load_defect;
  logic  load_erasure;
  logic  load_end;
  load_t load_in;
  node_t load_node;
  node_t load_end_a;
  node_t load_end_b;

  rk_engine_load #(
      .TYPE(TYPE)
  ) u_load (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (state_r == S_START),
      .i_distance  (job_r.distance),
      .i_load_valid(i_load_valid),
      .o_load_ready(o_load_ready),
      .i_load      (i_load),
      .o_valid     (load_in_valid),
      .i_ready     (load_in_ready),
      .o_load      (load_in),
      .o_node      (load_node),
      .o_end_a     (load_end_a),
      .o_end_b     (load_end_b)
  );

  assign load_drop = job_r.discard || overrun_r;

  assign loading   = (state_r == S_LOAD);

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
  logic fuse_idle;
  logic clear_done;

  assign fuse_idle = !req_valid_r && tracker_idle && (overrun_r || fusion_empty);

  // Frontier and touched appends
  rk_engine_front #(
      .FRONT_DEPTH (FRONT_DEPTH),
      .FRONT_ADDR_W(FRONT_ADDR_W)
  ) u_front (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (o_job_start),
      .i_loading        (loading),
      .i_sel            (sel_r),
      .i_step_sel       (step_sel),
      .i_grow_start     (grow_start),
      .i_load_defect    (load_defect),
      .i_load_node      (load_node),
      .i_fresh_valid    (fresh_valid),
      .i_fresh_node     (fresh_node),
      .i_fresh_root     (fresh_root),
      .i_next_valid     (next_valid),
      .i_next_node      (next_node),
      .i_next_root      (next_root),
      .o_overflow       (front_overflow),
      .i_rd_en          (grow_front_rd_en),
      .i_rd_addr        (grow_front_rd_addr),
      .o_rd_data        (front_rd_data),
      .o_step_count     (step_count),
      .o_touched_wr_en  (o_touched_wr_en),
      .o_touched_wr_addr(o_touched_wr_addr),
      .o_touched_wr_data(o_touched_wr_data),
      .o_touched_count  (touched_count)
  );

  assign o_touched_count = touched_count;
  assign overflow = front_overflow || (fusion_valid && fusion_full);
  assign overrun_set = o_budget_run && !job_r.discard && !overrun_r && (i_overrun || overflow);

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
      (active_count != '0) && (step_count != '0);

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
      peel_start_r <= 1'b0;
      status_r <= STATUS_OK;
    end else begin
      peel_start_r <= 1'b0;

      if (overrun_set) begin
        overrun_r <= 1'b1;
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
          state_r <= S_LOAD;
        end

        S_LOAD: begin
          if (grow_start) begin
            state_r <= S_GROW;
          end else if (load_end) begin
            state_r <= S_STEP;
          end
        end

        S_STEP: begin
          if (grow_start) begin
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
            sel_r   <= !sel_r;
            state_r <= S_GROW;
          end else if (fuse_idle) begin
            status_r <= step_status;
            peel_start_r <= 1'b1;
            state_r <= S_COMMIT;
          end
        end

        S_COMMIT: begin
          if (i_peel_done) begin
            state_r <= CLEAR_BY_LANE ? S_IDLE : S_CLEAR;
          end
        end

        S_CLEAR: begin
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

  // MEMORY PORTS
  rk_engine_ports #(
      .TYPE(TYPE)
  ) u_ports (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_scrub            (state_r == S_SCRUB),
      .i_grow             (state_r == S_GROW),
      .i_tree_write       ((state_r == S_LOAD) || (state_r == S_FUSE)),
      .i_commit           (state_r == S_COMMIT),
      .i_clear            (state_r == S_CLEAR),
      .i_clear_start      ((state_r == S_COMMIT) && i_peel_done),
      .i_scrub_index      (scrub_idx_r),
      .i_touched_count    (touched_count),
      .o_clear_done       (clear_done),
      .i_uf_rd_en         (uf_rd_en),
      .i_uf_rd_addr       (uf_rd_addr),
      .i_uf_wr_en         (uf_wr_en),
      .i_uf_wr_addr       (uf_wr_addr),
      .i_uf_wr_data       (uf_wr_data),
      .i_uf_wr_mask       (uf_wr_mask),
      .i_grow_node_rd_en  (grow_node_rd_en),
      .i_grow_node_rd_addr(grow_node_rd_addr),
      .i_grow_edge_rd_en  (grow_edge_rd_en),
      .i_grow_edge_rd_addr(grow_edge_rd_addr),
      .i_grow_edge_wr_en  (grow_edge_wr_en),
      .i_grow_edge_wr_addr(grow_edge_wr_addr),
      .i_grow_edge_wr_data(grow_edge_wr_data),
      .i_grow_edge_wr_mask(grow_edge_wr_mask),
      .i_tree_valid       (tree_valid),
      .i_tree_edge        (tree_edge),
      .i_req_take         (req_take),
      .i_req_erasure      (req_erasure_r),
      .i_req_edge         (req_edge_r),
      .o_node_rd_en       (o_node_rd_en),
      .o_node_rd_addr     (o_node_rd_addr),
      .o_node_wr_en       (o_node_wr_en),
      .o_node_wr_addr     (o_node_wr_addr),
      .o_node_wr_data     (o_node_wr_data),
      .o_node_wr_mask     (o_node_wr_mask),
      .o_edge_rd_en       (o_edge_rd_en),
      .o_edge_rd_addr     (o_edge_rd_addr),
      .o_edge_wr_en       (o_edge_wr_en),
      .o_edge_wr_addr     (o_edge_wr_addr),
      .o_edge_wr_data     (o_edge_wr_data),
      .o_edge_wr_mask     (o_edge_wr_mask),
      .o_touched_rd_en    (o_touched_rd_en),
      .o_touched_rd_addr  (o_touched_rd_addr),
      .i_touched_rd_data  (i_touched_rd_data)
  );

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
  a_peel_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_peel_done |-> state_r == S_COMMIT);
  a_overflow_noticed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      overflow && o_budget_run && !job_r.discard |-> overrun_r || overrun_set);
  a_one_append :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {load_defect, fresh_valid, next_valid}
  ));
  a_erasure_in_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_take && req_erasure_r |=> state_r == S_LOAD);
  a_frontier_not_stuck :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_ready && !overrun_r && !job_r.discard && active_count != '0 |->
      step_count != '0);
  a_ready_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ready |=> o_ready);
  a_one_overrun_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ev_overrun |-> !$past(o_ev_overrun));
`endif

endmodule
