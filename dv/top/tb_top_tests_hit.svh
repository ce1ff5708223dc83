// Hit return path tests, included in tb_top

localparam int OP_HIT_FLUSH = 7;
// Reserved counter word between CNT_HIT_CLOSE_BINS and CNT_HIT_CLOSE_TIMEOUT
localparam logic [APB_ADDR_W-1:0] CNT_HIT_RESERVED_ADDR = 12'h260;

task automatic hit_setup(input int threshold, input int timeout_cycles = 0);
  reg_write(REG_HIT_THRESHOLD, 32'(threshold));
  reg_write(REG_HIT_TIMEOUT, 32'(timeout_cycles));
endtask

// Wait until every admitted hit the model expects has left
task automatic hit_drain(input longint limit = 50_000);
  longint start;
  u_hit_source.wait_idle(limit);
  start = cycle;
  while (u_hit_scoreboard.outstanding() != 0) begin
    @(posedge clk);
    if (cycle - start > limit)
      $fatal(1, "hit drain: %0d hits still expected after %0d cycles",
             u_hit_scoreboard.outstanding(), limit);
  end
  repeat (32) @(posedge clk);
endtask

task automatic hit_flush_and_drain(input longint limit = 50_000);
  u_hit_source.wait_idle(limit);
  command(OP_HIT_FLUSH, 0);
  hit_drain(limit);
endtask

function automatic int hits_out_of(input int c, input int from);
  int count;
  count = 0;
  for (int i = from; i < u_hit_sink.received.size(); i++)
    if (u_hit_sink.received[i].user.ctx == c) count++;
  return count;
endfunction

task automatic read_held(output int held[N_CTX]);
  logic [31:0] value;
  reg_read(REG_HIT_HELD, value);
  for (int c = 0; c < N_CTX; c++) held[c] = int'(value[8*c+:8]);
endtask

// Counters and the quiet hit path, at the end of every test that used it
task automatic hit_finish_checks();
  u_hit_scoreboard.final_check();
  if (!u_hit_scoreboard.seen_traffic) begin
    u_hit_scoreboard.deferred_verdict();
    return;
  end
  u_apb.read_check(REG_HIT_HELD, 0);
  u_apb.read_check(REG_HIT_STATUS, 32'(HIT_HELD_MAX) << 8);
  check_counter(REG_CNT_HITS_IN, u_hit_scoreboard.count_in, "CNT_HITS_IN");
  check_counter(REG_CNT_HITS_OUT, u_hit_scoreboard.count_out, "CNT_HITS_OUT");
  check_counter(REG_CNT_HIT_PACKETS, u_hit_scoreboard.count_packets, "CNT_HIT_PACKETS");
  check_counter(REG_CNT_HITS_DROPPED, u_hit_scoreboard.count_dropped, "CNT_HITS_DROPPED");
  check_counter(REG_CNT_HIT_CLOSE_FILL, u_hit_scoreboard.count_close[HIT_CLOSE_FILL],
                "CNT_HIT_CLOSE_FILL");
  check_counter(REG_CNT_HIT_CLOSE_FLUSH, u_hit_scoreboard.count_close[HIT_CLOSE_FLUSH],
                "CNT_HIT_CLOSE_FLUSH");
  check_counter(REG_CNT_HIT_CLOSE_STANDING, u_hit_scoreboard.count_close[HIT_CLOSE_STANDING],
                "CNT_HIT_CLOSE_STANDING");
  check_counter(REG_CNT_HIT_CLOSE_BINS, u_hit_scoreboard.count_close[HIT_CLOSE_BINS],
                "CNT_HIT_CLOSE_BINS");
  u_apb.read_check(CNT_HIT_RESERVED_ADDR, 0);
  reg_write(CNT_HIT_RESERVED_ADDR, 32'hFFFF_FFFF, 1);
  u_apb.read_check(CNT_HIT_RESERVED_ADDR, 0);
  check_counter(REG_CNT_HIT_CLOSE_TIMEOUT, u_hit_scoreboard.count_close[HIT_CLOSE_TIMEOUT],
                "CNT_HIT_CLOSE_TIMEOUT");
  check_counter(REG_CNT_HIT_OUT_STALL, u_hit_scoreboard.count_out_stall, "CNT_HIT_OUT_STALL");

  // The model checks the reads above once it has caught up with them
  repeat (16) @(posedge clk);
  u_hit_scoreboard.deferred_verdict();
endtask

task automatic expect_cause(input string name, input int cause, input longint seen);
  if (u_hit_scoreboard.cause_seen[cause] <= seen)
    $fatal(1, "%s: no hand-over by %s", name, u_hit_scoreboard.cause_name(cause));
endtask

// Mixed contexts and keys at random rates, with random and long output stalls
task automatic test_hit_stream();
  start_test(200_000);
  for (int c = 0; c < N_CTX; c++) enable(c);

  // Uniform IDs, input gaps, random ready
  u_hit_source.new_shader_ids(8);
  u_hit_source.gap_percent = 20;
  u_hit_sink.set_random(80);
  u_hit_source.send_random(2000);
  u_hit_source.wait_idle();

  // Skewed IDs in bursts, long stalls
  u_hit_source.new_shader_ids(12, 1);
  u_hit_source.gap_percent = 0;
  u_hit_source.burst_length = 40;
  u_hit_source.burst_gap = 30;
  u_hit_sink.set_random(90, 5);
  u_hit_source.send_random(2000, 4'b0111);
  hit_flush_and_drain();
  u_hit_sink.set_always();
  if (u_hit_sink.beats != 4000)
    $fatal(1, "hit_stream: %0d hits out, expected 4000", u_hit_sink.beats);
endtask

// 224 hits with one key fill the store and leave as 14 full packets
task automatic test_hit_one_key();
  logic [SHADER_W-1:0] shader;
  start_test(50_000);
  enable(1);
  hit_setup(224);
  shader = SHADER_W'($urandom);
  for (int i = 0; i < 224; i++) u_hit_source.send(1, shader);
  hit_drain(5_000);
  if (u_hit_sink.beats != 224 || u_hit_sink.packets != 14)
    $fatal(1, "hit_one_key: %0d hits in %0d packets, expected 224 in 14", u_hit_sink.beats,
           u_hit_sink.packets);
  expect_cause("hit_one_key", HIT_CLOSE_FILL, 0);
  for (int i = 0; i < u_hit_sink.received_last.size(); i++)
    if (u_hit_sink.received_last[i] != (i % 16 == 15))
      $fatal(1, "hit_one_key: TLAST %0d on hit %0d", u_hit_sink.received_last[i], i);
endtask

// Three hits of each of 32 or 33 keys, interleaved so the 33rd key arrives with 32 bins taken
task automatic test_hit_keys(input int keys);
  string name;
  longint bins_before;
  name = keys == 32 ? "hit_keys_32" : "hit_keys_33";
  start_test(50_000);
  for (int c = 0; c < N_CTX; c++) enable(c);
  hit_setup(224);
  u_hit_source.new_shader_ids(9);
  bins_before = u_hit_scoreboard.cause_seen[HIT_CLOSE_BINS];
  for (int round = 0; round < 3; round++)
    for (int k = 0; k < keys; k++)
      u_hit_source.send(k % N_CTX, u_hit_source.shader_id(k%N_CTX, k/N_CTX));
  hit_flush_and_drain(5_000);
  if (u_hit_sink.beats != 3 * keys)
    $fatal(1, "%s: %0d hits out, expected %0d", name, u_hit_sink.beats, 3 * keys);
  if (keys == 32) begin
    if (u_hit_sink.packets != 32 || u_hit_scoreboard.batches_done != 1)
      $fatal(1, "%s: %0d packets in %0d batches, expected 32 in one", name, u_hit_sink.packets,
             u_hit_scoreboard.batches_done);
    expect_cause(name, HIT_CLOSE_FLUSH, 0);
  end else begin
    expect_cause(name, HIT_CLOSE_BINS, bins_before);
  end
endtask

// Output stalled: the store fills to 224 held hits, the input stalls, then everything drains
task automatic test_hit_store_full();
  int held[N_CTX];
  int total;
  logic [31:0] status;
  longint stalled;
  start_test(80_000);
  for (int c = 0; c < N_CTX; c++) enable(c);
  u_hit_sink.set_never();
  u_hit_source.new_shader_ids(8);
  u_hit_source.send_random(300);

  // Wait for the input to stall for good
  stalled = 0;
  while (stalled < 300) begin
    @(posedge clk);
    if (hit_tvalid === 1'b1 && hit_tready !== 1'b1) stalled++;
    else stalled = 0;
  end
  // The store holds 224 hits. A hit that was admitted and waits for an entry counts as held
  // too, so HIT_HELD adds up to every hit accepted so far.
  read_held(held);
  total = 0;
  for (int c = 0; c < N_CTX; c++) total += held[c];
  reg_read(REG_HIT_STATUS, status);
  $display("hit_store_full: %0d hits accepted, HIT_HELD adds up to %0d, HIT_STATUS 0x%08h",
           u_hit_source.accepted.size(), total, status);
  if (status[15:8] != 0)
    $fatal(1, "hit_store_full: HIT_STATUS shows %0d free entries with the input stalled",
           status[15:8]);
  if (u_hit_source.accepted.size() < HIT_HELD_MAX)
    $fatal(1, "hit_store_full: the input stalled after %0d hits, the store takes %0d",
           u_hit_source.accepted.size(), HIT_HELD_MAX);
  if (total != u_hit_source.accepted.size())
    $fatal(1, "hit_store_full: HIT_HELD adds up to %0d with %0d hits accepted and none out", total,
           u_hit_source.accepted.size());

  u_hit_sink.set_always();
  hit_flush_and_drain(20_000);
  if (u_hit_sink.beats != 300)
    $fatal(1, "hit_store_full: %0d hits out, expected 300", u_hit_sink.beats);
endtask

// Every hand-over cause on its own
task automatic test_hit_causes();
  longint seen;
  longint start;
  logic [SHADER_W-1:0] shader;
  int first_out;
  start_test(150_000);
  for (int c = 0; c < N_CTX; c++) enable(c);
  u_hit_source.new_shader_ids(4);

  // FILL at the threshold
  hit_setup(16);
  seen = u_hit_scoreboard.cause_seen[HIT_CLOSE_FILL];
  for (int i = 0; i < 16; i++) u_hit_source.send(0, u_hit_source.shader_id(0, i%4));
  hit_drain(2_000);
  expect_cause("hit_causes fill", HIT_CLOSE_FILL, seen);

  // FLUSH of a few hits
  hit_setup(224);
  seen = u_hit_scoreboard.cause_seen[HIT_CLOSE_FLUSH];
  for (int i = 0; i < 5; i++) u_hit_source.send(1, u_hit_source.shader_id(1, i%4));
  hit_flush_and_drain(2_000);
  expect_cause("hit_causes flush", HIT_CLOSE_FLUSH, seen);

  // FILL after HIT_THRESHOLD is written below the open count
  seen = u_hit_scoreboard.cause_seen[HIT_CLOSE_FILL];
  for (int i = 0; i < 50; i++) u_hit_source.send(2, u_hit_source.shader_id(2, i%4));
  u_hit_source.wait_idle();
  repeat (100) @(posedge clk);
  if (u_hit_scoreboard.outstanding() != 50)
    $fatal(1, "hit_causes: %0d hits left before the threshold was lowered",
           50 - u_hit_scoreboard.outstanding());
  reg_write(REG_HIT_THRESHOLD, 16);
  hit_drain(2_000);
  expect_cause("hit_causes lowered threshold", HIT_CLOSE_FILL, seen);

  // TIMEOUT with one hit
  hit_setup(224, 60);
  seen = u_hit_scoreboard.cause_seen[HIT_CLOSE_TIMEOUT];
  first_out = u_hit_sink.beats;
  u_hit_source.send(3, u_hit_source.shader_id(3, 0));
  u_hit_source.wait_idle();
  start = u_hit_source.accept_cycle[$];
  while (u_hit_sink.beats == first_out) begin
    @(posedge clk);
    if (cycle - start > 2_000) $fatal(1, "hit_causes: the single hit never timed out");
  end

  // Handed over 60 cycles after its handshake at the earliest, and out within the latency
  // bound of a batch of one after that, plus a few cycles for the hand-over itself
  if (u_hit_sink.last_beat_cycle - start < 60 || u_hit_sink.last_beat_cycle - start > 60 + 33 + 8)
    $fatal(1, "hit_causes: the single hit left %0d cycles after its handshake, timeout 60",
           u_hit_sink.last_beat_cycle - start);
  repeat (32) @(posedge clk);
  expect_cause("hit_causes timeout", HIT_CLOSE_TIMEOUT, seen);
  hit_setup(224, 0);

  // STANDING: a save of a context with hits in the open batch
  seen = u_hit_scoreboard.cause_seen[HIT_CLOSE_STANDING];
  first_out = u_hit_sink.received.size();
  for (int i = 0; i < 6; i++) u_hit_source.send(2, u_hit_source.shader_id(2, i%4));
  u_hit_source.wait_idle();
  repeat (40) @(posedge clk);
  begin
    bit error;
    start_save(2, 32'h0010_0000);
    wait_save_end(2, 5_000, error);
    if (error) $fatal(1, "hit_causes: the save ended with SAVE_ERROR");
  end
  hit_drain(2_000);
  expect_cause("hit_causes standing", HIT_CLOSE_STANDING, seen);
  if (hits_out_of(2, first_out) != 6)
    $fatal(1, "hit_causes: %0d of 6 hits of the saved context left", hits_out_of(2, first_out));
  enable(2);

  // BINS: a 33rd key
  seen = u_hit_scoreboard.cause_seen[HIT_CLOSE_BINS];
  u_hit_source.new_shader_ids(9);
  for (int k = 0; k < 33; k++)
    u_hit_source.send(k % N_CTX, u_hit_source.shader_id(k % N_CTX, k / N_CTX));
  hit_flush_and_drain(5_000);
  expect_cause("hit_causes bins", HIT_CLOSE_BINS, seen);

  // Hits wait for an entry: a batch is held at the output while the open batch fills the
  // store. A batch of one to four hits fits the drain's output buffer whole, so the drain
  // holds no entry while it waits. One of 60 still holds entries when the output moves
  // again, and the input refills every entry it frees. Either way the waiting hits join
  // later, and the wait ends in a hand-over of 224 hits with no free entry, by FILL.
  u_hit_source.new_shader_ids(8);
  for (int attempt = 0; attempt < 5; attempt++) begin
    longint stalled;
    longint full_before;
    int size;
    size = attempt < 4 ? attempt + 1 : 60;
    seen = u_hit_scoreboard.cause_seen[HIT_CLOSE_FILL];
    full_before = u_hit_scoreboard.full_handovers;
    u_hit_sink.set_never();
    for (int i = 0; i < size; i++) u_hit_source.send(0, u_hit_source.shader_id(0, i % 8));
    hit_flush_wait();
    u_hit_source.send_random(240);
    stalled = 0;
    while (stalled < 100) begin
      @(posedge clk);
      if (hit_tvalid === 1'b1 && hit_tready !== 1'b1) stalled++;
      else stalled = 0;
    end
    if (u_dut.hit_free_entries !== '0)
      $fatal(1, "hit_causes: input stalled behind a batch of %0d with %0d free entries", size,
             u_dut.hit_free_entries);
    u_hit_sink.set_always();
    hit_flush_and_drain(10_000);
    if (u_hit_scoreboard.full_handovers == full_before)
      $fatal(1, "hit_causes: no hand-over with every entry in the batch after a batch of %0d",
             size);
    expect_cause($sformatf("hit_causes entry wait %0d", size), HIT_CLOSE_FILL, seen);
  end
endtask

// A flush after the last hit, while the hit may still be on its way into the batch
task automatic hit_flush_wait();
  u_hit_source.wait_idle();
  command(OP_HIT_FLUSH, 0);
  repeat (64) @(posedge clk);
endtask

task automatic hit_flush_at(input int offset);
  forever begin
    @(negedge clk);
    if (u_hit_source.pending.size() == 1 && hit_tvalid === 1'b1 && hit_tready === 1'b1) break;
  end
  repeat (offset) @(negedge clk);
  command(OP_HIT_FLUSH, $urandom % N_CTX, 1);
  if (u_apb.first_access_cycle != u_hit_source.accept_cycle[$] + 1 + offset)
    $fatal(1, "testbench: hit flush decoded at cycle %0d, last hit at %0d, offset %0d",
           u_apb.first_access_cycle, u_hit_source.accept_cycle[$], offset);
endtask

// HIT_TIMEOUT 0: a flush in any cycle after the last hit's handshake sends every hit out
task automatic test_hit_flush_offsets();
  start_test(100_000);
  for (int c = 0; c < N_CTX; c++) enable(c);
  hit_setup(224, 0);
  for (int offset = 0; offset <= 12; offset++) begin
    longint start;
    int out_before;
    out_before = u_hit_sink.beats;
    for (int i = 0; i <= offset % 4; i++) u_hit_source.send_random(1);
    hit_flush_at(offset);
    start = cycle;
    while (u_hit_sink.beats != out_before + offset % 4 + 1) begin
      @(posedge clk);
      if (cycle - start > 2_000)
        $fatal(1, "hit_flush_offsets: %0d of %0d hits left after a flush %0d cycles after the last hit",
               u_hit_sink.beats - out_before, offset % 4 + 1, offset);
    end
    repeat (40) @(posedge clk);
  end
  u_apb.read_check(REG_HIT_STATUS, 32'(HIT_HELD_MAX) << 8);
endtask

// Context state of STATUS, read with the held-hit count
task automatic read_state(input int c, output ctx_state_e state, output int held);
  logic [31:0] value;
  int counts[N_CTX];
  reg_read(REG_STATUS, value);
  state = ctx_state_e'(value[2*c+:2]);
  read_held(counts);
  held = counts[c];
endtask

// ABORT and SAVE with hits of the context in the open and the draining batch and the
// output stalled: neither completes while a hit is held, no stale hit leaves afterwards
task automatic test_hit_abort_save();
  ctx_state_e state;
  int held;
  int first_new_id;
  int first_out;
  bit error;
  start_test(120_000);
  for (int c = 0; c < N_CTX; c++) enable(c);
  hit_setup(32);
  u_hit_source.new_shader_ids(6);

  for (int round = 0; round < 2; round++) begin
    int c;
    longint start;
    c = round == 0 ? 1 : 0;
    u_hit_sink.set_never();
    u_hit_source.send_random(32, 4'b0011);
    for (int i = 0; i < 8; i++) u_hit_source.send(i % 2, u_hit_source.pick_shader(i % 2));
    u_hit_source.wait_idle();
    repeat (60) @(posedge clk);
    if (u_hit_scoreboard.open_hits() == 0)
      $fatal(1, "hit_abort_save: no hit in the open batch before the command");

    if (round == 0) command(OP_ABORT, c);
    else start_save(c, 32'h0020_0000);

    // Held hits keep the command from completing while the output is stalled
    for (int poll = 0; poll < 20; poll++) begin
      read_state(c, state, held);
      if (held == 0) $fatal(1, "hit_abort_save: no held hit of context %0d to wait for", c);
      if (state != (round == 0 ? CTX_ABORTING : CTX_SAVING))
        $fatal(1, "hit_abort_save: context %0d reads state %0d with %0d hits held", c, state,
               held);
      repeat (20) @(posedge clk);
    end
    u_apb.read_check(REG_IRQ_STATUS, 0, 32'h00FF);

    // Release the output; completion follows the last held hit
    u_hit_sink.set_random(50);
    start = cycle;
    do begin
      read_state(c, state, held);
      if (cycle - start > 5_000)
        $fatal(1, "hit_abort_save: context %0d still in state %0d with %0d hits held", c, state,
               held);
    end while (state != CTX_DISABLED);
    if (held != 0)
      $fatal(1, "hit_abort_save: context %0d completed with %0d hits held", c, held);
    if (round == 0) begin
      wait_irq_bit(IRQ_ABORT_DONE_LSB + c, 1_000);
      u_scoreboard.note_abort_done(c);
      reg_write(REG_IRQ_STATUS, 32'(1) << (IRQ_ABORT_DONE_LSB + c));
    end else begin
      wait_save_end(c, 1_000, error);
      if (error) $fatal(1, "hit_abort_save: the save ended with SAVE_ERROR");
    end
    hit_flush_and_drain(10_000);

    // The context works again, and only its new hits leave
    first_out = u_hit_sink.received.size();
    enable(c);
    first_new_id = u_hit_source.next_id;
    u_hit_source.send_random(50, 4'b0011);
    hit_flush_and_drain(10_000);
    for (int i = first_out; i < u_hit_sink.received.size(); i++)
      if (u_hit_sink.received[i].user.ctx == c &&
          int'(u_hit_sink.received[i].user.ray_id) < (first_new_id & 16'hFFFF))
        $fatal(1, "hit_abort_save: stale hit 0x%04h of context %0d left after the %s completed",
               u_hit_sink.received[i].user.ray_id, c, round == 0 ? "abort" : "save");
    if (hits_out_of(c, first_out) == 0)
      $fatal(1, "hit_abort_save: context %0d sent nothing after it was enabled again", c);
  end
  u_hit_sink.set_always();
endtask

// Hits whose fate the drain has decided and that have not yet left
localparam int DRAIN_REACH = 4;

// DISABLE with hits waiting: dropped at the drain, or output if enabled again in time
task automatic test_hit_disable();
  int first_out;
  int waiting;
  start_test(80_000);
  for (int c = 0; c < N_CTX; c++) enable(c);
  hit_setup(224);
  u_hit_source.new_shader_ids(5);

  // Dropped: a batch held at the output and an open batch, then DISABLE
  u_hit_sink.set_never();
  u_hit_source.send_random(30, 4'b1100);
  hit_flush_wait();
  u_hit_source.send_random(30, 4'b1100);
  u_hit_source.wait_idle();
  repeat (40) @(posedge clk);
  first_out = u_hit_sink.received.size();
  waiting = 0;
  foreach (u_hit_source.accepted[i]) if (u_hit_source.accepted[i].user.ctx == 2) waiting++;
  waiting -= hits_out_of(2, 0);
  command(OP_DISABLE, 2);
  u_apb.read_check(REG_STATUS, 32'(CTX_DISABLED) << 4, 32'h30);
  repeat (40) @(posedge clk);
  u_hit_sink.set_random(70);
  hit_flush_and_drain(10_000);

  // The drain may have taken up to four hits before the DISABLE took effect, and those
  // still leave
  if (hits_out_of(2, first_out) > DRAIN_REACH)
    $fatal(1, "hit_disable: %0d hits of the disabled context left", hits_out_of(2, first_out));
  if (u_hit_scoreboard.count_dropped < waiting - DRAIN_REACH)
    $fatal(1, "hit_disable: %0d hits dropped, %0d of the disabled context were waiting",
           u_hit_scoreboard.count_dropped, waiting);

  // Output: disabled and enabled again before the drain takes them
  enable(2);
  u_hit_sink.set_never();
  u_hit_source.send_random(20, 4'b0100);
  hit_flush_wait();
  u_hit_source.send_random(20, 4'b0100);
  u_hit_source.wait_idle();
  repeat (40) @(posedge clk);
  first_out = u_hit_sink.received.size();
  command(OP_DISABLE, 2);
  enable(2);
  u_hit_sink.set_always();
  hit_flush_and_drain(10_000);
  if (hits_out_of(2, first_out) < 38)
    $fatal(1, "hit_disable: %0d of 40 hits left after the context was enabled again",
           hits_out_of(2, first_out));
endtask

// Hits of one context arrive in every cycle around a DISABLE or an ABORT of it, while an
// earlier batch of the context drains into a stalling output. The scoreboard admits each
// hit by the state of its handshake cycle, and HIT_HELD after a DISABLE must count exactly
// the hits accepted up to the cycle after the decode cycle.
localparam int HIT_EDGE_REACH = 6;

task automatic test_hit_state_edge();
  logic [2*HIT_EDGE_REACH:0] covered[2];
  bit error;
  start_test(200_000);
  for (int c = 0; c < N_CTX; c++) enable(c);
  hit_setup(224);
  u_hit_source.new_shader_ids(4);
  covered[0] = 0;
  covered[1] = 0;
  for (int round = 0; round < 8; round++) begin
    int kind, c, first, admitted;
    int held[N_CTX];
    longint decode;
    kind = round % 2;
    c = (round / 2) % N_CTX;

    // A batch with hits of the context in the drain
    u_hit_sink.set_random(30);
    u_hit_source.send_random(24, 4'b1111);
    hit_flush_wait();

    // A hit of the context in every cycle around the command
    first = u_hit_source.accept_cycle.size();
    for (int i = 0; i < 3 * HIT_EDGE_REACH + 8; i++) u_hit_source.send(c, u_hit_source.pick_shader(c));
    wait (u_hit_source.accept_cycle.size() >= first + HIT_EDGE_REACH + $urandom_range(2, 6));
    @(posedge clk);
    #(SKEW / 2);
    command(kind == 0 ? OP_DISABLE : OP_ABORT, c, 1);
    decode = u_apb.first_access_cycle;
    u_hit_source.wait_idle();
    admitted = 0;
    for (int i = first; i < u_hit_source.accept_cycle.size(); i++) begin
      longint offset;
      offset = u_hit_source.accept_cycle[i] - decode;
      if (offset >= -HIT_EDGE_REACH && offset <= HIT_EDGE_REACH)
        covered[kind][offset+HIT_EDGE_REACH] = 1;
      if (offset <= 1) admitted++;
    end
    $display("hit_state_edge: round %0d, %s of context %0d decoded at cycle %0d, %0d hits admitted",
             round, kind == 0 ? "DISABLE" : "ABORT", c, decode, admitted);

    // The open batch keeps the admitted hits of a disabled context once the drain is done
    u_hit_sink.set_always();
    if (kind == 0) begin
      repeat (300) @(posedge clk);
      read_held(held);
      if (held[c] != admitted)
        $fatal(1, "hit_state_edge: round %0d, context %0d holds %0d hits after the DISABLE, expected %0d",
               round, c, held[c], admitted);
    end else begin
      wait_irq_bit(IRQ_ABORT_DONE_LSB + c, 5_000);
      u_scoreboard.note_abort_done(c);
      reg_write(REG_IRQ_STATUS, 32'(1) << (IRQ_ABORT_DONE_LSB + c));
    end
    enable(c);
    hit_flush_and_drain(10_000);
  end
  for (int kind = 0; kind < 2; kind++)
    if (covered[kind] != '1)
      $fatal(1, "hit_state_edge: %s never met a hit at the offsets %b from its decode cycle",
             kind == 0 ? "DISABLE" : "ABORT", ~covered[kind]);
endtask

// A DISABLE, an ABORT or a DISABLE closely followed by an ENABLE takes effect while the drain
// takes the hits of two long bins of the context, with the output always ready or ready half
// the time. The scoreboard decides every hit by the state of its take cycle, checks TLAST on
// the beat before the first dropped hit and checks HIT_HELD in every cycle. The test counts
// the rounds in which the drain took hits of one bin in the cycles on both sides of a change.
// After a DISABLE with no ENABLE behind it, the counters are cleared while the drain drops
// hits and the hit counters are read once the round has drained.
localparam int HIT_DRAIN_ROUNDS = 30;

function automatic bit change_in_bin(input int c, input longint change, input bit to_drop);
  int earlier, later;
  earlier = u_hit_scoreboard.taken_in(change - 1);
  later = u_hit_scoreboard.taken_in(change);
  if (earlier < 0 || later < 0) return 0;
  return u_hit_scoreboard.hits[earlier].ctx == c && u_hit_scoreboard.hits[later].ctx == c &&
      u_hit_scoreboard.hits[earlier].key == u_hit_scoreboard.hits[later].key &&
      u_hit_scoreboard.hits[earlier].drain_drop == !to_drop &&
      u_hit_scoreboard.hits[later].drain_drop == to_drop;
endfunction

// A hit counter read after a round, a difference failing the test at its end
task automatic round_counter(input int round, input logic [APB_ADDR_W-1:0] addr,
                             input longint expected, input string name, inout int differences);
  logic [31:0] value;
  string text;
  reg_read(addr, value);
  if (value == 32'(expected)) return;
  text = $sformatf("hit_drain_edge: round %0d, %s reads %0d, the model counts %0d", round, name,
                   value, expected);
  if (u_hit_scoreboard.deferred_failures != 0) $display("%s", text);
  u_hit_scoreboard.defer_failure(text);
  differences++;
endtask

task automatic test_hit_drain_edge();
  int met[3];
  int reenabled;
  longint cut_before, completions_before;
  int clears_on_drop, counter_differences;
  string lags;
  start_test(400_000);
  for (int c = 0; c < N_CTX; c++) enable(c);
  hit_setup(224);
  u_hit_source.new_shader_ids(2);
  met = '{0, 0, 0};
  reenabled = 0;
  clears_on_drop = 0;
  counter_differences = 0;
  cut_before = u_hit_scoreboard.cut_packets;
  completions_before = u_hit_scoreboard.completions;
  for (int round = 0; round < HIT_DRAIN_ROUNDS; round++) begin
    int kind, c;
    longint change, back, clear;
    bit in_bin;
    kind = round % 3;
    c = $urandom % N_CTX;

    // A batch at the stalled output, two bins of 24 hits of the context among other hits
    u_hit_sink.set_never();
    for (int i = 0; i < 48; i++) u_hit_source.send(c, u_hit_source.shader_id(c, i % 2));
    u_hit_source.send_random(12, 4'hF & ~(4'b1 << c));
    hit_flush_wait();

    // Open the output, then the command a random number of cycles later
    if ((round / 3) % 2 == 0) u_hit_sink.set_always();
    else u_hit_sink.set_random(50);
    repeat ($urandom_range(0, 40)) @(posedge clk);
    command(kind == 1 ? OP_ABORT : OP_DISABLE, c);
    change = u_apb.first_access_cycle + 2;
    back = 0;

    // A counter clear while the drain drops hits of the disabled context
    clear = 0;
    if (kind == 0) begin
      repeat ($urandom_range(0, 4)) @(posedge clk);
      reg_write(REG_CTRL, 1);
      clear = u_apb.first_access_cycle;
    end
    if (kind == 2) begin
      repeat ($urandom_range(0, 3)) @(posedge clk);
      command(OP_ENABLE, c);
      back = u_apb.first_access_cycle + 2;
    end
    hit_drain(10_000);

    in_bin = change_in_bin(c, change, 1);
    if (in_bin) met[kind]++;
    if (kind == 2 && change_in_bin(c, back, 0)) reenabled++;
    $display("hit_drain_edge: round %0d, %s of context %0d from cycle %0d%s%s", round,
             kind == 1 ? "ABORT" : "DISABLE", c, change,
             kind == 2 ? $sformatf(", ENABLE from cycle %0d", back) : "",
             in_bin ? ", inside a bin" : "");

    // A drop taken in the decode cycle of the clear is lost with the counts before it
    if (clear != 0) begin
      int taken;
      taken = u_hit_scoreboard.taken_in(clear);
      if (taken >= 0 && u_hit_scoreboard.hits[taken].drain_drop) clears_on_drop++;
      round_counter(round, REG_CNT_HITS_IN, u_hit_scoreboard.count_in, "CNT_HITS_IN",
                    counter_differences);
      round_counter(round, REG_CNT_HITS_OUT, u_hit_scoreboard.count_out, "CNT_HITS_OUT",
                    counter_differences);
      round_counter(round, REG_CNT_HIT_PACKETS, u_hit_scoreboard.count_packets,
                    "CNT_HIT_PACKETS", counter_differences);
      round_counter(round, REG_CNT_HITS_DROPPED, u_hit_scoreboard.count_dropped,
                    "CNT_HITS_DROPPED", counter_differences);
    end

    if (kind == 1) begin
      wait_irq_bit(IRQ_ABORT_DONE_LSB + c, 5_000);
      u_scoreboard.note_abort_done(c);
      reg_write(REG_IRQ_STATUS, 32'(1) << (IRQ_ABORT_DONE_LSB + c));
    end
    if (kind != 2) enable(c);
  end

  lags = "";
  foreach (u_hit_scoreboard.tlast_lag[i])
    lags = {lags, $sformatf(" %0d", u_hit_scoreboard.tlast_lag[i])};
  $display("hit_drain_edge: changes inside a bin: %0d DISABLE, %0d ABORT, %0d DISABLE before an ENABLE, %0d ENABLE; %0d packets cut by a drop; beats by cycles from the next hit's take, 0 to 7 or more:%s",
           met[0], met[1], met[2], reenabled, u_hit_scoreboard.cut_packets - cut_before, lags);
  foreach (met[kind])
    if (met[kind] == 0)
      $fatal(1, "hit_drain_edge: no %s took effect between two hits of one bin",
             kind == 0 ? "DISABLE" : kind == 1 ? "ABORT" : "DISABLE before an ENABLE");
  if (reenabled == 0) $fatal(1, "hit_drain_edge: no ENABLE took effect between two hits of one bin");
  if (u_hit_scoreboard.cut_packets == cut_before)
    $fatal(1, "hit_drain_edge: no packet ended before a hit the drain dropped");

  // Every abort completed once, and the scoreboard checked its held hits in that cycle
  if (u_hit_scoreboard.completions - completions_before != HIT_DRAIN_ROUNDS / 3)
    $fatal(1, "hit_drain_edge: the scoreboard saw %0d completions of %0d aborts",
           u_hit_scoreboard.completions - completions_before, HIT_DRAIN_ROUNDS / 3);

  if (clears_on_drop == 0)
    $fatal(1, "hit_drain_edge: no counter clear was decoded in a cycle with a drain drop");
  $display("hit_drain_edge: %0d of %0d counter clears decoded in a cycle with a drain drop, %0d hit counters read differently after them",
           clears_on_drop, HIT_DRAIN_ROUNDS / 3, counter_differences);

  // The counts at the end start from a clear with the path idle, since the rounds have
  // compared them after each clear
  reg_write(REG_CTRL, 1);
endtask

// Reset in the middle of a batch: nothing survives and the path works again
task automatic test_hit_reset_mid();
  longint release_cycle;
  start_test(80_000);
  for (int c = 0; c < N_CTX; c++) enable(c);
  hit_setup(100);
  u_hit_sink.set_random(60);
  u_hit_source.send_random(1000);
  repeat (400 + $urandom_range(0, 100)) @(posedge clk);

  // Reset is raised after a falling edge, like the ray reset tests
  @(negedge clk);
  #(RESET_SKEW);
  rst_n = 1'b0;
  u_hit_source.clear();
  u_hit_sink.set_always();
  repeat (6) @(posedge clk);
  #(RESET_SKEW);
  rst_n = 1'b1;
  release_cycle = cycle;
  repeat (2) @(posedge clk);

  // Registers after reset
  u_apb.read_check(REG_HIT_THRESHOLD, HIT_THRESHOLD_RESET);
  u_apb.read_check(REG_HIT_TIMEOUT, HIT_TIMEOUT_RESET);
  u_apb.read_check(REG_HIT_HELD, 0);
  u_apb.read_check(REG_HIT_STATUS, 32'(HIT_HELD_MAX) << 8);
  for (int a = REG_CNT_HITS_IN; a <= REG_CNT_HIT_OUT_STALL; a += 4) u_apb.read_check(12'(a), 0);

  // Everything works again
  for (int c = 0; c < N_CTX; c++) enable(c);
  u_hit_source.send_random(300);
  hit_flush_and_drain(10_000);
  if (u_hit_scoreboard.count_out != 300)
    $fatal(1, "hit_reset_mid: %0d hits out after reset, expected 300",
           u_hit_scoreboard.count_out);
endtask

// Hit registers: reset values, legal range, strobes, access kinds, status and held fields
task automatic test_hit_registers();
  logic [31:0] value;
  start_test(40_000);
  u_apb.read_check(REG_HIT_THRESHOLD, 128);
  u_apb.read_check(REG_HIT_TIMEOUT, 0);
  u_apb.read_check(REG_HIT_STATUS, 32'h0000_E000);
  u_apb.read_check(REG_HIT_HELD, 0);
  for (int a = REG_CNT_HITS_IN; a <= REG_CNT_HIT_OUT_STALL; a += 4) begin
    u_apb.read_check(12'(a), 0);
    reg_write(12'(a), 32'h1, 1);
  end
  reg_write(REG_HIT_STATUS, 0, 1);
  reg_write(REG_HIT_HELD, 0, 1);

  // Legal range 16 to 224 on the merged value
  reg_write(REG_HIT_THRESHOLD, 15, 1);
  reg_write(REG_HIT_THRESHOLD, 225, 1);
  reg_write(REG_HIT_THRESHOLD, 255, 1);
  reg_write(REG_HIT_THRESHOLD, 0, 1);
  reg_write(REG_HIT_THRESHOLD, 16);
  u_apb.read_check(REG_HIT_THRESHOLD, 16);
  reg_write(REG_HIT_THRESHOLD, 224);
  u_apb.read_check(REG_HIT_THRESHOLD, 224);
  reg_write(REG_HIT_THRESHOLD, 32'hFFFF_FF40);
  u_apb.read_check(REG_HIT_THRESHOLD, 32'h40);
  reg_write(REG_HIT_THRESHOLD, 32'h0000_0005, 0, 4'b1110);
  u_apb.read_check(REG_HIT_THRESHOLD, 32'h40);
  reg_write(REG_HIT_THRESHOLD, 32'h0000_00F0, 1, 4'b0001);
  u_apb.read_check(REG_HIT_THRESHOLD, 32'h40);
  reg_write(REG_HIT_TIMEOUT, 32'hABCD_1234);
  u_apb.read_check(REG_HIT_TIMEOUT, 32'h1234);
  reg_write(REG_HIT_TIMEOUT, 32'h0000_7700, 0, 4'b0010);
  u_apb.read_check(REG_HIT_TIMEOUT, 32'h7734);
  reg_write(REG_HIT_TIMEOUT, 0);

  // HIT_FLUSH is legal with any context field, opcode 8 is not, and neither sets CMD_ERROR
  command(OP_HIT_FLUSH, 3);
  command(OP_HIT_FLUSH, 0);
  reg_write(REG_CMD, 32'h0000_0008, 1);
  u_apb.read_check(REG_IRQ_STATUS, 0, 32'h0800);
  u_apb.read_check(REG_HIT_STATUS, 32'h0000_E000);

  // Drain busy, flush pending and held counts with the output stalled. The batch is larger
  // than any output buffer, so the drain cannot finish it while the output is stalled.
  enable(0);
  enable(1);
  reg_write(REG_HIT_THRESHOLD, 100);
  u_hit_sink.set_never();
  for (int i = 0; i < 100; i++) u_hit_source.send(0, 16'h0100);
  u_hit_source.wait_idle();
  repeat (40) @(posedge clk);
  for (int i = 0; i < 5; i++) u_hit_source.send(1, 16'(i));
  u_hit_source.wait_idle();
  repeat (40) @(posedge clk);
  u_apb.read_check(REG_HIT_HELD, 32'h0000_0564);
  reg_read(REG_HIT_STATUS, value);
  if (value[16] !== 1'b1 || value[17] !== 1'b0 || value[7:0] != 5)
    $fatal(1, "hit_registers: HIT_STATUS 0x%08h with a stalled batch and 5 open hits", value);
  command(OP_HIT_FLUSH, 0);
  reg_read(REG_HIT_STATUS, value);
  if (value[17] !== 1'b1)
    $fatal(1, "hit_registers: HIT_STATUS 0x%08h, no flush pending behind a busy drain", value);
  u_hit_sink.set_always();
  hit_drain(2_000);
  u_apb.read_check(REG_HIT_STATUS, 32'h0000_E000);
  u_apb.read_check(REG_HIT_HELD, 0);

  // Counter clear
  reg_write(REG_CTRL, 1);
  for (int a = REG_CNT_HITS_IN; a <= REG_CNT_HIT_OUT_STALL; a += 4) u_apb.read_check(12'(a), 0);
  u_hit_source.send(1, 16'h0007);
  hit_flush_and_drain(2_000);
endtask

// Rays and hits together, both outputs backpressured at random
task automatic test_hit_ray_mixed();
  start_test(300_000);
  for (int c = 0; c < N_CTX; c++) begin
    random_configuration(c, c == 3);
    enable(c);
  end
  reg_write(REG_THRESHOLD, 256);
  hit_setup(64);
  u_scoreboard.bound_check = 0;
  u_sink.set_random(70);
  u_hit_sink.set_random(60, 3);
  u_hit_source.new_shader_ids(10, 1);
  u_hit_source.gap_percent = 10;
  u_source.gap_percent = 10;
  send_random(3000);
  u_hit_source.send_random(3000);
  u_hit_source.wait_idle(200_000);
  command(OP_HIT_FLUSH, 0);
  flush_and_drain(100_000);
  hit_drain(20_000);
  u_sink.set_always();
  u_hit_sink.set_always();
  if (u_hit_sink.beats != 3000)
    $fatal(1, "hit_ray_mixed: %0d hits out, expected 3000", u_hit_sink.beats);
endtask

// Full-rate hits from random contexts, no backpressure
task automatic hit_rate_run(input int ids, output real rate);
  longint span;
  apply_reset(8);
  repeat (2) @(posedge clk);
  for (int c = 0; c < N_CTX; c++) enable(c);
  hit_setup(96);
  u_hit_source.new_shader_ids(ids);
  u_hit_scoreboard.clear_measurements();
  u_hit_source.send_random(16384);
  hit_flush_and_drain(100_000);
  span = u_hit_scoreboard.last_output_cycle - u_hit_scoreboard.first_accept_cycle + 1;
  rate = real'(u_hit_scoreboard.total_out) / real'(span);
  $display("MEASURE hit_throughput%s hits_per_cycle=%0.3f hits=%0d cycles=%0d batches=%0d fill=%0d bins=%0d max_batch=%0d latency_margin=%0d",
           ids == 8 ? "" : $sformatf("_%0d_ids", ids), rate, u_hit_scoreboard.total_out, span,
           u_hit_scoreboard.batches_done, u_hit_scoreboard.cause_seen[HIT_CLOSE_FILL],
           u_hit_scoreboard.cause_seen[HIT_CLOSE_BINS], u_hit_scoreboard.max_batch,
           -u_hit_scoreboard.max_latency_excess);
  if (u_hit_scoreboard.total_out != 16384)
    $fatal(1, "hit_throughput: %0d hits out, expected 16384", u_hit_scoreboard.total_out);
endtask

task automatic test_hit_throughput();
  real rate_8, rate_16;
  watchdog_limit = 400_000;
  hit_rate_run(16, rate_16);
  hit_rate_run(8, rate_8);
  if (rate_8 < 0.9)
    $fatal(1, "hit_throughput: %0.3f hits per cycle with 8 shader IDs per context, target at least 0.9",
           rate_8);
endtask

// The ray throughput run and its dispatch bound with hits at full rate on the hit ports
task automatic test_throughput_hits();
  real rate;
  real hit_rate;
  longint span;
  start_test(300_000);
  for (int c = 0; c < N_CTX; c++) begin
    random_configuration(c);
    enable(c);
  end
  hit_setup(96);
  u_scoreboard.bound_check = 0;
  u_scoreboard.clear_measurements();
  u_hit_scoreboard.clear_measurements();
  u_hit_source.new_shader_ids(8);
  u_hit_source.send_random(16384);
  send_random(16384, 4'hF, 10);
  flush_and_drain(100_000);
  hit_flush_and_drain(100_000);
  span = u_scoreboard.last_output_cycle - u_scoreboard.first_accept_cycle + 1;
  rate = real'(u_scoreboard.total_beats) / real'(span);
  hit_rate = real'(u_hit_scoreboard.total_out) /
      real'(u_hit_scoreboard.last_output_cycle - u_hit_scoreboard.first_accept_cycle + 1);
  $display("MEASURE throughput_hits rays_per_cycle=%0.3f max_close_to_dispatch=%0d rays=%0d cycles=%0d hits_per_cycle=%0.3f hits=%0d",
           rate, u_scoreboard.max_close_to_dispatch, u_scoreboard.total_beats, span, hit_rate,
           u_hit_scoreboard.total_out);
  if (u_scoreboard.total_beats != 16384)
    $fatal(1, "throughput_hits: %0d rays out, expected 16384", u_scoreboard.total_beats);
  if (u_hit_scoreboard.total_out != 16384)
    $fatal(1, "throughput_hits: %0d hits out, expected 16384", u_hit_scoreboard.total_out);
  if (rate < 0.45) $fatal(1, "throughput_hits: %0.3f rays per cycle, target at least 0.45", rate);
  if (u_scoreboard.max_close_to_dispatch > 3500)
    $fatal(1, "throughput_hits: %0d cycles from close to last dispatch, bound 3500",
           u_scoreboard.max_close_to_dispatch);
endtask

// Each hit test runs in a process of its own, so that no single process of the testbench
// grows too large for the C++ compiler
bit hit_test_done = 0;

function automatic bit hit_selected(input string name);
  string selected;
  return $value$plusargs("test=%s", selected) && selected == name;
endfunction

initial if (hit_selected("hit_stream")) begin test_hit_stream(); hit_test_done = 1; end
initial if (hit_selected("hit_one_key")) begin test_hit_one_key(); hit_test_done = 1; end
initial if (hit_selected("hit_keys_32")) begin test_hit_keys(32); hit_test_done = 1; end
initial if (hit_selected("hit_keys_33")) begin test_hit_keys(33); hit_test_done = 1; end
initial if (hit_selected("hit_store_full")) begin test_hit_store_full(); hit_test_done = 1; end
initial if (hit_selected("hit_causes")) begin test_hit_causes(); hit_test_done = 1; end
initial
  if (hit_selected("hit_flush_offsets")) begin
    test_hit_flush_offsets();
    hit_test_done = 1;
  end
initial if (hit_selected("hit_abort_save")) begin test_hit_abort_save(); hit_test_done = 1; end
initial if (hit_selected("hit_disable")) begin test_hit_disable(); hit_test_done = 1; end
initial if (hit_selected("hit_state_edge")) begin test_hit_state_edge(); hit_test_done = 1; end
initial if (hit_selected("hit_drain_edge")) begin test_hit_drain_edge(); hit_test_done = 1; end
initial if (hit_selected("hit_reset_mid")) begin test_hit_reset_mid(); hit_test_done = 1; end
initial if (hit_selected("hit_registers")) begin test_hit_registers(); hit_test_done = 1; end
initial if (hit_selected("hit_ray_mixed")) begin test_hit_ray_mixed(); hit_test_done = 1; end
initial if (hit_selected("hit_throughput")) begin test_hit_throughput(); hit_test_done = 1; end
initial if (hit_selected("throughput_hits")) begin test_throughput_hits(); hit_test_done = 1; end

task automatic run_hit_test(input string name);
  case (name)
    "hit_stream", "hit_one_key", "hit_keys_32", "hit_keys_33", "hit_store_full", "hit_causes",
    "hit_flush_offsets", "hit_abort_save", "hit_disable", "hit_state_edge", "hit_drain_edge",
    "hit_reset_mid",
    "hit_registers",
    "hit_ray_mixed", "hit_throughput", "throughput_hits":
    wait (hit_test_done);
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
