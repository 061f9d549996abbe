// Region filter and the commit and cut queues of the peeler.
module rk_peel_output
  import rk_pkg::*;
  import rk_lattice_pkg::*;
  import rk_peel_pkg::*;
#(
    parameter stype_e TYPE = TYPE_X
) (
    input  logic          i_clk,
    input  logic          i_rst_n,
    // Window
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_t          i_job,           // predecoder and shape fields unused
    /* verilator lint_on UNUSEDSIGNAL */
    input  status_e       i_status,
    // Walk
    input  logic          i_header_push,
    input  logic          i_finish_push,
    input  logic          i_edge_parity,
    input  node_t         i_top_node,
    input  logic    [2:0] i_top_pdir,
    output logic          o_room,
    output logic          o_empty,
    // Commit to the Pauli frame
    output logic          o_commit_valid,
    input  logic          i_commit_ready,
    output commit_t       o_commit,
    // Cut toggles and done to the window manager
    output logic          o_cut_valid,
    input  logic          i_cut_ready,
    output cut_t          o_cut
);

  localparam int OUT_DEPTH = 4;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef struct packed {
    commit_kind_e kind;
    wround_t      t;
    qubit_t       qubit;
  } commit_entry_t;

  typedef struct packed {
    cut_kind_e kind;
    stab_t     stab;
  } cut_entry_t;

  // REGION FILTER
  logic emit_commit;
  logic emit_cut;
  commit_entry_t toggle_entry;
  cut_entry_t cut_toggle_entry;

  // Only the low bits of the data-qubit coordinates form the qubit number.
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    logic [T_W-1:0] t;
    logic [I_W-1:0] i;
    logic [JJ_W-1:0] jj;
    logic [T_W-1:0] time_edge;
    coord_t r;
    coord_t c;
    logic is_space;
    logic is_time;
    {t, i, jj} = i_top_node;
    r = diag_r(coord_t'(i), dir_e'(i_top_pdir));
    c = diag_c(coord_t'(stab_j(TYPE, i, jj)), dir_e'(i_top_pdir));
    time_edge = (i_top_pdir == DIR_UP) ? t : t - 1'b1;
    is_time = (i_top_pdir == DIR_UP) || (i_top_pdir == DIR_DOWN);
    is_space = (i_top_pdir != NO_DIR) && !is_time;
    toggle_entry = '{kind: COMMIT_TOGGLE, t: t, qubit: {r[RC_W-1:0], c[RC_W-1:0]}};
    cut_toggle_entry = '{kind: CUT_TOGGLE, stab: {i, jj}};
    emit_commit = i_edge_parity && is_space && (t < i_job.commit_len);
    emit_cut = i_edge_parity && is_time && (i_job.commit_len != '0) &&
        (time_edge == i_job.commit_len - 1'b1);
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // OUTPUT QUEUES
  logic commit_push;
  commit_entry_t commit_push_data;
  logic commit_push_ready;
  logic commit_pop_valid;
  commit_entry_t commit_pop_data;
  logic [OUT_COUNT_W-1:0] commit_count;
  logic cut_push;
  cut_entry_t cut_push_data;
  logic cut_push_ready;
  logic cut_pop_valid;
  cut_entry_t cut_pop_data;
  logic [OUT_COUNT_W-1:0] cut_count;

  always_comb begin
    commit_push = i_header_push || i_finish_push || emit_commit;
    commit_push_data = toggle_entry;
    if (i_header_push) commit_push_data = '{kind: COMMIT_HEADER, t: '0, qubit: '0};
    else if (i_finish_push) commit_push_data = '{kind: COMMIT_END, t: '0, qubit: '0};
    cut_push = i_finish_push || emit_cut;
    cut_push_data = i_finish_push ? '{kind: CUT_DONE, stab: '0} : cut_toggle_entry;
  end

  rk_fifo #(
      .WIDTH($bits(commit_entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_commit_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(commit_push),
      .o_push_ready(commit_push_ready),
      .i_push_data (commit_push_data),
      .o_pop_valid (commit_pop_valid),
      .i_pop_ready (i_commit_ready),
      .o_pop_data  (commit_pop_data),
      .o_count     (commit_count)
  );

  rk_fifo #(
      .WIDTH($bits(cut_entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_cut_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(cut_push),
      .o_push_ready(cut_push_ready),
      .i_push_data (cut_push_data),
      .o_pop_valid (cut_pop_valid),
      .i_pop_ready (i_cut_ready),
      .o_pop_data  (cut_pop_data),
      .o_count     (cut_count)
  );

  assign o_room  = commit_push_ready && cut_push_ready;
  assign o_empty = (commit_count == '0) && (cut_count == '0);

  // OUTPUTS
  always_comb begin
    o_commit = '0;
    o_commit.kind = commit_pop_data.kind;
    o_commit.patch = i_job.patch;
    o_commit.seq = i_job.seq;
    o_commit.first_round = i_job.first_round;
    o_commit.commit_len = i_job.commit_len;
    o_commit.status = i_status;
    o_commit.flush = i_job.flush;
    o_commit.close_time = i_job.close_time;
    o_commit.t = commit_pop_data.t;
    o_commit.qubit = commit_pop_data.qubit;
  end

  assign o_commit_valid = commit_pop_valid;
  assign o_cut_valid = cut_pop_valid;
  assign o_cut = '{kind: cut_pop_data.kind, stab: cut_pop_data.stab, status: i_status};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_commit_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_commit_valid && !i_commit_ready |=> o_commit_valid && $stable(
      o_commit
  ));
  a_cut_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cut_valid && !i_cut_ready |=> o_cut_valid && $stable(
      o_cut
  ));
  a_header_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_header_push |-> commit_push_ready);
  a_emit_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (emit_commit |-> commit_push_ready) and (emit_cut |-> cut_push_ready));
`endif

endmodule
