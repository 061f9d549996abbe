// Model-only comparison of logical failures with and without the predecoder.
module predecoder_compare;
  import rk_ref_decoder_pkg::*;
  import rk_ref_model_pkg::*;
  import rk_tb_env_pkg::*;

  rk_block_model model;
  rk_plant_log plant_log;
  rk_plant plants[2];
  int window_differences = 0;

  function automatic bit [31:0] cfg_word(int d, bit predecoder);
    bit [31:0] value = '0;
    value[0]   = 1;
    value[2]   = predecoder;
    value[7:4] = d[3:0];
    return value;
  endfunction

  function automatic string node_text(int stype, int nodes[$]);
    string text = "";
    foreach (nodes[k])
    text = {
      text,
      $sformatf(
          " (%0d,%0d,%0d)",
          nodes[k] >> 7,
          (nodes[k] >> 3) & 15,
          plaq_column(
              stype, (nodes[k] >> 3) & 15, nodes[k] & 7
          )
      )
    };
    return text;
  endfunction

  // WINDOW CHECK

  // Decodes the next window of a predecoder patch with and without the predecoder, as the model
  // builds it, and reports any difference in committed toggles or cut.
  function automatic void check_window(int stream, int p, int s);
    rk_job job = model.peek_job(p, s);
    rk_ref_window whole = new();
    rk_ref_window rest = new();
    rk_predecoder predecoder = new();
    rk_ref_result alone;
    rk_ref_result after;
    stab_bits_t cut_in;
    qubit_bits_t toggles_alone[32];
    qubit_bits_t toggles_after[32];
    stab_bits_t cut_alone = '0;
    stab_bits_t cut_after = '0;
    int resolved[$];

    if (job.discard || !job.predecoder_en) return;
    cut_in = job.new_stream ? '0 : model.cut[p][s];
    whole.stype = s;
    whole.distance = job.distance;
    whole.length = job.length;
    whole.commit_len = job.commit_len;
    whole.top_open = job.top_open;
    whole.bottom_open = job.bottom_open;
    whole.single_round = job.single_round;
    whole.weight_space = job.weight_space;
    whole.weight_time = job.weight_time;
    for (int t = 0; t < job.length; t++) begin
      stab_bits_t events = job.events[t];
      if (t == 0) events ^= cut_in;
      for (int b = 0; b < 128; b++) if (events[b]) whole.defects.push_back(t * 128 + b);
      for (int q = 0; q < 256; q++) if (job.erasures[t][q]) whole.erasures.push_back(t * 256 + q);
    end
    alone = rk_ref_decode(whole);

    predecoder.run(whole, job.radius);
    rest.stype = s;
    rest.distance = whole.distance;
    rest.length = whole.length;
    rest.commit_len = whole.commit_len;
    rest.top_open = whole.top_open;
    rest.bottom_open = whole.bottom_open;
    rest.single_round = whole.single_round;
    rest.weight_space = whole.weight_space;
    rest.weight_time = whole.weight_time;
    rest.defects = predecoder.escalated;
    rest.erasures = whole.erasures;
    after = rk_ref_decode(rest);

    foreach (toggles_alone[t]) begin
      toggles_alone[t] = '0;
      toggles_after[t] = '0;
    end
    foreach (alone.toggles[k]) toggles_alone[alone.toggles[k]>>8][alone.toggles[k]&255] ^= 1;
    foreach (after.toggles[k]) toggles_after[after.toggles[k]>>8][after.toggles[k]&255] ^= 1;
    foreach (predecoder.toggles[k])
    toggles_after[predecoder.toggles[k]>>8][predecoder.toggles[k]&255] ^= 1;
    foreach (alone.cut[k]) cut_alone[alone.cut[k]] ^= 1;
    foreach (after.cut[k]) cut_after[after.cut[k]] ^= 1;
    foreach (predecoder.cut[k]) cut_after[predecoder.cut[k]] ^= 1;
    if (toggles_alone == toggles_after && cut_alone == cut_after) return;

    window_differences++;
    foreach (whole.defects[k])
    if (!(whole.defects[k] inside {predecoder.escalated})) resolved.push_back(whole.defects[k]);
    $display(
        "ERROR window stream %0d patch %0d type %0d seq %0d W %0d top %0d bottom %0d erasures %0d",
        stream, p, s, job.seq, whole.length, whole.top_open, whole.bottom_open,
        whole.erasures.size());
    $display("  defects (t,i,j)%s", node_text(s, whole.defects));
    $display("  resolved%s", node_text(s, resolved));
    $display("  toggles alone %p, with the predecoder %p and %p", alone.toggles, after.toggles,
             predecoder.toggles);
  endfunction

  // STREAMS

  // Patches 0 and 1 draw the same errors as patch 0 of the predecoder_d7 top test and swap the
  // predecoder between streams. Each stream end is printed once for each setting, as the top test
  // prints it, so the make target pairs them in the same way.
  task automatic run();
    int seed = 1;
    int streams = 6;
    int distance = 7;
    int rounds = 120;
    real noise = 0.005;
    int flips_with = 0;
    int flips_without = 0;
    int added = 0;
    int removed = 0;
    int unpaired = 0;
    qubit_bits_t dr1;

    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("STREAMS=%d", streams));
    void'($value$plusargs("DISTANCE=%d", distance));
    void'($value$plusargs("NOISE=%f", noise));
    dr1 = (256'(1) << (3 * 16 + 1)) | (256'(1) << (3 * 16 + 2)) | (256'(1) << (3 * 16 + 3));

    model = new();
    plant_log = new();
    for (int p = 0; p < 2; p++) plants[p] = new(p, seed * 16 + p, plant_log);
    plants[1].rng = new(seed * 16);
    for (int p = 0; p < 2; p++) begin
      plants[p].p_data = noise;
      plants[p].p_meas = noise;
      plants[p].set_distance(distance);
    end

    for (int k = 0; k < streams; k++) begin
      int on = k % 2;
      bit flipped[2][NUM_TYPES];
      bit clean[2][NUM_TYPES];
      void'(model.write_patch_cfg(on, cfg_word(distance, 1)));
      void'(model.write_patch_cfg(1 - on, cfg_word(distance, 0)));
      for (int p = 0; p < 2; p++) plants[p].inject_z[plants[p].round+30] = dr1;

      for (int r = 0; r < rounds; r++)
      for (int p = 0; p < 2; p++) begin
        model.accept_packet(plants[p].next_round(r == 0, r == rounds - 1));
        for (int s = 0; s < NUM_TYPES; s++)
        while (model.has_job(
            p, s
        )) begin
          check_window(k, p, s);
          void'(model.next_update(p, s, STATUS_OK));
        end
      end

      // Logical parity of errors and frame
      for (int p = 0; p < 2; p++)
      for (int s = 0; s < NUM_TYPES; s++) begin
        qubit_bits_t errors = (s == 0) ? plants[p].error_z : plants[p].error_x;
        qubit_bits_t net = errors ^ model.frame[p][s];
        clean[p][s]   = syndrome(s, distance, net) == 0;
        flipped[p][s] = clean[p][s] && ^(net & logical_support(s, distance));
      end
      for (int s = 0; s < NUM_TYPES; s++) begin
        for (int setting = 1; setting >= 0; setting--)
        $display(
            "FIGURE compare d %0d noise %0.4f seed %0d stream %0d type %0d predecoder %0d clean %0d flipped %0d failed 0",
            distance, noise, seed, k, s, setting, clean[setting ? on : 1-on][s],
            flipped[setting ? on : 1-on][s]);
        if (!clean[0][s] || !clean[1][s]) begin
          unpaired++;
          continue;
        end
        flips_with += flipped[on][s];
        flips_without += flipped[1-on][s];
        added += flipped[on][s] && !flipped[1-on][s];
        removed += !flipped[on][s] && flipped[1-on][s];
      end

      for (int p = 0; p < 2; p++) begin
        plants[p].error_z = model.frame[p][0];
        plants[p].error_x = model.frame[p][1];
      end
    end

    foreach (model.errors[k]) $display("ERROR model: %s", model.errors[k]);
    $display(
        "FIGURE %0d streams, failures %0d with and %0d without, added %0d, removed %0d, left out %0d",
        streams, flips_with, flips_without, added, removed, unpaired);
    $display("FIGURE %0d windows decode differently with the predecoder", window_differences);
    if (model.errors.size() == 0 && window_differences == 0) $display("TEST PASSED predecoder_compare");
    else $display("TEST FAILED predecoder_compare");
  endtask

  initial begin
    run();
    $finish;
  end
endmodule
