// Detection bitmaps to sparse defect and erasure entries, one cycle per entry and per beat.
module rk_defect_compressor
  import rk_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    // Detection beats
    input  logic      i_det_valid,
    output logic      o_det_ready,
    input  det_beat_t i_det_beat,
    // Sparse events
    output logic      o_evt_valid,
    input  logic      i_evt_ready,
    output evt_t      o_evt,
    // Statistics
    output logic      o_ev_defect_x,
    output logic      o_ev_defect_z,
    output logic      o_busy
);

  localparam int BIT_INDEX_W = $clog2(SYN_DATA_W);
  localparam int OUT_DEPTH = 2;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS_PER_PACKET - 1);

  typedef struct packed {
    patch_t patch;
    round_t round;
    logic   first;
    logic   final_round;
    logic   gap;
    round_t gap_size;
    stamp_t stamp;
  } round_header_t;

  // ROUND HEADER
  round_header_t det_header;

  always_comb begin
    det_header.patch       = i_det_beat.patch;
    det_header.round       = i_det_beat.round;
    det_header.first       = i_det_beat.first;
    det_header.final_round = i_det_beat.final_round;
    det_header.gap         = i_det_beat.gap;
    det_header.gap_size    = i_det_beat.gap_size;
    det_header.stamp       = i_det_beat.stamp;
  end

  // WORK BEAT
  logic work_valid_r;
  logic [SYN_DATA_W-1:0] work_bits_r;  // bits not yet sent
  logic [SYN_DATA_W-1:0] work_ref_only_r;  // erasures of a prepared reference alone
  logic [NUM_TYPES-1:0] work_prepared_r;
  logic work_end_r;  // round end still owed after the bits
  logic [BEAT_W-1:0] work_beat_r;
  round_header_t work_header_r;
  logic [NUM_TYPES-1:0] round_prepared_r;  // the round's beat 0, set on a reference only

  logic [SYN_DATA_W-1:0] lowest;
  logic [SYN_DATA_W-1:0] remaining;
  logic [BIT_INDEX_W-1:0] lowest_index;
  logic bits_left;
  logic push_ready;
  logic send_bit;
  logic send_end;
  logic work_done;
  logic det_fire;
  logic load_work;
  logic [SYN_DATA_W-1:0] det_bits;

  // Lowest set bit
  always_comb begin
    logic seen;
    seen = 1'b0;
    lowest_index = '0;
    for (int k = 0; k < SYN_DATA_W; k++) begin
      lowest[k] = work_bits_r[k] && !seen;
      seen = seen || work_bits_r[k];
    end
    for (int k = 0; k < SYN_DATA_W; k++) begin
      if (lowest[k]) begin
        lowest_index = lowest_index | BIT_INDEX_W'(k);
      end
    end
  end

  assign remaining = work_bits_r & ~lowest;
  assign bits_left = (work_bits_r != '0);

  assign send_bit = work_valid_r && bits_left && push_ready;
  assign send_end = work_valid_r && !bits_left && work_end_r && push_ready;
  assign work_done = work_valid_r &&
      ((!bits_left && !work_end_r) || (send_bit && (remaining == '0) && !work_end_r) || send_end);

  assign o_det_ready = !work_valid_r || work_done;
  assign det_fire = i_det_valid && o_det_ready;

  assign det_bits = i_det_beat.data | i_det_beat.ref_data;

  // Empty beats other than the last are consumed without a work cycle
  assign load_work = det_fire && ((det_bits != '0) || (i_det_beat.beat == LAST_BEAT));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      work_valid_r <= 1'b0;
    end else if (det_fire || work_done) begin
      work_valid_r <= load_work;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_work) begin
      work_bits_r <= det_bits;
      work_ref_only_r <= i_det_beat.ref_data & ~i_det_beat.data;
      work_prepared_r <= i_det_beat.prepared;
      work_end_r <= (i_det_beat.beat == LAST_BEAT);
      work_beat_r <= i_det_beat.beat;
      work_header_r <= det_header;
    end else begin
      if (send_bit) begin
        work_bits_r <= remaining;
      end
      if (send_end) begin
        work_end_r <= 1'b0;
      end
    end
  end

  // The round end carries the prepared types of beat 0, because round 0's erasure beats carry
  // them too, for their reference erasures.
  always_ff @(posedge i_clk) begin
    if (det_fire && (i_det_beat.beat == '0)) begin
      round_prepared_r <= i_det_beat.prepared;
    end
  end

  // EVENT
  logic erasure_beat;
  logic z_beat;
  logic ref_only;
  evt_t event_out;

  assign erasure_beat = work_beat_r[BEAT_W-1];
  assign z_beat = work_beat_r[BEAT_W-2];
  assign ref_only = |(work_ref_only_r & lowest);

  always_comb begin
    event_out.patch       = work_header_r.patch;
    event_out.round       = work_header_r.round;
    event_out.first       = work_header_r.first;
    event_out.final_round = work_header_r.final_round;
    event_out.gap         = work_header_r.gap;
    event_out.gap_size    = work_header_r.gap_size;
    event_out.stamp       = work_header_r.stamp;
    event_out.types       = '0;
    event_out.prepared    = '0;
    if (!bits_left) begin
      event_out.kind     = EVT_ROUND_END;
      event_out.index    = '0;
      event_out.prepared = round_prepared_r;
    end else if (erasure_beat) begin
      event_out.kind  = EVT_ERASURE;
      event_out.index = {work_beat_r[BEAT_W-2:0], lowest_index};
      event_out.types = ref_only ? work_prepared_r : '1;
    end else begin
      event_out.kind  = z_beat ? EVT_DEFECT_Z : EVT_DEFECT_X;
      event_out.index = {1'b0, work_beat_r[0], lowest_index};
    end
  end

  // OUTPUT QUEUE
  logic evt_fire;
  logic [OUT_COUNT_W-1:0] out_count;

  rk_fifo #(
      .WIDTH($bits(evt_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(send_bit || send_end),
      .o_push_ready(push_ready),
      .i_push_data (event_out),
      .o_pop_valid (o_evt_valid),
      .i_pop_ready (i_evt_ready),
      .o_pop_data  (o_evt),
      .o_count     (out_count)
  );

  assign evt_fire = o_evt_valid && i_evt_ready;

  // STATISTICS
  logic ev_defect_x_r;
  logic ev_defect_z_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_defect_x_r <= 1'b0;
      ev_defect_z_r <= 1'b0;
    end else begin
      ev_defect_x_r <= evt_fire && (o_evt.kind == EVT_DEFECT_X);
      ev_defect_z_r <= evt_fire && (o_evt.kind == EVT_DEFECT_Z);
    end
  end

  assign o_ev_defect_x = ev_defect_x_r;
  assign o_ev_defect_z = ev_defect_z_r;

  assign o_busy = work_valid_r || (out_count != '0) || ev_defect_x_r || ev_defect_z_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [BEAT_W-1:0] next_beat_r;
  round_header_t round_header_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_beat_r <= '0;
    end else if (det_fire) begin
      next_beat_r <= i_det_beat.beat + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (det_fire) begin
      round_header_r <= det_header;
    end
  end

  // verilog_format: off
  a_det_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_det_valid && !o_det_ready |=> i_det_valid && $stable(i_det_beat));
  a_evt_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_evt_valid && !i_evt_ready |=> o_evt_valid && $stable(o_evt));
  // verilog_format: on
  a_evt_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_evt_valid));
  a_beats_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      det_fire |-> i_det_beat.beat == next_beat_r);
  a_round_header_constant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      det_fire && (i_det_beat.beat != '0) |-> det_header == round_header_r);
  a_no_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      work_valid_r && (bits_left || work_end_r) && !push_ready |-> !work_done);
  a_end_only_on_last_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      work_valid_r && work_end_r |-> work_beat_r == LAST_BEAT);
  a_defect_upper_bit_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_evt_valid && (o_evt.kind == EVT_DEFECT_X || o_evt.kind == EVT_DEFECT_Z) |->
      !o_evt.index[QUBIT_W-1]);

  // Prepared reference
  a_ref_data_on_erasure_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      det_fire && !i_det_beat.beat[BEAT_W-1] |-> i_det_beat.ref_data == '0);
  a_ref_data_with_type :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      det_fire && (i_det_beat.ref_data != '0) |-> $onehot(
      i_det_beat.prepared
  ));
  a_ref_only_on_erasure_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      work_valid_r && !erasure_beat |-> work_ref_only_r == '0);
  a_erasure_types :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_evt_valid && (o_evt.kind == EVT_ERASURE) |-> (o_evt.types == '1) || $onehot(
      o_evt.types
  ));
  a_types_on_erasures_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_evt_valid && (o_evt.kind != EVT_ERASURE) |-> o_evt.types == '0);
  a_prepared_on_round_end_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_evt_valid && (o_evt.kind != EVT_ROUND_END) |-> o_evt.prepared == '0);
`endif

endmodule
