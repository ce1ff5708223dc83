// Top-level tests of restores that meet an ABORT or a FLUSH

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

// FLUSH commands while restored records wait in the restore head for their target's quota

// Head moves, rays and markers into the batch unit, and batch closes, by cycle
longint held_move_cycles[$];
int held_move_heads[$];
longint held_join_cycles[$];
bit held_join_markers[$];
longint held_close_cycles[$];
int held_close_causes[$];

initial begin
  forever begin
    @(negedge clk);
    if (rst_n !== 1'b1) continue;
    for (int head = 0; head < N_INGEST_HEADS; head++)
      if (u_dut.in_move[head] === 1'b1) begin
        held_move_cycles.push_back(cycle + 1);
        held_move_heads.push_back(head);
      end
    if (u_dut.kg_out_valid === 1'b1 && u_dut.kg_out_ready === 1'b1) begin
      held_join_cycles.push_back(cycle + 1);
      held_join_markers.push_back(u_dut.kg_out_data.marker === 1'b1);
    end
    if (u_dut.ev_close === 1'b1) begin
      held_close_cycles.push_back(cycle + 1);
      held_close_causes.push_back(int'(u_dut.ev_close_cause));
    end
  end
end

function automatic int held_moves_of(input int head, input longint first, input longint last);
  int count;
  count = 0;
  foreach (held_move_cycles[i])
    if (held_move_heads[i] == head && held_move_cycles[i] >= first && held_move_cycles[i] <= last)
      count++;
  return count;
endfunction

function automatic bit held_contains(input int ids[$], input int id);
  foreach (ids[i]) if (ids[i] == id) return 1;
  return 0;
endfunction

function automatic string held_cause_name(input int cause);
  close_cause_e value;
  value = close_cause_e'(cause);
  return value.name();
endfunction

// Rays of context 0 have the lowest keys and lead every held batch. With the output stalled,
// dispatch stops on them, and twenty is more than the ten rays it can hold, so the rays of the
// other contexts in the batch keep their slots.
localparam int HELD_FILLER = 20;

// The output beats from first on carry the ray IDs of ids in some order, and the last of them
// ends a packet
task automatic held_expect_batch(input string name, input string what, input int first,
                                 input int ids[$]);
  int expected[int];
  int count;
  count = ids.size();
  foreach (ids[i]) expected[ids[i]] = 1;
  if (count == 0 || u_sink.received.size() < first + count)
    $fatal(1, "%s: %s, %0d rays expected from output beat %0d, %0d beats seen", name, what,
           count, first, u_sink.received.size());
  for (int i = first; i < first + count; i++) begin
    int id;
    id = int'(u_sink.received[i].user.ray_id);
    if (!expected.exists(id))
      $fatal(1, "%s: %s, output beat %0d carries ray ID 0x%04h of context %0d, which is not in that batch",
             name, what, i, id, u_sink.received[i].user.ctx);
    expected.delete(id);
  end
  if (!u_sink.received_last[first + count - 1])
    $fatal(1, "%s: %s, output beat %0d ends the batch without TLAST", name, what, first + count - 1);
endtask

// One round. The target holds its maximum of slots behind the stalled output, and so does
// other when it is a context, with one more of its rays waiting at input 0's head. The records
// restored into the target then wait in the restore head while the FLUSH commands are decoded,
// and the output is released after them.
task automatic held_round(input string name, input int round, input int target,
                          input int maximum, input int other, input int other_maximum,
                          input int count, input int flushes);
  payload_t held[$], records[$], waiting_ray;
  logic [31:0] area, value;
  logic [31:0] restored_before, marker_before, pressure_before;
  longint round_start, decodes[$], release_cycle, first_marker, start;
  longint pulses[$];
  int out_before, held_count, moved_ids[$], first_ids[$], batch_sizes[$], batch_causes[$];
  int closes, marker_closes, current, joined, record_moves, input_moves;
  bit error;
  string what, decode_text;

  area = 32'h0010_0000 + 32'h1000 * 32'(round);
  what = $sformatf("round %0d", round);
  reg_write(ctx_reg(target, REG_CTX_QUOTA), quota(0, maximum));
  if (other >= 0) reg_write(ctx_reg(other, REG_CTX_QUOTA), quota(0, other_maximum));
  reg_read(REG_CNT_RAYS_RESTORED, restored_before);
  reg_read(REG_CNT_CLOSE_MARKER, marker_before);
  reg_read(REG_CNT_CLOSE_PRESSURE, pressure_before);
  reg_write(REG_IRQ_STATUS, '1);
  out_before = u_sink.received.size();
  round_start = cycle;

  // Filler and the held rays behind the stalled output
  u_sink.set_never();
  for (int i = 0; i < HELD_FILLER; i++) held.push_back(make_ray(0, 20));
  for (int i = 0; i < maximum; i++) held.push_back(make_ray(target, 20));
  for (int i = 0; i < other_maximum; i++) held.push_back(make_ray(other, 20));
  foreach (held[i]) u_source.push(held[i]);
  if (other >= 0) begin
    waiting_ray = make_ray(other, 20);
    u_source.push(waiting_ray);
  end
  u_source.wait_idle(5_000);
  start = cycle;
  while (u_dut.occupancy[target] != maximum ||
         (other >= 0 && u_dut.occupancy[other] != other_maximum)) begin
    @(posedge clk);
    if (cycle - start > 2_000)
      $fatal(1, "testbench: %s, context %0d holds %0d of %0d slots", what, target,
             u_dut.occupancy[target], maximum);
  end
  held_count = held.size();

  // Restore until the first record sits in the restore head
  fill_area(area, count, records);
  start_restore(target, area, count);
  start = cycle;
  do begin
    reg_read(REG_RESTORE_RECORDS, value);
    if (cycle - start > 2_000) $fatal(1, "%s: %s, the restore head took no record", name, what);
  end while (value == 0);
  repeat (100) @(posedge clk);
  reg_read(REG_RESTORE_RECORDS, value);
  if (value != 1 || held_moves_of(HEAD_RESTORE, round_start, cycle) != 0 ||
      u_dut.occupancy[target] != maximum)
    $fatal(1, "%s: %s, record 0 does not wait: RESTORE_RECORDS %0d, %0d records moved, context %0d holds %0d slots",
           name, what, value, held_moves_of(HEAD_RESTORE, round_start, cycle), target,
           u_dut.occupancy[target]);
  if (other >= 0 && (u_source.accepted[$].user.ray_id != waiting_ray.user.ray_id ||
                     held_moves_of(HEAD_RAY0, round_start, cycle) != held_count))
    $fatal(1, "testbench: %s, the last ray of context %0d does not wait at input 0's head", what,
           other);

  // The held batch closed on PRESSURE once record 0 waited
  if (held_close_cycles.size() == 0 || held_close_cycles[$] <= round_start ||
      held_close_causes[$] != CLOSE_PRESSURE)
    $fatal(1, "%s: %s, the held batch did not close on PRESSURE", name, what);

  // FLUSH commands while record 0 waits. The second is decoded once the first marker sits in
  // the marker head, so it is not merged and sends a marker of its own.
  for (int i = 0; i < flushes; i++) begin
    command(OP_FLUSH, 0);
    decodes.push_back(u_apb.first_access_cycle);
    repeat (20) @(posedge clk);
  end
  repeat (300) @(posedge clk);
  if (held_moves_of(HEAD_MARK, round_start, cycle) != 0 ||
      held_moves_of(HEAD_RESTORE, round_start, cycle) != 0 || u_dut.occupancy[target] != maximum)
    $fatal(1, "%s: %s, %0d markers and %0d records moved while record 0 waited for its quota", name,
           what, held_moves_of(HEAD_MARK, round_start, cycle),
           held_moves_of(HEAD_RESTORE, round_start, cycle));

  // Release
  release_cycle = cycle;
  u_sink.set_always();
  wait_restore_end(20_000, error);
  if (error) $fatal(1, "%s: %s, RESTORE_ERROR with a memory that answers OKAY", name, what);
  start = cycle;
  while (held_moves_of(HEAD_RESTORE, release_cycle, cycle) != count ||
         held_moves_of(HEAD_MARK, release_cycle, cycle) != flushes) begin
    @(posedge clk);
    if (cycle - start > 20_000)
      $fatal(1, "%s: %s, %0d of %0d records and %0d of %0d markers moved after the release", name,
             what, held_moves_of(HEAD_RESTORE, release_cycle, cycle), count,
             held_moves_of(HEAD_MARK, release_cycle, cycle), flushes);
  end
  input_moves = held_moves_of(HEAD_RAY0, release_cycle, cycle);
  if (input_moves != (other >= 0 ? 1 : 0))
    $fatal(1, "%s: %s, %0d moves at input 0 after the release", name, what, input_moves);

  // Moves after the release. The first marker must follow record 0 and the waiting ray.
  first_marker = -1;
  record_moves = 0;
  foreach (held_move_cycles[i]) begin
    if (held_move_cycles[i] <= release_cycle) continue;
    if (held_move_heads[i] == HEAD_MARK) begin
      if (first_marker < 0) first_marker = held_move_cycles[i];
      continue;
    end
    if (held_move_heads[i] == HEAD_RESTORE) begin
      moved_ids.push_back(int'(records[record_moves].user.ray_id));
      record_moves++;
    end else moved_ids.push_back(int'(waiting_ray.user.ray_id));
    if (first_marker < 0) first_ids.push_back(moved_ids[$]);
  end
  if (!held_contains(first_ids, int'(records[0].user.ray_id)))
    $fatal(1, "%s: %s, the flush marker decoded at cycle %0d moved at cycle %0d ahead of record 0",
           name, what, decodes[0], first_marker);
  if (other >= 0 && !held_contains(first_ids, int'(waiting_ray.user.ray_id)))
    $fatal(1, "%s: %s, the flush marker moved at cycle %0d ahead of the ray of context %0d at input 0's head",
           name, what, first_marker, other);

  // A last FLUSH closes the rest
  command(OP_FLUSH, 0);
  drain(20_000);

  // Batches after the release. Rays and markers reach the batch unit in the order they moved.
  // A marker closes the rays that joined since the last close, and a PRESSURE pulse in cycle p
  // closes those that joined before p. Records wait on their own batch when the restore
  // holds more records than the target's maximum, so PRESSURE can close batches here too.
  foreach (held_close_cycles[i])
    if (held_close_cycles[i] > release_cycle && held_close_causes[i] == CLOSE_PRESSURE)
      pulses.push_back(held_close_cycles[i]);
  current = 0;
  joined = 0;
  foreach (held_join_cycles[i]) begin
    if (held_join_cycles[i] <= release_cycle) continue;
    while (pulses.size() != 0 && pulses[0] <= held_join_cycles[i]) begin
      if (current == 0)
        $fatal(1, "%s: %s, a PRESSURE pulse at cycle %0d with no ray in the open batch", name,
               what, pulses[0]);
      batch_sizes.push_back(current);
      batch_causes.push_back(CLOSE_PRESSURE);
      current = 0;
      void'(pulses.pop_front());
    end
    if (held_join_markers[i]) begin
      if (current != 0) begin
        batch_sizes.push_back(current);
        batch_causes.push_back(CLOSE_MARKER);
      end
      current = 0;
    end else begin
      current++;
      joined++;
    end
  end
  if (current != 0 || pulses.size() != 0 || joined != moved_ids.size())
    $fatal(1, "%s: %s, %0d of %0d rays joined after the release, %0d left in the open batch and %0d PRESSURE pulses unmatched",
           name, what, joined, moved_ids.size(), current, pulses.size());

  // Closes and counters
  closes = 0;
  marker_closes = 0;
  foreach (held_close_cycles[i]) begin
    if (held_close_cycles[i] <= release_cycle) continue;
    if (closes >= batch_causes.size() || held_close_causes[i] != batch_causes[closes])
      $fatal(1, "%s: %s, close %0d after the release by %s at cycle %0d, the batch unit's intake gives %0d closes",
             name, what, closes, held_cause_name(held_close_causes[i]), held_close_cycles[i],
             batch_causes.size());
    if (held_close_causes[i] == CLOSE_MARKER) marker_closes++;
    closes++;
  end
  if (closes != batch_causes.size())
    $fatal(1, "%s: %s, %0d closes after the release, the batch unit's intake gives %0d", name,
           what, closes, batch_causes.size());
  expect_count(name, REG_CNT_CLOSE_MARKER, $sformatf("CNT_CLOSE_MARKER, %s", what),
               longint'(marker_before) + marker_closes);
  expect_count(name, REG_CNT_CLOSE_PRESSURE, $sformatf("CNT_CLOSE_PRESSURE, %s", what),
               longint'(pressure_before) + 1 + closes - marker_closes);
  expect_count(name, REG_CNT_RAYS_RESTORED, $sformatf("CNT_RAYS_RESTORED, %s", what),
               longint'(restored_before) + count);
  expect_count(name, REG_RESTORE_RECORDS, $sformatf("RESTORE_RECORDS, %s", what), count);

  // The held batch leaves first, then the batches after the release in order
  begin
    int ids[$];
    int next;
    foreach (held[i]) ids.push_back(int'(held[i].user.ray_id));
    held_expect_batch(name, $sformatf("%s, held batch", what), out_before, ids);
    next = 0;
    foreach (batch_sizes[b]) begin
      ids.delete();
      for (int i = 0; i < batch_sizes[b]; i++) ids.push_back(moved_ids[next+i]);
      held_expect_batch(name, $sformatf("%s, batch %0d after the release", what, b),
                        out_before + held_count + next, ids);
      next += batch_sizes[b];
    end
    if (u_sink.received.size() != out_before + held_count + next)
      $fatal(1, "%s: %s, %0d rays left, expected %0d", name, what,
             u_sink.received.size() - out_before, held_count + next);
  end
  check_record_output(name, records, target, 0, count);

  decode_text = "";
  foreach (decodes[i]) decode_text = {decode_text, $sformatf(" %0d", decodes[i])};
  $display("%s: %s, context %0d held at %0d slots, %0d records, FLUSH decoded at%s, released at %0d, first marker at %0d behind %0d moves, then %0d closes by MARKER and %0d by PRESSURE",
           name, what, target, maximum, count, decode_text, release_cycle, first_marker,
           first_ids.size(), marker_closes, closes - marker_closes);
  reg_write(ctx_reg(target, REG_CTX_QUOTA), quota(0, N_SLOTS));
  if (other >= 0) reg_write(ctx_reg(other, REG_CTX_QUOTA), quota(0, N_SLOTS));
endtask

task automatic test_flush_waiting_records();
  string name;
  int target, other;
  name = "flush_waiting_records";
  start_test(300_000);
  for (int c = 0; c < N_CTX; c++) begin
    random_configuration(c);
    enable(c);
  end
  memory_setup(4, 16, 100, 0);
  u_scoreboard.bound_check = 0;

  // Records of the target wait for its own quota
  for (int round = 0; round < 4; round++)
    held_round(name, round, $urandom_range(1, 3), $urandom_range(8, 40), -1, 0,
               $urandom_range(4, 12), $urandom_range(1, 2));

  // A record waits in the restore head and a ray of another context at input 0's head
  for (int round = 4; round < 6; round++) begin
    target = $urandom_range(1, 3);
    do other = $urandom_range(1, 3); while (other == target);
    held_round(name, round, target, $urandom_range(8, 40), other, $urandom_range(8, 40),
               $urandom_range(4, 12), $urandom_range(1, 2));
  end
endtask
