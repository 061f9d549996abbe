// Commit collector and update packet builder of one lane.
module rk_frame_lane
  import rk_pkg::*;
#(
    parameter stype_e TYPE = TYPE_X,
    localparam int NUM_QUBITS = 1 << QUBIT_W,
    localparam int NUM_ROUNDS = 1 << T_W
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // Commit stream
    input  logic                     i_commit_valid,
    output logic                     o_commit_ready,
    input  commit_t                  i_commit,
    // Summary of the window on the egress, applied in the cycle after its TLAST handshake
    input  logic                     i_sent,
    output logic                     o_summary_valid,
    output commit_t                  o_header,
    output round_t                   o_last_round,
    output logic    [NUM_QUBITS-1:0] o_toggles,
    output logic    [NUM_ROUNDS-1:0] o_support,          // bit C-1-t: logical parity of round t
    // Update words
    output logic                     o_word_valid,
    input  logic                     i_word_ready,
    output logic    [FRM_DATA_W-1:0] o_word_data,
    output logic                     o_word_last,
    output logic                     o_word_failed,
    output stamp_t                   o_word_close_time,
    output logic                     o_busy
);

  localparam int GROUP_W = QUBIT_W / 2;
  localparam int GROUP_SIZE = 1 << GROUP_W;
  localparam int NUM_GROUPS = NUM_QUBITS / GROUP_SIZE;

  typedef enum logic [1:0] {
    LANE_IDLE,
    LANE_BODY,
    LANE_HOLD   // window complete, previous packet still draining
  } lane_state_e;

  function automatic logic [GROUP_W-1:0] lowest_set(input logic [GROUP_SIZE-1:0] bits);
    logic [GROUP_W-1:0] index = '0;
    for (int b = GROUP_SIZE - 1; b >= 0; b--) begin
      if (bits[b]) index = GROUP_W'(b);
    end
    return index;
  endfunction

  // COLLECT
  lane_state_e state_r;
  commit_t header_r;
  round_t last_round_r;
  logic [NUM_QUBITS-1:0] toggles_r;
  logic [NUM_ROUNDS-1:0] support_r;
  logic accept;
  logic take_header;
  logic take_toggle;
  logic take_end;
  qubit_t qubit;
  logic on_support;
  logic [T_W-1:0] support_bit;

  assign o_commit_ready = (state_r != LANE_HOLD);
  assign accept = i_commit_valid && o_commit_ready;
  assign take_header = accept && (i_commit.kind == COMMIT_HEADER);
  assign take_toggle = accept && (i_commit.kind == COMMIT_TOGGLE);
  assign take_end = accept && (i_commit.kind == COMMIT_END);
  assign qubit = i_commit.qubit;
  assign support_bit = header_r.commit_len - T_W'(1) - i_commit.t;

  // Z frame bits on column 0 carry logical X, X frame bits on row 0 carry logical Z.
  if (TYPE == TYPE_X) begin : g_support_x
    assign on_support = (qubit[RC_W-1:0] == '0);
  end else begin : g_support_z
    assign on_support = (qubit[QUBIT_W-1:RC_W] == '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      header_r <= '0;
      last_round_r <= '0;
      toggles_r <= '0;
      support_r <= '0;
    end else if (take_header) begin
      header_r <= i_commit;
      last_round_r <= i_commit.first_round + ROUND_W'(i_commit.commit_len) - ROUND_W'(1);
      toggles_r <= '0;
      support_r <= '0;
    end else if (take_toggle) begin
      toggles_r[qubit] <= !toggles_r[qubit];
      support_r[support_bit] <= support_r[support_bit] ^ on_support;
    end
  end

  // DRAIN BUFFER
  // A finished window moves here so that the lane can collect the next one while it drains. Its
  // summary stays until the frame takes it, after the last word has left the egress register.
  logic drain_busy_r;
  logic summary_valid_r;
  commit_t summary_header_r;
  round_t summary_last_round_r;
  logic [NUM_QUBITS-1:0] summary_toggles_r;
  logic [NUM_ROUNDS-1:0] summary_support_r;
  logic header_sent_r;
  logic [NUM_QUBITS-1:0] drain_r;
  logic [FRM_DATA_W-1:0] header_word_r;
  logic failed_r;
  stamp_t close_time_r;
  logic load_drain;
  logic pop;
  frame_header_t header_word;

  always_comb begin
    header_word = '0;
    header_word.first_round = header_r.first_round;
    header_word.seq = header_r.seq;
    header_word.patch = header_r.patch;
    header_word.stype = TYPE;
    header_word.status = header_r.status;
    header_word.flush = header_r.flush;
    header_word.marker = 1'b1;
  end

  assign load_drain = !drain_busy_r && (!summary_valid_r || i_sent) &&
      ((state_r == LANE_HOLD) || take_end);
  assign pop = o_word_valid && i_word_ready;

  // Lowest pending qubit, found per group of 16 to keep the priority chains short
  logic [NUM_GROUPS-1:0] group_any;
  logic [GROUP_W-1:0] first_group;
  logic [GROUP_SIZE-1:0] group_bits;
  logic [GROUP_W-1:0] first_bit;
  qubit_t next_qubit;
  logic more_in_group;
  logic [NUM_GROUPS-1:0] later_groups;
  logic more_groups;
  logic toggle_last;

  always_comb begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_any[g] = |drain_r[g*GROUP_SIZE+:GROUP_SIZE];
    end
  end

  assign first_group = lowest_set(group_any);
  assign group_bits = drain_r[first_group*GROUP_SIZE+:GROUP_SIZE];
  assign first_bit = lowest_set(group_bits);
  assign next_qubit = {first_group, first_bit};
  assign more_in_group = |(group_bits & ~(GROUP_SIZE'(1) << first_bit));
  assign later_groups = ({NUM_GROUPS{1'b1}} << first_group) << 1;
  assign more_groups = |(group_any & later_groups);
  assign toggle_last = !more_in_group && !more_groups;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_busy_r <= 1'b0;
      header_sent_r <= 1'b0;
      drain_r <= '0;
    end else if (load_drain) begin
      drain_busy_r <= 1'b1;
      header_sent_r <= 1'b0;
      drain_r <= toggles_r;
    end else if (pop) begin
      header_sent_r <= 1'b1;
      if (o_word_last) begin
        drain_busy_r <= 1'b0;
      end
      if (header_sent_r) begin
        drain_r[next_qubit] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      summary_valid_r <= 1'b0;
    end else if (load_drain) begin
      summary_valid_r <= 1'b1;
    end else if (i_sent) begin
      summary_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_drain) begin
      summary_header_r <= header_r;
      summary_last_round_r <= last_round_r;
      summary_toggles_r <= toggles_r;
      summary_support_r <= support_r;
    end
  end

  assign o_summary_valid = summary_valid_r;
  assign o_header = summary_header_r;
  assign o_last_round = summary_last_round_r;
  assign o_toggles = summary_toggles_r;
  assign o_support = summary_support_r;

  always_ff @(posedge i_clk) begin
    if (load_drain) begin
      header_word_r <= header_word;
      failed_r <= (header_r.status == STATUS_FAILED) || (header_r.status == STATUS_DISCARDED);
      close_time_r <= header_r.close_time;
    end
  end

  assign o_word_valid = drain_busy_r;
  assign o_word_data = header_sent_r ? FRM_DATA_W'(next_qubit) : header_word_r;
  assign o_word_last = header_sent_r ? toggle_last : (drain_r == '0);
  assign o_word_failed = failed_r;
  assign o_word_close_time = close_time_r;

  // SEQUENCE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= LANE_IDLE;
    end else begin
      case (state_r)
        LANE_IDLE: begin
          if (take_header) begin
            state_r <= LANE_BODY;
          end
        end
        LANE_BODY: begin
          if (take_end) begin
            state_r <= load_drain ? LANE_IDLE : LANE_HOLD;
          end
        end
        LANE_HOLD: begin
          if (load_drain) begin
            state_r <= LANE_IDLE;
          end
        end
        default: state_r <= LANE_IDLE;
      endcase
    end
  end

  assign o_busy = (state_r != LANE_IDLE) || drain_busy_r || summary_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_commit_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit_valid && !o_commit_ready |=> i_commit_valid && $stable(
      i_commit
  ));
  a_commit_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_commit_valid));
  a_header_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && (state_r == LANE_IDLE) |-> i_commit.kind == COMMIT_HEADER);
  a_no_header_in_body :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && (state_r == LANE_BODY) |-> i_commit.kind inside {COMMIT_TOGGLE, COMMIT_END});
  a_toggle_in_commit_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_toggle |-> i_commit.t < header_r.commit_len);
  a_toggle_on_lattice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_toggle |-> (qubit[QUBIT_W-1:RC_W] < RC_W'(DIST_MAX)) &&
      (qubit[RC_W-1:0] < RC_W'(DIST_MAX)));
  a_toggle_only_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_toggle |-> header_r.status == STATUS_OK);
  a_word_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_word_valid && !i_word_ready |=> o_word_valid &&
      $stable(
      {o_word_data, o_word_last, o_word_failed, o_word_close_time}
  ));
  a_sent_has_summary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sent |-> summary_valid_r && !drain_busy_r);
  a_toggle_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_word_valid && header_sent_r |-> drain_r[next_qubit]);
`endif

endmodule
