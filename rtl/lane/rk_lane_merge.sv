// Commit merge: the peeler's packets with the predecoder's corrections added, in job order.
module rk_lane_merge
  import rk_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    // Predecoder order records and corrections
    input  logic       i_order_valid,
    output logic       o_order_ready,
    input  pre_order_t i_order,
    input  logic       i_corr_valid,
    output logic       o_corr_ready,
    input  pre_corr_t  i_corr,
    // Peeler streams
    input  logic       i_peel_commit_valid,
    output logic       o_peel_commit_ready,
    input  commit_t    i_peel_commit,
    input  logic       i_peel_cut_valid,
    output logic       o_peel_cut_ready,
    input  cut_t       i_peel_cut,
    // Commit start of the current job
    output logic       o_job_commit,
    output window_id_t o_job_id,
    // Lane streams
    output logic       o_commit_valid,
    input  logic       i_commit_ready,
    output commit_t    o_commit,
    output logic       o_cut_valid,
    input  logic       i_cut_ready,
    output cut_t       o_cut,
    output logic       o_busy
);

  localparam int OUT_DEPTH = 2;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef enum logic [2:0] {
    M_HEAD,
    M_BODY,
    M_PRE,
    M_END,
    M_WAIT
  } phase_e;

  // CURRENT JOB
  logic job_valid_r;
  logic engine_r;
  logic keep_r;  // the predecoder's corrections are committed
  logic cut_done_r;
  phase_e phase_r;
  commit_t head_r;

  logic order_take;
  logic job_done;
  commit_t own_head;

  assign o_order_ready = !job_valid_r;
  assign order_take = i_order_valid && o_order_ready;

  always_comb begin
    own_head = '0;
    own_head.kind = COMMIT_HEADER;
    own_head.patch = i_order.job.patch;
    own_head.seq = i_order.job.seq;
    own_head.first_round = i_order.job.first_round;
    own_head.commit_len = i_order.job.commit_len;
    own_head.status = STATUS_OK;
    own_head.flush = i_order.job.flush;
    own_head.close_time = i_order.job.close_time;
  end

  // STREAM STEERING
  logic commit_push;
  logic commit_room;
  commit_t commit_word;
  logic cut_push;
  logic cut_room;
  cut_t cut_word;
  logic corr_take;
  logic closing;

  assign closing = (phase_r == M_END) || (phase_r == M_WAIT);

  always_comb begin
    commit_push = 1'b0;
    commit_word = head_r;
    o_peel_commit_ready = 1'b0;
    o_corr_ready = 1'b0;
    cut_push = 1'b0;
    cut_word = '{kind: CUT_TOGGLE, stab: i_corr.stab, status: STATUS_OK};
    o_peel_cut_ready = 1'b0;

    if (job_valid_r) begin
      case (phase_r)
        M_HEAD: begin
          if (engine_r) begin
            commit_push = i_peel_commit_valid;
            commit_word = i_peel_commit;
            o_peel_commit_ready = commit_room;
          end else begin
            commit_push = 1'b1;
          end
        end

        M_BODY: begin
          if (i_peel_commit_valid && (i_peel_commit.kind != COMMIT_END)) begin
            commit_push = 1'b1;
            commit_word = i_peel_commit;
            o_peel_commit_ready = commit_room;
          end
        end

        M_PRE: begin
          if (i_corr_valid) begin
            case (i_corr.kind)
              PRE_TOGGLE: begin
                commit_push = keep_r;
                commit_word.kind = COMMIT_TOGGLE;
                commit_word.t = i_corr.t;
                commit_word.qubit = i_corr.qubit;
                o_corr_ready = !keep_r || commit_room;
              end
              PRE_CUT: begin
                cut_push = keep_r;
                o_corr_ready = !keep_r || cut_room;
              end
              default: o_corr_ready = 1'b1;
            endcase
          end
        end

        M_END: begin
          if (engine_r) begin
            commit_push = i_peel_commit_valid;
            commit_word = i_peel_commit;
            o_peel_commit_ready = commit_room;
          end else begin
            commit_push = 1'b1;
            commit_word.kind = COMMIT_END;
          end
        end

        default: ;
      endcase

      // The peeler's cut toggles go out whenever the predecoder does not use the queue, and its
      // done waits until the predecoder's cut toggles are out.
      if (!cut_push && !cut_done_r) begin
        if (engine_r) begin
          if (i_peel_cut_valid && ((i_peel_cut.kind == CUT_TOGGLE) || closing)) begin
            cut_push = 1'b1;
            cut_word = i_peel_cut;
            o_peel_cut_ready = cut_room;
          end
        end else if (closing) begin
          cut_push = 1'b1;
          cut_word = '{kind: CUT_DONE, stab: '0, status: STATUS_OK};
        end
      end
    end
  end

  assign corr_take = i_corr_valid && o_corr_ready;

  // SEQUENCE
  logic commit_fire;
  logic cut_done_fire;

  assign commit_fire = commit_push && commit_room;
  assign cut_done_fire = cut_push && cut_room && (cut_word.kind == CUT_DONE);
  assign job_done = (phase_r == M_WAIT) && (cut_done_r || cut_done_fire);
  assign o_job_commit = job_valid_r && (phase_r == M_HEAD) && commit_fire;
  assign o_job_id = '{patch: head_r.patch, seq: head_r.seq};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_valid_r <= 1'b0;
      phase_r <= M_HEAD;
      cut_done_r <= 1'b0;
      keep_r <= 1'b0;
    end else begin
      if (cut_done_fire) begin
        cut_done_r <= 1'b1;
      end

      if (order_take) begin
        job_valid_r <= 1'b1;
        phase_r <= M_HEAD;
        cut_done_r <= 1'b0;
      end else if (job_done) begin
        job_valid_r <= 1'b0;
      end

      case (phase_r)
        M_HEAD: begin
          if (job_valid_r && commit_fire) begin
            keep_r  <= (commit_word.status == STATUS_OK);
            phase_r <= engine_r ? M_BODY : M_PRE;
          end
        end
        M_BODY: begin
          if (i_peel_commit_valid && (i_peel_commit.kind == COMMIT_END)) begin
            phase_r <= M_PRE;
          end
        end
        M_PRE: begin
          if (corr_take && (i_corr.kind == PRE_END)) begin
            phase_r <= M_END;
          end
        end
        M_END: begin
          if (commit_fire) begin
            phase_r <= M_WAIT;
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (order_take) begin
      engine_r <= i_order.engine;
      head_r   <= own_head;
    end
  end

  // OUTPUT QUEUES
  // Both lane outputs come from queue flops.
  logic commit_ready_raw;
  logic cut_ready_raw;
  logic [OUT_COUNT_W-1:0] commit_count;
  logic [OUT_COUNT_W-1:0] cut_count;

  assign commit_room = commit_ready_raw;
  assign cut_room = cut_ready_raw;

  rk_fifo #(
      .WIDTH($bits(commit_t)),
      .DEPTH(OUT_DEPTH)
  ) u_commit_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(commit_push),
      .o_push_ready(commit_ready_raw),
      .i_push_data (commit_word),
      .o_pop_valid (o_commit_valid),
      .i_pop_ready (i_commit_ready),
      .o_pop_data  (o_commit),
      .o_count     (commit_count)
  );

  rk_fifo #(
      .WIDTH($bits(cut_t)),
      .DEPTH(OUT_DEPTH)
  ) u_cut_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(cut_push),
      .o_push_ready(cut_ready_raw),
      .i_push_data (cut_word),
      .o_pop_valid (o_cut_valid),
      .i_pop_ready (i_cut_ready),
      .o_pop_data  (o_cut),
      .o_count     (cut_count)
  );

  assign o_busy = job_valid_r || (commit_count != '0) || (cut_count != '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_order_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_order_valid && !o_order_ready |=> i_order_valid && $stable(
      i_order
  ));
  a_corr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_corr_valid && !o_corr_ready |=> i_corr_valid && $stable(
      i_corr
  ));
  a_peel_commit_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_peel_commit_valid && !o_peel_commit_ready |=> i_peel_commit_valid && $stable(
      i_peel_commit
  ));
  a_peel_cut_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_peel_cut_valid && !o_peel_cut_ready |=> i_peel_cut_valid && $stable(
      i_peel_cut
  ));
  a_discard_to_engine :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_order_valid && i_order.job.discard |-> i_order.engine);
  a_peel_header_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_valid_r && engine_r && (phase_r == M_HEAD) && i_peel_commit_valid |->
      i_peel_commit.kind == COMMIT_HEADER);
  a_peel_packet_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_valid_r && engine_r && (phase_r != M_WAIT) && i_peel_commit_valid |->
      (i_peel_commit.patch == head_r.patch) && (i_peel_commit.seq == head_r.seq));
  a_peeler_only_for_engine :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(job_valid_r && engine_r) |-> !o_peel_commit_ready && !o_peel_cut_ready);
  a_corr_in_turn :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_corr_ready |-> phase_r == M_PRE);
  a_done_after_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cut_done_fire |-> closing);
`endif

endmodule
