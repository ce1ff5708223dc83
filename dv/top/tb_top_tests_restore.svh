// Top-level tests of an ABORT that meets the end of a restore

// Input head decisions of restored records, by cycle name. The test runs no stream traffic,
// so every decision at the head belongs to a record.
longint restore_heads[$];
bit restore_head_admitted[$];

initial begin
  forever begin
    @(negedge clk);
    if (rst_n !== 1'b1) continue;
    if (u_dut.ev_ray_in === 1'b1 || u_dut.ev_drop_in === 1'b1) begin
      restore_heads.push_back(cycle + 1);
      restore_head_admitted.push_back(u_dut.ev_ray_in === 1'b1);
    end
  end
end

localparam int END_STOP = 0;
localparam int END_DONE = 1;

localparam int RESTORE_TARGET = 1;

// RESTORE of count records from area, decoded in cycle start
task automatic restore_round_start(input logic [31:0] area, input int count,
                                   output longint start, output payload_t records[$]);
  fill_area(area, count, records);
  reg_write(REG_IRQ_STATUS, '1);
  clear_bus_log();
  restore_heads.delete();
  restore_head_admitted.delete();
  reg_write(REG_RESTORE_ADDR, area);
  reg_write(REG_RESTORE_COUNT, 32'(count));
  command(OP_RESTORE, RESTORE_TARGET);
  start = u_apb.first_access_cycle;
endtask

// With the input otherwise idle and slots free, a record reaches the head in the cycle after
// the input takes it and is decided there, so the take is one cycle before its head event.
// Cycles are returned relative to the RESTORE.
function automatic void round_takes(input longint start, output longint takes[$]);
  takes.delete();
  foreach (restore_heads[i]) takes.push_back(restore_heads[i] - 1 - start);
endfunction

// ABORT decoded offset cycles after the RESTORE. The context unit decides a command in the
// cycle after its decode. With the last take of the calibration in cycle t, an ABORT decoded
// up to t - 1 is decided by t at the latest and stops the restore, and one decoded from t on
// meets a completed restore. A take in the cycle after the decode is allowed at every offset.
task automatic abort_round(input string name, input logic [31:0] area, input int count,
                           input longint calibrated[$], input longint done_seen, input int offset,
                           output int outcome);
  payload_t records[$];
  longint start, decode, takes[$], disabled, last_take;
  logic [31:0] value, restored_before, dropped_before, restored_after, dropped_after;
  int expected, taken, admitted, out_before;
  string what;

  last_take = calibrated[count-1];
  expected = offset < last_take ? END_STOP : END_DONE;
  what = $sformatf("ABORT %0d cycles from the last take", offset - last_take);
  reg_read(REG_CNT_RAYS_RESTORED, restored_before);
  reg_read(REG_CNT_RAYS_DROPPED, dropped_before);
  out_before = u_sink.received.size();

  // RESTORE, then the ABORT on its exact cycle
  restore_round_start(area, count, start, records);
  decode = start + offset;
  if (decode - 2 <= cycle) $fatal(1, "testbench: %s cannot be placed at cycle %0d", what, decode);
  do begin
    @(posedge clk);
    #(SKEW / 2);
  end while (cycle < decode - 2);
  command(OP_ABORT, RESTORE_TARGET, 1);
  if (u_apb.first_access_cycle != decode)
    $fatal(1, "testbench: %s decoded at cycle %0d, expected %0d", what, u_apb.first_access_cycle,
           decode);

  outcome = expected;
  if (expected == END_DONE) u_scoreboard.restore_not_stopped(decode);

  // Abort and restore end bits
  wait_irq_bit(IRQ_ABORT_DONE_LSB + RESTORE_TARGET, 20_000);
  u_scoreboard.note_abort_done(RESTORE_TARGET);
  reg_read(REG_IRQ_STATUS, value);
  if (value[IRQ_RESTORE_ERROR] || value[IRQ_CMD_ERROR])
    $fatal(1, "%s: %s, IRQ_STATUS 0x%08h has RESTORE_ERROR or CMD_ERROR", name, what, value);
  if (value[IRQ_RESTORE_DONE] != (outcome == END_DONE))
    $fatal(1, "%s: %s, RESTORE_DONE reads %0d, the restore should have %s", name, what,
           value[IRQ_RESTORE_DONE], outcome == END_DONE ? "completed" : "stopped");
  expect_state(name, RESTORE_TARGET, CTX_DISABLED, $sformatf("after ABORT_DONE, %s", what));
  expect_busy(name, 9, 0, $sformatf("after ABORT_DONE, %s", what));

  // Takes match the calibration up to the ABORT, and none follows the ABORT's cycle
  round_takes(start, takes);
  taken = takes.size();
  if (outcome == END_DONE && taken != count)
    $fatal(1, "%s: %s, the restore completed after %0d of %0d takes", name, what, taken, count);
  foreach (calibrated[i])
    if (calibrated[i] < offset && (i >= taken || takes[i] != calibrated[i]))
      $fatal(1, "testbench: %s, record %0d was not taken at %0d as in the calibration", what, i,
             calibrated[i]);
  foreach (takes[i])
    if (outcome == END_STOP && takes[i] > offset + 1)
      $fatal(1, "%s: %s at %0d, record %0d of the stopped restore taken at %0d", name, what,
             offset, i, takes[i]);
  admitted = 0;
  foreach (restore_head_admitted[i]) admitted += restore_head_admitted[i];
  expect_count(name, REG_RESTORE_RECORDS, $sformatf("RESTORE_RECORDS, %s", what), taken);

  // The reader was idle before the context completed
  disabled = state_seen_from(RESTORE_TARGET, CTX_DISABLED, decode);
  if (disabled < 0 || bus_r_beats != read_beats_issued() || bus_last_r_cycle >= disabled)
    $fatal(1, "%s: %s, context DISABLED at cycle %0d with %0d of %0d read beats in, the last at %0d",
           name, what, disabled, bus_r_beats, read_beats_issued(), bus_last_r_cycle);
  foreach (bus_reads[i])
    if (bus_reads[i].offer_cycle > decode + 2)
      $fatal(1, "%s: %s, read burst %0d offered at cycle %0d, after the ABORT at %0d", name, what,
             i, bus_reads[i].offer_cycle, decode);

  // No ray of the aborted context leaves, and each record taken counts as one drop
  repeat (20) @(posedge clk);
  if (u_sink.received.size() != out_before)
    $fatal(1, "%s: %s, %0d rays left the output", name, what,
           u_sink.received.size() - out_before);
  reg_read(REG_CNT_RAYS_RESTORED, restored_after);
  reg_read(REG_CNT_RAYS_DROPPED, dropped_after);
  if (restored_after - restored_before != 32'(admitted) ||
      dropped_after - dropped_before != 32'(taken))
    $fatal(1, "%s: %s, CNT_RAYS_RESTORED rose by %0d and CNT_RAYS_DROPPED by %0d, expected %0d and %0d",
           name, what, restored_after - restored_before, dropped_after - dropped_before, admitted,
           taken);

  $display("%s: %s (decoded at %0d, last take at %0d): %s, %0d of %0d taken, %0d admitted, DISABLED at %0d",
           name, what, decode, start + last_take, outcome == END_DONE ? "RESTORE_DONE" : "stopped",
           taken, count, admitted, disabled);
  reg_write(REG_IRQ_STATUS, '1);
  enable(RESTORE_TARGET);
endtask

task automatic test_abort_restore_end();
  string name;
  payload_t records[$];
  logic [31:0] area;
  longint start, calibrated[$], done_seen, last_take;
  int count, latency, outcome, stopped, done;
  bit error;

  name = "abort_restore_end";
  area = 32'h0004_0000;
  count = $urandom_range(3, 8);
  latency = $urandom_range(2, 12);
  start_test(200_000);
  random_configuration(RESTORE_TARGET);
  enable(RESTORE_TARGET);
  memory_setup(latency, latency, 100, 0);
  reg_write(REG_IRQ_ENABLE, (32'd1 << IRQ_RESTORE_DONE) | (32'd1 << IRQ_RESTORE_ERROR));

  // Calibration: the same restore alone gives the take cycles and the RESTORE_DONE cycle
  restore_round_start(area, count, start, records);
  wait_restore_end(5_000, error);
  if (error) $fatal(1, "%s: RESTORE_ERROR with a memory that answers OKAY", name);
  round_takes(start, calibrated);
  if (calibrated.size() != count)
    $fatal(1, "%s: %0d records reached the input head, expected %0d", name, calibrated.size(),
           count);
  foreach (restore_head_admitted[i])
    if (!restore_head_admitted[i]) $fatal(1, "%s: record %0d was discarded at the input head", name, i);
  expect_count(name, REG_RESTORE_RECORDS, "RESTORE_RECORDS of the calibration", count);
  if (irq_rises.size() == 0) $fatal(1, "%s: o_irq never rose for RESTORE_DONE", name);
  done_seen = irq_rises[0] - start;
  last_take = calibrated[count-1];
  $display("%s: %0d records, latency %0d, takes at %p from the RESTORE, o_irq high at %0d", name,
           count, latency, calibrated, done_seen);
  command(OP_FLUSH, 0);
  drain(20_000);
  check_record_output(name, records, RESTORE_TARGET, 0, count);

  // One restore per ABORT offset, from four cycles before the last take to four after o_irq
  stopped = 0;
  done = 0;
  for (longint offset = last_take - 4; offset <= done_seen + 4; offset++) begin
    abort_round(name, area + 32'h1000 * (32'(offset - last_take) + 8), count, calibrated,
                done_seen, int'(offset), outcome);
    if (outcome == END_DONE) done++;
    else stopped++;
  end
  if (stopped < 4 || done < 4)
    $fatal(1, "%s: %0d stopped and %0d completed restores, the sweep missed the end", name,
           stopped, done);

  // A clean restore once more
  restore_round_start(area, count, start, records);
  wait_restore_end(5_000, error);
  if (error) $fatal(1, "%s: RESTORE_ERROR on the last restore", name);
  expect_count(name, REG_RESTORE_RECORDS, "RESTORE_RECORDS of the last restore", count);
  command(OP_FLUSH, 0);
  drain(20_000);
  check_record_output(name, records, RESTORE_TARGET, 0, count);
  reg_write(REG_IRQ_ENABLE, 0);
endtask
