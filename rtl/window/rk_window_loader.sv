// Ring reader of one lane: streams a window's load and walks a commit region for the fold.
module rk_window_loader
  import rk_pkg::*;
#(
    parameter stype_e LANE_TYPE = TYPE_X,
    parameter int DPTR_W = 10,
    parameter int EPTR_W = 9,
    localparam int CUT_W = 1 << STAB_W,
    localparam int DADDR_W = PATCH_W + DPTR_W - 3,
    localparam int EADDR_W = PATCH_W + EPTR_W - 3
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // Job start
    input  logic                    i_start,
    input  patch_t                  i_patch,
    input  round_t                  i_first_round,
    input  logic   [    DPTR_W-1:0] i_dstart,
    input  logic   [    DPTR_W-1:0] i_dend,
    input  logic   [    EPTR_W-1:0] i_estart,
    input  logic   [    EPTR_W-1:0] i_eend,
    input  logic   [     CUT_W-1:0] i_cut,
    output logic                    o_idle,
    // Load stream
    output logic                    o_load_valid,
    input  logic                    i_load_ready,
    output load_t                   o_load,
    // Fold of a failed window
    input  logic                    i_fold_start,
    input  patch_t                  i_fold_patch,
    input  logic   [    DPTR_W-1:0] i_fold_begin,
    input  logic   [    DPTR_W-1:0] i_fold_end,
    output logic                    o_fold_toggle,
    output stab_t                   o_fold_stab,
    output logic                    o_fold_done,
    // Ring read ports
    output logic                    o_dring_rd_en,
    output logic   [   DADDR_W-1:0] o_dring_rd_addr,
    input  logic   [RAM_DATA_W-1:0] i_dring_rd_data,
    output logic                    o_ering_rd_en,
    output logic   [   EADDR_W-1:0] o_ering_rd_addr,
    input  logic   [RAM_DATA_W-1:0] i_ering_rd_data
);

  localparam int ENTRY_W = 16;
  localparam int SLOT_W = 2;
  localparam int FIFO_DEPTH = 4;
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int DROUND_W = ENTRY_W - STAB_W;  // low bits of the stream round
  localparam int EROUND_W = ENTRY_W - NUM_TYPES - QUBIT_W;
  localparam int ETYPES_LSB = ENTRY_W - NUM_TYPES;  // types that take an erasure
  localparam int ITEM_W = ENTRY_W + 1;  // erasure flag and ring entry

  typedef logic [DPTR_W-1:0] dptr_t;
  typedef logic [EPTR_W-1:0] eptr_t;

  function automatic logic [ENTRY_W-1:0] slot_entry(input logic [RAM_DATA_W-1:0] word,
                                                    input logic [SLOT_W-1:0] slot);
    return word[slot*ENTRY_W+:ENTRY_W];
  endfunction

  // Lowest set bit, groups of eight first
  function automatic stab_t lowest_set(input logic [CUT_W-1:0] bits);
    localparam int GROUPS = CUT_W / 8;
    logic [GROUPS-1:0] group_any;
    logic [I_W-1:0] group;
    logic [7:0] group_bits;
    logic [JJ_W-1:0] low;
    for (int g = 0; g < GROUPS; g++) begin
      group_any[g] = |bits[g*8+:8];
    end
    group = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_any[g]) group = I_W'(g);
    end
    group_bits = bits[group*8+:8];
    low = '0;
    for (int b = 7; b >= 0; b--) begin
      if (group_bits[b]) low = JJ_W'(b);
    end
    return {group, low};
  endfunction

  // JOB STATE
  logic ld_active_r;
  patch_t ld_patch_r;
  round_t ld_first_r;
  dptr_t dptr_r;
  dptr_t dend_r;
  eptr_t eptr_r;
  eptr_t eend_r;
  logic [CUT_W-1:0] cut_work_r;

  // FOLD STATE
  logic fold_active_r;
  patch_t fold_patch_r;
  dptr_t fold_ptr_r;
  dptr_t fold_end_r;

  // READ TAGS
  logic rd_fold_r;
  logic rd_defect_r;
  logic rd_erasure_r;
  logic [SLOT_W-1:0] rd_dslot_r;
  logic [SLOT_W-1:0] rd_eslot_r;

  // ENTRY FIFO AND OUTPUT
  logic fifo_push;
  logic [ITEM_W-1:0] fifo_push_data;
  logic fifo_push_ready;
  logic fifo_pop_valid;
  logic fifo_pop;
  logic [ITEM_W-1:0] fifo_head;
  logic [FIFO_COUNT_W-1:0] fifo_count;
  logic out_valid_r;
  load_t out_r;

  // Read issue
  logic fold_read;
  logic fold_finish;
  logic defects_left;
  logic erasures_left;
  logic credit_ok;
  logic defect_read;
  logic erasure_read;
  logic fetch_done;

  assign fold_read = fold_active_r && (fold_ptr_r != fold_end_r);
  assign fold_finish = fold_active_r && (fold_ptr_r == fold_end_r) && !rd_fold_r;
  assign defects_left = (dptr_r != dend_r);
  assign erasures_left = (eptr_r != eend_r);
  assign credit_ok = (32'(fifo_count) + 32'(rd_defect_r) + 32'(rd_erasure_r)) < FIFO_DEPTH;
  assign defect_read = ld_active_r && defects_left && credit_ok && !fold_read;
  assign erasure_read = ld_active_r && !defects_left && erasures_left && credit_ok;
  assign fetch_done = !defects_left && !erasures_left && !rd_defect_r && !rd_erasure_r;

  assign o_dring_rd_en = fold_read || defect_read;
  assign o_dring_rd_addr = fold_read ? {fold_patch_r, fold_ptr_r[DPTR_W-2:SLOT_W]} :
                                       {ld_patch_r, dptr_r[DPTR_W-2:SLOT_W]};
  assign o_ering_rd_en = erasure_read;
  assign o_ering_rd_addr = {ld_patch_r, eptr_r[EPTR_W-2:SLOT_W]};

  // Ring data, used straight from the macro output
  assign fifo_push = rd_defect_r || rd_erasure_r;
  assign fifo_push_data = rd_erasure_r ? {1'b1, slot_entry(
      i_ering_rd_data, rd_eslot_r
  )} : {1'b0, slot_entry(
      i_dring_rd_data, rd_dslot_r
  )};
  assign o_fold_toggle = rd_fold_r;
  assign o_fold_stab = slot_entry(i_dring_rd_data, rd_dslot_r) [STAB_W-1:0];
  assign o_fold_done = fold_finish;

  rk_fifo #(
      .WIDTH(ITEM_W),
      .DEPTH(FIFO_DEPTH)
  ) u_entries (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(fifo_push),
      .o_push_ready(fifo_push_ready),
      .i_push_data (fifo_push_data),
      .o_pop_valid (fifo_pop_valid),
      .i_pop_ready (fifo_pop),
      .o_pop_data  (fifo_head),
      .o_count     (fifo_count)
  );

  // MERGE OF RING ENTRIES AND CUT BITS
  logic head_erasure;
  logic head_foreign;
  stab_t head_stab;
  logic [DROUND_W-1:0] head_dt;
  logic [EROUND_W-1:0] head_et;
  logic head_round0;
  logic cut_any;
  stab_t cut_head;
  logic out_free;
  logic emit_cut;
  logic emit_head;
  logic emit_end;
  logic cancel;
  logic skip;

  assign head_erasure = fifo_head[ENTRY_W];
  assign head_foreign = head_erasure && !fifo_head[ETYPES_LSB+LANE_TYPE];
  assign head_stab = fifo_head[STAB_W-1:0];
  assign head_dt = fifo_head[ENTRY_W-1:STAB_W] - ld_first_r[DROUND_W-1:0];
  assign head_et = fifo_head[ETYPES_LSB-1:QUBIT_W] - ld_first_r[EROUND_W-1:0];
  assign head_round0 = !head_erasure && (head_dt == '0);
  assign cut_any = |cut_work_r;
  assign cut_head = lowest_set(cut_work_r);
  assign out_free = !out_valid_r || i_load_ready;

  always_comb begin
    emit_cut  = 1'b0;
    emit_head = 1'b0;
    emit_end  = 1'b0;
    cancel    = 1'b0;
    skip      = 1'b0;
    if (ld_active_r && out_free) begin
      if (fifo_pop_valid) begin
        if (head_round0 && cut_any && (cut_head == head_stab)) begin
          cancel = 1'b1;
        end else if (cut_any && !(head_round0 && (head_stab < cut_head))) begin
          emit_cut = 1'b1;
        end else if (head_foreign) begin
          skip = 1'b1;
        end else begin
          emit_head = 1'b1;
        end
      end else if (fetch_done) begin
        if (cut_any) begin
          emit_cut = 1'b1;
        end else begin
          emit_end = 1'b1;
        end
      end
    end
  end

  assign fifo_pop = emit_head || cancel || skip;

  load_t head_load;
  always_comb begin
    head_load = '0;
    if (head_erasure) begin
      head_load.kind = LOAD_ERASURE;
      head_load.t = T_W'(head_et);
      head_load.a = fifo_head[QUBIT_W-1:RC_W];
      head_load.b = fifo_head[RC_W-1:0];
    end else begin
      head_load.kind = LOAD_DEFECT;
      head_load.t = T_W'(head_dt);
      head_load.a = head_stab[STAB_W-1:JJ_W];
      head_load.b = RC_W'(head_stab[JJ_W-1:0]);
    end
  end

  load_t cut_load;
  always_comb begin
    cut_load = '0;
    cut_load.kind = LOAD_DEFECT;
    cut_load.a = cut_head[STAB_W-1:JJ_W];
    cut_load.b = RC_W'(cut_head[JJ_W-1:0]);
  end

  // SEQUENCING
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ld_active_r <= 1'b0;
      fold_active_r <= 1'b0;
      rd_fold_r <= 1'b0;
      rd_defect_r <= 1'b0;
      rd_erasure_r <= 1'b0;
      out_valid_r <= 1'b0;
      dptr_r <= '0;
      dend_r <= '0;
      eptr_r <= '0;
      eend_r <= '0;
      fold_ptr_r <= '0;
      fold_end_r <= '0;
      cut_work_r <= '0;
    end else begin
      // Read tags
      rd_fold_r <= fold_read;
      rd_defect_r <= defect_read;
      rd_erasure_r <= erasure_read;

      // Job start
      if (i_start) begin
        ld_active_r <= 1'b1;
        ld_patch_r <= i_patch;
        ld_first_r <= i_first_round;
        dptr_r <= i_dstart;
        dend_r <= i_dend;
        eptr_r <= i_estart;
        eend_r <= i_eend;
        cut_work_r <= i_cut;
      end else begin
        if (defect_read) begin
          dptr_r <= dptr_r + 1'b1;
        end
        if (erasure_read) begin
          eptr_r <= eptr_r + 1'b1;
        end
        if (emit_cut || cancel) begin
          cut_work_r[cut_head] <= 1'b0;
        end
        if (emit_end) begin
          ld_active_r <= 1'b0;
        end
      end

      // Fold walk
      if (i_fold_start) begin
        fold_active_r <= 1'b1;
        fold_patch_r <= i_fold_patch;
        fold_ptr_r <= i_fold_begin;
        fold_end_r <= i_fold_end;
      end else if (fold_read) begin
        fold_ptr_r <= fold_ptr_r + 1'b1;
      end else if (fold_finish) begin
        fold_active_r <= 1'b0;
      end

      // Output register
      if (emit_cut || emit_head || emit_end) begin
        out_valid_r <= 1'b1;
      end else if (i_load_ready) begin
        out_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (defect_read || fold_read) begin
      rd_dslot_r <= fold_read ? fold_ptr_r[SLOT_W-1:0] : dptr_r[SLOT_W-1:0];
    end
    if (erasure_read) begin
      rd_eslot_r <= eptr_r[SLOT_W-1:0];
    end
    if (emit_end) begin
      out_r <= '{kind: LOAD_END, default: '0};
    end else if (emit_cut) begin
      out_r <= cut_load;
    end else if (emit_head) begin
      out_r <= head_load;
    end
  end

  assign o_load_valid = out_valid_r;
  assign o_load = out_r;
  assign o_idle = !ld_active_r && !out_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_load_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_load_valid && !i_load_ready |=> o_load_valid && $stable(
      o_load
  ));
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_idle);
  a_fold_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fold_start |-> !fold_active_r);
  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_push |-> fifo_push_ready);
  a_cut_round0_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      emit_cut |-> !(fifo_pop_valid && head_round0 && (head_stab < cut_head)));
  a_window_round_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      emit_head |-> (head_erasure ? (32'(head_et) < WIN_MAX) : (32'(head_dt) < WIN_MAX)));

  // Erasures of one type
  a_erasure_own_type :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      emit_head && head_erasure |-> fifo_head[ETYPES_LSB+LANE_TYPE]);
  a_skip_round0_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      skip |-> (head_et == '0) && (fifo_head[ENTRY_W-1:ETYPES_LSB] != '0));
`endif

endmodule
