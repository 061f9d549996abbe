module tb_peeler;
  import rk_pkg::*;

  localparam int NUM_LANES = 2;
  localparam int NODE_WORDS = 2048;
  localparam int EDGE_WORDS = 128;
  localparam int BOUNDARY = 4095;
  localparam int RANDOM_JOBS = 400;
  localparam int JOB_WATCHDOG = 200000;
  localparam int SEED = 20240611;

  typedef struct {
    int a;
    int b;  // -1 for the boundary node
    bit is_space;
    int t;
    int qubit;
    int time_edge;
    int stab;
  } tree_edge_t;

  typedef struct {
    int ty;
    int distance;
    int length;
    int commit_len;
    bit top_open;
    bit bottom_open;
    bit single_round;
    bit flush;
    bit discard;
    status_e status;
    int ready_pct;
  } scenario_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT SIDE
  logic                                          start             [NUM_LANES];
  job_t                                          job               [NUM_LANES];
  status_e                                       status            [NUM_LANES];
  logic    [       COUNT_W-1:0]                  count             [NUM_LANES];
  logic                                          done              [NUM_LANES];
  logic                                          busy              [NUM_LANES];
  logic                                          commit_valid      [NUM_LANES];
  logic                                          commit_ready      [NUM_LANES];
  commit_t                                       commit            [NUM_LANES];
  logic                                          cut_valid         [NUM_LANES];
  logic                                          cut_ready         [NUM_LANES];
  cut_t                                          cut               [NUM_LANES];
  logic                                          dut_node_wr_en    [NUM_LANES];
  logic    [   NODE_WORD_W-1:0]                  dut_node_wr_addr  [NUM_LANES];
  logic    [    RAM_DATA_W-1:0]                  dut_node_wr_data  [NUM_LANES];
  logic    [    RAM_DATA_W-1:0]                  dut_node_wr_mask  [NUM_LANES];

  // PRELOAD SIDE
  logic                                          tb_node_wr_en     [NUM_LANES];
  logic    [   NODE_WORD_W-1:0]                  tb_node_wr_addr   [NUM_LANES];
  logic    [    RAM_DATA_W-1:0]                  tb_node_wr_data   [NUM_LANES];
  logic    [NUM_EDGE_BANKS-1:0]                  tb_edge_wr_en     [NUM_LANES];
  logic    [NUM_EDGE_BANKS-1:0][EDGE_WORD_W-1:0] tb_edge_wr_addr   [NUM_LANES];
  logic    [NUM_EDGE_BANKS-1:0][ RAM_DATA_W-1:0] tb_edge_wr_data   [NUM_LANES];
  logic                                          tb_touched_wr_en  [NUM_LANES];
  logic    [     TOUCHED_W-1:0]                  tb_touched_wr_addr[NUM_LANES];
  node_t                                         tb_touched_wr_data[NUM_LANES];

  int                                            ready_pct = 100;
  int                                            stall_len = 0;

  for (genvar g = 0; g < NUM_LANES; g++) begin : g_lane
    logic node_rd_en;
    logic [NODE_WORD_W-1:0] node_rd_addr;
    logic [RAM_DATA_W-1:0] node_rd_data;
    logic [NUM_EDGE_BANKS-1:0] edge_rd_en;
    logic [NUM_EDGE_BANKS-1:0][EDGE_WORD_W-1:0] edge_rd_addr;
    logic [NUM_EDGE_BANKS-1:0][RAM_DATA_W-1:0] edge_rd_data;
    logic touched_rd_en;
    logic [TOUCHED_W-1:0] touched_rd_addr;
    node_t touched_rd_data;

    rk_peeler #(
        .TYPE(stype_e'(g))
    ) u_dut (
        .i_clk            (clk),
        .i_rst_n          (rst_n),
        .i_start          (start[g]),
        .i_job            (job[g]),
        .i_status         (status[g]),
        .i_touched_count  (count[g]),
        .o_done           (done[g]),
        .o_node_rd_en     (node_rd_en),
        .o_node_rd_addr   (node_rd_addr),
        .i_node_rd_data   (node_rd_data),
        .o_node_wr_en     (dut_node_wr_en[g]),
        .o_node_wr_addr   (dut_node_wr_addr[g]),
        .o_node_wr_data   (dut_node_wr_data[g]),
        .o_node_wr_mask   (dut_node_wr_mask[g]),
        .o_edge_rd_en     (edge_rd_en),
        .o_edge_rd_addr   (edge_rd_addr),
        .i_edge_rd_data   (edge_rd_data),
        .o_touched_rd_en  (touched_rd_en),
        .o_touched_rd_addr(touched_rd_addr),
        .i_touched_rd_data(touched_rd_data),
        .o_commit_valid   (commit_valid[g]),
        .i_commit_ready   (commit_ready[g]),
        .o_commit         (commit[g]),
        .o_cut_valid      (cut_valid[g]),
        .i_cut_ready      (cut_ready[g]),
        .o_cut            (cut[g]),
        .o_busy           (busy[g])
    );

    rk_sram_1r1w #(
        .DEPTH(NODE_WORDS),
        .WIDTH(RAM_DATA_W)
    ) u_node_ram (
        .i_clk    (clk),
        .i_rst_n  (rst_n),
        .i_rd_en  (node_rd_en),
        .i_rd_addr(node_rd_addr),
        .o_rd_data(node_rd_data),
        .i_wr_en  (tb_node_wr_en[g] || dut_node_wr_en[g]),
        .i_wr_addr(tb_node_wr_en[g] ? tb_node_wr_addr[g] : dut_node_wr_addr[g]),
        .i_wr_data(tb_node_wr_en[g] ? tb_node_wr_data[g] : dut_node_wr_data[g]),
        .i_wr_mask(tb_node_wr_en[g] ? '1 : dut_node_wr_mask[g])
    );

    for (genvar bank = 0; bank < NUM_EDGE_BANKS; bank++) begin : g_edge
      rk_sram_1r1w #(
          .DEPTH(EDGE_WORDS),
          .WIDTH(RAM_DATA_W)
      ) u_edge_ram (
          .i_clk    (clk),
          .i_rst_n  (rst_n),
          .i_rd_en  (edge_rd_en[bank]),
          .i_rd_addr(edge_rd_addr[bank]),
          .o_rd_data(edge_rd_data[bank]),
          .i_wr_en  (tb_edge_wr_en[g][bank]),
          .i_wr_addr(tb_edge_wr_addr[g][bank]),
          .i_wr_data(tb_edge_wr_data[g][bank]),
          .i_wr_mask('1)
      );
    end

    rk_sram_1r1w #(
        .DEPTH(1 << TOUCHED_W),
        .WIDTH(NODE_W)
    ) u_touched_ram (
        .i_clk    (clk),
        .i_rst_n  (rst_n),
        .i_rd_en  (touched_rd_en),
        .i_rd_addr(touched_rd_addr),
        .o_rd_data(touched_rd_data),
        .i_wr_en  (tb_touched_wr_en[g]),
        .i_wr_addr(tb_touched_wr_addr[g]),
        .i_wr_data(tb_touched_wr_data[g]),
        .i_wr_mask('1)
    );

    // Output backpressure, with an occasional long stall
    always @(posedge clk) begin
      if (stall_len > 0) begin
        commit_ready[g] <= 1'b0;
        cut_ready[g] <= 1'b0;
      end else begin
        commit_ready[g] <= ($urandom_range(99) < ready_pct);
        cut_ready[g] <= ($urandom_range(99) < ready_pct);
      end
    end

    a_no_preload_clash :
    assert property (@(posedge clk) disable iff (!rst_n) !(tb_node_wr_en[g] && dut_node_wr_en[g]));
  end

  always @(posedge clk) begin
    if (stall_len > 0) stall_len <= stall_len - 1;
    else if ($urandom_range(999) == 0) stall_len <= $urandom_range(60, 20);
  end

  // MONITORS
  commit_t commit_seen[NUM_LANES][$];
  cut_t cut_seen[NUM_LANES][$];
  int visit_writes[NUM_LANES][$];
  int done_pulses[NUM_LANES];
  int bad_writes[NUM_LANES];
  int idle_busy[NUM_LANES];
  bit job_running[NUM_LANES];
  logic [RAM_DATA_W-1:0] node_image[NUM_LANES][NODE_WORDS];
  logic [RAM_DATA_W-1:0] edge_image[NUM_LANES][NUM_EDGE_BANKS][EDGE_WORDS];

  always @(posedge clk) begin
    for (int g = 0; g < NUM_LANES; g++) begin
      if (commit_valid[g] && commit_ready[g]) commit_seen[g].push_back(commit[g]);
      if (cut_valid[g] && cut_ready[g]) cut_seen[g].push_back(cut[g]);
      if (done[g]) done_pulses[g]++;
      if (job_running[g] && !busy[g]) idle_busy[g]++;
      if (dut_node_wr_en[g]) begin
        node_entry_t mark;
        logic [RAM_DATA_W-1:0] low_mark;
        mark = '0;
        mark.visited = 1'b1;
        low_mark = {32'd0, mark};
        if (dut_node_wr_mask[g] == low_mark && dut_node_wr_data[g] == low_mark) begin
          visit_writes[g].push_back(int'(dut_node_wr_addr[g]) * 2);
        end else if (dut_node_wr_mask[g] == (low_mark << 32) &&
                     dut_node_wr_data[g] == (low_mark << 32)) begin
          visit_writes[g].push_back(int'(dut_node_wr_addr[g]) * 2 + 1);
        end else begin
          bad_writes[g]++;
        end
        node_image[g][dut_node_wr_addr[g]] =
            (node_image[g][dut_node_wr_addr[g]] & ~dut_node_wr_mask[g]) |
            (dut_node_wr_data[g] & dut_node_wr_mask[g]);
      end
    end
  end

  // LATTICE
  function automatic int plaq_j(int ty, int i, int jj);
    return 2 * jj + ((i + ty) & 1);
  endfunction

  function automatic bit plaq_exists(int ty, int d, int i, int j);
    if (((i + j) & 1) != ty) return 0;
    if (ty == 0) return i >= 0 && i <= d && j >= 1 && j <= d - 1;
    return i >= 1 && i <= d - 1 && j >= 0 && j <= d;
  endfunction

  // Edge of node n in direction dir: the other end (-1 boundary), its slot and its region data.
  function automatic bit edge_of(scenario_t s, int n, int dir, output int other, output int bank,
                                 output int addr, output tree_edge_t e);
    int t = n / 128;
    int i = (n / 8) % 16;
    int jj = n % 8;
    int j = plaq_j(s.ty, i, jj);
    int r, c, ni, nj;
    e = '{a: n, b: -1, is_space: 0, t: t, qubit: 0, time_edge: 0, stab: n % 128};
    other = -1;
    if (dir <= 1) begin
      if (s.single_round) return 0;
      if (dir == 0) begin
        if (t + 1 < s.length) other = n + 128;
        else if (!(t + 1 == s.length && s.top_open)) return 0;
        e.time_edge = t;
      end else begin
        if (t > 0) other = n - 128;
        else if (!s.bottom_open) return 0;
        e.time_edge = (t + 31) % 32;
      end
      bank = 4 + (e.time_edge % 2);
      addr = (e.time_edge / 2) * 128 + (n % 128);
    end else begin
      case (dir)
        2: begin
          r  = i;
          c  = j;
          ni = i + 1;
          nj = j + 1;
        end
        3: begin
          r  = i;
          c  = j - 1;
          ni = i + 1;
          nj = j - 1;
        end
        4: begin
          r  = i - 1;
          c  = j;
          ni = i - 1;
          nj = j + 1;
        end
        default: begin
          r  = i - 1;
          c  = j - 1;
          ni = i - 1;
          nj = j - 1;
        end
      endcase
      if (r < 0 || r >= s.distance || c < 0 || c >= s.distance) return 0;
      if (plaq_exists(s.ty, s.distance, ni, nj)) other = t * 128 + ni * 8 + nj / 2;
      e.is_space = 1;
      e.qubit = r * 16 + c;
      bank = (r % 2) * 2 + (c % 2);
      addr = t * 64 + (r / 2) * 8 + (c / 2);
    end
    e.b = other;
    return 1;
  endfunction

  // SCENARIO
  scenario_t sc;
  int all_nodes[$];
  bit used[4096];
  bit defect[4096];
  int touched[$];
  tree_edge_t forest[$];
  int components;
  int exits;

  task automatic pick_scenario(int ty);
    int kind = $urandom_range(9);
    sc.ty = ty;
    sc.single_round = 0;
    sc.top_open = 0;
    sc.bottom_open = 0;
    sc.flush = 0;
    sc.discard = 0;
    sc.distance = 2 * $urandom_range(7, 1) + 1;
    sc.status = STATUS_OK;
    if (kind < 2) begin
      sc.single_round = 1;
      sc.length = 1;
      sc.commit_len = 1;
    end else if (kind < 7) begin
      sc.length = 2 * sc.distance;
      sc.commit_len = sc.distance;
      sc.top_open = 1;
      sc.bottom_open = $urandom_range(1);
    end else begin
      sc.flush = 1;
      sc.length = $urandom_range(2 * sc.distance, 1);
      sc.commit_len = sc.length;
      sc.top_open = $urandom_range(1);
      sc.bottom_open = $urandom_range(1);
    end
    sc.ready_pct = ($urandom_range(3) == 0) ? 100 : $urandom_range(100, 20);
  endtask

  function automatic void list_nodes();
    all_nodes.delete();
    for (int t = 0; t < sc.length; t++) begin
      for (int i = 0; i < 16; i++) begin
        for (int jj = 0; jj < 8; jj++) begin
          if (plaq_exists(sc.ty, sc.distance, i, plaq_j(sc.ty, i, jj))) begin
            all_nodes.push_back(t * 128 + i * 8 + jj);
          end
        end
      end
    end
  endfunction

  // Grow one tree from a free seed. A chain bias of 100 grows a snake from its newest tip, which
  // gives the deep paths the stack needs to see.
  function automatic void grow_tree(int size, int chain_pct, bit want_exit, int defect_pct);
    int members[$];
    int tips[$];  // chain growth backs up along this list when it runs into used nodes
    int seed = -1;
    int parity = 0;
    int other, bank, addr;
    tree_edge_t e;
    for (int k = 0; k < 64 && seed < 0; k++) begin
      int n = all_nodes[$urandom_range(all_nodes.size()-1)];
      if (!used[n]) seed = n;
    end
    if (seed < 0) return;
    used[seed] = 1;
    members.push_back(seed);
    tips.push_back(seed);
    for (int k = 0; k < 20 * size && members.size() < size; k++) begin
      int from;
      bit grown = 0;
      if (chain_pct == 100) begin
        while (tips.size() > 0 && !grown) begin
          for (int step = 0; step < 6 && !grown; step++) begin
            if (edge_of(
                    sc, tips[$], $urandom_range(5), other, bank, addr, e
                ) && other >= 0 && !used[other]) begin
              grown = 1;
            end
          end
          if (!grown) begin
            for (int dir = 0; dir < 6 && !grown; dir++) begin
              if (edge_of(
                      sc, tips[$], dir, other, bank, addr, e
                  ) && other >= 0 && !used[other]) begin
                grown = 1;
              end
            end
          end
          if (!grown) void'(tips.pop_back());
        end
        if (!grown) break;
      end else begin
        from = ($urandom_range(99) < chain_pct) ? members[$] :
            members[$urandom_range(members.size()-1)];
        grown = edge_of(sc, from, $urandom_range(5), other, bank, addr, e) && other >= 0 &&
            !used[other];
      end
      if (grown) begin
        used[other] = 1;
        members.push_back(other);
        tips.push_back(other);
        forest.push_back(e);
      end
    end

    if (want_exit) begin
      tree_edge_t candidates[$];
      foreach (members[m]) begin
        for (int dir = 0; dir < 6; dir++) begin
          if (edge_of(sc, members[m], dir, other, bank, addr, e) && other < 0) begin
            candidates.push_back(e);
          end
        end
      end
      if (candidates.size() > 0) begin
        forest.push_back(candidates[$urandom_range(candidates.size()-1)]);
        exits++;
      end else begin
        want_exit = 0;
      end
    end

    // A tree without an exit must hold an even number of defects.
    foreach (members[m]) begin
      defect[members[m]] = ($urandom_range(99) < defect_pct);
      parity ^= defect[members[m]];
    end
    if (parity && !want_exit) defect[members[$urandom_range(members.size()-1)]] ^= 1;
    foreach (members[m]) touched.push_back(members[m]);
    components++;
  endfunction

  function automatic void clear_forest();
    foreach (used[n]) begin
      used[n]   = 0;
      defect[n] = 0;
    end
    touched.delete();
    forest.delete();
    components = 0;
    exits = 0;
  endfunction

  function automatic void shuffle_touched(bit list_boundary);
    for (int k = touched.size() - 1; k > 0; k--) begin
      int m = $urandom_range(k);
      int v = touched[k];
      touched[k] = touched[m];
      touched[m] = v;
    end
    if (list_boundary) touched.insert($urandom_range(touched.size()), BOUNDARY);
  endfunction

  // MODEL
  // Leaves are peeled towards the boundary, or towards the last node of a tree without one.
  function automatic void model_peel(output int commits[$], output int cuts[$]);
    int degree[4097];
    int incident[4097][$];
    bit removed[$];
    bit parity[4097];
    int leaves[$];
    commits.delete();
    cuts.delete();
    foreach (degree[n]) begin
      degree[n] = 0;
      parity[n] = (n < 4096) ? defect[n] : 0;
    end
    foreach (forest[k]) begin
      int b = (forest[k].b < 0) ? 4096 : forest[k].b;
      degree[forest[k].a]++;
      degree[b]++;
      incident[forest[k].a].push_back(k);
      incident[b].push_back(k);
      removed.push_back(0);
    end
    foreach (touched[m])
    if (touched[m] != BOUNDARY && degree[touched[m]] == 1) leaves.push_back(touched[m]);
    while (leaves.size() > 0) begin
      int n = leaves.pop_front();
      int k = -1;
      int other;
      if (degree[n] != 1) continue;
      foreach (incident[n][x]) if (!removed[incident[n][x]]) k = incident[n][x];
      removed[k] = 1;
      other = (forest[k].a == n) ? ((forest[k].b < 0) ? 4096 : forest[k].b) : forest[k].a;
      degree[n]--;
      degree[other]--;
      if (parity[n]) begin
        parity[n] = 0;
        parity[other] ^= 1;
        if (forest[k].is_space) begin
          if (forest[k].t < sc.commit_len) commits.push_back(forest[k].t * 256 + forest[k].qubit);
        end else if (forest[k].time_edge == sc.commit_len - 1) begin
          cuts.push_back(forest[k].stab);
        end
      end
      if (other != 4096 && degree[other] == 1) leaves.push_back(other);
    end
    foreach (touched[m]) begin
      if (touched[m] != BOUNDARY && parity[touched[m]] && degree[touched[m]] == 0) begin
        $display("TEST FAILED generator left an odd tree at node %0d", touched[m]);
        $fatal(1);
      end
    end
    commits.sort();
    cuts.sort();
  endfunction

  // PRELOAD
  // Only the words that differ from the RAM contents are written.
  task automatic preload(int g);
    logic [RAM_DATA_W-1:0] node_want[NODE_WORDS];
    logic [RAM_DATA_W-1:0] edge_want[NUM_EDGE_BANKS][EDGE_WORDS];
    int node_queue[$];
    int edge_queue[NUM_EDGE_BANKS][$];
    int other, bank, addr;
    tree_edge_t e;
    foreach (node_want[w]) node_want[w] = '0;
    foreach (edge_want[b, w]) edge_want[b][w] = '0;

    // Member entries carry random union-find fields, which the peeler must ignore.
    foreach (touched[m]) begin
      node_entry_t entry;
      int n = touched[m];
      if (n == BOUNDARY) continue;
      entry = {$urandom(), $urandom()};
      entry.member = 1'b1;
      entry.defect = defect[n];
      entry.visited = 1'b0;
      node_want[n/2][32*(n%2)+:32] = entry;
      for (int dir = 0; dir < 6; dir++) begin
        if (edge_of(sc, n, dir, other, bank, addr, e)) begin
          edge_want[bank][addr/16][4*(addr%16)+:4] = {1'b0, 3'($urandom_range(7))};
        end
      end
    end
    node_want[BOUNDARY/2][63:32] = {$urandom()};
    foreach (forest[k]) begin
      int dir_found = -1;
      for (int dir = 0; dir < 6; dir++) begin
        tree_edge_t probe;
        if (edge_of(
                sc, forest[k].a, dir, other, bank, addr, probe
            ) && other == forest[k].b && probe.is_space == forest[k].is_space &&
                probe.qubit == forest[k].qubit && probe.time_edge == forest[k].time_edge) begin
          edge_want[bank][addr/16][4*(addr%16)+3] = 1'b1;
          dir_found = dir;
        end
      end
      if (dir_found < 0) begin
        $display("TEST FAILED tree edge %0d has no slot", k);
        $fatal(1);
      end
    end

    foreach (node_want[w]) if (node_want[w] !== node_image[g][w]) node_queue.push_back(w);
    foreach (edge_want[b, w])
      if (edge_want[b][w] !== edge_image[g][b][w]) edge_queue[b].push_back(w);
    for (
        int k = 0;
        k < touched.size() || node_queue.size() > 0 ||
         edge_queue[0].size() > 0 || edge_queue[1].size() > 0 || edge_queue[2].size() > 0 ||
         edge_queue[3].size() > 0 || edge_queue[4].size() > 0 || edge_queue[5].size() > 0;
        k++
    ) begin
      tb_node_wr_en[g] <= 1'b0;
      tb_edge_wr_en[g] <= '0;
      tb_touched_wr_en[g] <= 1'b0;
      if (node_queue.size() > 0) begin
        int w = node_queue.pop_front();
        tb_node_wr_en[g]   <= 1'b1;
        tb_node_wr_addr[g] <= NODE_WORD_W'(w);
        tb_node_wr_data[g] <= node_want[w];
        node_image[g][w] = node_want[w];
      end
      for (int b = 0; b < NUM_EDGE_BANKS; b++) begin
        if (edge_queue[b].size() > 0) begin
          int w = edge_queue[b].pop_front();
          tb_edge_wr_en[g][b]   <= 1'b1;
          tb_edge_wr_addr[g][b] <= EDGE_WORD_W'(w);
          tb_edge_wr_data[g][b] <= edge_want[b][w];
          edge_image[g][b][w] = edge_want[b][w];
        end
      end
      if (k < touched.size()) begin
        tb_touched_wr_en[g]   <= 1'b1;
        tb_touched_wr_addr[g] <= TOUCHED_W'(k);
        tb_touched_wr_data[g] <= node_t'(touched[k]);
      end
      @(posedge clk);
    end
    tb_node_wr_en[g] <= 1'b0;
    tb_edge_wr_en[g] <= '0;
    tb_touched_wr_en[g] <= 1'b0;
    @(posedge clk);
  endtask

  // RUN AND CHECK
  int errors = 0;
  int jobs_run = 0;
  int toggles_checked = 0;
  int cuts_checked = 0;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR job %0d lane %0d: %s", jobs_run, sc.ty, what);
  endfunction

  task automatic run_job(string name, output int cycles, input int abort_after = 0,
                         input bit reset_first = 0);
    int g = sc.ty;
    int want_commits[$];
    int want_cuts[$];
    int got_commits[$];
    int got_cuts[$];
    int real_nodes[$];
    job_t j;
    status_e want_status;
    bit walk = 0;

    preload(g);
    model_peel(want_commits, want_cuts);
    commit_seen[g].delete();
    cut_seen[g].delete();
    visit_writes[g].delete();
    done_pulses[g] = 0;
    bad_writes[g] = 0;
    idle_busy[g] = 0;
    ready_pct = sc.ready_pct;

    j = '0;
    j.patch = patch_t'($urandom());
    j.seq = seq_t'($urandom());
    j.first_round = round_t'($urandom());
    j.length = T_W'(sc.length);
    j.commit_len = T_W'(sc.commit_len);
    j.top_open = sc.top_open;
    j.bottom_open = sc.bottom_open;
    j.flush = sc.flush;
    j.discard = sc.discard;
    j.distance = dist_t'(sc.distance);
    j.single_round = sc.single_round;
    j.close_time = stamp_t'($urandom());
    want_status = sc.discard ? STATUS_DISCARDED : sc.status;
    walk = (want_status == STATUS_OK);

    // A start in the first cycle after a reset
    if (reset_first) begin
      rst_n <= 1'b0;
      repeat (4) @(posedge clk);
      rst_n <= 1'b1;
    end

    start[g] <= 1'b1;
    job[g] <= j;
    status[g] <= sc.status;
    count[g] <= COUNT_W'(touched.size());
    @(posedge clk);
    start[g] <= 1'b0;
    job[g] <= '0;
    status[g] <= STATUS_RSVD;
    count[g] <= '0;
    job_running[g] <= 1'b1;
    cycles = 0;

    // Reset in the middle of the walk. The outputs must be quiet during and after it.
    if (abort_after > 0) begin
      repeat (abort_after) @(posedge clk);
      job_running[g] <= 1'b0;
      rst_n <= 1'b0;
      for (int k = 0; k < 4; k++) begin
        @(posedge clk);
        if (k > 0 && (commit_valid[g] || cut_valid[g] || done[g])) fail("output during reset");
      end
      rst_n <= 1'b1;
      repeat (3) begin
        @(posedge clk);
        if (busy[g] || commit_valid[g] || cut_valid[g] || done[g]) fail("activity after reset");
      end
      jobs_run++;
      return;
    end

    while (!done[g]) begin
      @(posedge clk);
      cycles++;
      if (cycles > JOB_WATCHDOG) begin
        $display("TEST FAILED %s: watchdog after %0d cycles", name, cycles);
        $fatal(1);
      end
    end
    job_running[g] <= 1'b0;
    @(posedge clk);
    if (busy[g]) fail("busy after done");
    if (done_pulses[g] != 1) fail($sformatf("%0d done pulses", done_pulses[g]));
    if (idle_busy[g] != 0) fail("busy dropped during the job");
    if (bad_writes[g] != 0) fail("node write other than a visited mark");

    // Commit stream
    if (commit_seen[g].size() < 2) begin
      fail("commit stream too short");
    end else begin
      commit_t head = commit_seen[g][0];
      if (head.kind != COMMIT_HEADER || head.patch != j.patch || head.seq != j.seq ||
          head.first_round != j.first_round || head.commit_len != j.commit_len ||
          head.status != want_status || head.flush != j.flush || head.close_time != j.close_time) begin
        fail($sformatf("bad header %p", head));
      end
      if (commit_seen[g][$].kind != COMMIT_END) fail("commit stream does not end with COMMIT_END");
      for (int k = 1; k < commit_seen[g].size() - 1; k++) begin
        if (commit_seen[g][k].kind != COMMIT_TOGGLE) fail("unexpected commit kind");
        got_commits.push_back(int'(commit_seen[g][k].t) * 256 + int'(commit_seen[g][k].qubit));
      end
    end

    // Cut stream
    if (cut_seen[g].size() < 1) begin
      fail("cut stream empty");
    end else begin
      if (cut_seen[g][$].kind != CUT_DONE || cut_seen[g][$].status != want_status) begin
        fail($sformatf("bad CUT_DONE %p", cut_seen[g][$]));
      end
      for (int k = 0; k < cut_seen[g].size() - 1; k++) begin
        if (cut_seen[g][k].kind != CUT_TOGGLE) fail("unexpected cut kind");
        got_cuts.push_back(int'(cut_seen[g][k].stab));
      end
    end

    got_commits.sort();
    got_cuts.sort();
    if (!walk) begin
      want_commits.delete();
      want_cuts.delete();
    end
    if (got_commits != want_commits) begin
      fail($sformatf("%s toggles %p, model %p", name, got_commits, want_commits));
    end
    if (got_cuts != want_cuts)
      fail($sformatf("%s cut toggles %p, model %p", name, got_cuts, want_cuts));
    toggles_checked += want_commits.size();
    cuts_checked += want_cuts.size();

    // Every real touched node is marked once, and only when the window is decoded.
    foreach (touched[m]) if (touched[m] != BOUNDARY && walk) real_nodes.push_back(touched[m]);
    real_nodes.sort();
    visit_writes[g].sort();
    if (visit_writes[g] != real_nodes) begin
      fail($sformatf(
           "%s visited marks %0d, expected %0d", name, visit_writes[g].size(), real_nodes.size()));
    end
    jobs_run++;
  endtask

  // CASES
  task automatic random_forest(int ty);
    int trees;
    pick_scenario(ty);
    clear_forest();
    list_nodes();
    trees = $urandom_range(12);
    for (int k = 0; k < trees; k++) begin
      int size = ($urandom_range(7) == 0) ? $urandom_range(200, 20) : $urandom_range(8, 1);
      grow_tree(size, $urandom_range(100), $urandom_range(1), $urandom_range(60, 10));
    end
    shuffle_touched($urandom_range(19) == 0);
    case ($urandom_range(
        19
    ))
      0: sc.status = STATUS_FAILED;
      1: begin
        sc.discard = 1;
        sc.status  = STATUS_DISCARDED;
      end
      default: sc.status = STATUS_OK;
    endcase
  endtask

  task automatic measured_case(string name, int ty, int trees, int size, int chain_pct,
                               int exit_pct);
    int cycles;
    pick_scenario(ty);
    sc.distance = 15;
    sc.single_round = 0;
    sc.length = 30;
    sc.commit_len = 15;
    sc.top_open = 1;
    sc.bottom_open = 1;
    sc.flush = 0;
    sc.ready_pct = 100;
    clear_forest();
    list_nodes();
    for (int k = 0; k < trees; k++) begin
      grow_tree(size, chain_pct, ($urandom_range(99) < exit_pct), 50);
    end
    shuffle_touched(0);
    run_job(name, cycles);
    $display(
        "MEASURE %-22s nodes %5d trees %4d exits %4d cycles %6d per node %0.2f, %0.2f after the scan",
        name, touched.size(), components, exits, cycles, real'(cycles) / real'(touched.size()),
        real'(cycles - touched.size()) / real'(touched.size()));
  endtask

  initial begin
    int cycles;
    int seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    for (int g = 0; g < NUM_LANES; g++) begin
      start[g] = 1'b0;
      job[g] = '0;
      status[g] = STATUS_OK;
      count[g] = '0;
      tb_node_wr_en[g] = 1'b0;
      tb_edge_wr_en[g] = '0;
      tb_touched_wr_en[g] = 1'b0;
      job_running[g] = 0;
      foreach (node_image[g][w]) node_image[g][w] = 'x;
      foreach (edge_image[g][b, w]) edge_image[g][b][w] = 'x;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Directed cases
    for (int ty = 0; ty < NUM_LANES; ty++) begin
      pick_scenario(ty);
      clear_forest();
      run_job("empty", cycles);

      for (int k = 0; k < 20; k++) begin
        pick_scenario(ty);
        clear_forest();
        list_nodes();
        grow_tree(1, 0, 1, 100);
        shuffle_touched(k % 2);
        run_job("single exit", cycles);
      end

      pick_scenario(ty);
      clear_forest();
      list_nodes();
      for (int k = 0; k < 6; k++) grow_tree(10, 50, k % 2, 50);
      shuffle_touched(1);
      sc.status = STATUS_FAILED;
      run_job("failed", cycles);
      sc.discard = 1;
      sc.status  = STATUS_DISCARDED;
      run_job("discarded", cycles);
    end

    // Reset in mid-walk, then a start in the first cycle after reset
    for (int k = 0; k < 8; k++) begin
      random_forest(k % NUM_LANES);
      for (int t = 0; t < 4; t++) grow_tree(200, 100, 1, 50);
      shuffle_touched(0);
      sc.status  = STATUS_OK;
      sc.discard = 0;
      run_job("reset in walk", cycles, $urandom_range(600, 1));
      random_forest(k % NUM_LANES);
      run_job("start after reset", cycles, 0, 1);
    end

    // Random forests on both types
    for (int k = 0; k < RANDOM_JOBS; k++) begin
      random_forest(k % NUM_LANES);
      run_job("random", cycles);
    end

    // Throughput with the outputs always ready
    measured_case("pairs, no exits", 0, 200, 2, 0, 0);
    measured_case("pairs, all exits", 1, 200, 2, 0, 100);
    measured_case("clusters of 20", 0, 40, 20, 30, 50);
    measured_case("one deep chain", 1, 1, 3000, 100, 0);
    measured_case("one bushy tree", 0, 1, 3000, 0, 100);
    measured_case("one deep chain, exit", 0, 1, 3000, 100, 100);
    measured_case("chains of 100, exits", 1, 20, 100, 100, 100);

    if (errors == 0) begin
      $display("TEST PASSED tb_peeler: %0d jobs, %0d toggles and %0d cut toggles checked",
               jobs_run, toggles_checked, cuts_checked);
      $finish;
    end else begin
      $display("TEST FAILED tb_peeler: %0d errors in %0d jobs", errors, jobs_run);
      $fatal(1);
    end
  end

  // WATCHDOG
  initial begin
    #(64'd2000000000);
    $display("TEST FAILED tb_peeler: global watchdog");
    $fatal(1);
  end

endmodule
