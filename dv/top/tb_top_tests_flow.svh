// Top-level tests of save and restore in operation

// Save and restore tallies, sampled at the falling edge like the scoreboard
int unsigned tally_w_beats;
longint tally_first_w;
longint tally_last_w;
longint tally_first_aw;
longint tally_last_r;
int unsigned tally_rready_low;
int unsigned tally_taken[N_CTX];
int tally_context = -1;
int unsigned tally_fill_target;
longint tally_fill_first;
longint tally_fill_done;

initial clear_tallies();

always @(negedge clk) begin
  if (rst_n === 1'b1) begin
    if (awvalid === 1'b1 && awready === 1'b1 && tally_first_aw < 0) tally_first_aw = cycle;
    if (wvalid === 1'b1 && wready === 1'b1) begin
      if (tally_w_beats == 0) tally_first_w = cycle;
      tally_w_beats++;
      tally_last_w = cycle;
    end
    if (rvalid === 1'b1 && rready === 1'b1) tally_last_r = cycle;
    if (rready !== 1'b1) tally_rready_low++;
    if (u_dut.sorted_valid === 1'b1 && u_dut.sorted_ready === 1'b1)
      tally_taken[u_dut.sorted_data.pair.key.ctx]++;
    if (tally_context >= 0) begin
      if (tally_fill_first < 0 && u_dut.occupancy[tally_context] != 0) tally_fill_first = cycle;
      if (tally_fill_done < 0 && u_dut.occupancy[tally_context] >= COUNT_W'(tally_fill_target))
        tally_fill_done = cycle;
    end
  end
end

// Memory with random readies and latency, for the save and restore tests
task automatic memory_random(input int unsigned ready_percent, input int unsigned latency);
  u_memory.expect_idle = 0;
  u_memory.latency_min = 1;
  u_memory.latency_max = latency;
  u_memory.aw_ready_percent = ready_percent;
  u_memory.w_ready_percent = ready_percent;
  u_memory.ar_ready_percent = ready_percent;
  u_memory.r_gap_percent = 100 - ready_percent;
endtask

task automatic read_field(input logic [APB_ADDR_W-1:0] addr, output int value);
  logic [31:0] data;
  reg_read(addr, data);
  value = int'(data[15:0]);
endtask

// The shaders of context c stop. The ray on the bus stays, because TDATA must hold until
// its transfer, so this is called at the falling edge before the source moves.
task automatic stop_context_input(input int c);
  payload_t kept[$];
  @(negedge clk);
  foreach (u_source.pending[i])
    if ((i == 0 && ray_tvalid === 1'b1) || u_source.pending[i].user.ctx != CTX_W'(c))
      kept.push_back(u_source.pending[i]);
  u_source.clear();
  foreach (kept[i]) u_source.push(kept[i]);
endtask

// Store full with the input stalled behind it
task automatic wait_store_full(input string name, input longint limit);
  longint start;
  int stalled;
  start = cycle;
  stalled = 0;
  while (stalled < 64) begin
    @(negedge clk);
    if (ray_tvalid === 1'b1 && ray_tready === 1'b0 && u_dut.free_count == 0) stalled++;
    else stalled = 0;
    if (cycle - start > limit) $fatal(1, "%s: the store never filled", name);
  end
endtask

// Every ray of context c accepted since index first leaves exactly once: as one of the
// count records at area, or on the output (from beat output_first on) as context c.
task automatic check_save_split(input string name, input int c, input int first,
                                input logic [31:0] area, input int count,
                                input int output_first, output payload_t records[$],
                                output int outputs);
  payload_t sent[int];
  int seen[int];
  logic [AXI_DATA_W-1:TUSER_W] padding;
  records.delete();
  outputs = 0;
  for (int i = first; i < u_source.accepted.size(); i++)
    if (u_source.accepted[i].user.ctx == CTX_W'(c))
      sent[int'(u_source.accepted[i].user.ray_id)] = u_source.accepted[i];

  // Records
  for (int n = 0; n < count; n++) begin
    payload_t record;
    int id;
    record = saved_record(area, n, padding);
    id = int'(record.user.ray_id);
    if (padding != 0)
      $fatal(1, "%s: record %0d has 0x%h above the TUSER in beat 2, expected 0", name, n,
             padding);
    if (!sent.exists(id))
      $fatal(1, "%s: record %0d holds ID 0x%04h, which is no ray of context %0d accepted at the input",
             name, n, id, c);
    if (seen.exists(id)) $fatal(1, "%s: record %0d repeats ID 0x%04h", name, n, id);
    if (record.data !== as_built(sent[id]).data)
      $fatal(1, "%s: record %0d (ID 0x%04h) holds TDATA 0x%h, the ray was accepted as 0x%h",
             name, n, id, record.data, as_built(sent[id]).data);
    if (record.user !== sent[id].user)
      $fatal(1, "%s: record %0d (ID 0x%04h) holds TUSER 0x%07h, the ray was accepted with 0x%07h",
             name, n, id, record.user, sent[id].user);
    seen[id] = 1;
    records.push_back(record);
  end

  // Output
  for (int i = output_first; i < u_sink.received.size(); i++) begin
    int id;
    id = int'(u_sink.received[i].user.ray_id);
    if (u_sink.received[i].user.ctx != CTX_W'(c) || !sent.exists(id)) continue;
    if (seen.exists(id))
      $fatal(1, "%s: ray ID 0x%04h of context %0d left on the output %s", name, id, c,
             seen[id] == 1 ? "and was saved as well" : "twice");
    seen[id] = 2;
    outputs++;
  end

  foreach (sent[id])
    if (!seen.exists(id))
      $fatal(1, "%s: ray ID 0x%04h of context %0d was accepted, then neither saved nor output (%0d records, %0d out)",
             name, id, c, count, outputs);
endtask

// Restored rays leave exactly once as context target, with TDATA, ID and flags [3:0] kept
task automatic check_restored_output(input string name, input payload_t restored[$],
                                     input int target, input int output_first);
  int index[int];
  bit seen[int];
  foreach (restored[i]) index[int'(restored[i].user.ray_id)] = i;
  for (int i = output_first; i < u_sink.received.size(); i++) begin
    payload_t beat;
    payload_t expected;
    int id;
    beat = u_sink.received[i];
    id = int'(beat.user.ray_id);
    if (!index.exists(id)) continue;
    expected = as_built(restored[index[id]]);
    if (beat.user.ctx != CTX_W'(target))
      $fatal(1, "%s: restored ray ID 0x%04h left as context %0d, expected context %0d", name, id,
             beat.user.ctx, target);
    if (beat.data !== expected.data || beat.user.flags[3:0] !== expected.user.flags[3:0])
      $fatal(1, "%s: restored ray ID 0x%04h left with TDATA 0x%h flags %04b, the record holds 0x%h flags %04b",
             name, id, beat.data, beat.user.flags[3:0], expected.data, expected.user.flags[3:0]);
    if (seen.exists(id)) $fatal(1, "%s: restored ray ID 0x%04h left twice", name, id);
    seen[id] = 1;
  end
  foreach (restored[i])
    if (!seen.exists(int'(restored[i].user.ray_id)))
      $fatal(1, "%s: %0d of %0d restored rays left, ID 0x%04h (record %0d) never did", name,
             seen.size(), restored.size(), restored[i].user.ray_id, i);
endtask

// Rays of contexts other than c, accepted since index first, all leave once
task automatic check_others_out(input string name, input int c, input int first,
                                input int output_first);
  int sent[int];
  int out;
  int expected;
  expected = 0;
  for (int i = first; i < u_source.accepted.size(); i++)
    if (u_source.accepted[i].user.ctx != CTX_W'(c)) begin
      sent[int'(u_source.accepted[i].user.ray_id)] = 0;
      expected++;
    end
  out = 0;
  for (int i = output_first; i < u_sink.received.size(); i++) begin
    int id;
    id = int'(u_sink.received[i].user.ray_id);
    if (u_sink.received[i].user.ctx == CTX_W'(c) || !sent.exists(id)) continue;
    if (sent[id] != 0) $fatal(1, "%s: ray ID 0x%04h left twice", name, id);
    sent[id] = 1;
    out++;
  end
  if (out != expected)
    $fatal(1, "%s: %0d rays of the other contexts left, %0d were accepted", name, out, expected);
endtask

task automatic test_round_trip();
  logic [31:0] area;
  int first;
  int records;
  int outputs;
  int restored_count;
  bit error;
  payload_t restored[$];
  start_test(400_000);
  area = random_area(32'h0010_0000);
  memory_random(60, 60);
  for (int c = 0; c < N_CTX; c++) begin
    random_configuration(c);
    enable(c);
  end
  u_scoreboard.bound_check = 0;
  u_sink.set_random(80);

  // Context 2 carries half of the first part, then its shaders stop
  first = u_source.accepted.size();
  for (int i = 0; i < 1600; i++) begin
    int c;
    c = ($urandom % 2) ? 2 : (($urandom % 3) == 2 ? 3 : $urandom % 2);
    u_source.push(make_ray(c, 20));
  end
  send_random(6000, 4'b1011);
  while (u_source.accepted.size() < first + 1600) @(posedge clk);

  // Save while the other contexts run
  u_memory.reset_counts();
  start_save(2, area);
  wait_save_end(2, 100_000, error);
  if (error) $fatal(1, "round_trip: the save of context 2 ended with SAVE_ERROR");
  read_field(REG_SAVE_RECORDS, records);
  if (records < 200)
    $fatal(1, "round_trip: only %0d records saved, the test needs several hundred rays inside",
           records);
  check_save_split("round_trip", 2, first, area, records, 0, restored, outputs);
  u_apb.read_check(ctx_reg(2, REG_CTX_CFG), 32'(CTX_DISABLED) << 4, 32'h30);
  if (u_memory.write_beats != 3 * records)
    $fatal(1, "round_trip: %0d W beats for %0d records", u_memory.write_beats, records);

  // Restore into context 3 under its own traffic
  if (u_source.pending.size() == 0)
    $fatal(1, "round_trip: the stream went idle before the restore, so nothing competes with it");
  foreach (restored[i]) restored[i].user.ctx = 3;
  start_restore(3, area, records);
  wait_restore_end(100_000, error);
  if (error) $fatal(1, "round_trip: the restore into context 3 ended with RESTORE_ERROR");
  read_field(REG_RESTORE_RECORDS, restored_count);
  if (restored_count != records)
    $fatal(1, "round_trip: RESTORE_RECORDS reads %0d after restoring %0d", restored_count, records);
  flush_and_drain(100_000);
  check_restored_output("round_trip", restored, 3, 0);
  if (u_memory.read_beats != 3 * records)
    $fatal(1, "round_trip: %0d R beats for %0d records", u_memory.read_beats, records);
  $display("MEASURE round_trip saved=%0d output_before_save=%0d", records, outputs);
endtask

// SAVE in the cycle after the last accepted ray, with nothing else to close the batch
task automatic test_save_after_last();
  logic [31:0] areas[2];
  int counts[2] = '{100, 333};
  int saved_total;
  start_test(80_000);
  u_memory.expect_idle = 0;
  configure_context(0, 1, -300, -300, -300);
  configure_context(1, 2, 0, 0, 0);
  enable(0);
  enable(1);
  repeat (4) @(posedge clk);
  saved_total = 0;
  for (int round = 0; round < 2; round++) begin
    int c;
    int first;
    int output_first;
    int expected;
    int records;
    int outputs;
    int others;
    bit error;
    payload_t saved[$];
    c = round;
    areas[round] = random_area(32'h0020_0000 + 32'(round) * 32'h1_0000);
    reg_write(REG_SAVE_ADDR, areas[round]);
    if (round == 1) enable(0);
    first = u_source.accepted.size();
    output_first = u_sink.received.size();
    for (int i = 0; i < counts[round]; i++)
      u_source.push(make_ray(round == 0 ? 0 : (i + 1) % 2, 30));
    command_after_last(OP_SAVE, c);
    wait_save_end(c, 20_000, error);
    if (error) $fatal(1, "save_after_last: the save of context %0d ended with SAVE_ERROR", c);

    expected = round == 0 ? counts[0] : (counts[1] + 1) / 2;
    read_field(REG_SAVE_RECORDS, records);
    if (records != expected)
      $fatal(1, "save_after_last: SAVE_RECORDS reads %0d, expected %0d", records, expected);
    check_save_split("save_after_last", c, first, areas[round], records, output_first, saved,
                     outputs);
    if (outputs != 0)
      $fatal(1, "save_after_last: %0d rays of context %0d left on the output", outputs, c);
    u_apb.read_check(ctx_reg(c, REG_CTX_CFG), 32'(CTX_DISABLED) << 4, 32'h30);
    saved_total += records;
    check_counter(REG_CNT_RAYS_SAVED, saved_total, "CNT_RAYS_SAVED");

    // Context 0 shared the batch in the second round and leaves on the output
    drain(20_000);
    others = u_sink.received.size() - output_first;
    if (others != counts[round] - expected)
      $fatal(1, "save_after_last: %0d rays of the other context left, expected %0d", others,
             counts[round] - expected);
  end
endtask

// SAVE of the context whose ray waits at the input for a slot, with the store full
task automatic test_save_ingest_stalled();
  logic [31:0] area;
  logic [31:0] value;
  payload_t waiting;
  payload_t presented;
  bit presented_valid;
  int c;
  int first;
  int taken_before;
  int records;
  int outputs;
  bit error;
  bit waiting_saved;
  bit presented_saved;
  payload_t saved[$];
  start_test(200_000);
  area = random_area(32'h0030_0000);
  u_memory.expect_idle = 0;
  random_configuration(0);
  random_configuration(1);
  enable(0);
  enable(1);
  u_scoreboard.bound_check = 0;
  reg_write(REG_WATERMARK, 0);
  u_sink.set_never();
  first = u_source.accepted.size();
  send_random(2600, 4'b0011);
  wait_store_full("save_ingest_stalled", 30_000);

  // The newest accepted ray has no slot yet; save its context
  waiting = u_source.accepted[$];
  c = int'(waiting.user.ctx);
  presented_valid = ray_tvalid === 1'b1;
  presented = u_source.pending[0];
  stop_context_input(c);
  taken_before = tally_taken[c];
  start_save(c, area);
  if (tally_taken[c] != taken_before)
    $fatal(1, "save_ingest_stalled: dispatch took a ray of context %0d during the SAVE write, so its fate is open",
           c);
  repeat (200) @(posedge clk);
  u_sink.set_always();
  wait_save_end(c, 60_000, error);
  if (error) $fatal(1, "save_ingest_stalled: the save of context %0d ended with SAVE_ERROR", c);
  flush_and_drain(60_000);

  read_field(REG_SAVE_RECORDS, records);
  check_save_split("save_ingest_stalled", c, first, area, records, 0, saved, outputs);
  if (outputs != taken_before)
    $fatal(1, "save_ingest_stalled: %0d rays of context %0d left on the output, dispatch had taken %0d before the SAVE",
           outputs, c, taken_before);
  waiting_saved = 0;
  presented_saved = 0;
  foreach (saved[i]) begin
    if (saved[i].user.ray_id == waiting.user.ray_id) waiting_saved = 1;
    if (saved[i].user.ray_id == presented.user.ray_id) presented_saved = 1;
  end
  if (!waiting_saved)
    $fatal(1, "save_ingest_stalled: ray ID 0x%04h, waiting for a slot at the SAVE, was not saved",
           waiting.user.ray_id);
  if (presented_valid && presented.user.ctx == CTX_W'(c) && !presented_saved)
    $fatal(1, "save_ingest_stalled: ray ID 0x%04h, presented at the input at the SAVE, was not saved",
           presented.user.ray_id);
  check_counter(REG_CNT_RAYS_DROPPED, 0, "CNT_RAYS_DROPPED");
  reg_read(REG_IRQ_STATUS, value);
  if (value[IRQ_RAY_DROPPED])
    $fatal(1, "save_ingest_stalled: RAY_DROPPED is set, a ray was discarded");
  check_others_out("save_ingest_stalled", c, first, 0);
  $display("MEASURE save_ingest_stalled context=%0d saved=%0d output_before_save=%0d", c, records,
           outputs);
endtask

// A restore and a save at once through a memory that serves one transaction at a time
task automatic test_save_restore_serialized();
  logic [31:0] save_area;
  logic [31:0] restore_area;
  payload_t restored[$];
  payload_t saved[$];
  int first;
  int records;
  int restored_count;
  int outputs;
  bit error;
  start_test(200_000);
  save_area = random_area(32'h0040_0000);
  restore_area = random_area(32'h0050_0000);
  u_memory.expect_idle = 0;
  u_memory.serialize = 1;
  u_memory.latency_min = 4;
  u_memory.latency_max = 24;

  // Records of rays that were saved elsewhere
  for (int i = 0; i < 400; i++) begin
    payload_t ray;
    ray = make_ray(1);
    place_record(restore_area, i, ray);
    ray.user.ctx = 2;
    restored.push_back(ray);
  end

  for (int c = 0; c < 3; c++) begin
    random_configuration(c);
    enable(c);
  end
  u_scoreboard.bound_check = 0;
  reg_write(REG_WATERMARK, 0);
  u_sink.set_never();
  first = u_source.accepted.size();
  send_random(2600, 4'b0111);
  wait_store_full("save_restore_serialized", 30_000);

  // The restore reads first, then the save has to write past it
  stop_context_input(0);
  clear_tallies();
  start_restore(2, restore_area, 400);
  start_save(0, save_area);
  repeat (300) @(posedge clk);
  u_sink.set_always();
  wait_save_end(0, 80_000, error);
  if (error) $fatal(1, "save_restore_serialized: the save ended with SAVE_ERROR");
  wait_restore_end(80_000, error);
  if (error) $fatal(1, "save_restore_serialized: the restore ended with RESTORE_ERROR");
  if (tally_rready_low != 0)
    $fatal(1, "save_restore_serialized: RREADY was low in %0d cycles", tally_rready_low);
  if (tally_first_aw < 0 || tally_last_r < 0 || tally_first_aw > tally_last_r)
    $fatal(1, "save_restore_serialized: the first write burst (cycle %0d) came after the last read beat (cycle %0d), so they never met",
           tally_first_aw, tally_last_r);

  read_field(REG_RESTORE_RECORDS, restored_count);
  if (restored_count != 400)
    $fatal(1, "save_restore_serialized: RESTORE_RECORDS reads %0d, expected 400", restored_count);
  flush_and_drain(80_000);
  read_field(REG_SAVE_RECORDS, records);
  check_save_split("save_restore_serialized", 0, first, save_area, records, 0, saved, outputs);
  check_restored_output("save_restore_serialized", restored, 2, 0);
  $display("MEASURE save_restore_serialized saved=%0d restored=%0d first_aw=%0d last_r=%0d",
           records, restored_count, tally_first_aw, tally_last_r);
endtask

// SAVE during pass 2 with the output stalled and the store full
task automatic test_save_pass2_stalled();
  logic [31:0] area;
  logic [31:0] status;
  payload_t saved[$];
  int first;
  int taken_before;
  int records;
  int outputs;
  bit error;
  start_test(200_000);
  area = random_area(32'h0060_0000);
  u_memory.expect_idle = 0;
  for (int c = 0; c < N_CTX; c++) begin
    random_configuration(c);
    enable(c);
  end
  u_scoreboard.bound_check = 0;
  reg_write(REG_WATERMARK, 0);
  u_sink.set_never();
  first = u_source.accepted.size();
  send_random(2600);
  wait_store_full("save_pass2_stalled", 30_000);
  reg_read(REG_STATUS, status);
  if (!status[12])
    $fatal(1, "save_pass2_stalled: pass 2 not busy with a full store (STATUS 0x%08h)", status);
  if (pkt_tvalid !== 1'b1) $fatal(1, "save_pass2_stalled: no beat held at the output");

  stop_context_input(0);
  taken_before = tally_taken[0];
  start_save(0, area);
  if (tally_taken[0] != taken_before)
    $fatal(1, "save_pass2_stalled: dispatch took a ray of context 0 during the SAVE write, so its fate is open");
  repeat (400) @(posedge clk);
  u_sink.set_default();
  wait_save_end(0, 60_000, error);
  if (error) $fatal(1, "save_pass2_stalled: the save ended with SAVE_ERROR");
  flush_and_drain(60_000);

  read_field(REG_SAVE_RECORDS, records);
  check_save_split("save_pass2_stalled", 0, first, area, records, 0, saved, outputs);
  if (outputs != taken_before)
    $fatal(1, "save_pass2_stalled: %0d rays of context 0 left on the output, dispatch had taken %0d before the SAVE",
           outputs, taken_before);
  check_others_out("save_pass2_stalled", 0, first, 0);
  $display("MEASURE save_pass2_stalled saved=%0d output_before_save=%0d", records, outputs);
endtask

// SAVE_RECORDS holds until the next save and resumes the context exactly
task automatic test_save_records_resume();
  logic [31:0] area;
  payload_t saved[$];
  int first;
  int records;
  int again;
  int restored_count;
  int outputs;
  int beats_before;
  bit error;
  start_test(150_000);
  area = random_area(32'h0070_0000);
  u_memory.expect_idle = 0;
  random_configuration(0);
  random_configuration(1);
  enable(0);
  enable(1);

  // Some of context 0 leaves before the save, the rest is saved
  first = u_source.accepted.size();
  for (int i = 0; i < 600; i++) u_source.push(make_ray(0, 20));
  u_source.wait_idle();
  command(OP_FLUSH, 0);
  send_random(150, 4'b0001);
  u_source.wait_idle();
  wait (u_sink.beats >= 60);
  start_save(0, area);
  wait_save_end(0, 30_000, error);
  if (error) $fatal(1, "save_records_resume: the save ended with SAVE_ERROR");
  read_field(REG_SAVE_RECORDS, records);
  check_save_split("save_records_resume", 0, first, area, records, 0, saved, outputs);
  if (records == 0 || outputs == 0)
    $fatal(1, "save_records_resume: %0d rays saved and %0d out, the test needs both", records,
           outputs);

  // Other traffic leaves SAVE_RECORDS alone
  send_random(1500, 4'b0010);
  flush_and_drain();
  read_field(REG_SAVE_RECORDS, again);
  if (again != records)
    $fatal(1, "save_records_resume: SAVE_RECORDS went from %0d to %0d without a save", records,
           again);

  // Resume the context from exactly that count
  enable(0);
  start_restore(0, area, again);
  wait_restore_end(30_000, error);
  if (error) $fatal(1, "save_records_resume: the restore ended with RESTORE_ERROR");
  read_field(REG_RESTORE_RECORDS, restored_count);
  if (restored_count != records)
    $fatal(1, "save_records_resume: RESTORE_RECORDS reads %0d, expected %0d", restored_count,
           records);
  flush_and_drain();
  check_restored_output("save_records_resume", saved, 0, 0);
  read_field(REG_SAVE_RECORDS, again);
  if (again != records)
    $fatal(1, "save_records_resume: SAVE_RECORDS went from %0d to %0d over a restore", records,
           again);

  // The next save clears it; context 1 holds nothing
  beats_before = u_memory.write_beats;
  start_save(1, random_area(32'h0078_0000));
  wait_save_end(1, 10_000, error);
  if (error) $fatal(1, "save_records_resume: the empty save ended with SAVE_ERROR");
  read_field(REG_SAVE_RECORDS, again);
  if (again != 0)
    $fatal(1, "save_records_resume: SAVE_RECORDS reads %0d after saving an empty context", again);
  if (u_memory.write_beats != beats_before)
    $fatal(1, "save_records_resume: the empty save wrote %0d beats",
           u_memory.write_beats - beats_before);
  $display("MEASURE save_records_resume saved=%0d output_before_save=%0d", records, outputs);
endtask

// Close-to-dispatch bound of the throughput traffic, without and with a save of context 3
task automatic test_save_dispatch_bound();
  payload_t traffic[$];
  grid_t grids[N_CTX];
  longint bound[2];
  logic [31:0] area;
  payload_t saved[$];
  int first;
  int output_first;
  int records;
  int outputs;
  bit error;
  start_test(300_000);
  area = random_area(32'h0080_0000);

  // Context 3 stops halfway, in both runs
  for (int i = 0; i < 16384; i++)
    traffic.push_back(make_ray(i < 8192 ? $urandom % N_CTX : $urandom % 3, 10));

  for (int run = 0; run < 2; run++) begin
    // Reset is raised after a falling edge, because the ray input is ready until the block
    // samples reset and the scoreboard checks the ports at every falling edge
    if (run == 1) begin
      @(negedge clk);
      #(RESET_SKEW);
      rst_n = 1'b0;
      repeat (8) @(posedge clk);
      #(RESET_SKEW);
      rst_n = 1'b1;
      repeat (2) @(posedge clk);
      u_memory.expect_idle = 0;
    end
    for (int c = 0; c < N_CTX; c++) begin
      if (run == 0) begin
        random_configuration(c);
        grids[c] = u_scoreboard.grid[c];
      end else begin
        configure_context(c, int'(grids[c].exponent), int'(grids[c].base[0]),
                          int'(grids[c].base[1]), int'(grids[c].base[2]));
      end
      enable(c);
    end
    u_scoreboard.bound_check = 0;
    u_scoreboard.clear_measurements();
    first = u_source.accepted.size();
    output_first = u_sink.received.size();
    foreach (traffic[i]) u_source.push(traffic[i]);
    if (run == 1) begin
      while (u_source.accepted.size() < first + 8192) @(posedge clk);
      start_save(3, area);
      wait_save_end(3, 100_000, error);
      if (error) $fatal(1, "save_dispatch_bound: the save ended with SAVE_ERROR");
    end
    flush_and_drain(100_000);
    bound[run] = u_scoreboard.max_close_to_dispatch;
    if (u_scoreboard.batches_done != u_scoreboard.closes_seen)
      $fatal(1, "save_dispatch_bound: %0d of %0d batches finished in the model, so the bound misses some",
             u_scoreboard.batches_done, u_scoreboard.closes_seen);
  end

  read_field(REG_SAVE_RECORDS, records);
  check_save_split("save_dispatch_bound", 3, first, area, records, output_first, saved, outputs);
  $display("MEASURE save_dispatch_bound max_close_to_dispatch=%0d no_save=%0d saved=%0d",
           bound[1], bound[0], records);
  if (records == 0) $fatal(1, "save_dispatch_bound: nothing was saved");
  if (bound[0] > 3500)
    $fatal(1, "save_dispatch_bound: %0d cycles from close to last dispatch without the save, bound 3500",
           bound[0]);
  if (bound[1] > 3500)
    $fatal(1, "save_dispatch_bound: %0d cycles from close to last dispatch with the save, bound 3500",
           bound[1]);
endtask

// Restore and save rates with memory at full rate and the stream idle
task automatic test_restore_rate();
  logic [31:0] restore_area;
  logic [31:0] save_area;
  payload_t restored[$];
  payload_t saved[$];
  longint span;
  int count;
  int restored_count;
  int records;
  int index[int];
  bit seen[int];
  bit error;
  start_test(60_000);
  count = 300;
  restore_area = random_area(32'h0090_0000);
  save_area = random_area(32'h00A0_0000);
  u_memory.expect_idle = 0;
  u_memory.latency_min = 1;
  u_memory.latency_max = 2;
  for (int i = 0; i < count; i++) begin
    payload_t ray;
    ray = make_ray(0);
    place_record(restore_area, i, ray);
    ray.user.ctx = 1;
    restored.push_back(ray);
  end
  random_configuration(1);
  enable(1);

  // Restore: occupancy of context 1 counts the rays taken by the input
  clear_tallies();
  tally_fill_target = count;
  tally_context = 1;
  start_restore(1, restore_area, count);
  wait_restore_end(20_000, error);
  if (error) $fatal(1, "restore_rate: the restore ended with RESTORE_ERROR");
  read_field(REG_RESTORE_RECORDS, restored_count);
  if (restored_count != count)
    $fatal(1, "restore_rate: RESTORE_RECORDS reads %0d, expected %0d", restored_count, count);
  if (tally_fill_first < 0 || tally_fill_done < 0)
    $fatal(1, "restore_rate: context 1 never held all %0d restored rays", count);
  span = tally_fill_done - tally_fill_first;
  $display("MEASURE restore_rate records=%0d first_to_last=%0d cycles_per_record=%0.2f", count,
           span, real'(span) / real'(count - 1));

  // The reader may take a few cycles to reach four outstanding bursts, so the span gets
  // 12 cycles of slack.
  if (span > 3 * (count - 1) + 12)
    $fatal(1, "restore_rate: %0d cycles from the first to the last restored ray, at most %0d for one record every three cycles",
           span, 3 * (count - 1) + 12);

  // Save the same rays again with the write channel always ready
  clear_tallies();
  start_save(1, save_area);
  wait_save_end(1, 20_000, error);
  if (error) $fatal(1, "restore_rate: the save ended with SAVE_ERROR");
  read_field(REG_SAVE_RECORDS, records);
  if (records != count || tally_w_beats != 3 * count)
    $fatal(1, "restore_rate: SAVE_RECORDS %0d and %0d W beats after saving %0d rays", records,
           tally_w_beats, count);
  span = tally_last_w - tally_first_w + 1;
  $display("MEASURE restore_rate save_w_beats=%0d w_span=%0d w_beats_per_cycle=%0.3f",
           tally_w_beats, span, real'(tally_w_beats) / real'(span));
  if (span > tally_w_beats + 12)
    $fatal(1, "restore_rate: %0d W beats took %0d cycles, one a cycle allows at most %0d",
           tally_w_beats, span, tally_w_beats + 12);

  // Each restored ray saved once, its TUSER as it entered with context 1
  foreach (restored[i]) index[int'(restored[i].user.ray_id)] = i;
  for (int n = 0; n < records; n++) begin
    logic [AXI_DATA_W-1:TUSER_W] padding;
    payload_t record;
    int id;
    record = saved_record(save_area, n, padding);
    id = int'(record.user.ray_id);
    if (!index.exists(id) || padding != 0 || record !== as_built(restored[index[id]]))
      $fatal(1, "restore_rate: record %0d (ID 0x%04h) matches no restored ray as it entered", n,
             id);
    if (seen.exists(id)) $fatal(1, "restore_rate: record %0d repeats ID 0x%04h", n, id);
    seen[id] = 1;
  end
  if (u_sink.received.size() != 0)
    $fatal(1, "restore_rate: %0d rays left on the output, all were saved", u_sink.received.size());
endtask

// Functions called from many places, compiled once
class flow_functions;
  static function void clear_tallies();
    tally_w_beats = 0;
    tally_first_w = -1;
    tally_last_w = -1;
    tally_first_aw = -1;
    tally_last_r = -1;
    tally_rready_low = 0;
    for (int c = 0; c < N_CTX; c++) tally_taken[c] = 0;
    tally_context = -1;
    tally_fill_first = -1;
    tally_fill_done = -1;
  endfunction

  // Record n of a save area as a payload; beat 2 above the TUSER is returned apart
  static function payload_t saved_record(input logic [31:0] area, input int index,
                                         output logic [AXI_DATA_W-1:TUSER_W] padding);
    longint unsigned addr;
    logic [AXI_DATA_W-1:0] user_beat;
    payload_t ray;
    addr = longint'(area) + longint'(RECORD_BYTES) * index;
    ray.data[127:0] = u_memory.read_line(addr);
    ray.data[255:128] = u_memory.read_line(addr + 16);
    user_beat = u_memory.read_line(addr + 32);
    ray.user = user_beat[TUSER_W-1:0];
    padding = user_beat[AXI_DATA_W-1:TUSER_W];
    return ray;
  endfunction

  static function void place_record(input logic [31:0] area, input int index,
                                    input payload_t ray);
    longint unsigned addr;
    addr = longint'(area) + longint'(RECORD_BYTES) * index;
    u_memory.write_line(addr, ray.data[127:0]);
    u_memory.write_line(addr + 16, ray.data[255:128]);
    u_memory.write_line(addr + 32, AXI_DATA_W'(ray.user));
  endfunction

  // A save area at a random 16-byte offset, so bursts meet 4 KB boundaries
  static function logic [31:0] random_area(input logic [31:0] base);
    return base + 32'($urandom_range(0, 255)) * 16;
  endfunction
endclass

function automatic void clear_tallies();
  flow_functions::clear_tallies();
endfunction

function automatic payload_t saved_record(input logic [31:0] area, input int index,
                                          output logic [AXI_DATA_W-1:TUSER_W] padding);
  return flow_functions::saved_record(area, index, padding);
endfunction

function automatic void place_record(input logic [31:0] area, input int index,
                                     input payload_t ray);
  flow_functions::place_record(area, index, ray);
endfunction

function automatic logic [31:0] random_area(input logic [31:0] base);
  return flow_functions::random_area(base);
endfunction
