// Top-level test in which the restore reader's limit of four outstanding read bursts binds

// Read bursts at the ports, outstanding from the AR handshake to the last R beat. A burst
// whose last beat and a new AR meet at one edge counts once, as the old one ends there.
int limit_due[$];
int limit_max_outstanding;
int limit_full_bursts;
longint limit_full_cycle;
longint limit_ar_offer;
bit limit_ar_offered;
longint limit_waits[$];

function automatic void clear_limit_log();
  limit_due.delete();
  limit_max_outstanding = 0;
  limit_full_bursts = 0;
  limit_full_cycle = -1;
  limit_ar_offered = 0;
  limit_waits.delete();
endfunction

initial clear_limit_log();

always @(negedge clk) begin
  if (rst_n !== 1'b1 || reset_at_edge) begin
    clear_limit_log();
  end else begin
    if (limit_due.size() == AXI_OUTSTANDING) limit_full_cycle = cycle;

    // Cycles from the last cycle with four outstanding to the next AR offer
    if (arvalid === 1'b1 && !limit_ar_offered) begin
      limit_ar_offered = 1;
      limit_ar_offer = cycle;
      if (limit_full_cycle >= 0) limit_waits.push_back(cycle - limit_full_cycle);
    end

    if (rvalid === 1'b1 && rready === 1'b1 && !u_memory.r_stray_now) begin
      if (limit_due.size() == 0) $fatal(1, "limits: read beat at cycle %0d with no burst out", cycle);
      limit_due[0]--;
      if (limit_due[0] == 0) void'(limit_due.pop_front());
    end
    if (arvalid === 1'b1 && arready === 1'b1) begin
      limit_due.push_back(int'(arlen) + 1);
      limit_ar_offered = 0;
      if (limit_due.size() > AXI_OUTSTANDING)
        $fatal(1, "limits: %0d read bursts outstanding after the AR handshake at cycle %0d, at most %0d",
               limit_due.size(), cycle + 1, AXI_OUTSTANDING);
      if (limit_due.size() == AXI_OUTSTANDING) limit_full_bursts++;
    end
    if (limit_due.size() > limit_max_outstanding) limit_max_outstanding = limit_due.size();
  end
end

// Restore area that starts a few beats below a 4 KB boundary. With the reader's documented
// policy (24 beats of room, bursts of the plan cut at 16 beats, at 4 KB and at the end, and
// shortened to the room only down to 8 beats), 25 beats below the boundary and 12 records give
// bursts of 16, 8, 1, 8 and 3 beats. With beats every other cycle, the fifth burst fits the
// room once record 3 has been taken, while the first burst still has four beats due.
task automatic limit_restore_round(input string name, input int round, input logic [31:0] boundary,
                                   input int beats_below, input int count, input int latency);
  payload_t records[$];
  logic [31:0] area;
  bit error;
  int bursts, short_waits, max_memory;

  area = boundary - 32'(AXI_BEAT_BYTES * beats_below);
  fill_area(area, count, records);
  memory_setup(latency, latency, 100, 100);
  clear_bus_log();
  clear_limit_log();
  rready_low_cycles = 0;
  expect_command(name, "RESTORE", OP_RESTORE, 2, area, count, 0);
  wait_restore_end(20_000, error);
  if (error) $fatal(1, "%s: RESTORE_ERROR in round %0d", name, round);
  expect_count(name, REG_RESTORE_RECORDS, "RESTORE_RECORDS", count);
  check_burst_run(name, 0, 0, bus_reads.size() - 1, area, count * RECORD_BYTES);
  if (rready_low_cycles != 0)
    $fatal(1, "%s: RREADY low in %0d cycles in round %0d", name, rready_low_cycles, round);

  // The limit was reached, never passed, and held back an AR
  bursts = bus_reads.size();
  max_memory = int'(u_memory.max_read_outstanding);
  short_waits = 0;
  foreach (limit_waits[i]) if (limit_waits[i] <= 3) short_waits++;
  $display("%s: round %0d area 0x%08h, %0d records in %0d bursts, %0d outstanding at most (memory %0d), four reached %0d times, AR offers 1 to 3 cycles after four: %0d",
           name, round, area, count, bursts, limit_max_outstanding, max_memory, limit_full_bursts,
           short_waits);
  foreach (bus_reads[i])
    $display("%s:   burst %0d at 0x%08h, %0d beats, offered at cycle %0d", name, i,
             bus_reads[i].addr, bus_reads[i].beats, bus_reads[i].offer_cycle);
  if (limit_max_outstanding != AXI_OUTSTANDING || max_memory != AXI_OUTSTANDING)
    $fatal(1, "%s: round %0d reached %0d outstanding read bursts (memory %0d), the test needs %0d",
           name, round, limit_max_outstanding, max_memory, AXI_OUTSTANDING);
  if (bursts <= AXI_OUTSTANDING)
    $fatal(1, "%s: round %0d has %0d read bursts, so none waited on the limit", name, round,
           bursts);
  // The room rises only when the input takes a record. An AR offered right after the count
  // fell from four, rather than after a take, is the sign that the limit held it back.
  if (short_waits == 0)
    $fatal(1, "%s: round %0d never offered an AR within 3 cycles of four bursts outstanding, so the limit did not bind",
           name, round);

  command(OP_FLUSH, 0);
  drain(20_000);
  check_record_output(name, records, 2, 0, count);
endtask

task automatic test_restore_burst_limit();
  string name;
  name = "restore_burst_limit";
  start_test(200_000);
  random_configuration(2);
  enable(2);
  limit_restore_round(name, 0, 32'h0001_0000, 25, 12, 40);
  limit_restore_round(name, 1, 32'h0003_2000, 25, 12, 150);
  limit_restore_round(name, 2, 32'h0005_F000, 25, 15, 60);
  limit_restore_round(name, 3, 32'h0007_1000, 34, 12, 90);
  limit_restore_round(name, 4, 32'hFFFF_F000, 34, 15, 25);
  expect_count(name, REG_CNT_RAYS_RESTORED, "CNT_RAYS_RESTORED", 12 + 12 + 15 + 12 + 15);
endtask

// ABORT of a restore target while the input is stalled on its quota and the reader's buffer
// is full. Every record taken by the input is then discarded there, dropped at dispatch or
// output, and the records left in the reader's buffer are not drops.
task automatic test_abort_restore_full();
  string name;
  payload_t records[$];
  logic [31:0] area, taken, again, restored, dropped;
  bit refused;
  int count, out_before;
  longint start, when;

  name = "abort_restore_full";
  area = 32'h0002_0000;
  count = 120;
  start_test(100_000);
  random_configuration(1);
  reg_write(ctx_reg(1, REG_CTX_QUOTA), quota(0, 8));
  enable(1);
  u_scoreboard.bound_check = 0;
  fill_area(area, count, records);
  memory_setup(10, 30, 100, 0);
  u_sink.set_never();
  clear_bus_log();
  expect_command(name, "RESTORE into context 1", OP_RESTORE, 1, area, count, 0);

  // The output holds, dispatch fills, and the input waits on the quota
  start = cycle;
  while (u_dut.occupancy[1] != 12'd8) begin
    @(posedge clk);
    if (cycle - start > 20_000) $fatal(1, "%s: context 1 never reached its quota of 8 slots", name);
  end
  repeat (600) @(posedge clk);
  reg_read(REG_RESTORE_RECORDS, taken);
  repeat (100) @(posedge clk);
  reg_read(REG_RESTORE_RECORDS, again);
  if (again != taken || taken == 0 || int'(taken) + 8 > count)
    $fatal(1, "%s: RESTORE_RECORDS went from %0d to %0d with the input stalled, the test needs a stalled restore",
           name, taken, again);
  if (bus_r_beats != read_beats_issued())
    $fatal(1, "%s: %0d of %0d read beats in with the input stalled, expected a full buffer", name,
           bus_r_beats, read_beats_issued());

  issue_command(OP_ABORT, 1, 0, 0, refused, when);
  if (refused) $fatal(1, "%s: ABORT of the restore target refused", name);
  reg_read(REG_RESTORE_RECORDS, taken);
  if (taken != again)
    $fatal(1, "%s: RESTORE_RECORDS %0d after the ABORT, %0d before", name, taken, again);
  u_sink.set_always();
  wait_irq_bit(IRQ_ABORT_DONE_LSB + 1, 20_000);
  u_scoreboard.note_abort_done(1);
  reg_write(REG_IRQ_STATUS, 32'(1) << (IRQ_ABORT_DONE_LSB + 1));
  expect_busy(name, 9, 0, "after ABORT_DONE");
  expect_count(name, REG_RESTORE_RECORDS, "RESTORE_RECORDS after ABORT_DONE", taken);

  // Taken records were output or counted as dropped, and the rest were never offered again
  repeat (100) @(posedge clk);
  out_before = int'(u_sink.beats);
  reg_read(REG_CNT_RAYS_RESTORED, restored);
  reg_read(REG_CNT_RAYS_DROPPED, dropped);
  $display("%s: ABORT at cycle %0d with %0d of %0d records taken, %0d admitted, %0d output, %0d dropped, %0d read beats",
           name, when, taken, count, restored, out_before, dropped, bus_r_beats);
  if (int'(restored) < out_before || restored > taken)
    $fatal(1, "%s: CNT_RAYS_RESTORED %0d with %0d records output and %0d taken", name, restored,
           out_before, taken);
  if (int'(dropped) != int'(taken) - out_before)
    $fatal(1, "%s: CNT_RAYS_DROPPED %0d, expected the %0d records taken less the %0d output", name,
           dropped, taken, out_before);
  for (int i = 0; i < out_before; i++) begin
    bit found;
    found = 0;
    for (int n = 0; n < int'(taken); n++)
      if (u_sink.received[i].user.ray_id == records[n].user.ray_id) found = 1;
    if (!found)
      $fatal(1, "%s: ray ID 0x%04h left on the output, but it is not one of the %0d records taken",
             name, u_sink.received[i].user.ray_id, taken);
  end
  reg_write(ctx_reg(1, REG_CTX_QUOTA), quota(0, N_SLOTS));
endtask
