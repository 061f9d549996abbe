// Local predecoder that resolves isolated pairs and boundary singles and passes the rest on.
module rk_predecoder
  import rk_pkg::*;
  import rk_lattice_pkg::*;
#(
    parameter stype_e TYPE = TYPE_X
) (
    input  logic       i_clk,
    input  logic       i_rst_n,
    // Jobs and window contents
    input  logic       i_job_valid,
    output logic       o_job_ready,
    input  job_t       i_job,
    input  logic       i_load_valid,
    output logic       o_load_ready,
    input  load_t      i_load,
    // Weight apply
    output logic       o_wt_apply_req,
    output patch_t     o_wt_apply_patch,
    output seq_t       o_wt_apply_seq,
    input  logic       i_wt_apply_done,
    input  dist_mask_t i_wt_uniform,
    // Engine
    output logic       o_eng_job_valid,
    input  logic       i_eng_job_ready,
    output job_t       o_eng_job,
    output logic       o_eng_load_valid,
    input  logic       i_eng_load_ready,
    output load_t      o_eng_load,
    // Commit merge
    output logic       o_order_valid,
    input  logic       i_order_ready,
    output pre_order_t o_order,
    output logic       o_corr_valid,
    input  logic       i_corr_ready,
    output pre_corr_t  o_corr,
    output logic       o_busy
);

  // SIZES
  localparam int STORE_DEPTH = 320;  // defects of a window that fits the array
  localparam int STORE_ADDR_W = $clog2(STORE_DEPTH);
  localparam int STORE_COUNT_W = STORE_ADDR_W + 1;
  localparam int PACK = 4;  // store entries a RAM word
  localparam int PACK_W = $clog2(PACK);
  localparam int CORR_DEPTH = 1024;
  localparam int CORR_ADDR_W = $clog2(CORR_DEPTH);
  localparam int CORR_PTR_W = CORR_ADDR_W + 1;
  localparam int JOB_CORR_MAX = STORE_DEPTH + 1;  // one record per defect, then PRE_END
  localparam int SLOTS = 32;  // isolation array entries
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int IN_DEPTH = 2;
  localparam int ENG_DEPTH = 4;
  localparam int TAIL_DEPTH = 4;
  localparam int ENG_COUNT_W = $clog2(ENG_DEPTH + 1);
  localparam int CORR_OUT_DEPTH = 4;
  localparam int CORR_OUT_COUNT_W = $clog2(CORR_OUT_DEPTH + 1);
  localparam int ORDER_DEPTH = 2;
  localparam int LOAD_W = $bits(load_t);
  localparam int CORR_W = $bits(pre_corr_t);
  localparam int CORR_WORDS = CORR_DEPTH / PACK;
  localparam int ORDER_W = $bits(pre_order_t);

  typedef struct packed {
    logic  escalate;
    node_t node;
  } store_entry_t;

  localparam int STORE_W = $bits(store_entry_t);
  localparam int REGION_WORDS = 1 << (STORE_ADDR_W - PACK_W);
  localparam int STORE_WORDS = 2 * REGION_WORDS;  // one region fills while the other streams

  // Correction record as stored, with the stabilizer of a cut in the qubit field
  typedef struct packed {
    pre_corr_kind_e kind;
    wround_t t;
    qubit_t payload;
  } corr_entry_t;

  localparam int CORR_ENTRY_W = $bits(corr_entry_t);

  typedef enum logic [3:0] {
    S_IDLE,
    S_APPLY,
    S_WAIT,
    S_DEFECTS,
    S_DRAIN,
    S_ORDER,
    S_HANDOFF,
    S_TAIL,
    S_CONSUME
  } state_e;

  typedef enum logic [1:0] {
    O_IDLE,
    O_ENG_JOB,
    O_STREAM,
    O_TAIL
  } out_state_e;

  // Engine job waiting for the output side
  typedef struct packed {
    job_t job;
    logic [STORE_COUNT_W-1:0] count;
    logic overflow;
    logic region;
  } handoff_t;

  state_e state_r;
  job_t job_r;
  radius_t radius_r;
  radius_t horizon_r;  // max(R, (d-1)/2)
  logic [(1<<T_W)-1:0] erased_rounds_r;  // bit t set by an erasure near round t
  logic bypass_r;
  logic overflow_r;
  logic escalated_r;
  logic region_r;
  logic hand_valid_r;
  handoff_t hand_r;
  out_state_e out_state_r;
  handoff_t out_r;

  // INPUT BUFFER
  // Load entries are taken only once the job's weights are applied, and a job that goes to the
  // engine unchanged takes them only once the engine has started it. The engine then sees its load in
  // the same order against its own job as without the predecoder.
  logic in_valid;
  logic in_pop;
  load_t in_load;
  logic [$clog2(IN_DEPTH+1)-1:0] in_count;
  logic load_open;
  logic in_room;

  assign o_load_ready = in_room && load_open;

  rk_fifo #(
      .WIDTH(LOAD_W),
      .DEPTH(IN_DEPTH)
  ) u_in_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_load_valid && load_open),
      .o_push_ready(in_room),
      .i_push_data (i_load),
      .o_pop_valid (in_valid),
      .i_pop_ready (in_pop),
      .o_pop_data  (in_load),
      .o_count     (in_count)
  );

  logic  in_defect;
  node_t in_node;

  assign in_defect = in_valid && (in_load.kind == LOAD_DEFECT);
  assign in_node   = {in_load.t, in_load.a, in_load.b[JJ_W-1:0]};

  // JOB SETUP
  // Distance 3 + 2k is class k, and d / 2 = k + 1 for odd d
  function automatic logic uniform_bit(input dist_mask_t mask, input logic [DIST_W-2:0] half);
    logic [DIST_W-2:0] k;
    k = half - 1'b1;
    return (32'(k) < NUM_DIST_CLASSES) ? mask[k] : 1'b0;
  endfunction

  logic job_take;
  logic apply_finish;
  logic bypass;

  logic [(1<<T_W)-1:0] erasure_pad;

  assign job_take = i_job_valid && o_job_ready;
  assign erasure_pad = (1 << T_W)'(i_job.erasure_rounds);
  assign apply_finish = (state_r == S_APPLY) && i_wt_apply_done;
  assign bypass = job_r.discard || !job_r.predecoder_en || !uniform_bit(
      i_wt_uniform, job_r.distance[DIST_W-1:1]
  );

  radius_t job_radius;
  radius_t job_half;

  radius_t job_horizon;
  logic [(1<<T_W)-1:0] erasure_near;

  assign job_half    = radius_t'(i_job.distance >> 1);
  assign job_radius  = (i_job.radius != '0) ? i_job.radius : job_half;
  assign job_horizon = (job_radius > job_half) ? job_radius : job_half;

  // Rounds within the horizon plus one of an erasure
  always_comb begin
    erasure_near = erasure_pad;
    for (int k = 1; k <= (1 << RADIUS_W); k++) begin
      if (k <= int'(job_horizon) + 1) begin
        erasure_near = erasure_near | (erasure_pad << k) | (erasure_pad >> k);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_take) begin
      job_r <= i_job;
      radius_r <= job_radius;
      horizon_r <= job_horizon;
      erased_rounds_r <= erasure_near;
    end
  end

  // ISOLATION ARRAY
  logic insert;
  logic overflow_hit;
  logic array_empty;
  logic retire;
  node_t retire_node;
  logic resolved;
  logic edge_valid;
  pre_corr_t edge_corr;
  logic unpair;
  logic [SLOT_W-1:0] unpair_back;
  logic unpair_r;  // store write of an unpaired lower end, array held

  rk_predecoder_array #(
      .TYPE (TYPE),
      .SLOTS(SLOTS)
  ) u_array (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_distance     (job_r.distance),
      .i_length       (job_r.length),
      .i_commit_len   (job_r.commit_len),
      .i_top_open     (job_r.top_open),
      .i_bottom_open  (job_r.bottom_open),
      .i_single_round (job_r.single_round),
      .i_radius       (radius_r),
      .i_horizon      (horizon_r),
      .i_erased_rounds(erased_rounds_r),
      .i_overflow     (overflow_r),
      .i_defect_valid ((state_r == S_DEFECTS) && in_defect && !unpair_r),
      .i_defect       (in_node),
      .i_drain        ((state_r == S_DRAIN) && !unpair_r),
      .o_insert       (insert),
      .o_overflow     (overflow_hit),
      .o_empty        (array_empty),
      .o_retire       (retire),
      .o_retire_node  (retire_node),
      .o_resolved     (resolved),
      .o_corr_valid   (edge_valid),
      .o_corr         (edge_corr),
      .o_unpair       (unpair),
      .o_unpair_back  (unpair_back)
  );

  // DEFECT STORE
  // Every retired defect is kept with its decision, so an overflow can still send all of them.
  logic [STORE_COUNT_W-1:0] store_count_r;
  logic store_wr_en_r;
  logic store_wr_en;
  logic [STORE_ADDR_W-1:0] store_wr_index_r;
  logic store_wr_region_r;
  store_entry_t store_wr_data_r;
  logic store_rd_en;
  logic [STORE_COUNT_W-1:0] stream_index_r;
  logic stream_pending_r;
  logic [PACK_W-1:0] stream_lane_r;
  logic [PACK*STORE_W-1:0] store_rd_word;
  store_entry_t store_rd_data;
  logic [PACK*STORE_W-1:0] store_wr_mask;
  logic [ENG_COUNT_W-1:0] eng_count;

  // The write stages are flops that the first reset edge has not yet cleared, so reset also holds
  // their enables off.
  assign store_wr_en = store_wr_en_r && i_rst_n;
  assign store_wr_mask = (PACK * STORE_W)'({STORE_W{1'b1}}) <<
      (STORE_W * store_wr_index_r[PACK_W-1:0]);
  assign store_rd_en = (out_state_r == O_STREAM) && (stream_index_r < out_r.count) &&
      (32'(eng_count) + 32'(stream_pending_r) < ENG_DEPTH);

  logic [STORE_ADDR_W-1:0] unpair_index_r;
  node_t unpair_node_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      store_wr_en_r <= 1'b0;
      stream_pending_r <= 1'b0;
      unpair_r <= 1'b0;
    end else begin
      store_wr_en_r <= retire || unpair_r;
      stream_pending_r <= store_rd_en;
      unpair_r <= retire && unpair;
    end
  end

  // Unpaired lower end
  // It was stored as resolved. The array holds still for one cycle, so its rewrite has the write port.
  always_ff @(posedge i_clk) begin
    if (retire && unpair) begin
      unpair_index_r <= store_count_r[STORE_ADDR_W-1:0] - STORE_ADDR_W'(unpair_back);
      unpair_node_r  <= {retire_node[NODE_W-1-:T_W] - 1'b1, retire_node[STAB_W-1:0]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (store_rd_en) begin
      stream_lane_r <= stream_index_r[PACK_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (retire) begin
      store_wr_index_r  <= store_count_r[STORE_ADDR_W-1:0];
      store_wr_region_r <= region_r;
      store_wr_data_r   <= '{escalate: !resolved, node: retire_node};
    end else if (unpair_r) begin
      store_wr_index_r <= unpair_index_r;
      store_wr_data_r  <= '{escalate: 1'b1, node: unpair_node_r};
    end
  end

  rk_sram_1r1w #(
      .DEPTH(STORE_WORDS),
      .WIDTH(PACK * STORE_W)
  ) u_store (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (store_rd_en),
      .i_rd_addr({out_r.region, stream_index_r[STORE_ADDR_W-1:PACK_W]}),
      .o_rd_data(store_rd_word),
      .i_wr_en  (store_wr_en),
      .i_wr_addr({store_wr_region_r, store_wr_index_r[STORE_ADDR_W-1:PACK_W]}),
      .i_wr_data({PACK{store_wr_data_r}}),
      .i_wr_mask(store_wr_mask)
  );

  assign store_rd_data = store_rd_word[STORE_W*stream_lane_r+:STORE_W];

  // CORRECTION STORE
  logic [CORR_PTR_W-1:0] corr_wr_ptr_r;
  logic [CORR_PTR_W-1:0] corr_job_ptr_r;
  logic [CORR_PTR_W-1:0] corr_commit_ptr_r;
  logic [CORR_PTR_W-1:0] corr_rd_ptr_r;
  logic corr_room_r;
  logic corr_issue;
  pre_corr_t corr_issue_data;
  corr_entry_t corr_issue_entry;
  logic corr_wr_en_r;
  logic corr_wr_end_r;
  logic [CORR_PTR_W-1:0] corr_wr_at_r;
  corr_entry_t corr_wr_data_r;
  logic [PACK_W-1:0] corr_lane_r;
  logic [PACK*CORR_ENTRY_W-1:0] corr_rd_word;
  corr_entry_t corr_rd_entry;
  logic [PACK*CORR_ENTRY_W-1:0] corr_wr_mask;
  logic corr_rd_en;
  logic corr_pending_r;
  pre_corr_t corr_rd_data;
  logic [CORR_OUT_COUNT_W-1:0] corr_out_count;
  logic order_push;
  logic order_ready;
  logic [CORR_PTR_W-1:0] corr_used;

  assign corr_issue = edge_valid || order_push;

  always_comb begin
    corr_issue_data = edge_corr;
    if (order_push) begin
      corr_issue_data = '{kind: PRE_END, default: '0};
    end
  end

  assign corr_rd_en = (corr_rd_ptr_r != corr_commit_ptr_r) &&
      (32'(corr_out_count) + 32'(corr_pending_r) < CORR_OUT_DEPTH);
  assign corr_used = corr_wr_ptr_r - corr_rd_ptr_r;
  assign corr_wr_mask = (PACK * CORR_ENTRY_W)'({CORR_ENTRY_W{1'b1}}) <<
      (CORR_ENTRY_W * corr_wr_at_r[PACK_W-1:0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corr_wr_ptr_r <= '0;
      corr_job_ptr_r <= '0;
      corr_commit_ptr_r <= '0;
      corr_rd_ptr_r <= '0;
      corr_room_r <= 1'b0;
      corr_wr_en_r <= 1'b0;
      corr_wr_end_r <= 1'b0;
      corr_pending_r <= 1'b0;
    end else begin
      corr_room_r <= (32'(corr_used) + JOB_CORR_MAX <= CORR_DEPTH);
      if (job_take) begin
        corr_job_ptr_r <= corr_wr_ptr_r;
      end
      if (overflow_hit) begin
        corr_wr_ptr_r <= corr_job_ptr_r;
      end else if (corr_issue) begin
        corr_wr_ptr_r <= corr_wr_ptr_r + 1'b1;
      end
      corr_wr_en_r  <= corr_issue;
      corr_wr_end_r <= order_push;
      if (corr_wr_en_r && corr_wr_end_r) begin
        corr_commit_ptr_r <= corr_wr_at_r + 1'b1;
      end
      if (corr_rd_en) begin
        corr_rd_ptr_r <= corr_rd_ptr_r + 1'b1;
      end
      corr_pending_r <= corr_rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (corr_issue) begin
      corr_wr_at_r   <= corr_wr_ptr_r;
      corr_wr_data_r <= corr_issue_entry;
    end
  end

  rk_sram_1r1w #(
      .DEPTH(CORR_WORDS),
      .WIDTH(PACK * CORR_ENTRY_W)
  ) u_corr_store (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_rd_en(corr_rd_en),
      .i_rd_addr(corr_rd_ptr_r[CORR_ADDR_W-1:PACK_W]),
      .o_rd_data(corr_rd_word),
      .i_wr_en(corr_wr_en_r && i_rst_n),
      .i_wr_addr(corr_wr_at_r[CORR_ADDR_W-1:PACK_W]),
      .i_wr_data({PACK{corr_wr_data_r}}),
      .i_wr_mask(corr_wr_mask)
  );

  always_ff @(posedge i_clk) begin
    if (corr_rd_en) begin
      corr_lane_r <= corr_rd_ptr_r[PACK_W-1:0];
    end
  end

  assign corr_rd_entry = corr_rd_word[CORR_ENTRY_W*corr_lane_r+:CORR_ENTRY_W];

  always_comb begin
    corr_issue_entry.kind = corr_issue_data.kind;
    corr_issue_entry.t = corr_issue_data.t;
    corr_issue_entry.payload = (corr_issue_data.kind == PRE_CUT) ? QUBIT_W'(corr_issue_data.stab) :
        corr_issue_data.qubit;
    corr_rd_data = '0;
    corr_rd_data.kind = corr_rd_entry.kind;
    if (corr_rd_entry.kind == PRE_CUT) begin
      corr_rd_data.stab = corr_rd_entry.payload[STAB_W-1:0];
    end else begin
      corr_rd_data.t = corr_rd_entry.t;
      corr_rd_data.qubit = corr_rd_entry.payload;
    end
  end

  logic corr_out_ready;

  rk_fifo #(
      .WIDTH(CORR_W),
      .DEPTH(CORR_OUT_DEPTH)
  ) u_corr_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(corr_pending_r),
      .o_push_ready(corr_out_ready),
      .i_push_data (corr_rd_data),
      .o_pop_valid (o_corr_valid),
      .i_pop_ready (i_corr_ready),
      .o_pop_data  (o_corr),
      .o_count     (corr_out_count)
  );

  // ORDER RECORDS
  logic engine;
  pre_order_t order_record;
  logic [$clog2(ORDER_DEPTH+1)-1:0] order_count;

  assign engine = bypass_r || overflow_r || escalated_r;
  assign order_record = '{job: job_r, engine: engine};
  assign order_push = (state_r == S_ORDER) && order_ready;

  rk_fifo #(
      .WIDTH(ORDER_W),
      .DEPTH(ORDER_DEPTH)
  ) u_order_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(state_r == S_ORDER),
      .o_push_ready(order_ready),
      .i_push_data (order_record),
      .o_pop_valid (o_order_valid),
      .i_pop_ready (i_order_ready),
      .o_pop_data  (o_order),
      .o_count     (order_count)
  );

  // TAIL
  // The rest of a job's load after its stored defects, or all of it when the job bypasses the
  // array, goes through this FIFO. The input side can then take the next job while the output side
  // still streams the stored defects.
  logic tail_push;
  logic tail_ready;
  logic tail_valid;
  logic tail_pop;
  load_t tail_load;
  logic [$clog2(TAIL_DEPTH+1)-1:0] tail_count;

  assign tail_push = (state_r == S_TAIL) && in_valid;

  rk_fifo #(
      .WIDTH(LOAD_W),
      .DEPTH(TAIL_DEPTH)
  ) u_tail_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(tail_push),
      .o_push_ready(tail_ready),
      .i_push_data (in_load),
      .o_pop_valid (tail_valid),
      .i_pop_ready (tail_pop),
      .o_pop_data  (tail_load),
      .o_count     (tail_count)
  );

  assign in_pop = insert || (tail_push && tail_ready) || ((state_r == S_CONSUME) && in_valid);

  // ENGINE LOAD
  logic  eng_push;
  load_t eng_push_data;
  logic  eng_ready;
  logic  stream_push;

  assign stream_push = stream_pending_r && (store_rd_data.escalate || out_r.overflow);
  assign tail_pop = (out_state_r == O_TAIL) && eng_ready;
  assign eng_push = stream_push || (tail_pop && tail_valid);

  always_comb begin
    eng_push_data = tail_load;
    if (stream_pending_r) begin
      eng_push_data.kind = LOAD_DEFECT;
      eng_push_data.t = store_rd_data.node[NODE_W-1-:T_W];
      eng_push_data.a = store_rd_data.node[STAB_W-1:JJ_W];
      eng_push_data.b = RC_W'(store_rd_data.node[JJ_W-1:0]);
    end
  end

  rk_fifo #(
      .WIDTH(LOAD_W),
      .DEPTH(ENG_DEPTH)
  ) u_eng_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(eng_push),
      .o_push_ready(eng_ready),
      .i_push_data (eng_push_data),
      .o_pop_valid (o_eng_load_valid),
      .i_pop_ready (i_eng_load_ready),
      .o_pop_data  (o_eng_load),
      .o_count     (eng_count)
  );

  // INPUT SEQUENCER
  // A job's defects enter only while no handoff waits, so the region they fill is never the one
  // being streamed.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      bypass_r <= 1'b0;
      overflow_r <= 1'b0;
      escalated_r <= 1'b0;
      store_count_r <= '0;
      region_r <= 1'b0;
      hand_valid_r <= 1'b0;
    end else begin
      if (retire) begin
        store_count_r <= store_count_r + 1'b1;
        if (!resolved) begin
          escalated_r <= 1'b1;
        end
      end
      if ((out_state_r == O_IDLE) && hand_valid_r) begin
        hand_valid_r <= 1'b0;
      end
      case (state_r)
        S_IDLE: begin
          if (job_take) begin
            bypass_r <= 1'b0;
            overflow_r <= 1'b0;
            escalated_r <= 1'b0;
            store_count_r <= '0;
            state_r <= S_APPLY;
          end
        end
        S_APPLY: begin
          if (apply_finish) begin
            bypass_r <= bypass;
            state_r  <= bypass ? S_ORDER : S_WAIT;
          end
        end
        S_WAIT: begin
          if (!hand_valid_r) begin
            state_r <= S_DEFECTS;
          end
        end
        S_DEFECTS: begin
          if (overflow_hit) begin
            overflow_r <= 1'b1;
            state_r <= S_DRAIN;
          end else if (in_valid && !in_defect) begin
            state_r <= S_DRAIN;
          end
        end
        S_DRAIN: begin
          if (array_empty && !unpair_r) begin
            state_r <= S_ORDER;
          end
        end
        S_ORDER: begin
          if (order_push) begin
            state_r <= engine ? S_HANDOFF : S_CONSUME;
          end
        end
        S_HANDOFF: begin
          if (!hand_valid_r) begin
            hand_valid_r <= 1'b1;
            region_r <= !region_r;
            state_r <= S_TAIL;
          end
        end
        S_TAIL: begin
          if (tail_push && tail_ready && (in_load.kind == LOAD_END)) begin
            state_r <= S_IDLE;
          end
        end
        S_CONSUME: begin
          if (in_valid && (in_load.kind == LOAD_END)) begin
            state_r <= S_IDLE;
          end
        end
        default: state_r <= S_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if ((state_r == S_HANDOFF) && !hand_valid_r) begin
      hand_r <= '{job: job_r, count: store_count_r, overflow: overflow_r, region: region_r};
    end
  end

  // OUTPUT SEQUENCER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_state_r <= O_IDLE;
      stream_index_r <= '0;
    end else begin
      if (store_rd_en) begin
        stream_index_r <= stream_index_r + 1'b1;
      end
      case (out_state_r)
        O_IDLE: begin
          if (hand_valid_r) begin
            stream_index_r <= '0;
            out_state_r <= O_ENG_JOB;
          end
        end
        O_ENG_JOB: begin
          if (i_eng_job_ready) begin
            out_state_r <= O_STREAM;
          end
        end
        O_STREAM: begin
          if ((stream_index_r == out_r.count) && !stream_pending_r) begin
            out_state_r <= O_TAIL;
          end
        end
        O_TAIL: begin
          if (tail_pop && tail_valid && (tail_load.kind == LOAD_END)) begin
            out_state_r <= O_IDLE;
          end
        end
        default: out_state_r <= O_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if ((out_state_r == O_IDLE) && hand_valid_r) begin
      out_r <= hand_r;
    end
  end

  // OUTPUTS
  assign load_open = bypass_r ?
      ((state_r == S_TAIL) && !hand_valid_r && (out_state_r == O_TAIL)) :
      !(state_r inside {S_IDLE, S_APPLY});

  assign o_job_ready = (state_r == S_IDLE) && corr_room_r;
  assign o_wt_apply_req = (state_r == S_APPLY);
  assign o_wt_apply_patch = job_r.patch;
  assign o_wt_apply_seq = job_r.seq;
  assign o_eng_job_valid = (out_state_r == O_ENG_JOB);
  assign o_eng_job = out_r.job;
  assign o_busy = (state_r != S_IDLE) || (out_state_r != O_IDLE) || hand_valid_r ||
      (in_count != '0) || (tail_count != '0) || (eng_count != '0) || (order_count != '0) ||
      (corr_rd_ptr_r != corr_wr_ptr_r) || corr_pending_r || (corr_out_count != '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  logic  eng_last_valid_r;
  node_t eng_last_r;
  node_t eng_push_node;

  assign eng_push_node = {eng_push_data.t, eng_push_data.a, eng_push_data.b[JJ_W-1:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (o_eng_job_valid && i_eng_job_ready)) begin
      eng_last_valid_r <= 1'b0;
    end else if (eng_push && eng_ready && (eng_push_data.kind == LOAD_DEFECT)) begin
      eng_last_valid_r <= 1'b1;
      eng_last_r <= eng_push_node;
    end
  end

  a_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job_valid && !o_job_ready |=> i_job_valid && $stable(
      i_job
  ));
  a_load_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_valid && !o_load_ready |=> i_load_valid && $stable(
      i_load
  ));
  a_eng_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_eng_job_valid && !i_eng_job_ready |=> o_eng_job_valid && $stable(
      o_eng_job
  ));
  a_eng_load_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_eng_load_valid && !i_eng_load_ready |=> o_eng_load_valid && $stable(
      o_eng_load
  ));
  a_order_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_order_valid && !i_order_ready |=> o_order_valid && $stable(
      o_order
  ));
  a_corr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_corr_valid && !i_corr_ready |=> o_corr_valid && $stable(
      o_corr
  ));
  a_apply_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wt_apply_req && !i_wt_apply_done |=> o_wt_apply_req && $stable(
      {o_wt_apply_patch, o_wt_apply_seq}
  ));
  a_apply_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wt_apply_done |-> o_wt_apply_req);
  a_region_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retire && (out_state_r != O_IDLE) |-> region_r != out_r.region);
  a_store_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retire |-> 32'(store_count_r) < STORE_DEPTH);
  a_corr_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(corr_used) <= CORR_DEPTH);
  a_stream_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stream_push |-> eng_ready);
  a_corr_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) corr_pending_r |-> corr_out_ready);
  a_one_end_per_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      order_push == (corr_issue && (corr_issue_data.kind == PRE_END)));
  a_escalated_ascending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      eng_push && eng_ready && (eng_push_data.kind == LOAD_DEFECT) && eng_last_valid_r |->
      eng_push_node > eng_last_r);
  a_defects_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == S_CONSUME) && in_valid |-> in_load.kind != LOAD_DEFECT);
  a_unpair_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unpair_r |-> !retire);
  a_unpair_before_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      unpair_r |-> state_r inside {S_DEFECTS, S_DRAIN});
`endif

endmodule
