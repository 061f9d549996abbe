package rk_ref_decoder_pkg;

  // ADDRESSES
  localparam int REF_NODES = 4096;
  localparam int REF_BOUNDARY = REF_NODES - 1;
  localparam int REF_SPACE_EDGES = 32 * 256;  // key t * 256 + r * 16 + c
  localparam int REF_EDGES = REF_SPACE_EDGES + 32 * 128;  // time keys follow, base + t * 128 + stab
  localparam int REF_BOTTOM_T = 31;  // down edge of round 0
  localparam int REF_NUM_DIRS = 6;
  localparam int REF_STEP_LIMIT = 4096;

  typedef enum int {
    REF_UP   = 0,
    REF_DOWN = 1,
    REF_PP   = 2,
    REF_PM   = 3,
    REF_MP   = 4,
    REF_MM   = 5
  } ref_dir_e;

  // LATTICE
  function automatic int rk_ref_stab_j(int stype, int i, int jj);
    return 2 * jj + ((i ^ stype) & 1);
  endfunction

  function automatic bit rk_ref_plaq_exists(int stype, int d, int i, int j);
    if (((i + j) & 1) != stype) return 0;
    if (stype == 0) return i >= 0 && i <= d && j >= 1 && j <= d - 1;
    return i >= 1 && i <= d - 1 && j >= 0 && j <= d;
  endfunction

  function automatic bit rk_ref_stab_exists(int stype, int d, int stab);
    int i = stab >> 3;
    int jj = stab & 7;
    return rk_ref_plaq_exists(stype, d, i, rk_ref_stab_j(stype, i, jj));
  endfunction

  function automatic bit rk_ref_qubit_exists(int d, int r, int c);
    return r >= 0 && r < d && c >= 0 && c < d;
  endfunction

  // Plaquettes of one type on data qubit (r, c): a on row r, b on row r + 1, -1 for the boundary
  function automatic void rk_ref_qubit_ends(int stype, int d, int r, int c, output int a,
                                            output int b);
    int ja = (((r ^ stype) & 1) == (c & 1)) ? c : c + 1;
    int jb = (ja == c) ? c + 1 : c;
    a = rk_ref_plaq_exists(stype, d, r, ja) ? r * 8 + (ja >> 1) : -1;
    b = rk_ref_plaq_exists(stype, d, r + 1, jb) ? (r + 1) * 8 + (jb >> 1) : -1;
  endfunction

  // Data qubit and neighbour of a diagonal, as row and column offsets from the plaquette
  function automatic void rk_ref_diag(int dir, output int dr, output int dc, output int di,
                                      output int dj);
    case (dir)
      REF_PP: begin
        dr = 0;
        dc = 0;
        di = 1;
        dj = 1;
      end
      REF_PM: begin
        dr = 0;
        dc = -1;
        di = 1;
        dj = -1;
      end
      REF_MP: begin
        dr = -1;
        dc = 0;
        di = -1;
        dj = 1;
      end
      default: begin
        dr = -1;
        dc = -1;
        di = -1;
        dj = -1;
      end
    endcase
  endfunction

  // WINDOW AND RESULT
  class rk_ref_window;
    int stype;  // 0 X plaquettes (Z frame bits), 1 Z plaquettes
    int distance;
    int length;
    int commit_len;
    bit top_open;
    bit bottom_open;
    bit single_round;
    int defects[$];  // t * 128 + i * 8 + jj, ascending
    int erasures[$];  // t * 256 + r * 16 + c, ascending
    int weight_space[256];  // by r * 16 + c
    int weight_time[128];  // by i * 8 + jj

    function new();
      stype = 0;
      distance = 3;
      length = 6;
      commit_len = 3;
      top_open = 1;
      bottom_open = 0;
      single_round = 0;
      foreach (weight_space[k]) weight_space[k] = 2;
      foreach (weight_time[k]) weight_time[k] = 2;
    endfunction
  endclass

  class rk_ref_result;
    int toggles[$];  // t * 256 + r * 16 + c, t < C, ascending
    int cut[$];  // i * 8 + jj, ascending
    int frontier_visits;
    int unions;
    int cluster_nodes;
    int growth_steps;
    int max_frontier;  // longest frontier list F(k)
    int max_fusion;  // most nodes with a full edge in one growth step
    int check_errors;  // failed internal checks, each also reported with $error
  endclass

  // ENGINE
  class rk_ref_engine;
    rk_ref_window window;
    rk_ref_result result;

    int parent[REF_NODES];
    int size[REF_NODES];
    bit parity[REF_NODES];
    bit boundary[REF_NODES];
    bit member[REF_NODES];
    bit defect[REF_NODES];
    int defect_count[REF_NODES];  // per root, summed at every merge
    int ring_next[REF_NODES];  // members of a cluster as one circular list
    int growth[REF_EDGES];
    bit erased[REF_SPACE_EDGES];
    int touched[$];
    int active;

    int tree_key[$];
    int tree_a[$];
    int tree_b[$];

    function new(rk_ref_window w);
      window = w;
      result = new();
      foreach (growth[k]) growth[k] = 0;
      foreach (erased[k]) erased[k] = 0;
      foreach (member[k]) begin
        member[k] = 0;
        defect[k] = 0;
      end
      active = 0;
    endfunction

    function void fail(string what);
      result.check_errors++;
      $error("rk_ref_decode: %s", what);
    endfunction

    // Edge of node n in direction dir: key, far end (REF_BOUNDARY for a boundary edge), weight
    function bit edge_of(int n, int dir, output int key, output int other, output int weight);
      int t = n >> 7;
      int i = (n >> 3) & 15;
      int jj = n & 7;
      int stab = n & 127;
      int j = rk_ref_stab_j(window.stype, i, jj);
      key = 0;
      other = REF_BOUNDARY;
      weight = 0;
      if (dir == REF_UP || dir == REF_DOWN) begin
        if (window.single_round) return 0;
        weight = window.weight_time[stab];
        if (dir == REF_UP) begin
          key = REF_SPACE_EDGES + t * 128 + stab;
          if (t < window.length - 1) other = n + 128;
          else if (!window.top_open) return 0;
        end else begin
          if (t > 0) begin
            key   = REF_SPACE_EDGES + (t - 1) * 128 + stab;
            other = n - 128;
          end else if (window.bottom_open) begin
            key = REF_SPACE_EDGES + REF_BOTTOM_T * 128 + stab;
          end else begin
            return 0;
          end
        end
        return 1;
      end else begin
        int dr, dc, di, dj;
        int r, c, ni, nj;
        rk_ref_diag(dir, dr, dc, di, dj);
        r = i + dr;
        c = j + dc;
        if (!rk_ref_qubit_exists(window.distance, r, c)) return 0;
        key = t * 256 + r * 16 + c;
        weight = erased[key] ? 0 : window.weight_space[r*16+c];
        ni = i + di;
        nj = j + dj;
        if (rk_ref_plaq_exists(window.stype, window.distance, ni, nj))
          other = t * 128 + ni * 8 + (nj >> 1);
        return 1;
      end
    endfunction

    function void make_member(int n, bit is_defect);
      member[n] = 1;
      defect[n] = is_defect;
      parent[n] = n;
      size[n] = 1;
      parity[n] = is_defect;
      boundary[n] = 0;
      defect_count[n] = is_defect;
      ring_next[n] = n;
      touched.push_back(n);
      if (is_defect) active++;
    endfunction

    function int find(int n);
      int root = n;
      int step = 0;
      while (parent[root] != root) begin
        root = parent[root];
        step++;
        if (step > REF_NODES) begin
          fail($sformatf("parent loop at node %0d", n));
          return root;
        end
      end
      while (parent[n] != root) begin
        int up = parent[n];
        parent[n] = root;
        n = up;
      end
      return root;
    endfunction

    function bit is_active(int root);
      return parity[root] && !boundary[root];
    endfunction

    // Fuse one full edge. Returns 1 when the far end joined a cluster for the first time.
    function bit fuse(int n, int key, int other);
      int root_a, root_b, winner, loser, swap;
      bit fresh = 0;
      bit merged_parity;
      if (!member[other]) begin
        make_member(other, 0);
        fresh = 1;
      end
      root_a = find(n);
      root_b = find(other);
      if (root_a == root_b) return fresh;

      // root choice
      if (root_a == REF_BOUNDARY || root_b == REF_BOUNDARY) begin
        winner = REF_BOUNDARY;
        loser  = (root_a == REF_BOUNDARY) ? root_b : root_a;
      end else if (size[root_a] != size[root_b]) begin
        winner = (size[root_a] > size[root_b]) ? root_a : root_b;
        loser  = (winner == root_a) ? root_b : root_a;
      end else begin
        winner = (root_a < root_b) ? root_a : root_b;
        loser  = (winner == root_a) ? root_b : root_a;
      end

      // merge
      if (is_active(root_a)) active--;
      if (is_active(root_b)) active--;
      merged_parity = parity[root_a] ^ parity[root_b];
      parent[loser] = winner;
      size[winner] += size[loser];
      parity[winner]   = merged_parity;
      boundary[winner] = boundary[root_a] | boundary[root_b];
      defect_count[winner] += defect_count[loser];
      if (parity[winner] != defect_count[winner][0])
        fail($sformatf(
             "parity of root %0d is %0d after a merge, cluster holds %0d defects",
             winner,
             parity[winner],
             defect_count[winner]
             ));
      if (is_active(winner)) active++;
      swap = ring_next[winner];
      ring_next[winner] = ring_next[loser];
      ring_next[loser] = swap;

      tree_key.push_back(key);
      tree_a.push_back(n);
      tree_b.push_back(other);
      result.unions++;
      return fresh;
    endfunction

    // LOAD
    function void load(ref int frontier[$]);
      int last = -1;
      parent[REF_BOUNDARY] = REF_BOUNDARY;
      size[REF_BOUNDARY] = 1;
      parity[REF_BOUNDARY] = 0;
      boundary[REF_BOUNDARY] = 1;
      member[REF_BOUNDARY] = 1;
      defect[REF_BOUNDARY] = 0;
      defect_count[REF_BOUNDARY] = 0;
      ring_next[REF_BOUNDARY] = REF_BOUNDARY;

      foreach (window.defects[k]) begin
        int n = window.defects[k];
        if (n <= last) fail($sformatf("defect %0d out of order", n));
        last = n;
        if (!member[n]) begin
          make_member(n, 1);
          frontier.push_back(n);
        end
      end

      last = -1;
      foreach (window.erasures[k]) begin
        int e = window.erasures[k];
        if (e <= last) fail($sformatf("erasure %0d out of order", e));
        last = e;
        erased[e] = 1;
      end

      foreach (window.erasures[k]) begin
        int e = window.erasures[k];
        int t = e >> 8;
        int a, b, node_a, node_b;
        rk_ref_qubit_ends(window.stype, window.distance, (e >> 4) & 15, e & 15, a, b);
        node_a = (a < 0) ? REF_BOUNDARY : t * 128 + a;
        node_b = (b < 0) ? REF_BOUNDARY : t * 128 + b;
        if (node_a != REF_BOUNDARY && !member[node_a]) begin
          make_member(node_a, 0);
          frontier.push_back(node_a);
        end
        if (fuse(node_a, e, node_b)) frontier.push_back(node_b);
      end
    endfunction

    // GROW AND FUSE
    function void grow(ref int frontier[$]);
      int fuse_node[$];
      int fuse_dir[$];
      int next[$];
      int fusing_nodes;
      result.max_frontier = frontier.size();
      while (active > 0) begin
        if (result.growth_steps >= REF_STEP_LIMIT) begin
          fail("growth does not terminate");
          return;
        end
        result.growth_steps++;
        fuse_node.delete();
        fuse_dir.delete();
        next.delete();

        foreach (frontier[k]) begin
          int n = frontier[k];
          bit grows = is_active(find(n));
          bit left = 0;
          result.frontier_visits++;
          for (int dir = 0; dir < REF_NUM_DIRS; dir++) begin
            int key, other, weight;
            if (!edge_of(n, dir, key, other, weight)) continue;
            if (growth[key] >= weight) continue;
            if (grows) begin
              growth[key]++;
              if (growth[key] == weight) begin
                fuse_node.push_back(n);
                fuse_dir.push_back(dir);
              end else begin
                left = 1;
              end
            end else begin
              left = 1;
            end
          end
          if (left) next.push_back(n);
        end

        fusing_nodes = 0;
        foreach (fuse_node[k]) if (k == 0 || fuse_node[k] != fuse_node[k-1]) fusing_nodes++;
        if (fusing_nodes > result.max_fusion) result.max_fusion = fusing_nodes;

        foreach (fuse_node[k]) begin
          int key, other, weight;
          void'(edge_of(fuse_node[k], fuse_dir[k], key, other, weight));
          if (fuse(fuse_node[k], key, other)) next.push_back(other);
        end
        frontier = next;
        if (frontier.size() > result.max_frontier) result.max_frontier = frontier.size();
      end
    endfunction

    // PEEL
    function void peel(ref int correction[$]);
      int adjacent[int][$];
      bit visited[REF_NODES];
      bit odd[REF_NODES];
      int via[REF_NODES];
      int above[REF_NODES];
      int roots[$];

      foreach (visited[k]) visited[k] = 0;
      foreach (tree_key[e]) begin
        adjacent[tree_a[e]].push_back(e);
        adjacent[tree_b[e]].push_back(e);
      end

      // Boundary tree first, then one tree per remaining cluster, rooted at its union-find root.
      roots.push_back(REF_BOUNDARY);
      foreach (touched[k]) roots.push_back(find(touched[k]));

      foreach (roots[k]) begin
        int root = roots[k];
        int stack[$];
        int order[$];
        if (visited[root]) continue;
        visited[root] = 1;
        via[root] = -1;
        stack.push_back(root);
        while (stack.size() > 0) begin
          int n = stack.pop_back();
          order.push_back(n);
          odd[n] = defect[n];
          if (adjacent.exists(n)) begin
            foreach (adjacent[n][h]) begin
              int e = adjacent[n][h];
              int m = (tree_a[e] == n) ? tree_b[e] : tree_a[e];
              if (e == via[n]) continue;
              if (visited[m]) begin
                fail($sformatf("tree edge %0d closes a cycle at node %0d", tree_key[e], m));
                continue;
              end
              visited[m] = 1;
              via[m] = e;
              above[m] = n;
              stack.push_back(m);
            end
          end
        end
        for (int k2 = order.size() - 1; k2 >= 0; k2--) begin
          int n = order[k2];
          if (via[n] < 0) continue;
          if (odd[n]) begin
            correction.push_back(tree_key[via[n]]);
            odd[above[n]] ^= 1;
          end
        end
        if (root != REF_BOUNDARY && odd[root])
          fail($sformatf("cluster of root %0d ends with odd parity", root));
      end

      foreach (touched[k])
      if (!visited[touched[k]]) fail($sformatf("node %0d is in no tree", touched[k]));
    endfunction

    // CHECKS
    function void check_clusters();
      int count = 0;
      int nodes_to_check[$] = touched;
      nodes_to_check.push_back(REF_BOUNDARY);
      foreach (nodes_to_check[k]) begin
        int n = nodes_to_check[k];
        int root = find(n);
        if (root == n) begin
          int m = n;
          int defects = 0;
          int nodes = 0;
          bit seen_root = 0;
          do begin
            if (find(m) != root) fail($sformatf("node %0d listed under root %0d", m, root));
            defects += defect[m];
            nodes++;
            m = ring_next[m];
          end while (m != n && nodes <= REF_NODES);
          if (defects[0] != parity[root]) fail($sformatf("root %0d parity wrong", root));
          if (n != REF_BOUNDARY && nodes != size[root])
            fail($sformatf("root %0d size %0d, %0d nodes", root, size[root], nodes));
          if (is_active(root)) count++;
        end
      end
      if (count != 0 || active != 0) fail($sformatf("%0d clusters still active", count));
    endfunction

    function void check_syndrome(const ref int correction[$]);
      bit flips[REF_NODES];
      foreach (flips[k]) flips[k] = 0;
      foreach (correction[k]) begin
        int key = correction[k];
        if (key < REF_SPACE_EDGES) begin
          int a, b;
          int t = key >> 8;
          rk_ref_qubit_ends(window.stype, window.distance, (key >> 4) & 15, key & 15, a, b);
          if (a >= 0) flips[t*128+a] ^= 1;
          if (b >= 0) flips[t*128+b] ^= 1;
        end else begin
          int t = (key - REF_SPACE_EDGES) >> 7;
          int stab = key & 127;
          if (t == REF_BOTTOM_T) begin
            flips[stab] ^= 1;
          end else begin
            flips[t*128+stab] ^= 1;
            if (t + 1 < window.length) flips[(t+1)*128+stab] ^= 1;
          end
        end
      end
      for (int n = 0; n < REF_BOUNDARY; n++)
      if (flips[n] != defect[n])
        fail($sformatf("correction leaves syndrome %0d at node %0d", flips[n] ^ defect[n], n));
    endfunction

    // COMMIT FILTER
    function void commit(const ref int correction[$]);
      int space[$];
      int cut  [$];
      foreach (correction[k]) begin
        int key = correction[k];
        if (key < REF_SPACE_EDGES) begin
          if ((key >> 8) < window.commit_len) space.push_back(key);
        end else begin
          int t = (key - REF_SPACE_EDGES) >> 7;
          if (t == window.commit_len - 1) cut.push_back(key & 127);
        end
      end
      space.sort();
      cut.sort();
      result.toggles = space;
      result.cut = cut;
    endfunction

    // TRACE
    function string node_text(int n);
      if (n == REF_BOUNDARY) return "B";
      return $sformatf(
          "(%0d,%0d,%0d)", n >> 7, (n >> 3) & 15, rk_ref_stab_j(window.stype, (n >> 3) & 15, n & 7)
      );
    endfunction

    function string edge_text(int key);
      int t;
      if (key < REF_SPACE_EDGES)
        return $sformatf("q%0d(%0d,%0d)", key >> 8, (key >> 4) & 15, key & 15);
      t = (key - REF_SPACE_EDGES) >> 7;
      if (t == REF_BOTTOM_T) return $sformatf("down%s", node_text(key & 127));
      return $sformatf("up%s", node_text(t * 128 + (key & 127)));
    endfunction

    // Defects, clusters and corrections of the window, one line each
    function void trace(const ref int correction[$]);
      string text = "";
      bit listed[int];
      $display("TRACE window type %0d d %0d W %0d C %0d top %0d bottom %0d", window.stype,
               window.distance, window.length, window.commit_len, window.top_open,
               window.bottom_open);
      foreach (window.defects[k]) text = {text, " ", node_text(window.defects[k])};
      $display("TRACE   defects%s", text);
      foreach (touched[k]) begin
        int root = find(touched[k]);
        if (listed.exists(root)) continue;
        listed[root] = 1;
        text = "";
        foreach (touched[m])
        if (find(touched[m]) == root && defect[touched[m]])
          text = {text, " ", node_text(touched[m])};
        $display("TRACE   cluster %s nodes %0d defects%s", node_text(root), size[root], text);
      end
      text = "";
      foreach (correction[k]) text = {text, " ", edge_text(correction[k])};
      $display("TRACE   correction%s", text);
      text = "";
      foreach (result.toggles[k]) text = {text, " ", edge_text(result.toggles[k])};
      foreach (result.cut[k]) text = {text, " cut", node_text(result.cut[k])};
      $display("TRACE   committed%s", text);
    endfunction

    function void run();
      int frontier  [$];
      int correction[$];
      load(frontier);
      grow(frontier);
      result.cluster_nodes = touched.size();
      check_clusters();
      peel(correction);
      check_syndrome(correction);
      commit(correction);
      if ($test$plusargs("REF_TRACE")) trace(correction);
    endfunction
  endclass

  function automatic rk_ref_result rk_ref_decode(rk_ref_window w);
    rk_ref_engine engine = new(w);
    engine.run();
    return engine.result;
  endfunction

endpackage
