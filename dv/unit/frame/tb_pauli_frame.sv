// Unit testbench of the Pauli frame behind a gated clock.
module tb_pauli_frame;
  import rk_pkg::*;
  import rk_regs_pkg::*;

  int seed = 7;  // +seed=N overrides
  localparam int WATCHDOG = 400_000;
  localparam int RANDOM_WINDOWS = 1500;  // per lane
  localparam int HELD = 32;

  // CLOCK, RESET AND GATING
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic gclk;
  logic en_r;
  logic en;
  logic busy;
  logic wake;

  always #5 clk = !clk;

  always @(posedge clk) begin
    if (!rst_n) en_r <= 1'b1;
    else en_r <= busy || wake;
  end

  // As in the top, the first reset cycle keeps the enable of the cycle before
  assign en = en_r;

  rk_clock_gate u_gate (
      .i_clk    (clk),
      .i_en     (en),
      .i_test_en(1'b0),
      .o_clk    (gclk)
  );

  // DUT
  logic [NUM_TYPES-1:0] commit_valid = '0;
  logic [NUM_TYPES-1:0] commit_ready_raw;
  commit_t [NUM_TYPES-1:0] commit = '0;
  logic frm_tvalid;
  logic frm_tready = 1'b0;
  logic [FRM_DATA_W-1:0] frm_tdata;
  logic frm_tlast;
  logic clear_valid = 1'b0;
  logic clear_ready_raw;
  logic [NUM_PATCHES-1:0] clear_patches = '0;
  logic lreq_valid = 1'b0;
  logic lreq_ready_raw;
  logical_req_t lreq = '0;
  logic lresp_valid_raw;
  logical_resp_t lresp;
  stamp_t now = '0;
  logic [TIME_W-1:0] deadline = 16'd1440;
  logic ev_failed_raw;
  logic ev_committed_raw;
  logic ev_late_raw;
  logic ev_latency_valid_raw;
  logic [TIME_W-1:0] ev_latency;
  frame_addr_t frame_rd_addr = '0;
  logic [FRM_DATA_W-1:0] frame_rd_data;

  rk_pauli_frame u_dut (
      .i_clk                (gclk),
      .i_rst_n              (rst_n),
      .i_commit_valid       (commit_valid),
      .o_commit_ready       (commit_ready_raw),
      .i_commit             (commit),
      .o_frm_tvalid         (frm_tvalid),
      .i_frm_tready         (frm_tready),
      .o_frm_tdata          (frm_tdata),
      .o_frm_tlast          (frm_tlast),
      .i_clear_valid        (clear_valid),
      .o_clear_ready        (clear_ready_raw),
      .i_clear_patches      (clear_patches),
      .i_lreq_valid         (lreq_valid),
      .o_lreq_ready         (lreq_ready_raw),
      .i_lreq               (lreq),
      .o_lresp_valid        (lresp_valid_raw),
      .o_lresp              (lresp),
      .i_frame_rd_addr      (frame_rd_addr),
      .o_frame_rd_data      (frame_rd_data),
      .i_now                (now),
      .i_deadline           (deadline),
      .o_ev_failed_window   (ev_failed_raw),
      .o_ev_committed_window(ev_committed_raw),
      .o_ev_late_window     (ev_late_raw),
      .o_ev_latency_valid   (ev_latency_valid_raw),
      .o_ev_latency         (ev_latency),
      .o_busy               (busy)
  );

  // The top qualifies every ready, response and event with the unit enable.
  logic [NUM_TYPES-1:0] commit_ready;
  logic clear_ready;
  logic lreq_ready;
  logic lresp_valid;

  // The host wakes the frame in the cycle of a FRAME_DATA read's AR handshake.
  logic frame_read = 1'b0;

  assign wake = (|commit_valid) || clear_valid || lreq_valid || frame_read;
  assign commit_ready = commit_ready_raw & {NUM_TYPES{en}};
  assign clear_ready = clear_ready_raw && en;
  assign lreq_ready = lreq_ready_raw && en;
  assign lresp_valid = lresp_valid_raw && en;

  // MODEL
  class history_c;
    bit started;
    int through;
    bit base;
    bit parity[int];

    function int age(int round);
      return (through - round) & 16'hffff;
    endfunction

    function void commit(int first_round, int commit_len, bit round_parity[HELD]);
      int last;
      int keys [$];
      if (commit_len == 0) return;
      last = (first_round + commit_len - 1) & 16'hffff;
      if (!started || (((last - through) & 16'hffff) >= HELD)) begin
        foreach (parity[r]) base ^= parity[r];
        parity.delete();
      end
      for (int t = 0; t < commit_len; t++) begin
        int r = (first_round + t) & 16'hffff;
        if (parity.exists(r)) parity[r] ^= round_parity[t];
        else parity[r] = round_parity[t];
      end
      through = last;
      started = 1'b1;
      foreach (parity[r]) if (age(r) >= HELD) keys.push_back(r);
      foreach (keys[k]) begin
        base ^= parity[keys[k]];
        parity.delete(keys[k]);
      end
    endfunction

    function void clear();
      base = 1'b0;
      parity.delete();
    endfunction

    function bit committed(int round);
      return started && (age(round) < 32768);
    endfunction

    function bit expired(int round);
      return age(round) >= HELD;
    endfunction

    function bit parity_through(int round);
      bit p = base;
      foreach (parity[r]) if (age(r) >= age(round)) p ^= parity[r];
      return p;
    endfunction
  endclass

  typedef struct {
    logic [31:0] header;
    bit toggles[int];
    stamp_t close_time;
    bit failed;
    bit discarded;
    commit_t commit_header;
    bit parity[HELD];
  } packet_t;

  // The frame, the history and the invalid flag take a window in the cycle after its TLAST handshake.
  bit apply_due = 1'b0;
  packet_t apply_packet;
  int apply_lane;

  history_c history[NUM_PATCHES][NUM_TYPES];
  bit frame_bits[NUM_PATCHES][NUM_TYPES][256];  // indexed by the lane that commits them
  bit invalid[NUM_PATCHES];
  packet_t expected[NUM_TYPES][$];
  packet_t building[NUM_TYPES];
  bit building_parity[NUM_TYPES][HELD];
  commit_t building_header[NUM_TYPES];

  function automatic logic [31:0] header_word(commit_t h, int lane);
    logic [31:0] w = '0;
    w[15:0] = h.first_round;
    w[23:16] = h.seq;
    w[25:24] = h.patch;
    w[26] = lane[0];
    w[28:27] = h.status;
    w[29] = h.flush;
    w[31] = 1'b1;
    return w;
  endfunction

  function automatic bit on_support(int lane, qubit_t q);
    return (lane == TYPE_X) ? (q[3:0] == 0) : (q[7:4] == 0);
  endfunction

  task automatic model_reset();
    foreach (history[p, l]) history[p][l] = new();
    foreach (invalid[p]) invalid[p] = 1'b0;
    foreach (frame_bits[p, l, q]) frame_bits[p][l][q] = 1'b0;
    foreach (expected[l]) expected[l].delete();
  endtask

  // STIMULUS STATE
  commit_t beats[NUM_TYPES][$];
  int idle_left[NUM_TYPES] = '{0, 0};
  bit generate_on = 1'b0;
  int windows_made[NUM_TYPES] = '{0, 0};
  int next_round[NUM_TYPES][NUM_PATCHES];
  int seq_count[NUM_TYPES][NUM_PATCHES];
  int ready_mode = 0;
  int big_window_pct = 3;
  bit restart_ok = 1'b1;

  // STATISTICS AND COVERAGE
  localparam int LATENCY_HELD = 65_535;
  int errors = 0;
  int cycles = 0;
  int packets = 0;
  int toggle_words = 0;
  int failed_packets = 0;
  int late_packets = 0;
  int held_latencies = 0;  // 65,536 cycles or more
  int repeat_windows = 0;
  int both_lane_cycles = 0;
  int stall_cycles = 0;
  int responses = 0;
  int expired_responses = 0;
  int invalid_responses = 0;
  int waited_responses = 0;
  int clears = 0;
  int resets = 0;
  int events_seen = 0;
  int frame_reads = 0;
  int frame_reads_set = 0;
  int frame_reads_gated = 0;

  task automatic fail(string msg);
    $display("ERROR @%0d: %s", cycles, msg);
    errors++;
    if (errors > 10) $fatal(1, "TEST FAILED: too many errors");
  endtask

  // MONITOR
  bit [NUM_TYPES-1:0] commit_fire;
  bit lreq_fire;
  bit frm_fire;
  logical_req_t pending_req;
  bit req_open = 1'b0;
  bit req_was_waiting;
  bit cand_valid = 1'b0;
  bit cand_committed;
  logical_resp_t cand;
  int committed_since = 0;
  logic [31:0] rx_words[$];
  bit stat_due = 1'b0;
  bit in_reset = 1'b0;
  logical_resp_t resp_log[$];
  logic [TIME_W-1:0] stat_latency;
  bit stat_failed;
  bit stat_discarded;
  bit stat_late;
  bit read_woken = 1'b0;
  bit read_due = 1'b0;
  bit read_asked = 1'b0;
  logic [31:0] read_expected;
  frame_addr_t read_addr;

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG) begin
      $display("made %0d %0d, beats %0d %0d, expected %0d %0d, request open %0d %p, busy %0d",
               windows_made[0], windows_made[1], beats[0].size(), beats[1].size(),
               expected[0].size(), expected[1].size(), req_open, pending_req, busy);
      $display("egress valid %0d, tready %0d, commit valid %b, ready %b", frm_tvalid, frm_tready,
               commit_valid, commit_ready_raw);
      $fatal(1, "TEST FAILED: watchdog at %0d cycles", cycles);
    end
    commit_fire = commit_valid & commit_ready;
    lreq_fire = lreq_valid && lreq_ready;
    frm_fire = frm_tvalid && frm_tready;

    // The readies carry no reset term, so a handshake in reset is allowed and leaves no trace
    if (!rst_n) begin
      req_open   = 1'b0;
      cand_valid = 1'b0;
      stat_due   = 1'b0;
      apply_due  = 1'b0;
      read_due   = 1'b0;
      read_woken = 1'b0;
      rx_words.delete();
      model_reset();
      in_reset = 1'b1;
    end else begin
      if (in_reset && !((&commit_ready) && lreq_ready && clear_ready))
        fail("a port is not ready in the first cycle after reset");
      in_reset = 1'b0;
      if (&commit_fire) both_lane_cycles++;
      if (frm_tvalid && !frm_tready) stall_cycles++;

      // Statistics pulses belong to the previous TLAST handshake
      // Committed counts status ok, failed counts failed and discarded, a discard has no latency
      if (stat_due) begin
        events_seen++;
        if ((ev_committed_raw && en) !== !stat_failed) fail("committed-window event mismatch");
        if ((ev_failed_raw && en) !== stat_failed) fail("failed-window event mismatch");
        if ((ev_latency_valid_raw && en) !== !stat_discarded) fail("latency event mismatch");
        else if (!stat_discarded && ev_latency !== stat_latency)
          fail($sformatf("latency %0d, expected %0d", ev_latency, stat_latency));
        if ((ev_late_raw && en) !== stat_late) fail("late-window event mismatch");
      end else if ((ev_committed_raw || ev_failed_raw || ev_late_raw || ev_latency_valid_raw) && en)
        fail("stray event");
      stat_due = 1'b0;

      // Frame read port
      // The word is registered in every cycle in which the clock runs, from the frame before that
      // edge's commits and clears. A read woken by the host must find the clock running.
      if (read_due) begin
        if (read_asked) begin
          frame_reads++;
          if (read_expected != 0) frame_reads_set++;
        end
        if (frame_rd_data !== read_expected)
          fail($sformatf(
               "frame read %p: %08h, expected %08h", read_addr, frame_rd_data, read_expected));
      end
      if (read_woken && !en) fail("frame clock gated in the cycle of a woken read");
      if (!en) frame_reads_gated++;
      read_due   = en;
      read_asked = read_woken;
      read_woken = frame_read;
      if (en) begin
        automatic int lane = frame_rd_addr.frame ? TYPE_X : TYPE_Z;
        for (int b = 0; b < 32; b++) begin
          read_expected[b] = frame_bits[frame_rd_addr.patch][lane][frame_rd_addr.word*32+b];
        end
        read_addr = frame_rd_addr;
      end

      // Logical response, checked against the model as of the previous cycle
      if (lresp_valid) begin
        if (!req_open) fail("response without a request");
        else if (!cand_valid || !cand_committed) fail("response before the round was committed");
        else if (lresp !== cand)
          fail($sformatf(
               "response %p, expected %p (patch %0d basis %0d round %0d)",
               lresp,
               cand,
               pending_req.patch,
               pending_req.basis,
               pending_req.round
               ));
        responses++;
        resp_log.push_back(lresp);
        if (lresp.expired) expired_responses++;
        if (lresp.invalid) invalid_responses++;
        if (req_was_waiting) waited_responses++;
        req_open = 1'b0;
      end
      if (req_open && cand_valid && cand_committed) begin
        committed_since++;
        if (committed_since > 4) fail("committed round not answered");
      end else committed_since = 0;

      if (req_open) begin
        automatic int lane = basis_lane(pending_req.basis);
        automatic history_c h = history[pending_req.patch][lane];
        cand_valid = 1'b1;
        cand_committed = h.committed(pending_req.round);
        cand.expired = h.expired(pending_req.round);
        cand.result = pending_req.raw ^ h.parity_through(pending_req.round);
        cand.invalid = invalid[pending_req.patch];
      end else cand_valid = 1'b0;

      if (apply_due) begin
        automatic commit_t h = apply_packet.commit_header;
        foreach (apply_packet.toggles[q]) begin
          frame_bits[h.patch][apply_lane][q] = !frame_bits[h.patch][apply_lane][q];
        end
        history[h.patch][apply_lane].commit(h.first_round, h.commit_len, apply_packet.parity);
        if (apply_packet.failed) invalid[h.patch] = 1'b1;
        apply_due = 1'b0;
      end

      if (lreq_fire) begin
        automatic int lane = basis_lane(lreq.basis);
        pending_req = lreq;
        req_open = 1'b1;
        req_was_waiting = !history[lreq.patch][lane].committed(lreq.round);
      end

      // Commit streams
      for (int lane = 0; lane < NUM_TYPES; lane++) begin
        if (commit_fire[lane]) begin
          automatic commit_t b = commit[lane];
          case (b.kind)
            COMMIT_HEADER: begin
              building_header[lane] = b;
              building[lane].header = header_word(b, lane);
              building[lane].toggles.delete();
              building[lane].close_time = b.close_time;
              building[lane].failed = (b.status == STATUS_FAILED) || (b.status == STATUS_DISCARDED);
              building[lane].discarded = (b.status == STATUS_DISCARDED);
              foreach (building_parity[lane][t]) building_parity[lane][t] = 1'b0;
            end
            COMMIT_TOGGLE: begin
              if (building[lane].toggles.exists(b.qubit)) begin
                building[lane].toggles.delete(b.qubit);
              end else begin
                building[lane].toggles[b.qubit] = 1'b1;
              end
              if (on_support(lane, b.qubit)) building_parity[lane][b.t] ^= 1'b1;
            end
            default: begin
              building[lane].commit_header = building_header[lane];
              building[lane].parity = building_parity[lane];
              expected[lane].push_back(building[lane]);
            end
          endcase
        end
      end

      if (clear_valid && clear_ready) begin
        clears++;
        for (int p = 0; p < NUM_PATCHES; p++) begin
          if (clear_patches[p]) begin
            foreach (history[p][l]) history[p][l].clear();
            for (int l = 0; l < NUM_TYPES; l++) begin
              foreach (frame_bits[p][l][q]) frame_bits[p][l][q] = 1'b0;
            end
            invalid[p] = 1'b0;
          end
        end
      end

      // Egress
      if (frm_fire) begin
        rx_words.push_back(frm_tdata);
        if (frm_tlast) begin
          check_packet();
          rx_words.delete();
        end
      end
    end
  end

  function automatic int basis_lane(logic basis);
    return basis ? TYPE_X : TYPE_Z;
  endfunction

  task automatic check_packet();
    automatic int lane = rx_words[0][26];
    automatic packet_t exp;
    automatic bit seen[int];
    automatic stamp_t latency;
    packets++;
    if (!rx_words[0][31]) begin
      fail("packet does not start with a header");
      return;
    end
    if (expected[lane].size() == 0) begin
      fail($sformatf("unexpected packet %h", rx_words[0]));
      return;
    end
    exp = expected[lane].pop_front();
    apply_due = 1'b1;
    apply_packet = exp;
    apply_lane = lane;
    if (rx_words[0] !== exp.header)
      fail($sformatf("header %h, expected %h", rx_words[0], exp.header));
    for (int w = 1; w < rx_words.size(); w++) begin
      automatic int q = rx_words[w][7:0];
      toggle_words++;
      if (rx_words[w][31:8] != 0) fail($sformatf("malformed toggle word %h", rx_words[w]));
      if (seen.exists(q)) fail($sformatf("qubit %0d sent twice", q));
      seen[q] = 1'b1;
      if (!exp.toggles.exists(q)) fail($sformatf("qubit %0d has no net toggle", q));
    end
    if (seen.size() != exp.toggles.size())
      fail($sformatf("%0d toggle words, expected %0d", seen.size(), exp.toggles.size()));
    stat_due = 1'b1;
    latency = now - exp.close_time;
    stat_latency = (latency > stamp_t'(LATENCY_HELD)) ? TIME_W'(LATENCY_HELD) : TIME_W'(latency);
    stat_failed = exp.failed;
    stat_discarded = exp.discarded;
    stat_late = !exp.discarded && (latency > stamp_t'(deadline));
    if (!exp.discarded && latency > stamp_t'(LATENCY_HELD)) held_latencies++;
    if (exp.failed) failed_packets++;
    if (stat_late) late_packets++;
  endtask

  always @(posedge clk) now <= now + 1'b1;

  // STIMULUS
  function automatic qubit_t random_qubit();
    return {4'($urandom_range(0, 14)), 4'($urandom_range(0, 14))};
  endfunction

  task automatic add_window(int lane, int patch, int first_round, int commit_len, status_e status,
                            logic flush, qubit_t qubits[$], int rounds[$]);
    commit_t b = '0;
    b.kind = COMMIT_HEADER;
    b.patch = patch_t'(patch);
    b.seq = seq_t'(seq_count[lane][patch]++);
    b.first_round = round_t'(first_round);
    b.commit_len = T_W'(commit_len);
    b.status = status;
    b.flush = flush;
    b.close_time = now - stamp_t'($urandom_range(0, 1600));
    if ($urandom_range(0, 39) == 0) b.close_time -= stamp_t'($urandom_range(65_535, 70_000));
    if ($urandom_range(0, 199) == 0) b.close_time -= stamp_t'(1) << 31;
    beats[lane].push_back(b);
    foreach (qubits[k]) begin
      b.kind = COMMIT_TOGGLE;
      b.qubit = qubits[k];
      b.t = T_W'(rounds[k]);
      beats[lane].push_back(b);
    end
    b.kind = COMMIT_END;
    b.t = '0;
    b.qubit = '0;
    beats[lane].push_back(b);
  endtask

  task automatic random_window(int lane);
    int patch = $urandom_range(0, NUM_PATCHES - 1);
    int commit_len = $urandom_range(1, WIN_MAX);
    int pick = $urandom_range(0, 99);
    status_e status = STATUS_OK;
    qubit_t qubits[$];
    int rounds[$];
    qubit_t pool[4];
    int count;
    bit repeated = 1'b0;
    bit seen[int];

    if (pick < 8) status = STATUS_FAILED;
    else if (pick < 15) status = STATUS_DISCARDED;
    if (status == STATUS_DISCARDED && $urandom_range(0, 3) == 0) commit_len = 0;

    foreach (pool[k]) pool[k] = random_qubit();
    if (status == STATUS_OK) begin
      count = ($urandom_range(0, 99) < big_window_pct) ? $urandom_range(150, 300) :
          $urandom_range(0, 24);
      for (int k = 0; k < count; k++) begin
        automatic int kind = $urandom_range(0, 9);
        automatic qubit_t q = random_qubit();
        if (kind < 3) q = (lane == TYPE_X) ? {q[7:4], 4'd0} : {4'd0, q[3:0]};
        else if (kind < 5) q = pool[$urandom_range(0, 3)];
        if (seen.exists(q)) repeated = 1'b1;
        seen[q] = 1'b1;
        qubits.push_back(q);
        rounds.push_back($urandom_range(0, commit_len - 1));
      end
    end
    if (repeated) repeat_windows++;

    add_window(lane, patch, next_round[lane][patch], commit_len, status, logic'($urandom_range(0, 9
               ) == 0), qubits, rounds);
    next_round[lane][patch] = (next_round[lane][patch] + commit_len) & 16'hffff;

    pick = $urandom_range(0, 99);
    if (pick < 5) begin
      next_round[lane][patch] = (next_round[lane][patch] + $urandom_range(1, 80)) & 16'hffff;
    end else if (pick < 7 && restart_ok) begin
      next_round[lane][patch] = (next_round[lane][patch] - $urandom_range(40, 600)) & 16'hffff;
    end
    windows_made[lane]++;
  endtask

  // Commit drivers change inputs on the falling edge and advance on a handshake seen at the rise.
  always @(negedge clk) begin
    for (int lane = 0; lane < NUM_TYPES; lane++) begin
      if (!rst_n) begin
        beats[lane].delete();
        commit_valid[lane] = 1'b0;
        continue;
      end
      if (commit_valid[lane] && commit_fire[lane]) begin
        void'(beats[lane].pop_front());
        commit_valid[lane] = 1'b0;
        if ($urandom_range(0, 3) == 0) idle_left[lane] = $urandom_range(1, 6);
      end
      if (beats[lane].size() == 0 && generate_on &&
          (windows_made[lane] < RANDOM_WINDOWS || req_open || lreq_valid)) begin
        random_window(lane);
      end
      if (!commit_valid[lane]) begin
        if (idle_left[lane] > 0) idle_left[lane]--;
        else if (beats[lane].size() > 0) begin
          commit_valid[lane] = 1'b1;
          commit[lane] = beats[lane][0];
        end
      end
    end
  end

  // Egress backpressure: always ready, random, long stalls or held
  always @(negedge clk) begin
    if (ready_mode == 0) frm_tready = 1'b1;
    else if (ready_mode == 1) frm_tready = ($urandom_range(0, 99) < 60);
    else if (ready_mode == 2) frm_tready = ($urandom_range(0, 99) < 4);
    else frm_tready = 1'b0;
  end

  // Host requests
  logical_req_t req_queue[$];
  bit random_requests = 1'b0;
  int request_budget = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      lreq_valid  = 1'b0;
      clear_valid = 1'b0;
      req_queue.delete();
    end else begin
      if (lreq_valid && lreq_fire) lreq_valid = 1'b0;
      if (clear_valid && clear_ready) clear_valid = 1'b0;
      if (!lreq_valid && !req_open && !lreq_fire && req_queue.size() > 0) begin
        lreq = req_queue.pop_front();
        lreq_valid = 1'b1;
      end
      if (random_requests && !lreq_valid && !req_open && !lreq_fire && req_queue.size() == 0 &&
          request_budget > 0 && $urandom_range(
              0, 19
          ) == 0) begin
        automatic logical_req_t r;
        automatic int lane;
        r.patch = patch_t'($urandom_range(0, NUM_PATCHES - 1));
        r.basis = logic'($urandom_range(0, 1));
        r.raw = logic'($urandom_range(0, 1));
        lane = basis_lane(r.basis);
        r.round =
            round_t'(next_round[lane][r.patch] - 1 - $urandom_range(0, 50) + $urandom_range(0, 12));
        req_queue.push_back(r);
        request_budget--;
      end
      if (random_requests && !clear_valid && $urandom_range(0, 599) == 0) begin
        clear_patches = NUM_PATCHES'($urandom_range(1, 15));
        clear_valid   = 1'b1;
      end
    end
  end

  // A new frame address every cycle, and a host read in about one cycle in eight
  always @(negedge clk) begin
    frame_rd_addr = frame_addr_t'($urandom);
    frame_read = ($urandom_range(0, 7) == 0);
  end

  // Requests stop restarts, so that a waiting round is reached again soon.
  always @(negedge clk) restart_ok = !req_open && !lreq_valid;

  // SEQUENCE
  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_quiet();
    int quiet = 0;
    while (quiet < 20) begin
      @(negedge clk);
      if ((beats[0].size() + beats[1].size()) == 0 && !(|commit_valid) && !frm_tvalid && !busy &&
          expected[0].size() == 0 && expected[1].size() == 0 && !req_open && !lreq_valid &&
          req_queue.size() == 0)
        quiet++;
      else quiet = 0;
    end
  endtask

  task automatic do_reset(int length);
    @(negedge clk);
    rst_n = 1'b0;
    resets++;
    wait_cycles(length);
    rst_n = 1'b1;
  endtask

  task automatic request(int patch, int basis, int raw, int round);
    logical_req_t r;
    r.patch = patch_t'(patch);
    r.basis = logic'(basis);
    r.raw   = logic'(raw);
    r.round = round_t'(round);
    req_queue.push_back(r);
  endtask

  task automatic check_response(int index, logic result, logic invalid, logic expired);
    if (resp_log.size() <= index) fail($sformatf("response %0d missing", index));
    else if (resp_log[index].result !== result || resp_log[index].invalid !== invalid ||
             resp_log[index].expired !== expired)
      fail($sformatf("response %0d is %p", index, resp_log[index]));
  endtask

  task automatic directed();
    qubit_t qubits[$];
    int rounds[$];

    // A request issued before any commit waits for its round.
    request(0, 0, 1, 104);
    wait_cycles(20);
    if (responses != 0) fail("request answered before its round was committed");

    // Z lane, patch 0, rounds 100 to 104. Qubit 3 toggles three times and qubit 5 twice, so the
    // packet carries qubits 3 and 0x25, and row 0 has odd parity in rounds 101, 103 and 104.
    qubits = '{8'h03, 8'h05, 8'h25, 8'h05, 8'h03, 8'h03};
    rounds = '{2, 1, 0, 3, 2, 4};
    add_window(TYPE_Z, 0, 100, 5, STATUS_OK, 1'b0, qubits, rounds);
    wait_quiet();
    if (responses != 1) fail("waiting request not answered at its commit");
    check_response(0, 1'b0, 1'b0, 1'b0);

    // Rounds 105 to 109 toggle row 0 in round 107, which a request for round 104 never sees.
    qubits = '{8'h07};
    rounds = '{2};
    add_window(TYPE_Z, 0, 105, 5, STATUS_OK, 1'b0, qubits, rounds);
    wait_quiet();
    request(0, 0, 0, 104);
    request(0, 0, 0, 107);
    request(0, 0, 0, 60);
    wait_quiet();
    check_response(1, 1'b1, 1'b0, 1'b0);
    check_response(2, 1'b0, 1'b0, 1'b0);
    check_response(3, 1'b0, 1'b0, 1'b1);

    // Both lanes commit at once with the egress stalled.
    ready_mode = 2;
    qubits = '{8'h10, 8'h20, 8'h10, 8'h30};
    rounds = '{0, 1, 2, 3};
    add_window(TYPE_X, 1, 0, 4, STATUS_OK, 1'b1, qubits, rounds);
    add_window(TYPE_Z, 1, 0, 4, STATUS_OK, 1'b0, qubits, rounds);
    add_window(TYPE_X, 2, 7, 3, STATUS_FAILED, 1'b0, '{}, '{});
    add_window(TYPE_Z, 3, 9, 2, STATUS_DISCARDED, 1'b0, '{}, '{});
    add_window(TYPE_Z, 3, 11, 0, STATUS_DISCARDED, 1'b0, '{}, '{});
    wait_quiet();
    ready_mode = 0;
    request(2, 1, 1, 9);
    request(3, 0, 1, 9);
    wait_quiet();
    check_response(4, 1'b1, 1'b1, 1'b0);
    check_response(5, 1'b1, 1'b1, 1'b0);
    next_round[TYPE_Z][0] = 110;
    next_round[TYPE_X][1] = 4;
    next_round[TYPE_Z][1] = 4;
    next_round[TYPE_X][2] = 10;
    next_round[TYPE_Z][3] = 11;

    // A request waits while the packet that commits its round is held at the egress. Row 0 then
    // has odd parity in rounds 101, 103, 104, 107 and 111.
    ready_mode = 3;
    request(0, 0, 0, 112);
    qubits = '{8'h02};
    rounds = '{1};
    add_window(TYPE_Z, 0, 110, 3, STATUS_OK, 1'b0, qubits, rounds);
    wait_cycles(200);
    if (responses != 6) fail("logical response before the update packet left the egress");
    ready_mode = 0;
    wait_quiet();
    check_response(6, 1'b1, 1'b0, 1'b0);
    next_round[TYPE_Z][0] = 113;
  endtask

  // Full-rate egress of one large window
  int burst_start;
  int burst_end;
  int burst_first;

  task automatic throughput();
    qubit_t qubits[$];
    int rounds[$];
    int words;
    for (int q = 0; q < 225; q++) begin
      qubits.push_back({4'(q / 15), 4'(q % 15)});
      rounds.push_back(0);
    end
    ready_mode = 0;
    add_window(TYPE_X, 0, 0, 1, STATUS_OK, 1'b0, qubits, rounds);
    next_round[TYPE_X][0] = 1;
    burst_first = -1;
    words = 0;
    while (words < 226) begin
      @(posedge clk);
      if (commit_valid[0] && commit_ready[0] && commit[0].kind == COMMIT_END) burst_start = cycles;
      if (frm_tvalid && frm_tready) begin
        if (words == 0) burst_first = cycles;
        words++;
      end
    end
    burst_end = cycles;
    wait_quiet();
  endtask

  initial begin
    foreach (next_round[l, p]) next_round[l][p] = (p == 3) ? 16'hff80 : 16'h0100 * p;
    foreach (seq_count[l, p]) seq_count[l][p] = 0;
    model_reset();
    void'($value$plusargs("seed=%d", seed));
    $display("tb_pauli_frame: seed %0d", seed);
    void'($urandom(seed));

    wait_cycles(6);
    rst_n = 1'b1;

    directed();
    throughput();
    $display("egress: END to first word %0d cycles, 226 words in %0d cycles",
             burst_first - burst_start, burst_end - burst_first + 1);
    if (burst_end - burst_first + 1 != 226) fail("egress does not sustain one word per cycle");

    // Random traffic under three backpressure settings
    generate_on = 1'b1;
    random_requests = 1'b1;
    request_budget = 400;
    for (int phase = 0; phase < 6; phase++) begin
      ready_mode = phase % 3;
      deadline = (phase == 4) ? 16'd200 : 16'd1440;
      big_window_pct = (phase == 2) ? 20 : 3;
      wait_cycles(10_000);
      if (phase == 3) begin
        // Reset in mid-traffic, then a request in the first cycle after it
        do_reset(5);
        lreq.patch = 2'd1;
        lreq.basis = 1'b1;
        lreq.raw   = 1'b0;
        lreq.round = 16'd0;
        lreq_valid = 1'b1;
        @(posedge clk);
        if (!(lreq_valid && lreq_ready)) fail("request not taken in the first cycle after reset");
      end
    end
    ready_mode = 1;
    wait (windows_made[0] >= RANDOM_WINDOWS && windows_made[1] >= RANDOM_WINDOWS);
    random_requests = 1'b0;
    wait_quiet();

    $display("packets %0d, toggle words %0d, failed %0d, late %0d, windows with repeats %0d",
             packets, toggle_words, failed_packets, late_packets, repeat_windows);
    $display("latencies held at 65,535: %0d", held_latencies);
    $display("both lanes at once %0d cycles, egress stalled %0d cycles, clears %0d, resets %0d",
             both_lane_cycles, stall_cycles, clears, resets);
    $display("responses %0d (waited %0d, expired %0d, invalid %0d)", responses, waited_responses,
             expired_responses, invalid_responses);
    $display("frame reads %0d, %0d of them with set bits, frame clock gated %0d cycles",
             frame_reads, frame_reads_set, frame_reads_gated);

    if (packets != events_seen) fail("packet and event counts differ");
    if (both_lane_cycles == 0 || repeat_windows == 0 || expired_responses == 0 ||
        invalid_responses == 0 || waited_responses == 0 || clears == 0 || late_packets == 0 ||
        held_latencies == 0 || frame_reads_set == 0 || frame_reads_gated == 0)
      fail("coverage goal missed");
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
