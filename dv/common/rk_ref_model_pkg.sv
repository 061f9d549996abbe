package rk_ref_model_pkg;
  import rk_ref_decoder_pkg::*;

  typedef bit [127:0] stab_bits_t;  // bit i * 8 + jj
  typedef bit [255:0] qubit_bits_t;  // bit r * 16 + c

  localparam int NUM_PATCHES = 4;
  localparam int NUM_TYPES = 2;
  localparam int HISTORY_ROUNDS = 32;
  localparam int PENDING_WEIGHTS = 16;

  localparam int STATUS_OK = 0;
  localparam int STATUS_FAILED = 1;
  localparam int STATUS_DISCARDED = 2;

  localparam int BASIS_NONE = 0;
  localparam int BASIS_X = 1;
  localparam int BASIS_Z = 2;

  // A WEIGHT_CMD write whose response the specification leaves free
  localparam int RESP_EITHER = -2;

  // H - T up to which a write is taken before the close of the window that T closes
  localparam int WRITE_LAST_IN_CLOSE = 11;

  localparam int FAST_CLOSE_QUIET = 300;  // cycles without a packet before a fast close
  localparam int JOB_LIST_ENTRIES = 8;

  // How the first packet after a distance-change flush was judged
  localparam int REFERENCE_NONE = 0;  // no distance change before it
  localparam int REFERENCE_HELD = 1;  // held for the change, judged under the new configuration
  localparam int REFERENCE_PAST_HOLD = 2;  // left the round buffer before the change was pending
  localparam int REFERENCE_FLUSH_GAP = 3;  // held, and showed a gap

  // LATTICE

  function automatic int plaq_column(int stype, int i, int jj);
    return 2 * jj + ((stype == 0) ? (i & 1) : ((i + 1) & 1));
  endfunction

  function automatic bit plaq_exists_ij(int stype, int d, int i, int j);
    if (i < 0 || j < 0 || i > d || j > d) return 0;
    if (stype == 0) return ((i + j) % 2 == 0) && j >= 1 && j <= d - 1;
    return ((i + j) % 2 == 1) && i >= 1 && i <= d - 1;
  endfunction

  function automatic bit plaq_exists(int stype, int d, int index);
    int i = index >> 3;
    int j = plaq_column(stype, i, index & 7);
    return plaq_exists_ij(stype, d, i, j);
  endfunction

  function automatic bit qubit_exists(int d, int r, int c);
    return r >= 0 && c >= 0 && r < d && c < d;
  endfunction

  function automatic stab_bits_t plaq_mask(int stype, int d);
    stab_bits_t mask = '0;
    for (int b = 0; b < 128; b++) mask[b] = plaq_exists(stype, d, b);
    return mask;
  endfunction

  function automatic qubit_bits_t qubit_mask(int d);
    qubit_bits_t mask = '0;
    for (int q = 0; q < 256; q++) mask[q] = qubit_exists(d, q >> 4, q & 15);
    return mask;
  endfunction

  // An X plaquette sees Z errors and a Z plaquette sees X errors.
  function automatic stab_bits_t syndrome(int stype, int d, qubit_bits_t errors);
    stab_bits_t syn = '0;
    for (int b = 0; b < 128; b++) begin
      int i = b >> 3;
      int j = plaq_column(stype, i, b & 7);
      bit parity = 0;
      if (!plaq_exists_ij(stype, d, i, j)) continue;
      for (int dr = -1; dr <= 0; dr++)
      for (int dc = -1; dc <= 0; dc++)
      if (qubit_exists(d, i + dr, j + dc)) parity ^= errors[(i+dr)*16+(j+dc)];
      syn[b] = parity;
    end
    return syn;
  endfunction

  // Z-basis readout sees X frame bits on row 0, X-basis readout Z frame bits on column 0.
  function automatic qubit_bits_t logical_support(int stype, int d);
    qubit_bits_t support = '0;
    for (int k = 0; k < d; k++) begin
      if (stype == 1) support[k] = 1;
      else support[k*16] = 1;
    end
    return support;
  endfunction

  function automatic int count_bits(bit [255:0] value);
    int n = 0;
    for (int b = 0; b < 256; b++) n += value[b];
    return n;
  endfunction

  // CONFIGURATION

  class rk_patch_cfg;
    bit enable;
    bit single_round;
    bit predecoder_en;
    int distance = 3;
    int radius;
    int basis;  // start basis, one-shot

    function void unpack(bit [31:0] value);
      enable = value[0];
      single_round = value[1];
      predecoder_en = value[2];
      distance = value[7:4];
      radius = value[11:8];
      basis = value[13:12];
    endfunction

    function bit [31:0] pack();
      bit [31:0] value = '0;
      value[0] = enable;
      value[1] = single_round;
      value[2] = predecoder_en;
      value[7:4] = distance[3:0];
      value[11:8] = radius[3:0];
      value[13:12] = basis[1:0];
      return value;
    endfunction

    function rk_patch_cfg copy();
      copy = new();
      copy.unpack(pack());
    endfunction

    function bit structural_differs(rk_patch_cfg other);
      return enable != other.enable || single_round != other.single_round ||
          distance != other.distance;
    endfunction

    // A pending change of these fields holds the patch's rounds at the round buffer.
    function bit holds_rounds(rk_patch_cfg other);
      return structural_differs(other) || basis != other.basis;
    endfunction
  endclass

  // Plaquette type whose reference a start basis makes all zero: X plaquettes for basis X, Z
  // plaquettes for basis Z
  function automatic bit basis_prepares(int basis, int stype);
    return (basis == BASIS_X && stype == 0) || (basis == BASIS_Z && stype == 1);
  endfunction

  class rk_weight_update;
    int stype;
    bit is_time;
    int location;
    int weight;
  endclass

  // TRANSACTIONS

  class rk_syn_packet;
    int patch;
    bit [15:0] round;
    bit final_round;
    int beats = 8;
    stab_bits_t outcomes[NUM_TYPES];
    qubit_bits_t erasures;
    int tag = -1;  // plant round index
    longint id;
    longint first_cycle = -1;  // first beat handshake
    longint accept_cycle;

    function bit [63:0] beat_data(int beat);
      case (beat)
        0: return outcomes[0][63:0];
        1: return outcomes[0][127:64];
        2: return outcomes[1][63:0];
        3: return outcomes[1][127:64];
        default: return erasures[64*(beat-4)+:64];
      endcase
    endfunction

    function bit [18:0] user();
      return {final_round, round, patch[1:0]};
    endfunction
  endclass

  class rk_update_exp;
    int patch;
    int stype;
    int seq;
    bit [15:0] first_round;
    int status;
    bit flush;
    qubit_bits_t toggles;
    longint close_cycle = -1;  // TLAST handshake of the closing round, -1 for discards
    int commit_len;
    bit check_residual;
    int residual_tag;  // plant round index of the last committed round
    int distance;
    stab_bits_t pending;  // residual syndrome the model leaves after this commit
    bit stream_end;  // closed top, nothing left pending
    bit new_stream;  // first window of its stream
    bit prepared;  // first window of a prepared type
    bit free;  // decoded from a cut that a failed window left, corrections taken from the design

    function bit [31:0] header();
      bit [31:0] word = '0;
      word[15:0] = first_round;
      word[23:16] = seq[7:0];
      word[25:24] = patch[1:0];
      word[26] = stype[0];
      word[28:27] = status[1:0];
      word[29] = flush;
      word[31] = 1'b1;
      return word;
    endfunction
  endclass

  // One closed window of one type, held until its lane result is asked for.
  class rk_job;
    int patch;
    int stype;
    int seq;
    bit [15:0] first_round;
    int length;
    int commit_len;
    bit top_open;
    bit bottom_open;
    bit flush;
    bit discard;
    bit single_round;
    int distance;
    bit predecoder_en;
    int radius;
    stab_bits_t events[$];
    qubit_bits_t erasures[$];
    int tags[$];
    int weight_space[256];
    int weight_time[128];
    longint close_cycle;
    bit new_stream;  // first window of a stream, cut starts empty
    bit prepared;  // first window of a prepared type
    qubit_bits_t reference_erasures;  // merged into round 0 of a prepared first window
    stab_bits_t reference;  // outcomes of the stream reference
    bit keep_cut;  // cut crossings carry into the next window
    longint commit_start = -1;  // first cycle the commit is known to have started
  endclass

  // PREDECODER

  class rk_predecoder;
    localparam int ENTRIES = 32;

    rk_ref_window window;
    int radius;
    int horizon;  // rounds held behind a defect, max(R, (d-1)/2)
    int defects[$];
    int escalated[$];
    int toggles[$];  // t * 256 + q
    int cut[$];
    bit engine;  // the window still needs the engine

    local function int column(int node);
      return plaq_column(window.stype, (node >> 3) & 15, node & 7);
    endfunction

    local function int hops(int a, int b);
      int dt = (a >> 7) - (b >> 7);
      int di = ((a >> 3) & 15) - ((b >> 3) & 15);
      int dj = column(a) - column(b);
      if (dt < 0) dt = -dt;
      if (di < 0) di = -di;
      if (dj < 0) dj = -dj;
      return dt + ((di > dj) ? di : dj);
    endfunction

    // Neighbour of a node in a direction: -1 no edge, -2 boundary, else the node.
    local function int neighbour(int node, int dir, output int qubit);
      int t = node >> 7;
      int i = (node >> 3) & 15;
      int j = column(node);
      int ni;
      int nj;
      int r;
      int c;
      qubit = -1;
      case (dir)
        0: begin
          if (window.single_round) return -1;
          if (t + 1 < window.length) return node + 128;
          return window.top_open ? -2 : -1;
        end
        1: begin
          if (window.single_round) return -1;
          if (t > 0) return node - 128;
          return window.bottom_open ? -2 : -1;
        end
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
      if (!qubit_exists(window.distance, r, c)) return -1;
      qubit = r * 16 + c;
      if (!plaq_exists_ij(window.stype, window.distance, ni, nj)) return -2;
      return t * 128 + ni * 8 + (nj >> 1);
    endfunction

    local function bit isolated(int node, int partner);
      foreach (defects[k])
      if (defects[k] != node && defects[k] != partner && hops(node, defects[k]) <= radius) return 0;
      return 1;
    endfunction

    // Least number of edges from a node to the boundary node
    function int boundary_distance(int node);
      int t = node >> 7;
      int i = (node >> 3) & 15;
      int j = column(node);
      int d = window.distance;
      int least = (window.stype == 0) ? ((j < d - j) ? j : d - j) : ((i < d - i) ? i : d - i);
      if (!window.single_round) begin
        if (window.top_open && window.length - t < least) least = window.length - t;
        if (window.bottom_open && t + 1 < least) least = t + 1;
      end
      return least;
    endfunction

    // Another defect whose cluster can reach the resolved one before it reaches its own boundary
    local function bit within_reach(int node, int partner);
      foreach (defects[k]) begin
        int c = defects[k];
        int reach;
        if (c == node || c == partner) continue;
        reach = boundary_distance(c) + 1;
        if (hops(c, node) <= reach) return 1;
        if (partner >= 0 && hops(c, partner) <= reach) return 1;
      end
      return 0;
    endfunction

    local function bit erasure_near(int node);
      int t = node >> 7;
      foreach (window.erasures[k]) begin
        int et = window.erasures[k] >> 8;
        if (et >= t - horizon - 1 && et <= t + horizon + 1) return 1;
      end
      return 0;
    endfunction

    local function bit weights_uniform();
      int first = -1;
      for (int q = 0; q < 256; q++) begin
        if (!qubit_exists(window.distance, q >> 4, q & 15)) continue;
        if (first < 0) first = window.weight_space[q];
        if (window.weight_space[q] != first) return 0;
      end
      for (int b = 0; b < 128; b++) begin
        if (!plaq_exists(window.stype, window.distance, b)) continue;
        if (window.weight_time[b] != first) return 0;
      end
      return 1;
    endfunction

    // Entries held when a defect is taken: itself and the earlier ones of rounds t - horizon - 1 to t.
    local function bit overflows();
      foreach (defects[k]) begin
        int t = defects[k] >> 7;
        int held = 0;
        for (int m = 0; m <= k; m++) if ((defects[m] >> 7) >= t - horizon - 1) held++;
        if (held > ENTRIES) return 1;
      end
      return 0;
    endfunction

    local function void record(int node, int dir, int qubit);
      int t = node >> 7;
      if (dir >= 2) begin
        if (t < window.commit_len) toggles.push_back(t * 256 + qubit);
      end else if (dir == 0 && t == window.commit_len - 1) begin
        cut.push_back(node & 127);
      end
    endfunction

    // With uniform weights every edge is equally light, so the first edge in direction order wins.
    function void run(rk_ref_window w, int patch_radius);
      bit resolved[int];
      window  = w;
      radius  = (patch_radius == 0) ? (w.distance - 1) / 2 : patch_radius;
      horizon = (radius > (w.distance - 1) / 2) ? radius : (w.distance - 1) / 2;
      defects = w.defects;
      escalated.delete();
      toggles.delete();
      cut.delete();

      if (!weights_uniform() || overflows()) begin
        escalated = defects;
        engine = 1;
        return;
      end

      foreach (defects[k]) begin
        int a = defects[k];
        int qubit;
        int partner;
        if (resolved.exists(a) || erasure_near(a)) continue;

        // Pair joined by one edge
        for (int dir = 0; dir < 6; dir++) begin
          partner = neighbour(a, dir, qubit);
          if (partner < 0) continue;
          if (!(partner inside {defects}) || resolved.exists(partner)) continue;
          if (erasure_near(partner)) continue;
          if (!isolated(a, partner) || !isolated(partner, a)) continue;
          if (within_reach(a, partner)) continue;
          record(a, dir, qubit);
          resolved[a] = 1;
          resolved[partner] = 1;
          break;
        end
        if (resolved.exists(a)) continue;

        // Single next to a boundary
        if (!isolated(a, -1) || within_reach(a, -1)) continue;
        for (int dir = 0; dir < 6; dir++) begin
          if (neighbour(a, dir, qubit) != -2) continue;
          record(a, dir, qubit);
          resolved[a] = 1;
          break;
        end
      end

      foreach (defects[k]) if (!resolved.exists(defects[k])) escalated.push_back(defects[k]);
      engine = escalated.size() != 0;
    endfunction
  endclass

  // LOGICAL HISTORY

  // The commit log is replayed up to the moment of the answer. Held rounds are kept by round number
  // and fold into the older parity once the committed-through round is 32 or more past them.
  class rk_logical_history;
    bit [15:0] rounds[$];  // committed rounds in commit order
    bit parities[$];
    int window_end[$];  // index of the last round of the same commit
    bit invalid;
    bit kept_valid;  // committed-through round left by a frame clear
    bit [15:0] kept_through;

    function rk_logical_history copy();
      copy = new();
      copy.rounds = rounds;
      copy.parities = parities;
      copy.window_end = window_end;
      copy.invalid = invalid;
      copy.kept_valid = kept_valid;
      copy.kept_through = kept_through;
    endfunction

    function void clear();
      bit [15:0] through;
      bit valid;
      bit older;
      bit held[bit [15:0]];
      replay(rounds.size() - 1, through, valid, older, held);
      kept_valid   = valid;
      kept_through = through;
      rounds.delete();
      parities.delete();
      window_end.delete();
      invalid = 0;
    endfunction

    function void commit(bit [15:0] first_round, int commit_len, bit round_parity[$]);
      int last = rounds.size() + commit_len - 1;
      for (int t = 0; t < commit_len; t++) begin
        rounds.push_back(first_round + t[15:0]);
        parities.push_back(round_parity[t]);
        window_end.push_back(last);
      end
    endfunction

    local function bit [15:0] age(bit [15:0] through, bit [15:0] round);
      return through - round;
    endfunction

    local function bit older_than_history(bit [15:0] distance);
      return distance >= HISTORY_ROUNDS && distance < 16'h8000;
    endfunction

    // Committed-through round after entries 0 to last, with held parities and the older parity.
    // A jump of 32 or more rounds either way folds the held rounds, and the committed-through round
    // then follows the new stream, also when it lies below the old one.
    function void replay(int last, output bit [15:0] through, output bit valid, output bit older,
                         output bit held[bit [15:0]]);
      through = kept_through;
      valid   = kept_valid;
      older   = 0;
      held.delete();
      for (int k = 0; k <= last; k++) begin
        bit [15:0] round = rounds[k];
        if (valid && (older_than_history(
                round - through
            ) || older_than_history(
                through - round
            ))) begin
          foreach (held[key]) older ^= held[key];
          held.delete();
          through = round;
        end
        if (!valid || age(round, through) < 16'h8000) through = round;
        valid = 1;
        if (held.exists(round)) held[round] ^= parities[k];
        else held[round] = parities[k];
        foreach (held[key]) begin
          if (older_than_history(age(through, key))) begin
            older ^= held[key];
            held.delete(key);
          end
        end
      end
    endfunction

    // Index of the commit that first covers the round, -1 if none yet, -2 if covered before any.
    function int covering_index(bit [15:0] round);
      bit [15:0] through;
      bit valid;
      bit older;
      bit held[bit [15:0]];
      if (kept_valid && age(kept_through, round) < 16'h8000) return -2;
      for (int k = 0; k < rounds.size(); k++) begin
        if (k != window_end[k]) continue;
        replay(k, through, valid, older, held);
        if (valid && age(through, round) < 16'h8000) return k;
      end
      return -1;
    endfunction

    function void answer(bit [15:0] round, int held_until, output bit result, output bit expired);
      bit [15:0] through;
      bit valid;
      bit older;
      bit held[bit [15:0]];
      bit [15:0] named_age;
      replay(held_until, through, valid, older, held);
      named_age = age(through, round);
      expired = older_than_history(named_age);
      result = older;
      if (!expired) foreach (held[key]) if (age(through, key) >= named_age) result ^= held[key];
    endfunction
  endclass

  // BLOCK MODEL

  typedef enum {
    CLOSE_NORMAL,
    CLOSE_FINAL,
    CLOSE_CHANGE,
    CLOSE_DISCARD
  } close_e;

  class rk_block_model;
    // Per patch stream state
    rk_patch_cfg cfg_written[NUM_PATCHES];
    rk_patch_cfg cfg_active[NUM_PATCHES];
    bit cfg_pending[NUM_PATCHES];
    longint cfg_taken[NUM_PATCHES];  // H of the last PATCH_CFG write on an open stream
    bit stream_open[NUM_PATCHES];
    bit [15:0] expected_round[NUM_PATCHES];
    stab_bits_t previous[NUM_PATCHES][NUM_TYPES];
    bit new_stream[NUM_PATCHES];
    bit marked_reference[NUM_PATCHES];  // distance-change flush, round order kept
    bit first_window[NUM_PATCHES];
    bit prepared[NUM_PATCHES][NUM_TYPES];  // the stream's reference of that type is all zero
    qubit_bits_t reference_erasures[NUM_PATCHES];  // flags of a prepared reference, on the lattice
    int start_basis[NUM_PATCHES];  // basis the last reference took, -1 for a start that takes none
    int reference_kind[NUM_PATCHES];  // how the last reference after a distance change was judged
    bit reference_armed[NUM_PATCHES];  // a basis was in force when that reference was judged
    int starts[NUM_PATCHES];  // references judged, resynchronisations included
    bit replaying;  // the first packet of a replay follows a resynchronisation
    bit [15:0] base_round[NUM_PATCHES];
    bit [15:0] uncovered_round[NUM_PATCHES];  // first round in no closed window
    stab_bits_t buffered[NUM_PATCHES][NUM_TYPES][$];
    qubit_bits_t buffered_erasures[NUM_PATCHES][$];
    int buffered_tags[NUM_PATCHES][$];
    int seq[NUM_PATCHES];
    int weight_space[NUM_PATCHES][NUM_TYPES][256];
    int weight_time[NUM_PATCHES][NUM_TYPES][128];
    rk_weight_update weight_pending[NUM_PATCHES][$];

    // Weight updates sealed to a window hold their slots until the lane of their type takes the
    // window. The ports bound that by the header handshake of the lane's update packet.
    int sealed_seq[NUM_PATCHES][NUM_TYPES][$];
    int sealed_count[NUM_PATCHES][NUM_TYPES][$];
    longint sealed_close[NUM_PATCHES][NUM_TYPES][$];  // TLAST of the closing packet
    longint sealed_header[NUM_PATCHES][NUM_TYPES][$];  // -1 before the header handshake
    rk_weight_update undecided;  // write whose response the design decides
    longint undecided_taken;
    int undecided_patch;
    stab_bits_t reference_for_residual[NUM_PATCHES][NUM_TYPES];

    // PATCH_CFG writes to a patch without an open stream that no packet has placed yet, and the
    // configuration in force before them. cfg_active holds the last of them meanwhile.
    rk_patch_cfg idle_base[NUM_PATCHES];
    bit [31:0] idle_values[NUM_PATCHES][$];
    longint idle_taken[NUM_PATCHES][$];  // H
    longint idle_dropped[NUM_PATCHES][$];  // TLAST of a dropped packet that did not see it, or -1
    int idle_free_placements;

    // A disable flush and the patch's rounds that may have left the round buffer before the disable
    // was pending. A round whose verdict waits for the write response keeps its counts aside.
    longint disable_taken[NUM_PATCHES];  // H of the disable, -1 once a round was held
    int disable_distance[NUM_PATCHES];
    bit late_undecided[NUM_PATCHES];
    longint late_defects[NUM_PATCHES][NUM_TYPES];
    longint late_outside[NUM_PATCHES];
    int rounds_past_hold;

    // A distance-change flush and the reference after it, which may have left the round buffer
    // before the change was pending. hold_from is the H of the write that made the pending
    // configuration differ from the one in force.
    longint hold_from[NUM_PATCHES];
    longint change_taken[NUM_PATCHES];  // H of the distance change, -1 once its reference is judged
    int change_distance[NUM_PATCHES];  // distance before the change
    rk_syn_packet change_undecided[NUM_PATCHES];  // reference whose verdict waits for the response
    bit change_undecided_gap[NUM_PATCHES];
    int references_past_hold;

    longint last_accept;  // TLAST of the latest packet
    longint fast_close_at;  // TLAST of the latest fast close, -1 for none

    // Per patch and type lane state
    rk_job jobs[NUM_PATCHES][NUM_TYPES][$];
    stab_bits_t cut[NUM_PATCHES][NUM_TYPES];
    qubit_bits_t frame[NUM_PATCHES][NUM_TYPES];
    qubit_bits_t frame_bits[NUM_PATCHES][NUM_TYPES];  // as the host reads them, by lane type
    qubit_bits_t stream_frame[NUM_PATCHES][NUM_TYPES];  // frame before the stream's first window
    stab_bits_t offset[NUM_PATCHES][NUM_TYPES];
    rk_logical_history history[NUM_PATCHES][NUM_TYPES];
    bit frame_invalid[NUM_PATCHES];

    // Counters
    longint cnt_defects[NUM_TYPES];
    longint cnt_escalations[NUM_TYPES];
    longint cnt_overruns;
    longint cnt_failed;
    longint cnt_lost_rounds;
    longint cnt_dropped;
    longint cnt_committed;
    longint cnt_outside_bits;
    longint cnt_ring_overflows;  // charged by the test that causes the overflow

    bit failures_allowed[NUM_PATCHES];  // take the failed status from the design
    bit failed_last[NUM_PATCHES][NUM_TYPES];  // the previous window of the lane failed
    bit cut_free[NUM_PATCHES][NUM_TYPES];  // a failed window left the cut before a resynchronisation
    int free_windows;  // windows decoded from such a cut, whose escalations are not modelled
    bit [15:0] free_rounds[NUM_PATCHES][NUM_TYPES][$];  // rounds whose own logical parity is free
    bit keep_packets[NUM_PATCHES];
    rk_syn_packet accepted[NUM_PATCHES][$];
    bit verbose;
    string errors[$];

    // Logical request and frame clear as the frame takes them
    bit request_open;
    bit request_answered;
    int request_patch;
    int request_basis;
    bit request_raw;
    bit [15:0] request_round;
    longint request_taken;  // H of the request
    longint request_valid;  // cycle from which LOGICAL_RESP is valid
    bit request_result;
    bit request_invalid;
    bit request_expired;
    bit [3:0] clear_patches;
    longint clear_due;  // cycle whose update packets come before the clear
    int frame_changes;  // commits and clears so far
    int request_seen_changes;  // frame_changes when the request was last looked at

    function new();
      reset();
    endfunction

    // Closed windows, weight updates and kept packets are never changed once made, so the copy
    // shares them. A field added to the class must be copied here as well.
    function rk_block_model clone();
      clone = new();
      for (int p = 0; p < NUM_PATCHES; p++) begin
        clone.cfg_written[p] = cfg_written[p].copy();
        clone.cfg_active[p] = cfg_active[p].copy();
        clone.cfg_pending[p] = cfg_pending[p];
        clone.cfg_taken[p] = cfg_taken[p];
        clone.disable_taken[p] = disable_taken[p];
        clone.disable_distance[p] = disable_distance[p];
        clone.late_undecided[p] = late_undecided[p];
        clone.late_defects[p] = late_defects[p];
        clone.late_outside[p] = late_outside[p];
        clone.hold_from[p] = hold_from[p];
        clone.change_taken[p] = change_taken[p];
        clone.change_distance[p] = change_distance[p];
        clone.change_undecided[p] = change_undecided[p];
        clone.change_undecided_gap[p] = change_undecided_gap[p];
        clone.reference_kind[p] = reference_kind[p];
        clone.reference_armed[p] = reference_armed[p];
        clone.stream_open[p] = stream_open[p];
        clone.expected_round[p] = expected_round[p];
        clone.new_stream[p] = new_stream[p];
        clone.marked_reference[p] = marked_reference[p];
        clone.first_window[p] = first_window[p];
        clone.prepared[p] = prepared[p];
        clone.reference_erasures[p] = reference_erasures[p];
        clone.start_basis[p] = start_basis[p];
        clone.starts[p] = starts[p];
        clone.base_round[p] = base_round[p];
        clone.uncovered_round[p] = uncovered_round[p];
        clone.buffered_erasures[p] = buffered_erasures[p];
        clone.buffered_tags[p] = buffered_tags[p];
        clone.seq[p] = seq[p];
        clone.weight_pending[p] = weight_pending[p];
        clone.sealed_seq[p] = sealed_seq[p];
        clone.sealed_count[p] = sealed_count[p];
        clone.sealed_close[p] = sealed_close[p];
        clone.sealed_header[p] = sealed_header[p];
        clone.frame_invalid[p] = frame_invalid[p];
        clone.keep_packets[p] = keep_packets[p];
        clone.accepted[p] = accepted[p];
        clone.idle_base[p] = (idle_base[p] == null) ? null : idle_base[p].copy();
        clone.idle_values[p] = idle_values[p];
        clone.idle_taken[p] = idle_taken[p];
        clone.idle_dropped[p] = idle_dropped[p];
        for (int s = 0; s < NUM_TYPES; s++) begin
          clone.previous[p][s] = previous[p][s];
          clone.buffered[p][s] = buffered[p][s];
          clone.weight_space[p][s] = weight_space[p][s];
          clone.weight_time[p][s] = weight_time[p][s];
          clone.reference_for_residual[p][s] = reference_for_residual[p][s];
          clone.jobs[p][s] = jobs[p][s];
          clone.cut[p][s] = cut[p][s];
          clone.frame[p][s] = frame[p][s];
          clone.stream_frame[p][s] = stream_frame[p][s];
          clone.frame_bits[p][s] = frame_bits[p][s];
          clone.offset[p][s] = offset[p][s];
          clone.history[p][s] = history[p][s].copy();
        end
      end
      clone.cnt_defects = cnt_defects;
      clone.cnt_escalations = cnt_escalations;
      clone.cnt_overruns = cnt_overruns;
      clone.cnt_failed = cnt_failed;
      clone.cnt_lost_rounds = cnt_lost_rounds;
      clone.cnt_dropped = cnt_dropped;
      clone.cnt_committed = cnt_committed;
      clone.cnt_outside_bits = cnt_outside_bits;
      clone.cnt_ring_overflows = cnt_ring_overflows;
      clone.failures_allowed = failures_allowed;
      clone.failed_last = failed_last;
      clone.cut_free = cut_free;
      clone.free_windows = free_windows;
      clone.free_rounds = free_rounds;
      clone.idle_free_placements = idle_free_placements;
      clone.rounds_past_hold = rounds_past_hold;
      clone.references_past_hold = references_past_hold;
      clone.last_accept = last_accept;
      clone.fast_close_at = fast_close_at;
      clone.undecided = undecided;
      clone.undecided_taken = undecided_taken;
      clone.undecided_patch = undecided_patch;
      clone.verbose = verbose;
      clone.replaying = replaying;
      clone.errors = errors;
      clone.request_open = request_open;
      clone.request_answered = request_answered;
      clone.request_patch = request_patch;
      clone.request_basis = request_basis;
      clone.request_raw = request_raw;
      clone.request_round = request_round;
      clone.request_taken = request_taken;
      clone.request_valid = request_valid;
      clone.request_result = request_result;
      clone.request_invalid = request_invalid;
      clone.request_expired = request_expired;
      clone.clear_patches = clear_patches;
      clone.clear_due = clear_due;
      clone.frame_changes = frame_changes;
      clone.request_seen_changes = request_seen_changes;
    endfunction

    // The frame copy follows the plant, which a block reset does not touch.
    function void reset();
      for (int p = 0; p < NUM_PATCHES; p++) begin
        cfg_written[p] = new();
        cfg_active[p] = new();
        cfg_pending[p] = 0;
        cfg_taken[p] = -1;
        disable_taken[p] = -1;
        late_undecided[p] = 0;
        hold_from[p] = -1;
        change_taken[p] = -1;
        change_undecided[p] = null;
        reference_kind[p] = REFERENCE_NONE;
        reference_armed[p] = 0;
        stream_open[p] = 0;
        marked_reference[p] = 0;
        prepared[p] = '{0, 0};
        reference_erasures[p] = '0;
        start_basis[p] = -1;
        starts[p] = 0;
        seq[p] = 0;
        frame_invalid[p] = 0;
        weight_pending[p].delete();
        clear_idle_writes(p);
        for (int s = 0; s < NUM_TYPES; s++) begin
          sealed_seq[p][s].delete();
          sealed_count[p][s].delete();
          sealed_close[p][s].delete();
          sealed_header[p][s].delete();
        end
        clear_buffer(p);
        for (int s = 0; s < NUM_TYPES; s++) begin
          jobs[p][s].delete();
          cut[p][s] = '0;
          offset[p][s] = '0;
          failed_last[p][s] = 0;
          cut_free[p][s] = 0;
          free_rounds[p][s].delete();
          frame_bits[p][s] = '0;
          history[p][s] = new();
          for (int q = 0; q < 256; q++) weight_space[p][s][q] = 2;
          for (int b = 0; b < 128; b++) weight_time[p][s][b] = 2;
        end
      end
      request_open = 0;
      request_answered = 0;
      clear_patches = 0;
      undecided = null;
      last_accept = -FAST_CLOSE_QUIET;
      fast_close_at = -1;
      free_windows = 0;
      clear_counters();
    endfunction

    function void clear_counters();
      for (int s = 0; s < NUM_TYPES; s++) begin
        cnt_defects[s] = 0;
        cnt_escalations[s] = 0;
      end
      cnt_overruns = 0;
      cnt_failed = 0;
      cnt_lost_rounds = 0;
      cnt_dropped = 0;
      cnt_committed = 0;
      cnt_outside_bits = 0;
      cnt_ring_overflows = 0;
    endfunction

    local function void clear_buffer(int p);
      for (int s = 0; s < NUM_TYPES; s++) buffered[p][s].delete();
      buffered_erasures[p].delete();
      buffered_tags[p].delete();
    endfunction

    function int total_pending_jobs();
      int n = 0;
      for (int p = 0; p < NUM_PATCHES; p++)
      for (int s = 0; s < NUM_TYPES; s++) n += jobs[p][s].size();
      return n;
    endfunction

    // HOST WRITES

    // Returns the expected AXI4-Lite response (0 OKAY, 2 SLVERR). A write to a patch without an
    // open stream is placed against the patch's next packet when the cycle of its AW and W
    // handshake is given, and takes effect at once otherwise.
    function int write_patch_cfg(int p, bit [31:0] value, longint taken = -1);
      int d = value[7:4];
      if (d < 3 || d > 15 || d % 2 == 0 || value[13:12] == 2'd3) return 2;
      cfg_written[p].unpack(value);
      if (stream_open[p]) begin
        cfg_pending[p] = 1;
        cfg_taken[p]   = taken;
        if (!cfg_written[p].holds_rounds(cfg_active[p])) hold_from[p] = -1;
        else if (hold_from[p] < 0) hold_from[p] = taken;
        return 0;
      end
      if (!value[0]) begin
        marked_reference[p] = 0;
        change_taken[p] = -1;
      end
      if (taken < 0) clear_idle_writes(p);
      else begin
        if (idle_base[p] == null) idle_base[p] = cfg_active[p].copy();
        idle_values[p].push_back(value);
        idle_taken[p].push_back(taken);
        idle_dropped[p].push_back(-1);
      end
      cfg_active[p].unpack(value);
      cfg_pending[p] = 0;
      return 0;
    endfunction

    // PATCH_CFG and PATCH_ACTIVE as they read once the writes and stream starts before have settled
    function bit [31:0] patch_cfg_value(int p);
      return cfg_written[p].pack();
    endfunction

    function bit [31:0] patch_active_value(int p);
      return cfg_active[p].pack();
    endfunction

    local function void clear_idle_writes(int p);
      idle_base[p] = null;
      idle_values[p].delete();
      idle_taken[p].delete();
      idle_dropped[p].delete();
    endfunction

    // 1 when an idle write is in force for a packet whose first beat handshake is in cycle F, 0
    // when it is not, and -1 where the order is free.
    local function int idle_verdict(int p, int k, longint first);
      longint dropped = idle_dropped[p][k];
      longint taken = idle_taken[p][k];
      if (first < 0) return 1;
      if (dropped >= 0) return (first >= dropped + 3) ? 1 : (first <= dropped + 1) ? 0 : -1;
      return (taken <= first - 6) ? 1 : (taken >= first - 3) ? 0 : -1;
    endfunction

    // Puts the configuration in force for the first packet after idle writes into cfg_active.
    // Writes in the free band are taken as in force and counted, so a test that must not depend on
    // the order can check that none was placed there.
    local function void place_idle_writes(rk_syn_packet pkt);
      int p = pkt.patch;
      rk_patch_cfg in_force = idle_base[p].copy();
      while (idle_values[p].size() != 0) begin
        int verdict = idle_verdict(p, 0, pkt.first_cycle);
        if (verdict == 0) break;
        if (verdict < 0) begin
          idle_free_placements++;
          if (verbose)
            $display(
                "model patch %0d: PATCH_CFG write at H = F - %0d, order free, taken as in force",
                p,
                pkt.first_cycle - idle_taken[p][0]
            );
        end
        in_force.unpack(idle_values[p].pop_front());
        void'(idle_taken[p].pop_front());
        void'(idle_dropped[p].pop_front());
      end
      cfg_active[p] = in_force;
      idle_base[p]  = in_force.copy();
    endfunction

    // A dropped packet leaves the writes it did not see pending for the next packet.
    local function void drop_idle_writes(int p, longint tlast);
      foreach (idle_taken[p][k]) if (idle_taken[p][k] <= tlast) idle_dropped[p][k] = tlast;
      if (idle_values[p].size() == 0) begin
        clear_idle_writes(p);
        return;
      end
      cfg_active[p] = cfg_written[p].copy();
    endfunction

    // Idle writes that the stream's first packet did not see take effect at its first close.
    local function void open_after_idle_writes(int p);
      cfg_pending[p] = idle_values[p].size() != 0;
      clear_idle_writes(p);
    endfunction

    // Weights stay pending until the next window close even on an idle patch, so they hold a slot.
    // A write with its AW and W handshake in cycle H is refused when the slots are surely in use,
    // taken when they are surely free, and left to the design otherwise (RESP_EITHER), in which case
    // settle_weight takes its response.
    function int write_weight(bit [31:0] value, longint taken = -1);
      rk_weight_update update;
      int p = value[21:20];
      int verdict;
      if (value[2:0] == 0) return 2;
      update = new();
      update.stype = value[17];
      update.is_time = value[16];
      update.location = value[15:8];
      update.weight = value[2:0];
      verdict = weight_verdict(p, taken);
      if (verdict == 0) weight_pending[p].push_back(update);
      if (verdict == RESP_EITHER) begin
        undecided = update;
        undecided_taken = taken;
        undecided_patch = p;
      end
      return verdict;
    endfunction

    // Slots in use for a write taken in cycle H. A sealed entry is surely in use while the write
    // still belongs to the closing window, and surely free from its lane's header handshake on.
    local function int weight_verdict(int p, longint taken);
      int sure = weight_pending[p].size();
      int maybe = 0;
      for (int s = 0; s < NUM_TYPES; s++)
      foreach (sealed_count[p][s][k]) begin
        if (taken >= 0 && sealed_header[p][s][k] >= 0 && sealed_header[p][s][k] <= taken) continue;
        if (taken < 0 || taken <= sealed_close[p][s][k] + WRITE_LAST_IN_CLOSE)
          sure += sealed_count[p][s][k];
        else maybe += sealed_count[p][s][k];
      end
      if (sure >= PENDING_WEIGHTS) return 2;
      if (sure + maybe < PENDING_WEIGHTS) return 0;
      return RESP_EITHER;
    endfunction

    // Called with the design's response once it is seen, when every header handshake up to the
    // write's H is known. Returns the response the specification gives, or RESP_EITHER.
    function int settle_weight(int response);
      int p = undecided_patch;
      int verdict;
      if (undecided == null) return response;
      verdict = weight_verdict(p, undecided_taken);
      if (verdict == 0 || (verdict == RESP_EITHER && response == 0))
        weight_pending[p].push_back(undecided);
      undecided = null;
      return verdict;
    endfunction

    // Header handshake of an update packet, which frees the slots its window sealed in that lane
    function void note_header(int p, int s, int window_seq, longint at);
      foreach (sealed_seq[p][s][k])
      if (sealed_header[p][s][k] < 0 && sealed_seq[p][s][k] == window_seq) begin
        sealed_header[p][s][k] = at;
        break;
      end
      while (sealed_header[p][s].size() != 0 && sealed_header[p][s][0] >= 0 &&
             (undecided == null || sealed_header[p][s][0] <= undecided_taken)) begin
        void'(sealed_seq[p][s].pop_front());
        void'(sealed_count[p][s].pop_front());
        void'(sealed_close[p][s].pop_front());
        void'(sealed_header[p][s].pop_front());
      end
    endfunction

    function int weight_slots_sealed(int p);
      int n = 0;
      for (int s = 0; s < NUM_TYPES; s++)
      foreach (sealed_count[p][s][k]) n += sealed_count[p][s][k];
      return n;
    endfunction

    local function void apply_weights(int p, longint close_cycle);
      int sealed[NUM_TYPES] = '{0, 0};
      foreach (weight_pending[p][k]) begin
        rk_weight_update u = weight_pending[p][k];
        if (u.is_time) weight_time[p][u.stype][u.location&127] = u.weight;
        else weight_space[p][u.stype][u.location] = u.weight;
        sealed[u.stype]++;
      end
      weight_pending[p].delete();
      for (int s = 0; s < NUM_TYPES; s++) begin
        if (sealed[s] == 0) continue;
        sealed_seq[p][s].push_back(seq[p] & 255);
        sealed_count[p][s].push_back(sealed[s]);
        sealed_close[p][s].push_back(close_cycle);
        sealed_header[p][s].push_back(-1);
      end
    endfunction

    function void frame_clear(bit [3:0] patches);
      frame_changes++;
      for (int p = 0; p < NUM_PATCHES; p++) begin
        if (!patches[p]) continue;
        frame_invalid[p] = 0;
        for (int s = 0; s < NUM_TYPES; s++) begin
          history[p][s].clear();
          frame_bits[p][s] = '0;
        end
      end
    endfunction

    // INGRESS

    // Called at the TLAST handshake of every packet the block takes.
    function void accept_packet(rk_syn_packet pkt);
      int p = pkt.patch;
      rk_patch_cfg cfg = cfg_active[p];
      bit [15:0] diff;
      bit quiet = pkt.accept_cycle - last_accept >= FAST_CLOSE_QUIET;
      bit flush_gap = 0;
      bit past = 0;

      last_accept = pkt.accept_cycle;
      if (keep_packets[p]) accepted[p].push_back(pkt);
      if (change_undecided[p] != null) begin
        errors.push_back(
            $sformatf(
            "patch %0d round %0d: no write response settled the reference before it", p, pkt.round
            ));
        settle_reference(p, 0);
      end
      if (disable_taken[p] >= 0 && pkt.beats == 8 && past_hold(pkt)) begin
        cnt_dropped++;
        return;
      end
      if (!stream_open[p] && idle_base[p] != null) begin
        place_idle_writes(pkt);
        cfg = cfg_active[p];
      end
      if (!cfg.enable) begin
        marked_reference[p] = 0;
        change_taken[p] = -1;
      end
      if (pkt.beats != 8 || !cfg.enable) begin
        cnt_dropped++;
        if (idle_base[p] != null) drop_idle_writes(p, pkt.accept_cycle);
        return;
      end

      // After a distance-change flush the old stream's round order still holds. A gap makes the
      // packet a reference of its own, whose events are not counted, and sends no discard.
      if (!stream_open[p] && marked_reference[p]) begin
        diff = pkt.round - expected_round[p];
        if (diff >= 16'h8000) begin
          cnt_dropped++;
          if (idle_base[p] != null) drop_idle_writes(p, pkt.accept_cycle);
          return;
        end
        if (diff != 0) begin
          cnt_lost_rounds += diff;
          marked_reference[p] = 0;
          flush_gap = 1;
        end
      end
      if (idle_base[p] != null) open_after_idle_writes(p);

      // The reference after a distance change waits for the write response when H = L - 3.
      if (!stream_open[p] && change_taken[p] >= 0) begin
        int verdict = change_verdict(pkt);
        if (verdict < 0) begin
          change_undecided[p] = pkt;
          change_undecided_gap[p] = flush_gap;
          return;
        end
        past = verdict;
        change_taken[p] = -1;
      end
      take_round(pkt, quiet, flush_gap, past);
    endfunction

    // The reference after a distance change is held at the round buffer, and judged under the new
    // configuration, when the change is pending in cycle L: H <= L - 4, or H = L - 3 with the weight
    // unit awake. L is taken as for a disable (past_hold). A later write finds the round past the
    // round buffer. Returns 1 for a round past the hold, 0 for a held one and -1 while the write
    // response is still to come.
    local function int change_verdict(rk_syn_packet pkt);
      int p = pkt.patch;
      bit behind_fast = fast_close_at >= 0 && pkt.first_cycle == fast_close_at + 1;
      longint lead = pkt.accept_cycle + (behind_fast ? 2 : 1) - change_taken[p];  // L - H
      if (lead >= 4) return 0;
      if (lead == 3) return -1;
      return 1;
    endfunction

    local function void settle_reference(int p, bit past);
      rk_syn_packet pkt = change_undecided[p];
      change_undecided[p] = null;
      change_taken[p] = -1;
      take_round(pkt, 0, change_undecided_gap[p], past);
    endfunction

    // A round that has passed the ingress checks. A reference past the hold of a distance change
    // was judged under the old configuration as a plain round, or as the reference of a gap, and
    // takes no basis.
    local function void take_round(rk_syn_packet pkt, bit quiet, bit flush_gap, bit past);
      int p = pkt.patch;
      rk_patch_cfg cfg = cfg_active[p];
      int judged_distance = past ? change_distance[p] : cfg.distance;
      bit [15:0] diff;
      stab_bits_t events[NUM_TYPES];
      qubit_bits_t erased;
      bit gap = 0;
      bit structural;
      bit closes;
      bit host_start;
      int basis;

      if (stream_open[p]) begin
        diff = pkt.round - expected_round[p];
        if (diff >= 16'h8000) begin
          cnt_dropped++;
          return;
        end
        if (diff != 0) begin
          cnt_lost_rounds += diff;
          gap = 1;
        end
      end

      count_outside(pkt, judged_distance);

      // A closed stream here was closed by a final round, a disable or a distance-change flush, so
      // its next reference is a start that the host caused. A gap is not, also right after a flush,
      // because rounds were lost after the host prepared the qubits.
      host_start = !stream_open[p] && !replaying && !past && !flush_gap;
      replaying  = 0;
      if (gap) resynchronise(p);

      // Reference round
      if (!stream_open[p]) begin
        if (marked_reference[p] || flush_gap || past) begin
          reference_kind[p] = past ? REFERENCE_PAST_HOLD :
              flush_gap ? REFERENCE_FLUSH_GAP : REFERENCE_HELD;
          reference_armed[p] = cfg.basis != BASIS_NONE;
        end else begin
          reference_kind[p] = REFERENCE_NONE;
        end
        if (past) references_past_hold++;
        stream_open[p] = 1;
        new_stream[p] = 1;
        first_window[p] = !cfg.single_round;
        basis = host_start ? cfg.basis : BASIS_NONE;
        start_basis[p] = host_start ? basis : -1;
        starts[p]++;
        reference_erasures[p] = pkt.erasures & qubit_mask(cfg.distance);

        // The start takes the basis in force, and a later write still pending keeps its own.
        if (basis != BASIS_NONE) begin
          cfg_active[p].basis = BASIS_NONE;
          if (!cfg_pending[p]) cfg_written[p].basis = BASIS_NONE;
        end
        for (int s = 0; s < NUM_TYPES; s++) begin
          stab_bits_t measured = pkt.outcomes[s] & plaq_mask(s, cfg.distance);
          stab_bits_t outcome;
          prepared[p][s] = basis_prepares(basis, s);

          // A round past the hold counts its events as a plain round at the old distance, unless
          // it showed a gap. The reference after a distance-change flush is counted against the
          // old outcomes, with its measured outcomes also when it is prepared.
          if (past) begin
            stab_bits_t judged = pkt.outcomes[s] & plaq_mask(s, judged_distance);
            if (!flush_gap) cnt_defects[s] += count_bits({128'b0, judged ^ previous[p][s]});
            measured = judged & plaq_mask(s, cfg.distance);
          end else if (marked_reference[p]) begin
            cnt_defects[s] +=
                count_bits({128'b0, (measured ^ previous[p][s]) & plaq_mask(s, cfg.distance)});
          end
          outcome = prepared[p][s] ? '0 : measured;
          previous[p][s] = outcome;
          reference_for_residual[p][s] = outcome;
        end
        marked_reference[p] = 0;
        expected_round[p] = pkt.round + 16'd1;
        base_round[p] = pkt.round + 16'd1;
        uncovered_round[p] = pkt.round + 16'd1;
        clear_buffer(p);
        if (pkt.final_round) close_stream(p);
        return;
      end

      // Detection events
      for (int s = 0; s < NUM_TYPES; s++) begin
        stab_bits_t outcome = pkt.outcomes[s] & plaq_mask(s, cfg.distance);
        events[s] = outcome ^ previous[p][s];
        previous[p][s] = outcome;
        cnt_defects[s] += count_bits({128'b0, events[s]});
        buffered[p][s].push_back(events[s]);
      end
      erased = pkt.erasures & qubit_mask(cfg.distance);
      buffered_erasures[p].push_back(erased);
      buffered_tags[p].push_back(pkt.tag);
      expected_round[p] = pkt.round + 16'd1;

      // Window close
      structural = cfg_pending[p] && cfg_written[p].structural_differs(cfg);
      closes = pkt.final_round || cfg.single_round || buffered_tags[p].size() == 2 * cfg.distance;
      if (closes && quiet && total_pending_jobs() < JOB_LIST_ENTRIES && erased == '0 &&
          events[0] == '0 && events[1] == '0)
        fast_close_at = pkt.accept_cycle;
      if (pkt.final_round) begin
        close_window(p, pkt.accept_cycle, CLOSE_FINAL);
        close_stream(p);
      end else if (closes) begin
        close_window(p, pkt.accept_cycle, structural ? CLOSE_CHANGE : CLOSE_NORMAL);
      end
    endfunction

    function int outside_bits(rk_syn_packet pkt, int d);
      int n = count_bits(pkt.erasures & ~qubit_mask(d));
      for (int s = 0; s < NUM_TYPES; s++)
      n += count_bits({128'b0, pkt.outcomes[s] & ~plaq_mask(s, d)});
      return n;
    endfunction

    local function void count_outside(rk_syn_packet pkt, int d);
      cnt_outside_bits += outside_bits(pkt, d);
    endfunction

    // A disable holds the patch's next round, which is then dropped uncounted, when H <= L - 4, or
    // H = L - 3 with the weight unit awake (settle_cfg_wake). L is T2 + 2 when the round's first
    // beat follows the TLAST of a fast close and T2 + 1 otherwise. A round past the hold has its
    // events and outside bits counted at the old distance before the window manager drops it. A
    // round that shows a gap against the old stream has no events, and as a dropped packet it counts
    // no lost rounds.
    local function bit past_hold(rk_syn_packet pkt);
      int p = pkt.patch;
      int d = disable_distance[p];
      bit behind_fast = fast_close_at >= 0 && pkt.first_cycle == fast_close_at + 1;
      longint lead = pkt.accept_cycle + (behind_fast ? 2 : 1) - disable_taken[p];  // L - H
      bit [15:0] diff = pkt.round - expected_round[p];
      bit gap = diff != 0 && diff < 16'h8000;
      if (lead >= 4) begin
        disable_taken[p] = -1;
        return 0;
      end
      for (int s = 0; s < NUM_TYPES; s++) begin
        stab_bits_t outcome = pkt.outcomes[s] & plaq_mask(s, d);
        late_defects[p][s] = gap ? 0 : count_bits({128'b0, outcome ^ previous[p][s]});
        previous[p][s] = outcome;
      end
      late_outside[p] = outside_bits(pkt, d);
      if (lead == 3) late_undecided[p] = 1;
      else count_past_hold(p);
      return 1;
    endfunction

    local function void count_past_hold(int p);
      for (int s = 0; s < NUM_TYPES; s++) cnt_defects[s] += late_defects[p][s];
      cnt_outside_bits += late_outside[p];
      rounds_past_hold++;
    endfunction

    // Called with the first o_axil_bvalid cycle of a PATCH_CFG write, H + 5 when the weight unit
    // woke for it and H + 4 when it was awake.
    function void settle_cfg_wake(int p, longint taken, bit woke);
      if (change_undecided[p] != null && taken == change_taken[p]) settle_reference(p, woke);
      if (!late_undecided[p] || taken != disable_taken[p]) return;
      late_undecided[p] = 0;
      if (woke) count_past_hold(p);
      else disable_taken[p] = -1;
    endfunction

    local function void close_stream(int p);
      stream_open[p] = 0;
      hold_from[p]   = -1;
      clear_buffer(p);
      if (cfg_pending[p]) begin
        cfg_active[p]  = cfg_written[p].copy();
        cfg_pending[p] = 0;
      end
    endfunction

    // A flush takes every uncommitted round. A final round closes its top, a pending structural
    // change leaves it open.
    local function void close_window(int p, longint close_cycle, close_e kind);
      rk_patch_cfg cfg = cfg_active[p];
      int rounds = buffered_tags[p].size();
      bit structural = cfg_pending[p] && cfg_written[p].structural_differs(cfg);
      bit mode_change = structural && cfg_written[p].enable == cfg.enable &&
          cfg_written[p].distance == cfg.distance;
      bit flush = kind != CLOSE_NORMAL && kind != CLOSE_DISCARD;
      int commit_len = rounds;
      bit top_open = 0;
      bit keep_cut = 0;

      if (kind != CLOSE_DISCARD) apply_weights(p, close_cycle);
      if (kind == CLOSE_NORMAL && !cfg.single_round) begin
        commit_len = cfg.distance;
        top_open   = 1;
        keep_cut   = 1;
      end else if (kind == CLOSE_CHANGE && !cfg.single_round) begin
        top_open = 1;
        keep_cut = mode_change;
      end

      for (int s = 0; s < NUM_TYPES; s++) begin
        rk_job job = new();
        job.patch = p;
        job.stype = s;
        job.seq = seq[p] & 255;
        job.first_round = (kind == CLOSE_DISCARD) ? uncovered_round[p] : base_round[p];
        job.length = (kind == CLOSE_DISCARD) ? 0 : rounds;
        job.commit_len = (kind == CLOSE_DISCARD) ? 0 : commit_len;
        job.top_open = top_open;
        job.prepared = new_stream[p] && prepared[p][s];
        job.bottom_open = first_window[p] && !cfg.single_round && !job.prepared;
        job.reference_erasures = job.prepared ? reference_erasures[p] : '0;
        job.flush = flush;
        job.discard = kind == CLOSE_DISCARD;
        job.single_round = cfg.single_round;
        job.distance = cfg.distance;
        job.predecoder_en = cfg_written[p].predecoder_en;
        job.radius = cfg_written[p].radius;
        job.close_cycle = close_cycle;
        job.new_stream = new_stream[p];
        job.reference = reference_for_residual[p][s];
        job.keep_cut = keep_cut;
        if (kind != CLOSE_DISCARD) begin
          job.events = buffered[p][s];
          job.erasures = buffered_erasures[p];
          job.tags = buffered_tags[p];
          job.weight_space = weight_space[p][s];
          job.weight_time = weight_time[p][s];
        end
        jobs[p][s].push_back(job);
      end

      // Predecoder settings are sealed to this window even without a structural change. A discard
      // is no close for the pending state.
      if (kind != CLOSE_DISCARD) begin
        cfg_active[p].predecoder_en = cfg_written[p].predecoder_en;
        cfg_active[p].radius = cfg_written[p].radius;
        cfg_active[p].basis = cfg_written[p].basis;
        if (!structural) cfg_pending[p] = 0;
      end
      seq[p]++;
      new_stream[p] = 0;
      if (kind == CLOSE_DISCARD || kind == CLOSE_FINAL) return;
      uncovered_round[p] = base_round[p] + rounds[15:0];

      // Advance the window sequence
      if (kind == CLOSE_NORMAL && !cfg.single_round) begin
        for (int k = 0; k < cfg.distance; k++) begin
          for (int s = 0; s < NUM_TYPES; s++) void'(buffered[p][s].pop_front());
          void'(buffered_erasures[p].pop_front());
          void'(buffered_tags[p].pop_front());
        end
        base_round[p] += cfg.distance[15:0];
        first_window[p] = 0;
      end else begin
        base_round[p] += rounds[15:0];
        clear_buffer(p);
      end

      // Structural change after its flush window
      if (kind == CLOSE_CHANGE) begin
        cfg_active[p]  = cfg_written[p].copy();
        cfg_pending[p] = 0;
        if (mode_change) begin
          first_window[p] = 0;
        end else begin
          marked_reference[p] = cfg_active[p].enable && cfg_active[p].distance != cfg.distance;
          stream_open[p] = 0;
          clear_buffer(p);
          if (cfg.enable && !cfg_active[p].enable) begin
            disable_taken[p] = cfg_taken[p];
            disable_distance[p] = cfg.distance;
          end
          if (marked_reference[p]) begin
            change_taken[p] = hold_from[p];
            change_distance[p] = cfg.distance;
          end
        end
      end
      if (!cfg_pending[p]) hold_from[p] = -1;
    endfunction

    // The packet that showed the gap is the reference of the new stream. The frame turns invalid
    // with the discard packets, after the windows that had already closed.
    local function void resynchronise(int p);
      close_window(p, -1, CLOSE_DISCARD);
      stream_open[p] = 0;
      clear_buffer(p);
    endfunction

    // A ring overflow on the last round the patch received. The ring sizes are left to the design,
    // so the test names that round from the interrupt it raised. The round leaves the window it was
    // in and becomes the reference of the new stream.
    function void ring_overflow(int p, rk_syn_packet pkt);
      int last = buffered_tags[p].size() - 1;
      if (!stream_open[p] || last < 0 || buffered_tags[p][last] != pkt.tag) begin
        errors.push_back(
            $sformatf(
            "patch %0d round %0d: ring overflow on a round that is not the last one", p, pkt.round
            ));
        return;
      end
      for (int s = 0; s < NUM_TYPES; s++) void'(buffered[p][s].pop_back());
      void'(buffered_erasures[p].pop_back());
      void'(buffered_tags[p].pop_back());
      cnt_ring_overflows++;
      resynchronise(p);

      stream_open[p] = 1;
      new_stream[p] = 1;
      first_window[p] = !cfg_active[p].single_round;
      prepared[p] = '{0, 0};
      start_basis[p] = -1;
      starts[p]++;
      for (int s = 0; s < NUM_TYPES; s++) reference_for_residual[p][s] = previous[p][s];
      expected_round[p] = pkt.round + 16'd1;
      base_round[p] = pkt.round + 16'd1;
      uncovered_round[p] = pkt.round + 16'd1;
      if (pkt.final_round) close_stream(p);
    endfunction

    // Overload tests cannot predict when a patch resynchronises, so they close its stream and take
    // the frame and sequence number from what the design sent.
    function void restart_patch(int p, int next_seq, qubit_bits_t frames[NUM_TYPES]);
      stream_open[p] = 0;
      change_taken[p] = -1;
      change_undecided[p] = null;
      clear_buffer(p);
      seq[p] = next_seq;
      frame_invalid[p] = 1;
      for (int s = 0; s < NUM_TYPES; s++) begin
        jobs[p][s].delete();
        cut[p][s] = '0;
        cut_free[p][s] = 0;
        frame_bits[p][s] ^= frame[p][s] ^ frames[s];
        frame[p][s] = frames[s];
        history[p][s].invalid = 1;
      end
    endfunction

    // Rebuilds a patch from the packets kept since an overload, taking the round the design chose as
    // the reference of its new stream. Counters were already charged when the packets arrived.
    function bit replay_stream(int p, bit [15:0] reference_round, int next_seq,
                               qubit_bits_t frames[NUM_TYPES]);
      rk_syn_packet kept[$] = accepted[p];
      longint saved_defects[NUM_TYPES] = cnt_defects;
      longint saved_lost = cnt_lost_rounds;
      longint saved_dropped = cnt_dropped;
      longint saved_outside = cnt_outside_bits;
      int start = -1;
      foreach (kept[k]) if (kept[k].round == reference_round && kept[k].beats == 8) start = k;
      if (start < 0) return 0;

      restart_patch(p, next_seq, frames);
      keep_packets[p] = 0;
      replaying = 1;
      for (int k = start; k < kept.size(); k++) accept_packet(kept[k]);
      replaying = 0;

      cnt_defects = saved_defects;
      cnt_lost_rounds = saved_lost;
      cnt_dropped = saved_dropped;
      cnt_outside_bits = saved_outside;
      return 1;
    endfunction

    // HELD WINDOWS

    // No port shows a commit start before the window's header, so the testbench marks it there.
    function void mark_commit_start(int p, int s, int window_seq, longint at);
      foreach (jobs[p][s][k])
      if (jobs[p][s][k].seq == window_seq && jobs[p][s][k].commit_start < 0)
        jobs[p][s][k].commit_start = at;
    endfunction

    // Windows of the lane that have closed and whose commit has not started by the given cycle.
    // The budget takes this count less the window in the engine.
    function int held_windows(int s, longint at);
      int n = 0;
      for (int p = 0; p < NUM_PATCHES; p++)
      foreach (jobs[p][s][k])
      if (!jobs[p][s][k].discard && jobs[p][s][k].close_cycle <= at &&
          (jobs[p][s][k].commit_start < 0 || jobs[p][s][k].commit_start > at))
        n++;
      return n;
    endfunction

    // LANE RESULTS

    function bit has_job(int p, int s);
      return jobs[p][s].size() != 0;
    endfunction

    function rk_job peek_job(int p, int s);
      return jobs[p][s][0];
    endfunction

    // Decodes the oldest closed window of a patch and type. A failed status is taken from the
    // design only when the test allows overruns.
    function rk_update_exp next_update(int p, int s, int design_status);
      rk_job job = jobs[p][s].pop_front();
      rk_update_exp exp = new();
      rk_ref_window window;
      rk_ref_result result;
      rk_predecoder predecoder;
      stab_bits_t cut_in;
      stab_bits_t cut_out = '0;
      stab_bits_t loaded_sum = '0;
      stab_bits_t bottom;
      stab_bits_t loaded[$];
      int toggle_list[$];
      bit round_parity[$];
      qubit_bits_t support;
      bit failed;

      frame_changes++;
      exp.patch = p;
      exp.stype = s;
      exp.seq = job.seq;
      exp.first_round = job.first_round;
      exp.flush = job.flush;
      exp.close_cycle = job.close_cycle;
      exp.commit_len = job.commit_len;
      exp.distance = job.distance;
      exp.toggles = '0;
      exp.new_stream = job.new_stream;
      exp.prepared = job.prepared;

      if (job.discard) begin
        exp.status = STATUS_DISCARDED;
        failed_last[p][s] = 0;
        cut_free[p][s] = 0;
        cnt_failed++;
        exp.close_cycle = -1;
        frame_invalid[p] = 1;
        history[p][s].invalid = 1;
        cut[p][s] = '0;
        return exp;
      end

      // Window graph
      if (job.new_stream) begin
        failed_last[p][s] = 0;
        cut_free[p][s] = 0;
        cut_in = '0;
        stream_frame[p][s] = frame[p][s];
        offset[p][s] = job.reference ^ syndrome(s, job.distance, frame[p][s]);
      end else if (cut_free[p][s]) begin
        return free_update(job, exp, design_status);
      end else begin
        cut_in = cut[p][s];
      end
      window = new();
      window.stype = s;
      window.distance = job.distance;
      window.length = job.length;
      window.commit_len = job.commit_len;
      window.top_open = job.top_open;
      window.bottom_open = job.bottom_open;
      window.single_round = job.single_round;
      for (int t = 0; t < job.length; t++) begin
        stab_bits_t events = job.events[t];
        if (t == 0) events ^= cut_in;
        loaded.push_back(events);
        for (int b = 0; b < 128; b++) if (events[b]) window.defects.push_back(t * 128 + b);
        // A prepared reference's flags join round 0 of its own type, each edge once.
        for (int q = 0; q < 256; q++)
        if (job.erasures[t][q] || (t == 0 && job.reference_erasures[q]))
          window.erasures.push_back(t * 256 + q);
      end
      window.weight_space = job.weight_space;
      window.weight_time  = job.weight_time;
      for (int t = 0; t < job.commit_len; t++) loaded_sum ^= loaded[t];

      // Predecoder, then the engine on what it escalates
      if (job.predecoder_en) begin
        predecoder = new();
        predecoder.run(window, job.radius);
        window.defects = predecoder.escalated;
      end
      cnt_escalations[s] += window.defects.size();
      result = rk_ref_decode(window);
      if (verbose)
        $display(
            "model patch %0d type %0d seq %0d W %0d C %0d top %0d bottom %0d prepared %0d defects %p erasures %p toggles %p cut %p",
            p,
            s,
            job.seq,
            job.length,
            job.commit_len,
            job.top_open,
            job.bottom_open,
            job.prepared,
            window.defects,
            window.erasures,
            result.toggles,
            result.cut
        );
      toggle_list = result.toggles;
      foreach (result.cut[k]) cut_out[result.cut[k]] ^= 1;
      if (job.predecoder_en) begin
        foreach (predecoder.toggles[k]) toggle_list.push_back(predecoder.toggles[k]);
        foreach (predecoder.cut[k]) cut_out[predecoder.cut[k]] ^= 1;
      end

      failed = failures_allowed[p] && design_status == STATUS_FAILED;
      // A failed window folds its commit region into the cut. When a resynchronisation finds it
      // closed, as a second failure in a row always does, the cut it leaves is free, so the windows
      // behind it up to the discard are decoded by the design alone.
      if (failed) begin
        toggle_list.delete();
        cut_out = loaded_sum;
        cut_free[p][s] = failed_last[p][s] || discard_waits(p, s);
        exp.status = STATUS_FAILED;
        cnt_failed++;
        cnt_overruns++;
        frame_invalid[p] = 1;
        history[p][s].invalid = 1;
      end else begin
        exp.status = STATUS_OK;
        cnt_committed++;
      end

      // Net toggles and per-round logical parity
      support = logical_support(s, job.distance);
      for (int t = 0; t < job.commit_len; t++) round_parity.push_back(0);
      foreach (toggle_list[k]) begin
        int t = toggle_list[k] >> 8;
        int q = toggle_list[k] & 255;
        if (t >= job.commit_len) begin
          errors.push_back(
              $sformatf("reference decoder returned toggle round %0d past C=%0d", t, job.commit_len
              ));
          continue;
        end
        exp.toggles[q] ^= 1;
        if (support[q]) round_parity[t] ^= 1;
      end
      history[p][s].commit(job.first_round, job.commit_len, round_parity);

      // Corrections must account for every committed defect except those matched to the bottom.
      bottom = loaded_sum ^ syndrome(s, job.distance, exp.toggles) ^ cut_out;
      if (bottom != 0 && !job.bottom_open && !failed)
        errors.push_back(
            $sformatf(
            "patch %0d type %0d seq %0d: corrections leave syndrome %h", p, s, job.seq, bottom));
      offset[p][s] ^= bottom;
      frame[p][s] ^= exp.toggles;
      frame_bits[p][s] ^= exp.toggles;

      exp.check_residual = 1;
      exp.residual_tag = job.tags[job.commit_len-1];
      exp.pending = offset[p][s] ^ cut_out;
      exp.stream_end = job.flush && !job.top_open;
      // A failed window folds into the cut bitmap in every mode. A new stream ignores the bitmap.
      cut[p][s] = (job.keep_cut || failed) ? cut_out : '0;
      failed_last[p][s] = failed;
      return exp;
    endfunction

    // A resynchronisation that came after this window closed has queued its discard behind it.
    local function bit discard_waits(int p, int s);
      foreach (jobs[p][s][k]) if (jobs[p][s][k].discard) return 1;
      return 0;
    endfunction

    // A window behind a free cut takes its status from the design and its toggles from
    // take_free_toggles. Its own cut is free in turn, so the next window is free as well.
    local function rk_update_exp free_update(rk_job job, rk_update_exp exp, int design_status);
      int p = job.patch;
      int s = job.stype;
      bit failed = design_status == STATUS_FAILED;
      exp.free = 1;
      exp.status = failed ? STATUS_FAILED : STATUS_OK;
      if (failed) begin
        cnt_failed++;
        cnt_overruns++;
        frame_invalid[p] = 1;
        history[p][s].invalid = 1;
      end else begin
        cnt_committed++;
      end
      free_windows++;
      failed_last[p][s] = failed;
      exp.check_residual = 0;
      exp.stream_end = job.flush && !job.top_open;
      return exp;
    endfunction

    // The toggles of a free window, as the design sent them. Only their sum over the commit region
    // is known, so it goes to the last committed round and the rounds before it are marked.
    function void take_free_toggles(rk_update_exp exp, qubit_bits_t toggles);
      int p = exp.patch;
      int s = exp.stype;
      bit round_parity[$];
      for (int t = 0; t < exp.commit_len; t++) round_parity.push_back(0);
      if (exp.commit_len > 0) round_parity[exp.commit_len-1] = ^(toggles & logical_support(s, exp.distance));
      for (int t = 0; t + 1 < exp.commit_len; t++)
        free_rounds[p][s].push_back(exp.first_round + t[15:0]);
      history[p][s].commit(exp.first_round, exp.commit_len, round_parity);
      exp.toggles = toggles;
      frame[p][s] ^= toggles;
      frame_bits[p][s] ^= toggles;
    endfunction

    // FRAME READOUT

    // Frame 0 holds the X frame bits, which the Z lane commits. Row and column 15 read 0.
    function bit [31:0] frame_word(int p, int frame_select, int word);
      qubit_bits_t bits = frame_bits[p][(frame_select==0)?1 : 0] & qubit_mask(15);
      return bits[word*32+:32];
    endfunction

    // LOGICAL READOUT

    // A LOGICAL_REQ taken in cycle H gets SLVERR while the previous request is unanswered or its
    // response is valid from a cycle after H + 1.
    function int write_logical(bit [31:0] value, longint taken);
      if (request_open && !(request_answered && taken >= request_valid - 1)) return 2;
      request_open = 1;
      request_answered = 0;
      request_taken = taken;
      request_patch = value[1:0];
      request_basis = value[2];
      request_raw = value[3];
      request_round = value[31:16];
      request_seen_changes = -1;
      return 0;
    endfunction

    // A FRAME_CLEAR written in cycle H comes after the update packets whose TLAST handshake is in
    // cycle H + 1 or earlier.
    function void write_frame_clear(bit [3:0] patches, longint taken);
      if (clear_patches != 0) frame_clear(clear_patches);
      clear_patches = patches;
      clear_due = taken + 1;
    endfunction

    // Called once per cycle, after the update packets whose TLAST handshake is in that cycle. The
    // request is answered from the frame as it stands after cycle max(H + 1, t), t being the TLAST
    // handshake that completes the named round, and its response is valid 4 cycles later.
    function void frame_tick(longint at);
      rk_logical_history h;
      bit parity;
      if (clear_patches != 0 && at >= clear_due) begin
        frame_clear(clear_patches);
        clear_patches = 0;
      end
      if (!request_open || request_answered || at < request_taken + 1) return;
      if (request_seen_changes == frame_changes) return;
      request_seen_changes = frame_changes;
      h = history[request_patch][(request_basis==0)?1 : 0];
      if (h.covering_index(request_round) == -1) return;
      h.answer(request_round, h.rounds.size() - 1, parity, request_expired);
      foreach (free_rounds[request_patch][(request_basis==0)?1 : 0][k])
      if (free_rounds[request_patch][(request_basis==0)?1 : 0][k] == request_round && !request_expired)
        errors.push_back($sformatf(
                         "logical request for round %0d of patch %0d, inside a window whose corrections are free",
                         request_round,
                         request_patch
                         ));
      request_result = request_raw ^ parity;
      request_invalid = frame_invalid[request_patch];
      request_answered = 1;
      request_valid = at + 4;
      if (verbose)
        $display(
            "model logical request of cycle %0d answered after cycle %0d: %0d %0d %0d",
            request_taken,
            at,
            request_result,
            request_invalid,
            request_expired
        );
    endfunction

    // Returns 1 and the response once the last request taken has been answered.
    function bit logical_response(output bit result, output bit invalid, output bit expired,
                                  output longint valid_from);
      result = request_result;
      invalid = request_invalid;
      expired = request_expired;
      valid_from = request_valid;
      return request_open && request_answered;
    endfunction
  endclass

endpackage
