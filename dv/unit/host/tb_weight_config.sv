module tb_weight_config;
  import rk_pkg::*;
  import rk_regs_pkg::*;

  localparam int SEED = 7311;
  localparam int WATCHDOG_CYCLES = 300_000;
  localparam int WORDS = 128;
  localparam int ENTRIES = 16;
  localparam logic [63:0] DEFAULT_WORD = 64'h0492_4924_9249_2492;  // weight 2 in all 20 fields

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // DUT PORTS
  logic wcmd_valid, wcmd_ready_raw, wcmd_done_raw, wcmd_error;
  wcmd_t wcmd;
  logic seal_valid, seal_ready_raw;
  patch_t seal_patch;
  seq_t seal_seq;
  logic [NUM_PATCHES-1:0] patch_idle;
  logic [NUM_PATCHES-1:0] passed_ahead;
  patch_cfg_t [NUM_PATCHES-1:0] active_cfg, pending_cfg;
  logic [NUM_PATCHES-1:0] cfg_structural;
  logic [NUM_PATCHES-1:0] cfg_hold;
  logic [NUM_PATCHES-1:0] cfg_waiting;
  logic [NUM_PATCHES-1:0] basis_taken;
  logic [NUM_TYPES-1:0] wt_rd_en;
  logic [NUM_TYPES-1:0][WT_ADDR_W-1:0] wt_rd_addr;
  logic [NUM_TYPES-1:0][RAM_DATA_W-1:0] wt_rd_data;
  logic [NUM_TYPES-1:0] apply_req, apply_done;
  dist_mask_t [NUM_TYPES-1:0] wt_uniform;
  patch_t [NUM_TYPES-1:0] apply_patch;
  seq_t [NUM_TYPES-1:0] apply_seq;
  logic busy;

  // CLOCK GATING AS IN THE TOP
  // A taken basis does not wake the unit, as in the top. A written configuration of an idle patch
  // does, and the enable keeps the value of the cycle before in the first reset cycle.
  logic en_r;
  logic unit_en;
  logic unit_clk;
  logic reader_active;
  logic wake;

  assign wake = wcmd_valid || seal_valid || (|apply_req) || reader_active ||
      (|(patch_idle & cfg_waiting));
  assign unit_en = en_r;

  always_ff @(posedge clk) begin
    if (!rst_n) en_r <= 1'b1;
    else en_r <= busy || wake;
  end

  rk_clock_gate u_gate (
      .i_clk    (clk),
      .i_en     (unit_en),
      .i_test_en(1'b0),
      .o_clk    (unit_clk)
  );

  rk_weight_config dut (
      .i_clk           (unit_clk),
      .i_rst_n         (rst_n),
      .i_wcmd_valid    (wcmd_valid),
      .o_wcmd_ready    (wcmd_ready_raw),
      .i_wcmd          (wcmd),
      .o_wcmd_done     (wcmd_done_raw),
      .o_wcmd_error    (wcmd_error),
      .i_seal_valid    (seal_valid),
      .o_seal_ready    (seal_ready_raw),
      .i_seal_patch    (seal_patch),
      .i_seal_seq      (seal_seq),
      .i_patch_idle    (patch_idle),
      .i_passed_ahead  (passed_ahead),
      .o_active_cfg    (active_cfg),
      .o_pending_cfg   (pending_cfg),
      .o_cfg_structural(cfg_structural),
      .o_cfg_hold      (cfg_hold),
      .o_cfg_waiting   (cfg_waiting),
      .i_basis_taken   (basis_taken),
      .i_wt_rd_en      (wt_rd_en),
      .i_wt_rd_addr    (wt_rd_addr),
      .o_wt_rd_data    (wt_rd_data),
      .i_apply_req     (apply_req),
      .i_apply_patch   (apply_patch),
      .i_apply_seq     (apply_seq),
      .o_apply_done    (apply_done),
      .o_wt_uniform    (wt_uniform),
      .o_busy          (busy)
  );

  logic wcmd_ready;
  logic seal_ready;
  logic wcmd_done;
  assign wcmd_ready = wcmd_ready_raw && unit_en;
  assign seal_ready = seal_ready_raw && unit_en;
  assign wcmd_done  = wcmd_done_raw && unit_en;

  // REGISTER READS
  // The host register file reads the configuration outputs, for the read timing of a taken basis.
  logic ar_valid, ar_ready, r_valid;
  logic [AXIL_ADDR_W-1:0] ar_addr;
  logic [AXIL_DATA_W-1:0] r_data;
  logic [1:0] r_resp;
  logic [AXIL_DATA_W-1:0] r_taken;
  int r_count = 0;

  always @(posedge clk) begin
    if (r_valid) begin
      r_taken <= r_data;
      r_count++;
    end
  end

  rk_host_regs u_regs (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_axil_awvalid (1'b0),
      .o_axil_awready (),
      .i_axil_awaddr  ('0),
      .i_axil_awprot  (3'b000),
      .i_axil_wvalid  (1'b0),
      .o_axil_wready  (),
      .i_axil_wdata   ('0),
      .i_axil_wstrb   ('0),
      .o_axil_bvalid  (),
      .i_axil_bready  (1'b1),
      .o_axil_bresp   (),
      .i_axil_arvalid (ar_valid),
      .o_axil_arready (ar_ready),
      .i_axil_araddr  (ar_addr),
      .i_axil_arprot  (3'b000),
      .o_axil_rvalid  (r_valid),
      .i_axil_rready  (1'b1),
      .o_axil_rdata   (r_data),
      .o_axil_rresp   (r_resp),
      .o_irq          (),
      .o_wcmd_valid   (),
      .i_wcmd_ready   (1'b0),
      .o_wcmd         (),
      .i_wcmd_done    (1'b0),
      .i_wcmd_error   (1'b0),
      .i_active_cfg   (active_cfg),
      .i_pending_cfg  (pending_cfg),
      .o_budget       (),
      .o_deadline     (),
      .o_frame_wake   (),
      .o_clear_valid  (),
      .i_clear_ready  (1'b0),
      .o_clear_patches(),
      .o_lreq_valid   (),
      .i_lreq_ready   (1'b0),
      .o_lreq         (),
      .i_lresp_valid  (1'b0),
      .i_lresp        ('0),
      .o_frame_addr   (),
      .i_frame_data   ('0),
      .i_ready        (1'b0),
      .i_events       ('0)
  );

  // CHECKING
  int errors = 0;
  int checks = 0;
  int cycles = 0;
  int cycles_since_reset = 0;
  int enabled_cycles = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 40) $display("ERROR @%0d: %s", cycles, what);
    end
  endtask

  always @(posedge clk) begin
    cycles++;
    cycles_since_reset = rst_n ? cycles_since_reset + 1 : 0;
    if (unit_en) enabled_cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $fatal(1);
    end
  end

  // REFERENCE MODEL
  typedef struct {
    int stype;
    bit time_kind;
    int location;
    int weight;
    bit sealed;
    int seq;
  } entry_t;

  logic [63:0] exp_table[NUM_TYPES][WORDS];
  int exp_space[NUM_TYPES][NUM_PATCHES][256];  // weight of data qubit r * 16 + c
  int exp_time[NUM_TYPES][NUM_PATCHES][128];  // weight of plaquette i * 8 + jj
  entry_t exp_pending[NUM_PATCHES][$];
  patch_cfg_t exp_active[NUM_PATCHES];
  patch_cfg_t exp_pending_cfg[NUM_PATCHES];
  bit exp_written[NUM_PATCHES];  // a write that has not come into force
  int next_seq[NUM_PATCHES];
  int sealed_seqs[NUM_TYPES][NUM_PATCHES][$];  // seals each lane still has to apply

  localparam patch_cfg_t CFG_RESET = '{
      basis: BASIS_NONE,
      enable: 1'b0,
      single_round: 1'b0,
      predecoder_en: 1'b0,
      distance: 4'd3,
      radius: 4'd0
  };

  function automatic void model_reset();
    for (int lane = 0; lane < NUM_TYPES; lane++) begin
      for (int w = 0; w < WORDS; w++) exp_table[lane][w] = DEFAULT_WORD;
      for (int p = 0; p < NUM_PATCHES; p++) begin
        sealed_seqs[lane][p].delete();
        foreach (exp_space[lane][p][q]) exp_space[lane][p][q] = 2;
        foreach (exp_time[lane][p][s]) exp_time[lane][p][s] = 2;
      end
    end
    for (int p = 0; p < NUM_PATCHES; p++) begin
      exp_pending[p].delete();
      exp_active[p] = CFG_RESET;
      exp_pending_cfg[p] = CFG_RESET;
      exp_written[p] = 1'b0;
      next_seq[p] = $urandom_range(0, 255);
    end
  endfunction

  // Field of plaquette (i, j): 0 pp, 1 pm, 2 mp, 3 mm, 4 time
  function automatic void write_field(input int lane, input int patch, input int i, input int j,
                                      input int field, input int weight);
    int word;
    int bit_index;
    int jj;
    jj = j / 2;
    word = patch * 32 + i * 2 + jj / 4;
    bit_index = (jj % 4) * 15 + field * 3;
    for (int b = 0; b < 3; b++) exp_table[lane][word][bit_index+b] = weight[b];
  endfunction

  function automatic void model_write(input int lane, input int patch, input entry_t entry);
    int r, c, i, j;
    int plaq_i[4];
    int plaq_j[4];
    if (entry.time_kind) exp_time[lane][patch][entry.location%128] = entry.weight;
    else exp_space[lane][patch][entry.location] = entry.weight;
    if (entry.time_kind) begin
      i = (entry.location >> 3) & 15;
      j = 2 * (entry.location & 7);
      write_field(lane, patch, i, j, 4, entry.weight);
    end else begin
      r = entry.location >> 4;
      c = entry.location & 15;
      plaq_i = '{r, r, r + 1, r + 1};
      plaq_j = '{c, c + 1, c, c + 1};
      for (int k = 0; k < 4; k++) begin
        if (((plaq_i[k] + plaq_j[k]) % 2 == lane) && plaq_i[k] <= 15 && plaq_j[k] <= 15) begin
          write_field(lane, patch, plaq_i[k], plaq_j[k], k, entry.weight);
        end
      end
    end
  endfunction

  function automatic bit model_command(input wcmd_t cmd);
    entry_t entry;
    if (cmd.kind == WCMD_CONFIG) begin
      exp_pending_cfg[cmd.patch] = cmd.cfg;
      exp_written[cmd.patch] = 1'b1;
      return 1'b0;
    end
    if (cmd.weight == 0 || exp_pending[cmd.patch].size() >= ENTRIES) return 1'b1;
    entry.stype = cmd.stype;
    entry.time_kind = (cmd.kind == WCMD_TIME);
    entry.location = cmd.location;
    entry.weight = cmd.weight;
    entry.sealed = 1'b0;
    entry.seq = 0;
    exp_pending[cmd.patch].push_back(entry);
    return 1'b0;
  endfunction

  function automatic void model_seal(input int patch, input int seq);
    foreach (exp_pending[patch][n]) begin
      if (!exp_pending[patch][n].sealed) begin
        exp_pending[patch][n].sealed = 1'b1;
        exp_pending[patch][n].seq = seq;
      end
    end
    if (!(exp_structural(patch) && passed_ahead[patch])) model_in_force(patch);
    for (int lane = 0; lane < NUM_TYPES; lane++) sealed_seqs[lane][patch].push_back(seq);
  endfunction

  // A close takes a change of enable, distance or mode only when at most one round after the
  // closing round has left the round buffer (passed_ahead low). Otherwise the whole written value
  // stays pending for a later close.
  function automatic bit exp_structural(input int patch);
    return (exp_active[patch].enable != exp_pending_cfg[patch].enable) ||
        (exp_active[patch].distance != exp_pending_cfg[patch].distance) ||
        (exp_active[patch].single_round != exp_pending_cfg[patch].single_round);
  endfunction

  function automatic void model_in_force(input int patch);
    exp_active[patch]  = exp_pending_cfg[patch];
    exp_written[patch] = 1'b0;
  endfunction

  // The start clears the basis in force, and the last value written unless that write is still
  // pending. In a cycle that also has a close or a write, the start goes first.
  function automatic void model_basis_taken(input int patch);
    exp_active[patch].basis = BASIS_NONE;
    if (!exp_written[patch]) exp_pending_cfg[patch].basis = BASIS_NONE;
  endfunction

  function automatic bit exp_hold(input int patch);
    return (exp_active[patch].enable != exp_pending_cfg[patch].enable) ||
        (exp_active[patch].distance != exp_pending_cfg[patch].distance) ||
        (exp_active[patch].single_round != exp_pending_cfg[patch].single_round) ||
        (exp_active[patch].basis != exp_pending_cfg[patch].basis);
  endfunction

  // Entries are written in the order the host sent them, so a later write to one edge wins.
  function automatic void model_apply(input int lane, input int patch, input int seq);
    entry_t kept[$];
    foreach (exp_pending[patch][n]) begin
      if (exp_pending[patch][n].sealed && exp_pending[patch][n].seq == seq &&
          exp_pending[patch][n].stype == lane) begin
        model_write(lane, patch, exp_pending[patch][n]);
      end else begin
        kept.push_back(exp_pending[patch][n]);
      end
    end
    exp_pending[patch] = kept;
  endfunction

  // Equal weights over the edges that exist at d = 3 + 2k, from the lattice rules
  function automatic dist_mask_t model_uniform(input int lane, input int patch);
    dist_mask_t mask;
    for (int k = 0; k < NUM_DIST_CLASSES; k++) begin
      int d;
      int first;
      bit equal;
      d = 3 + 2 * k;
      first = exp_space[lane][patch][0];
      equal = 1'b1;
      for (int r = 0; r < d; r++) begin
        for (int c = 0; c < d; c++) begin
          if (exp_space[lane][patch][r*16+c] != first) equal = 1'b0;
        end
      end
      for (int i = 0; i <= d; i++) begin
        for (int j = 0; j <= d; j++) begin
          bit exists;
          if (lane == 0) exists = ((i + j) % 2 == 0) && j >= 1 && j <= d - 1;
          else exists = ((i + j) % 2 == 1) && i >= 1 && i <= d - 1;
          if (exists && exp_time[lane][patch][i*8+j/2] != first) equal = 1'b0;
        end
      end
      mask[k] = equal;
    end
    return mask;
  endfunction

  // DRIVERS
  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  function automatic wcmd_t weight_command(input int patch, input int stype, input bit time_kind,
                                           input int location, input int weight);
    wcmd_t cmd;
    cmd = '0;
    cmd.kind = time_kind ? WCMD_TIME : WCMD_SPACE;
    cmd.patch = patch_t'(patch);
    cmd.stype = stype_e'(stype);
    cmd.location = qubit_t'(location);
    cmd.weight = weight_t'(weight);
    return cmd;
  endfunction

  // A time location draws bit 7 as well, and one time write in four names the edge of an open
  // entry by its other location, so that L and L + 128 of one edge meet before a close.
  function automatic wcmd_t random_weight_command(input int patch);
    bit time_kind;
    int stype;
    int location;
    int open_locations[$];
    time_kind = $urandom_range(1);
    stype = $urandom_range(1);
    location = $urandom_range(0, 255);
    foreach (exp_pending[patch][n]) begin
      if (!exp_pending[patch][n].sealed && exp_pending[patch][n].time_kind &&
          exp_pending[patch][n].stype == stype)
        open_locations.push_back(exp_pending[patch][n].location);
    end
    if (time_kind && open_locations.size() > 0 && $urandom_range(3) == 0)
      location = open_locations[$urandom_range(0, open_locations.size()-1)] ^ 128;
    return weight_command(
        patch, stype, time_kind, location, ($urandom_range(15) == 0) ? 0 : $urandom_range(1, 7)
    );
  endfunction

  // The model follows the handshake cycle, and a seal in the same cycle goes first.
  bit seal_this_cycle;
  int seal_this_patch;
  int seal_this_seq;

  task automatic send_command(input wcmd_t cmd, input string what);
    bit exp_error;
    wait_cycles($urandom_range(0, 2));
    wcmd_valid = 1'b1;
    wcmd = cmd;
    #1;
    while (!wcmd_ready) begin
      @(negedge clk);
      #1;
    end
    exp_error = model_command(cmd);
    @(negedge clk);
    wcmd_valid = 1'b0;
    wcmd = 'x;
    #1;
    while (!wcmd_done) begin
      @(negedge clk);
      #1;
    end
    check(wcmd_error === exp_error, $sformatf(
          "%s: error %0b, expected %0b", what, wcmd_error, exp_error));
  endtask

  task automatic send_seal(input int patch, input string what);
    int seq;
    seq = next_seq[patch];
    next_seq[patch] = (next_seq[patch] + 1) % 256;
    seal_valid = 1'b1;
    seal_patch = patch_t'(patch);
    seal_seq = seq_t'(seq);
    #1;
    while (!seal_ready) begin
      @(negedge clk);
      #1;
    end
    model_seal(patch, seq);
    @(negedge clk);
    seal_valid = 1'b0;
    seal_patch = 'x;
    seal_seq   = 'x;
  endtask

  // A command and a seal of the same patch offered together, taken on one edge
  task automatic send_command_and_seal(input int patch, input wcmd_t cmd);
    int seq;
    seq = next_seq[patch];
    next_seq[patch] = (seq + 1) % 256;
    wcmd_valid = 1'b1;
    wcmd = cmd;
    seal_valid = 1'b1;
    seal_patch = patch_t'(patch);
    seal_seq = seq_t'(seq);
    #1;
    while (!(wcmd_ready && seal_ready)) begin
      @(negedge clk);
      #1;
    end
    model_seal(patch, seq);
    void'(model_command(cmd));
    @(negedge clk);
    wcmd_valid = 1'b0;
    seal_valid = 1'b0;
    wait_cycles(3);
  endtask

  // The lane holds its request until done and drops it in the cycle after.
  task automatic run_apply(input int lane, input int patch, input string what);
    int seq;
    int waited;
    check(sealed_seqs[lane][patch].size() > 0, {what, ": nothing sealed"});
    seq = sealed_seqs[lane][patch].pop_front();
    wait_cycles($urandom_range(0, 3));
    apply_req[lane] = 1'b1;
    apply_patch[lane] = patch_t'(patch);
    apply_seq[lane] = seq_t'(seq);
    waited = 0;
    @(negedge clk);
    while (!apply_done[lane] && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    check(apply_done[lane], {what, ": apply done"});
    model_apply(lane, patch, seq);
    check(wt_uniform[lane] === model_uniform(lane, patch), $sformatf(
          "%s: equal-weight flags %07b, expected %07b",
          what,
          wt_uniform[lane],
          model_uniform(
              lane, patch
          )
          ));
    @(negedge clk);
    check(!apply_done[lane], {what, ": done is one cycle"});
    apply_req[lane]   = 1'b0;
    apply_patch[lane] = 'x;
    apply_seq[lane]   = 'x;
  endtask

  task automatic check_tables(input string what);
    logic [63:0] data[4];
    int bad;
    bad = 0;
    reader_active = 1'b1;
    wait_cycles(2);
    for (int w = 0; w < WORDS; w++) begin
      wt_rd_en   = '1;
      wt_rd_addr = {2{7'(w)}};
      @(negedge clk);
      for (int lane = 0; lane < NUM_TYPES; lane++) begin
        if (wt_rd_data[lane] !== exp_table[lane][w]) begin
          bad++;
          if (bad < 6) begin
            $display("  lane %0d word %0d: engine %016h expected %016h", lane, w, wt_rd_data[lane],
                     exp_table[lane][w]);
          end
        end
      end
    end
    wt_rd_en = '0;
    reader_active = 1'b0;
    check(bad == 0, $sformatf("%s: %0d table words differ", what, bad));
  endtask

  task automatic check_config(input string what);
    for (int p = 0; p < NUM_PATCHES; p++) begin
      check(active_cfg[p] === exp_active[p] && pending_cfg[p] === exp_pending_cfg[p], $sformatf(
            "%s: patch %0d active %p pending %p, expected %p %p",
            what,
            p,
            active_cfg[p],
            pending_cfg[p],
            exp_active[p],
            exp_pending_cfg[p]
            ));
      check(cfg_structural[p] === exp_structural(p), $sformatf(
            "%s: structural flag of patch %0d", what, p));
      check(cfg_waiting[p] === exp_written[p], $sformatf(
            "%s: waiting flag of patch %0d is %0b", what, p, cfg_waiting[p]));
      check(cfg_hold[p] === exp_hold(p), $sformatf(
            "%s: hold flag of patch %0d is %0b", what, p, cfg_hold[p]));
    end
  endtask

  task automatic wait_idle(input string what);
    int waited;
    waited = 0;
    while (busy && waited < 1000) begin
      @(negedge clk);
      waited++;
    end
    check(!busy, {what, ": busy drops"});
    wait_cycles(2);
  endtask

  task automatic idle_inputs();
    ar_valid = 1'b0;
    ar_addr = '0;
    wcmd_valid = 1'b0;
    wcmd = 'x;
    seal_valid = 1'b0;
    seal_patch = 'x;
    seal_seq = 'x;
    apply_req = '0;
    apply_patch = 'x;
    apply_seq = 'x;
    wt_rd_en = '0;
    wt_rd_addr = '0;
    reader_active = 1'b0;
    basis_taken = '0;
  endtask

  task automatic do_reset(input int n);
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    wait_cycles(n);
    model_reset();
    rst_n = 1'b1;
  endtask

  function automatic patch_cfg_t random_cfg();
    patch_cfg_t cfg;
    cfg.enable = $urandom_range(1);
    cfg.single_round = $urandom_range(1);
    cfg.predecoder_en = $urandom_range(1);
    cfg.distance = 4'(2 * $urandom_range(1, 7) + 1);
    cfg.radius = 4'($urandom);
    cfg.basis = basis_e'($urandom_range(0, 2));
    return cfg;
  endfunction

  function automatic wcmd_t config_command(input int patch, input patch_cfg_t cfg);
    wcmd_t cmd;
    cmd = '0;
    cmd.kind = WCMD_CONFIG;
    cmd.patch = patch_t'(patch);
    cmd.cfg = cfg;
    return cmd;
  endfunction

  // TESTS
  task automatic test_scrub();
    wait_idle("scrub");
    check_tables("after scrub");
    check_config("after reset");
  endtask

  // Weight commands for the edges of one lane that exist at d = 3 + 2k and not at d - 2
  function automatic void ring_commands(input int patch, input int lane, input int k,
                                        input int weight, ref wcmd_t cmds[$]);
    int d;
    int inner;
    d = 3 + 2 * k;
    inner = (k == 0) ? 0 : d - 2;
    for (int r = 0; r < d; r++) begin
      for (int c = 0; c < d; c++) begin
        if (r >= inner || c >= inner)
          cmds.push_back(weight_command(patch, lane, 0, r * 16 + c, weight));
      end
    end
    for (int i = 0; i <= d; i++) begin
      for (int j = 0; j <= d; j++) begin
        bit exists;
        bit in_inner;
        if (lane == 0) begin
          exists   = ((i + j) % 2 == 0) && j >= 1 && j <= d - 1;
          in_inner = (k > 0) && i <= inner && j <= inner - 1;
        end else begin
          exists   = ((i + j) % 2 == 1) && i >= 1 && i <= d - 1;
          in_inner = (k > 0) && i <= inner - 1 && j <= inner;
        end
        if (exists && !in_inner)
          cmds.push_back(weight_command(patch, lane, 1, i * 8 + j / 2, weight));
      end
    end
  endfunction

  // Sends the commands in windows of at most 16, and both lanes apply each window.
  task automatic send_windows(input int patch, input wcmd_t cmds[$], input string what);
    int sent;
    sent = 0;
    foreach (cmds[n]) begin
      send_command(cmds[n], what);
      sent++;
      if (sent == ENTRIES || n == cmds.size() - 1) begin
        send_seal(patch, what);
        fork
          run_apply(0, patch, {what, " x"});
          run_apply(1, patch, {what, " z"});
        join
        sent = 0;
      end
    end
  endtask

  task automatic test_equal_weights();
    int patch;
    wcmd_t cmds[$];
    patch = 3;
    send_seal(patch, "defaults");
    fork
      run_apply(0, patch, "defaults x");
      run_apply(1, patch, "defaults z");
    join

    // Rings 0 and 1 of the X table move to weight 5
    for (int k = 0; k < 2; k++) begin
      cmds.delete();
      ring_commands(patch, 0, k, 5, cmds);
      send_windows(patch, cmds, $sformatf("x ring %0d", k));
    end

    // Edges that exist at no distance, and the other lane's table
    cmds.delete();
    cmds.push_back(weight_command(patch, 0, 0, 15 * 16 + 0, 7));
    cmds.push_back(weight_command(patch, 0, 0, 3 * 16 + 15, 7));
    cmds.push_back(weight_command(patch, 0, 1, 0 * 8 + 0, 7));
    cmds.push_back(weight_command(patch, 0, 1, 15 * 8 + 7, 7));
    cmds.push_back(weight_command(patch, 1, 0, 1 * 16 + 1, 6));
    cmds.push_back(weight_command(patch, 1, 1, 1 * 8 + 0, 6));
    send_windows(patch, cmds, "outside edges");

    // One edge changed and changed back, in one window and in two
    cmds.delete();
    cmds.push_back(weight_command(patch, 0, 0, 2 * 16 + 2, 3));
    cmds.push_back(weight_command(patch, 0, 0, 2 * 16 + 2, 5));
    send_windows(patch, cmds, "overwritten edge");
    cmds.delete();
    cmds.push_back(weight_command(patch, 0, 1, 3 * 8 + 1, 1));
    send_windows(patch, cmds, "time edge differs");
    cmds.delete();
    cmds.push_back(weight_command(patch, 0, 1, 3 * 8 + 1, 5));
    send_windows(patch, cmds, "time edge restored");

    // A ring-2 edge breaks only the larger distances
    cmds.delete();
    cmds.push_back(weight_command(patch, 0, 0, 6 * 16 + 0, 5));
    send_windows(patch, cmds, "ring 2 edge");
    cmds.delete();
    ring_commands(patch, 0, 6, 5, cmds);
    send_windows(patch, cmds, "x ring 6");

    // The Z table goes back to equal weights at weight 2, then everything at weight 7
    cmds.delete();
    cmds.push_back(weight_command(patch, 1, 0, 1 * 16 + 1, 2));
    cmds.push_back(weight_command(patch, 1, 1, 1 * 8 + 0, 2));
    send_windows(patch, cmds, "z restored");
    for (int k = 0; k < NUM_DIST_CLASSES; k++) begin
      cmds.delete();
      ring_commands(patch, 1, k, 7, cmds);
      send_windows(patch, cmds, $sformatf("z ring %0d", k));
    end
    wait_idle("equal weights");
    check_tables("equal weights");
  endtask

  task automatic test_errors_and_full();
    int patch;
    patch = 2;
    send_command(weight_command(patch, 0, 0, 8'h11, 0), "weight 0 space");
    send_command(weight_command(patch, 1, 1, 8'h23, 0), "weight 0 time");
    for (int n = 0; n < ENTRIES; n++) begin
      send_command(weight_command(patch, n % 2, n % 3 == 0, 17 * n % 128, 1 + n % 7), "fill");
    end
    send_command(weight_command(patch, 0, 0, 8'h44, 5), "seventeenth entry");
    send_command(weight_command(patch, 1, 1, 8'h05, 3), "still full");
    send_command(weight_command(3, 1, 1, 8'h05, 3), "other patch has room");
    send_seal(patch, "seal full");
    send_command(weight_command(patch, 0, 0, 8'h44, 5), "full after seal");
    fork
      run_apply(0, patch, "apply x full");
      run_apply(1, patch, "apply z full");
    join
    send_command(weight_command(patch, 0, 0, 8'h44, 5), "room after apply");
    wait_idle("full");
    check_tables("full buffer");
  endtask

  // Entries sent before a close belong to that window, entries sent after it wait for the next.
  task automatic test_seal_order();
    int patch;
    patch = 1;
    send_command(weight_command(patch, 0, 0, 8'h33, 7), "before close x");
    send_command(weight_command(patch, 1, 1, 8'h2A, 6), "before close z");
    send_command(weight_command(patch, 0, 0, 8'h33, 4), "before close x again");
    send_seal(patch, "close");
    send_command(weight_command(patch, 0, 0, 8'h33, 1), "after close x");
    send_command(weight_command(patch, 1, 1, 8'h2A, 5), "after close z");
    send_command(weight_command(0, 0, 0, 8'h33, 3), "other patch");
    fork
      run_apply(0, patch, "apply x first window");
      run_apply(1, patch, "apply z first window");
    join
    wait_idle("first window");
    check_tables("first window");
    send_seal(patch, "second close");
    run_apply(1, patch, "apply z second window");
    check_tables("z second window");
    run_apply(0, patch, "apply x second window");
    check_tables("x second window");
  endtask

  // A command and a seal of the same patch accepted on one edge
  task automatic test_same_cycle();
    int patch;
    patch = 0;
    send_command(weight_command(patch, 0, 1, 8'h19, 6), "old value");
    send_command(config_command(patch, '{BASIS_NONE, 1'b1, 1'b0, 1'b1, 4'd7, 4'd2}),
                 "pending config");
    @(negedge clk);
    send_command_and_seal(patch, weight_command(patch, 0, 1, 8'h19, 3));
    check_config("seal and command");
    run_apply(0, patch, "apply old value");
    check_tables("old value written");
    send_seal(patch, "close new value");
    run_apply(0, patch, "apply new value");
    run_apply(1, patch, "apply z nothing");
    run_apply(1, patch, "apply z nothing again");
    check_tables("new value written");

    // Config and seal on one edge: active takes the old pending value
    send_command(config_command(patch, '{BASIS_NONE, 1'b1, 1'b1, 1'b0, 4'd9, 4'd0}), "config a");
    @(negedge clk);
    send_command_and_seal(patch, config_command(patch, '{BASIS_NONE, 1'b0, 1'b0, 1'b0, 4'd15, 4'd7}
                          ));
    check_config("config and seal");
    fork
      run_apply(0, patch, "drain x");
      run_apply(1, patch, "drain z");
    join
  endtask

  task automatic test_immediate_config();
    send_command(config_command(3, '{BASIS_NONE, 1'b1, 1'b0, 1'b1, 4'd11, 4'd3}),
                 "busy patch config");
    wait_cycles(10);
    check_config("pending while streaming");
    @(negedge clk);
    patch_idle[3] = 1'b1;
    model_in_force(3);
    wait_cycles(4);
    check_config("idle patch takes config");
    send_command(config_command(3, '{BASIS_NONE, 1'b0, 1'b0, 1'b0, 4'd5, 4'd0}),
                 "idle patch config");
    model_in_force(3);
    wait_cycles(4);
    check_config("idle patch takes second config");
    patch_idle[3] = 1'b0;
    wait_idle("immediate");
  endtask

  // START BASIS
  function automatic patch_cfg_t make_cfg(input bit enable, input int distance, input bit single,
                                          input basis_e basis);
    patch_cfg_t cfg;
    cfg = '0;
    cfg.enable = enable;
    cfg.single_round = single;
    cfg.distance = 4'(distance);
    cfg.basis = basis;
    return cfg;
  endfunction

  // Driven at a negative edge like an ingress output, so the unit sees it on the next edge
  task automatic pulse_basis_taken(input int patch, input string what);
    @(negedge clk);
    basis_taken[patch] = 1'b1;
    model_basis_taken(patch);
    @(negedge clk);
    basis_taken[patch] = 1'b0;
    check_config({what, ": next cycle"});
  endtask

  // The start is judged in the cycle of the write handshake.
  task automatic send_command_and_taken(input int patch, input wcmd_t cmd, input bit with_seal);
    int seq;
    @(negedge clk);
    wcmd_valid = 1'b1;
    wcmd = cmd;
    if (with_seal) begin
      seq = next_seq[patch];
      seal_valid = 1'b1;
      seal_patch = patch_t'(patch);
      seal_seq = seq_t'(seq);
    end
    #1;
    while (!(wcmd_ready && (seal_ready || !with_seal))) begin
      @(negedge clk);
      #1;
    end
    basis_taken[patch] = 1'b1;
    model_basis_taken(patch);
    if (with_seal) begin
      next_seq[patch] = (seq + 1) % 256;
      model_seal(patch, seq);
    end
    void'(model_command(cmd));
    @(negedge clk);
    basis_taken[patch] = 1'b0;
    wcmd_valid = 1'b0;
    wcmd = 'x;
    seal_valid = 1'b0;
    seal_patch = 'x;
    seal_seq = 'x;
    #1;
    while (!wcmd_done) begin
      @(negedge clk);
      #1;
    end
    check(!wcmd_error, "config with a taken basis");
  endtask

  task automatic seal_and_taken(input int patch);
    int seq;
    @(negedge clk);
    seq = next_seq[patch];
    next_seq[patch] = (seq + 1) % 256;
    seal_valid = 1'b1;
    seal_patch = patch_t'(patch);
    seal_seq = seq_t'(seq);
    #1;
    while (!seal_ready) begin
      @(negedge clk);
      #1;
    end
    basis_taken[patch] = 1'b1;
    model_basis_taken(patch);
    model_seal(patch, seq);
    @(negedge clk);
    basis_taken[patch] = 1'b0;
    seal_valid = 1'b0;
    seal_patch = 'x;
    seal_seq = 'x;
  endtask

  task automatic drain_applies(input int patch, input string what);
    for (int lane = 0; lane < NUM_TYPES; lane++) begin
      while (sealed_seqs[lane][patch].size() > 0) run_apply(lane, patch, what);
    end
  endtask

  // Arming at a close, hold and structural flags, the start that takes the basis, later writes
  task automatic test_basis_close();
    int patch;
    patch_cfg_t base;
    patch = 1;
    base  = make_cfg(1'b1, 7, 1'b0, BASIS_NONE);
    send_command(config_command(patch, base), "basis base");
    send_seal(patch, "basis base close");
    check_config("basis base in force");

    // A basis alone holds rounds and makes no flush
    base.basis = BASIS_Z;
    send_command(config_command(patch, base), "arm z");
    wait_cycles(2);
    check_config("z pending");
    check(cfg_hold[patch] && !cfg_structural[patch], "basis alone holds and is not structural");
    check(active_cfg[patch].basis === BASIS_NONE, "z not in force before the close");
    send_seal(patch, "z close");
    check_config("z in force at the close");
    check(active_cfg[patch].basis === BASIS_Z && !cfg_hold[patch], "z in force, no hold");

    // The unit stays clocked while the basis waits, so the start is never missed.
    drain_applies(patch, "z drain");
    for (int c = 0; c < 40; c++) begin
      @(negedge clk);
      check(unit_en, "unit clocked while a basis is in force");
    end
    pulse_basis_taken(patch, "z taken");
    check(active_cfg[patch].basis === BASIS_NONE && pending_cfg[patch].basis === BASIS_NONE,
          "taken basis reads none in force and pending");
    check(active_cfg[patch].distance === 4'd7 && active_cfg[patch].enable,
          "other fields kept by the start");
    wait_idle("after z taken");
    wait_cycles(3);
    check(!unit_en, "unit gated again once the basis is taken");

    // A later write of the same basis (read-modify-write) keeps its own basis.
    base.basis = BASIS_X;
    send_command(config_command(patch, base), "arm x");
    send_seal(patch, "x close");
    base.predecoder_en = 1'b1;
    send_command(config_command(patch, base), "rewrite with x");
    wait_cycles(2);
    check_config("rewrite pending");
    check(!cfg_hold[patch], "same basis pending makes no hold");
    pulse_basis_taken(patch, "x taken with a later write");
    check(active_cfg[patch].basis === BASIS_NONE && pending_cfg[patch].basis === BASIS_X,
          "later write keeps x pending");
    check(cfg_hold[patch] && !cfg_structural[patch], "kept basis holds the next rounds");
    send_seal(patch, "kept x close");
    check(active_cfg[patch].basis === BASIS_X && active_cfg[patch].predecoder_en,
          "kept x in force at the next close");
    pulse_basis_taken(patch, "kept x taken");

    // A later write of another basis comes into force after the start
    base.basis = BASIS_X;
    send_command(config_command(patch, base), "arm x again");
    send_seal(patch, "x again close");
    base.basis = BASIS_Z;
    send_command(config_command(patch, base), "z behind x");
    pulse_basis_taken(patch, "x taken with z behind");
    check(pending_cfg[patch].basis === BASIS_Z, "z kept pending");
    send_seal(patch, "z behind close");
    check(active_cfg[patch].basis === BASIS_Z, "z in force");

    // Disarm before the start
    base.basis = BASIS_NONE;
    send_command(config_command(patch, base), "disarm");
    wait_cycles(2);
    check(cfg_hold[patch] && !cfg_structural[patch], "disarm holds");
    send_seal(patch, "disarm close");
    check_config("disarmed");

    // A structural change with a basis
    base = make_cfg(1'b1, 9, 1'b0, BASIS_X);
    send_command(config_command(patch, base), "distance and basis");
    wait_cycles(2);
    check(cfg_hold[patch] && cfg_structural[patch], "distance and basis hold, structural");
    send_seal(patch, "distance and basis close");
    check_config("distance and basis in force");
    pulse_basis_taken(patch, "distance start takes x");
    drain_applies(patch, "basis close drain");
    wait_idle("basis close");
  endtask

  // Starts that meet a write or a close in the same cycle
  task automatic test_basis_same_cycle();
    int patch;
    patch_cfg_t base;
    patch = 2;
    base  = make_cfg(1'b1, 5, 1'b0, BASIS_X);
    send_command(config_command(patch, base), "arm x");
    send_seal(patch, "x close");
    check_config("x in force");

    // A write in the start's cycle wins for the pending value
    base.basis = BASIS_Z;
    send_command_and_taken(patch, config_command(patch, base), 1'b0);
    check_config("write and start");
    check(active_cfg[patch].basis === BASIS_NONE && pending_cfg[patch].basis === BASIS_Z,
          "write with the start arms z");
    send_seal(patch, "z close");
    check(active_cfg[patch].basis === BASIS_Z, "z in force");

    // Write of none in the start's cycle
    base.basis  = BASIS_NONE;
    base.radius = 4'd2;
    send_command_and_taken(patch, config_command(patch, base), 1'b0);
    check_config("none written with the start");
    send_seal(patch, "none close");
    check_config("none in force");

    // Close in the start's cycle with nothing written
    base.basis = BASIS_X;
    send_command(config_command(patch, base), "arm x for close");
    send_seal(patch, "x for close");
    seal_and_taken(patch);
    check_config("close and start");
    check(active_cfg[patch].basis === BASIS_NONE && pending_cfg[patch].basis === BASIS_NONE,
          "close and start clear x");

    // A close in the start's cycle brings a later pending write into force
    base.basis = BASIS_X;
    send_command(config_command(patch, base), "arm x");
    send_seal(patch, "x close");
    base.basis = BASIS_Z;
    send_command(config_command(patch, base), "z pending");
    seal_and_taken(patch);
    check_config("close and start with z pending");
    check(active_cfg[patch].basis === BASIS_Z, "z in force at the close");

    // Write, close and start in one cycle
    base.basis = BASIS_X;
    send_command_and_taken(patch, config_command(patch, base), 1'b1);
    check_config("write, close and start");
    check(active_cfg[patch].basis === BASIS_NONE && pending_cfg[patch].basis === BASIS_X,
          "write, close and start leave x pending");
    send_seal(patch, "x after triple");
    pulse_basis_taken(patch, "x after triple taken");
    drain_applies(patch, "same cycle drain");
    wait_idle("basis same cycle");
  endtask

  // On a patch with no open stream the basis comes into force in the cycle after the write is taken.
  task automatic test_basis_idle();
    int patch;
    patch_cfg_t cfg;
    patch = 3;
    patch_idle[patch] = 1'b1;
    wait_idle("idle basis start");
    for (int b = 1; b <= 2; b++) begin
      cfg = make_cfg(1'b1, 3 + 2 * b, 1'b0, basis_e'(b));
      @(negedge clk);
      wcmd_valid = 1'b1;
      wcmd = config_command(patch, cfg);
      #1;
      while (!wcmd_ready) begin
        @(negedge clk);
        #1;
      end
      void'(model_command(wcmd));
      @(negedge clk);
      wcmd_valid = 1'b0;
      wcmd = 'x;
      check(active_cfg[patch].basis === BASIS_NONE, "idle basis not in force in the cycle after");
      @(negedge clk);
      model_in_force(patch);
      check_config($sformatf("idle basis %0d in force two cycles after the handshake", b));
      pulse_basis_taken(patch, "idle basis taken");
      wait_idle("idle basis");
    end

    // A write equal to the configuration in force still comes into force, so it is not kept
    cfg = make_cfg(1'b1, 3, 1'b0, BASIS_X);
    send_command(config_command(patch, cfg), "idle x");
    wait_cycles(2);
    model_in_force(patch);
    send_command(config_command(patch, cfg), "idle x again");
    wait_cycles(2);
    model_in_force(patch);
    check_config("idle x again in force");
    pulse_basis_taken(patch, "idle x taken");
    check(pending_cfg[patch].basis === BASIS_NONE, "equal idle write not kept");
    patch_idle[patch] = 1'b0;
    wait_idle("idle basis end");
  endtask

  // LATE CHANGE AT A CLOSE
  // A change of enable, distance or mode that meets a close with two rounds past the round buffer
  // stays pending whole, basis and predecoder fields included, and the weights are sealed as usual.
  // One round past is the case just below, where the close takes the change.
  task automatic late_change_close(input int patch, input patch_cfg_t cfg, input string what);
    patch_cfg_t kept_cfg;
    kept_cfg = active_cfg[patch];
    send_command(weight_command(patch, 0, 0, 8'h24, 6), {what, ": weight x"});
    send_command(weight_command(patch, 1, 1, 8'h12, 5), {what, ": weight z"});
    send_command(config_command(patch, cfg), {what, ": write"});
    wait_cycles(2);
    check(cfg_structural[patch] && cfg_hold[patch], {what, ": structural and hold"});
    @(negedge clk);
    passed_ahead[patch] = 1'b1;
    send_seal(patch, {what, ": close with two rounds past"});
    check(active_cfg[patch] === kept_cfg, {what, ": configuration in force kept"});
    check(pending_cfg[patch] === cfg && cfg_waiting[patch], {what, ": write still pending"});
    check(cfg_structural[patch] && cfg_hold[patch], {what, ": hold stays for the next close"});
    check_config({what, ": after the late close"});
    fork
      run_apply(0, patch, {what, ": apply x of the late close"});
      run_apply(1, patch, {what, ": apply z of the late close"});
    join
    check_tables({what, ": weights sealed to the late close"});

    // The next close finds one round past at most and takes the change
    send_seal(patch, {what, ": close with rounds still past"});
    check_config({what, ": rounds still past, still deferred"});
    check(active_cfg[patch] === kept_cfg, {what, ": still not in force"});
    passed_ahead[patch] = 1'b0;
    send_seal(patch, {what, ": close with one round past"});
    check(active_cfg[patch] === cfg && !cfg_waiting[patch], {what, ": change in force"});
    check(!cfg_structural[patch] && !cfg_hold[patch], {what, ": no hold after the change"});
    check_config({what, ": after the taking close"});
    if (cfg.basis != BASIS_NONE) pulse_basis_taken(patch, {what, ": basis taken"});
    drain_applies(patch, {what, ": drain"});
  endtask

  task automatic test_late_change();
    int patch;
    patch_cfg_t cfg;
    patch = 2;
    cfg = make_cfg(1'b1, 5, 1'b0, BASIS_NONE);
    cfg.radius = 4'd1;
    send_command(config_command(patch, cfg), "late base");
    send_seal(patch, "late base close");
    drain_applies(patch, "late base drain");
    check_config("late base in force");

    // Distance, with a basis and predecoder fields in the same write
    cfg = make_cfg(1'b1, 3, 1'b0, BASIS_X);
    cfg.predecoder_en = 1'b1;
    cfg.radius = 4'd5;
    late_change_close(patch, cfg, "late distance");

    // Mode, then enable
    cfg = make_cfg(1'b1, 3, 1'b1, BASIS_NONE);
    late_change_close(patch, cfg, "late mode");
    cfg = make_cfg(1'b0, 3, 1'b1, BASIS_NONE);
    late_change_close(patch, cfg, "late disable");

    // Exactly one round past: the close takes the distance change
    cfg = make_cfg(1'b1, 9, 1'b0, BASIS_NONE);
    send_command(config_command(patch, cfg), "one round past write");
    passed_ahead[patch] = 1'b0;
    send_seal(patch, "one round past close");
    check(active_cfg[patch] === cfg && !cfg_structural[patch], "one round past takes the change");
    check_config("one round past");

    // A write that changes none of enable, distance and mode is taken with rounds past
    cfg.predecoder_en = 1'b1;
    cfg.radius = 4'd3;
    cfg.basis = BASIS_Z;
    send_command(config_command(patch, cfg), "predecoder and basis with rounds past");
    @(negedge clk);
    passed_ahead[patch] = 1'b1;
    send_seal(patch, "predecoder and basis close");
    check(active_cfg[patch] === cfg, "predecoder and basis taken with rounds past");
    check_config("predecoder and basis");
    passed_ahead[patch] = 1'b0;
    pulse_basis_taken(patch, "late z taken");

    // Two rounds past on another patch change nothing here
    cfg = make_cfg(1'b1, 11, 1'b0, BASIS_NONE);
    send_command(config_command(patch, cfg), "other patch past");
    passed_ahead = '1;
    passed_ahead[patch] = 1'b0;
    send_seal(patch, "other patch past close");
    passed_ahead = '0;
    check(active_cfg[patch] === cfg, "rounds past on other patches do not defer");
    check_config("other patch past");
    drain_applies(patch, "late change drain");
    wait_idle("late change");
  endtask

  // A taken basis shows as none in reads whose AR handshake is in the start's cycle or later.
  task automatic test_basis_read_timing();
    localparam int START = 4;
    int patch;
    int first_none[2];
    patch_cfg_t cfg;
    patch = 0;
    first_none = '{99, 99};
    for (int kind = 0; kind < 2; kind++) begin
      for (int offset = -3; offset <= 3; offset++) begin
        logic [31:0] data;
        bit exp_none;
        int reads;
        cfg = make_cfg(1'b1, 3, 1'b0, (offset % 2 == 0) ? BASIS_Z : BASIS_X);
        send_command(config_command(patch, cfg), "read timing arm");
        send_seal(patch, "read timing close");
        drain_applies(patch, "read timing drain");
        reads = r_count;
        for (int c = 0; c <= START + 3; c++) begin
          @(negedge clk);
          basis_taken[patch] = (c == START);
          if (c == START) model_basis_taken(patch);
          ar_valid = (c == START + offset);
          ar_addr  = (kind == 0) ? REG_PATCH_ACTIVE : REG_PATCH_CFG;
          #1;
          if (ar_valid) check(ar_ready, "read timing AR taken at once");
        end
        @(negedge clk);
        ar_valid = 1'b0;
        while (r_count == reads) @(negedge clk);
        data = r_taken;
        exp_none = (offset >= 0);
        check(data[CFG_BASIS_LSB+:CFG_BASIS_W] == (exp_none ? 2'(BASIS_NONE) : 2'(cfg.basis)),
              $sformatf(
              "%s read with AR at start offset %0d: basis %0d",
              (kind == 0) ? "PATCH_ACTIVE" : "PATCH_CFG",
              offset,
              data[CFG_BASIS_LSB+:CFG_BASIS_W]
              ));
        if (data[CFG_BASIS_LSB+:CFG_BASIS_W] == 2'(BASIS_NONE) && first_none[kind] == 99)
          first_none[kind] = offset;
        check_config("read timing");
      end
    end
    $display(
        "FIGURE basis read: none from AR at start offset %0d in PATCH_ACTIVE, %0d in PATCH_CFG",
        first_none[0], first_none[1]);
    wait_idle("read timing");
  endtask

  task automatic test_empty_apply();
    send_seal(2, "empty close");
    fork
      run_apply(0, 2, "empty apply x");
      run_apply(1, 2, "empty apply z");
    join
    wait_idle("empty apply");
  endtask

  // Random traffic on every patch, lanes applying in parallel and in seal order
  // Two writes to one edge in one window, back to back, then back to the reset weight. The second
  // update must see the first one's weight as the old value, or the counts drift.
  task automatic test_same_edge_twice();
    for (int lane = 0; lane < NUM_TYPES; lane++) begin
      send_command(weight_command(3, lane, 0, 2 * 16 + 3, 5), "same edge first");
      send_command(weight_command(3, lane, 0, 2 * 16 + 3, 2), "same edge second");
      send_command(weight_command(3, lane, 1, 2 * 8 + 1, 6), "same time edge first");
      send_command(weight_command(3, lane, 1, 2 * 8 + 1, 2), "same time edge second");
    end
    send_seal(3, "same edge");
    fork
      run_apply(0, 3, "same edge x");
      run_apply(1, 3, "same edge z");
    join
    wait_idle("same edge");
    check_tables("same edge");
  endtask

  // Two writes whose locations differ only in bit 7, the second into a lower slot than the first.
  // A sealed entry holds slot 0 while the first write takes slot 1, and the lane frees slot 0 by
  // applying its window before the second write.
  task automatic write_location_pair(input int patch, input int lane, input bit time_kind,
                                     input int location, input int first_weight,
                                     input int second_weight, input string what);
    string name;
    int other;
    name  = $sformatf("%s, lane %0d", what, lane);
    other = location ^ 128;
    check(exp_pending[patch].size() == 0, {name, ": pending buffer empty"});
    send_command(weight_command(patch, lane, 0, 1 * 16 + 1, 2), {name, ": sealed entry"});
    send_seal(patch, {name, ": earlier close"});
    send_command(weight_command(patch, lane, time_kind, location, first_weight), {name, ": first"});
    run_apply(lane, patch, {name, ": earlier apply"});

    send_command(weight_command(patch, lane, time_kind, other, second_weight), {name, ": second"});
    send_seal(patch, {name, ": close"});
    run_apply(lane, patch, {name, ": apply"});
    check_tables(name);

    // Both locations go back to the reset weight, so that a failure here stays out of later checks.
    send_command(weight_command(patch, lane, time_kind, location, 2), {name, ": restore first"});
    send_command(weight_command(patch, lane, time_kind, other, 2), {name, ": restore second"});
    send_seal(patch, {name, ": restore close"});
    drain_applies(patch, {name, ": drain"});
    wait_idle(name);
    check_tables({name, ": restored"});
  endtask

  // L and L + 128 name one time edge, so the later write holds. Rows r and r + 8 are two space edges.
  task automatic test_location_bit7();
    for (int lane = 0; lane < NUM_TYPES; lane++) begin
      write_location_pair(0, lane, 1, (2 + lane) * 8 + 1, 1, 6, "time edge L then L + 128");
      write_location_pair(0, lane, 1, 128 + (2 + lane) * 8 + 1, 3, 5, "time edge L + 128 then L");
      write_location_pair(0, lane, 0, 2 * 16 + 3 + lane, 4, 7, "space rows r and r + 8");
    end
  endtask

  task automatic test_random(input int rounds);
    for (int n = 0; n < rounds; n++) begin
      int choice;
      int patch;
      choice = $urandom_range(0, 99);
      patch  = $urandom_range(0, 3);
      if (choice < 55) begin
        send_command(random_weight_command(patch), "random weight");
      end else if (choice < 62) begin
        send_command(config_command(patch, random_cfg()), "random config");
      end else if (choice < 75) begin
        passed_ahead[patch] = ($urandom_range(0, 3) == 0);
        send_seal(patch, "random seal");
        passed_ahead[patch] = 1'b0;
      end else if (choice < 78) begin
        pulse_basis_taken(patch, "random start");
      end else if (choice < 95) begin
        int other;
        other = $urandom_range(0, 3);
        fork
          if (sealed_seqs[0][patch].size() > 0) run_apply(0, patch, "random apply x");
          if (sealed_seqs[1][other].size() > 0) run_apply(1, other, "random apply z");
        join
      end else begin
        check_tables("random");
        check_config("random");
      end
    end
    for (int p = 0; p < NUM_PATCHES; p++) begin
      for (int lane = 0; lane < NUM_TYPES; lane++) begin
        while (sealed_seqs[lane][p].size() > 0) run_apply(lane, p, "final apply");
      end
    end

    // The unit stays clocked while a basis is in force, until a start takes it.
    for (int p = 0; p < NUM_PATCHES; p++) begin
      if (exp_active[p].basis != BASIS_NONE) begin
        wait_cycles(4);
        check(unit_en, "random: unit clocked while a basis is in force");
      end
      pulse_basis_taken(p, "random end start");
    end
    wait_idle("random");
    check_tables("random end");
    check_config("random end");
  endtask

  // Reset during an apply, then a command in the first cycle after it
  task automatic test_reset_in_traffic();
    for (int n = 0; n < 10; n++) begin
      send_command(random_weight_command(1), "before reset");
    end
    send_seal(1, "before reset");
    fork
      begin
        apply_req[0]   = 1'b1;
        apply_patch[0] = 2'd1;
        apply_seq[0]   = seq_t'(sealed_seqs[0][1][0]);
      end
      begin
        wait_cycles(3);
      end
    join
    do_reset(5);
    #1;
    check(wcmd_ready && seal_ready, "ready in first cycle after reset");
    wcmd_valid = 1'b1;
    wcmd = weight_command(1, 1, 1, 8'h7F, 7);
    void'(model_command(wcmd));
    @(negedge clk);
    wcmd_valid = 1'b0;
    #1;
    while (!wcmd_done) begin
      @(negedge clk);
      #1;
    end
    check(!wcmd_error, "first command after reset");
    check_config("after reset");
    wait_idle("after reset");
    check_tables("after reset");
    send_seal(1, "after reset");
    fork
      run_apply(0, 1, "after reset x");
      run_apply(1, 1, "after reset z");
    join
    check_tables("after reset apply");
  endtask

  task automatic read_register(input logic [11:0] addr, output logic [31:0] data,
                               output logic [1:0] resp);
    @(negedge clk);
    ar_valid = 1'b1;
    ar_addr  = addr;
    #1;
    while (!ar_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    ar_valid = 1'b0;
    ar_addr  = '0;
    while (!r_valid) @(negedge clk);
    data = r_data;
    resp = r_resp;
  endtask

  // Every other register through the same read port. This register file has its write channel,
  // events and neighbour handshakes tied off, so each reads its reset value, and the frame word
  // input is tied to 0.
  task automatic test_register_reads();
    localparam logic [1:0] OKAY = 2'b00;
    localparam logic [1:0] SLVERR = 2'b10;
    logic [11:0] addr[$];
    logic [31:0] value[$];
    logic [11:0] holes[] = '{12'h00C, 12'h02C, 12'h078, 12'h13C, 12'h1C0, 12'h200, 12'hFFC};
    logic [31:0] data;
    logic [1:0] resp;
    int earlier;

    // Named registers
    addr  = '{12'h000, 12'h004, 12'h008, 12'h010, 12'h014, 12'h018, 12'h01C, 12'h020};
    value = '{32'h524B_5343, 32'h0001_0000, 32'd0, 32'd0, 32'd0, 32'd200, 32'd200, 32'd1440};
    addr  = {addr, 12'h024, 12'h028, 12'h030, 12'h060, 12'h064, 12'h070, 12'h074};
    value = {value, 32'd0, 32'd0, 32'd0, 32'd0, 32'd0, 32'd0, 32'd0};
    foreach (addr[k]) begin
      read_register(addr[k], data, resp);
      check(resp === OKAY && data === value[k], $sformatf(
            "register read 0x%03h = 0x%08h resp %0d, expected 0x%08h resp 0",
            addr[k],
            data,
            resp,
            value[k]
            ));
    end

    // Counters and histogram bins, total cycles counting from reset
    for (int k = 0; k < 15; k++) begin
      earlier = cycles_since_reset;
      read_register(12'h100 + 12'(4 * k), data, resp);
      if (k == 13) begin
        check(
            resp === OKAY && longint'(data) >= earlier - 2 && longint'(data) <= cycles_since_reset,
            $sformatf("total cycles %0d outside %0d..%0d", data, earlier - 2, cycles_since_reset));
      end else begin
        check(
            resp === OKAY && data === 32'd0, $sformatf(
            "counter 0x%03h = 0x%08h resp %0d, expected 0 resp 0", 12'h100 + 12'(4 * k), data, resp
            ));
      end
    end
    for (int b = 0; b < 16; b++) begin
      read_register(12'h180 + 12'(4 * b), data, resp);
      check(resp === OKAY && data === 32'd0, $sformatf(
            "histogram bin %0d = 0x%08h resp %0d, expected 0 resp 0", b, data, resp));
    end

    // Unmapped addresses read 0 with SLVERR
    foreach (holes[h]) begin
      read_register(holes[h], data, resp);
      check(resp === SLVERR && data === 32'd0, $sformatf(
            "unmapped read 0x%03h = 0x%08h resp %0d, expected 0 resp 2", holes[h], data, resp));
    end
  endtask

  initial begin
    void'($urandom(SEED));
    idle_inputs();
    patch_idle   = '0;
    passed_ahead = '0;
    model_reset();
    wait_cycles(5);
    rst_n = 1'b1;

    test_scrub();
    test_equal_weights();
    test_errors_and_full();
    test_seal_order();
    test_same_cycle();
    test_immediate_config();
    test_basis_close();
    test_basis_same_cycle();
    test_basis_idle();
    test_late_change();
    test_basis_read_timing();
    test_empty_apply();
    test_same_edge_twice();
    test_location_bit7();
    test_random(600);
    test_reset_in_traffic();
    test_random(300);
    test_register_reads();

    $display("unit clock enabled in %0d of %0d cycles", enabled_cycles, cycles);
    if (errors == 0) begin
      $display("TEST PASSED: %0d checks in %0d cycles", checks, cycles);
      $finish;
    end else begin
      $display("TEST FAILED: %0d of %0d checks", errors, checks);
      $fatal(1);
    end
  end

endmodule
