// Closed windows in close order, shared by both lanes, picked per lane oldest eligible first.
module rk_window_jobs
  import rk_pkg::*;
#(
    parameter int DATA_W = 8,
    parameter int DEPTH  = 8
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    // Insert
    input  logic                                    i_insert_valid,
    input  patch_t                                  i_insert_patch,
    input  logic   [   DATA_W-1:0]                  i_insert_data,
    output logic                                    o_has_room,
    // Pick, index TYPE_X and TYPE_Z
    input  logic   [NUM_TYPES-1:0]                  i_take,
    input  logic   [NUM_TYPES-1:0][NUM_PATCHES-1:0] i_blocked,
    output logic   [NUM_TYPES-1:0]                  o_pick_valid,
    output logic   [NUM_TYPES-1:0][     DATA_W-1:0] o_pick_data,
    output logic                                    o_empty
);

  localparam int SLOT_W = $clog2(DEPTH);

  logic [DEPTH-1:0] valid_r;
  logic [NUM_TYPES-1:0][DEPTH-1:0] pending_r;
  patch_t patch_r[DEPTH];
  logic [DATA_W-1:0] data_r[DEPTH];
  logic [DEPTH-1:0] older_r[DEPTH];  // older_r[a][b]: entry a was inserted before entry b

  // FREE SLOT
  logic [SLOT_W-1:0] free_slot;

  always_comb begin
    free_slot = '0;
    for (int n = DEPTH - 1; n >= 0; n--) begin
      if (!valid_r[n]) free_slot = SLOT_W'(n);
    end
  end

  assign o_has_room = !(&valid_r);
  assign o_empty = !(|valid_r);

  // OLDEST ELIGIBLE PER LANE
  logic [NUM_TYPES-1:0][DEPTH-1:0] eligible;
  logic [NUM_TYPES-1:0][DEPTH-1:0] oldest;
  logic [NUM_TYPES-1:0][DEPTH-1:0] picked;

  always_comb begin
    for (int t = 0; t < NUM_TYPES; t++) begin
      for (int n = 0; n < DEPTH; n++) begin
        eligible[t][n] = pending_r[t][n] && !i_blocked[t][patch_r[n]];
      end
      for (int n = 0; n < DEPTH; n++) begin
        oldest[t][n] = eligible[t][n];
        for (int m = 0; m < DEPTH; m++) begin
          if (m != n && eligible[t][m] && older_r[m][n]) oldest[t][n] = 1'b0;
        end
      end
      picked[t] = i_take[t] ? oldest[t] : '0;
      o_pick_valid[t] = |picked[t];
      o_pick_data[t] = '0;
      for (int n = 0; n < DEPTH; n++) begin
        if (oldest[t][n]) o_pick_data[t] = o_pick_data[t] | data_r[n];
      end
    end
  end

  // UPDATE
  logic [DEPTH-1:0] remaining;

  assign remaining = (pending_r[TYPE_X] & ~picked[TYPE_X]) | (pending_r[TYPE_Z] & ~picked[TYPE_Z]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r   <= '0;
      pending_r <= '0;
    end else begin
      valid_r   <= valid_r & remaining;
      pending_r <= pending_r & ~picked;
      if (i_insert_valid) begin
        valid_r[free_slot] <= 1'b1;
        for (int t = 0; t < NUM_TYPES; t++) begin
          pending_r[t][free_slot] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_insert_valid) begin
      patch_r[free_slot] <= i_insert_patch;
      data_r[free_slot]  <= i_insert_data;
      for (int n = 0; n < DEPTH; n++) begin
        older_r[n][free_slot] <= 1'b1;
        older_r[free_slot][n] <= 1'b0;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_insert_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_insert_valid |-> o_has_room);
  a_pending_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((pending_r[TYPE_X] | pending_r[TYPE_Z]) & ~valid_r) == '0);
  a_valid_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (valid_r & ~(pending_r[TYPE_X] | pending_r[TYPE_Z])) == '0);
  a_one_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      picked[TYPE_X]
  ) && $onehot0(
      picked[TYPE_Z]
  ));
`endif

endmodule
