// Weight table of one lane in two copies, with the reset scrub, sealed updates and equal-weight flags.
module rk_weight_table
  import rk_pkg::*;
  import rk_lattice_pkg::*;
#(
    parameter stype_e STYPE = TYPE_X
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // One update at a time from the apply controller
    input  logic                         i_upd_valid,
    output logic                         o_upd_ready,
    input  patch_t                       i_upd_patch,
    input  logic                         i_upd_time,      // 0 space edge, 1 time edge
    input  qubit_t                       i_upd_location,
    input  weight_t                      i_upd_weight,
    output logic                         o_upd_idle,
    output logic                         o_scrubbing,
    // Engine copy
    input  logic                         i_rd_en,
    input  logic       [  WT_ADDR_W-1:0] i_rd_addr,
    output logic       [ RAM_DATA_W-1:0] o_rd_data,
    // Equal weights per patch, bit k for d = 3 + 2k
    output dist_mask_t [NUM_PATCHES-1:0] o_uniform
);

  localparam int DEPTH = 1 << WT_ADDR_W;
  localparam int SLOT_W = $bits(node_weights_t);
  localparam int FIELD_PP = 0;
  localparam int FIELD_PM = 1;
  localparam int FIELD_MP = 2;
  localparam int FIELD_MM = 3;
  localparam int FIELD_TIME = 4;
  localparam logic [COORD_W:0] COORD_MAX = 15;
  localparam int WEIGHT_VALUES = 7;  // weights 1 to 7

  // Edges of ring k, d^2 - (d-2)^2 data qubits and half as many plaquettes
  function automatic int ring_size(input int k);
    int d;
    d = DIST_MIN + 2 * k;
    if (k == 0) return d * d + (d * d - 1) / 2;
    return (d * d - (d - 2) * (d - 2)) * 3 / 2;
  endfunction

  // Every field at the default weight, top four bits zero
  localparam node_weights_t DEFAULT_NODE = '{
      time_w: weight_t'(WEIGHT_DEFAULT),
      mm: weight_t'(WEIGHT_DEFAULT),
      mp: weight_t'(WEIGHT_DEFAULT),
      pm: weight_t'(WEIGHT_DEFAULT),
      pp: weight_t'(WEIGHT_DEFAULT)
  };
  localparam logic [RAM_DATA_W-1:0] SCRUB_WORD = RAM_DATA_W'({4{DEFAULT_NODE}});

  // SCRUB
  logic                 scrub_active_r;
  logic [WT_ADDR_W-1:0] scrub_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_active_r <= 1'b1;
      scrub_addr_r   <= '0;
    end else if (scrub_active_r) begin
      scrub_addr_r <= scrub_addr_r + 1'b1;
      if (scrub_addr_r == WT_ADDR_W'(DEPTH - 1)) begin
        scrub_active_r <= 1'b0;
      end
    end
  end

  assign o_scrubbing = scrub_active_r;

  // UPDATE STAGE
  // Every update reads its old weight from the shadow copy first. A space edge then takes two write
  // cycles, one per endpoint plaquette.
  logic    stage_valid_r;
  logic    stage_read_r;
  logic    stage_second_r;
  patch_t  stage_patch_r;
  logic    stage_time_r;
  qubit_t  stage_location_r;
  weight_t stage_weight_r;
  logic    stage_first_write;
  logic    stage_last;
  logic    accept;
  logic    count_valid_r;

  assign stage_first_write = stage_valid_r && !stage_read_r && !stage_second_r;
  assign stage_last = !stage_read_r && (stage_time_r || stage_second_r);
  assign o_upd_ready = !scrub_active_r && (!stage_valid_r || stage_last);
  assign o_upd_idle = !stage_valid_r && !count_valid_r;
  assign accept = i_upd_valid && o_upd_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r  <= 1'b0;
      stage_read_r   <= 1'b0;
      stage_second_r <= 1'b0;
    end else if (accept) begin
      stage_valid_r  <= 1'b1;
      stage_read_r   <= 1'b1;
      stage_second_r <= 1'b0;
    end else if (stage_valid_r && stage_last) begin
      stage_valid_r  <= 1'b0;
      stage_second_r <= 1'b0;
    end else if (stage_valid_r && stage_read_r) begin
      stage_read_r <= 1'b0;
    end else if (stage_valid_r) begin
      stage_second_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      stage_patch_r    <= i_upd_patch;
      stage_time_r     <= i_upd_time;
      stage_location_r <= i_upd_location;
      stage_weight_r   <= i_upd_weight;
    end
  end

  // FIELD ADDRESS
  qubit_edge_t                 endpoints;
  coord_t                      plaq_i;
  coord_t                      plaq_j;
  dir_e                        plaq_dir;
  logic        [      I_W-1:0] field_i;
  logic        [     JJ_W-1:0] field_jj;
  int unsigned                 field;
  logic                        in_range;
  logic        [WT_ADDR_W-1:0] upd_addr;
  logic        [          5:0] upd_shift;
  logic                        upd_write;

  always_comb begin
    endpoints = qubit_edge(STYPE, stage_location_r[QUBIT_W-1:RC_W], stage_location_r[RC_W-1:0]);
    plaq_i = stage_second_r ? endpoints.bi : endpoints.ai;
    plaq_j = stage_second_r ? endpoints.bj : endpoints.aj;
    plaq_dir = stage_second_r ? endpoints.b_dir : endpoints.a_dir;

    // Endpoints past row or column 15 have no table slot.
    in_range = (plaq_i <= COORD_MAX) && (plaq_j <= COORD_MAX);
    field_i = plaq_i[I_W-1:0];
    field_jj = plaq_j[JJ_W:1];
    case (plaq_dir)
      DIR_PP:  field = FIELD_PP;
      DIR_PM:  field = FIELD_PM;
      DIR_MP:  field = FIELD_MP;
      default: field = FIELD_MM;
    endcase

    if (stage_time_r) begin
      in_range = 1'b1;
      {field_i, field_jj} = stage_location_r[STAB_W-1:0];
      field = FIELD_TIME;
    end

    upd_addr  = weight_word(stage_patch_r, {field_i, field_jj});
    upd_shift = 6'(SLOT_W * 32'(weight_slot({field_i, field_jj})) + WEIGHT_W * field);
    upd_write = stage_valid_r && !stage_read_r && in_range;
  end

  // WRITE PORT
  logic                  wr_en;
  logic [ WT_ADDR_W-1:0] wr_addr;
  logic [RAM_DATA_W-1:0] wr_data;
  logic [RAM_DATA_W-1:0] wr_mask;

  always_comb begin
    if (scrub_active_r) begin
      wr_en   = 1'b1;
      wr_addr = scrub_addr_r;
      wr_data = SCRUB_WORD;
      wr_mask = '1;
    end else begin
      wr_en   = upd_write;
      wr_addr = upd_addr;
      wr_data = RAM_DATA_W'(stage_weight_r) << upd_shift;
      wr_mask = RAM_DATA_W'({WEIGHT_W{1'b1}}) << upd_shift;
    end
  end

  // TABLE COPIES
  logic [RAM_DATA_W-1:0] shadow_rd_data;

  rk_sram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(RAM_DATA_W)
  ) u_engine_copy (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (i_rd_en),
      .i_rd_addr(i_rd_addr),
      .o_rd_data(o_rd_data),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data),
      .i_wr_mask(wr_mask)
  );

  rk_sram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(RAM_DATA_W)
  ) u_shadow_copy (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (stage_valid_r && stage_read_r),
      .i_rd_addr(upd_addr),
      .o_rd_data(shadow_rd_data),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data),
      .i_wr_mask(wr_mask)
  );

  // EDGE RING
  // Ring k holds the edges that exist at d = 3 + 2k and not at d - 2.
  dist_mask_t edge_member;
  dist_mask_t edge_ring;
  weight_t    old_weight;

  always_comb begin
    for (int k = 0; k < NUM_DIST_CLASSES; k++) begin
      if (stage_time_r) begin
        edge_member[k] =
            stab_exists(STYPE, dist_t'(DIST_MIN + 2 * k), stage_location_r[STAB_W-1:0]);
      end else begin
        edge_member[k] = qubit_exists(dist_t'(DIST_MIN + 2 * k), stage_location_r);
      end
    end
    edge_ring  = edge_member & ~(edge_member << 1);
    old_weight = weight_t'(shadow_rd_data >> upd_shift);
  end

  // WEIGHT COUNTS
  patch_t     count_patch_r;
  dist_mask_t count_ring_r;
  weight_t    count_old_r;
  weight_t    count_new_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_valid_r <= 1'b0;
    end else begin
      count_valid_r <= stage_first_write && (|edge_ring) && (old_weight != stage_weight_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_first_write) begin
      count_patch_r <= stage_patch_r;
      count_ring_r  <= edge_ring;
      count_old_r   <= old_weight;
      count_new_r   <= stage_weight_r;
    end
  end

  logic [NUM_PATCHES-1:0][NUM_DIST_CLASSES-1:0][WEIGHT_VALUES-1:0] ring_equal;

  for (genvar k = 0; k < NUM_DIST_CLASSES; k++) begin : g_ring
    localparam int SIZE = ring_size(k);
    localparam int SIZE_W = $clog2(SIZE + 1);

    logic [NUM_PATCHES-1:0][WEIGHT_VALUES-1:0][SIZE_W-1:0] count_r;

    always_ff @(posedge i_clk) begin
      for (int p = 0; p < NUM_PATCHES; p++) begin
        for (int w = 0; w < WEIGHT_VALUES; w++) begin
          if (!i_rst_n) begin
            count_r[p][w] <= (w == WEIGHT_DEFAULT - 1) ? SIZE_W'(SIZE) : '0;
          end else if (count_valid_r && count_ring_r[k] && (count_patch_r == patch_t'(p))) begin
            if (count_old_r == weight_t'(w + 1)) begin
              count_r[p][w] <= count_r[p][w] - 1'b1;
            end
            if (count_new_r == weight_t'(w + 1)) begin
              count_r[p][w] <= count_r[p][w] + 1'b1;
            end
          end
        end
      end
    end

    for (genvar p = 0; p < NUM_PATCHES; p++) begin : g_patch
      for (genvar w = 0; w < WEIGHT_VALUES; w++) begin : g_weight
        assign ring_equal[p][k][w] = (count_r[p][w] == SIZE_W'(SIZE));
      end
    end
  end

  // EQUAL-WEIGHT FLAGS
  logic       [WEIGHT_VALUES-1:0] prefix_equal;
  dist_mask_t [  NUM_PATCHES-1:0] uniform_nxt;
  dist_mask_t [  NUM_PATCHES-1:0] uniform_r;

  always_comb begin
    for (int p = 0; p < NUM_PATCHES; p++) begin
      prefix_equal = '1;
      for (int k = 0; k < NUM_DIST_CLASSES; k++) begin
        prefix_equal &= ring_equal[p][k];
        uniform_nxt[p][k] = |prefix_equal;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      uniform_r <= '1;
    end else begin
      uniform_r <= uniform_nxt;
    end
  end

  assign o_uniform = uniform_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_upd_only_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_upd_valid |-> o_upd_ready);
  a_no_update_while_scrubbing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) scrub_active_r |-> !stage_valid_r);
  a_weight_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) upd_write |-> stage_weight_r != '0);
  a_field_in_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      upd_write |-> 32'(upd_shift) + WEIGHT_W <= 4 * SLOT_W);
  a_old_weight_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_first_write && (|edge_ring) |-> old_weight != '0);
  a_ring_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(edge_ring));
  a_scrub_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scrub_active_r && (scrub_addr_r == WT_ADDR_W'(DEPTH - 1)) |=> !scrub_active_r);
`endif

endmodule
