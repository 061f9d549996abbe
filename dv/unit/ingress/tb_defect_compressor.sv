module tb_defect_compressor;
  import rk_pkg::*;

  localparam int CLK_HALF = 5;
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int DRAIN_LIMIT = 50_000;
  localparam int SEED = 11;

  // CLOCK AND DUT
  logic clk;
  logic rst_n;
  logic det_valid;
  logic det_ready;
  det_beat_t det_beat;
  logic evt_valid;
  logic evt_ready;
  evt_t evt;
  logic ev_defect_x;
  logic ev_defect_z;
  logic busy;

  initial begin
    clk = 1'b0;
    forever #CLK_HALF clk = ~clk;
  end

  rk_defect_compressor u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_det_valid  (det_valid),
      .o_det_ready  (det_ready),
      .i_det_beat   (det_beat),
      .o_evt_valid  (evt_valid),
      .i_evt_ready  (evt_ready),
      .o_evt        (evt),
      .o_ev_defect_x(ev_defect_x),
      .o_ev_defect_z(ev_defect_z),
      .o_busy       (busy)
  );

  // TEST CONTROL
  int cycle;
  det_beat_t src_q[$];
  bit src_active;
  int valid_gap_pct;
  int ready_pct;
  bit rst_req_n;
  bit after_reset;
  bit det_fired;
  round_t next_round;

  // MODEL
  evt_t exp_evts[$];
  int exp_defect_x;
  int exp_defect_z;
  int dut_defect_x;
  int dut_defect_z;
  int beats_in;
  int events_out;
  int first_in_cycle;
  int last_out_cycle;
  logic [NUM_TYPES-1:0] round_prepared;  // beat 0 of the round in progress
  int ref_alone;
  int ref_merged;
  int last_beat_cycle;
  int round_end_cycle;

  function automatic void fail(string msg);
    $display("TEST FAILED at cycle %0d: %s", cycle, msg);
    $fatal(1, "tb_defect_compressor");
  endfunction

  function automatic void clear_model();
    exp_evts.delete();
    exp_defect_x = 0;
    exp_defect_z = 0;
    dut_defect_x = 0;
    dut_defect_z = 0;
  endfunction

  // Erasures come from the round's flags and a prepared reference's, ascending, and a flag of the
  // reference alone goes to the prepared type only. The round end carries beat 0's prepared types.
  function automatic void expect_beat(det_beat_t beat);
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
    if (beat.beat == 3'd0) round_prepared = beat.prepared;
    bits = beat.data | ((beat.beat >= 4) ? beat.ref_data : '0);
    for (int k = 0; k < SYN_DATA_W; k++) begin
      if (bits[k]) begin
        case (int'(beat.beat))
          0, 1: e.kind = EVT_DEFECT_X;
          2, 3: e.kind = EVT_DEFECT_Z;
          default: e.kind = EVT_ERASURE;
        endcase
        if (beat.beat >= 4) e.index = QUBIT_W'((int'(beat.beat) - 4) * 64 + k);
        else e.index = QUBIT_W'((int'(beat.beat) % 2) * 64 + k);
        e.types = '0;
        if (beat.beat >= 4) begin
          e.types = beat.data[k] ? 2'b11 : beat.prepared;
          if (beat.ref_data[k] && beat.data[k]) ref_merged++;
          if (beat.ref_data[k] && !beat.data[k]) ref_alone++;
        end
        exp_evts.push_back(e);
      end
    end
    if (beat.beat == 3'd7) begin
      e.kind = EVT_ROUND_END;
      e.index = '0;
      e.types = '0;
      e.prepared = round_prepared;
      exp_evts.push_back(e);
    end
  endfunction

  // SAMPLE AT THE FALLING EDGE
  always @(negedge clk) begin
    bit evt_fire;
    cycle++;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog");
    det_fired = det_valid && det_ready && rst_n;
    evt_fire  = evt_valid && evt_ready && rst_n;
    if (!rst_n) begin
      clear_model();
    end else begin
      if (after_reset && det_valid && !det_ready) fail("not ready in the first cycle after reset");
      after_reset = 1'b0;
      if (det_fired) begin
        expect_beat(det_beat);
        beats_in++;
        if (first_in_cycle < 0) first_in_cycle = cycle;
        if (det_beat.beat == 3'd7) last_beat_cycle = cycle;
      end
      if (evt_valid && evt.kind == EVT_ROUND_END && round_end_cycle < 0) round_end_cycle = cycle;
      if (evt_fire) begin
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
        events_out++;
        last_out_cycle = cycle;
      end
      if (ev_defect_x) dut_defect_x++;
      if (ev_defect_z) dut_defect_z++;
    end
  end

  // DRIVE AFTER THE RISING EDGE
  always @(posedge clk) begin
    #1;
    if (!rst_req_n) begin
      rst_n = 1'b0;
      det_valid = 1'b0;
    end else begin
      if (!rst_n) after_reset = 1'b1;
      rst_n = 1'b1;
      if (det_fired) begin
        det_valid = 1'b0;
        void'(src_q.pop_front());
      end
      if (!det_valid) begin
        if (src_q.size() != 0 && (after_reset || $urandom_range(99) >= valid_gap_pct)) begin
          det_valid = 1'b1;
          det_beat  = src_q[0];
        end else begin
          det_beat = {$urandom(), $urandom(), $urandom(), $urandom()};
        end
      end
    end
    det_fired = 1'b0;
    evt_ready = ($urandom_range(99) < ready_pct);
  end

  // STIMULUS
  function automatic logic [SYN_DATA_W-1:0] make_data(int mode);
    logic [SYN_DATA_W-1:0] bits;
    case (mode)
      0: bits = '0;
      1:
      bits = {$urandom(), $urandom()} & {$urandom(), $urandom()} & {$urandom(), $urandom()} &
                {$urandom(), $urandom()};
      2: bits = '1;
      3: bits = SYN_DATA_W'(1) << $urandom_range(63);
      4: bits = {1'b1, 62'b0, 1'b1};
      default: bits = {$urandom(), $urandom()};
    endcase
    return bits;
  endfunction

  typedef enum int {
    KIND_PLAIN,
    KIND_REFERENCE,  // prepared reference, every beat marked
    KIND_ROUND_ZERO  // the reference's erasures ride on the erasure beats
  } round_kind_e;

  task automatic send_round(int mode, int kind = -1, int ref_mode = -1);
    det_beat_t beat;
    logic [NUM_TYPES-1:0] prepared;
    if (kind < 0) kind = $urandom_range(KIND_ROUND_ZERO);
    prepared = $urandom_range(1) ? 2'b01 : 2'b10;
    beat.patch = patch_t'($urandom());
    beat.round = next_round;
    beat.first = 1'($urandom());
    beat.final_round = 1'($urandom());
    beat.gap = 1'($urandom());
    beat.gap_size = round_t'($urandom());
    beat.stamp = stamp_t'($urandom());
    next_round = next_round + 1'b1;
    for (int b = 0; b < BEATS_PER_PACKET; b++) begin
      beat.beat = BEAT_W'(b);
      beat.data = make_data((mode < 0) ? $urandom_range(5) : mode);
      beat.prepared = '0;
      beat.ref_data = '0;
      if (kind == KIND_REFERENCE) begin
        beat.prepared = prepared;
      end else if (kind == KIND_ROUND_ZERO && b >= 4) begin
        beat.prepared = prepared;
        beat.ref_data = make_data((ref_mode < 0) ? $urandom_range(5) : ref_mode);
      end
      src_q.push_back(beat);
    end
  endtask

  task automatic step(int n = 1);
    repeat (n) begin
      @(posedge clk);
      #3;
    end
  endtask

  task automatic check_phase(string name);
    int quiet;
    int waited;
    quiet  = 0;
    waited = 0;
    while (quiet < 4) begin
      step();
      waited++;
      if (waited > DRAIN_LIMIT) fail("drain timeout");
      if (src_q.size() == 0 && !det_valid && !busy && !evt_valid) quiet++;
      else quiet = 0;
    end
    if (exp_evts.size() != 0) fail($sformatf("%s: %0d events missing", name, exp_evts.size()));
    if (exp_defect_x != dut_defect_x || exp_defect_z != dut_defect_z)
      fail($sformatf(
           "%s: defect pulses %0d/%0d, expected %0d/%0d",
           name,
           dut_defect_x,
           dut_defect_z,
           exp_defect_x,
           exp_defect_z
           ));
    $display("%s: ok (defects %0d/%0d)", name, dut_defect_x, dut_defect_z);
  endtask

  task automatic do_reset(int cycles);
    rst_req_n = 1'b0;
    step(cycles);
    src_q.delete();
    send_round(-1);
    rst_req_n = 1'b1;
    step();
  endtask

  initial begin
    int seed;
    seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    cycle = 0;
    rst_req_n = 1'b0;
    rst_n = 1'b0;
    det_valid = 1'b0;
    det_beat = '0;
    evt_ready = 1'b0;
    next_round = round_t'($urandom());
    first_in_cycle = -1;
    round_prepared = '0;
    clear_model();

    // Reset, then a beat in the first cycle after it
    valid_gap_pct = 30;
    ready_pct = 70;
    step(5);
    rst_req_n = 1'b1;
    send_round(-1);
    step();
    check_phase("first access after reset");

    // Every density with random gaps and backpressure
    for (int mode = 0; mode <= 5; mode++) begin
      repeat (12) send_round(mode);
      check_phase($sformatf("density %0d", mode));
    end
    repeat (150) send_round(-1);
    check_phase("mixed densities");

    // Cost at full rate: one cycle per event and one per beat at most
    begin
      int budget;
      valid_gap_pct = 0;
      ready_pct = 100;
      beats_in = 0;
      events_out = 0;
      first_in_cycle = -1;
      repeat (40) send_round(-1);
      check_phase("full rate");
      budget = beats_in + events_out;
      $display("full rate: %0d beats and %0d events in %0d cycles", beats_in, events_out,
               last_out_cycle - first_in_cycle + 1);
      if (last_out_cycle - first_in_cycle + 1 > budget + 3)
        fail("more than one cycle per event plus one per beat");
      beats_in = 0;
      events_out = 0;
      first_in_cycle = -1;
      repeat (40) send_round(0, -1, 0);
      check_phase("empty rounds at full rate");
      $display("empty rounds: %0d beats and %0d events in %0d cycles", beats_in, events_out,
               last_out_cycle - first_in_cycle + 1);
      if (last_out_cycle - first_in_cycle + 1 > beats_in + 3)
        fail("empty beats take more than one cycle each");
      valid_gap_pct = 30;
      ready_pct = 70;
    end

    // A round end with nothing before it leaves 2 cycles after its beat is taken, and each
    // reference erasure before it adds one cycle
    valid_gap_pct = 0;
    ready_pct = 100;
    for (int bits = 0; bits <= 2; bits++) begin
      for (int kind = KIND_PLAIN; kind <= KIND_ROUND_ZERO; kind++) begin
        int start;
        check_phase($sformatf("before round end timing %0d/%0d", kind, bits));
        start = src_q.size();
        send_round(0, kind, 0);
        if (kind == KIND_ROUND_ZERO) begin
          case (bits)
            0: src_q[start+7].ref_data = '0;
            1: src_q[start+7].ref_data = 64'h8;
            default: src_q[start+7].ref_data = 64'h8000_0000_0000_0001;
          endcase
        end
        last_beat_cycle = -1;
        round_end_cycle = -1;
        check_phase($sformatf("round end timing %0d/%0d", kind, bits));
        if (round_end_cycle - last_beat_cycle != 2 + ((kind == KIND_ROUND_ZERO) ? bits : 0))
          fail($sformatf("round end %0d cycles after its beat", round_end_cycle - last_beat_cycle));
      end
    end
    valid_gap_pct = 30;
    ready_pct = 70;

    // Prepared references and their round 0, every density of both flag sets
    ref_alone = 0;
    ref_merged = 0;
    for (int mode = 0; mode <= 5; mode++) begin
      for (int ref_mode = 0; ref_mode <= 5; ref_mode++) begin
        send_round(mode, KIND_REFERENCE);
        send_round(mode, KIND_ROUND_ZERO, ref_mode);
      end
    end
    check_phase("prepared references");
    $display("reference erasures: %0d alone, %0d merged", ref_alone, ref_merged);
    if (ref_alone == 0 || ref_merged == 0) fail("reference erasures not exercised");

    // Output held, then released
    ready_pct = 0;
    repeat (4) send_round(2);
    step(300);
    ready_pct = 70;
    check_phase("output held");

    // Reset in mid-traffic
    for (int pass = 0; pass < 8; pass++) begin
      repeat (10) send_round(-1);
      step($urandom_range(3, 200));
      do_reset($urandom_range(4, 8));
      check_phase($sformatf("reset in traffic %0d", pass));
    end

    $display("TEST PASSED (%0d cycles)", cycle);
    $finish;
  end

endmodule
