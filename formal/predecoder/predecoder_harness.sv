// Predecoder array at d = 3 fed with ascending defects, with the leave-once and pair checks.
module predecoder_harness
  import rk_pkg::*;
  import rk_lattice_pkg::*;
#(
    parameter int SLOTS  = 4,
    parameter int ROUNDS = 4
) (
    input logic              i_clk,
    input logic              i_rst_n,
    // Window choices, taken at the start of each window
    input logic              i_start,
    input logic              i_top_open,
    input logic              i_bottom_open,
    input logic              i_single_round,
    input logic [       1:0] i_radius,
    input logic [   T_W-1:0] i_commit_len,
    input logic [ROUNDS-1:0] i_erasures,
    // Defect choices
    input logic              i_defect_go,
    input logic [       2:0] i_defect_t,
    input logic [       1:0] i_defect_i,
    input logic              i_end
);

  localparam int TRACKED = 4 * ROUNDS;  // every X plaquette of d = 3 in every round
  localparam int TRACK_W = $clog2(TRACKED + 1);
  localparam int SLOT_W = $clog2(SLOTS);
  localparam dist_t DISTANCE = dist_t'(3);

  typedef enum logic [1:0] {
    H_IDLE,
    H_LOAD,
    H_DRAIN
  } harness_state_e;

  // RESET
  // The first cycle must be in reset because nothing else is initialised.
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

`ifdef FORMAL
  always_comb begin
    assume (i_rst_n == started_r);
  end
`endif

  // WINDOW
  harness_state_e state_r;
  logic [T_W-1:0] length_r;
  logic [T_W-1:0] commit_len_r;
  logic top_open_r;
  logic bottom_open_r;
  logic single_round_r;
  radius_t radius_r;
  radius_t horizon_r;
  logic [(1<<T_W)-1:0] erased_rounds_r;
  logic overflow_r;
  logic unpair_r;

  logic [T_W-1:0] start_length;
  logic [(1<<T_W)-1:0] erasure_pad;
  radius_t start_radius;

  assign start_length = i_single_round ? T_W'(1) : T_W'(ROUNDS);
  assign erasure_pad  = (1 << T_W)'(i_erasures);
  assign start_radius = (i_radius != '0) ? radius_t'(i_radius) : radius_t'(DISTANCE >> 1);

  // DESIGN
  logic defect_valid;
  node_t defect;
  logic drain;
  logic insert;
  logic overflow_hit;
  logic array_empty;
  logic retire;
  node_t retire_node;
  logic resolved;
  logic corr_valid;
  pre_corr_t corr;
  logic unpair;
  logic [SLOT_W-1:0] unpair_back;

  rk_predecoder_array #(
      .TYPE (TYPE_X),
      .SLOTS(SLOTS)
  ) u_array (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_distance     (DISTANCE),
      .i_length       (length_r),
      .i_commit_len   (commit_len_r),
      .i_top_open     (top_open_r),
      .i_bottom_open  (bottom_open_r),
      .i_single_round (single_round_r),
      .i_radius       (radius_r),
      .i_horizon      (horizon_r),
      .i_erased_rounds(erased_rounds_r),
      .i_overflow     (overflow_r),
      .i_defect_valid (defect_valid),
      .i_defect       (defect),
      .i_drain        (drain),
      .o_insert       (insert),
      .o_overflow     (overflow_hit),
      .o_empty        (array_empty),
      .o_retire       (retire),
      .o_retire_node  (retire_node),
      .o_resolved     (resolved),
      .o_corr_valid   (corr_valid),
      .o_corr         (corr),
      .o_unpair       (unpair),
      .o_unpair_back  (unpair_back)
  );

  // DEFECT SOURCE
  // X plaquettes of d = 3 are (i, jj) = (0, 1), (1, 0), (2, 1) and (3, 0). A choice that is not
  // above the last defect taken, or past the window, is not offered.
  logic [TRACK_W-1:0] taken_count_r;
  logic [TRACK_W-1:0] left_count_r;
  node_t last_taken_r;
  node_t nodes_r[TRACKED];
  logic [TRACKED-1:0] final_r;  // resolved, as the store will stream it
  logic offer_legal;

  assign defect = {T_W'(i_defect_t), I_W'(i_defect_i), JJ_W'(!i_defect_i[0])};
  assign offer_legal = (T_W'(i_defect_t) < length_r) &&
      ((taken_count_r == '0) || (defect > last_taken_r));
  assign defect_valid = (state_r == H_LOAD) && i_defect_go && offer_legal && !unpair_r;
  assign drain = (state_r == H_DRAIN) && !unpair_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= H_IDLE;
      overflow_r <= 1'b0;
      unpair_r <= 1'b0;
      taken_count_r <= '0;
      left_count_r <= '0;
      final_r <= '0;
    end else begin
      unpair_r <= retire && unpair;
      if (insert) begin
        taken_count_r <= taken_count_r + 1'b1;
        last_taken_r  <= defect;
        if (32'(taken_count_r) < TRACKED) nodes_r[taken_count_r] <= defect;
      end
      if (retire) begin
        left_count_r <= left_count_r + 1'b1;
        if (32'(left_count_r) < TRACKED) final_r[left_count_r] <= resolved;
        if (unpair) final_r[left_count_r-TRACK_W'(unpair_back)] <= 1'b0;
      end
      case (state_r)
        H_IDLE: begin
          if (i_start) begin
            length_r <= start_length;
            commit_len_r <= ((i_commit_len == '0) || (i_commit_len > start_length)) ?
                start_length : i_commit_len;
            top_open_r <= !i_single_round && i_top_open;
            bottom_open_r <= !i_single_round && i_bottom_open;
            single_round_r <= i_single_round;
            radius_r <= start_radius;
            horizon_r <= (start_radius > radius_t'(DISTANCE >> 1)) ? start_radius :
                radius_t'(DISTANCE >> 1);
            erased_rounds_r <= {erasure_pad[(1<<T_W)-2:0], 1'b0} | erasure_pad | (erasure_pad >> 1);
            overflow_r <= 1'b0;
            taken_count_r <= '0;
            left_count_r <= '0;
            final_r <= '0;
            state_r <= H_LOAD;
          end
        end
        H_LOAD: begin
          if (overflow_hit) begin
            overflow_r <= 1'b1;
            final_r <= '0;
            state_r <= H_DRAIN;
          end else if (i_end) begin
            state_r <= H_DRAIN;
          end
        end
        H_DRAIN: begin
          if (array_empty && !unpair_r) begin
            state_r <= H_IDLE;
          end
        end
        default: state_r <= H_IDLE;
      endcase
    end
  end

  // CHECKS
  logic window_done;
  logic leave_taken_ok;
  logic leave_order_ok;
  logic all_left_ok;
  logic unpair_target_ok;
  logic pair_ok;
  logic [TRACK_W-1:0] unpair_target;

  assign window_done = (state_r == H_DRAIN) && array_empty && !unpair_r;
  assign unpair_target = left_count_r - TRACK_W'(unpair_back);
  assign leave_taken_ok = !retire || (left_count_r < taken_count_r);
  assign leave_order_ok = !retire || (32'(left_count_r) >= TRACKED) ||
      (retire_node == nodes_r[left_count_r]);
  assign all_left_ok = !window_done || (left_count_r == taken_count_r);

  // An unpaired lower end left earlier as resolved, lies one hop below the leaving entry and has
  // no other resolved neighbour that has left.
  always_comb begin
    unpair_target_ok = 1'b1;
    if (retire && unpair) begin
      unpair_target_ok = (unpair_back != '0) && (unpair_target < left_count_r) &&
          final_r[unpair_target] && (hop_distance(TYPE_X, nodes_r[unpair_target], retire_node) ==
          (T_W + 1)'(1));
      for (int k = 0; k < TRACKED; k++) begin
        if ((TRACK_W'(k) < left_count_r) && (TRACK_W'(k) != unpair_target) && final_r[k] &&
            (hop_distance(
                TYPE_X, nodes_r[k], nodes_r[unpair_target]
            ) == (T_W + 1)'(1))) begin
          unpair_target_ok = 1'b0;
        end
      end
    end
  end

  // A leaving entry has the decision of every neighbour one hop away that left before it. Only an
  // unpair changes a decision later, and that is checked above.
  always_comb begin
    pair_ok = 1'b1;
    if (retire && (32'(left_count_r) < TRACKED)) begin
      for (int k = 0; k < TRACKED; k++) begin
        if ((TRACK_W'(k) < left_count_r) && (hop_distance(
                TYPE_X, nodes_r[k], retire_node
            ) == (T_W + 1)'(1)) &&
                ((final_r[k] && !(unpair && (TRACK_W'(k) == unpair_target))) != resolved)) begin
          pair_ok = 1'b0;
        end
      end
    end
  end

`ifdef FORMAL
  a_leave_taken :
  assert property (@(posedge i_clk) !i_rst_n || leave_taken_ok);
  a_leave_order :
  assert property (@(posedge i_clk) !i_rst_n || leave_order_ok);
  a_all_left :
  assert property (@(posedge i_clk) !i_rst_n || all_left_ok);
  a_unpair_target :
  assert property (@(posedge i_clk) !i_rst_n || unpair_target_ok);
  a_pair_both_sides :
  assert property (@(posedge i_clk) !i_rst_n || pair_ok);

  c_pair_resolved :
  cover property (@(posedge i_clk) i_rst_n && window_done && !overflow_r &&
                  (final_r[1:0] == 2'b11));
  c_time_pair_cut :
  cover property (@(posedge i_clk) i_rst_n && corr_valid && (corr.kind == PRE_CUT));
  c_unpair :
  cover property (@(posedge i_clk) i_rst_n && retire && unpair);
  c_overflow :
  cover property (@(posedge i_clk) i_rst_n && overflow_hit);
`else
  a_leave_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire |-> left_count_r < taken_count_r);
  a_leave_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retire && (32'(left_count_r) < TRACKED) |-> retire_node == nodes_r[left_count_r]);
  a_all_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      window_done |-> left_count_r == taken_count_r);
  a_unpair_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire && unpair |-> unpair_target_ok);
  a_pair_both_sides :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire |-> pair_ok);
`endif

endmodule
