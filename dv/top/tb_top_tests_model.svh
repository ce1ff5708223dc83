// Save and restore tests against the memory model

task automatic check_state(input int c, input ctx_state_e expected);
  u_apb.read_check(ctx_reg(c, REG_CTX_CFG), 32'(expected) << 4, 32'h30);
endtask

// A context holding a few dozen rays in its open batch is saved while nothing else runs
task automatic test_save_basic();
  int count = 44;
  // The area crosses a 4 KB boundary 256 bytes in
  logic [31:0] base = 32'h0001_0F00;
  payload_t sent[$];
  int order[$];
  grid_t grid;
  bit error;
  start_test(60_000);
  u_memory.expect_idle = 0;
  configure_context(1, 1, -300, -300, -300);
  grid.exponent = 1;
  for (int axis = 0; axis < 3; axis++) grid.base[axis] = -300;
  enable(1);
  for (int i = 0; i < count; i++) begin
    payload_t ray;
    ray = make_ray(1);
    sent.push_back(ray);
    u_source.push(ray);
  end
  u_source.wait_idle();
  repeat (20) @(posedge clk);

  start_save(1, base);
  u_apb.read_check(REG_STATUS, 32'h0000_0100 | (32'(CTX_SAVING) << 2), 32'h0000_030C);
  wait_save_end(1, 20_000, error);
  if (error) $fatal(1, "save_basic: SAVE_ERROR with a memory that answers OKAY");
  u_apb.read_check(REG_SAVE_RECORDS, count);
  check_state(1, CTX_DISABLED);
  u_apb.read_check(REG_IRQ_STATUS, 0, 32'h3FFF);
  u_apb.read_check(REG_STATUS, 0, 32'h0000_030C);
  if (u_sink.beats != 0) $fatal(1, "save_basic: %0d rays of the saved context left on the output",
                                u_sink.beats);
  if (u_memory.write_beats != RECORD_BEATS * count)
    $fatal(1, "save_basic: %0d write beats, expected %0d", u_memory.write_beats,
           RECORD_BEATS * count);

  // Records in memory hold the rays as sent, in key order
  foreach (sent[i]) order.push_back(i);
  order.sort() with (longint'(key_of(sent[item], grid)) * 64'd4096 + longint'(item));
  foreach (order[n]) begin
    payload_t record;
    logic [127:0] user_beat;
    record = read_record(base, n);
    user_beat = u_memory.read_line(longint'(base) + RECORD_BYTES * n + 32);
    if (record != as_built(sent[order[n]]) || user_beat[127:TUSER_W] != 0)
      $fatal(1, "save_basic: record %0d holds ID 0x%04h, expected ray ID 0x%04h as sent", n,
             record.user.ray_id, sent[order[n]].user.ray_id);
  end
  foreach (u_memory.write_log[i])
    if (u_memory.write_log[i].resp != AXI_RESP_OKAY) $fatal(1, "save_basic: burst %0d not OKAY", i);
  drain(20_000);
endtask

// Records written by the test come back once each under the target context
task automatic test_restore_basic();
  int count = 40;
  logic [31:0] base = 32'h0002_0FC0;
  payload_t written[$];
  bit seen[int];
  bit error;
  start_test(60_000);
  u_memory.expect_idle = 0;
  configure_context(2, 2, 0, 0, 0);
  enable(2);
  for (int n = 0; n < count; n++) begin
    payload_t ray;
    ray = make_ray(n % N_CTX);
    written.push_back(ray);
    write_record(base, n, ray, {$urandom, $urandom, $urandom, 6'($urandom)});
  end

  start_restore(2, base, count);
  wait_restore_end(20_000, error);
  if (error) $fatal(1, "restore_basic: RESTORE_ERROR with a memory that answers OKAY");
  u_apb.read_check(REG_RESTORE_RECORDS, count);
  u_apb.read_check(REG_IRQ_STATUS, 0, 32'h3FFF);
  if (u_memory.read_beats != RECORD_BEATS * count)
    $fatal(1, "restore_basic: %0d read beats, expected %0d", u_memory.read_beats,
           RECORD_BEATS * count);

  u_scoreboard.predicted_sizes.push_back(count);
  u_scoreboard.predicted_causes.push_back(CLOSE_MARKER);
  command(OP_FLUSH, 0);
  drain(20_000);
  if (u_sink.received.size() != count)
    $fatal(1, "restore_basic: %0d rays out, expected %0d", u_sink.received.size(), count);
  foreach (u_sink.received[i]) begin
    payload_t out;
    int n;
    out = u_sink.received[i];
    n = -1;
    foreach (written[k]) if (written[k].user.ray_id == out.user.ray_id) n = k;
    if (n < 0 || seen.exists(n)) $fatal(1, "restore_basic: ray ID 0x%04h unexpected or repeated",
                                        out.user.ray_id);
    seen[n] = 1;
    if (out.data != as_built(written[n]).data || out.user.ctx != 2 ||
        out.user.flags[3:0] != written[n].user.flags[3:0])
      $fatal(1, "restore_basic: record %0d left as ID 0x%04h context %0d flags %08b", n,
             out.user.ray_id, out.user.ctx, out.user.flags);
  end
endtask

// Write error on the second burst, with random readies and latency
task automatic test_save_slverr();
  int count = 60;
  logic [31:0] base = 32'h0004_0000;
  bit error;
  start_test(80_000);
  u_memory.expect_idle = 0;
  u_memory.latency_min = 5;
  u_memory.latency_max = 40;
  u_memory.aw_ready_percent = 60;
  u_memory.w_ready_percent = 70;
  u_memory.reset_counts();
  u_memory.inject_write_error(1, AXI_RESP_SLVERR);
  configure_context(0, 1, -300, -300, -300);
  enable(0);
  for (int i = 0; i < count; i++) u_source.push(make_ray(0));
  u_source.wait_idle();
  repeat (20) @(posedge clk);

  start_save(0, base);
  wait_save_end(0, 30_000, error);
  if (!error) $fatal(1, "save_slverr: no SAVE_ERROR after SLVERR on the second burst");
  // The first burst holds 16 beats, so five whole records
  u_apb.read_check(REG_SAVE_RECORDS, 5);
  check_state(0, CTX_DISABLED);
  u_apb.read_check(REG_IRQ_STATUS, 0, 32'h3FF);
  if (u_sink.beats != 0) $fatal(1, "save_slverr: %0d rays left on the output", u_sink.beats);

  // The context can be enabled and used again
  enable(0);
  for (int i = 0; i < 20; i++) u_source.push(make_ray(0));
  flush_and_drain(20_000);
  if (u_sink.beats != 20) $fatal(1, "save_slverr: %0d rays out after re-enable, expected 20",
                                 u_sink.beats);
endtask

// Read error on a middle beat: the records before it are restored, none after
task automatic test_restore_decerr();
  int count = 30;
  // Beat 40 is beat 1 of record 13
  int error_beat = 40;
  logic [31:0] base = 32'h0005_0000;
  bit error;
  start_test(60_000);
  u_memory.expect_idle = 0;
  u_memory.latency_min = 4;
  u_memory.latency_max = 30;
  u_memory.r_gap_percent = 30;
  u_memory.reset_counts();
  u_memory.inject_read_error(error_beat, AXI_RESP_DECERR);
  configure_context(3, 0, -100, -100, -100);
  enable(3);
  for (int n = 0; n < count; n++) write_record(base, n, make_ray(1));

  start_restore(3, base, count);
  wait_restore_end(20_000, error);
  if (!error) $fatal(1, "restore_decerr: no RESTORE_ERROR after DECERR on beat %0d", error_beat);
  u_apb.read_check(REG_RESTORE_RECORDS, error_beat / RECORD_BEATS);
  flush_and_drain(20_000);
  if (u_sink.beats != error_beat / RECORD_BEATS)
    $fatal(1, "restore_decerr: %0d rays out, expected %0d", u_sink.beats, error_beat / RECORD_BEATS);
endtask

// Functions called from many places, compiled once
class model_functions;
  // Record n of a save or restore area
  static function void write_record(input logic [31:0] base, input int n, input payload_t ray,
                                    input logic [101:0] filler = '0);
    longint unsigned addr;
    addr = longint'(base) + RECORD_BYTES * n;
    u_memory.write_line(addr, ray.data[127:0]);
    u_memory.write_line(addr + 16, ray.data[255:128]);
    u_memory.write_line(addr + 32, {filler, ray.user});
  endfunction

  static function payload_t read_record(input logic [31:0] base, input int n);
    payload_t ray;
    logic [127:0] user_beat;
    longint unsigned addr;
    addr = longint'(base) + RECORD_BYTES * n;
    ray.data = {u_memory.read_line(addr + 16), u_memory.read_line(addr)};
    user_beat = u_memory.read_line(addr + 32);
    ray.user = user_beat[TUSER_W-1:0];
    return ray;
  endfunction
endclass

function automatic void write_record(input logic [31:0] base, input int n, input payload_t ray,
                                     input logic [101:0] filler = '0);
  model_functions::write_record(base, n, ray, filler);
endfunction

function automatic payload_t read_record(input logic [31:0] base, input int n);
  return model_functions::read_record(base, n);
endfunction
