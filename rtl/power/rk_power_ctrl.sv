// Unit enables from busy and wake, the cycle stamp, and per-window lane budgets with overrun.
module rk_power_ctrl
  import rk_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // Unit enables
    input  logic   [NUM_UNITS-1:0]             i_busy,
    input  logic   [NUM_UNITS-1:0]             i_wake,
    output logic   [NUM_UNITS-1:0]             o_unit_en,
    // Lane budgets, index TYPE_X and TYPE_Z
    input  logic   [NUM_TYPES-1:0]             i_job_start,
    input  stamp_t [NUM_TYPES-1:0]             i_job_close_time,
    input  logic   [NUM_TYPES-1:0]             i_budget_run,
    input  logic   [NUM_TYPES-1:0][ PATCH_W:0] i_queued,
    input  logic   [NUM_TYPES-1:0][TIME_W-1:0] i_budget,
    input  logic   [   TIME_W-1:0]             i_deadline,
    output logic   [NUM_TYPES-1:0]             o_overrun,
    // Time
    output stamp_t                             o_now
);

  localparam int SLACK_W = TIME_W + 5;  // signed, holds deadline - age - 80 - 7 x budget
  localparam int IO_RESERVE = 80;  // ingress and egress share of the deadline
  localparam int QUEUED_W = PATCH_W + 1;
  localparam int QUEUE_DEPTH = (1 << QUEUED_W) - 1;
  localparam int STAMP_LAG = 13;  // stamp is 12 cycles before the queued count rose
  localparam int LIMIT_DELAY = 4;  // job start to the first valid limit

  // UNIT ENABLES
  // Enables reset to ones so that every unit sees the reset and the first cycle after it.
  logic [NUM_UNITS-1:0] en_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      en_r <= '1;
    end else begin
      en_r <= i_busy | i_wake;
    end
  end

  assign o_unit_en = en_r | {NUM_UNITS{!i_rst_n}};

  // CYCLE STAMP
  stamp_t now_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
    end else begin
      now_r <= now_r + TIME_W'(1);
    end
  end

  assign o_now = now_r;

  // LANE BUDGETS
  // Every window behind the engine keeps a stamp, pushed when the queued count rises and dropped
  // from the oldest end when it falls. The limit is the tightest of the engine window's own deadline
  // and, for the k-th window behind it, that window's deadline less k budgets. The stamp is moved
  // back toward the closing TLAST, which is at least 15 cycles before the count rises, so it never
  // falls before the TLAST.
  logic [NUM_TYPES-1:0][QUEUED_W-1:0] queued_r;
  logic [NUM_TYPES-1:0][QUEUED_W-1:0] entries_r;
  stamp_t stamp_r[NUM_TYPES][1:QUEUE_DEPTH];
  stamp_t [NUM_TYPES-1:0] close_r;
  logic [NUM_TYPES-1:0][SLACK_W-1:0] base_r;  // deadline - age - 80
  logic [NUM_TYPES-1:0][TIME_W-1:0] floor_r;
  logic [SLACK_W-1:0] multiple_r[NUM_TYPES][1:QUEUE_DEPTH];  // k x budget
  logic signed [SLACK_W-1:0] term_r[NUM_TYPES][1:QUEUE_DEPTH];
  logic signed [SLACK_W-1:0] tightest_r[NUM_TYPES];
  logic [NUM_TYPES-1:0][LIMIT_DELAY-2:0] pending_r;
  logic [NUM_TYPES-1:0][TIME_W-1:0] limit_r;
  logic [NUM_TYPES-1:0] limit_valid_r;
  logic [NUM_TYPES-1:0][TIME_W-1:0] count_r;
  logic [NUM_TYPES-1:0] overrun_r;

  for (genvar lane = 0; lane < NUM_TYPES; lane++) begin : g_lane
    stamp_t age;
    logic [SLACK_W-1:0] base_nxt;
    stamp_t stamp_nxt[1:QUEUE_DEPTH];
    logic [QUEUED_W-1:0] drop;
    logic signed [SLACK_W-1:0] term_nxt[1:QUEUE_DEPTH];
    logic signed [SLACK_W-1:0] pair_min[4];
    logic signed [SLACK_W-1:0] quad_min[2];
    logic signed [SLACK_W-1:0] tightest_nxt;
    logic signed [SLACK_W-1:0] slack;
    logic above_floor;
    logic [TIME_W-1:0] limit_nxt;

    // Job start
    assign age = now_r - i_job_close_time[lane];
    assign base_nxt = SLACK_W'(i_deadline) - SLACK_W'(age) - SLACK_W'(IO_RESERVE);

    // Stamp queue
    assign drop = entries_r[lane] - queued_r[lane];

    always_comb begin
      for (int k = 1; k <= QUEUE_DEPTH; k++) begin
        stamp_nxt[k] = stamp_r[lane][k];
        if (queued_r[lane] < entries_r[lane]) begin
          if (k + int'(drop) <= QUEUE_DEPTH) stamp_nxt[k] = stamp_r[lane][k+int'(drop)];
        end else if (k > int'(entries_r[lane]) && k <= int'(queued_r[lane])) begin
          stamp_nxt[k] = now_r - TIME_W'(STAMP_LAG);
        end
      end
    end

    // Deadline terms of the windows behind
    always_comb begin
      for (int k = 1; k <= QUEUE_DEPTH; k++) begin
        stamp_t gap;
        gap = stamp_r[lane][k] - close_r[lane];
        term_nxt[k] = '0;
        if (k <= int'(entries_r[lane]))
          term_nxt[k] = SLACK_W'(signed'(gap)) - signed'(multiple_r[lane][k]);
      end
    end

    // Least term as a tree of pairs, with the zero of the own deadline in the spare leaf
    always_comb begin
      for (int k = 0; k < 3; k++)
      pair_min[k] = (term_r[lane][2*k+1] < term_r[lane][2*k+2]) ? term_r[lane][2*k+1] :
          term_r[lane][2*k+2];
      pair_min[3] = (term_r[lane][QUEUE_DEPTH] < 0) ? term_r[lane][QUEUE_DEPTH] : '0;
      for (int k = 0; k < 2; k++)
      quad_min[k] = (pair_min[2*k] < pair_min[2*k+1]) ? pair_min[2*k] : pair_min[2*k+1];
      tightest_nxt = (quad_min[0] < quad_min[1]) ? quad_min[0] : quad_min[1];
    end

    // Limit
    assign slack = signed'(base_r[lane]) + tightest_r[lane];
    assign above_floor = slack > signed'(SLACK_W'(floor_r[lane]));
    assign limit_nxt = above_floor ? slack[TIME_W-1:0] : floor_r[lane];

    always_ff @(posedge i_clk) begin
      queued_r[lane] <= i_queued[lane];
      stamp_r[lane] <= stamp_nxt;
      term_r[lane] <= term_nxt;
      tightest_r[lane] <= tightest_nxt;
      if (i_job_start[lane]) begin
        close_r[lane] <= i_job_close_time[lane];
        base_r[lane]  <= base_nxt;
        floor_r[lane] <= i_budget[lane];
        for (int k = 1; k <= QUEUE_DEPTH; k++)
        multiple_r[lane][k] <= SLACK_W'(k) * SLACK_W'(i_budget[lane]);
      end
      if ((|pending_r[lane]) || i_budget_run[lane]) begin
        limit_r[lane] <= limit_nxt;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        entries_r[lane] <= '0;
        pending_r[lane] <= '0;
        limit_valid_r[lane] <= 1'b0;
        count_r[lane] <= '0;
        overrun_r[lane] <= 1'b0;
      end else begin
        entries_r[lane] <= queued_r[lane];
        pending_r[lane] <= {pending_r[lane][LIMIT_DELAY-3:0], i_job_start[lane]};
        if (i_job_start[lane]) begin
          limit_valid_r[lane] <= 1'b0;
        end else if (pending_r[lane][LIMIT_DELAY-2]) begin
          limit_valid_r[lane] <= 1'b1;
        end

        if (i_job_start[lane]) begin
          count_r[lane] <= '0;
        end else if (i_budget_run[lane] && (count_r[lane] != '1)) begin
          count_r[lane] <= count_r[lane] + TIME_W'(1);
        end

        if (i_job_start[lane]) begin
          overrun_r[lane] <= 1'b0;
        end else if (limit_valid_r[lane] && (count_r[lane] > limit_r[lane])) begin
          overrun_r[lane] <= 1'b1;
        end
      end
    end
  end

  assign o_overrun = overrun_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_enables_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> &o_unit_en);
  a_enable_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_unit_en == $past(
      i_busy | i_wake
  ));
  a_now_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_now == $past(
      o_now
  ) + TIME_W'(1));

  // These checks use module-level arrays because Verilator 5.052 gets $past and $stable of a
  // generate-local signal wrong in every loop iteration but the first.
  for (genvar lane = 0; lane < NUM_TYPES; lane++) begin : g_check
    a_overrun_falls_at_start :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_job_start[lane] |=> !o_overrun[lane]);
    a_overrun_rises_past_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !o_overrun[lane] ##1 o_overrun[lane] |-> $past(
        limit_valid_r[lane] && (count_r[lane] > limit_r[lane])
    ));
    a_limit_at_least_budget :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        limit_valid_r[lane] |-> limit_r[lane] >= floor_r[lane]);
    a_count_frozen_when_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_budget_run[lane] && !i_job_start[lane] |=> $stable(
        count_r[lane]
    ));
    a_limit_frozen_when_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_budget_run[lane] && !(|pending_r[lane]) |=> $stable(
        limit_r[lane]
    ));
    a_entries_follow_queued :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) |-> entries_r[lane] == $past(
        i_queued[lane], 2
    ));
  end

  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_busy, i_wake, i_job_start, i_budget_run}
  ));
`endif

endmodule
