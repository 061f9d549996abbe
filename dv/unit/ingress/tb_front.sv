module tb_front;
  import rk_pkg::*;

  localparam int CLK_HALF = 5;
  localparam int WATCHDOG_CYCLES = 600_000;
  localparam int DRAIN_LIMIT = 20_000;
  localparam int SEED = 7;
  localparam int UNIT_INGRESS_EN = 0;
  localparam int UNIT_COMPRESSOR_EN = 1;

  // PACKETS AND ROUNDS
  class send_packet;
    patch_t patch;
    round_t round;
    bit final_round;
    logic [SYN_DATA_W-1:0] beats[$];
  endclass

  class model_round;
    patch_t patch;
    round_t round;
    bit first;
    bit restart;  // reference of the stream after a distance-change flush
    bit final_round;
    bit gap;
    round_t gap_size;
    stamp_t stamp;
    bit dropped;
    int accept_cycle;
    logic [SYN_DATA_W-1:0] raw[BEATS_PER_PACKET];
  endclass

  // CLOCK, RESET AND ENABLES
  logic clk;
  logic rst_n;
  logic [1:0] en_next;
  logic [1:0] en_lat;
  logic ingress_clk;
  logic compressor_clk;

  initial begin
    clk = 1'b0;
    forever #CLK_HALF clk = ~clk;
  end

  assign ingress_clk = clk & en_lat[UNIT_INGRESS_EN];
  assign compressor_clk = clk & en_lat[UNIT_COMPRESSOR_EN];

  // DUT
  logic syn_tvalid;
  logic syn_tready_raw;
  logic [SYN_DATA_W-1:0] syn_tdata;
  logic syn_tlast;
  logic [SYN_USER_W-1:0] syn_tuser;
  patch_cfg_t [NUM_PATCHES-1:0] active_cfg;
  stamp_t now;
  logic [NUM_PATCHES-1:0] patch_idle;
  logic [NUM_PATCHES-1:0] round_taken;
  logic [NUM_PATCHES-1:0] cfg_change;
  logic [NUM_PATCHES-1:0] basis_taken;
  logic [NUM_PATCHES-1:0] passed_ahead;
  logic det_valid;
  logic det_ready_raw;
  det_beat_t det_beat;
  logic ev_dropped;
  logic [6:0] ev_outside_bits;
  logic ingress_busy;
  logic evt_valid;
  logic evt_ready;
  evt_t evt;
  logic ev_defect_x;
  logic ev_defect_z;
  logic compressor_busy;

  // The bench takes every event, so a round end leaving the compressor is the round's take.
  always_comb begin
    for (int p = 0; p < NUM_PATCHES; p++) begin
      round_taken[p] = evt_valid && evt_ready && (evt.kind == EVT_ROUND_END) &&
          (evt.patch == patch_t'(p));
    end
  end

  rk_ingress u_ingress (
      .i_clk            (ingress_clk),
      .i_rst_n          (rst_n),
      .i_syn_tvalid     (syn_tvalid),
      .o_syn_tready     (syn_tready_raw),
      .i_syn_tdata      (syn_tdata),
      .i_syn_tlast      (syn_tlast),
      .i_syn_tuser      (syn_tuser),
      .i_active_cfg     (active_cfg),
      .i_now            (now),
      .i_cfg_change     (cfg_change),
      .i_round_taken    (round_taken & {NUM_PATCHES{en_lat[UNIT_INGRESS_EN]}}),
      .o_patch_idle     (patch_idle),
      .o_basis_taken    (basis_taken),
      .o_passed_ahead   (passed_ahead),
      .o_det_valid      (det_valid),
      .i_det_ready      (det_ready_raw && en_lat[UNIT_COMPRESSOR_EN]),
      .o_det_beat       (det_beat),
      .o_ev_dropped     (ev_dropped),
      .o_ev_outside_bits(ev_outside_bits),
      .o_busy           (ingress_busy)
  );

  rk_defect_compressor u_compressor (
      .i_clk        (compressor_clk),
      .i_rst_n      (rst_n),
      .i_det_valid  (det_valid),
      .o_det_ready  (det_ready_raw),
      .i_det_beat   (det_beat),
      .o_evt_valid  (evt_valid),
      .i_evt_ready  (evt_ready),
      .o_evt        (evt),
      .o_ev_defect_x(ev_defect_x),
      .o_ev_defect_z(ev_defect_z),
      .o_busy       (compressor_busy)
  );

  // LATTICE MASKS
  function automatic bit stab_in_lattice(bit z_type, int d, int pos);
    int i;
    int j;
    i = pos / 8;
    j = 2 * (pos % 8) + ((i + int'(z_type)) % 2);
    if (!z_type) return (i <= d) && (j >= 1) && (j <= d - 1);
    return (i >= 1) && (i <= d - 1) && (j <= d);
  endfunction

  function automatic logic [SYN_DATA_W-1:0] beat_mask(int d, int beat);
    logic [SYN_DATA_W-1:0] mask;
    for (int k = 0; k < SYN_DATA_W; k++) begin
      if (beat < 4) begin
        mask[k] = stab_in_lattice(beat >= 2, d, (beat % 2) * SYN_DATA_W + k);
      end else begin
        mask[k] = (((beat - 4) * SYN_DATA_W + k) / 16 < d) && ((k % 16) < d);
      end
    end
    return mask;
  endfunction

  function automatic int ones(logic [SYN_DATA_W-1:0] bits);
    int count;
    count = 0;
    for (int k = 0; k < SYN_DATA_W; k++) count += int'(bits[k]);
    return count;
  endfunction

  // TEST CONTROL
  int cycle;
  int errors;
  send_packet src_q[$];
  send_packet src_pkt;
  int src_beat;
  int valid_gap_pct;
  int ready_pct;
  bit hold_out;
  bit rst_req_n;
  bit after_reset;
  patch_cfg_t [NUM_PATCHES-1:0] cfg_req;
  logic [NUM_PATCHES-1:0] cfg_change_req;
  logic [NUM_PATCHES-1:0][3:0][SYN_DATA_W-1:0] src_last;
  round_t [NUM_PATCHES-1:0] src_next;

  // A window close that takes a pending configuration, made as the weight unit makes it when the
  // closing round's end is taken
  bit close_armed[NUM_PATCHES];
  round_t close_round[NUM_PATCHES];
  patch_cfg_t close_cfg[NUM_PATCHES];

  // A close that finds two rounds after its own past the round buffer keeps the change pending for
  // the close at the end of a later round, and the ingress flags it in the cycle of the take.
  bit close_late[NUM_PATCHES];
  round_t close_later_round[NUM_PATCHES];
  int late_closes;

  // MODEL STATE
  bit m_open[NUM_PATCHES];
  round_t m_expected[NUM_PATCHES];
  logic [SYN_DATA_W-1:0] m_prev[NUM_PATCHES][4];
  bit m_in_packet;
  patch_t m_pkt_patch;
  round_t m_pkt_round;
  bit m_pkt_final;
  bit m_pkt_enable;
  logic [SYN_DATA_W-1:0] m_pkt_beats[$];
  model_round exp_rounds[$];
  model_round cur_round;
  det_beat_t cur_beats[BEATS_PER_PACKET];
  int cur_beat;
  evt_t exp_evts[$];
  int gap_ends;  // round ends with the gap flag, compared in full
  int exp_drops;
  int dut_drops;
  longint exp_outside;
  longint dut_outside;
  int exp_defect_x;
  int exp_defect_z;
  int dut_defect_x;
  int dut_defect_z;

  // MODEL: START BASIS AND PREPARED REFERENCE
  basis_e m_basis[NUM_PATCHES];  // in force
  bit m_restart_armed[NUM_PATCHES];
  round_t m_restart_round[NUM_PATCHES];
  bit m_ref_keep[NUM_PATCHES];
  logic [NUM_TYPES-1:0] m_ref_types[NUM_PATCHES];
  logic [SYN_DATA_W-1:0] m_ref_flags[NUM_PATCHES][4];
  int dut_taken_patch[$];
  int dut_taken_cycle[$];
  int exp_taken;
  int taken_delay;  // basis pulse cycle minus the reference's TLAST handshake cycle
  int taken_cycle;
  int close_cycle;
  int ref_events;  // erasure events of reference flags alone
  int ref_merged_events;  // erasure events of a flag in both the reference and round 0

  // BASIS PULSE WATCH
  bit watch_on;
  int watch_patch;
  bit watch_takes;  // the watched start takes the basis
  int watch_due;  // cycle L of the watched reference, -1 before its TLAST handshake
  int watch_pulses;

  // FIGURES
  int accepted_packets;
  int det_beats_total;
  int stall_cycles;
  int first_det_cycle;
  int last_det_cycle;
  int min_latency;
  int max_latency;

  function automatic void fail(string msg);
    $display("TEST FAILED at cycle %0d: %s", cycle, msg);
    $fatal(1, "tb_front");
  endfunction

  function automatic void clear_model();
    for (int p = 0; p < NUM_PATCHES; p++) m_open[p] = 1'b0;
    m_in_packet = 1'b0;
    exp_rounds.delete();
    cur_round = null;
    cur_beat  = 0;
    exp_evts.delete();
    gap_ends = 0;
    exp_drops = 0;
    dut_drops = 0;
    exp_outside = 0;
    dut_outside = 0;
    exp_defect_x = 0;
    exp_defect_z = 0;
    dut_defect_x = 0;
    dut_defect_z = 0;
    for (int p = 0; p < NUM_PATCHES; p++) begin
      m_ref_keep[p] = 1'b0;
      m_restart_armed[p] = 1'b0;
      close_armed[p] = 1'b0;
      close_late[p] = 1'b0;
    end
    dut_taken_patch.delete();
    dut_taken_cycle.delete();
  endfunction

  // MODEL: WRITE SIDE
  function automatic void finish_packet();
    model_round r;
    round_t diff;
    bit keep;
    bit first;
    bit gap;
    patch_t p;
    p = m_pkt_patch;
    diff = m_pkt_round - m_expected[p];
    keep = 1'b1;
    first = 1'b0;
    gap = 1'b0;
    if (!m_pkt_enable) keep = 1'b0;
    else if (!m_open[p]) first = 1'b1;
    else if (diff == 0) first = 1'b0;
    else if (diff < 16'h8000) begin
      first = 1'b1;
      gap   = 1'b1;
    end else keep = 1'b0;
    if (m_pkt_beats.size() != BEATS_PER_PACKET) keep = 1'b0;
    if (!keep) begin
      exp_drops++;
      return;
    end
    r = new();
    r.patch = p;
    r.round = m_pkt_round;
    r.first = first;
    r.final_round = m_pkt_final;
    r.gap = gap;
    r.gap_size = gap ? diff : '0;
    r.restart = m_restart_armed[p] && !first && (m_pkt_round == m_restart_round[p]);
    if (r.restart) m_restart_armed[p] = 1'b0;
    r.stamp = now;
    r.dropped = 1'b0;
    r.accept_cycle = cycle;
    for (int b = 0; b < BEATS_PER_PACKET; b++) r.raw[b] = m_pkt_beats[b];
    exp_rounds.push_back(r);
    m_open[p] = !m_pkt_final;
    m_expected[p] = m_pkt_round + 1'b1;
    accepted_packets++;
  endfunction

  function automatic void monitor_syn();
    if (!m_in_packet) begin
      m_in_packet  = 1'b1;
      m_pkt_patch  = syn_tuser[PATCH_W-1:0];
      m_pkt_round  = syn_tuser[PATCH_W+:ROUND_W];
      m_pkt_final  = syn_tuser[SYN_USER_W-1];
      m_pkt_enable = active_cfg[m_pkt_patch].enable;
      m_pkt_beats.delete();
    end
    m_pkt_beats.push_back(syn_tdata);
    if (syn_tlast) begin
      m_in_packet = 1'b0;
      finish_packet();
    end
  endfunction

  // MODEL: READ SIDE AND COMPRESSOR
  // A stream start that the host causes takes the basis in force, and its ingress pulse comes
  // before the reference's first detection beat.
  function automatic void take_basis(model_round r);
    int p;
    int at;
    if (dut_taken_patch.size() == 0)
      fail($sformatf("reference of patch %0d round %0d took no basis", r.patch, r.round));
    p  = dut_taken_patch.pop_front();
    at = dut_taken_cycle.pop_front();
    if (p != int'(r.patch)) fail($sformatf("basis taken for patch %0d, expected %0d", p, r.patch));
    taken_delay = at - r.accept_cycle;
    taken_cycle = at;
    exp_taken++;
    m_basis[r.patch] = BASIS_NONE;
  endfunction

  function automatic void start_round();
    model_round r;
    logic [SYN_DATA_W-1:0] mask;
    logic [SYN_DATA_W-1:0] events;
    logic [NUM_TYPES-1:0] prepared;
    bit reference;
    bit round_zero;
    int d;
    while (exp_rounds.size() != 0 && exp_rounds[0].dropped) void'(exp_rounds.pop_front());
    if (exp_rounds.size() == 0) begin
      cur_round = null;
      return;
    end
    r = exp_rounds.pop_front();
    cur_round = r;
    d = int'(active_cfg[r.patch].distance);
    reference = r.first || r.restart;
    prepared = '0;
    if (reference && !r.gap) begin
      prepared[TYPE_X] = (m_basis[r.patch] == BASIS_X);
      prepared[TYPE_Z] = (m_basis[r.patch] == BASIS_Z);
    end
    if (prepared != '0) take_basis(r);
    round_zero = !reference && m_ref_keep[r.patch];
    for (int b = 0; b < BEATS_PER_PACKET; b++) begin
      mask = beat_mask(d, b);
      events = (b < 4) ? (r.raw[b] ^ m_prev[r.patch][b]) : r.raw[b];
      cur_beats[b].patch = r.patch;
      cur_beats[b].round = r.round;
      cur_beats[b].first = r.first;
      cur_beats[b].final_round = r.final_round;
      cur_beats[b].gap = r.gap;
      cur_beats[b].gap_size = r.gap_size;
      cur_beats[b].stamp = r.stamp;
      cur_beats[b].beat = BEAT_W'(b);
      cur_beats[b].data = r.first ? '0 : (events & mask);
      cur_beats[b].prepared = '0;
      cur_beats[b].ref_data = '0;
      if (reference) begin
        cur_beats[b].prepared = prepared;
      end else if (round_zero && b >= 4) begin
        cur_beats[b].prepared = m_ref_types[r.patch];
        cur_beats[b].ref_data = m_ref_flags[r.patch][b-4] & mask;
      end
      exp_outside += ones(r.raw[b] & ~mask);
    end

    // Previous outcomes hold the lattice in force, and the prepared type's reference is zero
    for (int b = 0; b < 4; b++) begin
      m_prev[r.patch][b] = prepared[b/2] ? '0 : (r.raw[b] & beat_mask(d, b));
    end

    // Reference erasures wait for round 0
    m_ref_keep[r.patch] = reference && (prepared != '0) && !r.final_round;
    if (prepared != '0) begin
      m_ref_types[r.patch] = prepared;
      for (int b = 0; b < 4; b++) m_ref_flags[r.patch][b] = r.raw[b+4] & beat_mask(d, b + 4);
    end
  endfunction

  // Erasures of a flag in the round itself go to both types, those of a reference flag alone to
  // the prepared type. The round end carries the reference's prepared types.
  function automatic void expect_events(det_beat_t beat, logic [NUM_TYPES-1:0] round_prepared);
    evt_t e;
    logic [SYN_DATA_W-1:0] bits;
    e.patch = beat.patch;
    e.round = beat.round;
    e.first = beat.first;
    e.final_round = beat.final_round;
    e.gap = beat.gap;
    e.gap_size = beat.gap_size;
    e.stamp = beat.stamp;
    e.prepared = '0;
    bits = beat.data | ((beat.beat >= 4) ? beat.ref_data : '0);
    for (int k = 0; k < SYN_DATA_W; k++) begin
      if (bits[k]) begin
        if (beat.beat >= 4) begin
          e.kind  = EVT_ERASURE;
          e.index = QUBIT_W'((int'(beat.beat) - 4) * SYN_DATA_W + k);
          e.types = beat.data[k] ? 2'b11 : beat.prepared;
          if (beat.ref_data[k]) begin
            if (beat.data[k]) ref_merged_events++;
            else ref_events++;
          end
        end else begin
          e.kind  = (beat.beat >= 2) ? EVT_DEFECT_Z : EVT_DEFECT_X;
          e.index = QUBIT_W'((int'(beat.beat) % 2) * SYN_DATA_W + k);
          e.types = '0;
        end
        exp_evts.push_back(e);
      end
    end
    if (beat.beat == BEAT_W'(BEATS_PER_PACKET - 1)) begin
      e.kind = EVT_ROUND_END;
      e.index = '0;
      e.types = '0;
      e.prepared = round_prepared;
      exp_evts.push_back(e);
    end
  endfunction

  function automatic void monitor_det();
    int latency;
    if (cur_beat == 0) begin
      start_round();
      if (cur_round == null) fail("detection beat with no round expected");
      latency = cycle - cur_round.accept_cycle;
      if (latency < min_latency) min_latency = latency;
      if (latency > max_latency) max_latency = latency;
    end
    if (det_beat !== cur_beats[cur_beat]) begin
      $display("  got  %p", det_beat);
      $display("  want %p", cur_beats[cur_beat]);
      fail("detection beat mismatch");
    end
    expect_events(cur_beats[cur_beat], cur_beats[0].prepared);
    det_beats_total++;
    if (first_det_cycle < 0) first_det_cycle = cycle;
    last_det_cycle = cycle;
    cur_beat = (cur_beat + 1) % BEATS_PER_PACKET;
    if (cur_beat == 0) cur_round = null;
  endfunction

  function automatic void monitor_evt();
    evt_t want;
    if (exp_evts.size() == 0) fail("event with none expected");
    want = exp_evts.pop_front();
    if (evt !== want) begin
      $display("  got  %p", evt);
      $display("  want %p", want);
      fail("event mismatch");
    end
    if (want.kind == EVT_DEFECT_X) exp_defect_x++;
    if (want.kind == EVT_DEFECT_Z) exp_defect_z++;
    if (want.kind == EVT_ROUND_END && want.gap) gap_ends++;
  endfunction

  // The weight unit clears the basis in force in the cycle after the pulse
  function automatic void monitor_basis();
    if (!en_lat[UNIT_INGRESS_EN]) begin
      if (basis_taken != '0) fail("basis pulse while the ingress is gated");
      return;
    end
    if ($countones(basis_taken) > 1) fail("basis taken for two patches at once");
    for (int p = 0; p < NUM_PATCHES; p++) begin
      if (basis_taken[p]) begin
        dut_taken_patch.push_back(p);
        dut_taken_cycle.push_back(cycle);
        cfg_req[p].basis = BASIS_NONE;
      end
    end
  endfunction

  // A watched start pulses for its own patch alone, in cycle L of its reference, and nothing else
  // pulses while it is watched. The reference finds the round buffer empty and the compressor
  // idle, so L is the cycle after its TLAST handshake.
  function automatic void watch_basis(bit syn_fire);
    logic [NUM_PATCHES-1:0] want;
    if (!watch_on) return;
    want = '0;
    if (cycle == watch_due) want[watch_patch] = 1'b1;
    if (basis_taken !== want)
      fail($sformatf(
           "basis pulse %b, expected %b (start on patch %0d, cycle L %0d)",
           basis_taken,
           want,
           watch_patch,
           watch_due
           ));
    if (cycle == watch_due) watch_pulses++;
    if (watch_takes && watch_due < 0 && syn_fire && syn_tlast &&
        (syn_tuser[PATCH_W-1:0] == patch_t'(watch_patch)))
      watch_due = cycle + 1;
  endfunction

  function automatic void close_window();
    int p;
    if (evt.kind != EVT_ROUND_END) return;
    p = int'(evt.patch);
    if (!close_armed[p] || (evt.round != close_round[p])) return;
    if (passed_ahead[p] !== close_late[p])
      fail($sformatf(
           "patch %0d: rounds-ahead flag %b at the close of round %0d, expected %b",
           p,
           passed_ahead[p],
           evt.round,
           close_late[p]
           ));
    if (close_late[p]) begin
      close_late[p]  = 1'b0;
      close_round[p] = close_later_round[p];
      late_closes++;
      return;
    end
    close_armed[p] = 1'b0;
    close_cycle = cycle;
    cfg_req[p] = close_cfg[p];
    cfg_change_req[p] = 1'b0;
    m_basis[p] = close_cfg[p].basis;
  endfunction

  // Idle may only be reported when the model holds nothing of the patch
  function automatic void check_idle(bit syn_fire);
    for (int p = 0; p < NUM_PATCHES; p++) begin
      bit busy;
      busy = m_open[p] || (m_in_packet && (m_pkt_patch == patch_t'(p)));
      busy = busy || ((cur_round != null) && (cur_round.patch == patch_t'(p)));
      busy = busy || (syn_fire && !m_in_packet && (syn_tuser[PATCH_W-1:0] == patch_t'(p)));
      foreach (exp_rounds[k]) begin
        if (!exp_rounds[k].dropped && (exp_rounds[k].patch == patch_t'(p))) busy = 1'b1;
      end
      if (patch_idle[p] && busy) fail($sformatf("patch %0d idle while it holds work", p));
    end
  endfunction

  // SAMPLE AT THE FALLING EDGE
  bit syn_fired;

  always @(negedge clk) begin
    bit syn_fire;
    bit det_fire;
    bit evt_fire;
    cycle++;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog");
    en_lat = en_next | {2{!rst_n}};
    en_next = {compressor_busy || det_valid, ingress_busy || syn_tvalid} | {2{!rst_n}};
    syn_fire = syn_tvalid && syn_tready_raw && en_lat[UNIT_INGRESS_EN] && rst_n;
    det_fire = det_valid && det_ready_raw && en_lat[UNIT_COMPRESSOR_EN] && rst_n;
    evt_fire = evt_valid && evt_ready && rst_n;
    syn_fired = syn_fire;
    if (!rst_n) begin
      clear_model();
    end else begin
      if (after_reset && syn_tvalid && !syn_fire) fail("no TREADY in the first cycle after reset");
      after_reset = 1'b0;
      if (syn_tvalid && !syn_fire) stall_cycles++;
      check_idle(syn_fire);
      if (syn_fire) monitor_syn();
      watch_basis(syn_fire);
      monitor_basis();
      if (det_fire) monitor_det();
      if (evt_fire) monitor_evt();
      if (evt_fire) close_window();
      if (ev_dropped && en_lat[UNIT_INGRESS_EN]) dut_drops++;
      if (en_lat[UNIT_INGRESS_EN]) dut_outside += longint'(ev_outside_bits);
      else if (ev_outside_bits != '0) fail("outside-bit count while the ingress is gated");
      if (ev_defect_x && en_lat[UNIT_COMPRESSOR_EN]) dut_defect_x++;
      if (ev_defect_z && en_lat[UNIT_COMPRESSOR_EN]) dut_defect_z++;
    end
  end

  // DRIVE AFTER THE RISING EDGE
  always @(posedge clk) begin
    #1;
    now = now + 1'b1;
    active_cfg = cfg_req;
    cfg_change = cfg_change_req;
    if (!rst_req_n) begin
      if (rst_n) src_pkt = null;
      rst_n = 1'b0;
      syn_tvalid = 1'b0;
    end else begin
      if (!rst_n) after_reset = 1'b1;
      rst_n = 1'b1;
      if (syn_fired) begin
        syn_tvalid = 1'b0;
        src_beat++;
        if (src_beat == src_pkt.beats.size()) src_pkt = null;
      end
      if (!syn_tvalid) begin
        if (src_pkt == null && src_q.size() != 0) begin
          src_pkt  = src_q.pop_front();
          src_beat = 0;
        end
        if (src_pkt != null && (after_reset || $urandom_range(99) >= valid_gap_pct)) begin
          syn_tvalid = 1'b1;
          syn_tdata  = src_pkt.beats[src_beat];
          syn_tlast  = (src_beat == src_pkt.beats.size() - 1);
          syn_tuser  = {src_pkt.final_round, src_pkt.round, src_pkt.patch};
        end else begin
          syn_tdata = {$urandom(), $urandom()};
          syn_tlast = 1'($urandom());
          syn_tuser = SYN_USER_W'($urandom());
        end
      end
    end
    syn_fired = 1'b0;
    evt_ready = !hold_out && ($urandom_range(99) < ready_pct);
  end

  // STIMULUS
  function automatic logic [SYN_DATA_W-1:0] sparse_bits(int level);
    logic [SYN_DATA_W-1:0] bits;
    bits = {$urandom(), $urandom()};
    for (int k = 0; k < level; k++) bits &= {$urandom(), $urandom()};
    return bits;
  endfunction

  function automatic send_packet make_packet(int p, round_t round, bit final_round, int length);
    send_packet pkt;
    pkt = new();
    pkt.patch = patch_t'(p);
    pkt.round = round;
    pkt.final_round = final_round;
    for (int b = 0; b < length; b++) begin
      logic [SYN_DATA_W-1:0] data;
      if (b < 4) begin
        data = src_last[p][b] ^ sparse_bits(3 + $urandom_range(2));
        src_last[p][b] = data;
      end else begin
        data = sparse_bits(4);
      end
      pkt.beats.push_back(data);
    end
    return pkt;
  endfunction

  task automatic send_round(int p, bit final_round = 1'b0);
    src_q.push_back(make_packet(p, src_next[p], final_round, BEATS_PER_PACKET));
    src_next[p] = src_next[p] + 1'b1;
  endtask

  task automatic send_raw(int p, round_t round, int length, bit final_round = 1'b0);
    src_q.push_back(make_packet(p, round, final_round, length));
  endtask

  task automatic step(int n = 1);
    repeat (n) begin
      @(posedge clk);
      #3;
    end
  endtask

  task automatic wait_quiet();
    int quiet;
    int waited;
    quiet  = 0;
    waited = 0;
    while (quiet < 8) begin
      step();
      waited++;
      if (waited > DRAIN_LIMIT) fail("drain timeout");
      if (src_q.size() == 0 && src_pkt == null && !syn_tvalid && !ingress_busy &&
          !compressor_busy && !det_valid && !evt_valid)
        quiet++;
      else quiet = 0;
    end
  endtask

  task automatic check_phase(string name);
    wait_quiet();
    while (exp_rounds.size() != 0 && exp_rounds[0].dropped) void'(exp_rounds.pop_front());
    if (exp_rounds.size() != 0)
      fail($sformatf("%s: %0d rounds never came out", name, exp_rounds.size()));
    if (cur_round != null || cur_beat != 0) fail($sformatf("%s: round cut short", name));
    if (exp_evts.size() != 0) fail($sformatf("%s: %0d events missing", name, exp_evts.size()));
    if (dut_taken_patch.size() != 0)
      fail($sformatf("%s: basis taken for patch %0d by no start", name, dut_taken_patch[0]));
    if (exp_drops != dut_drops)
      fail($sformatf("%s: dropped %0d, expected %0d", name, dut_drops, exp_drops));
    if (exp_outside != dut_outside)
      fail($sformatf("%s: outside bits %0d, expected %0d", name, dut_outside, exp_outside));
    if (exp_defect_x != dut_defect_x || exp_defect_z != dut_defect_z)
      fail($sformatf(
           "%s: defect pulses %0d/%0d, expected %0d/%0d",
           name,
           dut_defect_x,
           dut_defect_z,
           exp_defect_x,
           exp_defect_z
           ));
    for (int p = 0; p < NUM_PATCHES; p++) begin
      if (patch_idle[p] != !m_open[p]) fail($sformatf("%s: patch %0d idle flag wrong", name, p));
    end
    $display("%s: ok (drops %0d, gap rounds %0d, outside bits %0d, defects %0d/%0d)", name,
             dut_drops, gap_ends, dut_outside, dut_defect_x, dut_defect_z);
  endtask

  task automatic set_enable(int p, bit enable);
    cfg_req[p].enable = enable;
    if (!enable) begin
      m_open[p] = 1'b0;
      m_ref_keep[p] = 1'b0;
      foreach (exp_rounds[k]) begin
        if (exp_rounds[k].patch == patch_t'(p) && !exp_rounds[k].dropped) begin
          exp_rounds[k].dropped = 1'b1;
          exp_drops++;
        end
      end
    end
  endtask

  task automatic do_reset(int cycles);
    rst_req_n = 1'b0;
    step(cycles);
    rst_req_n = 1'b1;
    step();
  endtask

  // Round whose beat 0 holds at least three events, so the compressor stalls on it
  task automatic send_stalling_round(int p);
    send_packet pkt;
    logic [SYN_DATA_W-1:0] mask;
    int flips;
    pkt = make_packet(p, src_next[p], 1'b0, BEATS_PER_PACKET);
    mask = beat_mask(int'(cfg_req[p].distance), 0);
    pkt.beats[0] = m_prev[p][0];
    flips = 0;
    for (int k = 0; k < SYN_DATA_W && flips < 3; k++) begin
      if (mask[k]) begin
        pkt.beats[0][k] = !pkt.beats[0][k];
        flips++;
      end
    end
    src_last[p][0] = pkt.beats[0];
    src_q.push_back(pkt);
    src_next[p] = src_next[p] + 1'b1;
  endtask

  // Repeats the last outcomes without erasures, which leaves the compressor only the round end
  task automatic send_quiet_round(int p);
    send_packet pkt;
    pkt = new();
    pkt.patch = patch_t'(p);
    pkt.round = src_next[p];
    pkt.final_round = 1'b0;
    for (int b = 0; b < BEATS_PER_PACKET; b++) pkt.beats.push_back((b < 4) ? src_last[p][b] : '0);
    src_q.push_back(pkt);
    src_next[p] = src_next[p] + 1'b1;
  endtask

  // Round with the given outcomes and no erasures
  task automatic send_outcomes(int p, logic [3:0][SYN_DATA_W-1:0] outcomes, bit final_round = 1'b0);
    send_packet pkt;
    pkt = new();
    pkt.patch = patch_t'(p);
    pkt.round = src_next[p];
    pkt.final_round = final_round;
    for (int b = 0; b < BEATS_PER_PACKET; b++) pkt.beats.push_back((b < 4) ? outcomes[b] : '0);
    src_last[p] = outcomes;
    src_q.push_back(pkt);
    src_next[p] = src_next[p] + 1'b1;
  endtask

  task automatic arm_basis(int p, basis_e basis);
    cfg_req[p].basis = basis;
    m_basis[p] = basis;
    step(2);
  endtask

  // Reference with dense erasure flags, and a round 0 whose flags partly repeat them
  logic [3:0][SYN_DATA_W-1:0] last_reference_flags;

  task automatic send_prepared_reference(int p, bit final_round = 1'b0);
    send_packet pkt;
    pkt = make_packet(p, src_next[p], final_round, BEATS_PER_PACKET);
    for (int b = 0; b < 4; b++) begin
      pkt.beats[b+4] = sparse_bits(2);
      last_reference_flags[b] = pkt.beats[b+4];
    end
    src_q.push_back(pkt);
    src_next[p] = src_next[p] + 1'b1;
  endtask

  task automatic send_round_zero(int p);
    send_packet pkt;
    pkt = make_packet(p, src_next[p], 1'b0, BEATS_PER_PACKET);
    for (int b = 0; b < 4; b++) begin
      pkt.beats[b+4] = (last_reference_flags[b] & sparse_bits(0)) | sparse_bits(4);
    end
    src_q.push_back(pkt);
    src_next[p] = src_next[p] + 1'b1;
  endtask

  task automatic start_watch(int p, bit takes);
    watch_patch = p;
    watch_takes = takes;
    watch_due = -1;
    watch_pulses = 0;
    watch_on = 1'b1;
  endtask

  task automatic stop_watch(string name);
    watch_on = 1'b0;
    if (watch_takes && watch_due < 0) fail($sformatf("%s: reference never seen", name));
    if (watch_pulses != int'(watch_takes))
      fail($sformatf("%s: %0d basis pulses, expected %0d", name, watch_pulses, watch_takes));
  endtask

  // Prepared start after a final round or an enable, then a gap start with the basis armed again
  task automatic watched_starts(int p, basis_e basis, bit after_enable);
    string name;
    name = $sformatf("patch %0d basis %s after a final round", p, basis.name());
    if (after_enable) name = $sformatf("patch %0d basis %s after an enable", p, basis.name());
    if (after_enable) begin
      set_enable(p, 1'b0);
      step(4);
      arm_basis(p, basis);
      set_enable(p, 1'b1);
      step(2);
    end else begin
      send_round(p, 1'b1);
      check_phase($sformatf("%s: final round", name));
      arm_basis(p, basis);
    end
    start_watch(p, 1'b1);
    send_prepared_reference(p);
    send_round_zero(p);
    send_round(p);
    check_phase($sformatf("%s: pulse in cycle L", name));
    stop_watch(name);

    arm_basis(p, basis);
    start_watch(p, 1'b0);
    src_next[p] = src_next[p] + round_t'($urandom_range(1, 200));
    send_round(p);
    send_round(p);
    check_phase($sformatf("%s: gap start", name));
    stop_watch($sformatf("%s: gap start", name));
    if (cfg_req[p].basis != basis) fail($sformatf("%s: a gap start took the basis", name));
    arm_basis(p, BASIS_NONE);
  endtask

  // Close of the window that ends with the patch's next round, taking a pending configuration
  task automatic pend_config(int p, patch_cfg_t cfg, round_t closing, bit late = 1'b0,
                             round_t later = '0);
    cfg_change_req[p] = 1'b1;
    close_cfg[p] = cfg;
    close_round[p] = closing;
    close_armed[p] = 1'b1;
    close_late[p] = late;
    close_later_round[p] = later;
    step(2);
  endtask

  task automatic random_traffic(int rounds, bit with_errors);
    repeat (rounds) begin
      int p;
      int pick;
      p = $urandom_range(NUM_PATCHES - 1);
      pick = $urandom_range(99);
      if (!with_errors || pick < 80) send_round(p);
      else if (pick < 83) send_round(p, 1'b1);
      else if (pick < 86) begin
        src_next[p] = src_next[p] + round_t'($urandom_range(1, 40));
        send_round(p);
      end else if (pick < 90) send_raw(p, src_next[p] - round_t'($urandom_range(1, 3)), 8);
      else if (pick < 95) send_raw(p, src_next[p], $urandom_range(1, 7));
      else send_raw(p, src_next[p], $urandom_range(9, 12));
    end
  endtask

  initial begin
    int distances[NUM_PATCHES];
    int seed;
    seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    distances = '{3, 5, 15, 7};
    for (int p = 0; p < NUM_PATCHES; p++) begin
      cfg_req[p] = '0;
      cfg_req[p].enable = 1'b1;
      cfg_req[p].distance = dist_t'(distances[p]);
      m_basis[p] = BASIS_NONE;
      src_next[p] = round_t'($urandom());
      for (int b = 0; b < 4; b++) src_last[p][b] = {$urandom(), $urandom()};
    end
    active_cfg = cfg_req;
    cfg_change_req = '0;
    cfg_change = '0;
    now = '0;
    cycle = 0;
    en_next = '1;
    en_lat = '1;
    rst_req_n = 1'b0;
    rst_n = 1'b0;
    syn_tvalid = 1'b0;
    syn_tdata = '0;
    syn_tlast = 1'b0;
    syn_tuser = '0;
    evt_ready = 1'b0;
    hold_out = 1'b0;
    valid_gap_pct = 30;
    ready_pct = 70;
    first_det_cycle = -1;
    min_latency = 1 << 30;
    max_latency = 0;
    clear_model();

    // Reset, with a packet waiting for the first cycle after it
    send_round(0);
    step(6);
    do_reset(1);
    check_phase("reset and first access");

    // Normal rounds, four patches interleaved
    random_traffic(160, 1'b0);
    check_phase("four patches interleaved");

    // Final round, then a new stream
    send_round(1, 1'b1);
    src_next[1] = src_next[1] + 16'd1000;
    send_round(1);
    send_round(1);
    check_phase("final then new stream");

    // Gaps, including the largest one
    begin
      int gaps_before;
      gaps_before = gap_ends;
      src_next[2] = src_next[2] + 16'd3;
      send_round(2);
      send_round(2);
      src_next[2] = src_next[2] + 16'h7fff;
      send_round(2);
      send_round(2);
      check_phase("gap");
      if (gap_ends - gaps_before != 2)
        fail($sformatf("gap: %0d gap rounds came out, expected 2", gap_ends - gaps_before));
    end

    // Late and duplicate rounds
    send_raw(3, src_next[3] - 1'b1, 8);
    send_raw(3, src_next[3] - 16'd5, 8);
    send_raw(3, src_next[3] + 16'h8000, 8);
    send_raw(3, src_next[3] + 16'h7fff + 16'd2, 8);
    send_round(3);
    check_phase("late and duplicate");

    // Short and long packets change nothing
    for (int length = 1; length <= 12; length++) begin
      if (length != 8) send_raw(0, src_next[0], length);
    end
    send_raw(1, src_next[1], 3, 1'b1);
    send_raw(1, src_next[1], 10, 1'b1);
    send_round(0);
    send_round(1);
    check_phase("short and long packets");

    // Disabled patch
    set_enable(2, 1'b0);
    step(4);
    send_round(2);
    send_round(2);
    send_round(0);
    check_phase("disabled patch");
    set_enable(2, 1'b1);
    step(2);
    send_round(2);
    send_round(2);
    check_phase("enabled again");

    // Disable and enable while the ingress sleeps
    set_enable(1, 1'b0);
    step(10);
    set_enable(1, 1'b1);
    step(2);
    send_round(1);
    send_round(1);
    check_phase("disabled and enabled while idle");

    // Disable while rounds of the patch wait behind a stalled one, with write-side drops meeting
    // the read-side ones
    hold_out = 1'b1;
    send_stalling_round(0);
    repeat (5) send_round(3);
    step(120);
    set_enable(3, 1'b0);
    step(20);
    valid_gap_pct = 0;
    repeat (24) send_raw(1, src_next[1], 1);
    step(1);
    hold_out = 1'b0;
    check_phase("disabled at read time");
    valid_gap_pct = 30;
    set_enable(3, 1'b1);
    step(2);
    send_round(3);
    send_round(3);
    check_phase("enabled after read-time drop");

    // Disable and enable again while held: the old stream stays dropped
    hold_out = 1'b1;
    send_stalling_round(0);
    send_round(3);
    send_round(3);
    step(120);
    set_enable(3, 1'b0);
    step(20);
    set_enable(3, 1'b1);
    step(20);
    hold_out = 1'b0;
    check_phase("disabled and enabled while held");
    send_round(3);
    send_round(3);
    check_phase("new stream after re-enable");

    // Round buffer full
    begin
      int accepted_before;
      int stalls_before;
      hold_out = 1'b1;
      valid_gap_pct = 0;
      accepted_before = accepted_packets;
      stalls_before = stall_cycles;
      send_stalling_round(0);
      random_traffic(31, 1'b0);
      step(600);
      $display("buffer full: %0d packets taken while the output was held, %0d stall cycles",
               accepted_packets - accepted_before, stall_cycles - stalls_before);
      if (stall_cycles - stalls_before < 300) fail("no backpressure with the output held");
      if (accepted_packets - accepted_before < 16) fail("round buffer holds fewer than 16 rounds");
      hold_out = 1'b0;
      valid_gap_pct = 30;
      check_phase("round buffer full");
    end

    // A change to a larger distance after rounds with bits only the new lattice has. Those bits
    // are ignored at d = 3, so the new reference at d = 5 is taken against zero there.
    begin
      patch_cfg_t cfg;
      logic [3:0][SYN_DATA_W-1:0] new_plaquettes;
      int defect_x_before;
      int defect_z_before;
      longint outside_before;
      int outside_bits;
      send_round(0, 1'b1);
      check_phase("final round before the growing change");
      arm_basis(0, BASIS_NONE);
      cfg_req[0].distance = dist_t'(3);
      step(2);
      for (int b = 0; b < 4; b++) new_plaquettes[b] = beat_mask(5, b) & ~beat_mask(3, b);
      defect_x_before = dut_defect_x;
      defect_z_before = dut_defect_z;
      outside_before = dut_outside;
      src_next[0] = 16'd10;
      send_outcomes(0, '0);
      repeat (5) send_outcomes(0, new_plaquettes);
      cfg = cfg_req[0];
      cfg.distance = dist_t'(5);
      pend_config(0, cfg, src_next[0]);
      m_restart_round[0] = src_next[0] + 1'b1;
      m_restart_armed[0] = 1'b1;
      send_outcomes(0, new_plaquettes);
      send_outcomes(0, '0);
      send_outcomes(0, '0, 1'b1);
      check_phase("reference after a change to a larger distance");
      if (close_armed[0] || m_restart_armed[0]) fail("growing distance change never closed");
      if (dut_defect_x != defect_x_before || dut_defect_z != defect_z_before)
        fail($sformatf(
             "growing distance change: %0d/%0d defects, expected 0/0",
             dut_defect_x - defect_x_before,
             dut_defect_z - defect_z_before
             ));
      outside_bits = int'(dut_outside - outside_before);
      if (outside_bits != 6 * 16)
        fail($sformatf("growing distance change: %0d outside bits, expected 96", outside_bits));
    end

    // Outside-lattice bits at other distances
    for (int pass = 0; pass < 2; pass++) begin
      int more[NUM_PATCHES];
      more = (pass == 0) ? '{15, 3, 5, 9} : '{11, 13, 3, 5};
      for (int p = 0; p < NUM_PATCHES; p++) cfg_req[p].distance = dist_t'(more[p]);
      step(2);
      random_traffic(60, 1'b0);
      check_phase($sformatf("distances pass %0d", pass));
    end

    // Back to back at full rate
    begin
      int beats_before;
      ready_pct = 100;
      valid_gap_pct = 0;
      beats_before = det_beats_total;
      first_det_cycle = -1;
      min_latency = 1 << 30;
      max_latency = 0;
      for (int r = 0; r < 64; r++) send_quiet_round(r % NUM_PATCHES);
      wait_quiet();
      $display("back to back: %0d beats in %0d cycles, TLAST to first beat %0d..%0d cycles",
               det_beats_total - beats_before, last_det_cycle - first_det_cycle + 1, min_latency,
               max_latency);
      if (last_det_cycle - first_det_cycle + 1 > (det_beats_total - beats_before) * 9 / 8 + 4)
        fail("back-to-back rounds do not stream at one beat per cycle");
      check_phase("back to back");
      ready_pct = 70;
      valid_gap_pct = 30;
    end

    // Basis pulse per patch
    for (int pass = 0; pass < 2; pass++) begin
      for (int p = 0; p < NUM_PATCHES; p++) begin
        watched_starts(p, (pass == 0) ? BASIS_X : BASIS_Z, 1'((p + pass) % 2));
      end
    end
    $display("basis pulse: %0d starts pulsed in cycle L for their own patch, %0d gap starts none",
             2 * NUM_PATCHES, 2 * NUM_PATCHES);

    // Prepared starts
    begin
      patch_cfg_t cfg;
      exp_taken = 0;
      ref_events = 0;
      ref_merged_events = 0;

      // Basis X after a final round, the reference finding the round buffer empty
      send_round(0, 1'b1);
      check_phase("final round before basis X");
      arm_basis(0, BASIS_X);
      taken_delay = -1;
      send_prepared_reference(0);
      check_phase("prepared reference X");
      $display("basis taken %0d cycles after the reference's TLAST handshake", taken_delay);
      if (taken_delay != 1) fail("basis not taken in the cycle after the reference's TLAST");
      send_round_zero(0);
      send_round(0);
      check_phase("round 0 after basis X");

      // Basis Z on the first packet after an enable
      set_enable(1, 1'b0);
      step(4);
      arm_basis(1, BASIS_Z);
      set_enable(1, 1'b1);
      step(2);
      send_prepared_reference(1);
      send_round_zero(1);
      send_round(1);
      check_phase("prepared reference Z after an enable");

      // A start after a gap takes no basis and leaves it armed
      arm_basis(2, BASIS_Z);
      src_next[2] = src_next[2] + 16'd4;
      send_round(2);
      send_round(2);
      check_phase("gap start with a basis armed");
      if (cfg_req[2].basis != BASIS_Z) fail("a gap start took the basis");
      send_round(2, 1'b1);
      send_prepared_reference(2);
      send_round_zero(2);
      check_phase("basis Z taken after a final round");

      // Reference erasures dropped by a gap before round 0
      send_round(3, 1'b1);
      arm_basis(3, BASIS_X);
      send_prepared_reference(3);
      src_next[3] = src_next[3] + 16'd2;
      send_round_zero(3);
      send_round(3);
      check_phase("reference erasures dropped by a gap");

      // and by the reference's own final flag
      arm_basis(0, BASIS_Z);
      send_round(0, 1'b1);
      send_prepared_reference(0, 1'b1);
      send_round_zero(0);
      send_round(0);
      check_phase("reference erasures dropped by a final reference");

      // A distance change closes the stream, and the round it held is the new reference
      cfg = cfg_req[3];
      cfg.distance = dist_t'(9);
      cfg.basis = BASIS_Z;
      pend_config(3, cfg, src_next[3]);
      m_restart_round[3] = src_next[3] + 1'b1;
      m_restart_armed[3] = 1'b1;
      send_round(3);
      send_prepared_reference(3);
      send_round_zero(3);
      send_round(3);
      check_phase("held reference after a distance change");
      if (close_armed[3] || m_restart_armed[3]) fail("distance change never closed");
      $display("held reference: basis taken %0d cycles after the previous round's take",
               taken_cycle - close_cycle);
      if (taken_cycle - close_cycle != 1)
        fail("held reference not judged in the cycle after the take");

      // A distance change too late to hold the next round: that round is the reference and was
      // judged before the basis came into force, which stays armed for the next start
      hold_out = 1'b1;
      send_quiet_round(3);
      send_quiet_round(3);
      step(80);
      if (exp_rounds.size() != 0 || cur_round != null)
        fail("rounds held before the detection port");
      cfg = cfg_req[3];
      cfg.distance = dist_t'(5);
      cfg.basis = BASIS_X;
      pend_config(3, cfg, src_next[3] - 16'd2);
      hold_out = 1'b0;
      send_round(3);
      send_round(3);
      check_phase("distance change after the next round left");
      if (cfg_req[3].basis != BASIS_X) fail("basis taken without a start");
      send_round(3, 1'b1);
      send_prepared_reference(3);
      send_round_zero(3);
      check_phase("basis X taken after a late distance change");

      // A basis write alone holds rounds until its close and starts nothing
      cfg = cfg_req[2];
      cfg.basis = BASIS_X;
      pend_config(2, cfg, src_next[2]);
      repeat (3) send_round(2);
      check_phase("basis write pending at a close");
      if (close_armed[2] || cfg_req[2].basis != BASIS_X) fail("basis write not held to its close");
      send_round(2, 1'b1);
      send_prepared_reference(2);
      send_round_zero(2);
      check_phase("basis X taken after a close without a flush");

      $display("prepared starts: %0d bases taken, %0d reference erasures alone, %0d merged",
               exp_taken, ref_events, ref_merged_events);
      if (exp_taken != 8) fail($sformatf("%0d bases taken, expected 8", exp_taken));
      if (ref_events == 0 || ref_merged_events == 0) fail("reference erasures not exercised");
    end

    // A distance change that meets its close with two later rounds past the round buffer stays
    // pending. Those rounds are plain rounds at the old distance, the next round waits for them,
    // and the close at its end takes the change, so the round after it is the new reference.
    begin
      patch_cfg_t cfg;
      late_closes = 0;
      hold_out = 1'b1;
      repeat (3) send_quiet_round(3);
      step(80);
      if (exp_rounds.size() != 0 || cur_round != null)
        fail("rounds held before the detection port");
      cfg = cfg_req[3];
      cfg.distance = dist_t'(3);
      pend_config(3, cfg, src_next[3] - 16'd3, 1'b1, src_next[3]);
      m_restart_round[3] = src_next[3] + 1'b1;
      m_restart_armed[3] = 1'b1;
      hold_out = 1'b0;
      repeat (4) send_round(3);
      check_phase("distance change with two rounds past");
      if (late_closes != 1) fail("distance change taken with two rounds past");
      if (close_armed[3] || m_restart_armed[3]) fail("late distance change never closed");
      if (cfg_req[3].distance != dist_t'(3)) fail("late distance change not in force");

      // Exactly one round past: the close takes the change, and that round is the reference
      hold_out = 1'b1;
      repeat (2) send_quiet_round(3);
      step(80);
      if (exp_rounds.size() != 0 || cur_round != null)
        fail("rounds held before the detection port");
      cfg = cfg_req[3];
      cfg.distance = dist_t'(11);
      pend_config(3, cfg, src_next[3] - 16'd2);
      hold_out = 1'b0;
      repeat (3) send_round(3);
      check_phase("distance change with one round past");
      if (close_armed[3] || cfg_req[3].distance != dist_t'(11))
        fail("distance change with one round past not taken");
    end

    // Reset in mid-traffic, then random traffic with errors
    for (int pass = 0; pass < 6; pass++) begin
      random_traffic(40, 1'b1);
      step($urandom_range(20, 400));
      do_reset($urandom_range(4, 8));
      check_phase($sformatf("reset in traffic %0d", pass));
    end
    random_traffic(400, 1'b1);
    check_phase("random with errors");

    $display("TEST PASSED (%0d packets accepted, %0d detection beats, %0d cycles)",
             accepted_packets, det_beats_total, cycle);
    $finish;
  end

endmodule
