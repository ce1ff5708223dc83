// Unit testbench of the hit gather
module tb_ath_hit_gather;
  import ath_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned DRAIN_WAIT_LIMIT = 20_000;
  // Cause codes run to TIMEOUT (5) and code 4 is unused
  localparam int unsigned N_CAUSES = int'(HIT_CLOSE_TIMEOUT) + 1;
  localparam int unsigned DRAIN_BUFFER = 4;

  typedef enum int {
    ENTRY_FREE,
    ENTRY_RESERVED,
    ENTRY_WRITTEN,
    ENTRY_HANDED
  } entry_state_e;

  typedef struct {
    hit_rec_t rec;
    int unsigned cycle;
  } stamped_t;

  logic clk;
  logic rst_n;

  // DUT ports
  logic hit_valid;
  logic hit_ready;
  hit_rec_t hit_data;
  ctx_state_e ctx_state[N_CTX];
  logic [HIT_COUNT_W-1:0] threshold;
  logic [HIT_TIMEOUT_W-1:0] timeout;
  logic flush;
  logic wr_valid;
  hit_entry_t wr_entry;
  hit_rec_t wr_data;
  hit_entry_t wr_link;
  logic hand_valid;
  logic hand_ready;
  hit_bin_t hand_bins[HIT_BINS];
  logic [HIT_NBINS_W-1:0] hand_nbins;
  logic free_valid;
  hit_entry_t free_entry;
  logic out_valid;
  logic [CTX_W-1:0] out_ctx;
  logic drop_valid;
  logic [CTX_W-1:0] drop_ctx;
  logic [HIT_COUNT_W-1:0] held[N_CTX];
  logic [HIT_COUNT_W-1:0] open_count;
  logic [HIT_COUNT_W-1:0] free_entries;
  logic flush_pending;
  logic ev_hit_in;
  logic ev_drop;
  logic ev_close;
  hit_close_e ev_close_cause;

  ath_hit_gather u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_hit_valid     (hit_valid),
      .o_hit_ready     (hit_ready),
      .i_hit_data      (hit_data),
      .i_ctx_state     (ctx_state),
      .i_threshold     (threshold),
      .i_timeout       (timeout),
      .i_flush         (flush),
      .o_wr_valid      (wr_valid),
      .o_wr_entry      (wr_entry),
      .o_wr_data       (wr_data),
      .o_wr_link       (wr_link),
      .o_hand_valid    (hand_valid),
      .i_hand_ready    (hand_ready),
      .o_hand_bins     (hand_bins),
      .o_hand_nbins    (hand_nbins),
      .i_free_valid    (free_valid),
      .i_free_entry    (free_entry),
      .i_out_valid     (out_valid),
      .i_out_ctx       (out_ctx),
      .i_drop_valid    (drop_valid),
      .i_drop_ctx      (drop_ctx),
      .o_held          (held),
      .o_open_count    (open_count),
      .o_free_entries  (free_entries),
      .o_flush_pending (flush_pending),
      .o_ev_hit_in     (ev_hit_in),
      .o_ev_drop       (ev_drop),
      .o_ev_close      (ev_close),
      .o_ev_close_cause(ev_close_cause)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Test controls
  int unsigned cycle;
  int unsigned errors;
  int unsigned passed;
  int unsigned gap_percent;
  int unsigned free_stall_percent;
  int unsigned out_stall_percent;
  int unsigned idle_delay_max;
  int unsigned ready_glitch_percent;
  int unsigned state_change_permille;
  int unsigned config_write_percent;
  bit config_write_timeout;
  bit driving;
  bit flush_request;
  int unsigned flush_after;
  bit flush_armed;
  int unsigned flush_due;
  bit flush_due_set;

  // Stimulus
  hit_rec_t stim_q[$];
  int unsigned ray_number;
  int unsigned last_handshake;
  int unsigned stall_cycles;

  // Model of the gather
  stamped_t admitted_q[$];
  stamped_t open_q[$];
  int unsigned flush_cover;
  int unsigned held_model[N_CTX];
  entry_state_e entry_state[HIT_ENTRIES];
  int unsigned free_model;
  int unsigned drain_model_entries;
  bit expect_valid;
  hit_close_e expect_cause;
  int unsigned decide_cycle;
  int unsigned close_by_cause[N_CAUSES];
  int unsigned causes_at_close[N_CAUSES];
  int unsigned batches;
  int unsigned max_batch;
  ctx_state_e ctx_state_prev[N_CTX];
  logic [HIT_COUNT_W-1:0] threshold_before;
  logic [HIT_TIMEOUT_W-1:0] timeout_before;
  int unsigned threshold_decisive;
  int unsigned timeout_decisive;

  // Hits that wait for a free entry
  bit entry_waited;
  int unsigned entry_wait_cycles;
  int unsigned entry_stall_cycles;
  int unsigned entry_joins;
  int unsigned full_handovers;

  // Store model
  hit_rec_t mem_data[HIT_ENTRIES];
  hit_entry_t mem_link[HIT_ENTRIES];

  // Drain model
  bit drain_busy;
  int unsigned drain_idle_wait;
  hit_entry_t drain_free_q[$];
  hit_rec_t drain_out_q[$];

  function automatic void fail(string message);
    errors++;
    $display("error at cycle %0d: %s", cycle, message);
    if (errors > 20) begin
      $display("ath_hit_gather: %0d passed, %0d failed", passed, errors);
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic hit_key_t key_of(hit_rec_t rec);
    hit_key_t key;
    key.ctx = rec.user.ctx;
    key.shader = rec.user.shader;
    return key;
  endfunction

  function automatic bit admits(ctx_state_e state);
    return (state == CTX_ACTIVE) || (state == CTX_SAVING);
  endfunction

  function automatic hit_rec_t make_hit(int unsigned ctx, int unsigned shader);
    hit_rec_t rec;
    rec = hit_rec_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
    rec.user.ctx = CTX_W'(ctx);
    rec.user.shader = SHADER_W'(shader);
    rec.user.ray_id = RAY_ID_W'(ray_number);
    ray_number++;
    return rec;
  endfunction

  // Keys of the open batch, in model order
  function automatic int unsigned open_key_count();
    hit_key_t keys[$];
    foreach (open_q[i]) begin
      hit_key_t key;
      key = key_of(open_q[i].rec);
      if (!(key inside {keys})) keys.push_back(key);
    end
    return keys.size();
  endfunction

  function automatic bit key_in_open(hit_key_t key);
    foreach (open_q[i]) begin
      if (key_of(open_q[i].rec) == key) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Hand-over causes on the model state at the start of the cycle. The threshold and timeout
  // are those of this cycle, and a new context state counts from the cycle after it arrives.
  function automatic bit [N_CAUSES-1:0] causes_now(int unsigned fill_at, int unsigned time_limit);
    bit [N_CAUSES-1:0] causes;
    bit waiting;
    causes = '0;
    if (open_q.size() == 0) return causes;
    causes[HIT_CLOSE_FILL]  = open_q.size() >= fill_at;
    causes[HIT_CLOSE_FLUSH] = (flush_cover != 0) && (flush_cover <= open_q.size());
    foreach (open_q[i]) begin
      if (ctx_state_prev[open_q[i].rec.user.ctx] inside {CTX_ABORTING, CTX_SAVING}) begin
        causes[HIT_CLOSE_STANDING] = 1'b1;
      end
    end
    // the oldest hit not yet written reaches the update stage two cycles after its handshake
    waiting = (admitted_q.size() != 0) && (admitted_q[0].cycle + 2 <= cycle);
    causes[HIT_CLOSE_BINS] = waiting && (open_key_count() == HIT_BINS) &&
        !key_in_open(key_of(admitted_q[0].rec));
    causes[HIT_CLOSE_TIMEOUT] = (time_limit != 0) && (cycle - open_q[0].cycle >= time_limit);
    return causes;
  endfunction

  function automatic hit_close_e first_cause_of(bit [N_CAUSES-1:0] causes);
    for (int cause = 0; cause < N_CAUSES; cause++) begin
      if (causes[cause]) return hit_close_e'(cause);
    end
    return HIT_CLOSE_TIMEOUT;
  endfunction

  // Compare a handed-over batch with the model: bins in key order, each list in arrival order
  task automatic check_batch();
    hit_key_t keys[$];
    int unsigned hit_index;
    hit_entry_t entry;
    bit ok;
    ok = 1'b1;
    foreach (open_q[i]) begin
      hit_key_t key;
      key = key_of(open_q[i].rec);
      if (!(key inside {keys})) keys.push_back(key);
    end
    keys.sort();
    if (hand_nbins != keys.size()) begin
      fail($sformatf("hand-over of %0d bins, expected %0d", hand_nbins, keys.size()));
      return;
    end
    foreach (keys[b]) begin
      stamped_t list[$];
      list = open_q.find(item) with (key_of(item.rec) == keys[b]);
      if (hand_bins[b].key != keys[b]) begin
        fail($sformatf("bin %0d key %h, expected %h", b, hand_bins[b].key, keys[b]));
        ok = 1'b0;
        continue;
      end
      if (hand_bins[b].count != list.size()) begin
        fail($sformatf("bin %0d count %0d, expected %0d", b, hand_bins[b].count, list.size()));
        ok = 1'b0;
        continue;
      end
      entry = hand_bins[b].head;
      foreach (list[i]) begin
        if (entry_state[entry] != ENTRY_WRITTEN) begin
          fail($sformatf(
               "bin %0d hit %0d in entry %0d of state %s", b, i, entry, entry_state[entry].name()));
          ok = 1'b0;
          break;
        end
        if (mem_data[entry] !== list[i].rec) begin
          fail($sformatf(
               "bin %0d hit %0d is ray %0d, expected ray %0d",
               b,
               i,
               mem_data[entry].user.ray_id,
               list[i].rec.user.ray_id
               ));
          ok = 1'b0;
          break;
        end
        entry_state[entry] = ENTRY_HANDED;
        drain_free_q.push_back(entry);
        drain_out_q.push_back(list[i].rec);
        entry = mem_link[entry];
      end
      // the list ends in the bin's reserved entry
      if (ok && entry_state[entry] != ENTRY_RESERVED) begin
        fail($sformatf(
             "bin %0d list ends in entry %0d of state %s", b, entry, entry_state[entry].name()));
        ok = 1'b0;
      end
    end
    if (ok) passed++;
  endtask

  task automatic reset_model();
    admitted_q.delete();
    open_q.delete();
    flush_cover = 0;
    foreach (held_model[c]) held_model[c] = 0;
    foreach (entry_state[e]) entry_state[e] = (e < HIT_BINS) ? ENTRY_RESERVED : ENTRY_FREE;
    free_model = HIT_HELD_MAX;
    drain_model_entries = 0;
    expect_valid = 1'b0;
    drain_busy = 1'b0;
    drain_idle_wait = 0;
    drain_free_q.delete();
    drain_out_q.delete();
    flush_armed   = 1'b0;
    flush_due_set = 1'b0;
    entry_waited  = 1'b0;
  endtask

  // Model and drivers, one step per cycle on the values of the cycle that ends
  always @(posedge clk) begin
    bit handshake;
    bit admit;
    bit transfer;
    bit close;
    bit [N_CAUSES-1:0] causes;
    int unsigned handed;
    int unsigned pending_after;
    hit_close_e first_cause;

    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ath_hit_gather: %0d passed, %0d failed", passed, errors + 1);
      $fatal(1, "watchdog expired");
    end

    if (!rst_n) begin
      reset_model();
      hit_valid <= 1'b0;
      flush <= 1'b0;
      hand_ready <= 1'b0;
      free_valid <= 1'b0;
      out_valid <= 1'b0;
      drop_valid <= 1'b0;
    end else begin
      // registered outputs against the model
      if (open_count != open_q.size()) begin
        fail($sformatf("open count %0d, expected %0d", open_count, open_q.size()));
      end
      if (free_entries != free_model) begin
        fail($sformatf("free entries %0d, expected %0d", free_entries, free_model));
      end
      if (free_model + open_q.size() + drain_model_entries + HIT_BINS != HIT_ENTRIES) begin
        fail("model entry count");
      end
      foreach (held[c]) begin
        if (held[c] != held_model[c]) begin
          fail($sformatf("held count of context %0d is %0d, expected %0d", c, held[c], held_model[c]
               ));
        end
      end
      if (flush_pending !== (flush_cover != 0)) begin
        fail($sformatf("flush pending %b, expected %b", flush_pending, flush_cover != 0));
      end
      if (hand_valid !== expect_valid) begin
        fail($sformatf("hand-over valid %b, expected %b", hand_valid, expect_valid));
      end

      // input handshake and context check
      handshake = hit_valid && hit_ready;
      admit = handshake && admits(ctx_state[hit_data.user.ctx]);
      if (hit_valid && !hit_ready) stall_cycles++;
      if (hit_valid && !hit_ready && free_model == 0) entry_stall_cycles++;
      if (admitted_q.size() != 0 && admitted_q[0].cycle + 2 <= cycle && free_model == 0) begin
        entry_waited = 1'b1;
        entry_wait_cycles++;
      end
      if (ev_hit_in !== admit) fail($sformatf("hit-in event %b, expected %b", ev_hit_in, admit));
      if (ev_drop !== (handshake && !admit)) fail("input drop event");
      if (handshake) last_handshake = cycle;

      // hand-over decision on the state at the start of this cycle
      causes = causes_now(threshold, timeout);
      close = !hand_valid && hand_ready && (causes != 0);
      first_cause = HIT_CLOSE_TIMEOUT;
      for (int cause = N_CAUSES - 1; cause >= 0; cause--) begin
        if (causes[cause]) first_cause = hit_close_e'(cause);
      end

      // decisions that a threshold or timeout one cycle old would have got wrong
      if (!hand_valid && hand_ready) begin
        bit [N_CAUSES-1:0] causes_old;
        causes_old = causes_now(threshold_before, timeout);
        if (causes_old[HIT_CLOSE_FILL] != causes[HIT_CLOSE_FILL] &&
            ((causes_old != 0) != close || first_cause_of(causes_old) != first_cause)) begin
          threshold_decisive++;
        end
        causes_old = causes_now(threshold, timeout_before);
        if (causes_old[HIT_CLOSE_TIMEOUT] != causes[HIT_CLOSE_TIMEOUT] &&
            ((causes_old != 0) != close || first_cause_of(causes_old) != first_cause)) begin
          timeout_decisive++;
        end
      end
      ctx_state_prev = ctx_state;
      threshold_before = threshold;
      timeout_before = timeout;

      // transfer: the batch is what was written before this cycle
      transfer = hand_valid && hand_ready;
      if (ev_close !== transfer) fail("close event");
      handed = 0;
      if (transfer) begin
        if (ev_close_cause !== expect_cause) begin
          fail($sformatf("close cause %s, expected %s", ev_close_cause.name(), expect_cause.name()
               ));
        end
        // with no free entry at a hand-over the batch holds 224 hits and FILL holds
        if (free_model == 0) begin
          full_handovers++;
          if (ev_close_cause !== HIT_CLOSE_FILL || open_q.size() != HIT_HELD_MAX) begin
            fail($sformatf("hand-over with no free entry: %0d hits by %s, expected %0d by FILL",
                           open_q.size(), ev_close_cause.name(), HIT_HELD_MAX));
          end
        end
        close_by_cause[expect_cause]++;
        batches++;
        if (open_q.size() > max_batch) max_batch = open_q.size();
        check_batch();
        handed = open_q.size();
        drain_model_entries += handed;
        open_q.delete();
        drain_busy = 1'b1;
      end

      // store write: the oldest admitted hit into a reserved entry, linked to a free one
      if (wr_valid) begin
        if (admitted_q.size() == 0) begin
          fail("store write with no admitted hit");
        end else begin
          if (wr_data !== admitted_q[0].rec) begin
            fail($sformatf(
                 "write of ray %0d, expected ray %0d",
                 wr_data.user.ray_id,
                 admitted_q[0].rec.user.ray_id
                 ));
          end
          if (entry_state[wr_entry] != ENTRY_RESERVED) begin
            fail($sformatf("write to entry %0d of state %s", wr_entry, entry_state[wr_entry].name()
                 ));
          end
          if (entry_state[wr_link] != ENTRY_FREE) begin
            fail($sformatf("link to entry %0d of state %s", wr_link, entry_state[wr_link].name()));
          end
          entry_state[wr_entry] = ENTRY_WRITTEN;
          entry_state[wr_link] = ENTRY_RESERVED;
          mem_data[wr_entry] = wr_data;
          mem_link[wr_entry] = wr_link;
          open_q.push_back(admitted_q.pop_front());
          free_model--;
          if (entry_waited) entry_joins++;
          entry_waited = 1'b0;
        end
      end
      if (admit) admitted_q.push_back('{rec: hit_data, cycle: cycle});

      // hit-flush, covering every hit admitted up to its cycle
      pending_after = open_q.size() + admitted_q.size();
      if (flush) begin
        flush_cover = pending_after;
      end else begin
        flush_cover = (flush_cover > handed) ? flush_cover - handed : 0;
      end

      // expected hand-over for the next cycle
      if (close) begin
        expect_valid = 1'b1;
        expect_cause = first_cause;
        decide_cycle = cycle;
        for (int cause = 0; cause < N_CAUSES; cause++) causes_at_close[cause] += causes[cause];
      end else if (transfer) begin
        expect_valid = 1'b0;
      end

      // held counts
      if (admit) held_model[hit_data.user.ctx]++;
      if (out_valid) begin
        if (held_model[out_ctx] == 0) fail("output of a hit never admitted");
        else held_model[out_ctx]--;
      end
      if (drop_valid) begin
        if (held_model[drop_ctx] == 0) fail("drop of a hit never admitted");
        else held_model[drop_ctx]--;
      end

      // drain model frees and outputs
      if (free_valid) begin
        entry_state[free_entry] = ENTRY_FREE;
        free_model++;
        drain_model_entries--;
      end
      free_valid <= 1'b0;
      // like the drain, read and free an entry only with room in a small output buffer
      if (drain_free_q.size() != 0 && drain_out_q.size() - drain_free_q.size() < DRAIN_BUFFER &&
          $urandom_range(
              99
          ) >= free_stall_percent) begin
        free_valid <= 1'b1;
        free_entry <= drain_free_q.pop_front();
      end
      out_valid  <= 1'b0;
      drop_valid <= 1'b0;
      if (drain_out_q.size() > drain_free_q.size() && $urandom_range(99) >= out_stall_percent) begin
        hit_rec_t rec;
        bit out_fate;
        rec = drain_out_q.pop_front();
        out_fate = admits(ctx_state[rec.user.ctx]);
        out_valid <= out_fate;
        drop_valid <= !out_fate;
        out_ctx <= rec.user.ctx;
        drop_ctx <= rec.user.ctx;
        // sometimes an output and a drop in one cycle
        if (drain_out_q.size() > drain_free_q.size() && $urandom_range(
                1
            ) == 0 && admits(
                ctx_state[drain_out_q[0].user.ctx]
            ) != out_fate) begin
          rec = drain_out_q.pop_front();
          out_valid  <= 1'b1;
          drop_valid <= 1'b1;
          if (out_fate) drop_ctx <= rec.user.ctx;
          else out_ctx <= rec.user.ctx;
        end
      end

      // drain ready: idle once every entry is freed, then after a random wait
      if (transfer) begin
        hand_ready <= 1'b0;
      end else if (drain_busy) begin
        if (drain_free_q.size() == 0) begin
          drain_busy = 1'b0;
          drain_idle_wait = $urandom_range(idle_delay_max);
        end
      end else if (drain_idle_wait != 0) begin
        drain_idle_wait--;
      end else if (hand_valid || !hand_ready) begin
        hand_ready <= 1'b1;
      end else begin
        // a drain that breaks its contract drops ready while idle, to stress the hold
        hand_ready <= ($urandom_range(99) >= ready_glitch_percent);
      end

      // hit source, valid held until the handshake
      if (handshake || !hit_valid) begin
        hit_valid <= 1'b0;
        if (driving && stim_q.size() != 0 && $urandom_range(99) >= gap_percent) begin
          hit_valid <= 1'b1;
          hit_data  <= stim_q.pop_front();
        end
      end

      // flush command
      flush <= 1'b0;
      if (flush_request) begin
        flush <= 1'b1;
        flush_request = 1'b0;
      end
      if (flush_armed && handshake && stim_q.size() == 0) begin
        flush_due = cycle + flush_after;
        flush_due_set = 1'b1;
      end
      if (flush_armed && flush_due_set && cycle + 1 == flush_due) begin
        flush <= 1'b1;
        flush_armed   = 1'b0;
        flush_due_set = 1'b0;
      end

      // threshold and timeout written near the count and age of the next decision
      if (config_write_percent != 0 && $urandom_range(99) < config_write_percent) begin
        int unsigned near;
        if (!config_write_timeout) begin
          near = open_q.size() + $urandom_range(1);
          if (near < HIT_THRESHOLD_MIN) near = HIT_THRESHOLD_MIN;
          if (near > HIT_THRESHOLD_MAX) near = HIT_THRESHOLD_MAX;
          threshold <= HIT_COUNT_W'(near);
        end else if (open_q.size() != 0 && $urandom_range(4) != 0) begin
          near = cycle + 1 - open_q[0].cycle + $urandom_range(1);
          timeout <= HIT_TIMEOUT_W'($urandom_range(near, (near > 1) ? near - 1 : 1));
        end else begin
          timeout <= HIT_TIMEOUT_W'($urandom_range(1) ? 0 : $urandom_range(60, 1));
        end
      end

      // random context states
      if (state_change_permille != 0 && $urandom_range(999) < state_change_permille) begin
        ctx_state[$urandom_range(N_CTX-1)] <= ctx_state_e'($urandom_range(3));
      end
    end
  end

  // Stimulus builders
  task automatic add_hits(int unsigned count, int unsigned ctx_mask, int unsigned shaders);
    int unsigned ctx;
    for (int unsigned i = 0; i < count; i++) begin
      do begin
        ctx = $urandom_range(N_CTX - 1);
      end while (((ctx_mask >> ctx) & 1) == 0);
      stim_q.push_back(make_hit(ctx, 16'h0100 + 16'd37 * $urandom_range(shaders - 1)));
    end
  endtask

  task automatic set_defaults();
    gap_percent = 0;
    free_stall_percent = 0;
    out_stall_percent = 0;
    idle_delay_max = 3;
    ready_glitch_percent = 0;
    state_change_permille = 0;
    config_write_percent = 0;
    threshold <= HIT_COUNT_W'(HIT_THRESHOLD_MAX);
    timeout   <= '0;
    foreach (ctx_state[c]) ctx_state[c] <= CTX_ACTIVE;
    @(posedge clk);
  endtask

  function automatic bit all_out();
    return (stim_q.size() == 0) && !hit_valid && (admitted_q.size() == 0) &&
        (open_q.size() == 0) && !hand_valid && !drain_busy && (drain_free_q.size() == 0) &&
        (drain_out_q.size() == 0) && !free_valid && !out_valid && !drop_valid;
  endfunction

  // Stimulus sent, then one flush, then every hit must leave
  task automatic wait_drained(string name);
    int unsigned waited;
    waited = 0;
    while ((stim_q.size() != 0 || hit_valid) && waited < DRAIN_WAIT_LIMIT * 10) begin
      @(posedge clk);
      waited++;
    end
    state_change_permille = 0;
    flush_request = 1'b1;
    waited = 0;
    while (!all_out() && waited < DRAIN_WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (!all_out()) begin
      fail($sformatf(
           "%s: hits left inside (%0d admitted, %0d open, drain busy %b)",
           name,
           admitted_q.size(),
           open_q.size(),
           drain_busy
           ));
    end
    repeat (4) @(posedge clk);
    $display("case %s done at cycle %0d, %0d batches so far", name, cycle, batches);
  endtask

  // Until the given number of hits are in the open batch and none is on its way
  task automatic wait_open(int unsigned count);
    int unsigned waited;
    waited = 0;
    while ((open_q.size() != count || admitted_q.size() != 0 || stim_q.size() != 0 || hit_valid)
           && waited < DRAIN_WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (open_q.size() != count) fail($sformatf("%0d hits open, expected %0d", open_q.size(), count));
    repeat (10) @(posedge clk);
  endtask

  task automatic apply_reset(int unsigned cycles);
    driving = 1'b0;
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    stim_q.delete();
    rst_n <= 1'b1;
    @(posedge clk);
    driving = 1'b1;
  endtask

  // Test cases
  initial begin
    int unsigned seed;
    int unsigned batches_before;
    int unsigned stalls_before;
    int unsigned cycle_before;
    int unsigned hits;
    int unsigned waits_before;
    int unsigned entry_stalls_before;
    int unsigned joins_before;
    int unsigned full_before;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("ath_hit_gather: seed %0d", seed);

    rst_n = 1'b0;
    driving = 1'b0;
    flush_request = 1'b0;
    hit_valid = 1'b0;
    flush = 1'b0;
    foreach (ctx_state[c]) ctx_state[c] = CTX_ACTIVE;
    threshold = HIT_COUNT_W'(HIT_THRESHOLD_MAX);
    timeout = '0;
    ray_number = 0;
    set_defaults();
    apply_reset(3);

    // FILL at the smallest threshold, few keys
    set_defaults();
    threshold <= 8'd16;
    add_hits(400, 4'b1111, 4);
    wait_drained("fill");

    // One key back to back at full rate, fast drain
    set_defaults();
    threshold <= 8'd96;
    idle_delay_max = 0;
    batches_before = batches;
    stalls_before  = stall_cycles;
    cycle_before   = cycle;
    for (int i = 0; i < 960; i++) stim_q.push_back(make_hit(1, 16'h0777));
    wait_drained("same_key");
    $display("same key: 960 hits, %0d batches, %0d input stall cycles", batches - batches_before,
             stall_cycles - stalls_before);
    if (stall_cycles - stalls_before > 2 * (batches - batches_before)) begin
      fail("more than two input stall cycles per hand-over with one key");
    end

    // New keys back to back: falling keys insert at row 0, rising keys at the end
    set_defaults();
    idle_delay_max = 0;
    batches_before = batches;
    stalls_before  = stall_cycles;
    for (int round = 0; round < 6; round++) begin
      for (int i = 0; i < 30; i++) begin
        case (round % 3)
          0: stim_q.push_back(make_hit(round % 4, 16'hF000 - 16'(i * 3)));
          1: stim_q.push_back(make_hit(round % 4, 16'h0010 + 16'(i * 5)));
          default: stim_q.push_back(make_hit($urandom_range(3), $urandom()));
        endcase
        // a hit of an existing key between new ones
        if ($urandom_range(3) == 0) stim_q.push_back(stim_q[$urandom_range(stim_q.size()-1)]);
      end
      wait_drained("new_keys");
    end
    if (stall_cycles - stalls_before > 2 * (batches - batches_before)) begin
      fail("more than two input stall cycles per hand-over with new keys");
    end

    // A 33rd key waits for a bin
    set_defaults();
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < 40 + round * 20; i++) begin
        stim_q.push_back(make_hit($urandom_range(3), $urandom_range(65535)));
      end
    end
    wait_drained("bins");

    // No free entry: behind a slow drain the next hit waits inside, joins once an entry
    // frees, and the batch goes over by FILL with 224 hits once the drain is idle
    set_defaults();
    threshold <= 8'd16;
    free_stall_percent = 80;
    waits_before = entry_wait_cycles;
    entry_stalls_before = entry_stall_cycles;
    joins_before = entry_joins;
    full_before = full_handovers;
    add_hits(1500, 4'b1111, 3);
    wait_drained("entry_wait");
    $display("entry wait: %0d cycles waiting, %0d input stalls, %0d joins, %0d full hand-overs",
             entry_wait_cycles - waits_before, entry_stall_cycles - entry_stalls_before,
             entry_joins - joins_before, full_handovers - full_before);
    if (entry_wait_cycles == waits_before || entry_stall_cycles == entry_stalls_before) begin
      fail("no hit waited for an entry with the input stalled");
    end
    if (entry_joins == joins_before) fail("no hit joined after waiting for an entry");
    if (full_handovers == full_before) fail("no hand-over with every entry in the batch");

    // Flush in each cycle after the last hit, timeout 0
    for (int delay = 1; delay <= 8; delay++) begin
      set_defaults();
      idle_delay_max = 0;
      add_hits($urandom_range(40, 1), 4'b1111, 5);
      flush_after = delay;
      flush_armed = 1'b1;
      hits = 0;
      while ((stim_q.size() != 0 || hit_valid || flush_armed) && hits < 1000) begin
        @(posedge clk);
        hits++;
      end
      repeat (80) @(posedge clk);
      if (!all_out()) begin
        fail($sformatf("flush %0d cycles after the last hit left hits inside", delay));
      end
      wait_drained($sformatf("flush_delay_%0d", delay));
    end

    // A flush with nothing inside is consumed at once
    set_defaults();
    flush_request = 1'b1;
    repeat (3) @(posedge clk);
    if (flush_pending) fail("flush with an empty gather stays pending");

    // TIMEOUT with sparse hits
    set_defaults();
    gap_percent = 90;
    for (int round = 0; round < 6; round++) begin
      timeout <= 16'($urandom_range(60, 1));
      add_hits(100, 4'b1111, 6);
      wait_drained("timeout");
    end

    // Threshold raised in the cycle the 16th hit joins. The decisions from the next cycle use
    // 224, so the batch of 16 is never handed over by FILL.
    set_defaults();
    threshold <= 8'd16;
    for (int i = 0; i < 15; i++) stim_q.push_back(make_hit(2, 16'h0345));
    wait_open(15);
    batches_before = batches;
    stim_q.push_back(make_hit(2, 16'h0345));
    do @(negedge clk); while (wr_valid !== 1'b1);
    @(posedge clk);
    threshold <= 8'd224;
    repeat (100) @(posedge clk);
    if (batches != batches_before || open_q.size() != 16) begin
      fail($sformatf("threshold raised at the 16th hit: %0d hand-overs, %0d hits open",
                     batches - batches_before, open_q.size()));
    end
    wait_drained("threshold_raise");

    // Timeout lowered below the batch age: the hand-over is decided in the next cycle
    set_defaults();
    stim_q.push_back(make_hit(1, 16'h0200));
    wait_open(1);
    repeat (40) @(posedge clk);
    batches_before = batches;
    hits = close_by_cause[HIT_CLOSE_TIMEOUT];
    @(negedge clk);
    cycle_before = cycle + 1;
    @(posedge clk);
    timeout <= 16'd10;
    repeat (10) @(posedge clk);
    if (batches != batches_before + 1 || close_by_cause[HIT_CLOSE_TIMEOUT] != hits + 1 ||
        decide_cycle != cycle_before + 1) begin
      fail($sformatf("timeout lowered at cycle %0d: %0d hand-overs, decided at cycle %0d",
                     cycle_before, batches - batches_before, decide_cycle));
    end
    wait_drained("timeout_lowered");

    // Timeout written to 0 in the last cycle before the age reaches it, so it never fires
    set_defaults();
    timeout <= 16'd30;
    stim_q.push_back(make_hit(3, 16'h0011));
    wait_open(1);
    batches_before = batches;
    do @(negedge clk); while (cycle + 2 - open_q[0].cycle < 30);
    @(posedge clk);
    timeout <= '0;
    repeat (60) @(posedge clk);
    if (batches != batches_before || open_q.size() != 1) begin
      fail($sformatf("timeout cleared as the age reached it: %0d hand-overs, %0d hits open",
                     batches - batches_before, open_q.size()));
    end
    wait_drained("timeout_cleared");

    // Threshold and timeout written in random cycles near the open count and age
    for (int round = 0; round < 6; round++) begin
      set_defaults();
      threshold <= 8'($urandom_range(64, 16));
      gap_percent = $urandom_range(70, 20);
      idle_delay_max = $urandom_range(10);
      config_write_percent = $urandom_range(20, 5);
      config_write_timeout = round[0];
      add_hits(600, 4'b1111, 6);
      wait_drained("config_writes");
    end
    $display("decisions that a threshold or timeout one cycle old would change: %0d and %0d",
             threshold_decisive, timeout_decisive);
    if (threshold_decisive == 0 || timeout_decisive == 0) begin
      fail("no decision depended on a threshold or timeout written in the cycle before");
    end

    // Context state changes: STANDING closes, drops at the input and at the drain
    set_defaults();
    state_change_permille = 15;
    gap_percent = 30;
    out_stall_percent = 30;
    timeout <= 16'd500;
    add_hits(3000, 4'b1111, 8);
    wait_drained("states");

    // Everything random, with a drain that drops ready while idle
    for (int round = 0; round < 8; round++) begin
      set_defaults();
      threshold <= 8'($urandom_range(224, 16));
      timeout   <= 16'($urandom_range(1) ? 0 : $urandom_range(300, 1));
      gap_percent = $urandom_range(60);
      free_stall_percent = $urandom_range(60);
      out_stall_percent = $urandom_range(60);
      idle_delay_max = $urandom_range(20);
      ready_glitch_percent = $urandom_range(30);
      state_change_permille = $urandom_range(10);
      add_hits($urandom_range(2000, 200), $urandom_range(15, 1), $urandom_range(40, 1));
      wait_drained("random");
    end

    // Reset in the middle of a batch, then a clean case
    set_defaults();
    threshold <= 8'd200;
    free_stall_percent = 50;
    add_hits(600, 4'b1111, 10);
    repeat (300) @(posedge clk);
    apply_reset(3);
    set_defaults();
    threshold <= 8'd32;
    add_hits(500, 4'b1111, 10);
    wait_drained("after_reset");

    // Every cause seen
    begin
      hit_close_e cause;
      cause = cause.first();
      do begin
        $display("hand-overs by %s: %0d (cause held at %0d decisions)", cause.name(),
                 close_by_cause[cause], causes_at_close[cause]);
        if (close_by_cause[cause] == 0) fail("a hand-over cause never seen");
        cause = cause.next();
      end while (cause != cause.first());
    end
    $display("batches: %0d, largest %0d hits", batches, max_batch);
    if (errors != 0) begin
      $display("ath_hit_gather: %0d passed, %0d failed", passed, errors);
      $fatal(1, "FAIL");
    end
    $display("ath_hit_gather: %0d passed, %0d failed", passed, errors);
    $display("PASS");
    $finish;
  end

endmodule
