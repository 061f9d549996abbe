// Cover points of the test plan on internal signals, bound into the RTL.

// UNION-FIND TRACKER
module rk_uf_tracker_cover
  import rk_pkg::*;
  import rk_lattice_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      i_merge_valid,
    input logic      o_merge_ready,
    input node_t     i_merge_x,
    input node_t     i_merge_y,
    input edge_loc_t i_merge_edge,
    input logic      o_union_valid,
    input node_t     root_x_r,
    input node_t     root_y_r,
    input logic      boundary_x,
    input logic      boundary_y
);
  logic  accept;
  logic  last_valid_r;
  node_t last_x_r;
  node_t last_y_r;
  logic  erased_edge;

  assign accept = i_merge_valid && o_merge_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_valid_r <= 1'b0;
    end else if (accept) begin
      last_valid_r <= 1'b1;
      last_x_r <= i_merge_x;
      last_y_r <= i_merge_y;
    end
  end

  // The tracker does not know its lane, so an edge erased in either lane counts.
  always_comb begin
    erased_edge = 1'b0;
    for (int lane = 0; lane < NUM_TYPES; lane++) begin
      if (rk_cover_pkg::erased_edges[lane].exists(i_merge_edge)) erased_edge = 1'b1;
    end
  end

  // One frontier node reaches the boundary and another cluster in the same growth step.
  c_boundary_and_merge_same_step :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && last_valid_r && (i_merge_x == last_x_r) &&
      ((i_merge_y == BOUNDARY_NODE) != (last_y_r == BOUNDARY_NODE)));

  c_merge_through_erased_edge :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && (i_merge_y != BOUNDARY_NODE) && erased_edge);

  c_dr11_union :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_union_valid);

endmodule

// PREDECODER
module rk_predecoder_cover
  import rk_pkg::*;
  import rk_lattice_pkg::*;
#(
    parameter stype_e TYPE = TYPE_X
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input dist_mask_t i_wt_uniform,
    input logic       o_eng_job_valid,
    input logic       i_eng_job_ready,
    input logic       o_eng_load_valid,
    input logic       i_eng_load_ready,
    input load_t      o_eng_load,
    input logic       o_order_valid,
    input logic       i_order_ready,
    input pre_order_t o_order
);
  logic uniform;
  int   dist_class;

  // Erased space edges of the job that the engine takes
  always @(posedge i_clk) begin
    if (!i_rst_n || (o_eng_job_valid && i_eng_job_ready)) begin
      rk_cover_pkg::erased_edges[TYPE].delete();
    end else if (o_eng_load_valid && i_eng_load_ready && (o_eng_load.kind == LOAD_ERASURE)) begin
      rk_cover_pkg::erased_edges[TYPE][space_edge_loc(o_eng_load.t, o_eng_load.a, o_eng_load.b)] =
          1'b1;
    end
  end

  assign dist_class = int'(o_order.job.distance >> 1) - 1;
  assign uniform = (dist_class >= 0) && (dist_class < NUM_DIST_CLASSES) && i_wt_uniform[dist_class];

  c_r2_6_unequal_weights_escalate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_order_valid && i_order_ready && o_order.engine && o_order.job.predecoder_en &&
      !o_order.job.discard && !uniform);

  c_job_resolved_without_engine :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_order_valid && i_order_ready && !o_order.engine && !o_order.job.discard);

endmodule

// PREDECODER ISOLATION ARRAY
module rk_predecoder_array_cover
  import rk_pkg::*;
(
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_overflow,
    input logic                insert,
    input logic                retire,
    input logic                overflow_hit,
    input logic                resolved,
    input logic                pair_first,
    input logic                pair_second,
    input logic                single,
    input logic                edge_cut,
    input logic [         1:0] nearby,
    input logic                adjacent,
    input logic                later,
    input logic                erased,
    input logic                boundary,
    input dir_e                boundary_dir,
    input logic [         1:0] partner_nearby,
    input logic                partner_erased,
    input logic [NUM_DIRS-1:0] fresh_boundary
);
  logic leave;

  assign leave = retire && !i_overflow;

  // Resolved
  c_pre_pair :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) leave && pair_first);

  c_pre_pair_second :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) leave && pair_second);

  // The array records a time pair's edge when the upper end leaves, so the cut toggle of a pair
  // comes with pair_second and never with pair_first.
  c_pre_pair_across_commit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) leave && pair_second && edge_cut);

  c_pre_single_space_boundary :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      leave && single && (boundary_dir >= DIR_PP));

  c_pre_single_top_boundary :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      leave && single && (boundary_dir == DIR_UP));

  c_pre_single_bottom_boundary :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      leave && single && (boundary_dir == DIR_DOWN));

  c_dr4_two_boundary_edges :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) insert && ($countones(
      fresh_boundary
  ) >= 2));

  // Escalated
  c_pre_escalate_crowded :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) leave && (nearby == 2'd2));

  c_dr1_escalate_partner_not_adjacent :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) leave && (nearby == 2'd1) && !adjacent);

  c_pre_escalate_partner_crowded :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      leave && (nearby == 2'd1) && adjacent && later && (partner_nearby == 2'd2));

  c_r3_2_escalate_erasure :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      leave && !resolved && (erased || ((nearby == 2'd1) && partner_erased)));

  c_pre_escalate_interior_single :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      leave && (nearby == 2'd0) && !erased && !boundary);

  c_pre_escalate_after_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) retire && i_overflow);

  c_pre_array_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) overflow_hit);

endmodule

// DECODE LANE
module rk_decode_lane_cover
  import rk_pkg::*;
(
    input logic              i_clk,
    input logic              i_pre_en,
    input logic              i_peel_en,
    input logic              i_rst_n,
    input logic              i_job_valid,
    input logic              o_job_ready,
    input job_t              i_job,
    input logic              i_load_valid,
    input logic              o_load_ready,
    input load_t             i_load,
    input logic              o_commit_valid,
    input logic              i_commit_ready,
    input logic              o_cut_valid,
    input logic              i_cut_ready,
    input cut_t              o_cut,
    input logic              o_budget_run,
    input logic              i_overrun,
    input logic              o_commit_start
);
  localparam int STAB_SLOTS = 1 << (2 * RC_W);

  job_t                  job_r;
  logic                  load_take;
  logic [STAB_SLOTS-1:0] last_commit_round_r;  // defects of round C-1 by stabilizer
  logic                  straddle;
  logic                  open_bottom_defect;
  logic [           3:0] held_r;  // jobs taken whose commit has not started

  assign load_take = i_load_valid && o_load_ready && (i_load.kind == LOAD_DEFECT);
  assign straddle = load_take && (i_load.t == job_r.commit_len) &&
      last_commit_round_r[{i_load.a, i_load.b}];
  assign open_bottom_defect = load_take && job_r.bottom_open && (i_load.t == '0);

  // The lane gates its clocks inside, so the points sample i_clk under the unit's enable.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else if (i_pre_en) begin
      held_r <= held_r + 4'(i_job_valid && o_job_ready) - 4'(o_commit_start);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_commit_round_r <= '0;
    end else if (i_pre_en) begin
      if (i_job_valid && o_job_ready) begin
        job_r <= i_job;
        last_commit_round_r <= '0;
      end else if (load_take && (i_load.t + 1'b1 == job_r.commit_len)) begin
        last_commit_round_r[{i_load.a, i_load.b}] <= 1'b1;
      end
    end
  end

  c_pair_straddles_commit_boundary :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pre_en && straddle);

  c_time_chain_crosses_cut :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_peel_en && o_cut_valid && i_cut_ready && (o_cut.kind == CUT_TOGGLE));

  c_r2_1_open_bottom_defect :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pre_en && open_bottom_defect);

  c_dr9_commit_stalled_budget_stopped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_peel_en && o_commit_valid && !i_commit_ready && !o_budget_run);

  c_r3_1_engine_runs_while_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pre_en && o_budget_run && (held_r >= 4'd3));

  c_lane_overrun :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pre_en && i_overrun);

endmodule

// WINDOW COMMIT
module rk_window_commit_cover
  import rk_pkg::*;
(
    input logic                                      i_clk,
    input logic                                      i_rst_n,
    input logic   [  NUM_TYPES-1:0]                  i_start_valid,
    input patch_t [  NUM_TYPES-1:0]                  i_start_patch,
    input logic   [  NUM_TYPES-1:0][NUM_PATCHES-1:0] o_blocked,
    input logic   [NUM_PATCHES-1:0]                  i_resync,
    input logic   [  NUM_TYPES-1:0]                  o_fold_start,
    input logic   [NUM_PATCHES-1:0]                  o_resync_req
);
  logic gap_meets_wait;

  always_comb begin
    gap_meets_wait = 1'b0;
    for (int patch = 0; patch < NUM_PATCHES; patch++) begin
      for (int lane = 0; lane < NUM_TYPES; lane++) begin
        if (i_resync[patch] && (o_blocked[lane][patch] ||
            (i_start_valid[lane] && (i_start_patch[lane] == patch_t'(patch))))) begin
          gap_meets_wait = 1'b1;
        end
      end
    end
  end

  c_dr6_resync_while_window_waits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) gap_meets_wait);

  c_dr8_fold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |o_fold_start);

  c_r2_2_second_failure_resync :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |o_resync_req);

endmodule

// TOP
module rk_scd_top_cover
  import rk_pkg::*;
(
    input logic                                       i_clk,
    input logic                                       i_rst_n,
    input logic         [  NUM_UNITS-1:0]             unit_en,
    input stat_events_t                               events,
    input logic                                       wcmd_valid,
    input logic                                       wcmd_ready_raw,
    input wcmd_t                                      wcmd,
    input logic                                       wcmd_error,
    input logic                                       seal_valid,
    input logic                                       seal_ready_raw,
    input patch_t                                     seal_patch,
    input patch_cfg_t   [NUM_PATCHES-1:0]             active_cfg,
    input logic         [NUM_PATCHES-1:0]             stream_idle,
    input logic         [  NUM_TYPES-1:0][       7:0] waiting,  // listed for the budget
    input logic                                       close_pending,  // on its way to the list
    input logic         [  NUM_TYPES-1:0]             engine_listed,
    input logic         [  NUM_TYPES-1:0]             job_start,
    input logic         [  NUM_TYPES-1:0]             budget_run,
    input logic         [  NUM_TYPES-1:0]             overrun,
    input logic         [  NUM_TYPES-1:0][TIME_W-1:0] budget,
    input logic                                       lresp_valid
);
  patch_cfg_t [NUM_PATCHES-1:0] active_cfg_r;
  logic [NUM_TYPES-1:0][TIME_W:0] engine_cycles_r;
  logic in_flight;
  logic distance_in_flight;
  logic distance_idle;
  logic mode_in_stream;
  logic three_queued;
  logic budget_extended;

  always_ff @(posedge i_clk) begin
    active_cfg_r <= active_cfg;
    for (int lane = 0; lane < NUM_TYPES; lane++) begin
      if (!i_rst_n || job_start[lane]) begin
        engine_cycles_r[lane] <= '0;
      end else if (budget_run[lane]) begin
        engine_cycles_r[lane] <= engine_cycles_r[lane] + 1'b1;
      end
    end
  end

  always_comb begin
    in_flight = close_pending;
    three_queued = 1'b0;
    budget_extended = 1'b0;
    for (int lane = 0; lane < NUM_TYPES; lane++) begin
      in_flight |= waiting[lane] != '0;
      three_queued |= (int'(waiting[lane]) - int'(engine_listed[lane])) >= 3;
      budget_extended |= budget_run[lane] && !overrun[lane] &&
          (engine_cycles_r[lane] > (TIME_W + 1)'(budget[lane]));
    end
    distance_in_flight = 1'b0;
    distance_idle = 1'b0;
    mode_in_stream = 1'b0;
    for (int patch = 0; patch < NUM_PATCHES; patch++) begin
      if (active_cfg[patch].distance != active_cfg_r[patch].distance) begin
        distance_in_flight |= in_flight;
        distance_idle |= stream_idle[patch];
      end
      if (active_cfg[patch].single_round != active_cfg_r[patch].single_round) begin
        mode_in_stream |= !stream_idle[patch];
      end
    end
  end

  // Configuration
  c_distance_change_window_in_flight :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) distance_in_flight);

  c_r2_5_distance_of_idle_patch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) distance_idle);

  c_dr3_mode_change_in_stream :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) mode_in_stream);

  c_host_write_at_window_close :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      unit_en[UNIT_WEIGHT] && wcmd_valid && wcmd_ready_raw && seal_valid && seal_ready_raw &&
      (wcmd.patch == seal_patch));

  // Budget and queueing
  c_dr12_three_windows_queued :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) three_queued);

  c_r2_3_budget_from_deadline :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) budget_extended);

  // Counter events, overflows first
  c_event_dropped_packet :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) events.dropped_packet);

  c_dr7_event_ring_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) events.ring_overflow);

  c_event_lost_rounds :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) events.lost_rounds);

  c_event_overrun_x :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) events.overrun_x);

  c_event_overrun_z :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) events.overrun_z);

  c_event_failed_window :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) events.failed_window);

  c_event_late_window :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) events.late_window);

  c_event_escalation_x :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) events.escalation_x);

  c_event_escalation_z :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) events.escalation_z);

  c_event_weight_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) wcmd_error && unit_en[UNIT_WEIGHT]);

  c_event_logical_response :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) lresp_valid);

endmodule

// BINDINGS
bind rk_uf_tracker rk_uf_tracker_cover u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_merge_valid(i_merge_valid),
    .o_merge_ready(o_merge_ready),
    .i_merge_x    (i_merge_x),
    .i_merge_y    (i_merge_y),
    .i_merge_edge (i_merge_edge),
    .o_union_valid(o_union_valid),
    .root_x_r     (root_x_r),
    .root_y_r     (root_y_r),
    .boundary_x   (cluster_x_r.boundary),
    .boundary_y   (cluster_y_r.boundary)
);

bind rk_predecoder rk_predecoder_cover #(
    .TYPE(TYPE)
) u_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_wt_uniform    (i_wt_uniform),
    .o_eng_job_valid (o_eng_job_valid),
    .i_eng_job_ready (i_eng_job_ready),
    .o_eng_load_valid(o_eng_load_valid),
    .i_eng_load_ready(i_eng_load_ready),
    .o_eng_load      (o_eng_load),
    .o_order_valid   (o_order_valid),
    .i_order_ready   (i_order_ready),
    .o_order         (o_order)
);

bind rk_predecoder_array rk_predecoder_array_cover u_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_overflow    (i_overflow),
    .insert        (insert),
    .retire        (retire),
    .overflow_hit  (overflow_hit),
    .resolved      (resolved),
    .pair_first    (pair_first),
    .pair_second   (pair_second),
    .single        (single),
    .edge_cut      (edge_cut),
    .nearby        (oldest.nearby),
    .adjacent      (oldest.adjacent),
    .later         (oldest.later),
    .erased        (oldest.erased),
    .boundary      (oldest.boundary),
    .boundary_dir  (oldest.boundary_dir),
    .partner_nearby(partner_nearby),
    .partner_erased(partner_erased),
    .fresh_boundary(fresh_boundary)
);

bind rk_decode_lane rk_decode_lane_cover u_cover (
    .i_clk         (i_clk),
    .i_pre_en      (i_pre_en),
    .i_peel_en     (i_peel_en),
    .i_rst_n       (i_rst_n),
    .i_job_valid   (i_job_valid),
    .o_job_ready   (o_job_ready),
    .i_job         (i_job),
    .i_load_valid  (i_load_valid),
    .o_load_ready  (o_load_ready),
    .i_load        (i_load),
    .o_commit_valid(o_commit_valid),
    .i_commit_ready(i_commit_ready),
    .o_cut_valid   (o_cut_valid),
    .i_cut_ready   (i_cut_ready),
    .o_cut         (o_cut),
    .o_budget_run  (o_budget_run),
    .i_overrun     (i_overrun),
    .o_commit_start(o_commit_start)
);

bind rk_window_commit rk_window_commit_cover u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_start_valid(i_start_valid),
    .i_start_patch(i_start_patch),
    .o_blocked    (o_blocked),
    .i_resync     (i_resync),
    .o_fold_start (o_fold_start),
    .o_resync_req (o_resync_req)
);

bind rk_scd_top rk_scd_top_cover u_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .unit_en       (unit_en),
    .events        (events),
    .wcmd_valid    (wcmd_valid),
    .wcmd_ready_raw(wcmd_ready_raw),
    .wcmd          (wcmd),
    .wcmd_error    (wcmd_error),
    .seal_valid    (seal_valid),
    .seal_ready_raw(seal_ready_raw),
    .seal_patch    (seal_patch),
    .active_cfg    (active_cfg),
    .stream_idle   (stream_idle),
    .waiting       ({8'(u_power.used_r[1]), 8'(u_power.used_r[0])}),
    .close_pending (stamp_valid),
    .engine_listed ({|u_power.engine_r[1], |u_power.engine_r[0]}),
    .job_start     (job_start),
    .budget_run    (budget_run),
    .overrun       (overrun),
    .budget        (budget),
    .lresp_valid   (lresp_valid)
);
