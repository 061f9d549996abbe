// Unit enables from busy and wake, the cycle stamp, and per-window lane budgets with overrun.
module rk_power_ctrl
  import rk_pkg::*;
#(
    parameter int STAMP_DEPTH = 13  // windows of a lane between close and commit start
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    // Unit enables
    input  logic       [NUM_UNITS-1:0]              i_busy,
    input  logic       [NUM_UNITS-1:0]              i_wake,
    output logic       [NUM_UNITS-1:0]              o_unit_en,
    // Window closes, for both lanes
    input  logic                                    i_close_valid,
    input  window_id_t                              i_close_id,
    input  stamp_t                                  i_close_time,
    // Lane budgets, index TYPE_X and TYPE_Z
    input  logic       [NUM_TYPES-1:0]              i_job_start,
    input  window_id_t [NUM_TYPES-1:0]              i_job_id,
    input  stamp_t     [NUM_TYPES-1:0]              i_job_close_time,
    input  logic       [NUM_TYPES-1:0]              i_budget_run,
    input  logic       [NUM_TYPES-1:0][COUNT_W-1:0] i_touched,
    input  logic       [NUM_TYPES-1:0]              i_commit_start,
    input  window_id_t [NUM_TYPES-1:0]              i_commit_id,
    input  logic       [NUM_TYPES-1:0][ TIME_W-1:0] i_budget,
    input  logic       [   TIME_W-1:0]              i_deadline,
    output logic       [NUM_TYPES-1:0]              o_overrun,
    // Time
    output stamp_t                                  o_now
);

  localparam int OFFSET_W = TIME_W + 5;  // signed, a close less the engine's start, held to +-2^20
  localparam int SLACK_W = OFFSET_W + 1;  // signed, holds deadline - 80 - 2^20 - 7 x budget
  localparam int MULTIPLE_W = TIME_W + 3;  // 7 x budget
  localparam int IO_RESERVE = 80;  // ingress and egress share of the deadline
  localparam int BEHIND = 7;  // waiting windows that the limit counts
  localparam int POS_W = $clog2(STAMP_DEPTH + 1);
  localparam int LIMIT_DELAY = 4;  // job start to the first valid limit
  localparam int CHARGE_NUM = 45;  // 45 / 16 = 2.8125 cycles per touched entry
  localparam int CHARGE_SHIFT = 4;
  localparam int SPENT_W = TIME_W + 1;
  localparam int NO_TERM = 1 << (SLACK_W - 2);  // term of an empty place behind, above any limit

  // UNIT ENABLES
  // Enables reset to ones, so every unit is clocked from the second reset cycle on and in the first
  // cycle after reset. The first reset cycle keeps the enables of the cycle before, because a reset
  // term here would put the block's reset pin in front of every clock gate.
  logic [NUM_UNITS-1:0] en_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      en_r <= '1;
    end else begin
      en_r <= i_busy | i_wake;
    end
  end

  assign o_unit_en = en_r;

  // CYCLE STAMP
  // The count has one bit above the stamp. A listed stamp takes that bit from the count, less one
  // when the stamp is above the count's low bits, so that a difference of two stamps keeps its sign
  // for any wait below 2^32 cycles.
  logic [STAMP_W:0] now_r;
  logic [STAMP_W:0] close_placed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
    end else begin
      now_r <= now_r + (STAMP_W + 1)'(1);
    end
  end

  assign o_now = now_r[STAMP_W-1:0];
  assign close_placed = {now_r[STAMP_W] ^ (i_close_time > now_r[STAMP_W-1:0]), i_close_time};

  // A difference of placed stamps, held at the signed range of OFFSET_W bits
  function automatic logic signed [OFFSET_W-1:0] held_offset(input logic [STAMP_W:0] gap);
    if (!gap[STAMP_W] && (|gap[STAMP_W-1:OFFSET_W-1])) return {1'b0, {(OFFSET_W - 1) {1'b1}}};
    if (gap[STAMP_W] && !(&gap[STAMP_W-1:OFFSET_W-1])) return {1'b1, {(OFFSET_W - 1) {1'b0}}};
    return gap[OFFSET_W-1:0];
  endfunction

  // Prefix OR and AND over the list places, bit k taken over bits k down to 0, in log depth
  function automatic logic [STAMP_DEPTH-1:0] prefix_or(input logic [STAMP_DEPTH-1:0] bits);
    for (int span = 1; span < STAMP_DEPTH; span *= 2) bits = bits | (bits << span);
    return bits;
  endfunction

  function automatic logic [STAMP_DEPTH-1:0] prefix_and(input logic [STAMP_DEPTH-1:0] bits);
    for (int span = 1; span < STAMP_DEPTH; span *= 2) bits = bits & ~((~bits) << span);
    return bits;
  endfunction

  // LANE BUDGETS
  // Every closed window waits in the list of each lane from its close until its commit starts in
  // that lane. The list is kept in close order, because a round that the ingress holds for a
  // pending change can let a later close be listed first. The engine's own window is marked at its
  // start and skipped.
  // The count alone is held to the engine window's own deadline. The count with the touched-list
  // charge is held to the tightest term of the first seven windows behind, where the k-th term is
  // that window's deadline less k budgets.
  // The terms count from the engine's start, not from the engine window's close. Differences of
  // stamps are held where they are narrowed, the age at 65,535 and a close less the start at
  // 21 bits. Neither hold changes a limit, and the slack arithmetic after them stays narrow.
  logic [NUM_TYPES-1:0][POS_W-1:0] used_r;
  window_id_t id_r[NUM_TYPES][STAMP_DEPTH];
  logic [STAMP_W:0] stamp_r[NUM_TYPES][STAMP_DEPTH];
  logic [NUM_TYPES-1:0][STAMP_DEPTH-1:0] engine_r;  // the entry of the engine's window
  logic [NUM_TYPES-1:0][STAMP_W:0] start_r;
  stamp_t [NUM_TYPES-1:0] job_close_r;
  logic [NUM_TYPES-1:0][TIME_W-1:0] age_r;  // held at 65,535
  logic [NUM_TYPES-1:0][SLACK_W-1:0] base_r;  // deadline - 80
  logic [NUM_TYPES-1:0][TIME_W-1:0] floor_r;
  logic [MULTIPLE_W-1:0] multiple_r[NUM_TYPES][1:BEHIND];  // k x budget
  logic signed [SLACK_W-1:0] term_r[NUM_TYPES][1:BEHIND];
  logic signed [SLACK_W-1:0] tightest_r[NUM_TYPES];
  logic [NUM_TYPES-1:0] term_behind_r;  // a window behind in the terms
  logic [NUM_TYPES-1:0] tightest_behind_r;
  logic [NUM_TYPES-1:0][LIMIT_DELAY-2:0] pending_r;
  logic [NUM_TYPES-1:0][TIME_W-1:0] own_limit_r;
  logic [NUM_TYPES-1:0][TIME_W-1:0] limit_r;  // of the windows behind
  logic [NUM_TYPES-1:0] limit_behind_r;
  logic [NUM_TYPES-1:0] limit_valid_r;
  logic [NUM_TYPES-1:0][TIME_W-1:0] count_r;
  logic [NUM_TYPES-1:0][TIME_W-1:0] charge_r;
  logic [NUM_TYPES-1:0][SPENT_W-1:0] spent;  // count and charge
  logic [NUM_TYPES-1:0] past_own;
  logic [NUM_TYPES-1:0] past_behind;
  logic [NUM_TYPES-1:0] overrun_r;

  for (genvar lane = 0; lane < NUM_TYPES; lane++) begin : g_lane
    stamp_t age;
    logic [TIME_W-1:0] age_held;
    logic signed [SLACK_W-1:0] own_slack;
    logic [STAMP_DEPTH-1:0] listed;
    logic [STAMP_DEPTH-1:0] leaving;
    logic [STAMP_DEPTH-1:0] starting;
    logic [STAMP_DEPTH-1:0] shifted;  // a leaving entry lies at or below
    (* keep *) logic [STAMP_DEPTH-1:0] matched_below;  // with the committed id, at or below
    logic [STAMP_DEPTH-1:0] leaving_below;
    logic [STAMP_DEPTH-1:0] later;  // closed after the new close
    logic [STAMP_DEPTH-1:0] earlier;  // listed and not later
    logic [STAMP_DEPTH:0] first_later;  // the first entry that is not earlier, or the end
    logic [STAMP_DEPTH-1:0] take_close;
    logic [STAMP_DEPTH-1:0] take_below;
    logic [STAMP_DEPTH-1:0] take_above;
    logic [STAMP_DEPTH-1:0] engine_mark;
    logic [POS_W-1:0] kept;
    logic list_load;
    window_id_t id_nxt[STAMP_DEPTH];
    logic [STAMP_W:0] stamp_nxt[STAMP_DEPTH];
    logic [STAMP_DEPTH-1:0] engine_nxt;
    logic [POS_W-1:0] used_nxt;
    logic [STAMP_DEPTH-1:0] past_end;  // places at or past used_nxt
    logic [STAMP_W:0] behind_stamp[1:BEHIND];
    logic [BEHIND:1] behind_valid;
    logic signed [SLACK_W-1:0] term_nxt[1:BEHIND];
    logic signed [SLACK_W-1:0] pair_min[4];
    logic signed [SLACK_W-1:0] quad_min[2];
    logic signed [SLACK_W-1:0] tightest_nxt;
    logic signed [SLACK_W-1:0] slack;
    logic above_floor;
    logic above_range;
    logic [TIME_W-1:0] limit_nxt;
    logic [TIME_W-1:0] own_limit_nxt;
    logic [TIME_W-1:0] charge_nxt;

    // Age at the job start
    // The close time arrives late in the start cycle, so the age is taken in the cycle after it,
    // still ahead of the first limit. An age of 65,535 or more leaves the own limit at the budget
    // whatever the deadline.
    assign age = start_r[lane][STAMP_W-1:0] - job_close_r[lane];
    assign age_held = (|age[STAMP_W-1:TIME_W]) ? '1 : age[TIME_W-1:0];

    // Waiting list
    always_comb begin
      for (int k = 0; k < STAMP_DEPTH; k++) listed[k] = POS_W'(k) < used_r[lane];
    end

    // The commit start arrives late, so it gates the prefix of the matching entries and picks the
    // end of the next list from the three counts it can give. The prefix is kept as a net, because
    // synthesis does not see the late arrival and would fold the start into the chain below it.
    always_comb begin
      logic [STAMP_DEPTH-1:0] matching;
      logic [STAMP_DEPTH-1:0] past_same;
      logic [STAMP_DEPTH-1:0] past_less;
      logic [STAMP_DEPTH-1:0] past_more;
      for (int k = 0; k < STAMP_DEPTH; k++) begin
        matching[k]  = listed[k] && (id_r[lane][k] == i_commit_id[lane]);
        leaving[k]   = i_commit_start[lane] && matching[k];
        starting[k]  = listed[k] && i_job_start[lane] && (id_r[lane][k] == i_job_id[lane]);
        past_same[k] = POS_W'(k) >= used_r[lane];
        past_less[k] = POS_W'(k) >= used_r[lane] - POS_W'(1);
        past_more[k] = POS_W'(k) >= used_r[lane] + POS_W'(1);
      end
      matched_below = prefix_or(matching);
      shifted = matched_below & {STAMP_DEPTH{i_commit_start[lane]}};
      engine_mark = i_job_start[lane] ? starting : engine_r[lane];
      kept = used_r[lane] - POS_W'(shifted[STAMP_DEPTH-1]);
      used_nxt = kept + POS_W'(i_close_valid);
      if (shifted[STAMP_DEPTH-1] == i_close_valid) past_end = past_same;
      else if (shifted[STAMP_DEPTH-1]) past_end = past_less;
      else past_end = past_more;
      list_load = i_close_valid || i_commit_start[lane] || i_job_start[lane];
    end

    // Place of the new close
    // The close goes after every entry with its stamp or an earlier one. The sign of the difference
    // of placed stamps orders any two stamps less than 2^32 apart, across the wrap of the count.
    // Past that limit the compare is not transitive, so an entry counts as earlier only when every
    // entry below it does. The close then has one place and no entry is lost or held twice.
    always_comb begin
      logic [STAMP_DEPTH-1:0] not_after;
      for (int k = 0; k < STAMP_DEPTH; k++) begin
        logic [STAMP_W:0] gap;
        gap = close_placed - stamp_r[lane][k];
        not_after[k] = listed[k] && !(i_close_valid && gap[STAMP_W]);
      end
      earlier = prefix_and(not_after);
      later = listed & ~earlier;
      first_later[0] = !earlier[0];
      for (int k = 1; k < STAMP_DEPTH; k++) first_later[k] = earlier[k-1] && !earlier[k];
      first_later[STAMP_DEPTH] = earlier[STAMP_DEPTH-1];
    end

    // Entries move down past a leaving entry and up past the new close. The three takes of an
    // entry exclude each other.
    assign leaving_below = {shifted[STAMP_DEPTH-2:0], 1'b0};

    always_comb begin
      take_close = '0;
      take_below = '0;
      take_above = '0;
      for (int k = 0; k < STAMP_DEPTH; k++) begin
        take_close[k] = i_close_valid && ((first_later[k] && !leaving_below[k]) ||
                                          (first_later[k+1] && shifted[k]));
      end
      for (int k = 1; k < STAMP_DEPTH; k++) take_below[k] = later[k-1] && !shifted[k-1];
      for (int k = 0; k < STAMP_DEPTH - 1; k++) take_above[k] = shifted[k] && earlier[k+1];

      for (int k = 0; k < STAMP_DEPTH; k++) begin
        id_nxt[k] = id_r[lane][k];
        stamp_nxt[k] = stamp_r[lane][k];
        engine_nxt[k] = engine_mark[k];
      end
      for (int k = 1; k < STAMP_DEPTH; k++) begin
        if (take_below[k]) begin
          id_nxt[k] = id_r[lane][k-1];
          stamp_nxt[k] = stamp_r[lane][k-1];
          engine_nxt[k] = engine_mark[k-1];
        end
      end
      for (int k = 0; k < STAMP_DEPTH - 1; k++) begin
        if (take_above[k]) begin
          id_nxt[k] = id_r[lane][k+1];
          stamp_nxt[k] = stamp_r[lane][k+1];
          engine_nxt[k] = engine_mark[k+1];
        end
      end
      for (int k = 0; k < STAMP_DEPTH; k++) begin
        if (take_close[k]) begin
          id_nxt[k] = i_close_id;
          stamp_nxt[k] = close_placed;
          engine_nxt[k] = 1'b0;
        end
      end

      // An entry that moves can leave its mark behind in a place past the end of the list
      engine_nxt &= ~past_end;
    end

    // The seven oldest windows behind the engine's own
    always_comb begin
      logic skip;
      skip = 1'b0;
      for (int k = 1; k <= BEHIND; k++) begin
        skip = skip || engine_r[lane][k-1];
        behind_stamp[k] = skip ? stamp_r[lane][k] : stamp_r[lane][k-1];
        behind_valid[k] = (POS_W'(k) + POS_W'(skip)) <= used_r[lane];
      end
    end

    // Deadline terms of the windows behind
    // A close 2^20 cycles or more before the start gives a slack below zero with any register
    // values, and one as far after it a slack above the hold of 65,535.
    always_comb begin
      for (int k = 1; k <= BEHIND; k++) begin
        logic signed [OFFSET_W-1:0] offset;
        offset = held_offset(behind_stamp[k] - start_r[lane]);
        term_nxt[k] = SLACK_W'(NO_TERM);
        if (behind_valid[k]) begin
          term_nxt[k] = SLACK_W'(offset) - signed'(SLACK_W'(multiple_r[lane][k]));
        end
      end
    end

    // Least term as a tree of pairs
    always_comb begin
      for (int k = 0; k < 3; k++)
      pair_min[k] = (term_r[lane][2*k+1] < term_r[lane][2*k+2]) ? term_r[lane][2*k+1] :
          term_r[lane][2*k+2];
      pair_min[3] = term_r[lane][BEHIND];
      for (int k = 0; k < 2; k++)
      quad_min[k] = (pair_min[2*k] < pair_min[2*k+1]) ? pair_min[2*k] : pair_min[2*k+1];
      tightest_nxt = (quad_min[0] < quad_min[1]) ? quad_min[0] : quad_min[1];
    end

    // Limits
    // A term can be positive, so the limit of the windows behind is held at the largest count.
    assign own_slack = signed'(base_r[lane]) - signed'(SLACK_W'(age_r[lane]));
    assign own_limit_nxt = (own_slack > signed'(SLACK_W'(floor_r[lane]))) ?
        own_slack[TIME_W-1:0] : floor_r[lane];
    assign slack = signed'(base_r[lane]) + tightest_r[lane];
    assign above_floor = slack > signed'(SLACK_W'(floor_r[lane]));
    assign above_range = slack > signed'(SLACK_W'({TIME_W{1'b1}}));
    assign limit_nxt = above_range ? '1 : above_floor ? slack[TIME_W-1:0] : floor_r[lane];

    // Charge of the peel and clear that follow the count
    assign charge_nxt = TIME_W'((32'(i_touched[lane]) * CHARGE_NUM) >> CHARGE_SHIFT);
    assign spent[lane] = SPENT_W'(count_r[lane]) + SPENT_W'(charge_r[lane]);
    assign past_own[lane] = count_r[lane] > own_limit_r[lane];
    assign past_behind[lane] = limit_behind_r[lane] && (spent[lane] > SPENT_W'(limit_r[lane]));

    // The terms and least term load only while the lane holds a window. Every window that the
    // engine counts is listed from its close until its commit starts, so the terms of an empty list
    // are never read. The entries load in every cycle, because without a close, start or commit
    // each one keeps its place, and an enable would hang on the late commit start.
    always_ff @(posedge i_clk) begin
      id_r[lane] <= id_nxt;
      stamp_r[lane] <= stamp_nxt;
      if (used_r[lane] != '0) begin
        term_r[lane] <= term_nxt;
        tightest_r[lane] <= tightest_nxt;
      end
      if (i_job_start[lane]) begin
        start_r[lane] <= now_r;
        job_close_r[lane] <= i_job_close_time[lane];
        base_r[lane] <= SLACK_W'(i_deadline) - SLACK_W'(IO_RESERVE);
        floor_r[lane] <= i_budget[lane];
        for (int k = 1; k <= BEHIND; k++)
        multiple_r[lane][k] <= MULTIPLE_W'(k) * MULTIPLE_W'(i_budget[lane]);
      end
      if (pending_r[lane][0]) begin
        age_r[lane] <= age_held;
      end
      if ((|pending_r[lane]) || i_budget_run[lane]) begin
        own_limit_r[lane] <= own_limit_nxt;
        limit_r[lane] <= limit_nxt;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        used_r[lane] <= '0;
        engine_r[lane] <= '0;
        term_behind_r[lane] <= 1'b0;
        tightest_behind_r[lane] <= 1'b0;
        limit_behind_r[lane] <= 1'b0;
        pending_r[lane] <= '0;
        limit_valid_r[lane] <= 1'b0;
        count_r[lane] <= '0;
        charge_r[lane] <= '0;
        overrun_r[lane] <= 1'b0;
      end else begin
        if (list_load) begin
          used_r[lane]   <= used_nxt;
          engine_r[lane] <= engine_nxt;
        end
        if (used_r[lane] != '0) begin
          term_behind_r[lane] <= behind_valid[1];
          tightest_behind_r[lane] <= term_behind_r[lane];
        end
        if ((|pending_r[lane]) || i_budget_run[lane]) begin
          limit_behind_r[lane] <= tightest_behind_r[lane];
        end
        pending_r[lane] <= {pending_r[lane][LIMIT_DELAY-3:0], i_job_start[lane]};
        if (i_job_start[lane]) begin
          limit_valid_r[lane] <= 1'b0;
        end else if (pending_r[lane][LIMIT_DELAY-2]) begin
          limit_valid_r[lane] <= 1'b1;
        end

        if (i_job_start[lane]) begin
          count_r[lane]  <= '0;
          charge_r[lane] <= '0;
        end else if (i_budget_run[lane]) begin
          if (count_r[lane] != '1) count_r[lane] <= count_r[lane] + TIME_W'(1);
          charge_r[lane] <= charge_nxt;
        end

        if (i_job_start[lane]) begin
          overrun_r[lane] <= 1'b0;
        end else if (limit_valid_r[lane] && (past_own[lane] || past_behind[lane])) begin
          overrun_r[lane] <= 1'b1;
        end
      end
    end
  end

  assign o_overrun = overrun_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_enables_in_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 !i_rst_n |-> &o_unit_en);
  a_enable_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_unit_en == $past(
      i_busy | i_wake
  ));
  a_now_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> now_r == $past(
      now_r
  ) + (STAMP_W + 1)'(1));

  // List checks
  // The list is sorted unless it has held a window past the stamp limit since it was last empty.
  // The next list must hold each kept entry and the new close as often as they occur, each with
  // its own engine mark. With the count of entries this leaves nothing lost or duplicated.
  localparam int ENTRY_W = $bits(window_id_t) + STAMP_W + 2;

  logic [NUM_TYPES-1:0] list_sorted;
  logic [NUM_TYPES-1:0] list_whole;
  logic [NUM_TYPES-1:0] past_limit_r;  // a window past the stamp limit since the list was empty

  for (genvar lane = 0; lane < NUM_TYPES; lane++) begin : g_list
    logic [ENTRY_W-1:0] source[STAMP_DEPTH+1];
    logic [STAMP_DEPTH:0] source_valid;
    logic [ENTRY_W-1:0] entry_nxt[STAMP_DEPTH];
    logic past_limit;

    always_comb begin
      past_limit = past_limit_r[lane];
      for (int k = 0; k < STAMP_DEPTH; k++) begin
        logic [STAMP_W:0] age;
        age = now_r - stamp_r[lane][k];
        if ((POS_W'(k) < used_r[lane]) && age[STAMP_W]) past_limit = 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || (used_r[lane] == '0)) begin
        past_limit_r[lane] <= 1'b0;
      end else begin
        past_limit_r[lane] <= past_limit;
      end
    end

    always_comb begin
      list_sorted[lane] = 1'b1;
      for (int k = 1; k < STAMP_DEPTH; k++) begin
        logic [STAMP_W:0] gap;
        gap = stamp_r[lane][k] - stamp_r[lane][k-1];
        if ((POS_W'(k) < used_r[lane]) && gap[STAMP_W] && !past_limit) list_sorted[lane] = 1'b0;
      end
    end

    always_comb begin
      for (int k = 0; k < STAMP_DEPTH; k++) begin
        source[k] = {id_r[lane][k], stamp_r[lane][k], g_lane[lane].engine_mark[k]};
        source_valid[k] = g_lane[lane].listed[k] && !g_lane[lane].leaving[k];
        entry_nxt[k] = {
          g_lane[lane].id_nxt[k], g_lane[lane].stamp_nxt[k], g_lane[lane].engine_nxt[k]
        };
      end
      source[STAMP_DEPTH] = {i_close_id, close_placed, 1'b0};
      source_valid[STAMP_DEPTH] = i_close_valid;

      list_whole[lane] = g_lane[lane].used_nxt == POS_W'($countones(source_valid));
      for (int j = 0; j <= STAMP_DEPTH; j++) begin
        int sources;
        int entries;
        sources = 0;
        entries = 0;
        for (int m = 0; m <= STAMP_DEPTH; m++) begin
          if (source_valid[m] && (source[m] == source[j])) sources++;
        end
        for (int k = 0; k < STAMP_DEPTH; k++) begin
          if ((POS_W'(k) < g_lane[lane].used_nxt) && (entry_nxt[k] == source[j])) entries++;
        end
        if (source_valid[j] && (entries != sources)) list_whole[lane] = 1'b0;
      end
    end
  end

  // These checks use module-level arrays because Verilator 5.052 gets $past and $stable of a
  // generate-local signal wrong in every loop iteration but the first.
  for (genvar lane = 0; lane < NUM_TYPES; lane++) begin : g_check
    a_overrun_falls_at_start :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_job_start[lane] |=> !o_overrun[lane]);
    a_overrun_rises_past_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !o_overrun[lane] ##1 o_overrun[lane] |-> $past(
        limit_valid_r[lane] && (past_own[lane] || past_behind[lane])
    ));
    a_limit_at_least_budget :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        limit_valid_r[lane] |-> (limit_r[lane] >= floor_r[lane]) &&
        (own_limit_r[lane] >= floor_r[lane]));
    a_count_frozen_when_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_budget_run[lane] && !i_job_start[lane] |=> $stable(
        count_r[lane]
    ) && $stable(
        charge_r[lane]
    ));
    a_limit_frozen_when_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_budget_run[lane] && !(|pending_r[lane]) |=> $stable(
        limit_r[lane]
    ) && $stable(
        own_limit_r[lane]
    ));
    a_list_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_close_valid |-> (used_r[lane] < POS_W'(STAMP_DEPTH)) || i_commit_start[lane]);
    a_list_sorted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) list_sorted[lane]);
    a_list_whole :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) list_whole[lane]);
    a_one_engine_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(engine_r[lane]));
    a_engine_entry_listed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (engine_r[lane] >> used_r[lane]) == '0);
  end

  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_busy, i_wake, i_close_valid, i_job_start, i_budget_run, i_commit_start}
  ));
`endif

endmodule
