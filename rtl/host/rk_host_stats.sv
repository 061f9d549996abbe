// Saturating statistics counters and the latency histogram.
module rk_host_stats
  import rk_pkg::*;
  import rk_regs_pkg::*;
(
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    input  stat_events_t                                     i_events,
    input  logic                                             i_clear,
    output logic         [NUM_COUNTERS-1:0][AXIL_DATA_W-1:0] o_counters,
    output logic         [   HIST_BINS-1:0][AXIL_DATA_W-1:0] o_hist
);

  localparam int INC_W = ROUND_W;
  localparam int BIN_W = $clog2(HIST_BINS);

  typedef enum int {
    CNT_DEFECTS_X,
    CNT_DEFECTS_Z,
    CNT_ESCALATIONS_X,
    CNT_ESCALATIONS_Z,
    CNT_OVERRUNS,
    CNT_FAILED_WINDOWS,
    CNT_LOST_ROUNDS,
    CNT_DROPPED_PACKETS,
    CNT_RING_OVERFLOWS,
    CNT_LATE_WINDOWS,
    CNT_COMMITTED_WINDOWS,
    CNT_ENGINE_CYCLES_X,
    CNT_ENGINE_CYCLES_Z,
    CNT_TOTAL_CYCLES,
    CNT_OUTSIDE_BITS
  } counter_e;

  function automatic logic [AXIL_DATA_W-1:0] saturating_add(input logic [AXIL_DATA_W-1:0] value,
                                                            input logic [INC_W-1:0] inc);
    logic [AXIL_DATA_W:0] sum;
    sum = {1'b0, value} + (AXIL_DATA_W + 1)'(inc);
    return sum[AXIL_DATA_W] ? '1 : sum[AXIL_DATA_W-1:0];
  endfunction

  // INCREMENTS
  logic [NUM_COUNTERS-1:0][INC_W-1:0] inc;

  always_comb begin
    inc = '0;
    inc[CNT_DEFECTS_X] = INC_W'(i_events.defect_x);
    inc[CNT_DEFECTS_Z] = INC_W'(i_events.defect_z);
    inc[CNT_ESCALATIONS_X] = INC_W'(i_events.escalation_x);
    inc[CNT_ESCALATIONS_Z] = INC_W'(i_events.escalation_z);
    inc[CNT_OVERRUNS] = INC_W'(i_events.overrun_x) + INC_W'(i_events.overrun_z);
    inc[CNT_FAILED_WINDOWS] = INC_W'(i_events.failed_window);
    inc[CNT_LOST_ROUNDS] = i_events.lost_rounds ? i_events.lost_count : '0;
    inc[CNT_DROPPED_PACKETS] = INC_W'(i_events.dropped_packet);
    inc[CNT_RING_OVERFLOWS] = INC_W'(i_events.ring_overflow);
    inc[CNT_LATE_WINDOWS] = INC_W'(i_events.late_window);
    inc[CNT_COMMITTED_WINDOWS] = INC_W'(i_events.committed_window);
    inc[CNT_ENGINE_CYCLES_X] = INC_W'(i_events.engine_on_x);
    inc[CNT_ENGINE_CYCLES_Z] = INC_W'(i_events.engine_on_z);
    inc[CNT_TOTAL_CYCLES] = INC_W'(1);
    inc[CNT_OUTSIDE_BITS] = INC_W'(i_events.outside_bits);
  end

  // COUNTERS
  logic [NUM_COUNTERS-1:0][AXIL_DATA_W-1:0] counter_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NUM_COUNTERS; k++) begin
      if (!i_rst_n || i_clear) begin
        counter_r[k] <= '0;
      end else begin
        counter_r[k] <= saturating_add(counter_r[k], inc[k]);
      end
    end
  end

  // HISTOGRAM
  // One bin moves per cycle, so the bins share one incrementer.
  logic [  HIST_BINS-1:0][AXIL_DATA_W-1:0] hist_r;
  logic [      BIN_W-1:0]                  bin;
  logic [AXIL_DATA_W-1:0]                  bin_next;

  always_comb begin
    if (|i_events.latency[TIME_W-1:HIST_BIN_SHIFT+BIN_W]) begin
      bin = BIN_W'(HIST_BINS - 1);
    end else begin
      bin = i_events.latency[HIST_BIN_SHIFT+:BIN_W];
    end
    bin_next = saturating_add(hist_r[bin], INC_W'(1));
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < HIST_BINS; b++) begin
      if (!i_rst_n || i_clear) begin
        hist_r[b] <= '0;
      end else if (i_events.latency_valid && (bin == BIN_W'(b))) begin
        hist_r[b] <= bin_next;
      end
    end
  end

  assign o_counters = counter_r;
  assign o_hist = hist_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_events_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_events));
  a_total_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_clear && (counter_r[CNT_TOTAL_CYCLES] != '1) |=>
      counter_r[CNT_TOTAL_CYCLES] == $past(
      counter_r[CNT_TOTAL_CYCLES]
  ) + 1);
  a_counters_monotonic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_clear |=> counter_r[CNT_LOST_ROUNDS] >= $past(
      counter_r[CNT_LOST_ROUNDS]
  ));
`endif

endmodule
