// Node-indexed weight tables per lane, pending buffers per patch and shadowed patch configuration.
module rk_weight_config
  import rk_pkg::*;
(
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    // Host commands, answered by o_wcmd_done with o_wcmd_error
    input  logic                                         i_wcmd_valid,
    output logic                                         o_wcmd_ready,
    input  wcmd_t                                        i_wcmd,
    output logic                                         o_wcmd_done,
    output logic                                         o_wcmd_error,
    // Window close from the window manager
    input  logic                                         i_seal_valid,
    output logic                                         o_seal_ready,
    input  patch_t                                       i_seal_patch,
    input  seq_t                                         i_seal_seq,
    // Patches with no open stream anywhere in the block
    input  logic       [NUM_PATCHES-1:0]                 i_patch_idle,
    // Two or more rounds past the round buffer after the closing round
    input  logic       [NUM_PATCHES-1:0]                 i_passed_ahead,
    output patch_cfg_t [NUM_PATCHES-1:0]                 o_active_cfg,
    output patch_cfg_t [NUM_PATCHES-1:0]                 o_pending_cfg,
    output logic       [NUM_PATCHES-1:0]                 o_cfg_structural,
    output logic       [NUM_PATCHES-1:0]                 o_cfg_hold,
    output logic       [NUM_PATCHES-1:0]                 o_cfg_waiting,
    // Reference judged with the start basis in force
    input  logic       [NUM_PATCHES-1:0]                 i_basis_taken,
    // Lane weight reads, index TYPE_X and TYPE_Z
    input  logic       [  NUM_TYPES-1:0]                 i_wt_rd_en,
    input  logic       [  NUM_TYPES-1:0][ WT_ADDR_W-1:0] i_wt_rd_addr,
    output logic       [  NUM_TYPES-1:0][RAM_DATA_W-1:0] o_wt_rd_data,
    // Sealed updates applied when each window's job starts in its lane
    input  logic       [  NUM_TYPES-1:0]                 i_apply_req,
    input  patch_t     [  NUM_TYPES-1:0]                 i_apply_patch,
    input  seq_t       [  NUM_TYPES-1:0]                 i_apply_seq,
    output logic       [  NUM_TYPES-1:0]                 o_apply_done,
    output dist_mask_t [  NUM_TYPES-1:0]                 o_wt_uniform,
    output logic                                         o_busy
);

  localparam int ENTRIES = 16;
  localparam int ENTRY_W = $clog2(ENTRIES);

  localparam patch_cfg_t CFG_RESET = '{
      basis: BASIS_NONE,
      enable: 1'b0,
      single_round: 1'b0,
      predecoder_en: 1'b0,
      distance: dist_t'(DIST_MIN),
      radius: '0
  };

  typedef enum logic [1:0] {
    APPLY_IDLE,
    APPLY_RUN,
    APPLY_DONE
  } apply_state_e;

  // PENDING BUFFERS
  logic    [NUM_PATCHES-1:0][ENTRIES-1:0] entry_valid_r;
  logic    [NUM_PATCHES-1:0][ENTRIES-1:0] entry_sealed_r;
  logic    [NUM_PATCHES-1:0][ENTRIES-1:0] entry_stale_r;  // overwritten before its seal
  seq_t    [NUM_PATCHES-1:0][ENTRIES-1:0] entry_seq_r;
  stype_e  [NUM_PATCHES-1:0][ENTRIES-1:0] entry_stype_r;
  logic    [NUM_PATCHES-1:0][ENTRIES-1:0] entry_time_r;
  qubit_t  [NUM_PATCHES-1:0][ENTRIES-1:0] entry_location_r;
  weight_t [NUM_PATCHES-1:0][ENTRIES-1:0] entry_weight_r;

  // CONFIGURATION
  patch_cfg_t [NUM_PATCHES-1:0] active_r;
  patch_cfg_t [NUM_PATCHES-1:0] pending_r;
  logic [NUM_PATCHES-1:0] write_pending_r;  // written and not yet in force

  // COMMANDS
  logic cmd_fire;
  logic cmd_weight;
  logic cmd_config;
  logic cmd_error;
  logic cmd_insert;
  logic [ENTRIES-1:0] cmd_free_slots;
  logic [ENTRIES-1:0] cmd_same_key;
  logic [ENTRY_W-1:0] cmd_slot;
  logic done_r;
  logic error_r;

  // Commands and seals are taken in every cycle. The top masks both readies with the unit enable,
  // and a handshake in a reset cycle is cleared by the reset on both sides.
  assign o_wcmd_ready = 1'b1;
  assign cmd_fire = i_wcmd_valid && o_wcmd_ready;
  assign cmd_weight = (i_wcmd.kind == WCMD_SPACE) || (i_wcmd.kind == WCMD_TIME);
  assign cmd_config = (i_wcmd.kind == WCMD_CONFIG);

  // A time edge is named by its plaquette bits alone, as in the table, so L and L + 128 are one edge.
  function automatic logic same_location(input logic time_edge, input qubit_t a, input qubit_t b);
    return (a[STAB_W-1:0] == b[STAB_W-1:0]) &&
        (time_edge || (a[QUBIT_W-1:STAB_W] == b[QUBIT_W-1:STAB_W]));
  endfunction

  // SEAL
  logic seal_fire;

  assign o_seal_ready = 1'b1;
  assign seal_fire = i_seal_valid && o_seal_ready;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      cmd_free_slots[e] = !entry_valid_r[i_wcmd.patch][e];

      // An entry sealed in this cycle belongs to the closing window and must still be written.
      cmd_same_key[e] = entry_valid_r[i_wcmd.patch][e] && !entry_sealed_r[i_wcmd.patch][e] &&
          !(seal_fire && (i_seal_patch == i_wcmd.patch)) &&
          (entry_stype_r[i_wcmd.patch][e] == i_wcmd.stype) &&
          (entry_time_r[i_wcmd.patch][e] == (i_wcmd.kind == WCMD_TIME)) &&
          same_location((i_wcmd.kind == WCMD_TIME), entry_location_r[i_wcmd.patch][e],
                        i_wcmd.location);
    end

    cmd_slot = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (cmd_free_slots[e]) begin
        cmd_slot = ENTRY_W'(e);
      end
    end

    cmd_error  = !cmd_config && (!cmd_weight || (i_wcmd.weight == '0) || !(|cmd_free_slots));
    cmd_insert = cmd_fire && cmd_weight && !cmd_error;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r  <= 1'b0;
      error_r <= 1'b0;
    end else begin
      done_r  <= cmd_fire;
      error_r <= cmd_fire && cmd_error;
    end
  end

  assign o_wcmd_done  = done_r;
  assign o_wcmd_error = error_r;

  // APPLY CONTROL
  apply_state_e [NUM_TYPES-1:0]                  apply_state_r;
  patch_t       [NUM_TYPES-1:0]                  apply_patch_r;
  seq_t         [NUM_TYPES-1:0]                  apply_seq_r;
  logic         [NUM_TYPES-1:0][    ENTRIES-1:0] apply_match;
  logic         [NUM_TYPES-1:0][    ENTRY_W-1:0] apply_slot;
  logic         [NUM_TYPES-1:0]                  apply_take;
  logic         [NUM_TYPES-1:0]                  apply_finish;
  logic         [NUM_TYPES-1:0]                  upd_valid;
  logic         [NUM_TYPES-1:0]                  upd_ready;
  logic         [NUM_TYPES-1:0]                  upd_idle;
  logic         [NUM_TYPES-1:0]                  scrubbing;
  dist_mask_t   [NUM_TYPES-1:0][NUM_PATCHES-1:0] table_uniform;
  patch_t       [NUM_TYPES-1:0]                  upd_patch;
  logic         [NUM_TYPES-1:0]                  upd_time;
  qubit_t       [NUM_TYPES-1:0]                  upd_location;
  weight_t      [NUM_TYPES-1:0]                  upd_weight;

  always_comb begin
    for (int lane = 0; lane < NUM_TYPES; lane++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        apply_match[lane][e] = entry_valid_r[apply_patch_r[lane]][e] &&
            entry_sealed_r[apply_patch_r[lane]][e] &&
            (entry_seq_r[apply_patch_r[lane]][e] == apply_seq_r[lane]) &&
            (entry_stype_r[apply_patch_r[lane]][e] == stype_e'(lane));
      end

      apply_slot[lane] = '0;
      for (int e = ENTRIES - 1; e >= 0; e--) begin
        if (apply_match[lane][e]) begin
          apply_slot[lane] = ENTRY_W'(e);
        end
      end

      apply_take[lane] = (apply_state_r[lane] == APPLY_RUN) && (|apply_match[lane]) &&
          upd_ready[lane];
      // Finish only once the table is idle, so that its equal-weight flags include the last update.
      apply_finish[lane] = (apply_state_r[lane] == APPLY_RUN) && !(|apply_match[lane]) &&
          upd_idle[lane];

      // A stale entry is freed without a write.
      upd_valid[lane] = apply_take[lane] && !entry_stale_r[apply_patch_r[lane]][apply_slot[lane]];
      upd_patch[lane] = apply_patch_r[lane];
      upd_time[lane] = entry_time_r[apply_patch_r[lane]][apply_slot[lane]];
      upd_location[lane] = entry_location_r[apply_patch_r[lane]][apply_slot[lane]];
      upd_weight[lane] = entry_weight_r[apply_patch_r[lane]][apply_slot[lane]];
    end
  end

  // The lane holds its request until it sees done, so the done cycle itself must not restart.
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < NUM_TYPES; lane++) begin
      if (!i_rst_n) begin
        apply_state_r[lane] <= APPLY_IDLE;
      end else begin
        case (apply_state_r[lane])
          APPLY_IDLE: begin
            if (i_apply_req[lane]) begin
              apply_state_r[lane] <= APPLY_RUN;
            end
          end
          APPLY_RUN: begin
            if (apply_finish[lane]) begin
              apply_state_r[lane] <= APPLY_DONE;
            end
          end
          default: apply_state_r[lane] <= APPLY_IDLE;
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < NUM_TYPES; lane++) begin
      if (apply_state_r[lane] == APPLY_IDLE) begin
        apply_patch_r[lane] <= i_apply_patch[lane];
        apply_seq_r[lane]   <= i_apply_seq[lane];
      end
    end
  end

  for (genvar lane = 0; lane < NUM_TYPES; lane++) begin : g_apply_done
    assign o_apply_done[lane] = (apply_state_r[lane] == APPLY_DONE);
    assign o_wt_uniform[lane] = table_uniform[lane][apply_patch_r[lane]];
  end

  // ENTRY UPDATE
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PATCHES; p++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (!i_rst_n) begin
          entry_valid_r[p][e]  <= 1'b0;
          entry_sealed_r[p][e] <= 1'b0;
          entry_stale_r[p][e]  <= 1'b0;
        end else begin
          for (int lane = 0; lane < NUM_TYPES; lane++) begin
            if (apply_take[lane] && (apply_patch_r[lane] == patch_t'(p)) &&
                (apply_slot[lane] == ENTRY_W'(e))) begin
              entry_valid_r[p][e] <= 1'b0;
            end
          end

          if (seal_fire && (i_seal_patch == patch_t'(p)) && entry_valid_r[p][e] &&
              !entry_sealed_r[p][e]) begin
            entry_sealed_r[p][e] <= 1'b1;
          end

          if (cmd_insert && (i_wcmd.patch == patch_t'(p)) && cmd_same_key[e]) begin
            entry_stale_r[p][e] <= 1'b1;
          end

          if (cmd_insert && (i_wcmd.patch == patch_t'(p)) && (cmd_slot == ENTRY_W'(e))) begin
            entry_valid_r[p][e]  <= 1'b1;
            entry_sealed_r[p][e] <= 1'b0;
            entry_stale_r[p][e]  <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PATCHES; p++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (seal_fire && (i_seal_patch == patch_t'(p)) && entry_valid_r[p][e] &&
            !entry_sealed_r[p][e]) begin
          entry_seq_r[p][e] <= i_seal_seq;
        end
        if (cmd_insert && (i_wcmd.patch == patch_t'(p)) && (cmd_slot == ENTRY_W'(e))) begin
          entry_stype_r[p][e]    <= i_wcmd.stype;
          entry_time_r[p][e]     <= (i_wcmd.kind == WCMD_TIME);
          entry_location_r[p][e] <= i_wcmd.location;
          entry_weight_r[p][e]   <= i_wcmd.weight;
        end
      end
    end
  end

  // PATCH CONFIGURATION
  logic       [NUM_PATCHES-1:0] cfg_differs;
  logic       [NUM_PATCHES-1:0] cfg_write;
  logic       [NUM_PATCHES-1:0] cfg_promote;
  logic       [NUM_PATCHES-1:0] cfg_deferred;
  patch_cfg_t [NUM_PATCHES-1:0] pending_kept;
  patch_cfg_t [NUM_PATCHES-1:0] active_kept;
  patch_cfg_t [NUM_PATCHES-1:0] active_nxt;
  patch_cfg_t [NUM_PATCHES-1:0] pending_nxt;
  logic       [NUM_PATCHES-1:0] write_pending_nxt;
  logic       [NUM_PATCHES-1:0] structural_r;
  logic       [NUM_PATCHES-1:0] hold_r;

  // Change flags of the next pending value against either next active value. They are kept as nets,
  // because synthesis does not see the late idle input and would merge the promotion into them.
  (* keep *)logic       [NUM_PATCHES-1:0] structural_if_kept;
  (* keep *)logic       [NUM_PATCHES-1:0] hold_if_kept;
  (* keep *)logic       [NUM_PATCHES-1:0] structural_if_promoted;
  (* keep *)logic       [NUM_PATCHES-1:0] hold_if_promoted;

  // A change of enable, distance or mode, and for the hold also of the start basis
  function automatic logic structural_change(input patch_cfg_t to, input patch_cfg_t from);
    return (to.enable != from.enable) || (to.distance != from.distance) ||
        (to.single_round != from.single_round);
  endfunction

  function automatic logic hold_change(input patch_cfg_t to, input patch_cfg_t from);
    return structural_change(to, from) || (to.basis != from.basis);
  endfunction

  // A write on an idle patch comes into force even when it equals the configuration in force, so
  // that it no longer counts as a later write when a start takes the basis.
  always_comb begin
    for (int p = 0; p < NUM_PATCHES; p++) begin
      cfg_differs[p] = (pending_r[p] != active_r[p]);
      cfg_write[p] = cmd_fire && cmd_config && (i_wcmd.patch == patch_t'(p));

      // A structural change stays pending at a close that finds two later rounds past the round
      // buffer, because they were judged at the old configuration. The window manager makes the
      // same choice from the same inputs, so that window is not a flush window.
      cfg_deferred[p] = structural_r[p] && i_passed_ahead[p];
      cfg_promote[p] = (seal_fire && (i_seal_patch == patch_t'(p)) && !cfg_deferred[p]) ||
          (i_patch_idle[p] && write_pending_r[p]);

      // A start that takes the basis clears it in the pending value too when nothing was written
      // since. A later write keeps its own basis.
      pending_kept[p] = pending_r[p];
      if (i_basis_taken[p] && !write_pending_r[p]) begin
        pending_kept[p].basis = BASIS_NONE;
      end

      active_kept[p] = active_r[p];
      if (i_basis_taken[p]) begin
        active_kept[p].basis = BASIS_NONE;
      end
      active_nxt[p] = cfg_promote[p] ? pending_kept[p] : active_kept[p];

      pending_nxt[p] = cfg_write[p] ? i_wcmd.cfg : pending_kept[p];
      write_pending_nxt[p] = cfg_write[p] || (write_pending_r[p] && !cfg_promote[p]);

      structural_if_kept[p] = structural_change(pending_nxt[p], active_kept[p]);
      hold_if_kept[p] = hold_change(pending_nxt[p], active_kept[p]);
      structural_if_promoted[p] = structural_change(pending_nxt[p], pending_kept[p]);
      hold_if_promoted[p] = hold_change(pending_nxt[p], pending_kept[p]);
    end
  end

  // A write in the same cycle as a promotion stays pending, because active takes the old value.
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PATCHES; p++) begin
      if (!i_rst_n) begin
        active_r[p] <= CFG_RESET;
        pending_r[p] <= CFG_RESET;
        write_pending_r[p] <= 1'b0;
        structural_r[p] <= 1'b0;
        hold_r[p] <= 1'b0;
      end else begin
        active_r[p] <= active_nxt[p];
        pending_r[p] <= pending_nxt[p];
        write_pending_r[p] <= write_pending_nxt[p];
        structural_r[p] <= cfg_promote[p] ? structural_if_promoted[p] : structural_if_kept[p];
        hold_r[p] <= cfg_promote[p] ? hold_if_promoted[p] : hold_if_kept[p];
      end
    end
  end

  assign o_active_cfg = active_r;
  assign o_pending_cfg = pending_r;
  assign o_cfg_structural = structural_r;
  assign o_cfg_hold = hold_r;
  assign o_cfg_waiting = write_pending_r;

  // LANE TABLES
  for (genvar lane = 0; lane < NUM_TYPES; lane++) begin : g_table
    rk_weight_table #(
        .STYPE(stype_e'(lane))
    ) u_table (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_upd_valid   (upd_valid[lane]),
        .o_upd_ready   (upd_ready[lane]),
        .i_upd_patch   (upd_patch[lane]),
        .i_upd_time    (upd_time[lane]),
        .i_upd_location(upd_location[lane]),
        .i_upd_weight  (upd_weight[lane]),
        .o_upd_idle    (upd_idle[lane]),
        .o_scrubbing   (scrubbing[lane]),
        .i_rd_en       (i_wt_rd_en[lane]),
        .i_rd_addr     (i_wt_rd_addr[lane]),
        .o_rd_data     (o_wt_rd_data[lane]),
        .o_uniform     (table_uniform[lane])
    );
  end

  // BUSY
  logic apply_busy;

  always_comb begin
    apply_busy = 1'b0;
    for (int lane = 0; lane < NUM_TYPES; lane++) begin
      apply_busy |= (apply_state_r[lane] != APPLY_IDLE) || !upd_idle[lane];
    end
  end

  // The unit stays clocked while a basis is in force, so that the one-cycle i_basis_taken is
  // never lost behind the clock gate.
  logic basis_armed;

  always_comb begin
    basis_armed = 1'b0;
    for (int p = 0; p < NUM_PATCHES; p++) begin
      basis_armed |= (active_r[p].basis != BASIS_NONE);
    end
  end

  // A written configuration of an idle patch wakes the unit from the top (o_cfg_waiting), so that
  // the idle inputs do not reach the busy output.
  assign o_busy = (|scrubbing) || apply_busy || done_r || basis_armed;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Two unsealed entries of one edge that are both still to be written
  logic open_entries_alias;

  always_comb begin
    open_entries_alias = 1'b0;
    for (int p = 0; p < NUM_PATCHES; p++) begin
      for (int a = 0; a < ENTRIES; a++) begin
        for (int b = a + 1; b < ENTRIES; b++) begin
          open_entries_alias |= entry_valid_r[p][a] && !entry_sealed_r[p][a] &&
              !entry_stale_r[p][a] && entry_valid_r[p][b] && !entry_sealed_r[p][b] &&
              !entry_stale_r[p][b] && (entry_stype_r[p][a] == entry_stype_r[p][b]) &&
              (entry_time_r[p][a] == entry_time_r[p][b]) &&
              same_location(entry_time_r[p][a], entry_location_r[p][a], entry_location_r[p][b]);
        end
      end
    end
  end

  a_wcmd_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_wcmd_valid));
  a_seal_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_seal_valid));
  a_apply_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_apply_req));
  a_done_follows_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_fire |=> o_wcmd_done);
  a_error_with_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wcmd_error |-> o_wcmd_done);
  a_one_open_entry_per_edge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !open_entries_alias);
  a_insert_into_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_insert |-> !entry_valid_r[i_wcmd.patch][cmd_slot]);
  a_lanes_take_own_type :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(apply_take[TYPE_X] && apply_take[TYPE_Z] &&
        (apply_patch_r[TYPE_X] == apply_patch_r[TYPE_Z]) &&
        (apply_slot[TYPE_X] == apply_slot[TYPE_Z])));
  a_no_apply_while_scrubbing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|scrubbing) |-> !(|apply_take));
  a_structural_implies_differs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_cfg_structural & ~cfg_differs) == '0);
  a_hold_covers_structural :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_cfg_structural & ~o_cfg_hold) == '0);
  a_basis_taken_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_basis_taken));

  for (genvar p = 0; p < NUM_PATCHES; p++) begin : g_cfg_checks
    a_structural_flag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_cfg_structural[p] == structural_change(
        pending_r[p], active_r[p]
    ));
    a_hold_flag :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cfg_hold[p] == hold_change(
        pending_r[p], active_r[p]
    ));
    a_settled_without_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !write_pending_r[p] |-> (pending_r[p] == active_r[p]));
    a_basis_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (active_r[p].basis inside {BASIS_NONE, BASIS_X, BASIS_Z}) &&
        (pending_r[p].basis inside {BASIS_NONE, BASIS_X, BASIS_Z}));
    a_basis_only_not_structural :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (pending_r[p].enable == active_r[p].enable) &&
        (pending_r[p].distance == active_r[p].distance) &&
        (pending_r[p].single_round == active_r[p].single_round) |-> !o_cfg_structural[p]);
    a_basis_taken_clears_active :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_basis_taken[p] && !(cfg_promote[p] && write_pending_r[p]) |=>
        (active_r[p].basis == BASIS_NONE));
    a_basis_taken_clears_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_basis_taken[p] && !write_pending_r[p] && !cfg_write[p] |=>
        (pending_r[p].basis == BASIS_NONE));
    a_later_write_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_basis_taken[p] && write_pending_r[p] && !cfg_write[p] |=> $stable(
        pending_r[p]
    ));
    a_deferred_stays_pending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        seal_fire && (i_seal_patch == patch_t'(p)) && cfg_deferred[p] && !i_patch_idle[p] |=>
        write_pending_r[p]);
    a_write_wins_over_taken :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        cfg_write[p] |=> (pending_r[p] == $past(
        i_wcmd.cfg
    )) && write_pending_r[p]);
    a_awake_while_armed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (active_r[p].basis != BASIS_NONE) |-> o_busy);
  end

  for (genvar lane = 0; lane < NUM_TYPES; lane++) begin : g_apply_checks
    a_apply_req_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (apply_state_r[lane] == APPLY_RUN) |->
        i_apply_req[lane] && (i_apply_patch[lane] == apply_patch_r[lane]) &&
        (i_apply_seq[lane] == apply_seq_r[lane]));
    a_apply_done_pulse :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_apply_done[lane] |=> !o_apply_done[lane]);
    a_apply_done_after_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_apply_done[lane] |-> upd_idle[lane]);
  end
`endif

endmodule
