// TIME-EDGE WEIGHT WRITES NAMED AS L AND L + 128

localparam int ALIAS_DISTANCE = 5;
localparam int ALIAS_WRITE_DELAY = 150;  // cycles from a closing TLAST to the next writes

// Header of the update packet of patch 0's window seq in lane s, at or after cycle since
task automatic wait_lane_header(int s, int seq, longint since, output longint at,
                                input int limit = 40_000);
  for (int k = 0; k < limit; k++) begin
    at = first_header_after(0, seq, since, s);
    if (at >= 0) return;
    @(negedge clk);
  end
  error($sformatf("no update packet of patch 0 lane %0d window %0d", s, seq));
endtask

task automatic alias_round(int round, bit final_round, output rk_syn_packet pkt);
  pkt = plant_round(0, final_round);
  if (pkt.round != 16'(round))
    error($sformatf("patch 0 sent round %0d where the case has round %0d", pkt.round, round));
  send_and_wait(pkt);
endtask

function automatic void expect_closes(string name, int round, int closes);
  if (model.seq[0] != closes)
    error($sformatf(
          "%s: the model has closed %0d windows after round %0d, the case has %0d",
          name,
          model.seq[0],
          round,
          closes
          ));
endfunction

// SAME EDGE BEFORE ONE CLOSE

// Patch 0 at d = 5 with the predecoder on. The Z lane is kept on window 0 (rounds 21 to 30) by
// dense Z rounds while windows 1 and 2 close. A Z entry of the reset weight is sealed to window 1,
// and the X time edge of plaquette 1 is then written twice for window 2, once named 1 and once
// 129. The first of the two comes while the Z entry still holds its slot and the second after the
// Z lane has taken window 1, so the later write finds the lower free slot. It must hold all the
// same. With the X table back at 2 everywhere, window 2 runs the predecoder, and the X measurement
// error of round 33 escalates nothing.
task automatic test_weight_time_alias(bit swapped);
  string name = swapped ? "weight_time_alias_swapped_d5" : "weight_time_alias_d5";
  int d = ALIAS_DISTANCE;
  int later_weight = 2;
  int x_plaquette = stab(0, 2);
  bit [31:0] z_reset_write = weight_word(0, 1, 1, stab(1, 0), 2);
  bit [31:0] first_write = weight_word(0, 0, 1, x_plaquette + (swapped ? 128 : 0), 1);
  bit [31:0] second_write = weight_word(0, 0, 1, x_plaquette + (swapped ? 0 : 128), later_weight);
  rk_syn_packet pkt;
  longint close_0;
  longint close_1;
  longint close_2;
  longint header_z0;
  longint header_z1;
  longint taken[3];
  bit [31:0] escalations_x;

  wait_ready();
  write_reg(REG_BUDGET_X, 65535);
  write_reg(REG_BUDGET_Z, 65535);
  configure(0, 1, 0, d, 1, 0);
  plants[0].set_distance(d);

  // Plant: dense Z rounds 21 to 35, X plaquette 41 flipped in round 33
  for (int r = 21; r <= 35; r++) plants[0].inject_meas[1][r] = random_outcomes(test_rng, 1, d);
  plants[0].inject_meas[0][33] = 128'(1) << stab(5, 3);
  plants[0].round = 20;

  // Reference and window 0
  alias_round(20, 0, pkt);
  for (int r = 21; r <= 30; r++) alias_round(r, 0, pkt);
  close_0 = pkt.accept_cycle;
  expect_closes(name, 30, 1);

  // Z entry sealed to window 1
  axil_write_at(REG_WEIGHT_CMD, z_reset_write, close_0 + ALIAS_WRITE_DELAY, taken[0], 1);
  for (int r = 31; r <= 35; r++) alias_round(r, 0, pkt);
  close_1 = pkt.accept_cycle;
  expect_closes(name, 35, 2);

  // Two names of one X time edge, with the Z lane taking window 1 between them
  axil_write_at(REG_WEIGHT_CMD, first_write, close_1 + ALIAS_WRITE_DELAY, taken[1], 1);
  wait_lane_header(1, 1, close_1, header_z1);
  if (header_z1 < 0) return;
  axil_write_at(REG_WEIGHT_CMD, second_write, header_z1 + 11, taken[2], 1);

  // Window 2, closed by the final round as a flush window
  for (int r = 36; r <= 40; r++) alias_round(r, r == 40, pkt);
  close_2 = pkt.accept_cycle;
  expect_closes(name, 40, 3);
  if (model.weight_time[0][0][x_plaquette] != later_weight)
    error($sformatf(
          "%s: the model applies X time weight %0d to plaquette %0d, the later write gives %0d",
          name,
          model.weight_time[0][0][x_plaquette],
          x_plaquette,
          later_weight
          ));
  drain();

  // The Z lane must still have been on window 0 when the first X write came
  header_z0 = first_header_after(0, 0, close_0, 1);
  if (header_z0 < 0 || header_z0 <= taken[1])
    error($sformatf(
          "%s: case not built, the Z lane's window 0 left before the X write at %0d", name, taken[1]
          ));
  $display("FIGURE %s: TLAST of rounds 30, 35, 40 at %0d, %0d, %0d", name, close_0, close_1,
           close_2);
  $display("FIGURE %s: WEIGHT_CMD %08h at %0d, %08h at %0d, %08h at %0d", name, z_reset_write,
           taken[0], first_write, taken[1], second_write, taken[2]);
  $display("FIGURE %s: Z lane headers of windows 0 and 1 at %0d and %0d", name, header_z0,
           header_z1);

  read_reg(REG_CNT_ESCALATIONS_X, escalations_x);
  $display("FIGURE %s: escalations X %0d, model %0d", name, escalations_x,
           model.cnt_escalations[0]);
  if (!swapped) expect_counter(REG_CNT_ESCALATIONS_X, 0, model.cnt_escalations[0], "escalations X");
  else expect_reg(REG_CNT_ESCALATIONS_X, 32'(model.cnt_escalations[0]));
endtask

// DENSE ROUNDS WITH ALIASED PAIRS

// Expected tables of patch 0, kept from the writes in their order
int alias_space[NUM_TYPES][256];
int alias_time[NUM_TYPES][128];

task automatic alias_write(int s, bit is_time, int location, int weight);
  write_reg(REG_WEIGHT_CMD, weight_word(0, s, is_time, location, weight));
  if (is_time) alias_time[s][location&127] = weight;
  else alias_space[s][location] = weight;
endtask

function automatic int random_plaquette(int s, int d);
  int index;
  do index = test_rng.below(128); while (!plaq_exists(s, d, index));
  return index;
endfunction

task automatic random_space_write(int s, int d);
  alias_write(s, 0, qubit(test_rng.below(d), test_rng.below(d)), 1 + test_rng.below(7));
endtask

task automatic random_alias_write(int s, int d);
  if (test_rng.below(2) != 0) alias_write(s, 1, random_plaquette(s, d), 1 + test_rng.below(7));
  else random_space_write(s, d);
endtask

// Back-to-back rounds with about half of every type's outcomes set, up to the next close
task automatic dense_to_close(output rk_syn_packet closing);
  int closes = model.seq[0];
  for (int k = 0; k < 4 * ALIAS_DISTANCE && model.seq[0] == closes; k++) begin
    plants[0].burst[int'(plants[0].round)] = 1;
    closing = plant_round(0);
    send_and_wait(closing);
  end
  if (model.seq[0] == closes) error("dense rounds closed no window");
endtask

function automatic void check_alias_tables(int closes);
  int wrong = 0;
  for (int s = 0; s < NUM_TYPES; s++) begin
    for (int q = 0; q < 256; q++) wrong += model.weight_space[0][s][q] != alias_space[s][q];
    for (int b = 0; b < 128; b++) wrong += model.weight_time[0][s][b] != alias_time[s][b];
  end
  if (wrong != 0)
    error($sformatf(
          "the model's tables at close %0d differ from the writes in order in %0d entries",
          closes,
          wrong
          ));
endfunction

// Windows close in twos. The even close finds both lanes idle, and a few writes follow it that
// the odd close, five rounds later, seals while both lanes are still on the even window. The first
// write of every pair comes after the odd close, the lanes' headers of the odd window follow, and
// only then comes the second write, which finds the slots of the sealed writes free. Every pair
// names one time edge as L and L + 128 with two different weights, in either order, and a
// space-edge write goes between the two writes. The slot counts stay below 16 with every sealed
// entry counted until its header, so no write can be refused.
task automatic test_weight_time_alias_dense();
  int d = ALIAS_DISTANCE;
  int periods = 24;
  int pairs_written = 0;
  int pairs_spread = 0;
  rk_syn_packet closing;

  void'($value$plusargs("PERIODS=%d", periods));
  wait_ready();
  write_reg(REG_BUDGET_X, 65535);
  write_reg(REG_BUDGET_Z, 65535);
  configure(0, 1, 0, d, 1, 0);
  set_noise(0, 0.01, 0);
  for (int s = 0; s < NUM_TYPES; s++) begin
    for (int q = 0; q < 256; q++) alias_space[s][q] = 2;
    for (int b = 0; b < 128; b++) alias_time[s][b] = 2;
  end

  send_and_wait(plant_round(0));
  dense_to_close(closing);

  for (int period = 0; period < periods; period++) begin
    int pairs = 2 + test_rng.below(2);
    int pair_type[$];
    int pair_location[$];
    int pair_weight[$];
    int odd_seq;
    longint first_done;
    longint header;
    bit spread = 0;

    // Writes sealed to the odd window
    while (cycle < closing.accept_cycle + ALIAS_WRITE_DELAY) @(negedge clk);
    for (int k = 0; k < pairs; k++) random_alias_write((k < 2) ? k : test_rng.below(2), d);
    dense_to_close(closing);
    check_alias_tables(model.seq[0]);
    odd_seq = (model.seq[0] - 1) & 255;

    // First write of each pair, then a space edge
    while (cycle < closing.accept_cycle + ALIAS_WRITE_DELAY) @(negedge clk);
    for (int k = 0; k < pairs; k++) begin
      int s = test_rng.below(2);
      int location = random_plaquette(s, d) + ((test_rng.below(2) != 0) ? 128 : 0);
      int weight = 1 + test_rng.below(7);
      alias_write(s, 1, location, weight);
      pair_type.push_back(s);
      pair_location.push_back(location);
      pair_weight.push_back(weight);
    end
    random_space_write(test_rng.below(2), d);
    first_done = cycle;

    // Both lanes take the odd window, freeing the slots sealed to it
    for (int s = 0; s < NUM_TYPES; s++) begin
      wait_lane_header(s, odd_seq, closing.accept_cycle, header);
      if (first_header_after(0, (odd_seq - 1) & 255, first_done + 1, s) >= 0) spread = 1;
    end

    // Second write of each pair under the other name
    for (int k = 0; k < pairs; k++) begin
      int weight = 1 + test_rng.below(6);
      if (weight >= pair_weight[k]) weight++;
      if (k == 1 && test_rng.below(2) != 0) random_space_write(test_rng.below(2), d);
      alias_write(pair_type[k], 1, pair_location[k] ^ 128, weight);
    end
    dense_to_close(closing);
    check_alias_tables(model.seq[0]);
    pairs_written += pairs;
    pairs_spread += spread ? pairs : 0;
  end

  // Quiet rounds to the final round
  for (int k = 0; k < 4; k++) send_and_wait(plant_round(0));
  send_and_wait(plant_round(0, 1));
  drain();

  $display(
      "FIGURE %0d pairs in %0d periods, %0d of them with a lane still on the even window at the first write",
      pairs_written, periods, pairs_spread);
  if (pairs_spread == 0) error("case not built, no lane was busy at the first write of a pair");
endtask

// DISPATCH

`RK_TEST("weight_time_alias_d5", test_weight_time_alias(0))
`RK_TEST("weight_time_alias_swapped_d5", test_weight_time_alias(1))
`RK_TEST("weight_time_alias_dense_d5", test_weight_time_alias_dense())
