// Directed tests of cycle rules on the hit path, included in tb_top

// Read cycles of the hit store and handshake cycles of the hit output, named by the edge that
// ends them like the APB master's cycles
longint drain_read_cycles[$];
longint drain_out_cycles[$];

task automatic watch_drain();
  drain_read_cycles.delete();
  drain_out_cycles.delete();
  fork
    forever begin
      @(negedge clk);
      if (u_dut.hit_rd_valid === 1'b1) drain_read_cycles.push_back(cycle + 1);
      if (hitpkt_tvalid === 1'b1 && hitpkt_tready === 1'b1) drain_out_cycles.push_back(cycle + 1);
    end
  join_none
endtask

// Hits of context 2 wait in the open batch, the context is disabled and a hit-flush sends the
// batch to the drain, which drops one hit in every cycle. With the context left active the
// same batch leaves on the hit output instead, which checks the cycle naming of these tests.
localparam int DRAIN_BATCH_HITS = 120;

task automatic drain_batch(input bit disable_context = 1);
  int held[N_CTX];
  for (int c = 0; c < N_CTX; c++) enable(c);
  hit_setup(224);
  u_hit_source.new_shader_ids(1);
  u_hit_sink.set_always();
  u_hit_source.send_random(DRAIN_BATCH_HITS, 4'b0100);
  u_hit_source.wait_idle();
  repeat (20) @(posedge clk);
  read_held(held);
  if (held[2] != DRAIN_BATCH_HITS)
    $fatal(1, "testbench: context 2 holds %0d hits before the DISABLE, %0d sent", held[2],
           DRAIN_BATCH_HITS);
  if (disable_context) command(OP_DISABLE, 2);
  watch_drain();
  command(OP_HIT_FLUSH, 0);
endtask

task automatic wait_drain_reads();
  longint start;
  start = cycle;
  while (drain_read_cycles.size() < DRAIN_BATCH_HITS) begin
    @(posedge clk);
    if (cycle - start > 5_000)
      $fatal(1, "testbench: %0d of %0d hits read by the drain", drain_read_cycles.size(),
             DRAIN_BATCH_HITS);
  end
  repeat (8) @(posedge clk);
endtask

// A drop at the drain in the decode cycle of a COUNTER_CLEAR is lost, and the drops of the
// later cycles are all counted
task automatic test_hit_drop_clear();
  longint decode;
  int expected;
  logic [31:0] value;
  start_test(60_000);
  drain_batch();
  wait (drain_read_cycles.size() >= 20);
  @(posedge clk);
  #(SKEW / 2);
  u_apb.write(REG_CTRL, 32'd1, 0, 4'hF, 1);
  decode = u_apb.first_access_cycle;
  wait_drain_reads();

  // A read in cycle r returns its hit and has it dropped in cycle r + 1
  expected = 0;
  foreach (drain_read_cycles[i])
    if (drain_read_cycles[i] + 1 > decode) expected++;
  if (expected == 0 || expected == DRAIN_BATCH_HITS || drain_read_cycles[$] + 1 <= decode ||
      drain_read_cycles[0] + 1 > decode)
    $fatal(1, "testbench: the clear at cycle %0d is not inside the drops", decode);
  reg_read(REG_CNT_HITS_DROPPED, value);
  $display("hit_drop_clear: clear decoded at cycle %0d, drops from %0d to %0d", decode,
           drain_read_cycles[0] + 1, drain_read_cycles[$] + 1);
  if (value != 32'(expected))
    $fatal(1, "hit_drop_clear: CNT_HITS_DROPPED reads %0d, expected %0d drops after the clear",
           value, expected);

  // The hit scoreboard counts a drain drop once the output passes it, so one more hit goes
  // out before a quiet clear, and its end-of-test counter check starts from zero as ours does
  u_hit_source.send_random(1, 4'b0001);
  hit_flush_and_drain(10_000);
  reg_write(REG_CTRL, 32'd1);
endtask

// HIT_HELD goes down in the cycle after each drop at the drain
task automatic test_hit_held_drop();
  int expected;
  int mismatches;
  start_test(60_000);
  drain_batch();
  mismatches = 0;
  while (drain_read_cycles.size() < DRAIN_BATCH_HITS || cycle < drain_read_cycles[$] + 8) begin
    longint now;
    @(negedge clk);
    now = cycle + 1;
    expected = DRAIN_BATCH_HITS;
    foreach (drain_read_cycles[i])
      if (drain_read_cycles[i] + 2 <= now) expected--;
    if (int'(u_dut.hits_held[2]) != expected) begin
      if (mismatches < 4)
        $display("hit_held_drop: cycle %0d, context 2 holds %0d hits, expected %0d", now,
                 u_dut.hits_held[2], expected);
      mismatches++;
    end
  end
  if (mismatches != 0)
    $fatal(1, "hit_held_drop: the held-hit count was wrong in %0d cycles", mismatches);
endtask

// The same clear with the batch leaving on the hit output, where the event is counted in its
// own cycle: CNT_HITS_OUT counts exactly the handshakes after the decode cycle
task automatic test_hit_out_clear();
  longint decode;
  int expected;
  logic [31:0] value;
  start_test(60_000);
  drain_batch(0);
  wait (drain_out_cycles.size() >= 20);
  @(posedge clk);
  #(SKEW / 2);
  u_apb.write(REG_CTRL, 32'd1, 0, 4'hF, 1);
  decode = u_apb.first_access_cycle;
  wait_drain_reads();
  repeat (16) @(posedge clk);
  if (drain_out_cycles.size() != DRAIN_BATCH_HITS)
    $fatal(1, "testbench: %0d of %0d hits left", drain_out_cycles.size(), DRAIN_BATCH_HITS);
  expected = 0;
  foreach (drain_out_cycles[i])
    if (drain_out_cycles[i] > decode) expected++;
  if (expected == 0 || expected == DRAIN_BATCH_HITS)
    $fatal(1, "testbench: the clear at cycle %0d is not inside the output", decode);
  reg_read(REG_CNT_HITS_OUT, value);
  if (value != 32'(expected))
    $fatal(1, "hit_out_clear: CNT_HITS_OUT reads %0d, expected %0d hits after the clear",
           value, expected);
endtask

// HIT_HELD goes down in the cycle after each hit leaves on the hit output
task automatic test_hit_held_out();
  int expected;
  int mismatches;
  start_test(60_000);
  drain_batch(0);
  mismatches = 0;
  while (drain_out_cycles.size() < DRAIN_BATCH_HITS || cycle < drain_out_cycles[$] + 8) begin
    longint now;
    @(negedge clk);
    now = cycle + 1;
    expected = DRAIN_BATCH_HITS;
    foreach (drain_out_cycles[i])
      if (drain_out_cycles[i] + 1 <= now) expected--;
    if (int'(u_dut.hits_held[2]) != expected) begin
      if (mismatches < 4)
        $display("hit_held_out: cycle %0d, context 2 holds %0d hits, expected %0d", now,
                 u_dut.hits_held[2], expected);
      mismatches++;
    end
  end
  if (mismatches != 0)
    $fatal(1, "hit_held_out: the held-hit count was wrong in %0d cycles", mismatches);
endtask

// HIT_THRESHOLD raised in the cycle in which the batch's 16th hit joins it. The decisions of
// the cycles after the write use 224, and up to the write cycle the batch held 15 hits, so
// no decision ever finds it at the threshold and the batch stays open until a flush.
task automatic test_hit_threshold_raise();
  longint handshake;
  longint decode;
  int closes;
  start_test(60_000);
  enable(0);
  hit_setup(16);
  u_hit_source.new_shader_ids(1);
  u_hit_sink.set_always();
  u_hit_source.send_random(15, 4'b0001);
  u_hit_source.wait_idle();
  repeat (20) @(posedge clk);
  u_apb.read_check(REG_HIT_STATUS, 32'd15, 32'h0001_00FF);

  // The 16th hit joins two cycles after its handshake, which is when the write is decoded
  u_hit_source.send_random(1, 4'b0001);
  forever begin
    @(negedge clk);
    if (hit_tvalid === 1'b1 && hit_tready === 1'b1) break;
  end
  handshake = cycle + 1;
  @(negedge clk);
  u_apb.write(REG_HIT_THRESHOLD, 32'd224, 0, 4'hF, 1);
  decode = u_apb.first_access_cycle;
  if (decode != handshake + 2)
    $fatal(1, "testbench: HIT_THRESHOLD decoded at cycle %0d, hit accepted at %0d", decode,
           handshake);

  closes = 0;
  repeat (300) begin
    @(negedge clk);
    if (cycle + 1 == decode && u_dut.hit_open_count != 15)
      $fatal(1, "testbench: %0d hits open in the decode cycle %0d", u_dut.hit_open_count, decode);
    if (cycle + 1 == decode + 1 && u_dut.hit_open_count != 16 && !u_dut.ev_hit_close)
      $fatal(1, "testbench: %0d hits open after the decode cycle", u_dut.hit_open_count);
    if (u_dut.ev_hit_close) begin
      $display("hit_threshold_raise: hand-over of %0d hits by cause %0d at cycle %0d",
               u_dut.hit_open_count, u_dut.ev_hit_close_cause, cycle + 1);
      closes++;
    end
  end
  if (closes != 0)
    $fatal(1, "hit_threshold_raise: the batch of 16 hits was handed over with HIT_THRESHOLD 224 from cycle %0d",
           decode + 1);
  hit_flush_and_drain(10_000);
endtask
