// Unit testbench of the hit drain: random batches in a store model, a reference packetizer,
// output backpressure, context state changes and resets in the middle of a batch
`timescale 1ns / 1ps

module tb_ath_hit_drain;
  import ath_pkg::*;

  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int MAX_REPORTS = 20;
  localparam int LATENCY_SLACK = 32;
  localparam int SWITCH_MAX = 8;
  localparam int BUSY_TAIL_MAX = 3;

  // Entry owners in the testbench
  localparam int OWN_FREE = 0;
  localparam int OWN_RESERVED = 1;
  localparam int OWN_QUEUED = 2;
  localparam int OWN_DRAIN = 3;
  localparam int OWN_READ = 4;

  // Batch shapes
  localparam int SHAPE_RANDOM = 0;
  localparam int SHAPE_LONG = 1;
  localparam int SHAPE_SMALL = 2;
  localparam int SHAPE_FULL = 3;
  localparam int SHAPE_SINGLE = 4;
  localparam int N_SHAPES = 5;

  typedef struct {
    int entry;
    bit bin_end;
    hit_rec_t rec;
  } read_t;

  typedef struct {
    hit_rec_t rec;
    bit last;
    bit dest;
    bit decided;
  } beat_t;

  logic clk;
  logic rst_n;
  logic hand_valid;
  logic hand_ready;
  hit_bin_t hand_bins[HIT_BINS];
  logic [HIT_NBINS_W-1:0] hand_nbins;
  logic rd_valid;
  hit_entry_t rd_entry;
  hit_rec_t rd_data;
  hit_entry_t rd_link;
  ctx_state_e ctx_state[N_CTX];
  logic [N_CTX-1:0] ctx_port;
  logic free_valid;
  hit_entry_t free_entry;
  logic pkt_valid;
  logic pkt_ready;
  hit_rec_t pkt_data;
  logic pkt_last;
  logic pkt_dest;
  logic busy;
  logic [HIT_COUNT_W-1:0] entries;
  logic ev_hit_out;
  logic ev_packet;
  logic ev_drop;
  logic [CTX_W-1:0] drop_ctx;
  logic ev_out_stall;

  // Store model: read data one cycle after the read, held until the next read
  hit_rec_t store_rec[HIT_ENTRIES];
  hit_entry_t store_link[HIT_ENTRIES];

  always @(posedge clk) begin
    if (rd_valid) begin
      rd_data <= store_rec[rd_entry];
      rd_link <= store_link[rd_entry];
    end
  end

  // Entries
  int owner[HIT_ENTRIES];
  int read_cycle[HIT_ENTRIES];
  int pool[$];
  int reserved[$];

  // Batch waiting for the hand-over
  bit queued_valid;
  int queued_offer;
  int queued_nbins;
  int queued_total;
  hit_bin_t queued_bins[HIT_BINS];
  read_t queued_reads[$];
  int offer_cycle;

  // Batch in the drain
  bit batch_active;
  int batch_hand_cycle;
  int batch_total;
  int batch_gone;
  int batch_freed;
  bit batch_stalled;
  int batch_first_read;
  int batch_last_read;
  int batch_offer;
  int prev_last_read;
  bit prev_stalled;
  int empty_since;

  // Reference
  read_t exp_reads[$];
  beat_t exp_beats[$];
  bit pending_valid;
  read_t pending;
  int ref_place;
  int entries_model;
  int ray_count;
  bit prev_out_valid;
  bit prev_out_ready;
  hit_rec_t prev_out_data;
  bit prev_out_last;
  bit prev_out_dest;
  int undecided[N_CTX];

  // Stimulus controls
  int shape_mask;
  int ready_pct;
  int stall_burst_pct;
  int stall_left;
  int state_change_pct;
  int drop_pct;
  int port_change_pct;
  int offer_delay_max;
  int total_max;
  bit stop_batches;
  int reset_left;
  bit probe;

  // Results
  int passed;
  int failed;
  int cycles;
  int reset_cycles;
  int batches_handed;
  int batches_done;
  int beats_out;
  int drops;
  int packets_full;
  int packets_bin_end;
  int packets_before_drop;
  int latency_checks;
  int latency_worst;
  int switch_checks;
  int switch_worst;
  int rate_checks;
  int stall_cycles;
  int resets_in_batch;
  int dest_beats[2];
  int dest_moved;
  int dest_moved_held;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  ath_hit_drain u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_hand_valid  (hand_valid),
      .o_hand_ready  (hand_ready),
      .i_hand_bins   (hand_bins),
      .i_hand_nbins  (hand_nbins),
      .o_rd_valid    (rd_valid),
      .o_rd_entry    (rd_entry),
      .i_rd_data     (rd_data),
      .i_rd_link     (rd_link),
      .i_ctx_state   (ctx_state),
      .i_ctx_port    (ctx_port),
      .o_free_valid  (free_valid),
      .o_free_entry  (free_entry),
      .o_pkt_valid   (pkt_valid),
      .i_pkt_ready   (pkt_ready),
      .o_pkt_data    (pkt_data),
      .o_pkt_last    (pkt_last),
      .o_pkt_dest    (pkt_dest),
      .o_busy        (busy),
      .o_entries     (entries),
      .o_ev_hit_out  (ev_hit_out),
      .o_ev_packet   (ev_packet),
      .o_ev_drop     (ev_drop),
      .o_drop_ctx    (drop_ctx),
      .o_ev_out_stall(ev_out_stall)
  );

  function automatic void report_failure(string message);
    failed++;
    if (failed <= MAX_REPORTS) $display("FAIL cycle %0d: %s", cycles, message);
  endfunction

  function automatic void check(bit condition, string message);
    if (condition) passed++;
    else report_failure(message);
  endfunction

  function automatic hit_rec_t random_rec();
    return hit_rec_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
  endfunction

  function automatic hit_bin_t random_bin();
    return hit_bin_t'({$urandom, $urandom});
  endfunction

  function automatic ctx_state_e random_state();
    if ($urandom_range(99) < drop_pct) return $urandom_range(1) ? CTX_DISABLED : CTX_ABORTING;
    return $urandom_range(1) ? CTX_ACTIVE : CTX_SAVING;
  endfunction

  function automatic bit is_output(ctx_state_e state);
    return (state == CTX_ACTIVE) || (state == CTX_SAVING);
  endfunction

  function automatic int take_from_pool();
    int index;
    int entry;
    index = $urandom_range(pool.size() - 1);
    entry = pool[index];
    pool.delete(index);
    return entry;
  endfunction

  function automatic void return_to_pool(int entry);
    owner[entry] = OWN_FREE;
    pool.push_back(entry);
  endfunction

  // A new batch: distinct keys in ascending order, random list orders through free entries,
  // and each list ending in a link to a reserved entry that must never be read
  function automatic void build_batch();
    int shape;
    int nbins;
    int total;
    int counts[HIT_BINS];
    hit_key_t keys[$];
    hit_key_t key;
    bit duplicate;
    int ctx_span;

    do shape = $urandom_range(N_SHAPES - 1); while (!shape_mask[shape]);
    case (shape)
      SHAPE_LONG: begin
        nbins = $urandom_range(3, 1);
        total = $urandom_range(total_max, nbins);
      end
      SHAPE_SMALL: begin
        nbins = $urandom_range(HIT_BINS, 24);
        total = nbins + $urandom_range(2 * nbins);
      end
      SHAPE_FULL: begin
        nbins = HIT_BINS;
        total = total_max;
      end
      SHAPE_SINGLE: begin
        nbins = 1;
        total = $urandom_range(20, 1);
      end
      default: begin
        nbins = $urandom_range(HIT_BINS, 1);
        total = $urandom_range(total_max, nbins);
      end
    endcase
    if (total > total_max) total = total_max;
    if (nbins > total) nbins = total;
    if (total > pool.size()) return;

    for (int bin = 0; bin < nbins; bin++) counts[bin] = 1;
    for (int extra = nbins; extra < total; extra++) begin
      int bin;
      bin = (shape == SHAPE_LONG || $urandom_range(3) == 0) ? 0 : $urandom_range(nbins - 1);
      counts[bin]++;
    end
    for (int bin = 0; bin < nbins; bin++) begin
      int other;
      other = $urandom_range(nbins - 1);
      {counts[bin], counts[other]} = {counts[other], counts[bin]};
    end

    // Keys: a few shaders per context, so neighbouring bins often share a context
    ctx_span = $urandom_range(1) ? 4 : 1;
    while (keys.size() < nbins) begin
      key.ctx = CTX_W'($urandom_range(ctx_span - 1));
      key.shader = SHADER_W'($urandom_range(1) ? $urandom_range(63) : $urandom);
      duplicate = 1'b0;
      foreach (keys[index]) if (keys[index] == key) duplicate = 1'b1;
      if (!duplicate) keys.push_back(key);
    end
    keys.sort();

    queued_reads.delete();
    for (int bin = 0; bin < HIT_BINS; bin++) queued_bins[bin] = random_bin();
    for (int bin = 0; bin < nbins; bin++) begin
      int list[$];
      for (int hit = 0; hit < counts[bin]; hit++) begin
        int entry;
        entry = take_from_pool();
        owner[entry] = OWN_QUEUED;
        list.push_back(entry);
      end
      for (int hit = 0; hit < counts[bin]; hit++) begin
        read_t read;
        hit_rec_t rec;
        rec = random_rec();
        rec.user.ctx = keys[bin].ctx;
        rec.user.shader = keys[bin].shader;
        rec.user.ray_id = RAY_ID_W'(ray_count);
        ray_count++;
        store_rec[list[hit]] = rec;
        store_link[list[hit]] = hit_entry_t'((hit + 1 < counts[bin]) ? list[hit+1] :
                                             reserved[$urandom_range(reserved.size()-1)]);
        read.entry = list[hit];
        read.bin_end = (hit + 1 == counts[bin]);
        read.rec = rec;
        queued_reads.push_back(read);
      end
      queued_bins[bin].key   = keys[bin];
      queued_bins[bin].count = HIT_COUNT_W'(counts[bin]);
      queued_bins[bin].head  = hit_entry_t'(list[0]);
    end
    queued_nbins = nbins;
    queued_total = total;
    queued_valid = 1'b1;
    queued_offer = cycles + ((offer_delay_max == 0) ? 0 : $urandom_range(offer_delay_max));
  endfunction

  // Everything the drain held is gone after a reset
  function automatic void forget_all();
    exp_reads.delete();
    exp_beats.delete();
    queued_reads.delete();
    pending_valid = 1'b0;
    queued_valid = 1'b0;
    batch_active = 1'b0;
    ref_place = 0;
    entries_model = 0;
    prev_out_valid = 1'b0;
    for (int ctx = 0; ctx < N_CTX; ctx++) undecided[ctx] = 0;
    prev_last_read = -1000;
    pool.delete();
    for (int entry = 0; entry < HIT_ENTRIES; entry++) begin
      if (owner[entry] != OWN_RESERVED) begin
        owner[entry] = OWN_FREE;
        pool.push_back(entry);
      end
    end
  endfunction

  function automatic bit drain_empty();
    return exp_reads.size() == 0 && exp_beats.size() == 0 && !pending_valid && entries_model == 0;
  endfunction

  // The batch's last hit has gone: latency bound when the output never pushed back
  function automatic void hit_gone();
    batch_gone++;
    if (batch_active && batch_gone == batch_total) begin
      int latency;
      latency = cycles - batch_hand_cycle;
      if (!batch_stalled) begin
        latency_checks++;
        if (latency - batch_total > latency_worst) latency_worst = latency - batch_total;
        check(latency <= batch_total + LATENCY_SLACK, $sformatf(
              "batch of %0d hits took %0d cycles from hand-over", batch_total, latency));
      end
      batches_done++;
    end
  endfunction

  always @(posedge clk) begin
    cycles <= cycles + 1;

    if (!rst_n) begin
      reset_cycles <= reset_cycles + 1;
      if (reset_cycles > 0) begin
        check(
            !pkt_valid && !pkt_last && !rd_valid && !free_valid && !ev_drop && !ev_hit_out &&
              !ev_packet && !ev_out_stall && !busy && hand_ready && entries == '0,
            "outputs not quiet in reset");
      end
      forget_all();
      hand_valid <= 1'b0;
      if (reset_left > 0) reset_left--;
      else rst_n <= 1'b1;
    end else begin
      reset_cycles <= 0;

      // Status
      check(int'(entries) == entries_model, $sformatf(
            "o_entries %0d, expected %0d", entries, entries_model));
      check(hand_ready == !busy, "o_hand_ready is not the inverse of o_busy");
      if (!busy) begin
        check(drain_empty() && (!batch_active || batch_freed == batch_total), $sformatf(
              "idle with %0d reads, %0d beats and %0d entries left",
              exp_reads.size(),
              exp_beats.size(),
              entries_model
              ));
      end else if (drain_empty() && cycles - empty_since > BUSY_TAIL_MAX) begin
        report_failure("busy with nothing left");
        empty_since = cycles;
      end
      if (!drain_empty()) empty_since = cycles;

      // Fate and TDEST of the hit whose read data is back in this cycle. A drop is an event of
      // this cycle, with the hit's context.
      if (pending_valid) begin
        bit out;
        bit open;
        out = is_output(ctx_state[pending.rec.user.ctx]);
        undecided[pending.rec.user.ctx]--;
        if (out) begin
          check(!ev_drop, "drop event for a hit that is output");
        end else begin
          check(ev_drop && int'(drop_ctx) == int'(pending.rec.user.ctx), $sformatf(
                "drop event %0b of context %0d, expected a drop of context %0d",
                ev_drop,
                drop_ctx,
                pending.rec.user.ctx
                ));
        end
        open = exp_beats.size() > 0 && !exp_beats[exp_beats.size()-1].decided;
        if (open) begin
          exp_beats[exp_beats.size()-1].decided = 1'b1;
          exp_beats[exp_beats.size()-1].last = !out;
          if (!out) packets_before_drop++;
        end
        if (out) begin
          beat_t beat;
          int place;
          place = open ? ref_place + 1 : 1;
          beat.rec = pending.rec;
          beat.dest = ctx_port[pending.rec.user.ctx];
          beat.decided = pending.bin_end || place == HIT_PACKET_MAX;
          beat.last = beat.decided;
          if (pending.bin_end) packets_bin_end++;
          else if (place == HIT_PACKET_MAX) packets_full++;
          ref_place = place;
          exp_beats.push_back(beat);
        end else begin
          drops++;
          hit_gone();
        end
        pending_valid = 1'b0;
      end else begin
        check(!ev_drop, "drop event with no hit read back");
      end

      // Read in this cycle: the next entry of the walk, key order then list order
      if (rd_valid) begin
        if (exp_reads.size() == 0) begin
          report_failure($sformatf("read of entry %0d with no hit left to read", rd_entry));
        end else begin
          pending = exp_reads.pop_front();
          pending_valid = 1'b1;
          check(int'(rd_entry) == pending.entry && owner[rd_entry] == OWN_DRAIN, $sformatf(
                "read entry %0d, expected %0d", rd_entry, pending.entry));
          owner[rd_entry] = OWN_READ;
          read_cycle[rd_entry] = cycles;
          if (batch_first_read < 0) batch_first_read = cycles;
          batch_last_read = cycles;
        end
      end else if (batch_active && batch_first_read >= 0 && exp_reads.size() > 0 &&
                   !batch_stalled) begin
        report_failure("read gap inside a batch with no backpressure");
      end
      if (rd_valid && !batch_stalled) rate_checks++;

      // Free: an entry the drain has read, once, in a later cycle. Its contents are
      // overwritten at once, as the gather may reuse it.
      if (free_valid) begin
        check(owner[free_entry] == OWN_READ && read_cycle[free_entry] < cycles, $sformatf(
              "free of entry %0d, owner %0d", free_entry, owner[free_entry]));
        if (owner[free_entry] == OWN_READ) begin
          return_to_pool(int'(free_entry));
          store_rec[free_entry]  = random_rec();
          store_link[free_entry] = hit_entry_t'($urandom);
          batch_freed++;
        end
        entries_model--;
      end

      // Hit packet output
      check(!pkt_last || pkt_valid, "TLAST without TVALID");
      check(
          ev_hit_out == (pkt_valid && pkt_ready) && ev_packet == (pkt_valid && pkt_ready &&
            pkt_last) && ev_out_stall == (pkt_valid && !pkt_ready),
          "output events");
      if (prev_out_valid && !prev_out_ready) begin
        check(pkt_valid && pkt_data == prev_out_data && pkt_last == prev_out_last &&
                pkt_dest === prev_out_dest, "output changed while stalled");
        if (exp_beats.size() != 0 && ctx_port[exp_beats[0].rec.user.ctx] != exp_beats[0].dest)
          dest_moved_held++;
      end
      if (pkt_valid && !pkt_ready) begin
        stall_cycles++;
        batch_stalled = 1'b1;
      end
      if (pkt_valid && pkt_ready) begin
        if (exp_beats.size() == 0) begin
          report_failure($sformatf("beat of ray %0d with no hit due", pkt_data.user.ray_id));
        end else if (!exp_beats[0].decided) begin
          report_failure($sformatf("ray %0d left before its TLAST was known", pkt_data.user.ray_id
                         ));
          void'(exp_beats.pop_front());
        end else begin
          beat_t beat;
          beat = exp_beats.pop_front();
          check(pkt_data == beat.rec && pkt_last == beat.last, $sformatf(
                "beat ray %0d last %0d, expected ray %0d last %0d",
                pkt_data.user.ray_id,
                pkt_last,
                beat.rec.user.ray_id,
                beat.last
                ));
          check(pkt_dest === beat.dest, $sformatf(
                "beat ray %0d TDEST %0b, PORT was %0b at its fate", pkt_data.user.ray_id,
                pkt_dest, beat.dest));
          dest_beats[beat.dest]++;
          if (ctx_port[beat.rec.user.ctx] != beat.dest) dest_moved++;
          beats_out++;
          hit_gone();
        end
      end
      prev_out_valid = pkt_valid;
      prev_out_ready = pkt_ready;
      prev_out_data  = pkt_data;
      prev_out_last  = pkt_last;
      prev_out_dest  = pkt_dest;

      // Hand-over in this cycle
      if (hand_valid && hand_ready) begin
        if (batch_active && batch_gone != batch_total)
          report_failure("hand-over into a busy drain");
        if (batch_active) begin
          prev_last_read = batch_last_read;
          prev_stalled   = batch_stalled;
        end
        foreach (queued_reads[index]) begin
          exp_reads.push_back(queued_reads[index]);
          owner[queued_reads[index].entry] = OWN_DRAIN;
          undecided[queued_reads[index].rec.user.ctx]++;
        end
        batch_active = 1'b1;
        batch_hand_cycle = cycles;
        batch_total = queued_total;
        batch_gone = 0;
        batch_freed = 0;
        batch_stalled = (stall_left > 0) || (ready_pct < 100);
        batch_first_read = -1;
        batch_offer = offer_cycle;
        entries_model += queued_total;
        queued_valid = 1'b0;
        batches_handed++;
      end

      // Batch switch: the first read of a batch offered by the previous batch's last read
      if (batch_active && batch_first_read == cycles && !prev_stalled &&
          batch_offer <= prev_last_read) begin
        switch_checks++;
        if (cycles - prev_last_read > switch_worst) switch_worst = cycles - prev_last_read;
        check(cycles - prev_last_read <= SWITCH_MAX, $sformatf(
              "batch switch took %0d cycles", cycles - prev_last_read));
      end

      // Next hand-over offer
      if (!queued_valid && !stop_batches) build_batch();
      if (queued_valid && cycles >= queued_offer) begin
        if (!hand_valid || hand_ready) offer_cycle = cycles + 1;
        hand_valid <= 1'b1;
        hand_bins  <= queued_bins;
        hand_nbins <= HIT_NBINS_W'(queued_nbins);
      end else begin
        hand_valid <= 1'b0;
        for (int bin = 0; bin < HIT_BINS; bin++) hand_bins[bin] <= random_bin();
        hand_nbins <= HIT_NBINS_W'($urandom_range(HIT_BINS));
      end

      // A context's PORT changes only while none of its handed-over hits waits for its fate,
      // so a packet keeps one TDEST. Decided hits of the context may still wait for the output.
      if (port_change_pct > 0 && $urandom_range(99) < port_change_pct) begin
        int ctx;
        ctx = $urandom_range(N_CTX - 1);
        if (undecided[ctx] == 0) ctx_port[ctx] <= !ctx_port[ctx];
      end

      if (reset_left > 0) rst_n <= 1'b0;
    end

    // Output backpressure and context states
    if (stall_left > 0) begin
      stall_left--;
      pkt_ready <= 1'b0;
    end else if ($urandom_range(999) < stall_burst_pct) begin
      stall_left = $urandom_range(40, 2);
      pkt_ready <= 1'b0;
    end else begin
      pkt_ready <= ($urandom_range(99) < ready_pct);
    end
    if ($urandom_range(99) < state_change_pct) begin
      ctx_state[$urandom_range(N_CTX-1)] <= random_state();
    end
  end

  // Ready and the packet output come from flip-flops: flip the inputs mid-cycle and compare
  always @(negedge clk) begin
    if (probe && rst_n) begin
      logic ready_before;
      logic valid_before;
      logic last_before;
      hit_rec_t data_before;
      logic dest_before;
      logic hand_saved;
      logic ready_saved;
      ready_before = hand_ready;
      valid_before = pkt_valid;
      last_before = pkt_last;
      data_before = pkt_data;
      dest_before = pkt_dest;
      hand_saved = hand_valid;
      ready_saved = pkt_ready;
      hand_valid = !hand_saved;
      pkt_ready = !ready_saved;
      #0.25;
      if (hand_ready !== ready_before || pkt_valid !== valid_before || pkt_last !== last_before ||
          pkt_data !== data_before || pkt_dest !== dest_before) begin
        report_failure("o_hand_ready or the packet output follows an input");
      end
      hand_valid = hand_saved;
      pkt_ready  = ready_saved;
    end
  end

  task automatic set_traffic(int shapes, int ready, int bursts, int changes, int drop, int delay,
                             int max_total);
    shape_mask = shapes;
    ready_pct = ready;
    stall_burst_pct = bursts;
    state_change_pct = changes;
    drop_pct = drop;
    offer_delay_max = delay;
    total_max = max_total;
  endtask

  task automatic run_batches(string name, int count);
    int start_handed;
    int start_beats;
    int start_drops;
    start_handed = batches_handed;
    start_beats  = beats_out;
    start_drops  = drops;
    stop_batches = 1'b0;
    while (batches_handed - start_handed < count) @(posedge clk);
    stop_batches = 1'b1;
    while (busy || queued_valid) @(posedge clk);
    repeat (4) @(posedge clk);
    $display("phase %-28s %4d batches, %6d beats, %5d drops", name, batches_handed - start_handed,
             beats_out - start_beats, drops - start_drops);
  endtask

  initial begin
    int unsigned seed;
    int order[HIT_ENTRIES];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    cycles = 0;
    reset_cycles = 0;
    batches_handed = 0;
    batches_done = 0;
    beats_out = 0;
    drops = 0;
    packets_full = 0;
    packets_bin_end = 0;
    packets_before_drop = 0;
    latency_checks = 0;
    latency_worst = 0;
    switch_checks = 0;
    switch_worst = 0;
    rate_checks = 0;
    stall_cycles = 0;
    resets_in_batch = 0;
    dest_beats = '{0, 0};
    dest_moved = 0;
    dest_moved_held = 0;
    port_change_pct = 5;
    ray_count = 0;
    stall_left = 0;
    reset_left = 0;
    probe = 1'b0;
    stop_batches = 1'b1;
    empty_since = 0;
    prev_stalled = 1'b1;
    offer_cycle = 0;
    set_traffic(1 << SHAPE_RANDOM, 100, 0, 0, 0, 0, HIT_HELD_MAX);
    hand_valid = 1'b0;
    hand_nbins = '0;
    pkt_ready  = 1'b1;
    for (int bin = 0; bin < HIT_BINS; bin++) hand_bins[bin] = '0;
    for (int ctx = 0; ctx < N_CTX; ctx++) ctx_state[ctx] = CTX_ACTIVE;
    ctx_port = N_CTX'($urandom);

    // The gather keeps one entry per bin slot, so 32 entries are never part of a batch
    for (int entry = 0; entry < HIT_ENTRIES; entry++) order[entry] = entry;
    order.shuffle();
    for (int entry = 0; entry < HIT_ENTRIES; entry++) begin
      store_rec[entry] = random_rec();
      store_link[entry] = hit_entry_t'($urandom);
      owner[entry] = OWN_FREE;
      read_cycle[entry] = 0;
    end
    for (int index = 0; index < HIT_BINS; index++) begin
      owner[order[index]] = OWN_RESERVED;
      reserved.push_back(order[index]);
    end

    rst_n = 1'b0;
    reset_left = 3;
    repeat (6) @(posedge clk);
    probe = 1'b1;

    // Full rate: rate, latency and batch switch
    set_traffic(5'b11111, 100, 0, 0, 0, 0, 112);
    run_batches("full rate, all active", 200);
    set_traffic(5'b11111, 100, 0, 0, 0, 30, HIT_HELD_MAX);
    run_batches("full rate, offers spread", 100);
    set_traffic(5'b11111, 100, 0, 20, 30, 0, 112);
    run_batches("full rate, state changes", 200);
    set_traffic(1 << SHAPE_LONG, 100, 0, 40, 20, 0, HIT_HELD_MAX);
    run_batches("long bins, drops", 60);
    set_traffic(1 << SHAPE_SMALL, 100, 0, 40, 20, 0, HIT_HELD_MAX);
    run_batches("small bins, drops", 100);

    // Backpressure, with PORT changes while decided hits wait
    port_change_pct = 20;
    set_traffic(5'b11111, 70, 5, 10, 20, 10, HIT_HELD_MAX);
    run_batches("random backpressure", 200);
    set_traffic(5'b11111, 20, 20, 30, 30, 0, 112);
    run_batches("heavy backpressure", 100);
    set_traffic(5'b11011, 50, 10, 80, 50, 0, HIT_HELD_MAX);
    run_batches("state storm", 100);

    // Reset in the middle of a batch, then traffic from the first cycle
    set_traffic(5'b11111, 80, 5, 20, 20, 0, HIT_HELD_MAX);
    stop_batches = 1'b0;
    for (int reset = 0; reset < 20; reset++) begin
      repeat ($urandom_range(150, 1)) @(posedge clk);
      if (busy) resets_in_batch++;
      reset_left = $urandom_range(4, 1);
      repeat (2) @(posedge clk);
      while (!rst_n || reset_left > 0) @(posedge clk);
    end
    run_batches("resets in batches", 50);

    set_traffic(5'b11111, 60, 3, 10, 15, 20, HIT_HELD_MAX);
    run_batches("random after resets", 200);

    $display("batches %0d, beats %0d, drops %0d", batches_handed, beats_out, drops);
    $display("packets of 16 %0d, ended by bin %0d, ended before a drop %0d", packets_full,
             packets_bin_end, packets_before_drop);
    $display("latency checks %0d (worst hits + %0d cycles), batch switches %0d (worst %0d cycles)",
             latency_checks, latency_worst, switch_checks, switch_worst);
    $display("reads checked at full rate %0d, stall cycles %0d, resets in a batch %0d",
             rate_checks, stall_cycles, resets_in_batch);
    $display("TDEST 0 on %0d beats, 1 on %0d, %0d after a PORT change (%0d stalled cycles)",
             dest_beats[0], dest_beats[1], dest_moved, dest_moved_held);
    if (packets_full < 100 || packets_bin_end < 1000 || packets_before_drop < 100 ||
        latency_checks < 200 || switch_checks < 100 || stall_cycles < 1000 ||
        resets_in_batch < 10 || drops < 1000) begin
      report_failure("stimulus missed a packet end, latency check, switch, stall, reset or drop");
    end
    if (dest_beats[0] < 1000 || dest_beats[1] < 1000 || dest_moved < 50 ||
        dest_moved_held < 50) begin
      report_failure("stimulus missed a TDEST value or a PORT change while a decided hit waited");
    end
    $display("ath_hit_drain: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

  always @(posedge clk) begin
    if (cycles > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog at %0d cycles", cycles);
      $display("ath_hit_drain: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1);
    end
  end

endmodule
