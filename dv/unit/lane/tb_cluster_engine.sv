module tb_cluster_engine;
  import rk_pkg::*;
  import rk_lattice_pkg::*;

  localparam int NUM_RANDOM_JOBS = 160;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int BOUNDARY = 4095;
  localparam int FRONT_LIMIT = 1024;
  localparam int FUSION_LIMIT = 512;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int errors = 0;
  logic [NUM_TYPES-1:0] lane_finished = '0;

  always #1 clk = !clk;

  int unsigned watchdog_limit = WATCHDOG_CYCLES;

  initial begin
    int jobs = NUM_RANDOM_JOBS;
    void'($value$plusargs("jobs=%d", jobs));
    watchdog_limit = WATCHDOG_CYCLES / NUM_RANDOM_JOBS * (jobs + NUM_RANDOM_JOBS);
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      $display("TEST FAILED watchdog at cycle %0d, engine states %0d %0d, tracker %0d %0d", cycle,
               g_lane[0].state_code, g_lane[1].state_code, g_lane[0].tracker_code,
               g_lane[1].tracker_code);
      $fatal(1);
    end
  end

  // REFERENCE MODEL
  // Plaquette geometry, growth and union are worked out here on their own, sharing only the edge
  // bank layout with the RTL.
  class ref_decoder;
    int stype;
    int d;
    int w;
    bit single;
    bit top_open;
    bit bottom_open;
    int qubit_weight[16][16];
    int time_weight[16][8];

    bit member[4096];
    bit defect[4096];
    int parent[4096];
    int size[4096];
    bit parity[4096];
    bit bnd[4096];
    int growth[int];
    bit tree[int];
    bit erased[int];
    int touched[$];
    bit overflow;
    int steps;
    int unions;
    int grown_nodes;

    function new(int stype);
      this.stype = stype;
    endfunction

    function bit plaq(int i, int j);
      if (((i + j) & 1) != stype) return 0;
      if (stype == 0) return i >= 0 && i <= d && j >= 1 && j <= d - 1;
      return i >= 1 && i <= d - 1 && j >= 0 && j <= d;
    endfunction

    function int node_of(int t, int i, int j);
      return t * 128 + i * 8 + (j >> 1);
    endfunction

    function void coords(int n, output int t, output int i, output int j);
      t = n >> 7;
      i = (n >> 3) & 15;
      j = 2 * (n & 7) + ((i + stype) & 1);
    endfunction

    function int space_key(int t, int r, int c);
      return (t << 8) | (r << 4) | c;
    endfunction

    function int time_key(int e, int i, int jj);
      return 32'h10000 | (e << 8) | (i << 3) | jj;
    endfunction

    function bit edge_of(int n, int dir, output int nb, output int key, output int weight);
      int t, i, j, di, dj, r, c;
      coords(n, t, i, j);
      nb = BOUNDARY;
      key = 0;
      weight = 0;
      if (dir == 0) begin
        if (single) return 0;
        if (t < w - 1) nb = n + 128;
        else if (!top_open) return 0;
        key = time_key(t, i, j >> 1);
        weight = time_weight[i][j>>1];
        return 1;
      end
      if (dir == 1) begin
        if (single) return 0;
        if (t > 0) begin
          nb  = n - 128;
          key = time_key(t - 1, i, j >> 1);
        end else if (bottom_open) begin
          key = time_key(31, i, j >> 1);
        end else begin
          return 0;
        end
        weight = time_weight[i][j>>1];
        return 1;
      end
      di = (dir == 2 || dir == 3) ? 1 : -1;
      dj = (dir == 2 || dir == 4) ? 1 : -1;
      r  = (di == 1) ? i : i - 1;
      c  = (dj == 1) ? j : j - 1;
      if (r < 0 || r >= d || c < 0 || c >= d) return 0;
      if (plaq(i + di, j + dj)) nb = node_of(t, i + di, j + dj);
      key = space_key(t, r, c);
      weight = qubit_weight[r][c];
      return 1;
    endfunction

    function bit full(int key, int weight);
      if (erased.exists(key)) return 1;
      return growth.exists(key) && growth[key] >= weight;
    endfunction

    function int find(int n);
      while (parent[n] != n) n = parent[n];
      return n;
    endfunction

    function void add_member(int n);
      member[n] = 1;
      parent[n] = n;
      size[n] = 1;
      parity[n] = 0;
      bnd[n] = 0;
      touched.push_back(n);
    endfunction

    function void unite(int a, int b);
      int win, lose;
      if (a == BOUNDARY) win = a;
      else if (b == BOUNDARY) win = b;
      else if (size[a] != size[b]) win = (size[a] > size[b]) ? a : b;
      else win = (a < b) ? a : b;
      lose = (win == a) ? b : a;
      parent[lose] = win;
      size[win] += size[lose];
      parity[win] ^= parity[lose];
      bnd[win] |= bnd[lose];
      unions++;
    endfunction

    function int active_count();
      int count = 0;
      for (int n = 0; n < 4096; n++) begin
        if (member[n] && parent[n] == n && parity[n] && !bnd[n]) count++;
      end
      return count;
    endfunction

    function void run(int defects[$], int erasures[$]);
      int frontier[$];
      int next[$];
      int rec_node[$];
      int rec_mask[$];
      for (int n = 0; n < 4096; n++) begin
        member[n] = 0;
        defect[n] = 0;
        parent[n] = n;
        size[n] = 0;
        parity[n] = 0;
        bnd[n] = 0;
      end
      growth.delete();
      tree.delete();
      erased.delete();
      touched.delete();
      overflow = 0;
      steps = 0;
      unions = 0;
      grown_nodes = 0;
      member[BOUNDARY] = 1;
      size[BOUNDARY] = 1;
      bnd[BOUNDARY] = 1;

      foreach (defects[k]) begin
        int n = defects[k];
        add_member(n);
        defect[n] = 1;
        parity[n] = 1;
        frontier.push_back(n);
      end

      foreach (erasures[k]) begin
        int t = erasures[k] >> 8;
        int r = (erasures[k] >> 4) & 15;
        int c = erasures[k] & 15;
        int ends[2];
        int key = space_key(t, r, c);
        erased[key] = 1;
        growth[key] = 7;
        if (((r + c) & 1) == stype) begin
          ends[0] = plaq(r, c) ? node_of(t, r, c) : BOUNDARY;
          ends[1] = plaq(r + 1, c + 1) ? node_of(t, r + 1, c + 1) : BOUNDARY;
        end else begin
          ends[0] = plaq(r, c + 1) ? node_of(t, r, c + 1) : BOUNDARY;
          ends[1] = plaq(r + 1, c) ? node_of(t, r + 1, c) : BOUNDARY;
        end
        foreach (ends[e]) begin
          if (!member[ends[e]]) begin
            add_member(ends[e]);
            frontier.push_back(ends[e]);
          end
        end
        if (find(ends[0]) != find(ends[1])) begin
          unite(find(ends[0]), find(ends[1]));
          tree[key] = 1;
        end
      end
      if (frontier.size() > FRONT_LIMIT) overflow = 1;

      while (!overflow && active_count() > 0) begin
        steps++;
        next.delete();
        rec_node.delete();
        rec_mask.delete();
        foreach (frontier[k]) begin
          int n = frontier[k];
          int root = find(n);
          bit act = parity[root] && !bnd[root];
          bit left = 0;
          int mask = 0;
          grown_nodes++;
          for (int dir = 0; dir < 6; dir++) begin
            int nb, key, weight;
            if (edge_of(n, dir, nb, key, weight)) begin
              if (act && !full(key, weight)) begin
                growth[key] = growth.exists(key) ? growth[key] + 1 : 1;
                if (growth[key] >= weight) mask |= 1 << dir;
              end
              if (!full(key, weight)) left = 1;
            end
          end
          if (mask != 0) begin
            rec_node.push_back(n);
            rec_mask.push_back(mask);
          end
          if (left) next.push_back(n);
        end
        if (rec_node.size() > FUSION_LIMIT) overflow = 1;
        foreach (rec_node[k]) begin
          for (int dir = 0; dir < 6; dir++) begin
            int nb, key, weight;
            if (rec_mask[k][dir] && edge_of(rec_node[k], dir, nb, key, weight)) begin
              if (!member[nb]) begin
                add_member(nb);
                next.push_back(nb);
              end
              if (find(rec_node[k]) != find(nb)) begin
                unite(find(rec_node[k]), find(nb));
                tree[key] = 1;
              end
            end
          end
        end
        if (next.size() > FRONT_LIMIT) overflow = 1;
        frontier = next;
        if (frontier.size() == 0 && active_count() > 0) begin
          $display("model: frontier empty with active clusters");
          overflow = 1;
        end
      end
    endfunction

    // Expected edge bank slots, indexed bank * 2048 + address
    function void expected_slots(ref edge_slot_t slots[int]);
      slots.delete();
      foreach (growth[key]) begin
        edge_loc_t  loc = key_loc(key);
        edge_slot_t s = '0;
        s.growth = weight_t'(growth[key]);
        slots[loc.bank*2048+loc.addr] = s;
      end
      foreach (tree[key]) begin
        edge_loc_t  loc = key_loc(key);
        edge_slot_t s = '0;
        if (slots.exists(loc.bank * 2048 + loc.addr)) s = slots[loc.bank*2048+loc.addr];
        s.tree = 1'b1;
        slots[loc.bank*2048+loc.addr] = s;
      end
    endfunction

    // Slot of a model edge in the lane edge banks
    function edge_loc_t key_loc(int key);
      if (key & 32'h10000) begin
        return time_edge_loc(wround_t'((key >> 8) & 31), stab_t'(key & 127));
      end
      return space_edge_loc(wround_t'((key >> 8) & 31), 4'((key >> 4) & 15), 4'(key & 15));
    endfunction
  endclass

  // STIMULUS RECORD
  class job_case_t;
    job_t job;
    int defects[$];
    int erasures[$];  // t * 256 + r * 16 + c, ascending
    bit force_overrun;
    int overrun_delay;
  endclass

  // ENGINE FIGURES
  longint grow_cycles[NUM_TYPES];
  longint grow_nodes[NUM_TYPES];
  longint grow_passes[NUM_TYPES];
  longint grow_stalls[NUM_TYPES];
  longint fuse_cycles[NUM_TYPES];
  longint fuse_unions[NUM_TYPES];
  longint clear_cycles[NUM_TYPES];
  longint clear_nodes[NUM_TYPES];
  int jobs_ok[NUM_TYPES];
  int jobs_failed[NUM_TYPES];
  int jobs_discarded[NUM_TYPES];

  initial begin
    repeat (6) @(negedge clk);
    rst_n = 1'b1;
  end

  for (genvar ty = 0; ty < NUM_TYPES; ty++) begin : g_lane
    localparam stype_e TYPE = stype_e'(ty);

    // DUT PORTS
    logic job_valid = 1'b0;
    logic job_ready;
    job_t job;
    logic load_valid = 1'b0;
    logic load_ready;
    load_t load;
    logic wt_rd_en;
    logic [WT_ADDR_W-1:0] wt_rd_addr;
    logic [RAM_DATA_W-1:0] wt_rd_data;
    logic eng_node_rd_en;
    logic [NODE_WORD_W-1:0] eng_node_rd_addr;
    logic [RAM_DATA_W-1:0] node_rd_data;
    logic node_wr_en;
    logic [NODE_WORD_W-1:0] node_wr_addr;
    logic [RAM_DATA_W-1:0] node_wr_data;
    logic [RAM_DATA_W-1:0] node_wr_mask;
    logic [NUM_EDGE_BANKS-1:0] eng_edge_rd_en;
    logic [NUM_EDGE_BANKS-1:0][EDGE_WORD_W-1:0] eng_edge_rd_addr;
    logic [NUM_EDGE_BANKS-1:0][RAM_DATA_W-1:0] edge_rd_data;
    logic [NUM_EDGE_BANKS-1:0] edge_wr_en;
    logic [NUM_EDGE_BANKS-1:0][EDGE_WORD_W-1:0] edge_wr_addr;
    logic [NUM_EDGE_BANKS-1:0][RAM_DATA_W-1:0] edge_wr_data;
    logic [NUM_EDGE_BANKS-1:0][RAM_DATA_W-1:0] edge_wr_mask;
    logic touched_wr_en;
    logic [TOUCHED_W-1:0] touched_wr_addr;
    node_t touched_wr_data;
    logic eng_touched_rd_en;
    logic [TOUCHED_W-1:0] eng_touched_rd_addr;
    logic [NODE_W-1:0] touched_rd_data;
    logic [COUNT_W-1:0] touched_count;
    logic peel_start;
    job_t peel_job;
    status_e peel_status;
    logic peel_done = 1'b0;
    logic peel_active;
    logic job_start;
    logic budget_run;
    logic overrun = 1'b0;
    logic ready;
    logic ev_escalation;
    logic ev_overrun;
    logic busy;

    // Stand-in peeler and inspection ports
    logic tb_own = 1'b0;
    logic tb_node_rd_en = 1'b0;
    logic [NODE_WORD_W-1:0] tb_node_rd_addr = '0;
    logic tb_edge_rd_en = 1'b0;
    logic [EDGE_WORD_W-1:0] tb_edge_rd_addr = '0;
    logic tb_touched_rd_en = 1'b0;
    logic [TOUCHED_W-1:0] tb_touched_rd_addr = '0;

    rk_cluster_engine #(
        .TYPE(TYPE)
    ) u_engine (
        .i_clk            (clk),
        .i_rst_n          (rst_n),
        .i_job_valid      (job_valid),
        .o_job_ready      (job_ready),
        .i_job            (job),
        .i_load_valid     (load_valid),
        .o_load_ready     (load_ready),
        .i_load           (load),
        .o_wt_rd_en       (wt_rd_en),
        .o_wt_rd_addr     (wt_rd_addr),
        .i_wt_rd_data     (wt_rd_data),
        .o_node_rd_en     (eng_node_rd_en),
        .o_node_rd_addr   (eng_node_rd_addr),
        .i_node_rd_data   (node_rd_data),
        .o_node_wr_en     (node_wr_en),
        .o_node_wr_addr   (node_wr_addr),
        .o_node_wr_data   (node_wr_data),
        .o_node_wr_mask   (node_wr_mask),
        .o_edge_rd_en     (eng_edge_rd_en),
        .o_edge_rd_addr   (eng_edge_rd_addr),
        .i_edge_rd_data   (edge_rd_data),
        .o_edge_wr_en     (edge_wr_en),
        .o_edge_wr_addr   (edge_wr_addr),
        .o_edge_wr_data   (edge_wr_data),
        .o_edge_wr_mask   (edge_wr_mask),
        .o_touched_wr_en  (touched_wr_en),
        .o_touched_wr_addr(touched_wr_addr),
        .o_touched_wr_data(touched_wr_data),
        .o_touched_rd_en  (eng_touched_rd_en),
        .o_touched_rd_addr(eng_touched_rd_addr),
        .i_touched_rd_data(touched_rd_data),
        .o_touched_count  (touched_count),
        .o_peel_start     (peel_start),
        .o_peel_job       (peel_job),
        .o_peel_status    (peel_status),
        .i_peel_done      (peel_done),
        .o_peel_active    (peel_active),
        .o_job_start      (job_start),
        .o_budget_run     (budget_run),
        .i_overrun        (overrun),
        .o_ready          (ready),
        .o_ev_escalation  (ev_escalation),
        .o_ev_overrun     (ev_overrun),
        .o_busy           (busy)
    );

    // LANE MEMORIES
    rk_sram_1r1w #(
        .DEPTH(2048),
        .WIDTH(RAM_DATA_W)
    ) u_node_ram (
        .i_clk    (clk),
        .i_rst_n  (rst_n),
        .i_rd_en  (tb_own ? tb_node_rd_en : eng_node_rd_en),
        .i_rd_addr(tb_own ? tb_node_rd_addr : eng_node_rd_addr),
        .o_rd_data(node_rd_data),
        .i_wr_en  (node_wr_en),
        .i_wr_addr(node_wr_addr),
        .i_wr_data(node_wr_data),
        .i_wr_mask(node_wr_mask)
    );

    for (genvar b = 0; b < NUM_EDGE_BANKS; b++) begin : g_bank
      rk_sram_1r1w #(
          .DEPTH(128),
          .WIDTH(RAM_DATA_W)
      ) u_edge_ram (
          .i_clk    (clk),
          .i_rst_n  (rst_n),
          .i_rd_en  (tb_own ? tb_edge_rd_en : eng_edge_rd_en[b]),
          .i_rd_addr(tb_own ? tb_edge_rd_addr : eng_edge_rd_addr[b]),
          .o_rd_data(edge_rd_data[b]),
          .i_wr_en  (edge_wr_en[b]),
          .i_wr_addr(edge_wr_addr[b]),
          .i_wr_data(edge_wr_data[b]),
          .i_wr_mask(edge_wr_mask[b])
      );
    end

    rk_sram_1r1w #(
        .DEPTH(4096),
        .WIDTH(NODE_W)
    ) u_touched_ram (
        .i_clk    (clk),
        .i_rst_n  (rst_n),
        .i_rd_en  (tb_own ? tb_touched_rd_en : eng_touched_rd_en),
        .i_rd_addr(tb_own ? tb_touched_rd_addr : eng_touched_rd_addr),
        .o_rd_data(touched_rd_data),
        .i_wr_en  (touched_wr_en),
        .i_wr_addr(touched_wr_addr),
        .i_wr_data(touched_wr_data),
        .i_wr_mask('1)
    );

    // Weight table, read latency one cycle
    logic [RAM_DATA_W-1:0] wt_mem[128];
    logic wt_busy = 1'b0;

    always @(posedge clk) begin
      if (wt_rd_en) begin
        wt_rd_data <= wt_mem[wt_rd_addr];
      end
    end

    // Port activity checks
    always @(posedge clk) begin
      if (rst_n && peel_active && (eng_node_rd_en || (eng_edge_rd_en != '0) || node_wr_en ||
                                   (edge_wr_en != '0) || touched_wr_en)) begin
        $display("TEST FAILED type %0d: engine uses lane memories while peeling", ty);
        errors++;
      end
    end

    // FIGURES
    // State codes follow the declaration order of the engine and tracker state enums.
    localparam int ENGINE_GROW = 5;
    localparam int ENGINE_FUSE = 6;
    localparam int ENGINE_CLEAR = 8;
    localparam int TRACKER_UNION = 3;
    int state_code;
    int tracker_code;
    assign state_code   = int'(u_engine.state_r);
    assign tracker_code = int'(u_engine.u_tracker.state_r);

    always @(posedge clk) begin
      if (rst_n) begin
        if (state_code == ENGINE_GROW) grow_cycles[ty]++;
        if (u_engine.grow_start) grow_passes[ty]++;
        if (u_engine.u_grow.root_valid_r && !u_engine.u_grow.root_resolved) grow_stalls[ty]++;
        if (u_engine.u_grow.grow_valid_r) grow_nodes[ty]++;
        if (state_code == ENGINE_FUSE) fuse_cycles[ty]++;
        if (state_code == ENGINE_FUSE && tracker_code == TRACKER_UNION) fuse_unions[ty]++;
        if (state_code == ENGINE_CLEAR) clear_cycles[ty]++;
      end
    end

    int trace_job = -1;
    always @(posedge clk) begin
      if (trace_job >= 0) begin
        if (load_valid && load_ready) $display("T%0d load %p", ty, load);
        if (u_engine.req_take)
          $display("T%0d req x=%03x y=%03x", ty, u_engine.req_x_r, u_engine.req_y_r);
        if (node_wr_en)
          $display(
              "T%0d nwr %03x data %016x mask %016x st=%0d",
              ty,
              node_wr_addr,
              node_wr_data,
              node_wr_mask,
              tracker_code
          );
        if (u_engine.fresh_valid) $display("T%0d fresh %03x", ty, u_engine.fresh_node);
        if (u_engine.create_valid) $display("T%0d create %03x", ty, u_engine.create_node);
      end
    end

    // Event counters
    int escalations = 0;
    int overruns = 0;
    logic busy_q = 1'b0;
    logic peel_seen = 1'b0;
    status_e peel_status_seen;
    job_t peel_job_seen;
    always @(posedge clk) begin
      busy_q <= busy;
      if (peel_start) begin
        peel_seen <= 1'b1;
        peel_status_seen <= peel_status;
        peel_job_seen <= peel_job;
        if (!peel_active) begin
          $display("TEST FAILED type %0d: peel_active low at peel_start", ty);
          errors++;
        end
      end
      if (rst_n && ev_escalation) escalations++;
      if (rst_n && ev_overrun) overruns++;
      if (rst_n && (ev_escalation || ev_overrun) && !busy && !busy_q) begin
        $display("TEST FAILED type %0d: event pulse while idle", ty);
        errors++;
      end
    end

    ref_decoder model = new(ty);
    int seed = 32'h5eed_0000 + ty;
    longint grow_nodes_model = 0;

    function automatic int rnd(int lo, int hi);
      int unsigned value = $unsigned($random(seed));
      return lo + int'(value % (hi - lo + 1));
    endfunction

    function automatic void set_weights(patch_t patch, bit uniform);
      for (int r = 0; r < 16; r++)
      for (int c = 0; c < 16; c++) model.qubit_weight[r][c] = uniform ? 2 : rnd(1, 7);
      for (int i = 0; i < 16; i++)
      for (int jj = 0; jj < 8; jj++) model.time_weight[i][jj] = uniform ? 2 : rnd(1, 7);
      for (int i = 0; i < 16; i++) begin
        for (int jj = 0; jj < 8; jj++) begin
          node_weights_t nw;
          int j = 2 * jj + ((i + ty) & 1);
          nw.time_w = weight_t'(model.time_weight[i][jj]);
          nw.pp = weight_t'(model.qubit_weight[i&15][j&15]);
          nw.pm = weight_t'(model.qubit_weight[i&15][(j-1)&15]);
          nw.mp = weight_t'(model.qubit_weight[(i-1)&15][j&15]);
          nw.mm = weight_t'(model.qubit_weight[(i-1)&15][(j-1)&15]);
          wt_mem[{patch, 4'(i), jj[2]}][15*jj[1:0]+:15] = nw;
        end
      end
    endfunction

    function automatic void make_case(job_case_t jc, int kind);
      int dist_value = 2 * rnd(1, 7) + 1;
      int p_milli;
      bit used[int];
      jc.defects.delete();
      jc.erasures.delete();
      jc.force_overrun = 0;
      jc.overrun_delay = 0;
      jc.job = '0;
      jc.job.patch = patch_t'(rnd(0, 3));
      jc.job.seq = seq_t'(rnd(0, 255));
      jc.job.distance = dist_t'(dist_value);
      if (kind == 3) dist_value = 15;
      jc.job.distance = dist_t'(dist_value);
      if (rnd(0, 6) == 0) begin
        jc.job.single_round = 1'b1;
        jc.job.length = 5'd1;
        jc.job.commit_len = 5'd1;
      end else begin
        jc.job.length = T_W'(rnd(2, 2 * dist_value));
        if (kind == 3) jc.job.length = 5'd30;
        jc.job.commit_len = T_W'((int'(jc.job.length) + 1) / 2);
        jc.job.top_open = rnd(0, 3) != 0;
        jc.job.bottom_open = rnd(0, 2) == 0;
      end
      jc.job.first_round = round_t'(rnd(0, 65535));
      jc.job.close_time  = stamp_t'(rnd(0, 65535));
      case (rnd(
          0, 4
      ))
        0: p_milli = 2;
        1: p_milli = 10;
        2: p_milli = 30;
        3: p_milli = 80;
        default: p_milli = 200;
      endcase
      if (kind == 3) p_milli = 450;
      if (kind == 1) begin
        jc.job.discard = 1'b1;
        jc.job.length  = '0;
        return;
      end
      for (int t = 0; t < int'(jc.job.length); t++) begin
        for (int i = 0; i < 16; i++) begin
          for (int jj = 0; jj < 8; jj++) begin
            if (stab_exists(ty, dist_t'(dist_value), {4'(i), 3'(jj)}) && rnd(0, 999) < p_milli)
              jc.defects.push_back(t * 128 + i * 8 + jj);
          end
        end
      end
      if (rnd(0, 2) == 0 || kind == 4) begin
        int count = rnd(1, 8);
        for (int k = 0; k < count; k++) begin
          int t = rnd(0, int'(jc.job.length) - 1);
          int r = rnd(0, dist_value - 1);
          int c = rnd(0, dist_value - 1);
          int key = t * 256 + r * 16 + c;
          if (!used.exists(key)) begin
            used[key] = 1;
          end
        end
        for (int key = 0; key < 32 * 256; key++) begin
          if (used.exists(key)) jc.erasures.push_back(key);
        end
      end
      if (kind == 2) begin
        jc.force_overrun = 1;
        jc.overrun_delay = rnd(0, 200);
      end
    endfunction

    // Load stream with random gaps
    // Loop state of the timed tasks lives here because Verilator 5.052 loses automatic loop
    // variables of tasks inside generate blocks across timing controls.
    load_t load_queue[$];
    int snap_index;

    task automatic send_loads(job_case_t jc, int limit = -1);
      load_t l;
      load_queue.delete();
      for (int k = 0; k < jc.defects.size(); k++) begin
        l = '0;
        l.kind = LOAD_DEFECT;
        l.t = wround_t'(jc.defects[k] >> 7);
        l.a = 4'((jc.defects[k] >> 3) & 15);
        l.b = 4'(jc.defects[k] & 7);
        load_queue.push_back(l);
      end
      for (int k = 0; k < jc.erasures.size(); k++) begin
        l = '0;
        l.kind = LOAD_ERASURE;
        l.t = wround_t'(jc.erasures[k] >> 8);
        l.a = 4'((jc.erasures[k] >> 4) & 15);
        l.b = 4'(jc.erasures[k] & 15);
        load_queue.push_back(l);
      end
      l = '0;
      l.kind = LOAD_END;
      load_queue.push_back(l);
      if (limit >= 0) begin
        while (load_queue.size() > limit) void'(load_queue.pop_back());
      end
      while (load_queue.size() != 0) begin
        l = load_queue.pop_front();
        send_one(l);
      end
    endtask

    // Inputs change at the falling edge, and a transfer is taken from the rising edge sample.
    logic load_fire_q = 1'b0;
    logic job_fire_q = 1'b0;
    always @(posedge clk) begin
      load_fire_q <= load_valid && load_ready;
      job_fire_q  <= job_valid && job_ready;
    end

    task automatic send_one(load_t l);
      @(negedge clk);
      while (rnd(0, 3) == 0) @(negedge clk);
      load_valid = 1'b1;
      load = l;
      @(negedge clk);
      while (!load_fire_q) @(negedge clk);
      load_valid = 1'b0;
      load = 'x;
    endtask

    // Memory reads through the lane ports, one word a cycle
    logic [RAM_DATA_W-1:0] node_snap[2048];
    logic [NUM_EDGE_BANKS-1:0][RAM_DATA_W-1:0] edge_snap[128];
    node_t touched_snap[$];

    task automatic snapshot(int touched_len);
      snap_index = 0;
      while (snap_index <= 2048) begin
        @(negedge clk);
        if (snap_index > 0) node_snap[snap_index-1] = node_rd_data;
        if (snap_index > 0 && snap_index <= 128) edge_snap[snap_index-1] = edge_rd_data;
        if (snap_index > 0 && snap_index <= touched_len) touched_snap.push_back(touched_rd_data);
        tb_node_rd_en = (snap_index < 2048);
        tb_node_rd_addr = NODE_WORD_W'(snap_index);
        tb_edge_rd_en = (snap_index < 128);
        tb_edge_rd_addr = EDGE_WORD_W'(snap_index);
        tb_touched_rd_en = (snap_index < touched_len);
        tb_touched_rd_addr = TOUCHED_W'(snap_index);
        snap_index++;
      end
      tb_node_rd_en = 1'b0;
      tb_edge_rd_en = 1'b0;
      tb_touched_rd_en = 1'b0;
    endtask

    function automatic node_entry_t snap_entry(int n);
      return node_entry_t'(node_snap[n>>1][32*(n&1)+:32]);
    endfunction

    function automatic void fail(string what);
      if (errors < 60) $display("TEST FAILED type %0d cycle %0d: %s", ty, cycle, what);
      errors++;
    endfunction

    // Compare the forest and the edge banks with the model
    function automatic void compare_state(int job_index);
      edge_slot_t expect_slot[int];
      for (int n = 0; n < 4095; n++) begin
        node_entry_t e = snap_entry(n);
        if (!model.member[n]) begin
          if (e != '0)
            fail($sformatf("job %0d node %03x not a member but entry %08x", job_index, n, e));
          continue;
        end
        if (!e.member || e.defect != model.defect[n] || e.visited) begin
          fail($sformatf("job %0d node %03x entry %08x member/defect", job_index, n, e));
          continue;
        end
        begin
          int root = n;
          int hops = 0;
          int expect_root = model.find(n);
          node_entry_t re;
          while (snap_entry(
              root
          ).parent != root && hops < 4096) begin
            root = snap_entry(root).parent;
            hops++;
          end
          re = snap_entry(root);
          if (root != expect_root) begin
            fail($sformatf(
                 "job %0d node %03x root %03x, model %03x", job_index, n, root, expect_root));
          end else if (re.parity != model.parity[root] || re.boundary != model.bnd[root] ||
                       (root != BOUNDARY && re.size != COUNT_W'(model.size[root]))) begin
            fail($sformatf(
                 "job %0d root %03x fields %08x, model size %0d parity %0d bnd %0d",
                 job_index,
                 root,
                 re,
                 model.size[root],
                 model.parity[root],
                 model.bnd[root]
                 ));
          end
        end
      end
      begin
        node_entry_t be = snap_entry(BOUNDARY);
        if (!be.member || be.parent != node_t'(BOUNDARY) || !be.boundary)
          fail($sformatf("job %0d boundary entry %08x", job_index, be));
      end
      model.expected_slots(expect_slot);
      for (int b = 0; b < NUM_EDGE_BANKS; b++) begin
        for (int a = 0; a < 2048; a++) begin
          edge_slot_t got = edge_slot_t'(edge_snap[a>>4][b][4*(a&15)+:4]);
          edge_slot_t want = expect_slot.exists(b * 2048 + a) ? expect_slot[b*2048+a] : '0;
          if (got != want)
            fail($sformatf(
                 "job %0d bank %0d edge %03x slot %0d%0d, model %0d%0d",
                 job_index,
                 b,
                 a,
                 got.tree,
                 got.growth,
                 want.tree,
                 want.growth
                 ));
        end
      end
      if (touched_snap.size() != model.touched.size()) begin
        fail($sformatf(
             "job %0d touched %0d, model %0d", job_index, touched_snap.size(), model.touched.size()
             ));
      end else begin
        for (int k = 0; k < touched_snap.size(); k++) begin
          if (touched_snap[k] != node_t'(model.touched[k])) begin
            fail($sformatf(
                 "job %0d touched[%0d] %03x, model %03x",
                 job_index,
                 k,
                 touched_snap[k],
                 model.touched[k]
                 ));
            break;
          end
        end
      end
    endfunction

    // After clear, only the boundary entry may be set
    function automatic void check_clean(int job_index);
      for (int n = 0; n < 4095; n++) begin
        if (snap_entry(n) != '0) begin
          fail($sformatf("job %0d node %03x not cleared: %08x", job_index, n, snap_entry(n)));
          break;
        end
      end
      for (int w = 0; w < 128; w++) begin
        if (edge_snap[w] != '0) begin
          fail($sformatf("job %0d edge word %0d not cleared", job_index, w));
          break;
        end
      end
    endfunction

    task automatic run_job(job_case_t jc, int job_index);
      int esc_before = escalations;
      int ovr_before = overruns;
      status_e expect_status;
      int start_cycle;
      int touched_len;

      begin
        int want_job = -1;
        int want_type = -1;
        void'($value$plusargs("trace_job=%d", want_job));
        void'($value$plusargs("trace_type=%d", want_type));
        trace_job = (job_index == want_job && ty == want_type) ? 1 : -1;
      end
      model.d = int'(jc.job.distance);
      model.w = int'(jc.job.length);
      model.single = jc.job.single_round;
      model.top_open = jc.job.top_open;
      model.bottom_open = jc.job.bottom_open;
      set_weights(jc.job.patch, rnd(0, 2) == 0);
      if (!jc.job.discard) model.run(jc.defects, jc.erasures);
      if (trace_job >= 0)
        $display(
            "job d=%0d w=%0d single=%0d defects %p erasures %p touched %p",
            model.d,
            model.w,
            model.single,
            jc.defects,
            jc.erasures,
            model.touched
        );

      if ($test$plusargs("progress"))
        $display(
            "type %0d job %0d start cycle %0d d=%0d w=%0d defects %0d erasures %0d",
            ty,
            job_index,
            cycle,
            model.d,
            model.w,
            jc.defects.size(),
            jc.erasures.size()
        );
      @(negedge clk);
      job_valid = 1'b1;
      job = jc.job;
      @(negedge clk);
      while (!job_fire_q) @(negedge clk);
      job_valid = 1'b0;
      job = 'x;
      start_cycle = cycle;

      fork
        send_loads(jc);
        if (jc.force_overrun) begin
          while (!budget_run) @(posedge clk);
          repeat (jc.overrun_delay) @(posedge clk);
          overrun <= 1'b1;
          @(posedge clk);
          overrun <= 1'b0;
        end
      join

      while (!peel_seen) @(posedge clk);
      peel_seen <= 1'b0;
      if (jc.job.discard) expect_status = STATUS_DISCARDED;
      else if (model.overflow) expect_status = STATUS_FAILED;
      else expect_status = STATUS_OK;
      // A forced overrun may land after the decode finished, then the window still commits.
      if (jc.force_overrun && peel_status_seen == STATUS_FAILED) expect_status = STATUS_FAILED;
      if (peel_status_seen != expect_status)
        fail($sformatf(
             "job %0d status %0d, expected %0d", job_index, peel_status_seen, expect_status));
      if (peel_job_seen != jc.job) fail("peel job differs from the accepted job");
      touched_len = int'(touched_count);
      @(posedge clk);
      tb_own = 1'b1;
      touched_snap.delete();
      snapshot(touched_len);
      if (expect_status == STATUS_OK) begin
        compare_state(job_index);
        grow_nodes_model += model.grown_nodes;
      end
      repeat (rnd(0, 5)) @(posedge clk);
      @(negedge clk);
      tb_own = 1'b0;
      @(posedge clk);
      peel_done <= 1'b1;
      @(posedge clk);
      peel_done <= 1'b0;
      while (!job_ready) @(posedge clk);
      clear_nodes[ty] += touched_len;

      if (escalations - esc_before != (jc.job.discard ? 0 : jc.defects.size()))
        fail($sformatf(
             "job %0d escalations %0d, defects %0d",
             job_index,
             escalations - esc_before,
             jc.defects.size()
             ));
      if (overruns - ovr_before != ((peel_status_seen == STATUS_FAILED) ? 1 : 0))
        fail($sformatf("job %0d overrun pulses %0d", job_index, overruns - ovr_before));
      case (peel_status_seen)
        STATUS_OK: jobs_ok[ty]++;
        STATUS_FAILED: jobs_failed[ty]++;
        default: jobs_discarded[ty]++;
      endcase

      @(negedge clk);
      tb_own = 1'b1;
      snapshot(0);
      @(negedge clk);
      tb_own = 1'b0;
      check_clean(job_index);
    endtask

    // Reset in the middle of a job: 0 while loading, 1 while growing or fusing, 2 while peeling
    task automatic reset_during_job(job_case_t jc, int phase);
      model.d = int'(jc.job.distance);
      set_weights(jc.job.patch, 1'b0);
      @(negedge clk);
      job_valid = 1'b1;
      job = jc.job;
      @(negedge clk);
      while (!job_fire_q) @(negedge clk);
      job_valid = 1'b0;
      if (phase == 0) begin
        send_loads(jc, jc.defects.size() / 2);
      end else begin
        send_loads(jc);
        if (phase == 1) begin
          while (state_code != ENGINE_GROW && state_code != ENGINE_FUSE && !peel_seen)
          @(posedge clk);
        end else begin
          while (!peel_seen) @(posedge clk);
        end
      end
      @(negedge clk);
      rst_n = 1'b0;
      repeat (2) @(negedge clk);
      if (job_ready || load_ready || peel_active || ready)
        fail($sformatf("reset phase %0d: engine not quiet in reset", phase));
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      peel_seen = 1'b0;
      tb_own = 1'b0;
    endtask

    initial begin
      job_case_t jc = new();
      int index = 0;
      int seed_offset = 0;
      int random_jobs = NUM_RANDOM_JOBS;
      void'($value$plusargs("seed=%d", seed_offset));
      void'($value$plusargs("jobs=%d", random_jobs));
      seed += seed_offset * 7919;
      for (int k = 0; k < 128; k++) wt_mem[k] = '0;
      while (!rst_n) @(posedge clk);
      if (ready) fail("ready before scrub");
      while (!ready) @(posedge clk);
      $display("type %0d: scrub done at cycle %0d", ty, cycle);
      // The lanes take turns because Verilator shares the locals of a task between generate
      // instances.
      if (ty != 0) wait (lane_finished[ty-1]);

      // Directed: empty window, discard, forced overrun, list overflow, erasures only
      make_case(jc, 0);
      jc.defects.delete();
      jc.erasures.delete();
      run_job(jc, index);
      index++;
      make_case(jc, 1);
      run_job(jc, index);
      index++;
      make_case(jc, 2);
      run_job(jc, index);
      index++;
      make_case(jc, 3);
      run_job(jc, index);
      index++;
      make_case(jc, 4);
      jc.defects.delete();
      run_job(jc, index);
      index++;

      for (int k = 0; k < random_jobs; k++) begin
        int kind = 0;
        case (rnd(
            0, 19
        ))
          0: kind = 1;
          1: kind = 2;
          2: kind = 4;
          default: kind = 0;
        endcase
        make_case(jc, kind);
        run_job(jc, index);
        index++;
      end
      // Resets under traffic, each followed by a job offered in the first cycle after reset
      if (ty == 0) begin
        for (int phase = 0; phase < 3; phase++) begin
          make_case(jc, 0);
          jc.job.distance = 4'd9;
          jc.job.single_round = 1'b0;
          jc.job.length = 5'd18;
          jc.job.commit_len = 5'd9;
          jc.defects.delete();
          jc.erasures.delete();
          for (int t = 0; t < 18; t++) begin
            for (int n = 0; n < 128; n++) begin
              if (stab_exists(ty, 4'd9, stab_t'(n)) && rnd(0, 99) < 5)
                jc.defects.push_back(t * 128 + n);
            end
          end
          reset_during_job(jc, phase);
          make_case(jc, 0);
          run_job(jc, index);
          index++;
        end
      end
      $display("type %0d: %0d ok, %0d failed, %0d discarded, model grew %0d nodes", ty,
               jobs_ok[ty], jobs_failed[ty], jobs_discarded[ty], grow_nodes_model);
      lane_finished[ty] = 1'b1;
    end
  end

  initial begin
    wait (lane_finished == '1);
    for (int ty = 0; ty < NUM_TYPES; ty++) begin
      $display("type %0d: growth %0d cycles for %0d frontier nodes (%.3f nodes/cycle)", ty,
               grow_cycles[ty], grow_nodes[ty], real'(grow_nodes[ty]) / real'(grow_cycles[ty]));
      $display("type %0d: %0d growth passes, %0d root chain stall cycles", ty, grow_passes[ty],
               grow_stalls[ty]);
      $display("type %0d: fuse %0d cycles for %0d unions (%.2f cycles/union)", ty, fuse_cycles[ty],
               fuse_unions[ty], real'(fuse_cycles[ty]) / real'(fuse_unions[ty]));
      $display("type %0d: clear %0d cycles for %0d nodes", ty, clear_cycles[ty], clear_nodes[ty]);
    end
    if (errors != 0) begin
      $display("TEST FAILED with %0d errors", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
