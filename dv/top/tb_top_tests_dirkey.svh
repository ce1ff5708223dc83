// Top-level tests of direction keys and the CTX_KEY register

// Key configuration of each context as the tests wrote it, and the key each sent ray must get
grid_t key_grid[N_CTX];
key_t expected_key[int];
payload_t key_sent[$];

// Sorted-stream takes and output beats, in order
key_t key_takes[$];
payload_t key_beats[$];
bit key_beat_last[$];
bit key_log_on = 0;

initial begin
  forever begin
    @(negedge clk);
    if (rst_n === 1'b1 && key_log_on) begin
      if (u_dut.sorted_valid === 1'b1 && u_dut.sorted_ready === 1'b1) begin
        key_takes.push_back(u_dut.sorted_data.pair.key);
      end
      if (pkt_tvalid === 1'b1 && pkt_tready === 1'b1) begin
        key_beats.push_back({pkt_tuser, pkt_tdata});
        key_beat_last.push_back(pkt_tlast);
      end
    end
  end
end

localparam logic [31:0] FLOAT_ZERO = 32'h0000_0000;
localparam logic [31:0] FLOAT_NEG_ZERO = 32'h8000_0000;
localparam logic [31:0] FLOAT_ONE = 32'h3F80_0000;
localparam logic [31:0] FLOAT_INF = 32'h7F80_0000;
localparam logic [31:0] FLOAT_NEG_INF = 32'hFF80_0000;
localparam logic [31:0] FLOAT_MAX = 32'h7F7F_FFFF;
localparam logic [31:0] FLOAT_MIN_NORMAL = 32'h0080_0000;
localparam logic [31:0] FLOAT_SIGN = 32'h8000_0000;

// Key mode, DIR_BITS and grid of a disabled, empty context, kept for the expected keys
task automatic configure_keys(input int c, input key_mode_e mode, input int unsigned bits,
                              input int exponent, input int base_x, input int base_y,
                              input int base_z);
  configure_context(c, exponent, base_x, base_y, base_z);
  reg_write(ctx_reg(c, REG_CTX_KEY), key_register(mode, bits));
  u_apb.read_check(ctx_reg(c, REG_CTX_KEY), key_register(mode, bits));
  key_grid[c].exponent = exponent;
  key_grid[c].base[0] = base_x;
  key_grid[c].base[1] = base_y;
  key_grid[c].base[2] = base_z;
  key_grid[c].mode = mode;
  key_grid[c].dir_bits = bits;
endtask

task automatic random_keys(input int c, input key_mode_e mode);
  int exponent, span;
  exponent = $urandom_range(0, 4);
  span = 2000 >> exponent;
  configure_keys(c, mode, $urandom_range(DIR_BITS_MIN, DIR_BITS_MAX), exponent,
                 -int'($urandom_range(0, span)), -int'($urandom_range(0, span)),
                 -int'($urandom_range(0, span)));
endtask

task automatic send_keyed(input payload_t ray);
  expect_key(ray, int'(ray.user.ctx));
  key_sent.push_back(ray);
  u_source.push(ray);
endtask

task automatic send_direction(input int c, input logic [95:0] dir);
  payload_t ray;
  ray = make_ray(c, 20);
  ray.data[32*LANE_DIR_X+:96] = dir;
  send_keyed(ray);
endtask

// A copied ray takes a recent ray of its own context, so that the two equal keys will most
// likely meet in one batch
localparam int RECENT_RAYS = 64;

function automatic int recent_of_context(input int c);
  int found[$];
  for (int n = key_sent.size() - 1; n >= 0 && n >= key_sent.size() - RECENT_RAYS; n--)
    if (int'(key_sent[n].user.ctx) == c) found.push_back(n);
  return found.size() == 0 ? -1 : found[$urandom%found.size()];
endfunction

// Random directions, corner directions of the context's DIR_BITS, exact copies of earlier
// rays (equal keys) and magnitudes copied between lanes (ties)
task automatic send_key_mix(input int count, input int context_mask);
  logic [95:0] corners[DIR_BITS_MAX + 1][$];
  payload_t ray;
  for (int bits = DIR_BITS_MIN; bits <= DIR_BITS_MAX; bits++) begin
    corner_directions(bits, corners[bits]);
    if (corners[bits].size() == 0) $fatal(1, "testbench: no corner directions for b = %0d", bits);
  end
  for (int i = 0; i < count; i++) begin
    int c, pick, bits;
    do c = $urandom % N_CTX; while (!context_mask[c]);
    bits = key_grid[c].dir_bits;
    ray = make_ray(c, 20);
    pick = $urandom % 100;
    if (pick < 25) begin
      ray.data[32*LANE_DIR_X+:96] = corners[bits][$urandom%corners[bits].size()];
    end else if (pick < 35 && key_sent.size() != 0) begin
      int earlier;
      earlier = recent_of_context(c);
      if (earlier < 0) earlier = $urandom % key_sent.size();
      ray.data = key_sent[earlier].data;
    end else if (pick < 45) begin
      int from, to;
      from = $urandom % 3;
      to = (from + 1 + $urandom % 2) % 3;
      ray.data[32*(LANE_DIR_X+to)+:31] = ray.data[32*(LANE_DIR_X+from)+:31];
    end
    send_keyed(ray);
  end
endtask

// Every ray of the contexts in context_mask left once, in the order dispatch took them from
// the sorted stream, each with the key of its context's configuration at sending, its octant
// in flags [7:5] and the NaN flag. Rays of other contexts are not looked at.
task automatic check_output_keys(input string name, input int context_mask);
  int seen[int];
  seen.delete();
  for (int c = 0; c < N_CTX; c++) begin
    key_t takes[$];
    payload_t beats[$];
    takes.delete();
    beats.delete();
    if (!context_mask[c]) continue;
    foreach (key_takes[i]) if (int'(key_takes[i].ctx) == c) takes.push_back(key_takes[i]);
    foreach (key_beats[i]) if (int'(key_beats[i].user.ctx) == c) beats.push_back(key_beats[i]);
    if (takes.size() != beats.size())
      $fatal(1, "%s: dispatch took %0d rays of context %0d, %0d left", name, takes.size(), c,
             beats.size());
    foreach (beats[i]) begin
      int id;
      key_t expected;
      id = int'(beats[i].user.ray_id);
      if (!expected_key.exists(id))
        $fatal(1, "%s: ray ID 0x%04h of context %0d left, but was not sent", name, id, c);
      if (seen.exists(id)) $fatal(1, "%s: ray ID 0x%04h left twice", name, id);
      seen[id] = 1;
      expected = expected_key[id];
      if (takes[i] !== expected)
        $fatal(1, "%s: ray ID 0x%04h of context %0d has key 0x%09h, the model gives 0x%09h",
               name, id, c, takes[i], expected);
      if (beats[i].user.flags[7:5] !== expected.octant ||
          beats[i].user.flags[FLAG_NAN] !== ray_has_nan(beats[i].data))
        $fatal(1, "%s: ray ID 0x%04h left with flags %08b, octant %03b expected", name, id,
               beats[i].user.flags, expected.octant);
    end
  end
  foreach (key_sent[i])
    if (context_mask[int'(key_sent[i].user.ctx)] && !seen.exists(int'(key_sent[i].user.ray_id)))
      $fatal(1, "%s: ray ID 0x%04h of context %0d never left", name, key_sent[i].user.ray_id,
             key_sent[i].user.ctx);
endtask

// The output since the log was cleared is exactly the rays sent, as one sorted batch
task automatic check_batch_order(input string name);
  int order[$];
  sorted_order(key_sent, order);
  if (key_beats.size() != key_sent.size())
    $fatal(1, "%s: %0d rays left, %0d were sent", name, key_beats.size(), key_sent.size());
  foreach (order[n])
    if (key_beats[n].user.ray_id !== key_sent[order[n]].user.ray_id)
      $fatal(1, "%s: output ray %0d has ID 0x%04h, key order gives ID 0x%04h (key 0x%09h)",
             name, n, key_beats[n].user.ray_id, key_sent[order[n]].user.ray_id,
             expected_key[int'(key_sent[order[n]].user.ray_id)]);
endtask

// Records 0 to count - 1 at base hold the rays in key order
task automatic check_record_order(input string name, input logic [31:0] base,
                                  input payload_t rays[$]);
  int order[$];
  sorted_order(rays, order);
  foreach (order[n]) begin
    payload_t record;
    record = read_record(base, n);
    if (record !== rays[order[n]])
      $fatal(1, "%s: record %0d holds ray ID 0x%04h, key order gives ID 0x%04h (key 0x%09h)",
             name, n, record.user.ray_id, rays[order[n]].user.ray_id,
             expected_key[int'(rays[order[n]].user.ray_id)]);
  end
endtask

task automatic expect_key_register(input string name, input int c, input logic [31:0] expected);
  logic [31:0] value;
  reg_read(ctx_reg(c, REG_CTX_KEY), value);
  if (value !== expected)
    $fatal(1, "%s: CTX_KEY of context %0d reads 0x%08h, expected 0x%08h", name, c, value,
           expected);
endtask

task automatic expect_occupied(input string name, input int c, input string moment);
  logic [31:0] value;
  reg_read(ctx_reg(c, REG_CTX_OCC), value);
  if (value[11:0] == 0) $fatal(1, "%s: context %0d holds no slot %s", name, c, moment);
endtask

// Waits until the output is stalled with rays of context c still in the sort
task automatic wait_held_behind(input string name, input int c);
  longint start;
  start = cycle;
  while (!(pkt_tvalid === 1'b1 && u_dut.occupancy[c] != 0 && u_dut.sorted_valid === 1'b1)) begin
    @(negedge clk);
    if (cycle - start > 20_000)
      $fatal(1, "%s: the output never stalled with rays of context %0d inside", name, c);
  end
  repeat (50) @(posedge clk);
endtask

task automatic disable_all();
  for (int c = 0; c < N_CTX; c++) command(OP_DISABLE, c);
  repeat (8) @(posedge clk);
endtask

// Corner directions at every DIR_BITS, through the whole block. Each round is one batch of all
// four contexts, closed by a flush.
task automatic test_dirkey_corners();
  string name;
  int bits_of[2][N_CTX] = '{'{1, 2, 3, 4}, '{5, 0, 5, 2}};
  logic [31:0] nans[3] = '{32'h7FC0_0000, 32'hFF80_0001, 32'h7FFF_FFFF};
  name = "dirkey_corners";
  start_test(200_000);
  key_log_on = 1;
  for (int round = 0; round < 2; round++) begin
    int count;
    clear_key_log();
    if (round != 0) disable_all();
    for (int c = 0; c < N_CTX; c++) begin
      int bits;
      bits = bits_of[round][c];
      configure_keys(c, bits == 0 ? KEY_ORIGIN : KEY_DIRECTION, bits == 0 ? 3 : bits,
                     round + c % 3, -int'($urandom_range(0, 400)), -int'($urandom_range(0, 400)),
                     -int'($urandom_range(0, 400)));
      enable(c);
    end

    count = 0;
    for (int c = 0; c < N_CTX; c++) begin
      logic [95:0] list[$];
      corner_directions(key_grid[c].dir_bits, list);
      for (int copy = 0; copy < 2; copy++) begin
        foreach (list[i]) send_direction(c, list[i]);
        count += list.size();
      end

      // NaN in a direction, an origin and tmax
      for (int i = 0; i < 3; i++) begin
        payload_t ray;
        ray = make_ray(c);
        ray.data[32*(i == 0 ? LANE_DIR_Y : i == 1 ? LANE_ORIGIN_Z : LANE_TMAX)+:32] = nans[i];
        send_keyed(ray);
        count++;
      end
    end
    if (count > BATCH_MAX) $fatal(1, "%s: %0d rays do not fit one batch", name, count);
    u_source.wait_idle();
    u_scoreboard.predicted_sizes.push_back(count);
    u_scoreboard.predicted_causes.push_back(CLOSE_MARKER);
    command(OP_FLUSH, 0);
    drain();
    check_batch_order(name);
    check_output_keys(name, 4'hF);
  end
  key_log_on = 0;
endtask

// One batch with two origin-mode and two direction-mode contexts, equal keys in both modes,
// and PREFIX 2 + 2b for the direction contexts of b = 3
task automatic test_dirkey_mixed_batch();
  string name;
  int count = 900;
  int start_beat;
  name = "dirkey_mixed_batch";
  start_test(100_000);
  key_log_on = 1;
  clear_key_log();
  configure_keys(0, KEY_ORIGIN, 3, 1, -300, -300, -300);
  configure_keys(1, KEY_DIRECTION, 3, 2, -100, -50, 0);
  configure_keys(2, KEY_ORIGIN, 5, 0, -700, -700, -700);
  configure_keys(3, KEY_DIRECTION, 3, 0, 0, 0, 0);
  for (int c = 0; c < N_CTX; c++) enable(c);
  reg_write(REG_PREFIX, 8);

  send_key_mix(count, 4'hF);
  u_source.wait_idle();
  u_scoreboard.predicted_sizes.push_back(count);
  u_scoreboard.predicted_causes.push_back(CLOSE_MARKER);
  command(OP_FLUSH, 0);
  drain();
  check_batch_order(name);
  check_output_keys(name, 4'hF);

  // A packet of a direction context stays in one face and direction bin
  start_beat = 0;
  foreach (key_beats[i]) begin
    if (key_grid[key_takes[i].ctx].mode == KEY_DIRECTION &&
        key_takes[i].morton[29:22] != key_takes[start_beat].morton[29:22])
      $fatal(1, "%s: output ray %0d (key 0x%09h) shares a packet with ray %0d (key 0x%09h)",
             name, i, key_takes[i], start_beat, key_takes[start_beat]);
    if (key_beat_last[i]) start_beat = i + 1;
  end
  reg_write(REG_PREFIX, 0);
  key_log_on = 0;
endtask

// Rounds of random traffic, each with both key modes across the contexts and random DIR_BITS,
// reconfigured between rounds while every context is disabled and empty
task automatic test_dirkey_random();
  string name;
  int equal_keys[2];
  name = "dirkey_random";
  start_test(300_000);
  key_log_on = 1;
  for (int round = 0; round < 4; round++) begin
    clear_key_log();
    if (round != 0) disable_all();
    for (int c = 0; c < N_CTX; c++) begin
      key_mode_e mode;
      mode = key_mode_e'($urandom % 2);
      if (c == round % N_CTX) mode = KEY_DIRECTION;
      if (c == (round + 1) % N_CTX) mode = KEY_ORIGIN;
      random_keys(c, mode);
      enable(c);
    end

    case (round)
      1: begin
        u_scoreboard.bound_check = 0;
        u_sink.set_random(60);
        u_source.gap_percent = 20;
      end
      2: reg_write(REG_PREFIX, 2 + 2 * key_grid[round%N_CTX].dir_bits);
      3: reg_write(REG_PREFIX, $urandom_range(1, 12));
      default: ;
    endcase
    send_key_mix(3000, 4'hF);
    equal_keys = '{0, 0};
    foreach (key_sent[n]) begin
      int c;
      c = int'(key_sent[n].user.ctx);
      for (int m = n - 1; m >= 0 && m >= n - RECENT_RAYS; m--)
        if (int'(key_sent[m].user.ctx) == c &&
            expected_key[int'(key_sent[m].user.ray_id)] == expected_key[int'(key_sent[n].user.ray_id)]) begin
          equal_keys[key_grid[c].mode == KEY_DIRECTION]++;
          break;
        end
    end
    $display("%s: round %0d, rays with the key of a ray of their context at most %0d rays before: origin=%0d direction=%0d",
             name, round, RECENT_RAYS, equal_keys[0], equal_keys[1]);
    if (equal_keys[0] == 0 || equal_keys[1] == 0)
      $fatal(1, "%s: round %0d sent no close pair of equal keys in %s mode", name, round,
             equal_keys[0] == 0 ? "origin" : "direction");
    flush_and_drain(200_000);
    check_output_keys(name, 4'hF);
    u_sink.set_always();
    u_source.gap_percent = 0;
    u_scoreboard.bound_check = 1;
    reg_write(REG_PREFIX, 0);
  end
  key_log_on = 0;
endtask

// CTX_KEY writes: legal values and strobes while idle, refused while ACTIVE, ABORTING, SAVING
// and while a DISABLED context still holds slots, accepted again once the context is empty.
// A refused write changes neither the register nor the keys of later rays.
task automatic test_dirkey_write_rules();
  string name;
  payload_t saved[$];
  bit error;
  logic [31:0] area = 32'h0003_0000;
  name = "dirkey_write_rules";
  start_test(200_000);
  key_log_on = 1;

  // Reset value, DIR_BITS range, unused bits and byte strobes on an idle context
  for (int c = 0; c < N_CTX; c++) expect_key_register(name, c, 32'h30);
  reg_write(ctx_reg(0, REG_CTX_KEY), 32'h01, 1);
  reg_write(ctx_reg(0, REG_CTX_KEY), 32'h61, 1);
  reg_write(ctx_reg(0, REG_CTX_KEY), 32'h70, 1);
  expect_key_register(name, 0, 32'h30);
  reg_write(ctx_reg(0, REG_CTX_KEY), 32'h11);
  expect_key_register(name, 0, 32'h11);
  reg_write(ctx_reg(0, REG_CTX_KEY), 32'hFFFF_FFD1);
  expect_key_register(name, 0, 32'h51);
  reg_write(ctx_reg(0, REG_CTX_KEY), 32'h0000_0020, 0, 4'b1110);
  expect_key_register(name, 0, 32'h51);
  reg_write(ctx_reg(0, REG_CTX_KEY), 32'hFFFF_FF20, 0, 4'b0001);
  expect_key_register(name, 0, 32'h20);
  reg_write(ctx_reg(0, REG_CTX_KEY), 32'h0000_0001, 1, 4'b0001);
  expect_key_register(name, 0, 32'h20);

  // ACTIVE: refused, also with no byte of the fields strobed, and later rays keep the mode.
  // Context 3 is idle and takes its write while context 0 holds slots.
  configure_keys(0, KEY_DIRECTION, 3, 1, -300, -300, -300);
  configure_keys(1, KEY_DIRECTION, 2, 0, -200, 0, -200);
  configure_keys(2, KEY_DIRECTION, 5, 2, 0, 0, 0);
  configure_keys(3, KEY_ORIGIN, 3, 0, -500, -500, -500);
  enable(0);
  reg_write(ctx_reg(0, REG_CTX_KEY), key_register(KEY_ORIGIN, 3), 1);
  reg_write(ctx_reg(0, REG_CTX_KEY), 32'h0000_0000, 1, 4'b0010);
  expect_key_register(name, 0, key_register(KEY_DIRECTION, 3));
  u_sink.set_never();
  clear_key_log();
  send_key_mix(200, 4'b0001);
  u_source.wait_idle();
  repeat (40) @(posedge clk);
  expect_occupied(name, 0, "before the write to context 3");
  configure_keys(3, KEY_DIRECTION, 4, 0, -500, -500, -500);
  reg_write(ctx_reg(0, REG_CTX_KEY), key_register(KEY_ORIGIN, 3), 1);
  u_sink.set_always();
  flush_and_drain(20_000);
  check_output_keys(name, 4'b0001);

  // ABORTING: context 1 sorts behind context 0, whose rays hold the stalled output
  enable(1);
  u_sink.set_never();
  clear_key_log();
  send_key_mix(300, 4'b0011);
  u_source.wait_idle();
  command(OP_FLUSH, 0);
  wait_held_behind(name, 1);
  command(OP_ABORT, 1);
  check_state(1, CTX_ABORTING);
  reg_write(ctx_reg(1, REG_CTX_KEY), key_register(KEY_ORIGIN, 3), 1);
  check_state(1, CTX_ABORTING);
  expect_key_register(name, 1, key_register(KEY_DIRECTION, 2));
  u_sink.set_always();
  wait_irq_bit(IRQ_ABORT_DONE_LSB + 1, 20_000);
  u_scoreboard.note_abort_done(1);
  drain(20_000);
  check_output_keys(name, 4'b0001);
  configure_keys(1, KEY_ORIGIN, 3, 0, -200, 0, -200);

  // SAVING: the save writer gets no AWREADY, so the save cannot end
  memory_setup(2, 10, 100, 0);
  u_memory.aw_ready_percent = 0;
  enable(2);
  clear_key_log();
  for (int i = 0; i < 60; i++) send_direction(2, {random_float(), random_float(), random_float()});
  u_source.wait_idle();
  repeat (40) @(posedge clk);
  start_save(2, area);
  repeat (200) @(posedge clk);
  check_state(2, CTX_SAVING);
  reg_write(ctx_reg(2, REG_CTX_KEY), key_register(KEY_ORIGIN, 3), 1);
  check_state(2, CTX_SAVING);
  expect_key_register(name, 2, key_register(KEY_DIRECTION, 5));
  u_memory.aw_ready_percent = 100;
  wait_save_end(2, 20_000, error);
  if (error) $fatal(1, "%s: SAVE_ERROR with a memory that answers OKAY", name);
  u_apb.read_check(REG_SAVE_RECORDS, 60);
  check_record_order(name, area, key_sent);
  check_state(2, CTX_DISABLED);
  configure_keys(2, KEY_DIRECTION, 1, 0, 0, 0, 0);

  // DISABLED with slots: context 3 sorts behind context 0 and is disabled there
  enable(3);
  u_sink.set_never();
  clear_key_log();
  send_key_mix(300, 4'b1001);
  u_source.wait_idle();
  command(OP_FLUSH, 0);
  wait_held_behind(name, 3);
  command(OP_DISABLE, 3);
  check_state(3, CTX_DISABLED);
  expect_occupied(name, 3, "after the DISABLE");
  reg_write(ctx_reg(3, REG_CTX_KEY), key_register(KEY_ORIGIN, 3), 1);
  expect_occupied(name, 3, "after the refused write");
  expect_key_register(name, 3, key_register(KEY_DIRECTION, 4));
  u_sink.set_always();
  drain(20_000);
  check_output_keys(name, 4'b0001);

  // Empty again: accepted, and the next rays of every context take their new modes
  u_apb.read_check(ctx_reg(3, REG_CTX_OCC), 0, 32'hFFF);
  configure_keys(3, KEY_ORIGIN, 2, 0, -500, -500, -500);
  command(OP_DISABLE, 0);
  repeat (8) @(posedge clk);
  configure_keys(0, KEY_ORIGIN, 5, 1, -300, -300, -300);
  for (int c = 0; c < N_CTX; c++) enable(c);
  clear_key_log();
  send_key_mix(400, 4'hF);
  flush_and_drain(20_000);
  check_batch_order(name);
  check_output_keys(name, 4'hF);
  key_log_on = 0;
endtask

// A direction-mode context saved and restored into an origin-mode context, and the reverse.
// Records are written in the saved context's key order, and restored rays take the keys of
// their new context.
task automatic test_dirkey_save_restore();
  string name;
  payload_t sent[$];
  logic [31:0] area_direction = 32'h0004_0000;
  logic [31:0] area_origin = 32'h0005_0FC0;
  bit error;
  name = "dirkey_save_restore";
  start_test(150_000);
  key_log_on = 1;
  memory_setup(2, 20, 80, 10);
  configure_keys(1, KEY_DIRECTION, 2, 1, -300, -300, -300);
  configure_keys(2, KEY_ORIGIN, 3, 2, 0, -100, -200);
  enable(1);
  enable(2);

  // Direction mode out, origin mode back in
  clear_key_log();
  send_key_mix(70, 4'b0010);
  u_source.wait_idle();
  repeat (40) @(posedge clk);
  sent = key_sent;
  start_save(1, area_direction);
  wait_save_end(1, 20_000, error);
  if (error) $fatal(1, "%s: SAVE_ERROR with a memory that answers OKAY", name);
  u_apb.read_check(REG_SAVE_RECORDS, 70);
  check_state(1, CTX_DISABLED);
  check_record_order(name, area_direction, sent);
  if (key_beats.size() != 0) $fatal(1, "%s: %0d rays of the saved context left", name,
                                    key_beats.size());

  clear_key_log();
  foreach (sent[n]) begin
    payload_t ray;
    ray = read_record(area_direction, n);
    ray.user.ctx = 2;
    expect_key(ray, 2);
    key_sent.push_back(ray);
  end
  start_restore(2, area_direction, 70);
  wait_restore_end(20_000, error);
  if (error) $fatal(1, "%s: RESTORE_ERROR with a memory that answers OKAY", name);
  u_scoreboard.predicted_sizes.push_back(70);
  u_scoreboard.predicted_causes.push_back(CLOSE_MARKER);
  command(OP_FLUSH, 0);
  drain(20_000);
  check_batch_order(name);
  check_output_keys(name, 4'b0100);

  // Origin mode out, direction mode back in
  clear_key_log();
  send_key_mix(50, 4'b0100);
  u_source.wait_idle();
  repeat (40) @(posedge clk);
  sent = key_sent;
  start_save(2, area_origin);
  wait_save_end(2, 20_000, error);
  if (error) $fatal(1, "%s: SAVE_ERROR with a memory that answers OKAY", name);
  u_apb.read_check(REG_SAVE_RECORDS, 50);
  check_record_order(name, area_origin, sent);

  enable(1);
  clear_key_log();
  foreach (sent[n]) begin
    payload_t ray;
    ray = read_record(area_origin, n);
    ray.user.ctx = 1;
    expect_key(ray, 1);
    key_sent.push_back(ray);
  end
  start_restore(1, area_origin, 50);
  wait_restore_end(20_000, error);
  if (error) $fatal(1, "%s: RESTORE_ERROR with a memory that answers OKAY", name);
  u_scoreboard.predicted_sizes.push_back(50);
  u_scoreboard.predicted_causes.push_back(CLOSE_MARKER);
  command(OP_FLUSH, 0);
  drain(20_000);
  check_batch_order(name);
  check_output_keys(name, 4'b0010);
  key_log_on = 0;
endtask

// Functions called from many places, compiled once
class dirkey_functions;
  static function void clear_key_log();
    key_takes.delete();
    key_beats.delete();
    key_beat_last.delete();
    key_sent.delete();
  endfunction

  static function logic [31:0] key_register(input key_mode_e mode, input int unsigned bits);
    return (32'(bits) << 4) | 32'(mode);
  endfunction

  // Exact float mantissa * 2^scale, for a mantissa of at most 24 bits and a normal result
  static function logic [31:0] exact_float(input longint unsigned mantissa, input int scale);
    int msb;
    msb = -1;
    for (int i = 0; i < 64; i++) if (mantissa[i]) msb = i;
    if (msb < 0 || msb > 23 || msb + scale + 127 < 1 || msb + scale + 127 > 254)
      $fatal(1, "testbench: %0d * 2^%0d is not a normal float", mantissa, scale);
    return {1'b0, 8'(msb + scale + 127), 23'(mantissa << (23 - msb))};
  endfunction

  static function logic [95:0] direction(input logic [31:0] x, input logic [31:0] y,
                                         input logic [31:0] z);
    return {z, y, x};
  endfunction

  // Directions at the edges of the face and bin rules for DIR_BITS bits
  static function void corner_directions(input int unsigned bits, output logic [95:0] list[$]);
    logic [31:0] edge_power, minor, below;
    int unsigned top;
    int steps[$];
    list.delete();
    top = (1 << bits) - 1;

    // Worked examples of the specification
    foreach (DIRECTION_EXAMPLES[i])
      list.push_back(direction(DIRECTION_EXAMPLES[i][0], DIRECTION_EXAMPLES[i][1],
                               DIRECTION_EXAMPLES[i][2]));

    // Each face with both signs
    list.push_back(direction(32'hC000_0000, 32'h3F00_0000, 32'h3FC0_0000));
    list.push_back(direction(32'h3E80_0000, 32'h4080_0000, 32'hC040_0000));
    list.push_back(direction(32'hBF80_0000, 32'h3F80_0000, 32'hBFC0_0000));
    list.push_back(direction(32'h4040_0000, 32'hC120_0000, 32'h4110_0000));
    list.push_back(direction(32'h3DCC_CCCD, 32'hBE4C_CCCD, 32'h3F7F_FFFF));

    // Ties: x with y, y with z, x with z, all three, and a tie below the major
    list.push_back(direction(32'h3F00_0000, 32'h4000_0000, 32'hC000_0000));
    list.push_back(direction(32'hC000_0000, 32'h3F00_0000, 32'h4000_0000));
    list.push_back(direction(FLOAT_ONE, FLOAT_ONE, FLOAT_ONE));
    list.push_back(direction(FLOAT_ONE | FLOAT_SIGN, FLOAT_ONE | FLOAT_SIGN, FLOAT_ONE | FLOAT_SIGN));
    list.push_back(direction(32'h4040_0000, 32'hC040_0000, FLOAT_ZERO));
    list.push_back(direction(FLOAT_ZERO, 32'h4040_0000, 32'h4040_0000));
    list.push_back(direction(32'h3F00_0000, 32'h4000_0000, 32'h3F00_0000));

    // Bin edges at b and between them at b + 1: each exact, then one ulp below
    steps = '{0, 1, 1 << (bits - 1), top};
    foreach (steps[i]) begin
      int k;
      k = steps[i];
      if (k != 0) begin
        minor = exact_float(k, -int'(bits));
        below = minor - 1;
        list.push_back(direction(FLOAT_ONE, minor, below));
        list.push_back(direction(minor | FLOAT_SIGN, FLOAT_ONE | FLOAT_SIGN, below));
        list.push_back(direction(below, minor, FLOAT_ONE));
        minor = exact_float(3 * k, -int'(bits));
        list.push_back(direction(32'h4040_0000, minor, minor - 1));
      end
      minor = exact_float(2 * k + 1, -int'(bits) - 1);
      below = minor - 1;
      list.push_back(direction(FLOAT_ONE, minor, below));
      list.push_back(direction(below | FLOAT_SIGN, minor, FLOAT_ONE | FLOAT_SIGN));
    end

    // Denormal majors and minors
    list.push_back(direction(32'h0000_0003, 32'h0000_0001, 32'h0000_0002));
    list.push_back(direction(32'h007F_FFFF, 32'h0000_0001, 32'h003F_FFFF));
    list.push_back(direction(FLOAT_MIN_NORMAL, 32'h007F_FFFF, 32'h0040_0000));
    list.push_back(direction(32'h0000_0005, 32'h8000_0005, 32'h0000_0004));
    list.push_back(direction(32'h8000_0001, FLOAT_ZERO, 32'h0000_0001));
    list.push_back(direction(FLOAT_ONE, 32'h0000_0001, 32'h807F_FFFF));
    list.push_back(direction(32'h0000_0040, 32'h0000_0040 >> bits, (32'h0000_0040 >> bits) - 1));

    // Zeros and infinities
    list.push_back(direction(FLOAT_INF, FLOAT_ONE, FLOAT_ONE));
    list.push_back(direction(FLOAT_NEG_INF, FLOAT_NEG_INF, FLOAT_NEG_INF));
    list.push_back(direction(FLOAT_INF, FLOAT_INF, FLOAT_INF));
    list.push_back(direction(FLOAT_ZERO, FLOAT_INF, FLOAT_NEG_ZERO));
    list.push_back(direction(FLOAT_ONE, FLOAT_NEG_ZERO, FLOAT_ZERO));
    list.push_back(direction(FLOAT_ZERO, FLOAT_NEG_ZERO, FLOAT_NEG_INF));
    list.push_back(direction(FLOAT_MAX, FLOAT_INF, FLOAT_NEG_ZERO));
    list.push_back(direction(FLOAT_NEG_ZERO, FLOAT_NEG_ZERO, FLOAT_NEG_ZERO));
    list.push_back(direction(FLOAT_NEG_ZERO, FLOAT_ZERO, FLOAT_NEG_ZERO));

    // Infinite majors with minors of 2^(128-b) and their neighbours, where 2^b times the
    // minor is no longer a float
    edge_power = {1'b0, 8'(255 - bits), 23'd0};
    list.push_back(direction(FLOAT_INF, edge_power, edge_power - 1));
    list.push_back(direction(edge_power | FLOAT_SIGN, FLOAT_NEG_INF, edge_power + 1));
    list.push_back(direction(edge_power, FLOAT_MAX, FLOAT_INF));
    list.push_back(direction(FLOAT_INF, FLOAT_MAX, edge_power - 32'h0080_0000));

    // FLT_MAX majors. 2^b times the float below 2^(128-b) is FLT_MAX exactly, so it gives bin 1.
    list.push_back(direction(FLOAT_MAX, FLOAT_MAX, FLOAT_ONE));
    list.push_back(direction(FLOAT_MAX | FLOAT_SIGN, 32'h7EFF_FFFF, 32'h0000_0001));
    list.push_back(direction(FLOAT_MAX, edge_power, edge_power - 1));
    list.push_back(direction(edge_power - 1, FLOAT_MAX, edge_power | FLOAT_SIGN));
    list.push_back(direction(FLOAT_MAX, {1'b0, 8'(254 - bits), 23'h7F_FFFF},
                             {1'b0, 8'(254 - bits), 23'h7F_FFFE}));
  endfunction

  static function void expect_key(input payload_t ray, input int c);
    payload_t keyed;
    keyed = ray;
    keyed.user.ctx = CTX_W'(c);
    expected_key[int'(ray.user.ray_id)] = key_of(keyed, key_grid[c]);
  endfunction

  // Order of rays after a stable sort by expected key
  static function void sorted_order(input payload_t rays[$], output int order[$]);
    order.delete();
    foreach (rays[i]) order.push_back(i);
    order.sort() with (longint'(expected_key[int'(rays[item].user.ray_id)]) * 64'd65536 +
                       longint'(item));
  endfunction
endclass

function automatic void clear_key_log();
  dirkey_functions::clear_key_log();
endfunction

function automatic logic [31:0] key_register(input key_mode_e mode, input int unsigned bits);
  return dirkey_functions::key_register(mode, bits);
endfunction

function automatic logic [31:0] exact_float(input longint unsigned mantissa, input int scale);
  return dirkey_functions::exact_float(mantissa, scale);
endfunction

function automatic logic [95:0] direction(input logic [31:0] x, input logic [31:0] y,
                                          input logic [31:0] z);
  return dirkey_functions::direction(x, y, z);
endfunction

function automatic void corner_directions(input int unsigned bits, output logic [95:0] list[$]);
  dirkey_functions::corner_directions(bits, list);
endfunction

function automatic void expect_key(input payload_t ray, input int c);
  dirkey_functions::expect_key(ray, c);
endfunction

function automatic void sorted_order(input payload_t rays[$], output int order[$]);
  dirkey_functions::sorted_order(rays, order);
endfunction
