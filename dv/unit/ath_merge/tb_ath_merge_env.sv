// Leaf drivers, root checker and test cases for one merge tree instance

module tb_ath_merge_env #(
    parameter int unsigned KEY_W = 35,
    parameter int unsigned SEED = 1,
    parameter string NAME = "key35"
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_passed,
    output int   o_failed
);

  localparam int unsigned TAG_W = 11;
  localparam int WAYS = 8;
  localparam int MAX_RUN = 128;
  localparam int IDX_W = 10;  // index inside a group, up to 8 x 128
  localparam longint unsigned KEY_MAX = (64'd1 << KEY_W) - 1;

  typedef logic [KEY_W-1:0] key_t;

  typedef struct packed {
    logic empty;
    logic last;
    key_t key;
    logic [TAG_W-1:0] tag;
  } elem_t;

  // Key patterns
  typedef enum int {
    KEYS_RANDOM,
    KEYS_EQUAL,
    KEYS_NARROW,
    KEYS_ONE_GROUP
  } key_mode_e;

  logic rst_n;
  logic [WAYS-1:0] leaf_valid;
  logic [WAYS-1:0] leaf_ready;
  key_t leaf_key[WAYS];
  logic [TAG_W-1:0] leaf_tag[WAYS];
  logic [WAYS-1:0] leaf_last;
  logic [WAYS-1:0] leaf_empty;
  logic root_valid;
  logic root_ready;
  key_t root_key;
  logic [TAG_W-1:0] root_tag;
  logic root_last;
  logic root_empty;

  ath_merge #(
      .KEY_W(KEY_W),
      .TAG_W(TAG_W)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_leaf_valid(leaf_valid),
      .o_leaf_ready(leaf_ready),
      .i_leaf_key  (leaf_key),
      .i_leaf_tag  (leaf_tag),
      .i_leaf_last (leaf_last),
      .i_leaf_empty(leaf_empty),
      .o_root_valid(root_valid),
      .i_root_ready(root_ready),
      .o_root_key  (root_key),
      .o_root_tag  (root_tag),
      .o_root_last (root_last),
      .o_root_empty(root_empty)
  );

  // Stimulus and expected streams
  elem_t leaf_q[WAYS][$];
  elem_t expect_q[$];
  int valid_pct;
  int ready_pct;
  int cycle;
  int errors;

  // Root statistics
  int root_count;
  int first_xfer_cycle;
  int last_xfer_cycle;
  int max_gap;
  int group_ends;
  int first_leaf_cycle;

  // Leaf drivers
  always @(posedge i_clk) begin
    for (int leaf = 0; leaf < WAYS; leaf++) begin
      if (!rst_n) begin
        leaf_valid[leaf] <= 1'b0;
      end else if (!leaf_valid[leaf] || leaf_ready[leaf]) begin
        if (leaf_q[leaf].size() > 0 && $urandom_range(99) < 32'(valid_pct)) begin
          elem_t next;
          next = leaf_q[leaf].pop_front();
          leaf_valid[leaf] <= 1'b1;
          leaf_key[leaf]   <= next.key;
          leaf_tag[leaf]   <= next.tag;
          leaf_last[leaf]  <= next.last;
          leaf_empty[leaf] <= next.empty;
          if (first_leaf_cycle < 0) begin
            first_leaf_cycle = cycle;
          end
        end else begin
          leaf_valid[leaf] <= 1'b0;
          leaf_key[leaf]   <= key_t'($urandom);
          leaf_tag[leaf]   <= TAG_W'($urandom);
          leaf_last[leaf]  <= 1'($urandom);
          leaf_empty[leaf] <= 1'($urandom);
        end
      end
    end
  end

  always @(posedge i_clk) cycle <= cycle + 1;

  // Root sink and checker
  always @(posedge i_clk) begin
    if (!rst_n) begin
      root_ready <= 1'b0;
    end else begin
      root_ready <= $urandom_range(99) < 32'(ready_pct);
      if (root_valid && root_ready) begin
        check_root();
        if (root_count > 0 && cycle - last_xfer_cycle - 1 > max_gap) begin
          max_gap = cycle - last_xfer_cycle - 1;
        end
        if (root_count == 0) begin
          first_xfer_cycle = cycle;
        end
        last_xfer_cycle = cycle;
        root_count = root_count + 1;
        group_ends = group_ends + 32'(root_last);
      end
    end
  end

  task automatic check_root();
    elem_t want;
    logic  match;
    if (expect_q.size() == 0) begin
      errors++;
      $display("%s: unexpected root output key %h tag %0d at cycle %0d", NAME, root_key, root_tag,
               cycle);
      return;
    end
    want  = expect_q.pop_front();
    match = (root_empty == want.empty) && (root_last == want.last);
    if (!want.empty) begin
      match = match && (root_key == want.key) && (root_tag == want.tag);
    end
    if (!match) begin
      errors++;
      if (errors < 10) begin
        $display("%s: root mismatch at cycle %0d: got %h/%0d/%0d/%0d, expected %h/%0d/%0d/%0d",
                 NAME, cycle, root_key, root_tag, root_last, root_empty, want.key, want.tag,
                 want.last, want.empty);
      end
    end
  endtask

  // Keys for one run, sorted
  function automatic void draw_run(key_mode_e mode, key_t base, int length, ref key_t keys[$]);
    keys = {};
    for (int i = 0; i < length; i++) begin
      key_t key;
      case (mode)
        KEYS_EQUAL: key = base;
        KEYS_NARROW: key = key_t'(longint'(base) + longint'($urandom_range(3)));
        KEYS_ONE_GROUP: begin
          // Differ from the base in one 4-bit group only
          int group;
          group = $urandom_range((KEY_W - 1) / 4);
          key   = base ^ key_t'(longint'($urandom_range(15)) << (4 * group));
        end
        default: key = key_t'({$urandom, $urandom});
      endcase
      keys.push_back(key);
    end
    keys.sort();
  endfunction

  // One group on all leaves, with the reference merge of the group
  task automatic add_group(key_mode_e mode, int min_len, int max_len, int empty_pct,
                           logic [WAYS-1:0] force_empty);
    key_t base;
    logic [TAG_W-1:0] tag_base;
    logic [TAG_W-1:0] tags[$];
    longint unsigned order[$];
    int idx;

    base = (mode == KEYS_NARROW) ? key_t'({$urandom, $urandom} % (KEY_MAX - 3))
                                 : key_t'({$urandom, $urandom});
    tag_base = TAG_W'($urandom);
    idx = 0;
    for (int leaf = 0; leaf < WAYS; leaf++) begin
      if (force_empty[leaf] || $urandom_range(99) < 32'(empty_pct)) begin
        leaf_q[leaf].push_back('{empty: 1'b1, last: 1'b1, key: key_t'($urandom),
                               tag: TAG_W'($urandom)});
      end else begin
        key_t keys[$];
        draw_run(mode, base, int'($urandom_range(max_len - min_len)) + min_len, keys);
        foreach (keys[i]) begin
          logic [TAG_W-1:0] tag;
          tag = tag_base + TAG_W'(idx);
          leaf_q[leaf].push_back('{empty: 1'b0, last: (i == keys.size() - 1), key: keys[i],
                                 tag: tag});
          // Concatenation index breaks key ties, which makes the sort stable
          order.push_back((longint'(keys[i]) << IDX_W) | longint'(idx));
          tags.push_back(tag);
          idx++;
        end
      end
    end

    if (order.size() == 0) begin
      expect_q.push_back('{empty: 1'b1, last: 1'b1, key: '0, tag: '0});
    end else begin
      order.sort();
      foreach (order[i]) begin
        expect_q.push_back('{empty: 1'b0, last: (i == order.size() - 1),
                           key: key_t'(order[i] >> IDX_W), tag: tags[order[i][IDX_W-1:0]]});
      end
    end
  endtask

  task automatic reset_dut();
    @(negedge i_clk);
    rst_n = 1'b0;
    repeat (3) @(posedge i_clk);
    for (int leaf = 0; leaf < WAYS; leaf++) begin
      leaf_q[leaf] = {};
    end
    expect_q = {};
    @(negedge i_clk);
    rst_n = 1'b1;
  endtask

  task automatic clear_stats();
    root_count = 0;
    max_gap = 0;
    group_ends = 0;
    first_leaf_cycle = -1;
  endtask

  // Wait for the expected stream to drain
  task automatic drain(string label, int limit);
    int waited;
    waited = 0;
    while (expect_q.size() > 0 && waited < limit) begin
      @(posedge i_clk);
      waited++;
    end
    if (expect_q.size() > 0) begin
      $display("%s: %s: watchdog after %0d cycles, %0d outputs missing", NAME, label, limit,
               expect_q.size());
      $fatal(1, "%s: %s: watchdog", NAME, label);
    end
    // Idle tail so that any extra output is seen
    repeat (30) @(posedge i_clk);
  endtask

  task automatic score(string label, int groups, int errors_before);
    if (group_ends != groups) begin
      $display("%s: %s: %0d groups expected, %0d seen", NAME, label, groups, group_ends);
      errors++;
    end
    if (errors == errors_before) begin
      o_passed++;
      $display("%s: %s: pass (%0d outputs, %0d groups)", NAME, label, root_count, groups);
    end else begin
      o_failed++;
      $display("%s: %s: FAIL (%0d errors)", NAME, label, errors - errors_before);
    end
  endtask

  task automatic run_case(string label, int groups, key_mode_e mode, int min_len, int max_len,
                          int empty_pct, int v_pct, int r_pct);
    int errors_before;
    int total;
    errors_before = errors;
    clear_stats();
    for (int g = 0; g < groups; g++) begin
      add_group(mode, min_len, max_len, empty_pct, '0);
    end
    total = expect_q.size();
    valid_pct = v_pct;
    ready_pct = r_pct;
    drain(label, 200 + total * 8000 / (v_pct * r_pct / 10 + 1));
    score(label, groups, errors_before);
  endtask

  // Empty runs on every subset of leaves
  task automatic run_empty_subsets(int v_pct, int r_pct);
    int errors_before;
    errors_before = errors;
    clear_stats();
    for (int mask = 0; mask < (1 << WAYS); mask++) begin
      add_group(KEYS_NARROW, 1, 3, 0, WAYS'(mask));
    end
    valid_pct = v_pct;
    ready_pct = r_pct;
    drain("empty leaf subsets", 200000);
    score("empty leaf subsets", 1 << WAYS, errors_before);
  endtask

  // Full rate: after the fill latency the root must deliver every cycle
  task automatic run_throughput(string label, int groups, key_mode_e mode, int min_len, int max_len,
                                int empty_pct);
    int errors_before;
    int total;
    errors_before = errors;
    clear_stats();
    for (int g = 0; g < groups; g++) begin
      add_group(mode, min_len, max_len, empty_pct, '0);
    end
    total = expect_q.size();
    valid_pct = 100;
    ready_pct = 100;
    drain(label, 200 + 4 * total);
    $display("%s: %s: %0d outputs in %0d cycles after a fill latency of %0d, largest gap %0d",
             NAME, label, root_count, last_xfer_cycle - first_xfer_cycle + 1,
             first_xfer_cycle - first_leaf_cycle, max_gap);
    if (max_gap != 0 || root_count != total) begin
      $display("%s: %s: root idled inside the stream", NAME, label);
      errors++;
    end
    score(label, groups, errors_before);
  endtask

  // Root held off until every buffer in the tree is full, then released
  task automatic run_stall_release();
    int errors_before;
    int total;
    errors_before = errors;
    clear_stats();
    for (int g = 0; g < 30; g++) begin
      add_group(KEYS_NARROW, 1, 12, 20, '0);
    end
    total = expect_q.size();
    valid_pct = 100;
    ready_pct = 0;
    repeat (300) @(posedge i_clk);
    if (root_count != 0) begin
      $display("%s: root stalled: output taken while ready was low", NAME);
      errors++;
    end
    ready_pct = 100;
    drain("root stall and release", 200 + 4 * total);
    score("root stall and release", 30, errors_before);
  endtask

  // Reset while groups are in flight, then a clean case must pass
  task automatic run_reset_mid_traffic();
    int errors_before;
    errors_before = errors;
    clear_stats();
    for (int g = 0; g < 20; g++) begin
      add_group(KEYS_RANDOM, 1, 40, 20, '0);
    end
    valid_pct = 70;
    ready_pct = 60;
    repeat (150) @(posedge i_clk);
    reset_dut();
    // Outputs seen before the reset must already have been correct
    if (errors != errors_before || root_count == 0) begin
      $display("%s: traffic before reset: FAIL (%0d errors, %0d outputs)", NAME,
               errors - errors_before, root_count);
      o_failed++;
    end else begin
      $display("%s: traffic before reset: pass (%0d outputs)", NAME, root_count);
      o_passed++;
    end
    run_case("after reset", 20, KEYS_NARROW, 1, 20, 20, 80, 70);
  endtask

  initial begin
    int unsigned seed;
    rst_n = 1'b0;
    // A run can pick another seed with +seed=N, where seed 1 gives the instance's own SEED
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    seed = seed - 1 + SEED;
    void'($urandom(seed));
    o_done = 1'b0;
    o_passed = 0;
    o_failed = 0;
    errors = 0;
    cycle = 0;
    valid_pct = 0;
    ready_pct = 0;
    root_ready = 1'b0;
    clear_stats();
    reset_dut();

    run_case("random runs", 60, KEYS_RANDOM, 1, 32, 10, 75, 70);
    run_case("equal keys", 30, KEYS_EQUAL, 1, 24, 15, 80, 60);
    run_case("narrow keys", 40, KEYS_NARROW, 1, 24, 15, 60, 80);
    run_case("one-group key differences", 60, KEYS_ONE_GROUP, 1, 20, 5, 85, 85);
    run_empty_subsets(70, 70);
    run_case("empty runs, half the leaves", 80, KEYS_RANDOM, 1, 8, 50, 80, 80);
    run_case("all leaves empty", 20, KEYS_RANDOM, 1, 1, 100, 60, 60);
    run_case("one-element runs", 150, KEYS_NARROW, 1, 1, 0, 70, 70);
    run_case("long runs", 4, KEYS_NARROW, MAX_RUN, MAX_RUN, 0, 90, 80);
    run_case("long runs, equal keys", 2, KEYS_EQUAL, MAX_RUN, MAX_RUN, 0, 80, 90);
    run_case("long runs, random keys", 3, KEYS_RANDOM, MAX_RUN - 20, MAX_RUN, 10, 95, 95);
    run_case("sparse leaves", 40, KEYS_RANDOM, 1, 16, 20, 20, 90);
    run_case("heavy backpressure", 40, KEYS_NARROW, 1, 16, 20, 90, 15);
    run_case("many groups back to back", 400, KEYS_NARROW, 1, 6, 25, 100, 100);
    run_stall_release();
    run_reset_mid_traffic();
    run_throughput("throughput, random runs", 40, KEYS_RANDOM, 1, 40, 10);
    run_throughput("throughput, narrow keys", 20, KEYS_NARROW, 16, 64, 0);
    run_throughput("throughput, short runs and markers", 200, KEYS_NARROW, 1, 2, 40);
    run_throughput("throughput, long runs", 4, KEYS_EQUAL, MAX_RUN, MAX_RUN, 0);

    o_done = 1'b1;
  end

endmodule
