// FIRST WINDOW OF A MEASURED START

typedef struct {
  int round;  // stream round, 0 for the first round after the reference
  bit z;  // Z flip, otherwise X flip
  int row;
  int column;
} start_fault_t;

// One stream of 3d rounds on patch 0 after a quiet reference, closed by a final round, as an
// experiment of the threshold run is built. Every window is checked against the model on the way.
// At the end the syndrome left in the data errors is decoded in one perfect round, as a final
// readout would, and both logical parities must be unchanged in the design's frame and the model's.
task automatic first_window_stream(int d, start_fault_t faults[$]);
  int rounds = threshold_rounds(d);
  bit [15:0] base;
  qubit_bits_t frame[2];
  qubit_bits_t readout[2];
  bit parity_rtl[2];
  bit parity_model[2];

  configure(0, 1, 0, d);
  wait_ready();
  plants[0].set_distance(d);
  base = plants[0].round;
  foreach (faults[k]) begin
    int key = int'(base + 16'(1 + faults[k].round));
    qubit_bits_t flip = 256'(1) << qubit(faults[k].row, faults[k].column);
    if (faults[k].z) begin
      if (!plants[0].inject_z.exists(key)) plants[0].inject_z[key] = '0;
      plants[0].inject_z[key] ^= flip;
    end else begin
      if (!plants[0].inject_x.exists(key)) plants[0].inject_x[key] = '0;
      plants[0].inject_x[key] ^= flip;
    end
    $display("FIGURE fault round %0d %s(%0d,%0d)", faults[k].round, faults[k].z ? "Z" : "X",
             faults[k].row, faults[k].column);
  end

  run_patch(0, rounds + 1);
  drain();

  // Readout decode and logical parity
  frame = model.frame[0];
  threshold_parity(0, d, frame, parity_model, readout);
  frame = frame_check.frame[0];
  threshold_parity(0, d, frame, parity_rtl, readout);
  for (int s = 0; s < NUM_TYPES; s++) begin
    qubit_bits_t errors = (s == 0) ? plants[0].error_z : plants[0].error_x;
    $display("FIGURE type %0d frame%s residual%s readout%s parity design %0d model %0d", s,
             start_qubit_text(frame[s]), start_stab_text(s, syndrome(s, d, errors ^ frame[s])),
             start_qubit_text(readout[s]), parity_rtl[s], parity_model[s]);
    if (parity_rtl[s] || parity_model[s])
      error($sformatf(
            "type %0d: logical failure at the stream end, design %0d model %0d",
            s,
            parity_rtl[s],
            parity_model[s]
            ));
  end
endtask

function automatic string start_qubit_text(qubit_bits_t bits);
  string text = "";
  for (int q = 0; q < 256; q++) if (bits[q]) text = {text, $sformatf(" (%0d,%0d)", q / 16, q % 16)};
  return text;
endfunction

function automatic string start_stab_text(int s, stab_bits_t bits);
  string text = "";
  for (int b = 0; b < 128; b++)
  if (bits[b]) text = {text, $sformatf(" (%0d,%0d)", b >> 3, plaq_column(s, b >> 3, b & 7))};
  return text;
endfunction

// Failing experiments of the d = 7 threshold stratum with 4 faults, seed 1
task automatic test_first_window_x3_d7();
  start_fault_t faults[$];
  faults.push_back('{0, 0, 2, 1});
  faults.push_back('{0, 0, 4, 3});
  faults.push_back('{0, 0, 6, 3});
  faults.push_back('{16, 1, 0, 3});
  first_window_stream(7, faults);
endtask

task automatic test_first_window_z3_d7();
  start_fault_t faults[$];
  faults.push_back('{0, 1, 0, 2});
  faults.push_back('{0, 1, 0, 4});
  faults.push_back('{0, 1, 1, 5});
  faults.push_back('{8, 1, 1, 0});
  first_window_stream(7, faults);
endtask

// Fewest faults for a logical failure. The X flips sit on every other qubit of a chain that runs
// from the last row of qubits up to a plaquette above the middle of the patch.
task automatic test_first_window_min_d5();
  start_fault_t faults[$];
  faults.push_back('{0, 0, 2, 1});
  faults.push_back('{0, 0, 4, 3});
  first_window_stream(5, faults);
endtask

task automatic test_first_window_min_d9();
  start_fault_t faults[$];
  faults.push_back('{0, 0, 4, 1});
  faults.push_back('{0, 0, 6, 3});
  faults.push_back('{0, 0, 8, 3});
  first_window_stream(9, faults);
endtask

`RK_TEST("first_window_x3_d7", test_first_window_x3_d7())
`RK_TEST("first_window_z3_d7", test_first_window_z3_d7())
`RK_TEST("first_window_min_d5", test_first_window_min_d5())
`RK_TEST("first_window_min_d9", test_first_window_min_d9())
