// Growth side of the lane backend: the cluster engine with the tracker and the touched list.
module rk_lane_engine
  import rk_pkg::*;
#(
    parameter stype_e TYPE = TYPE_X
) (
    // Clock and unit enables
    input  logic                                             i_clk,
    input  logic                                             i_pre_en,
    input  logic                                             i_engine_en,
    input  logic                                             i_peel_en,
    input  logic                                             i_rst_n,
    // Predecoder hand-off
    input  logic                                             i_pre_job_valid,
    output logic                                             o_pre_job_ready,
    input  job_t                                             i_pre_job,
    input  logic                                             i_pre_load_valid,
    output logic                                             o_pre_load_ready,
    input  load_t                                            i_pre_load,
    // Weight table
    output logic                                             o_wt_rd_en,
    output logic       [     WT_ADDR_W-1:0]                  o_wt_rd_addr,
    input  logic       [    RAM_DATA_W-1:0]                  i_wt_rd_data,
    // Node RAM
    output logic                                             o_node_rd_en,
    output logic       [   NODE_WORD_W-1:0]                  o_node_rd_addr,
    input  logic       [    RAM_DATA_W-1:0]                  i_node_rd_data,
    output logic                                             o_node_wr_en,
    output logic       [   NODE_WORD_W-1:0]                  o_node_wr_addr,
    output logic       [    RAM_DATA_W-1:0]                  o_node_wr_data,
    output logic       [    RAM_DATA_W-1:0]                  o_node_wr_mask,
    // Edge banks
    output logic       [NUM_EDGE_BANKS-1:0]                  o_edge_rd_en,
    output logic       [NUM_EDGE_BANKS-1:0][EDGE_WORD_W-1:0] o_edge_rd_addr,
    input  logic       [NUM_EDGE_BANKS-1:0][ RAM_DATA_W-1:0] i_edge_rd_data,
    output logic       [NUM_EDGE_BANKS-1:0]                  o_edge_wr_en,
    output logic       [NUM_EDGE_BANKS-1:0][EDGE_WORD_W-1:0] o_edge_wr_addr,
    output logic       [NUM_EDGE_BANKS-1:0][ RAM_DATA_W-1:0] o_edge_wr_data,
    output logic       [NUM_EDGE_BANKS-1:0][ RAM_DATA_W-1:0] o_edge_wr_mask,
    // Touched list read by the peel unit
    input  logic                                             i_peel_touched_rd_en,
    input  logic       [     TOUCHED_W-1:0]                  i_peel_touched_rd_addr,
    output node_t                                            o_touched_rd_data,
    output logic       [       COUNT_W-1:0]                  o_touched_count,
    // Peeler hand-off
    output job_t                                             o_peel_job,
    output status_e                                          o_peel_status,
    input  logic                                             i_peel_done,
    output logic                                             o_peel_active,
    // Budget
    output logic                                             o_job_start,
    output window_id_t                                       o_job_id,
    output stamp_t                                           o_job_close_time,
    output logic                                             o_budget_run,
    output logic       [       COUNT_W-1:0]                  o_touched,
    input  logic                                             i_overrun,
    // Status
    output logic                                             o_ready,
    output logic                                             o_ev_escalation,
    output logic                                             o_ev_overrun,
    // Clock enable requests
    output logic                                             o_busy,
    output logic                                             o_wake
);

  localparam int TOUCHED_PACK = 4;  // list entries a RAM word
  localparam int TOUCHED_SLOT_W = $clog2(TOUCHED_PACK);
  localparam int TOUCHED_WORDS = (1 << TOUCHED_W) / TOUCHED_PACK;

  // CLOCK GATES
  // The touched list is written by the engine and read by the peeler and the clear.
  logic engine_clk;
  logic list_clk;

  rk_clock_gate u_engine_gate (
      .i_clk    (i_clk),
      .i_en     (i_engine_en),
      .i_test_en(1'b0),
      .o_clk    (engine_clk)
  );

  rk_clock_gate u_list_gate (
      .i_clk    (i_clk),
      .i_en     (i_engine_en || i_peel_en),
      .i_test_en(1'b0),
      .o_clk    (list_clk)
  );

  // PREDECODER CROSSING
  // A transfer counts only in a cycle where both clocks run, so the valid is masked with the
  // predecoder's enable and the ready with the engine's.
  logic engine_job_valid;
  logic engine_job_ready;
  logic engine_load_valid;
  logic engine_load_ready;

  assign engine_job_valid  = i_pre_job_valid && i_pre_en;
  assign o_pre_job_ready   = engine_job_ready && i_engine_en;
  assign engine_load_valid = i_pre_load_valid && i_pre_en;
  assign o_pre_load_ready  = engine_load_ready && i_engine_en;

  // ENGINE
  logic engine_peel_start;
  logic engine_busy;
  logic touched_wr_en;
  logic [TOUCHED_W-1:0] touched_wr_addr;
  node_t touched_wr_data;
  logic engine_touched_rd_en;
  logic [TOUCHED_W-1:0] engine_touched_rd_addr;
  node_t touched_rd_data;

  rk_cluster_engine #(
      .TYPE         (TYPE),
      .CLEAR_BY_LANE(1'b1)
  ) u_engine (
      .i_clk            (engine_clk),
      .i_rst_n          (i_rst_n),
      .i_job_valid      (engine_job_valid),
      .o_job_ready      (engine_job_ready),
      .i_job            (i_pre_job),
      .i_load_valid     (engine_load_valid),
      .o_load_ready     (engine_load_ready),
      .i_load           (i_pre_load),
      .o_wt_rd_en       (o_wt_rd_en),
      .o_wt_rd_addr     (o_wt_rd_addr),
      .i_wt_rd_data     (i_wt_rd_data),
      .o_node_rd_en     (o_node_rd_en),
      .o_node_rd_addr   (o_node_rd_addr),
      .i_node_rd_data   (i_node_rd_data),
      .o_node_wr_en     (o_node_wr_en),
      .o_node_wr_addr   (o_node_wr_addr),
      .o_node_wr_data   (o_node_wr_data),
      .o_node_wr_mask   (o_node_wr_mask),
      .o_edge_rd_en     (o_edge_rd_en),
      .o_edge_rd_addr   (o_edge_rd_addr),
      .i_edge_rd_data   (i_edge_rd_data),
      .o_edge_wr_en     (o_edge_wr_en),
      .o_edge_wr_addr   (o_edge_wr_addr),
      .o_edge_wr_data   (o_edge_wr_data),
      .o_edge_wr_mask   (o_edge_wr_mask),
      .o_touched_wr_en  (touched_wr_en),
      .o_touched_wr_addr(touched_wr_addr),
      .o_touched_wr_data(touched_wr_data),
      .o_touched_rd_en  (engine_touched_rd_en),
      .o_touched_rd_addr(engine_touched_rd_addr),
      .i_touched_rd_data(touched_rd_data),
      .o_touched_count  (o_touched_count),
      .o_peel_start     (engine_peel_start),
      .o_peel_job       (o_peel_job),
      .o_peel_status    (o_peel_status),
      .i_peel_done      (i_peel_done),
      .o_peel_active    (o_peel_active),
      .o_job_start      (o_job_start),
      .o_budget_run     (o_budget_run),
      .i_overrun        (i_overrun),
      .o_ready          (o_ready),
      .o_ev_escalation  (o_ev_escalation),
      .o_ev_overrun     (o_ev_overrun),
      .o_busy           (engine_busy)
  );

  // The peeler starts from the level of peel_active instead, because the engine clock may stop
  // while the start pulse is still in its flop.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_peel_start;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_peel_start = engine_peel_start;

  // The close time is held in the engine's job register from the cycle before the start.
  assign o_job_close_time = o_peel_job.close_time;
  assign o_job_id = '{patch: o_peel_job.patch, seq: o_peel_job.seq};
  assign o_touched = o_touched_count;

  // TOUCHED LIST
  // The peel unit owns the read port while the engine is in its commit state. Four list entries
  // share a word, written under the bit mask, so the list takes a quarter of the macros. The slot of
  // the last read picks the entry from the macro output.
  logic touched_rd_en;
  logic [TOUCHED_W-1:0] touched_rd_addr;
  logic [TOUCHED_SLOT_W-1:0] touched_slot_r;
  logic [TOUCHED_PACK*NODE_W-1:0] touched_word;
  logic [TOUCHED_PACK*NODE_W-1:0] touched_wr_mask;

  assign touched_rd_en   = o_peel_active ? i_peel_touched_rd_en : engine_touched_rd_en;
  assign touched_rd_addr = o_peel_active ? i_peel_touched_rd_addr : engine_touched_rd_addr;

  always_ff @(posedge list_clk) begin
    if (touched_rd_en) touched_slot_r <= touched_rd_addr[TOUCHED_SLOT_W-1:0];
  end

  assign touched_rd_data = touched_word[NODE_W*touched_slot_r+:NODE_W];
  assign o_touched_rd_data = touched_rd_data;
  assign touched_wr_mask = (TOUCHED_PACK * NODE_W)'({NODE_W{1'b1}}) <<
      (NODE_W * touched_wr_addr[TOUCHED_SLOT_W-1:0]);

  rk_sram_1r1w #(
      .DEPTH(TOUCHED_WORDS),
      .WIDTH(TOUCHED_PACK * NODE_W)
  ) u_touched_ram (
      .i_clk(list_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(touched_rd_en),
      .i_rd_addr(touched_rd_addr[TOUCHED_W-1:TOUCHED_SLOT_W]),
      .o_rd_data(touched_word),
      .i_wr_en(touched_wr_en),
      .i_wr_addr(touched_wr_addr[TOUCHED_W-1:TOUCHED_SLOT_W]),
      .i_wr_data({TOUCHED_PACK{touched_wr_data}}),
      .i_wr_mask(touched_wr_mask)
  );

  // CLOCK ENABLE REQUESTS
  // The engine clock stops while the peeler works and starts again on the clear's done.
  assign o_busy = engine_busy && !o_peel_active;
  assign o_wake = i_pre_job_valid || i_pre_load_valid || i_peel_done;

  // ASSERTIONS
`ifndef SYNTHESIS
  // While the peeler owns the list the engine neither reads nor writes it.
  a_engine_list_quiet :
  assert property (@(posedge list_clk) disable iff (!i_rst_n)
      o_peel_active |-> !(engine_touched_rd_en || touched_wr_en));
  a_peel_list_quiet :
  assert property (@(posedge list_clk) disable iff (!i_rst_n)
      !o_peel_active |-> !i_peel_touched_rd_en);
`endif

endmodule
