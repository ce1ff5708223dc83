// Pass-level testbench of the run memory with the merge tree
module tb_ath_runmem;
  import ath_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned IDLE_LIMIT = 20_000;
  // Tens of cycles per pass, and the per-batch allowance of the throughput budget
  localparam int unsigned LATENCY_LIMIT = 99;
  localparam int unsigned BATCH_OVERHEAD_LIMIT = 150;
  localparam int unsigned MAX_REPORTED = 10;

  // Key patterns
  localparam int KIND_RANDOM = 0;
  localparam int KIND_SAME = 1;
  localparam int KIND_ASCENDING = 2;
  localparam int KIND_DESCENDING = 3;
  localparam int KIND_FEW = 4;
  localparam int N_KINDS = 5;

  // Output ready modes
  localparam int READY_ALWAYS = 0;
  localparam int READY_RANDOM = 1;
  localparam int READY_STALL = 2;
  localparam int READY_HELD = 3;

  typedef struct packed {
    logic  last;
    pair_t pair;
  } expect_t;

  logic clk;
  logic rst_n;

  // Fill port
  logic fill_valid;
  logic fill_ready;
  sort_elem_t fill_data;

  // Batch unit side
  logic bank0_open;
  logic pass1_start;
  logic pass2_start;
  logic bank0_written;
  logic pass1_read_done;
  logic pass1_write_done;
  logic pass2_read_done;

  // Tree
  logic [MERGE_WAYS-1:0] leaf_valid;
  logic [MERGE_WAYS-1:0] leaf_ready;
  merge_elem_t leaf_data[MERGE_WAYS];
  logic [KEY_W-1:0] leaf_key[MERGE_WAYS];
  logic [SLOT_W-1:0] leaf_tag[MERGE_WAYS];
  logic [MERGE_WAYS-1:0] leaf_last;
  logic [MERGE_WAYS-1:0] leaf_empty;
  logic root_valid;
  logic root_ready;
  merge_elem_t root_data;

  // Output
  logic out_valid;
  logic out_ready;
  sort_elem_t out_data;

  ath_runmem u_runmem (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_fill_valid      (fill_valid),
      .o_fill_ready      (fill_ready),
      .i_fill_data       (fill_data),
      .i_bank0_open      (bank0_open),
      .i_pass1_start     (pass1_start),
      .i_pass2_start     (pass2_start),
      .o_bank0_written   (bank0_written),
      .o_pass1_read_done (pass1_read_done),
      .o_pass1_write_done(pass1_write_done),
      .o_pass2_read_done (pass2_read_done),
      .o_leaf_valid      (leaf_valid),
      .i_leaf_ready      (leaf_ready),
      .o_leaf_data       (leaf_data),
      .i_root_valid      (root_valid),
      .o_root_ready      (root_ready),
      .i_root_data       (root_data),
      .o_out_valid       (out_valid),
      .i_out_ready       (out_ready),
      .o_out_data        (out_data)
  );

  for (genvar leaf = 0; leaf < MERGE_WAYS; leaf++) begin : g_leaf
    assign leaf_key[leaf]   = leaf_data[leaf].pair.key;
    assign leaf_tag[leaf]   = leaf_data[leaf].pair.slot;
    assign leaf_last[leaf]  = leaf_data[leaf].run_last;
    assign leaf_empty[leaf] = leaf_data[leaf].empty;
  end

`ifdef TB_MERGE_MODEL
  // Behavioural stand-in, for bring-up only
  tb_merge_model #(
      .KEY_W(KEY_W),
      .TAG_W(SLOT_W)
  ) u_merge (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_leaf_valid(leaf_valid),
      .o_leaf_ready(leaf_ready),
      .i_leaf_key  (leaf_key),
      .i_leaf_tag  (leaf_tag),
      .i_leaf_last (leaf_last),
      .i_leaf_empty(leaf_empty),
      .o_root_valid(root_valid),
      .i_root_ready(root_ready),
      .o_root_key  (root_data.pair.key),
      .o_root_tag  (root_data.pair.slot),
      .o_root_last (root_data.run_last),
      .o_root_empty(root_data.empty)
  );
`else
  ath_merge #(
      .KEY_W(KEY_W),
      .TAG_W(SLOT_W)
  ) u_merge (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_leaf_valid(leaf_valid),
      .o_leaf_ready(leaf_ready),
      .i_leaf_key  (leaf_key),
      .i_leaf_tag  (leaf_tag),
      .i_leaf_last (leaf_last),
      .i_leaf_empty(leaf_empty),
      .o_root_valid(root_valid),
      .i_root_ready(root_ready),
      .o_root_key  (root_data.pair.key),
      .o_root_tag  (root_data.pair.slot),
      .o_root_last (root_data.run_last),
      .o_root_empty(root_data.empty)
  );
`endif

  // Clock and cycle count
  int unsigned cycle;
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      fail_now("watchdog: run exceeded its cycle limit");
    end
  end

  // Results
  int unsigned n_passed;
  int unsigned n_failed;
  int unsigned n_errors;
  int unsigned test_errors;

  task automatic error(input string msg);
    n_errors++;
    if (n_errors <= MAX_REPORTED) begin
      $display("ERROR @%0d: %s", cycle, msg);
    end
  endtask

  task automatic fail_now(input string msg);
    $display("ERROR @%0d: %s", cycle, msg);
    $display("ath_runmem: %0d passed, %0d failed", n_passed, n_failed + 1);
    $fatal(1, "ath_runmem: stopped");
  endtask

  // Reference model: stable sort by key of the batch in arrival order
  pair_t arrival[BATCH_MAX];
  pair_t work[BATCH_MAX];
  sort_elem_t fill_q[$];
  expect_t root_q[$];
  expect_t out_q[$];
  int unsigned root_pass1_left_q[$];
  int unsigned batch_len_q[$];
  int unsigned batch_kind_q[$];
  int unsigned batches_queued;

  function automatic void sort_span(input int lo, input int hi);
    for (int i = lo + 1; i < hi; i++) begin
      pair_t item;
      int j;
      item = work[i];
      j = i - 1;
      while (j >= lo && work[j].key > item.key) begin
        work[j+1] = work[j];
        j--;
      end
      work[j+1] = item;
    end
  endfunction

  function automatic void sort_chunks(input int n, input int chunk);
    for (int i = 0; i < n; i++) begin
      work[i] = arrival[i];
    end
    for (int lo = 0; lo < n; lo += chunk) begin
      sort_span(lo, (lo + chunk < n) ? lo + chunk : n);
    end
  endfunction

  function automatic key_t random_key();
    return key_t'({$urandom, $urandom});
  endfunction

  // Builds one batch, its fill stream and the expected root and output streams
  task automatic queue_batch(input int n, input int kind);
    key_t base;
    int unsigned slot_start;
    int unsigned slot_step;
    base = random_key();
    slot_start = $urandom_range(0, N_SLOTS - 1);
    slot_step = 2 * $urandom_range(0, N_SLOTS / 2 - 1) + 1;
    for (int i = 0; i < n; i++) begin
      case (kind)
        KIND_SAME: arrival[i].key = base;
        KIND_ASCENDING: arrival[i].key = key_t'(i * 37) + key_t'($urandom_range(0, 36));
        KIND_DESCENDING: arrival[i].key = key_t'((BATCH_MAX - i) * 5);
        KIND_FEW: arrival[i].key = base + key_t'($urandom_range(0, 3));
        default: arrival[i].key = random_key();
      endcase
      arrival[i].slot = slot_t'((slot_start + i * slot_step) % N_SLOTS);
    end

    // Runs of 16 as rungen writes them
    sort_chunks(n, RUN_LEN);
    for (int i = 0; i < n; i++) begin
      fill_q.push_back('{batch_last: (i == n - 1), pair: work[i]});
    end

    // Pass 1 runs of 128, then the whole batch
    sort_chunks(n, PASS1_RUN_LEN);
    for (int i = 0; i < n; i++) begin
      root_q.push_back('{last: ((i % PASS1_RUN_LEN) == PASS1_RUN_LEN - 1) || (i == n - 1),
                       pair: work[i]});
    end
    sort_chunks(n, PASS1_RUN_LEN);
    sort_span(0, n);
    for (int i = 0; i < n; i++) begin
      root_q.push_back('{last: (i == n - 1), pair: work[i]});
      out_q.push_back('{last: (i == n - 1), pair: work[i]});
    end
    root_pass1_left_q.push_back(n);
    batch_len_q.push_back(n);
    batch_kind_q.push_back(kind);
    batches_queued++;
  endtask

  // Fill driver, as rungen
  int unsigned fill_gap_pct;
  always @(posedge clk) begin
    if (!rst_n) begin
      fill_valid <= 1'b0;
    end else begin
      logic hold;
      if (fill_valid && fill_ready) begin
        void'(fill_q.pop_front());
      end
      hold = fill_valid && !fill_ready;
      if (hold) begin
        fill_valid <= 1'b1;
      end else if (fill_q.size() != 0 && ($urandom_range(0, 99) >= fill_gap_pct)) begin
        fill_valid <= 1'b1;
        fill_data  <= fill_q[0];
      end else begin
        fill_valid <= 1'b0;
      end
    end
  end

  // Batch unit: bank 0 ownership and pass starts
  typedef enum int {
    TREE_IDLE,
    TREE_PASS1,
    TREE_PASS2_WAIT,
    TREE_PASS2
  } tree_state_e;

  tree_state_e tree_state;
  logic bank0_closed;
  logic pass1_read_seen;
  int unsigned start_delay_max;
  int unsigned start_wait;
  int unsigned reopen_wait;
  logic reopen_pending;
  int unsigned batch_pass1;
  int unsigned batch_pass2;
  int unsigned batch_out;
  int unsigned pass1_start_cycle[int unsigned];
  int unsigned pass1_done_cycle[int unsigned];
  int unsigned pass2_start_cycle[int unsigned];
  int unsigned out_last_cycle[int unsigned];

  always @(posedge clk) begin
    if (!rst_n) begin
      tree_state <= TREE_IDLE;
      bank0_open <= 1'b0;
      bank0_closed <= 1'b0;
      pass1_start <= 1'b0;
      pass2_start <= 1'b0;
      pass1_read_seen <= 1'b0;
      start_wait <= 0;
      reopen_pending <= 1'b0;
      reopen_wait <= 0;
    end else begin
      pass1_start <= 1'b0;
      pass2_start <= 1'b0;

      if (bank0_written != (fill_valid && fill_ready && fill_data.batch_last)) begin
        error("bank0_written does not match the batch_last handshake");
      end

      // Bank 0 closes on the last pair and reopens after pass-1 reads
      if (bank0_written) begin
        bank0_open   <= 1'b0;
        bank0_closed <= 1'b1;
      end else if (!bank0_closed && !reopen_pending && tree_state != TREE_PASS1) begin
        bank0_open <= 1'b1;
      end
      if (reopen_pending) begin
        if (reopen_wait == 0) begin
          reopen_pending <= 1'b0;
          bank0_open <= 1'b1;
        end else begin
          reopen_wait <= reopen_wait - 1;
        end
      end

      if (pass1_read_done) begin
        if (tree_state != TREE_PASS1 || pass1_read_seen) begin
          error("unexpected pass1_read_done");
        end
        pass1_read_seen <= 1'b1;
        reopen_pending <= 1'b1;
        reopen_wait <= $urandom_range(0, start_delay_max);
      end
      if (pass1_write_done) begin
        if (tree_state != TREE_PASS1 || !(pass1_read_seen || pass1_read_done)) begin
          error("unexpected pass1_write_done");
        end
        if (root_pass1_left_q.size() == 0 || root_pass1_left_q[0] != 0) begin
          error("pass1_write_done before the last pass-1 root element");
        end
        void'(root_pass1_left_q.pop_front());
        pass1_done_cycle[batch_pass1-1] = cycle;
        tree_state <= TREE_PASS2_WAIT;
        start_wait <= $urandom_range(0, start_delay_max);
      end
      if (pass2_read_done && tree_state != TREE_PASS2) begin
        error("unexpected pass2_read_done");
      end

      case (tree_state)
        TREE_IDLE: begin
          if (bank0_closed) begin
            if (start_wait == 0) begin
              pass1_start <= 1'b1;
              pass1_start_cycle[batch_pass1] = cycle + 1;
              batch_pass1++;
              bank0_closed <= 1'b0;
              pass1_read_seen <= 1'b0;
              tree_state <= TREE_PASS1;
            end else begin
              start_wait <= start_wait - 1;
            end
          end
        end
        TREE_PASS2_WAIT: begin
          if (start_wait == 0) begin
            pass2_start <= 1'b1;
            pass2_start_cycle[batch_pass2] = cycle + 1;
            batch_pass2++;
            tree_state <= TREE_PASS2;
          end else begin
            start_wait <= start_wait - 1;
          end
        end
        TREE_PASS2: begin
          if (pass2_read_done) begin
            tree_state <= TREE_IDLE;
            start_wait <= $urandom_range(0, start_delay_max);
          end
        end
        default: ;
      endcase
    end
  end

  // Root monitor: pass-1 runs of 128 and the pass-2 stream, in tree order
  always @(posedge clk) begin
    if (rst_n && root_valid && root_ready) begin
      if (root_q.size() == 0) begin
        error("root element with nothing expected");
      end else begin
        expect_t expected;
        expected = root_q.pop_front();
        if (root_data.empty || root_data.run_last != expected.last ||
            root_data.pair != expected.pair) begin
          error($sformatf(
                "root: got key %h slot %0d last %0d empty %0d, expected key %h slot %0d last %0d",
                root_data.pair.key,
                root_data.pair.slot,
                root_data.run_last,
                root_data.empty,
                expected.pair.key,
                expected.pair.slot,
                expected.last
                ));
        end
        if (root_pass1_left_q.size() != 0 && root_pass1_left_q[0] != 0) begin
          root_pass1_left_q[0] = root_pass1_left_q[0] - 1;
        end
      end
    end
  end

  // Output sink
  int ready_mode;
  int unsigned ready_pct;
  int unsigned stall_left;
  logic out_hold;
  always @(posedge clk) begin
    if (!rst_n) begin
      out_ready  <= 1'b0;
      stall_left <= 0;
    end else begin
      case (ready_mode)
        READY_RANDOM: out_ready <= ($urandom_range(0, 99) < ready_pct);
        READY_STALL: begin
          if (stall_left != 0) begin
            stall_left <= stall_left - 1;
            out_ready  <= 1'b0;
          end else begin
            out_ready <= 1'b1;
            if ($urandom_range(0, 999) == 0) begin
              stall_left <= $urandom_range(200, 2000);
            end
          end
        end
        READY_HELD: out_ready <= !out_hold;
        default: out_ready <= 1'b1;
      endcase
    end
  end

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      if (out_q.size() == 0) begin
        error("output element with nothing expected");
      end else begin
        expect_t expected;
        expected = out_q.pop_front();
        if (out_data.batch_last != expected.last || out_data.pair != expected.pair) begin
          error($sformatf(
                "out: got key %h slot %0d last %0d, expected key %h slot %0d last %0d",
                out_data.pair.key,
                out_data.pair.slot,
                out_data.batch_last,
                expected.pair.key,
                expected.pair.slot,
                expected.last
                ));
        end
        if (expected.last) begin
          out_last_cycle[batch_out] = cycle;
          batch_out++;
        end
      end
    end
  end

  // Waits for every queued batch to leave the output
  task automatic wait_drained();
    int unsigned idle;
    int unsigned last_left;
    idle = 0;
    last_left = 0;
    while (fill_q.size() != 0 || out_q.size() != 0 || root_q.size() != 0) begin
      @(posedge clk);
      if (out_q.size() + root_q.size() + fill_q.size() == last_left) begin
        idle++;
      end else begin
        idle = 0;
        last_left = out_q.size() + root_q.size() + fill_q.size();
      end
      if (idle > IDLE_LIMIT) begin
        fail_now($sformatf(
                 "no progress: %0d to fill, %0d at the root, %0d at the output",
                 fill_q.size(),
                 root_q.size(),
                 out_q.size()
                 ));
      end
    end
    repeat (10) @(posedge clk);
    if (tree_state != TREE_IDLE || bank0_closed || out_valid) begin
      error("sequencing not idle after the last batch");
    end
  endtask

  task automatic reset_block(input int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    fill_q.delete();
    root_q.delete();
    out_q.delete();
    root_pass1_left_q.delete();
    batch_len_q.delete();
    batch_kind_q.delete();
    batch_pass1 = 0;
    batch_pass2 = 0;
    batch_out   = 0;
    pass1_start_cycle.delete();
    pass1_done_cycle.delete();
    pass2_start_cycle.delete();
    out_last_cycle.delete();
    #1 rst_n = 1'b1;
  endtask

  task automatic begin_test(input string name);
    $display("-- %s", name);
    test_errors = n_errors;
  endtask

  task automatic end_test(input string name);
    if (n_errors == test_errors) begin
      n_passed++;
      $display("   %s: passed", name);
    end else begin
      n_failed++;
      $display("   %s: FAILED (%0d errors)", name, n_errors - test_errors);
    end
  endtask

  function automatic string kind_name(input int kind);
    case (kind)
      KIND_SAME: return "identical";
      KIND_ASCENDING: return "Morton-ordered";
      KIND_DESCENDING: return "descending";
      KIND_FEW: return "four keys";
      default: return "random";
    endcase
  endfunction

  // Pass cycles, one isolated batch at a time with no backpressure
  task automatic test_cycles();
    int sizes[8] = '{1, 16, 17, 128, 129, 1024, 1024, 1024};
    int kinds[8] = '{
        KIND_RANDOM,
        KIND_RANDOM,
        KIND_RANDOM,
        KIND_RANDOM,
        KIND_RANDOM,
        KIND_RANDOM,
        KIND_SAME,
        KIND_ASCENDING
    };
    int unsigned pass1_cycles[8];
    int unsigned pass2_cycles[8];
    begin_test("pass cycles");
    reset_block(4);
    fill_gap_pct = 0;
    start_delay_max = 0;
    ready_mode = READY_ALWAYS;
    for (int i = 0; i < 8; i++) begin
      queue_batch(sizes[i], kinds[i]);
      wait_drained();
      pass1_cycles[i] = pass1_done_cycle[i] - pass1_start_cycle[i];
      pass2_cycles[i] = out_last_cycle[i] - pass2_start_cycle[i];
    end
    $display("   | %-5s | %-15s | %-13s | %-13s |", "N", "keys", "pass 1 cycles", "pass 2 cycles");
    $display("   |-------|-----------------|---------------|---------------|");
    for (int i = 0; i < 8; i++) begin
      $display("   | %5d | %-15s | %13d | %13d |", sizes[i], kind_name(kinds[i]), pass1_cycles[i],
               pass2_cycles[i]);
      if (pass1_cycles[i] > sizes[i] + LATENCY_LIMIT || pass2_cycles[i] > sizes[i] + LATENCY_LIMIT)
      begin
        error($sformatf(
              "N = %0d (%s) takes more than N + %0d cycles in a pass",
              sizes[i],
              kind_name(
                  kinds[i]
              ),
              LATENCY_LIMIT
              ));
      end
    end
    end_test("pass cycles");
  endtask

  // Full batches back to back at full rate, as in the throughput target
  task automatic test_period();
    int unsigned period;
    int unsigned worst;
    begin_test("full batches back to back");
    reset_block(4);
    fill_gap_pct = 0;
    start_delay_max = 0;
    ready_mode = READY_ALWAYS;
    for (int i = 0; i < 6; i++) begin
      queue_batch(BATCH_MAX, KIND_RANDOM);
    end
    wait_drained();
    worst = 0;
    for (int i = 2; i < 6; i++) begin
      period = pass1_start_cycle[i] - pass1_start_cycle[i-1];
      worst  = (period > worst) ? period : worst;
    end
    $display("   steady state: %0d cycles per batch of %0d, %0d over the two passes", worst,
             BATCH_MAX, worst - 2 * BATCH_MAX);
    if (worst > 2 * BATCH_MAX + BATCH_OVERHEAD_LIMIT) begin
      error($sformatf(
            "%0d cycles per batch exceeds %0d", worst, 2 * BATCH_MAX + BATCH_OVERHEAD_LIMIT));
    end
    end_test("full batches back to back");
  endtask

  // Back-to-back batches with overlapped passes, random sizes, gaps and backpressure
  task automatic test_stream(input string name, input int unsigned n_batches, input int mode,
                             input int unsigned pct, input int unsigned delay);
    int edge_sizes[10] = '{1, 2, 15, 16, 17, 127, 128, 129, 1023, 1024};
    begin_test(name);
    fill_gap_pct = pct;
    start_delay_max = delay;
    ready_mode = mode;
    ready_pct = 60;
    for (int i = 0; i < n_batches; i++) begin
      int n;
      int kind;
      int band;
      band = $urandom_range(0, 3);
      case (band)
        0: n = edge_sizes[$urandom_range(0, 9)];
        1: n = $urandom_range(1, 64);
        2: n = $urandom_range(900, BATCH_MAX);
        default: n = $urandom_range(1, BATCH_MAX);
      endcase
      kind = $urandom_range(0, N_KINDS - 1);
      queue_batch(n, kind);
    end
    wait_drained();
    if (batch_pass1 != batch_out || batch_pass2 != batch_out) begin
      error($sformatf(
            "pass counts %0d and %0d for %0d batches out", batch_pass1, batch_pass2, batch_out));
    end
    end_test(name);
  endtask

  // The output is held while the next small batches run pass 1 and start pass 2, so the
  // slice and the tree still hold the tail of earlier batches at each pass-2 start.
  task automatic test_held_tails();
    int sizes[4][3] = '{'{2, 1, 0}, '{1, 2, 0}, '{1, 1, 2}, '{2, 1, 3}};
    int min_starts[4] = '{2, 2, 3, 2};
    int n_sizes;
    int unsigned started;
    begin_test("pass-2 tails held at the output");
    reset_block(4);
    fill_gap_pct = 0;
    start_delay_max = 0;
    ready_mode = READY_HELD;
    for (int set = 0; set < 4; set++) begin
      out_hold = 1'b1;
      started = batch_pass2;
      n_sizes = 0;
      for (int i = 0; i < 3; i++) begin
        if (sizes[set][i] != 0) begin
          queue_batch(sizes[set][i], KIND_RANDOM);
          n_sizes++;
        end
      end

      // Let every pass 2 that can start with the output held do so
      repeat (500) @(posedge clk);
      if (batch_pass2 - started < min_starts[set]) begin
        error($sformatf("%0d pass-2 starts of %0d batches with the output held, expected %0d",
                        batch_pass2 - started, n_sizes, min_starts[set]));
      end
      out_hold = 1'b0;
      wait_drained();
    end
    ready_mode = READY_ALWAYS;
    end_test("pass-2 tails held at the output");
  endtask

  // Reset with batches in every stage, then traffic again
  task automatic test_reset();
    begin_test("reset in traffic");
    fill_gap_pct = 5;
    start_delay_max = 2;
    ready_mode = READY_RANDOM;
    ready_pct = 70;
    for (int i = 0; i < 4; i++) begin
      queue_batch($urandom_range(200, BATCH_MAX), KIND_RANDOM);
    end
    repeat ($urandom_range(1500, 3000)) @(posedge clk);
    reset_block(3);
    if (fill_ready || root_ready || out_valid || pass1_read_done || pass1_write_done ||
        pass2_read_done || (|leaf_valid)) begin
      error("outputs active right after reset");
    end
    for (int i = 0; i < 3; i++) begin
      queue_batch($urandom_range(1, BATCH_MAX), $urandom_range(0, N_KINDS - 1));
    end
    wait_drained();
    end_test("reset in traffic");
  endtask




  // Outputs quiet during reset
  always @(posedge clk) begin
    if (!rst_n && cycle > 0 && (fill_ready || root_ready || out_valid || (|leaf_valid))) begin
      error("ready or valid output high in reset");
    end
  end

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    n_passed = 0;
    n_failed = 0;
    n_errors = 0;
    batches_queued = 0;
    fill_gap_pct = 0;
    start_delay_max = 0;
    ready_mode = READY_ALWAYS;
    ready_pct = 100;
    out_hold = 1'b0;
    rst_n = 1'b0;
    fill_data = '0;

    test_cycles();
    test_period();
    test_stream("stream, no backpressure", 12, READY_ALWAYS, 0, 0);
    test_stream("stream, random backpressure", 16, READY_RANDOM, 10, 3);
    test_stream("stream, long output stalls", 10, READY_STALL, 0, 0);
    test_held_tails();
    test_reset();

    $display("%0d batches, %0d cycles", batches_queued, cycle);
    $display("ath_runmem: %0d passed, %0d failed", n_passed, n_failed);
    if (n_failed != 0) begin
      $fatal(1, "ath_runmem: failures");
    end
    $finish;
  end

endmodule
