// Rockledge-SCD top: syndrome front end, window manager, two decode lanes, Pauli frame and host block.
module rk_scd_top
  import rk_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // Syndrome stream
    input  logic                   i_syn_tvalid,
    output logic                   o_syn_tready,
    input  logic [ SYN_DATA_W-1:0] i_syn_tdata,
    input  logic                   i_syn_tlast,
    input  logic [ SYN_USER_W-1:0] i_syn_tuser,
    // Frame update stream
    output logic                   o_frm_tvalid,
    input  logic                   i_frm_tready,
    output logic [ FRM_DATA_W-1:0] o_frm_tdata,
    output logic                   o_frm_tlast,
    // AXI4-Lite
    input  logic                   i_axil_awvalid,
    output logic                   o_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic [            2:0] i_axil_awprot,
    input  logic                   i_axil_wvalid,
    output logic                   o_axil_wready,
    input  logic [AXIL_DATA_W-1:0] i_axil_wdata,
    input  logic [            3:0] i_axil_wstrb,
    output logic                   o_axil_bvalid,
    input  logic                   i_axil_bready,
    output logic [            1:0] o_axil_bresp,
    input  logic                   i_axil_arvalid,
    output logic                   o_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    input  logic [            2:0] i_axil_arprot,
    output logic                   o_axil_rvalid,
    input  logic                   i_axil_rready,
    output logic [AXIL_DATA_W-1:0] o_axil_rdata,
    output logic [            1:0] o_axil_rresp,
    output logic                   o_irq
);

  // CLOCKS AND ENABLES
  // The decode lanes gate their own clocks, so only the units placed here have a gate in the top.
  logic [NUM_UNITS-1:0] unit_en;
  logic [NUM_UNITS-1:0] unit_busy;
  logic [NUM_UNITS-1:0] unit_wake;
  logic ingress_clk;
  logic compressor_clk;
  logic window_clk;
  logic frame_clk;
  logic weight_clk;

  rk_clock_gate u_ingress_gate (
      .i_clk    (i_clk),
      .i_en     (unit_en[UNIT_INGRESS]),
      .i_test_en(1'b0),
      .o_clk    (ingress_clk)
  );

  rk_clock_gate u_compressor_gate (
      .i_clk    (i_clk),
      .i_en     (unit_en[UNIT_COMPRESSOR]),
      .i_test_en(1'b0),
      .o_clk    (compressor_clk)
  );

  rk_clock_gate u_window_gate (
      .i_clk    (i_clk),
      .i_en     (unit_en[UNIT_WINDOW]),
      .i_test_en(1'b0),
      .o_clk    (window_clk)
  );

  rk_clock_gate u_frame_gate (
      .i_clk    (i_clk),
      .i_en     (unit_en[UNIT_FRAME]),
      .i_test_en(1'b0),
      .o_clk    (frame_clk)
  );

  rk_clock_gate u_weight_gate (
      .i_clk    (i_clk),
      .i_en     (unit_en[UNIT_WEIGHT]),
      .i_test_en(1'b0),
      .o_clk    (weight_clk)
  );

  // CONFIGURATION
  patch_cfg_t [NUM_PATCHES-1:0] active_cfg;
  patch_cfg_t [NUM_PATCHES-1:0] pending_cfg;
  logic [NUM_PATCHES-1:0] cfg_structural;
  logic [NUM_PATCHES-1:0] cfg_hold;
  logic [NUM_PATCHES-1:0] basis_taken;
  logic [NUM_PATCHES-1:0] ingress_idle;
  logic [NUM_PATCHES-1:0] stream_idle;
  logic [NUM_PATCHES-1:0] round_taken;
  logic [NUM_PATCHES-1:0] cfg_waiting;
  logic [NUM_PATCHES-1:0] passed_ahead;
  stamp_t now;

  // INGRESS
  logic syn_tready_raw;
  logic det_valid;
  logic det_ready_raw;
  det_beat_t det_beat;
  logic ev_dropped;
  logic [6:0] ev_outside_bits;

  rk_ingress u_ingress (
      .i_clk            (ingress_clk),
      .i_rst_n          (i_rst_n),
      .i_syn_tvalid     (i_syn_tvalid),
      .o_syn_tready     (syn_tready_raw),
      .i_syn_tdata      (i_syn_tdata),
      .i_syn_tlast      (i_syn_tlast),
      .i_syn_tuser      (i_syn_tuser),
      .i_active_cfg     (active_cfg),
      .i_now            (now),
      .i_cfg_change     (cfg_hold),
      .i_round_taken    (round_taken & {NUM_PATCHES{unit_en[UNIT_WINDOW]}}),
      .o_patch_idle     (ingress_idle),
      .o_basis_taken    (basis_taken),
      .o_passed_ahead   (passed_ahead),
      .o_det_valid      (det_valid),
      .i_det_ready      (det_ready_raw && unit_en[UNIT_COMPRESSOR]),
      .o_det_beat       (det_beat),
      .o_ev_dropped     (ev_dropped),
      .o_ev_outside_bits(ev_outside_bits),
      .o_busy           (unit_busy[UNIT_INGRESS])
  );

  assign o_syn_tready = syn_tready_raw && unit_en[UNIT_INGRESS] && i_rst_n;

  // DEFECT COMPRESSOR
  logic evt_valid;
  logic evt_ready_raw;
  evt_t evt;
  logic ev_defect_x;
  logic ev_defect_z;

  rk_defect_compressor u_compressor (
      .i_clk        (compressor_clk),
      .i_rst_n      (i_rst_n),
      .i_det_valid  (det_valid),
      .o_det_ready  (det_ready_raw),
      .i_det_beat   (det_beat),
      .o_evt_valid  (evt_valid),
      .i_evt_ready  (evt_ready_raw && unit_en[UNIT_WINDOW]),
      .o_evt        (evt),
      .o_ev_defect_x(ev_defect_x),
      .o_ev_defect_z(ev_defect_z),
      .o_busy       (unit_busy[UNIT_COMPRESSOR])
  );

  // WINDOW MANAGER
  logic seal_valid;
  logic seal_ready_raw;
  patch_t seal_patch;
  seq_t seal_seq;
  logic [NUM_TYPES-1:0] job_valid;
  logic [NUM_TYPES-1:0] job_ready_raw;
  job_t [NUM_TYPES-1:0] job;
  logic [NUM_TYPES-1:0] load_valid;
  logic [NUM_TYPES-1:0] load_ready_raw;
  load_t [NUM_TYPES-1:0] load;
  logic [NUM_TYPES-1:0] cut_valid;
  logic [NUM_TYPES-1:0] cut_ready_raw;
  cut_t [NUM_TYPES-1:0] cut;
  logic stamp_valid;
  window_id_t stamp_id;
  stamp_t stamp_time;
  logic ev_ring_overflow;
  logic ev_window_dropped;
  logic ev_lost;
  round_t ev_lost_count;

  rk_window_manager u_window (
      .i_clk             (window_clk),
      .i_rst_n           (i_rst_n),
      .i_evt_valid       (evt_valid),
      .o_evt_ready       (evt_ready_raw),
      .i_evt             (evt),
      .i_active_cfg      (active_cfg),
      .i_pending_cfg     (pending_cfg),
      .i_cfg_structural  (cfg_structural),
      .i_passed_ahead    (passed_ahead),
      .o_seal_valid      (seal_valid),
      .i_seal_ready      (seal_ready_raw && unit_en[UNIT_WEIGHT]),
      .o_seal_patch      (seal_patch),
      .o_seal_seq        (seal_seq),
      .o_stream_idle     (stream_idle),
      .o_round_taken     (round_taken),
      .o_job_valid       (job_valid),
      .i_job_ready       (job_ready_raw & unit_en[UNIT_PRE_Z:UNIT_PRE_X]),
      .o_job             (job),
      .o_load_valid      (load_valid),
      .i_load_ready      (load_ready_raw & unit_en[UNIT_PRE_Z:UNIT_PRE_X]),
      .o_load            (load),
      .i_cut_valid       (cut_valid),
      .o_cut_ready       (cut_ready_raw),
      .i_cut             (cut),
      .o_stamp_valid     (stamp_valid),
      .o_stamp_id        (stamp_id),
      .o_stamp_time      (stamp_time),
      .o_ev_ring_overflow(ev_ring_overflow),
      .o_ev_dropped      (ev_window_dropped),
      .o_ev_lost         (ev_lost),
      .o_ev_lost_count   (ev_lost_count),
      .o_busy            (unit_busy[UNIT_WINDOW])
  );

  // DECODE LANES
  logic [NUM_TYPES-1:0] commit_valid;
  logic [NUM_TYPES-1:0] commit_ready_raw;
  commit_t [NUM_TYPES-1:0] commit;
  logic [NUM_TYPES-1:0] wt_rd_en;
  logic [NUM_TYPES-1:0][WT_ADDR_W-1:0] wt_rd_addr;
  logic [NUM_TYPES-1:0][RAM_DATA_W-1:0] wt_rd_data;
  logic [NUM_TYPES-1:0] apply_req;
  patch_t [NUM_TYPES-1:0] apply_patch;
  seq_t [NUM_TYPES-1:0] apply_seq;
  logic [NUM_TYPES-1:0] apply_done;
  dist_mask_t [NUM_TYPES-1:0] wt_uniform;
  logic [NUM_TYPES-1:0] job_start;
  window_id_t [NUM_TYPES-1:0] job_id;
  stamp_t [NUM_TYPES-1:0] job_close_time;
  logic [NUM_TYPES-1:0] budget_run;
  logic [NUM_TYPES-1:0][COUNT_W-1:0] touched;
  logic [NUM_TYPES-1:0] overrun;
  logic [NUM_TYPES-1:0] commit_start;
  window_id_t [NUM_TYPES-1:0] commit_id;
  logic [NUM_TYPES-1:0] lane_ready;
  logic [NUM_TYPES-1:0] ev_escalation;
  logic [NUM_TYPES-1:0] ev_overrun;
  logic [NUM_TYPES-1:0] engine_wake;
  logic [NUM_TYPES-1:0] peel_wake;

  for (genvar lane = 0; lane < NUM_TYPES; lane++) begin : g_lane
    localparam int PRE = int'(UNIT_PRE_X) + lane;
    localparam int ENGINE = int'(UNIT_ENGINE_X) + lane;
    localparam int PEEL = int'(UNIT_PEEL_X) + lane;

    rk_decode_lane #(
        .TYPE(stype_e'(lane))
    ) u_lane (
        .i_clk           (i_clk),
        .i_pre_en        (unit_en[PRE]),
        .i_engine_en     (unit_en[ENGINE]),
        .i_peel_en       (unit_en[PEEL]),
        .i_rst_n         (i_rst_n),
        .i_job_valid     (job_valid[lane]),
        .o_job_ready     (job_ready_raw[lane]),
        .i_job           (job[lane]),
        .i_load_valid    (load_valid[lane]),
        .o_load_ready    (load_ready_raw[lane]),
        .i_load          (load[lane]),
        .o_commit_valid  (commit_valid[lane]),
        .i_commit_ready  (commit_ready_raw[lane] && unit_en[UNIT_FRAME]),
        .o_commit        (commit[lane]),
        .o_cut_valid     (cut_valid[lane]),
        .i_cut_ready     (cut_ready_raw[lane] && unit_en[UNIT_WINDOW]),
        .o_cut           (cut[lane]),
        .o_wt_rd_en      (wt_rd_en[lane]),
        .o_wt_rd_addr    (wt_rd_addr[lane]),
        .i_wt_rd_data    (wt_rd_data[lane]),
        .o_wt_apply_req  (apply_req[lane]),
        .o_wt_apply_patch(apply_patch[lane]),
        .o_wt_apply_seq  (apply_seq[lane]),
        .i_wt_apply_done (apply_done[lane]),
        .i_wt_uniform    (wt_uniform[lane]),
        .o_job_start     (job_start[lane]),
        .o_job_id        (job_id[lane]),
        .o_job_close_time(job_close_time[lane]),
        .o_budget_run    (budget_run[lane]),
        .o_touched       (touched[lane]),
        .i_overrun       (overrun[lane]),
        .o_commit_start  (commit_start[lane]),
        .o_commit_id     (commit_id[lane]),
        .o_ready         (lane_ready[lane]),
        .o_ev_escalation (ev_escalation[lane]),
        .o_ev_overrun    (ev_overrun[lane]),
        .o_pre_busy      (unit_busy[PRE]),
        .o_engine_busy   (unit_busy[ENGINE]),
        .o_engine_wake   (engine_wake[lane]),
        .o_peel_busy     (unit_busy[PEEL]),
        .o_peel_wake     (peel_wake[lane])
    );
  end

  // PAULI FRAME
  logic frame_wake;
  logic clear_valid;
  logic clear_ready_raw;
  logic [NUM_PATCHES-1:0] clear_patches;
  logic lreq_valid;
  logic lreq_ready_raw;
  logical_req_t lreq;
  logic lresp_valid;
  logical_resp_t lresp;
  rk_regs_pkg::frame_addr_t frame_addr;
  logic [AXIL_DATA_W-1:0] frame_data;
  logic [TIME_W-1:0] deadline;
  logic [NUM_TYPES-1:0][TIME_W-1:0] budget;
  logic ev_failed_window;
  logic ev_committed_window;
  logic ev_late_window;
  logic ev_latency_valid;
  logic [TIME_W-1:0] ev_latency;

  logic frm_tvalid_raw;

  rk_pauli_frame u_frame (
      .i_clk                (frame_clk),
      .i_rst_n              (i_rst_n),
      .i_commit_valid       (commit_valid),
      .o_commit_ready       (commit_ready_raw),
      .i_commit             (commit),
      .o_frm_tvalid         (frm_tvalid_raw),
      .i_frm_tready         (i_frm_tready),
      .o_frm_tdata          (o_frm_tdata),
      .o_frm_tlast          (o_frm_tlast),
      .i_clear_valid        (clear_valid),
      .o_clear_ready        (clear_ready_raw),
      .i_clear_patches      (clear_patches),
      .i_lreq_valid         (lreq_valid),
      .o_lreq_ready         (lreq_ready_raw),
      .i_lreq               (lreq),
      .o_lresp_valid        (lresp_valid),
      .o_lresp              (lresp),
      .i_frame_rd_addr      (frame_addr),
      .o_frame_rd_data      (frame_data),
      .i_now                (now),
      .i_deadline           (deadline),
      .o_ev_failed_window   (ev_failed_window),
      .o_ev_committed_window(ev_committed_window),
      .o_ev_late_window     (ev_late_window),
      .o_ev_latency_valid   (ev_latency_valid),
      .o_ev_latency         (ev_latency),
      .o_busy               (unit_busy[UNIT_FRAME])
  );

  // WEIGHT TABLE AND PATCH CONFIGURATION

  logic  wcmd_valid;
  logic  wcmd_ready_raw;
  wcmd_t wcmd;
  logic  wcmd_done;
  logic  wcmd_error;

  rk_weight_config u_weight (
      .i_clk           (weight_clk),
      .i_rst_n         (i_rst_n),
      .i_wcmd_valid    (wcmd_valid),
      .o_wcmd_ready    (wcmd_ready_raw),
      .i_wcmd          (wcmd),
      .o_wcmd_done     (wcmd_done),
      .o_wcmd_error    (wcmd_error),
      .i_seal_valid    (seal_valid),
      .o_seal_ready    (seal_ready_raw),
      .i_seal_patch    (seal_patch),
      .i_seal_seq      (seal_seq),
      .i_patch_idle    (ingress_idle & stream_idle),
      .i_passed_ahead  (passed_ahead),
      .o_cfg_waiting   (cfg_waiting),
      .o_active_cfg    (active_cfg),
      .o_pending_cfg   (pending_cfg),
      .o_cfg_structural(cfg_structural),
      .o_cfg_hold      (cfg_hold),
      .i_basis_taken   (basis_taken & {NUM_PATCHES{unit_en[UNIT_INGRESS]}}),
      .i_wt_rd_en      (wt_rd_en),
      .i_wt_rd_addr    (wt_rd_addr),
      .o_wt_rd_data    (wt_rd_data),
      .i_apply_req     (apply_req),
      .i_apply_patch   (apply_patch),
      .i_apply_seq     (apply_seq),
      .o_apply_done    (apply_done),
      .o_wt_uniform    (wt_uniform),
      .o_busy          (unit_busy[UNIT_WEIGHT])
  );

  // HOST REGISTERS
  stat_events_t events;
  logic axil_awready_raw;
  logic axil_wready_raw;
  logic axil_arready_raw;
  logic axil_bvalid_raw;
  logic axil_rvalid_raw;
  logic irq_raw;

  rk_host_regs u_host (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_axil_awvalid (i_axil_awvalid),
      .o_axil_awready (axil_awready_raw),
      .i_axil_awaddr  (i_axil_awaddr),
      .i_axil_awprot  (i_axil_awprot),
      .i_axil_wvalid  (i_axil_wvalid),
      .o_axil_wready  (axil_wready_raw),
      .i_axil_wdata   (i_axil_wdata),
      .i_axil_wstrb   (i_axil_wstrb),
      .o_axil_bvalid  (axil_bvalid_raw),
      .i_axil_bready  (i_axil_bready),
      .o_axil_bresp   (o_axil_bresp),
      .i_axil_arvalid (i_axil_arvalid),
      .o_axil_arready (axil_arready_raw),
      .i_axil_araddr  (i_axil_araddr),
      .i_axil_arprot  (i_axil_arprot),
      .o_axil_rvalid  (axil_rvalid_raw),
      .i_axil_rready  (i_axil_rready),
      .o_axil_rdata   (o_axil_rdata),
      .o_axil_rresp   (o_axil_rresp),
      .o_irq          (irq_raw),
      .o_wcmd_valid   (wcmd_valid),
      .i_wcmd_ready   (wcmd_ready_raw && unit_en[UNIT_WEIGHT]),
      .o_wcmd         (wcmd),
      .i_wcmd_done    (wcmd_done && unit_en[UNIT_WEIGHT]),
      .i_wcmd_error   (wcmd_error),
      .i_active_cfg   (active_cfg),
      .i_pending_cfg  (pending_cfg),
      .o_budget       (budget),
      .o_deadline     (deadline),
      .o_frame_wake   (frame_wake),
      .o_clear_valid  (clear_valid),
      .i_clear_ready  (clear_ready_raw && unit_en[UNIT_FRAME]),
      .o_clear_patches(clear_patches),
      .o_lreq_valid   (lreq_valid),
      .i_lreq_ready   (lreq_ready_raw && unit_en[UNIT_FRAME]),
      .o_lreq         (lreq),
      .i_lresp_valid  (lresp_valid && unit_en[UNIT_FRAME]),
      .i_lresp        (lresp),
      .o_frame_addr   (frame_addr),
      .i_frame_data   (frame_data),
      .i_ready        (&lane_ready),
      .i_events       (events)
  );

  // The AXI4-Lite readies are low in every reset cycle, and the valids and the interrupt drop in the
  // first one, because the registers behind them clear only at its end. The gates take the block's
  // reset pin ahead of the units' reset trees.
  assign o_axil_awready = axil_awready_raw && i_rst_n;
  assign o_axil_wready = axil_wready_raw && i_rst_n;
  assign o_axil_arready = axil_arready_raw && i_rst_n;
  assign o_frm_tvalid = frm_tvalid_raw && i_rst_n;
  assign o_axil_bvalid = axil_bvalid_raw && i_rst_n;
  assign o_axil_rvalid = axil_rvalid_raw && i_rst_n;
  assign o_irq = irq_raw && i_rst_n;

  // Event pulses of a gated unit only count in cycles where its clock runs.
  always_comb begin
    events = '0;
    events.defect_x = ev_defect_x && unit_en[UNIT_COMPRESSOR];
    events.defect_z = ev_defect_z && unit_en[UNIT_COMPRESSOR];
    events.escalation_x = ev_escalation[TYPE_X] && unit_en[UNIT_ENGINE_X];
    events.escalation_z = ev_escalation[TYPE_Z] && unit_en[UNIT_ENGINE_Z];
    events.overrun_x = ev_overrun[TYPE_X] && unit_en[UNIT_ENGINE_X];
    events.overrun_z = ev_overrun[TYPE_Z] && unit_en[UNIT_ENGINE_Z];
    events.failed_window = ev_failed_window && unit_en[UNIT_FRAME];
    events.lost_rounds = ev_lost && unit_en[UNIT_WINDOW];
    events.lost_count = ev_lost_count;
    events.dropped_packet = 2'(ev_dropped && unit_en[UNIT_INGRESS]) +
        2'(ev_window_dropped && unit_en[UNIT_WINDOW]);
    events.ring_overflow = ev_ring_overflow && unit_en[UNIT_WINDOW];
    events.late_window = ev_late_window && unit_en[UNIT_FRAME];
    events.committed_window = ev_committed_window && unit_en[UNIT_FRAME];
    events.engine_on_x = unit_en[UNIT_ENGINE_X];
    events.engine_on_z = unit_en[UNIT_ENGINE_Z];
    events.outside_bits = unit_en[UNIT_INGRESS] ? ev_outside_bits : '0;
    events.latency_valid = ev_latency_valid && unit_en[UNIT_FRAME];
    events.latency = ev_latency;
  end

  // POWER AND DEADLINES
  always_comb begin
    unit_wake = '0;
    unit_wake[UNIT_INGRESS] = i_syn_tvalid;
    unit_wake[UNIT_COMPRESSOR] = det_valid;
    unit_wake[UNIT_WINDOW] = evt_valid || (|cut_valid);
    unit_wake[UNIT_PRE_X] = job_valid[TYPE_X] || load_valid[TYPE_X];
    unit_wake[UNIT_PRE_Z] = job_valid[TYPE_Z] || load_valid[TYPE_Z];
    unit_wake[UNIT_ENGINE_X] = engine_wake[TYPE_X];
    unit_wake[UNIT_ENGINE_Z] = engine_wake[TYPE_Z];
    unit_wake[UNIT_PEEL_X] = peel_wake[TYPE_X];
    unit_wake[UNIT_PEEL_Z] = peel_wake[TYPE_Z];
    unit_wake[UNIT_FRAME] = (|commit_valid) || frame_wake || clear_valid || lreq_valid;
    unit_wake[UNIT_WEIGHT] = wcmd_valid || seal_valid || (|apply_req) ||
        unit_busy[UNIT_ENGINE_X] || unit_busy[UNIT_ENGINE_Z] ||
        (|(ingress_idle & stream_idle & cfg_waiting));
  end

  // A window waits for the budget from the cycle after the job list insert of its close to the
  // merge's commit start. At most LIST_DEPTH wait in the job list, one is on offer and one per patch
  // is held in the lane, so the stamp list never fills.
  rk_power_ctrl #(
      .STAMP_DEPTH(rk_window_pkg::LIST_DEPTH + 1 + NUM_PATCHES)
  ) u_power (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_busy          (unit_busy),
      .i_wake          (unit_wake),
      .o_unit_en       (unit_en),
      .i_close_valid   (stamp_valid && unit_en[UNIT_WINDOW]),
      .i_close_id      (stamp_id),
      .i_close_time    (stamp_time),
      .i_job_start     (job_start & unit_en[UNIT_ENGINE_Z:UNIT_ENGINE_X]),
      .i_job_id        (job_id),
      .i_job_close_time(job_close_time),
      .i_budget_run    (budget_run & unit_en[UNIT_ENGINE_Z:UNIT_ENGINE_X]),
      .i_touched       (touched),
      .i_commit_start  (commit_start & unit_en[UNIT_PRE_Z:UNIT_PRE_X]),
      .i_commit_id     (commit_id),
      .i_budget        (budget),
      .i_deadline      (deadline),
      .o_overrun       (overrun),
      .o_now           (now)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_readies_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !(o_syn_tready || o_axil_awready || o_axil_wready || o_axil_arready));
  a_valids_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !(o_frm_tvalid || o_axil_bvalid || o_axil_rvalid || o_irq));
  a_frm_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_frm_tvalid && !i_frm_tready |=> o_frm_tvalid && $stable(
      {o_frm_tdata, o_frm_tlast}
  ));
  a_frm_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_frm_tvalid));
  a_frame_awake_for_host :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      clear_valid || lreq_valid |-> unit_en[UNIT_FRAME]);
  a_frame_awake_after_wake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_wake |=> unit_en[UNIT_FRAME]);
  a_irq_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_irq));
  a_weight_awake_for_basis :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (|(basis_taken & {NUM_PATCHES{unit_en[UNIT_INGRESS]}})) |-> unit_en[UNIT_WEIGHT]);

  // Flush decision of the window manager and promotion of the weight unit at a close
  logic seal_taken;

  assign seal_taken = seal_valid && seal_ready_raw && unit_en[UNIT_WEIGHT] && unit_en[UNIT_WINDOW];

  a_close_promotion_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seal_taken |-> u_window.u_intake.o_close_valid &&
      (u_window.u_intake.close_structural ==
       (cfg_structural[seal_patch] && u_weight.cfg_promote[seal_patch])));
`endif

endmodule
