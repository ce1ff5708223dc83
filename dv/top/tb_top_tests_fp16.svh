// Top-level tests of the FP16 payload build, and of dispatch behind a running save

localparam logic [31:0] FP16_ID_VALUE = 32'h4154_0105;

// Singles and their binary16 values from NumPy's float16 conversion, then three NaNs, whose
// quieting NumPy does not follow
localparam int FP16_PAIR_COUNT = 68;
localparam logic [47:0] FP16_PAIRS[FP16_PAIR_COUNT] = '{
    48'h3F80_0000_3C00, 48'h3F80_1000_3C00, 48'h3F80_3000_3C02, 48'h3F80_1001_3C01,
    48'h3F80_0FFF_3C00, 48'h3F80_2FFF_3C01, 48'h3FFF_FFFF_4000, 48'h477F_E000_7BFF,
    48'h477F_EFFF_7BFF, 48'h477F_F000_7C00, 48'h477F_F001_7C00, 48'hC77F_F000_FC00,
    48'h387F_F000_0400, 48'h387F_E000_0400, 48'h387F_DFFF_03FF, 48'h387F_C000_03FF,
    48'h3880_0000_0400, 48'h3800_0000_0200, 48'h3380_0000_0001, 48'h3300_0000_0000,
    48'h3300_0001_0001, 48'h32FF_FFFF_0000, 48'h33C0_0000_0002, 48'h3420_0000_0002,
    48'h3440_0000_0003, 48'h0040_0000_0000, 48'h8000_0001_8000, 48'h8000_0000_8000,
    48'hFF80_0000_FC00, 48'h7F7F_FFFF_7C00, 48'h42C8_0F5C_5640, 48'h42C8_0FDF_5640,
    48'h447A_0CCD_63D0, 48'hC2C7_F0A4_D640, 48'h3E99_999A_34CD, 48'h4788_B800_7C00,
    48'hB300_0001_8001, 48'hB2FF_FFFF_8000, 48'h33F9_53A6_0002, 48'h33B2_8993_0001,
    48'hB386_2E3F_8001, 48'h3469_1F84_0004, 48'hB40C_0C74_8002, 48'h344A_98CC_0003,
    48'h3774_712E_00F4, 48'hB71B_7B3A_809B, 48'h370B_0051_008B, 48'h3835_86AA_02D6,
    48'h381E_CE0B_027B, 48'h3846_88B7_031A, 48'h3887_90EE_043D, 48'hB8C8_60C9_8643,
    48'h38F9_4608_07CA, 48'h3C50_B859_2286, 48'hBC4A_9FA4_A255, 48'hBC07_EB18_A03F,
    48'hBFCA_F305_BE58, 48'h3F86_58F1_3C33, 48'hBF9C_4C68_BCE2, 48'h4347_40CB_5A3A,
    48'hC311_0BDF_D888, 48'h4335_A659_59AD, 48'h4745_3531_7A2A, 48'h4749_13B3_7A49,
    48'h4747_B682_7A3E, 48'h7F80_0001_7E00, 48'hFFC0_0000_FE00, 48'h7FBF_E000_7FFF
};

// Binary16 values and their widenings
localparam logic [47:0] FP16_WIDENINGS[10] = '{
    48'h0001_3380_0000, 48'h0002_3400_0000, 48'h03FF_387F_C000, 48'h0400_3880_0000,
    48'h7BFF_477F_E000, 48'h7C00_7F80_0000, 48'hFC00_FF80_0000, 48'h8000_8000_0000,
    48'h7E00_7FC0_0000, 48'h7FFF_7FFF_E000
};

// Rounding and widening

function automatic void fp16_selftest();
  foreach (FP16_PAIRS[i])
    if (fp16_half_of(FP16_PAIRS[i][47:16]) !== FP16_PAIRS[i][15:0])
      $fatal(1, "fp16 model: 0x%08h rounds to 0x%04h, expected 0x%04h", FP16_PAIRS[i][47:16],
             fp16_half_of(FP16_PAIRS[i][47:16]), FP16_PAIRS[i][15:0]);
  foreach (FP16_WIDENINGS[i])
    if (fp16_single_of(FP16_WIDENINGS[i][47:32]) !== FP16_WIDENINGS[i][31:0])
      $fatal(1, "fp16 model: 0x%04h widens to 0x%08h, expected 0x%08h", FP16_WIDENINGS[i][47:32],
             fp16_single_of(FP16_WIDENINGS[i][47:32]), FP16_WIDENINGS[i][31:0]);

  // Every binary16 value comes back from its widening, a NaN with its quiet bit set
  for (int value = 0; value < 65536; value++) begin
    logic [15:0] half, expected;
    half = 16'(value);
    expected = half[14:10] == 5'h1F && half[9:0] != 0 ? half | 16'h0200 : half;
    if (fp16_half_of(fp16_single_of(half)) !== expected)
      $fatal(1, "fp16 model: 0x%04h widens to 0x%08h, which rounds to 0x%04h", half,
             fp16_single_of(half), fp16_half_of(fp16_single_of(half)));
  end
endfunction

// Grids, treelet table and key pipeline watch

grid_t fp16_grid[N_CTX];
treelet_table_t fp16_table;

// While the watch is on, every ray handed to keygen must be the next accepted stream ray,
// rounded, and must leave keygen with the key of the rounded ray
bit fp16_watch_on = 0;
int fp16_watch_next;
int fp16_keys_checked;
key_t fp16_slot_key[int];
int fp16_slot_id[int];
longint fp16_slot_entry[int];
key_t fp16_key_seen[int];
longint fp16_bypass_gaps[$];
bit fp16_bypass_sorted[$];

function automatic void fp16_key_entry(input kg_in_t item);
  payload_t ray;
  logic [31:0] seen[6];
  if (fp16_watch_next >= u_source.accepted.size())
    $fatal(1, "fp16 watch: keygen takes a ray at cycle %0d, but no accepted ray is left", cycle);
  ray = fp16_ray(u_source.accepted[fp16_watch_next]);
  fp16_watch_next++;
  seen = '{item.origin_x, item.origin_y, item.origin_z, item.dir_x, item.dir_y, item.dir_z};
  if (item.ctx != ray.user.ctx || item.nan != ray_has_nan(ray.data))
    $fatal(1, "fp16 watch: keygen takes context %0d NaN %0d at cycle %0d, ray ID 0x%04h has context %0d NaN %0d",
           item.ctx, item.nan, cycle, ray.user.ray_id, ray.user.ctx, ray_has_nan(ray.data));
  for (int i = 0; i < 6; i++)
    if (seen[i] !== ray.data[32*i+:32])
      $fatal(1, "fp16 watch: keygen takes lane %0d of ray ID 0x%04h as 0x%08h at cycle %0d, the rounded ray holds 0x%08h (input 0x%08h)",
             i, ray.user.ray_id, seen[i], cycle, ray.data[32*i+:32],
             u_source.accepted[fp16_watch_next-1].data[32*i+:32]);
  fp16_slot_key[int'(item.slot)] = fp16_key(ray);
  fp16_slot_id[int'(item.slot)] = int'(ray.user.ray_id);
  fp16_slot_entry[int'(item.slot)] = cycle;
endfunction

function automatic void fp16_key_exit(input kg_out_t item);
  int slot;
  slot = int'(item.pair.slot);
  if (!fp16_slot_key.exists(slot))
    $fatal(1, "fp16 watch: keygen gives slot %0d a key at cycle %0d, but no ray entered with it",
           slot, cycle);
  if (item.pair.key !== fp16_slot_key[slot])
    $fatal(1, "fp16 watch: ray ID 0x%04h leaves keygen with key 0x%09h, the rounded ray has 0x%09h",
           fp16_slot_id[slot], item.pair.key, fp16_slot_key[slot]);
  fp16_key_seen[fp16_slot_id[slot]] = item.pair.key;
  fp16_slot_key.delete(slot);
  fp16_keys_checked++;
endfunction

initial begin
  forever begin
    @(negedge clk);
    if (rst_n !== 1'b1 || !fp16_watch_on) continue;
    if (u_dut.kg_in_valid === 1'b1 && u_dut.kg_in_ready === 1'b1 && !u_dut.kg_in_data.marker)
      fp16_key_entry(u_dut.kg_in_data);
    if (u_dut.kg_out_valid === 1'b1 && u_dut.kg_out_ready === 1'b1 && !u_dut.kg_out_data.marker)
      fp16_key_exit(u_dut.kg_out_data);
    if (u_dut.byp_valid === 1'b1 && u_dut.byp_ready === 1'b1 &&
        fp16_slot_entry.exists(int'(u_dut.byp_data.slot))) begin
      fp16_bypass_gaps.push_back(cycle - fp16_slot_entry[int'(u_dut.byp_data.slot)]);
      fp16_bypass_sorted.push_back(u_dut.sorted_valid === 1'b1);
    end
  end
end

task automatic fp16_watch_start();
  fp16_watch_next = u_source.accepted.size();
  fp16_keys_checked = 0;
  fp16_slot_key.delete();
  fp16_slot_id.delete();
  fp16_slot_entry.delete();
  fp16_key_seen.delete();
  fp16_bypass_gaps.delete();
  fp16_bypass_sorted.delete();
  fp16_watch_on = 1;
endtask

task automatic fp16_watch_stop(input string name, input int expected);
  fp16_watch_on = 0;
  if (fp16_keys_checked != expected || fp16_watch_next != u_source.accepted.size())
    $fatal(1, "%s: keygen handled %0d rays and %0d of %0d accepted, expected %0d", name,
           fp16_keys_checked, fp16_watch_next, u_source.accepted.size(), expected);
endtask

task automatic fp16_start(input longint limit);
  start_test(limit);
  fp16_selftest();
  fp16_watch_on = 0;
  fp16_table = treelet_table_reset();
  for (int c = 0; c < N_CTX; c++) begin
    fp16_grid[c].exponent = 0;
    fp16_grid[c].base = '{0, 0, 0};
    fp16_grid[c].mode = KEY_ORIGIN;
    fp16_grid[c].dir_bits = DIR_BITS_RESET;
  end
endtask

// Grid and key mode of a disabled, empty context
task automatic fp16_configure(input int c, input key_mode_e mode, input int bits,
                              input int exponent, input int base_x, input int base_y,
                              input int base_z, input bit bypass = 0);
  logic [31:0] key_word;
  key_word = (32'(bits) << 4) | 32'(mode);
  configure_context(c, exponent, base_x, base_y, base_z, bypass);
  reg_write(ctx_reg(c, REG_CTX_KEY), key_word);
  u_apb.read_check(ctx_reg(c, REG_CTX_KEY), key_word);
  fp16_grid[c].exponent = EXP_W'(exponent);
  fp16_grid[c].base = '{BASE_W'(base_x), BASE_W'(base_y), BASE_W'(base_z)};
  fp16_grid[c].mode = mode;
  fp16_grid[c].dir_bits = bits;
endtask

// Stimulus

function automatic payload_t fp16_lanes_ray(input int c, input logic [31:0] lanes[N_LANES]);
  payload_t ray;
  ray = make_ray(c);
  for (int i = 0; i < N_LANES; i++) ray.data[32*i+:32] = lanes[i];
  return ray;
endfunction

// Rounding corners beyond the tie patterns
localparam logic [31:0] FP16_SPECIAL_FLOATS[38] = '{
    32'h3F80_1000, 32'h3F80_3000, 32'h3F80_0FFF, 32'h3F80_1001, 32'h3F80_2FFF, 32'h3F80_2000,
    32'h3FFF_FFFF, 32'h477F_E000, 32'h477F_EFFF, 32'h477F_F000, 32'h477F_F001, 32'h477F_FFFF,
    32'h4780_0000, 32'h4E6E_6B28, 32'h7F7F_FFFF, 32'h3380_0000, 32'h337F_FFFF, 32'h3380_0001,
    32'h3300_0000, 32'h32FF_FFFF, 32'h3300_0001, 32'h33C0_0000, 32'h3420_0000, 32'h3440_0000,
    32'h3880_0000, 32'h387F_C000, 32'h387F_E000, 32'h387F_DFFF, 32'h387F_E001, 32'h387F_F000,
    32'h3800_0000, 32'h0000_0001, 32'h007F_FFFF, 32'h0040_0000, 32'h0000_0000, 32'h7F80_0000,
    32'h42C8_0F5C, 32'h42C8_0FDF
};

// Output checks

// Every ray of rays (as it entered, with its output context) leaves once from beat
// beat_first on, as the rounded ray with its ID, context, flags [3:0], NaN flag and octant.
// With ordered set, the rays leave as one sorted batch: by the key of the rounded ray, equal
// keys in the order given.
task automatic fp16_check_output(input string name, input payload_t rays[$], input int beat_first,
                                 input bit ordered);
  payload_t expected[$];
  longint rank[$];
  int order[$];
  int index[int];
  bit seen[int];
  int position;
  foreach (rays[i]) begin
    expected.push_back(fp16_ray(rays[i]));
    rank.push_back(longint'(fp16_key(expected[i])) * 64'd65536 + longint'(i));
    order.push_back(i);
    if (index.exists(int'(rays[i].user.ray_id)))
      $fatal(1, "%s: testbench sent ray ID 0x%04h twice", name, rays[i].user.ray_id);
    index[int'(rays[i].user.ray_id)] = i;
  end
  order.sort() with (rank[item]);

  position = 0;
  for (int n = beat_first; n < u_sink.received.size(); n++) begin
    payload_t beat, want;
    key_t key;
    int id;
    beat = u_sink.received[n];
    id = int'(beat.user.ray_id);
    if (!index.exists(id)) continue;
    want = expected[index[id]];
    key = fp16_key(want);
    if (seen.exists(id)) $fatal(1, "%s: ray ID 0x%04h left twice", name, id);
    seen[id] = 1;
    if (beat.data !== want.data)
      $fatal(1, "%s: ray ID 0x%04h left with TDATA 0x%h, the rounded ray is 0x%h (input 0x%h)",
             name, id, beat.data, want.data, rays[index[id]].data);
    if (beat.user.ctx !== want.user.ctx || beat.user.flags[3:0] !== want.user.flags[3:0])
      $fatal(1, "%s: ray ID 0x%04h left as context %0d flags %04b, expected context %0d flags %04b",
             name, id, beat.user.ctx, beat.user.flags[3:0], want.user.ctx, want.user.flags[3:0]);
    if (beat.user.flags[FLAG_NAN] !== ray_has_nan(want.data) || beat.user.flags[7:5] !== key.octant)
      $fatal(1, "%s: ray ID 0x%04h left with flags %08b, expected NaN %0d and octant %03b", name,
             id, beat.user.flags, ray_has_nan(want.data), key.octant);
    if (ordered && id != int'(rays[order[position]].user.ray_id))
      $fatal(1, "%s: output ray %0d is ID 0x%04h (key 0x%09h), the rounded keys put ID 0x%04h (key 0x%09h) there",
             name, position, id, key, rays[order[position]].user.ray_id,
             fp16_key(expected[order[position]]));
    position++;
  end
  if (position != rays.size())
    $fatal(1, "%s: %0d of %0d rays left", name, position, rays.size());
endtask

task automatic fp16_send_all(input payload_t rays[$]);
  if (rays.size() > 1000)
    $fatal(1, "testbench: %0d rays do not fit one batch of 1024", rays.size());
  foreach (rays[i]) u_source.push(rays[i]);
endtask

// Tests

task automatic fp16_test_registers();
  logic [31:0] config_value, value;
  payload_t rays[$];
  int beat_first;
  fp16_start(60_000);
  config_value = 32'(PAYLOAD_FP16);
  u_apb.read_check(REG_ID, FP16_ID_VALUE);
  u_apb.read_check(REG_CONFIG, config_value);

  // Refused writes leave CONFIG and the interrupt state alone
  reg_write(REG_CONFIG, ~config_value, 1);
  reg_write(REG_CONFIG, 32'h0, 1);
  reg_write(REG_CONFIG, 32'hFFFF_FFFF, 1, 4'b0001);
  reg_write(REG_CONFIG, 32'hFFFF_FFFE, 1, 4'b1110);
  u_apb.read_check(REG_CONFIG, config_value);
  u_apb.read_check(REG_IRQ_STATUS, 0);
  for (int offset = 1; offset < 4; offset++) u_apb.read(REG_CONFIG + offset, value, 1);
  u_apb.read_check(REG_RESTORE_RECORDS, 0);
  u_apb.read_check(REG_ID, FP16_ID_VALUE);

  // The same values with rays flowing
  for (int c = 0; c < N_CTX; c++) begin
    random_configuration(c);
    enable(c);
  end
  u_sink.set_random(60);
  u_scoreboard.bound_check = 0;
  beat_first = u_sink.received.size();
  for (int i = 0; i < 400; i++) rays.push_back(make_ray($urandom % N_CTX, 10));
  foreach (rays[i]) u_source.push(rays[i]);
  for (int i = 0; i < 20; i++) begin
    u_apb.read_check(REG_CONFIG, config_value);
    u_apb.read_check(REG_ID, FP16_ID_VALUE);
    reg_write(REG_CONFIG, 32'($urandom), 1);
  end
  flush_and_drain();
  fp16_check_output("fp16_registers", rays, beat_first, 0);
  u_apb.read_check(REG_CONFIG, config_value);
endtask

// Four grids: tiny cells at e = -24, unit cells around 0, direction keys at e = 6 and
// fine cells at e = -10
task automatic fp16_corner_grids();
  fp16_configure(0, KEY_ORIGIN, 3, -24, 0, 0, 0);
  fp16_configure(1, KEY_ORIGIN, 3, 0, -512, -512, -512);
  fp16_configure(2, KEY_DIRECTION, 3, 6, -512, -512, -512);
  fp16_configure(3, KEY_ORIGIN, 3, -10, -512, -512, -512);
  for (int c = 0; c < N_CTX; c++) enable(c);
endtask

task automatic fp16_test_rounding_ports();
  string name;
  logic [31:0] corners[$];
  payload_t rays[$];
  int beat_first;
  int count;
  name = "fp16_rounding_ports";
  fp16_start(200_000);
  fp16_corner_grids();
  u_sink.set_random(60);
  u_scoreboard.bound_check = 0;

  // Each corner once in every lane, then random rays
  fp16_corner_floats(corners);
  count = corners.size();
  for (int r = 0; r < count; r++) begin
    logic [31:0] lanes[N_LANES];
    for (int k = 0; k < N_LANES; k++) lanes[k] = corners[(r + 29 * k) % count];
    rays.push_back(fp16_lanes_ray(r % N_CTX, lanes));
  end
  for (int i = 0; i < 200; i++) rays.push_back(make_ray($urandom % N_CTX, 10));

  beat_first = u_sink.received.size();
  fp16_watch_start();
  fp16_send_all(rays);
  flush_and_drain();
  fp16_watch_stop(name, rays.size());
  fp16_check_output(name, rays, beat_first, 1);
  $display("MEASURE %s rays=%0d corners=%0d lanes_changed=%0d", name, rays.size(), count,
           fp16_changed_lanes(rays));
endtask

// NaN patterns: signalling with payload only in the low 13 bits, in the top bits, or both,
// and quiet ones with and without low bits
localparam logic [31:0] FP16_NAN_FLOATS[10] = '{
    32'h7F80_0001, 32'h7F80_1FFF, 32'h7F80_0400, 32'h7FA0_0000, 32'h7FBF_E000,
    32'h7F80_2001, 32'h7FC0_0000, 32'h7FC0_1FFF, 32'h7FFF_FFFF, 32'h7FD5_5555
};

task automatic fp16_test_nan_rays();
  string name;
  payload_t rays[$];
  logic [31:0] value;
  int beat_first;
  int nan_count;
  name = "fp16_nan_rays";
  fp16_start(200_000);
  fp16_corner_grids();
  u_sink.set_random(60);
  u_scoreboard.bound_check = 0;

  // Every pattern with both signs in every lane, each behind a ray without a NaN, and a few
  // rays with NaNs in two lanes
  nan_count = 0;
  for (int k = 0; k < N_LANES; k++)
    foreach (FP16_NAN_FLOATS[p])
      for (int sign = 0; sign < 2; sign++) begin
        payload_t ray;
        rays.push_back(make_ray($urandom % N_CTX, 20));
        ray = make_ray($urandom % N_CTX);
        ray.data[32*k+:32] = FP16_NAN_FLOATS[p] | (32'(sign) << 31);
        rays.push_back(ray);
        nan_count++;
      end
  for (int i = 0; i < 16; i++) begin
    payload_t ray;
    int first, second;
    ray = make_ray($urandom % N_CTX);
    first = $urandom % N_LANES;
    second = (first + 1 + $urandom % (N_LANES - 1)) % N_LANES;
    ray.data[32*first+:32] = FP16_NAN_FLOATS[$urandom%10] | (32'($urandom % 2) << 31);
    ray.data[32*second+:32] = FP16_NAN_FLOATS[$urandom%10] | (32'($urandom % 2) << 31);
    rays.push_back(ray);
    nan_count++;
  end

  beat_first = u_sink.received.size();
  fp16_watch_start();
  fp16_send_all(rays);
  flush_and_drain();
  fp16_watch_stop(name, rays.size());
  fp16_check_output(name, rays, beat_first, 1);

  // Each NaN ray counts once and carries the largest key of its context
  check_counter(REG_CNT_NAN_RAYS, nan_count, "CNT_NAN_RAYS");
  reg_read(REG_IRQ_STATUS, value);
  if (!value[IRQ_NAN_RAY]) $fatal(1, "%s: NAN_RAY is not set after %0d NaN rays", name, nan_count);
  foreach (rays[i])
    if (ray_has_nan(rays[i].data) &&
        fp16_key_seen[int'(rays[i].user.ray_id)] !== {rays[i].user.ctx, 3'b111, 30'h3FFF_FFFF})
      $fatal(1, "%s: NaN ray ID 0x%04h has key 0x%09h", name, rays[i].user.ray_id,
             fp16_key_seen[int'(rays[i].user.ray_id)]);
  $display("MEASURE %s rays=%0d nan_rays=%0d lanes_changed=%0d", name, rays.size(), nan_count,
           fp16_changed_lanes(rays));
endtask

// Direction components: zeros, infinities, values that round to zero and values that round
// up to 65,504 or overflow
localparam logic [31:0] FP16_DIRECTION_FLOATS[14] = '{
    32'h0000_0000, 32'h7F80_0000, 32'h3280_0000, 32'h0000_0001, 32'h3089_705F, 32'h3300_0000,
    32'h4788_B800, 32'h477F_EF00, 32'h477F_E000, 32'h477F_F000, 32'h3F80_0000, 32'h3F00_0000,
    32'h3F80_1000, 32'h4040_0000
};

task automatic fp16_test_directions();
  string name;
  payload_t rays[$];
  logic [31:0] plain[4] = '{32'h3F80_0000, 32'hBF80_0000, 32'h3F00_0000, 32'hC000_0000};
  int beat_first;
  name = "fp16_directions";
  fp16_start(200_000);
  fp16_configure(0, KEY_ORIGIN, 3, 0, -512, -512, -512);
  fp16_configure(1, KEY_DIRECTION, 3, 0, -512, -512, -512);
  fp16_configure(2, KEY_DIRECTION, 5, 2, -256, -256, -256);
  fp16_configure(3, KEY_DIRECTION, 1, -2, -512, -512, -512);
  for (int c = 0; c < N_CTX; c++) enable(c);
  u_sink.set_random(60);
  u_scoreboard.bound_check = 0;

  // Each component with both signs on each axis, the others plain, in every context
  foreach (FP16_DIRECTION_FLOATS[i])
    for (int sign = 0; sign < 2; sign++)
      for (int axis = 0; axis < 3; axis++) begin
        payload_t ray;
        ray = make_ray((i + axis + sign) % N_CTX, 10);
        for (int other = 0; other < 3; other++)
          ray.data[32*(LANE_DIR_X+other)+:32] = plain[$urandom%4];
        ray.data[32*(LANE_DIR_X+axis)+:32] = FP16_DIRECTION_FLOATS[i] | (32'(sign) << 31);
        rays.push_back(ray);
      end

  // Random triples of them, all signs
  for (int i = 0; i < 400; i++) begin
    payload_t ray;
    ray = make_ray($urandom % N_CTX, 10);
    for (int axis = 0; axis < 3; axis++)
      ray.data[32*(LANE_DIR_X+axis)+:32] =
          FP16_DIRECTION_FLOATS[$urandom%14] | (32'($urandom % 2) << 31);
    rays.push_back(ray);
  end

  beat_first = u_sink.received.size();
  fp16_watch_start();
  fp16_send_all(rays);
  flush_and_drain();
  fp16_watch_stop(name, rays.size());
  fp16_check_output(name, rays, beat_first, 1);

  // The octant is read from the signs as they entered
  for (int n = beat_first; n < u_sink.received.size(); n++) begin
    payload_t beat;
    int k;
    beat = u_sink.received[n];
    k = -1;
    foreach (rays[i]) if (rays[i].user.ray_id == beat.user.ray_id) k = i;
    if (k >= 0 && beat.user.flags[7:5] !== {rays[k].data[32*LANE_DIR_X+31],
                                            rays[k].data[32*LANE_DIR_Y+31],
                                            rays[k].data[32*LANE_DIR_Z+31]})
      $fatal(1, "%s: ray ID 0x%04h left with octant %03b, its input signs give %03b", name,
             beat.user.ray_id, beat.user.flags[7:5], {rays[k].data[32*LANE_DIR_X+31],
             rays[k].data[32*LANE_DIR_Y+31], rays[k].data[32*LANE_DIR_Z+31]});
  end
  $display("MEASURE %s rays=%0d lanes_changed=%0d", name, rays.size(), fp16_changed_lanes(rays));
endtask

// Single-ulp steps around a value: one binary16 spacing, half a spacing and their
// neighbours, where a spacing is 2^13 single ulps
localparam int FP16_STEPS[15] = '{
    -8193, -8192, -8191, -4097, -4096, -4095, -1, 0, 1, 4095, 4096, 4097, 8191, 8192, 8193
};

// Origins near cell edges and far off the grid, each axis from its context's list
task automatic fp16_test_far_origins();
  string name;
  payload_t rays[$];
  logic [31:0] origins[N_CTX][$];
  logic [31:0] edges[N_CTX][$];
  int beat_first;
  name = "fp16_far_origins";
  fp16_start(200_000);

  // Cell edges: integers from 990 at e = 0, eighths around -20 at e = -3, multiples of 64
  // up to 65,504 at e = 6, and far values on a grid around 0
  fp16_configure(0, KEY_ORIGIN, 3, 0, 990, 990, 990);
  fp16_configure(1, KEY_ORIGIN, 3, -3, -400, -400, -400);
  fp16_configure(2, KEY_DIRECTION, 2, 6, 1000, 1000, 1000);
  fp16_configure(3, KEY_ORIGIN, 3, 0, -512, -512, -512);
  for (int c = 0; c < N_CTX; c++) enable(c);
  u_sink.set_random(60);
  u_scoreboard.bound_check = 0;
  edges[0] = '{32'h4478_4000, 32'h447A_0000, 32'h447F_C000, 32'h4480_0000, 32'h4480_2000,
               32'h44BB_8000, 32'h44FA_0000, 32'h44FB_A000};
  edges[1] = '{32'hC1A0_0000, 32'hBE00_0000, 32'hC247_8000, 32'h4050_0000, 32'h429B_C000,
               32'h0000_0000};
  edges[2] = '{32'h477A_0000, 32'h477F_E000, 32'h477F_C000, 32'h4780_0000, 32'h477F_0000};
  edges[3] = '{32'h7149_F2CA, 32'h5015_02F9, 32'h4788_B800, 32'h4780_0000, 32'h477F_F000,
               32'h477F_E000, 32'h7F80_0000, 32'h0000_0000, 32'h3F80_0000, 32'h43FF_8000};
  for (int c = 0; c < N_CTX; c++)
    foreach (edges[c][i])
      foreach (FP16_STEPS[s]) begin
        logic [31:0] value;
        value = edges[c][i] + 32'(FP16_STEPS[s]);
        if (edges[c][i][30:0] == 0 || edges[c][i][30:23] == 8'hFF) value = edges[c][i];
        origins[c].push_back(value);
        if (c == 3 || c == 1) origins[c].push_back(value | 32'h8000_0000);
      end

  // Each value on each axis, the other axes from the same list
  for (int c = 0; c < N_CTX; c++)
    foreach (origins[c][i])
      for (int axis = 0; axis < 3; axis++) begin
        payload_t ray;
        if (($urandom % 3) != 0) continue;
        ray = make_ray(c, 10);
        for (int other = 0; other < 3; other++)
          ray.data[32*(LANE_ORIGIN_X+other)+:32] = origins[c][$urandom%origins[c].size()];
        ray.data[32*(LANE_ORIGIN_X+axis)+:32] = origins[c][i];
        rays.push_back(ray);
      end
  while (rays.size() > 1000) void'(rays.pop_back());

  beat_first = u_sink.received.size();
  fp16_watch_start();
  fp16_send_all(rays);
  flush_and_drain();
  fp16_watch_stop(name, rays.size());
  fp16_check_output(name, rays, beat_first, 1);
  $display("MEASURE %s rays=%0d lanes_changed=%0d", name, rays.size(), fp16_changed_lanes(rays));
endtask

// Positive singles order as their bits do
function automatic bit fp16_inside(input logic [31:0] value, input logic [31:0] low,
                                   input logic [31:0] high);
  return value >= low && value <= high;
endfunction

localparam int FP16_BOXES = 5;

task automatic fp16_test_treelet_faces();
  string name;
  logic [31:0] low[FP16_BOXES][3], high[FP16_BOXES][3];
  logic [31:0] center[FP16_BOXES][3];
  payload_t rays[$];
  int beat_first;
  int inside_count;
  name = "fp16_treelet_faces";
  fp16_start(200_000);

  // Context 1 in treelet mode at e = -6 and base 6144, a grid from 96 to 112 on each axis
  fp16_configure(1, KEY_TREELET, 3, -6, 6144, 6144, 6144);
  fp16_configure(0, KEY_ORIGIN, 3, 0, -512, -512, -512);

  // Boxes along x, at least a quarter apart, so no ray is in two of them after rounding.
  // Box 1 starts at x = 100.03, which rounds down to 100.0.
  for (int b = 0; b < FP16_BOXES; b++) begin
    logic [31:0] minimum[3], maximum[3], bounds[3];
    bit enabled;
    int unsigned cell_low[3], cell_high[3];
    low[b][0] = b == 1 ? 32'h42C8_0F5C : float_bits(97.0 + 3.0 * b) + 32'($urandom_range(1, 60000));
    high[b][0] = float_bits(99.3 + 3.0 * b) + 32'($urandom_range(1, 60000));
    low[b][1] = float_bits(97.0 + 0.5 * b) + 32'($urandom_range(1, 60000));
    high[b][1] = float_bits(110.0 - 0.5 * b) + 32'($urandom_range(1, 60000));
    low[b][2] = float_bits(98.0 + 0.25 * b) + 32'($urandom_range(1, 60000));
    high[b][2] = float_bits(104.0 + b) + 32'($urandom_range(1, 60000));

    // The driver's conversion, from bounds rounded to binary16 in the FP16 build
    for (int axis = 0; axis < 3; axis++) begin
      minimum[axis] = fp16_rounded(low[b][axis]);
      maximum[axis] = fp16_rounded(high[b][axis]);
      center[b][axis] = (low[b][axis] + high[b][axis]) >> 1;
    end
    treelet_box(minimum, maximum, fp16_grid[1], enabled, cell_low, cell_high);
    if (!enabled) $fatal(1, "%s: box %0d lies off the grid", name, b);
    write_treelet_entry(b, 1, cell_low[0], cell_low[1], cell_low[2], cell_high[0], cell_high[1],
                        cell_high[2]);
    fp16_table.low_word[b] = treelet_low_word(1, cell_low[0], cell_low[1], cell_low[2]);
    fp16_table.high_word[b] = treelet_high_word(1, cell_high[0], cell_high[1], cell_high[2]);
  end
  enable(0);
  enable(1);
  u_sink.set_random(60);
  u_scoreboard.bound_check = 0;

  // Rays within one binary16 spacing of every face, the other axes at the box's centre
  for (int b = 0; b < FP16_BOXES; b++)
    for (int axis = 0; axis < 3; axis++)
      for (int side = 0; side < 2; side++)
        foreach (FP16_STEPS[s]) begin
          payload_t ray;
          ray = make_ray(1, 0);
          for (int other = 0; other < 3; other++)
            ray.data[32*(LANE_ORIGIN_X+other)+:32] = center[b][other];
          ray.data[32*(LANE_ORIGIN_X+axis)+:32] =
              (side == 0 ? low[b][axis] : high[b][axis]) + 32'(FP16_STEPS[s]);
          rays.push_back(ray);
        end

  // The example ray at x = 100.031, and rays of context 0 in the same batch
  begin
    payload_t ray;
    ray = make_ray(1, 0);
    ray.data[32*LANE_ORIGIN_X+:32] = 32'h42C8_0FDF;
    ray.data[32*LANE_ORIGIN_Y+:32] = center[1][1];
    ray.data[32*LANE_ORIGIN_Z+:32] = center[1][2];
    rays.push_back(ray);
  end
  for (int i = 0; i < 50; i++) rays.push_back(make_ray(0, 10));

  beat_first = u_sink.received.size();
  fp16_watch_start();
  fp16_send_all(rays);
  flush_and_drain();
  fp16_watch_stop(name, rays.size());
  fp16_check_output(name, rays, beat_first, 1);

  // Every ray inside an unrounded box gets that box's treelet
  inside_count = 0;
  foreach (rays[i]) begin
    int id;
    if (rays[i].user.ctx != 1) continue;
    id = int'(rays[i].user.ray_id);
    for (int b = 0; b < FP16_BOXES; b++) begin
      bit holds;
      holds = 1;
      for (int axis = 0; axis < 3; axis++)
        if (!fp16_inside(rays[i].data[32*(LANE_ORIGIN_X+axis)+:32], low[b][axis], high[b][axis]))
          holds = 0;
      if (!holds) continue;
      inside_count++;
      if (fp16_key_seen[id].morton[29:25] != 5'(b))
        $fatal(1, "%s: ray ID 0x%04h lies in box %0d but gets treelet %0d (key 0x%09h)", name, id,
               b, fp16_key_seen[id].morton[29:25], fp16_key_seen[id]);
    end
  end
  if (fp16_key_seen[int'(rays[rays.size()-51].user.ray_id)].morton[29:25] != 5'd1)
    $fatal(1, "%s: the ray at x = 100.031 misses box 1", name);
  $display("MEASURE %s rays=%0d inside_unrounded=%0d lanes_changed=%0d", name, rays.size(), inside_count,
           fp16_changed_lanes(rays));
endtask

// Records that only the FP32 build writes: singles off the binary16 grid, NaNs with low
// payload bits, single subnormals and values past 65,504
task automatic fp16_test_restore_fp32_records();
  string name;
  logic [31:0] area;
  logic [31:0] corners[$];
  payload_t rays[$];
  int beat_first;
  int restored;
  int nan_count;
  bit error;
  name = "fp16_restore_fp32_records";
  fp16_start(200_000);
  area = random_area(32'h0040_0000);
  memory_random(70, 30);
  fp16_corner_grids();
  u_sink.set_random(60);
  u_scoreboard.bound_check = 0;
  fp16_corner_floats(corners);

  nan_count = 0;
  for (int n = 0; n < 400; n++) begin
    payload_t ray;
    ray = make_ray($urandom % N_CTX);
    for (int k = 0; k < N_LANES; k++) begin
      int pick;
      pick = $urandom % 4;
      case (pick)
        0: ray.data[32*k+:32] = corners[$urandom%corners.size()];
        1: ray.data[32*k+:32] = {1'($urandom), 8'($urandom_range(100, 145)), 23'($urandom)};
        default: ;
      endcase
    end
    if (n % 10 == 3)
      ray.data[32*($urandom%N_LANES)+:32] = FP16_NAN_FLOATS[$urandom%10] | (32'($urandom % 2) << 31);
    if (ray_has_nan(ray.data)) nan_count++;
    place_record(area, n, ray);
    ray.user.ctx = 2;
    rays.push_back(ray);
  end

  beat_first = u_sink.received.size();
  start_restore(2, area, rays.size());
  wait_restore_end(100_000, error);
  if (error) $fatal(1, "%s: the restore ended with RESTORE_ERROR", name);
  read_field(REG_RESTORE_RECORDS, restored);
  if (restored != rays.size())
    $fatal(1, "%s: RESTORE_RECORDS reads %0d, expected %0d", name, restored, rays.size());
  command(OP_FLUSH, 0);
  drain();
  fp16_check_output(name, rays, beat_first, 1);
  check_counter(REG_CNT_RAYS_RESTORED, rays.size(), "CNT_RAYS_RESTORED");
  check_counter(REG_CNT_NAN_RAYS, nan_count, "CNT_NAN_RAYS");
  $display("MEASURE %s records=%0d nan_records=%0d lanes_changed=%0d", name, rays.size(), nan_count,
           fp16_changed_lanes(rays));
endtask

task automatic fp16_test_round_trip();
  string name;
  logic [31:0] area;
  logic [31:0] corners[$];
  payload_t rays[$];
  payload_t records[$];
  longint rank[$];
  int order[$];
  int records_saved, restored, beat_first;
  bit error;
  name = "fp16_round_trip";
  fp16_start(200_000);
  area = random_area(32'h0060_0000);
  memory_random(70, 30);
  fp16_configure(0, KEY_ORIGIN, 3, 0, -512, -512, -512);
  fp16_configure(2, KEY_DIRECTION, 4, -3, -200, -300, -400);
  enable(0);
  enable(2);
  u_sink.set_random(60);
  u_scoreboard.bound_check = 0;
  fp16_corner_floats(corners);

  // Rays of context 0 wait in the open batch until the SAVE closes it
  for (int n = 0; n < 600; n++) begin
    payload_t ray;
    ray = make_ray(0, 10);
    for (int k = 0; k < N_LANES; k++)
      if (($urandom % 3) == 0) ray.data[32*k+:32] = corners[$urandom%corners.size()];
    if (n % 25 == 7)
      ray.data[32*($urandom%N_LANES)+:32] = FP16_NAN_FLOATS[$urandom%10] | (32'($urandom % 2) << 31);
    rays.push_back(ray);
  end
  fp16_watch_start();
  fp16_send_all(rays);
  u_source.wait_idle();
  repeat (20) @(posedge clk);
  start_save(0, area);
  wait_save_end(0, 100_000, error);
  if (error) $fatal(1, "%s: the save ended with SAVE_ERROR", name);
  fp16_watch_stop(name, rays.size());
  read_field(REG_SAVE_RECORDS, records_saved);
  if (records_saved != rays.size())
    $fatal(1, "%s: SAVE_RECORDS reads %0d, expected %0d", name, records_saved, rays.size());

  // Records in key order, each the rounded ray as singles with its TUSER as received
  foreach (rays[i]) begin
    rank.push_back(longint'(fp16_key(fp16_ray(rays[i]))) * 64'd65536 + longint'(i));
    order.push_back(i);
  end
  order.sort() with (rank[item]);
  foreach (order[n]) begin
    payload_t record, want;
    logic [AXI_DATA_W-1:TUSER_W] padding;
    record = saved_record(area, n, padding);
    want = fp16_ray(rays[order[n]]);
    if (record !== want || padding != 0)
      $fatal(1, "%s: record %0d holds ID 0x%04h TDATA 0x%h padding 0x%h, expected ID 0x%04h TDATA 0x%h",
             name, n, record.user.ray_id, record.data, padding, want.user.ray_id, want.data);
    if (fp16_ray(record) !== record)
      $fatal(1, "%s: record %0d is not a widened binary16 ray", name, n);
    record.user.ctx = 2;
    records.push_back(record);
  end

  // Back into context 2: every record leaves exactly as it was written
  beat_first = u_sink.received.size();
  start_restore(2, area, records.size());
  wait_restore_end(100_000, error);
  if (error) $fatal(1, "%s: the restore ended with RESTORE_ERROR", name);
  read_field(REG_RESTORE_RECORDS, restored);
  if (restored != records.size())
    $fatal(1, "%s: RESTORE_RECORDS reads %0d, expected %0d", name, restored, records.size());
  command(OP_FLUSH, 0);
  drain();
  fp16_check_output(name, records, beat_first, 1);
  for (int n = beat_first; n < u_sink.received.size(); n++)
    foreach (records[i])
      if (records[i].user.ray_id == u_sink.received[n].user.ray_id &&
          records[i].data !== u_sink.received[n].data)
        $fatal(1, "%s: restored ray ID 0x%04h changed on its way through", name,
               records[i].user.ray_id);
  $display("MEASURE %s saved=%0d restored=%0d lanes_changed=%0d", name, records_saved, restored,
           fp16_changed_lanes(rays));
endtask

// Bypass rays read back right after their store write, while sorted batches dispatch
task automatic fp16_test_bypass_skid();
  string name;
  logic [31:0] corners[$];
  payload_t rays[$];
  payload_t bypass_rays[$];
  int beat_first, position, close_gaps;
  longint shortest;
  name = "fp16_bypass_skid";
  fp16_start(300_000);
  fp16_configure(0, KEY_ORIGIN, 3, 1, -300, -300, -300);
  fp16_configure(1, KEY_DIRECTION, 3, 2, -200, -200, -200);
  fp16_configure(2, KEY_ORIGIN, 3, 0, -512, -512, -512, 1);
  for (int c = 0; c < 3; c++) enable(c);
  reg_write(REG_THRESHOLD, 256);
  u_sink.set_random(90);
  u_scoreboard.bound_check = 0;
  fp16_corner_floats(corners);

  // Sorted traffic first, then bypass rays mixed in at full rate
  for (int n = 0; n < 5000; n++) begin
    payload_t ray;
    ray = make_ray(n < 600 ? $urandom % 2 : (($urandom % 10) < 6 ? 2 : $urandom % 2), 10);
    for (int k = 0; k < N_LANES; k++)
      if (($urandom % 4) == 0) ray.data[32*k+:32] = corners[$urandom%corners.size()];
    rays.push_back(ray);
    if (ray.user.ctx == 2) bypass_rays.push_back(ray);
  end
  beat_first = u_sink.received.size();
  fp16_watch_start();
  foreach (rays[i]) u_source.push(rays[i]);
  flush_and_drain();
  fp16_watch_stop(name, rays.size());
  fp16_check_output(name, rays, beat_first, 0);

  // Bypass rays keep their order
  position = 0;
  for (int n = beat_first; n < u_sink.received.size(); n++) begin
    if (u_sink.received[n].user.ctx != 2) continue;
    if (u_sink.received[n].user.ray_id != bypass_rays[position].user.ray_id)
      $fatal(1, "%s: bypass output %0d is ID 0x%04h, ID 0x%04h came first", name, position,
             u_sink.received[n].user.ray_id, bypass_rays[position].user.ray_id);
    position++;
  end

  // Cycles from a bypass ray's hand-over to keygen to its take by dispatch
  shortest = -1;
  close_gaps = 0;
  foreach (fp16_bypass_gaps[i]) begin
    if (shortest < 0 || fp16_bypass_gaps[i] < shortest) shortest = fp16_bypass_gaps[i];
    if (fp16_bypass_gaps[i] <= 10) close_gaps++;
  end
  if (fp16_bypass_gaps.size() != bypass_rays.size())
    $fatal(1, "%s: dispatch took %0d bypass rays, %0d were sent", name, fp16_bypass_gaps.size(),
           bypass_rays.size());
  $display("MEASURE %s rays=%0d bypass=%0d shortest_keygen_to_take=%0d takes_within_10=%0d",
           name, rays.size(), bypass_rays.size(), shortest, close_gaps);

  // The skid entry itself is not visible at the ports, so we ask for its precondition: bypass
  // rays taken at the shortest delay after their write while a sorted batch is dispatching
  close_gaps = 0;
  foreach (fp16_bypass_gaps[i])
    if (fp16_bypass_gaps[i] <= shortest + 2 && fp16_bypass_sorted[i]) close_gaps++;
  $display("MEASURE %s shortest_takes_beside_sorted=%0d", name, close_gaps);
  if (close_gaps == 0)
    $fatal(1, "%s: no bypass ray was read right after its write while a sorted batch dispatched",
           name);
endtask

logic [31:0] fp16_first_read;

// Reset in mid-traffic, then a ray, a hit and an APB read offered in the first cycle after it
task automatic fp16_test_reset_first_access();
  string name;
  payload_t probe;
  payload_t rays[$];
  hit_rec_t hit;
  longint release_cycle;
  int accepted_before, hits_before, beat_first;
  longint beats_at_reset;
  name = "fp16_reset_first_access";
  fp16_start(200_000);
  fp16_corner_grids();
  u_sink.set_random(60);
  u_scoreboard.bound_check = 0;
  begin
    logic [31:0] corners[$];
    fp16_corner_floats(corners);
    for (int n = 0; n < 3000; n++) begin
      payload_t ray;
      ray = make_ray($urandom % N_CTX, 10);
      for (int k = 0; k < N_LANES; k++)
        if (($urandom % 3) == 0) ray.data[32*k+:32] = corners[$urandom%corners.size()];
      u_source.push(ray);
    end
  end
  wait (u_sink.beats > 300);

  // Reset is raised after a falling edge, as the scoreboard checks the ports there
  @(negedge clk);
  #(RESET_SKEW);
  rst_n = 1'b0;
  repeat (2) @(posedge clk);
  u_source.clear();
  u_sink.set_random(60);
  beats_at_reset = u_sink.beats;
  repeat (4) @(posedge clk);

  // Offered from the edge that ends reset, so in the first cycle after it
  accepted_before = u_source.accepted.size();
  hits_before = u_hit_source.accepted.size();
  probe = make_ray(1);
  probe.data[32*LANE_ORIGIN_X+:32] = 32'h3F80_3000;
  probe.data[32*LANE_DIR_Z+:32] = 32'h8000_0001;
  u_source.push(probe);
  hit = u_hit_source.make_hit(1, 16'h0042);
  u_hit_source.push(hit);
  fork
    begin
      #(SKEW / 2);
      u_apb.read(REG_CONFIG, fp16_first_read, 0, 1);
    end
  join_none
  @(posedge clk);
  #(RESET_SKEW);
  rst_n = 1'b1;
  release_cycle = cycle;
  u_source.wait_idle(20);
  u_hit_source.wait_idle(20);
  wait fork;

  if (u_source.accepted.size() != accepted_before + 1 ||
      u_source.accept_cycle[$] != release_cycle + 2)
    $fatal(1, "%s: the ray offered from reset release at %0d was accepted at %0d", name,
           release_cycle, u_source.accept_cycle[$]);
  // The hit input may take a cycle longer to come up, but never earlier than the ray input
  if (u_hit_source.accepted.size() != hits_before + 1 ||
      u_hit_source.accept_cycle[$] < release_cycle + 2 ||
      u_hit_source.accept_cycle[$] > release_cycle + 4)
    $fatal(1, "%s: the hit offered from reset release at %0d was accepted at %0d", name,
           release_cycle, u_hit_source.accept_cycle[$]);
  $display("MEASURE %s ray_accept=%0d hit_accept=%0d apb_decode=%0d after_release", name,
           u_source.accept_cycle[$] - release_cycle, u_hit_source.accept_cycle[$] - release_cycle,
           u_apb.first_access_cycle + 1 - release_cycle);
  if (u_apb.first_access_cycle != release_cycle + 1 || u_apb.last_access_cycle != release_cycle + 3)
    $fatal(1, "%s: the APB read ran from cycle %0d to %0d, reset released at %0d", name,
           u_apb.first_access_cycle, u_apb.last_access_cycle, release_cycle);
  if (fp16_first_read !== 32'(PAYLOAD_FP16))
    $fatal(1, "%s: CONFIG read 0x%08h in the first access after reset", name, fp16_first_read);
  repeat (20) @(posedge clk);
  if (u_sink.beats != beats_at_reset)
    $fatal(1, "%s: %0d beats left after reset, from rays lost to it", name,
           u_sink.beats - beats_at_reset);

  // The probe ray and the hit met disabled contexts, so they were discarded and counted
  check_counter(REG_CNT_RAYS_DROPPED, 1, "CNT_RAYS_DROPPED");
  check_counter(REG_CNT_HITS_DROPPED, 1, "CNT_HITS_DROPPED");
  reg_write(REG_CTRL, 1);

  // The path works from reset on: new rays leave rounded
  fp16_table = treelet_table_reset();
  fp16_corner_grids();
  beat_first = u_sink.received.size();
  rays.push_back(probe);
  rays[0].user.ray_id = RAY_ID_W'(next_id++);
  for (int i = 0; i < 300; i++) rays.push_back(make_ray($urandom % N_CTX, 10));
  fp16_watch_start();
  fp16_send_all(rays);
  flush_and_drain();
  fp16_watch_stop(name, rays.size());
  fp16_check_output(name, rays, beat_first, 1);
endtask

// Dispatch behind a saving context

// Close pulses, and the last packet beat of each context and last W beat, while on
longint delay_close_cycle[$];
int delay_close_cause[$];
longint delay_last_out[N_CTX];
longint delay_last_w;
bit delay_log_on = 0;

initial begin
  forever begin
    @(negedge clk);
    if (rst_n !== 1'b1 || !delay_log_on) continue;
    if (u_dut.ev_close === 1'b1) begin
      delay_close_cycle.push_back(cycle);
      delay_close_cause.push_back(int'(u_dut.ev_close_cause));
    end
    if (pkt_tvalid === 1'b1 && pkt_tready === 1'b1) delay_last_out[int'(pkt_tuser[17:16])] = cycle;
    if (wvalid === 1'b1 && wready === 1'b1 && wlast === 1'b1) delay_last_w = cycle;
  end
end

localparam int DELAY_RAYS = 1000;
localparam int DELAY_FULL = 1024;

// One batch of 1,000 rays of context 0 closed by a FLUSH (run 0) or a SAVE (run 1), then a
// full batch of context 1. Gives both batches' close to last dispatch.
task automatic delay_run(input int run, input payload_t first_rays[$], input payload_t second_rays[$],
                         input logic [31:0] area, output longint figures[2]);
  bit error;
  delay_close_cycle.delete();
  delay_close_cause.delete();
  for (int c = 0; c < N_CTX; c++) delay_last_out[c] = -1;
  delay_last_w = -1;
  delay_log_on = 1;

  foreach (first_rays[i]) begin
    payload_t ray;
    ray = make_ray(0);
    ray.data = first_rays[i].data;
    u_source.push(ray);
  end
  u_source.wait_idle();
  repeat (20) @(posedge clk);
  if (delay_close_cycle.size() != 0) $fatal(1, "save_delay_bound: a batch closed before the command");
  if (run == 0) command(OP_FLUSH, 0);
  else start_save(0, area);
  repeat (4) @(posedge clk);
  foreach (second_rays[i]) begin
    payload_t ray;
    ray = make_ray(1);
    ray.data = second_rays[i].data;
    u_source.push(ray);
  end
  if (run == 1) begin
    wait_save_end(0, 100_000, error);
    if (error) $fatal(1, "save_delay_bound: the save ended with SAVE_ERROR");
  end
  drain(100_000);
  delay_log_on = 0;

  // The SAVE's state change can close the first batch as STANDING before its marker arrives
  if (delay_close_cycle.size() != 2 || delay_close_cause[1] != CLOSE_FILL ||
      !(delay_close_cause[0] == CLOSE_MARKER || (run == 1 && delay_close_cause[0] == CLOSE_STANDING)))
    $fatal(1, "save_delay_bound: run %0d closed %0d batches (causes %p), expected the command's close and a fill close",
           run, delay_close_cycle.size(), delay_close_cause);
  figures[0] = (run == 0 ? delay_last_out[0] : delay_last_w) - delay_close_cycle[0];
  figures[1] = delay_last_out[1] - delay_close_cycle[1];
  if (run == 1 && delay_last_out[0] >= 0)
    $fatal(1, "save_delay_bound: a ray of the saving context left on the output");
endtask

task automatic test_save_delay_bound();
  payload_t first_rays[$], second_rays[$];
  longint plain[2], saving[2];
  longint delay, first_delay;
  logic [31:0] area;
  int records;
  fp16_start(200_000);
  area = random_area(32'h0080_0000);
  u_memory.expect_idle = 0;
  configure_context(0, 1, -300, -300, -300);
  configure_context(1, 2, -100, -100, -100);
  enable(0);
  enable(1);
  reg_write(REG_WATERMARK, 0);
  u_sink.set_always();
  u_scoreboard.bound_check = 0;
  for (int i = 0; i < DELAY_RAYS; i++) first_rays.push_back(make_ray(0, 10));
  for (int i = 0; i < DELAY_FULL; i++) second_rays.push_back(make_ray(1, 10));

  delay_run(0, first_rays, second_rays, area, plain);
  delay_run(1, first_rays, second_rays, area, saving);

  // Every record holds a ray of the first batch, as the build keeps it
  read_field(REG_SAVE_RECORDS, records);
  if (records != DELAY_RAYS) $fatal(1, "save_delay_bound: SAVE_RECORDS reads %0d, expected %0d", records, DELAY_RAYS);
  begin
    payload_t sent[int];
    bit seen[int];
    for (int i = u_source.accepted.size() - DELAY_RAYS - DELAY_FULL; i < u_source.accepted.size() - DELAY_FULL; i++)
      sent[int'(u_source.accepted[i].user.ray_id)] = fp16_ray(u_source.accepted[i]);
    for (int n = 0; n < DELAY_RAYS; n++) begin
      payload_t record;
      logic [AXI_DATA_W-1:TUSER_W] padding;
      int id;
      record = saved_record(area, n, padding);
      id = int'(record.user.ray_id);
      if (!sent.exists(id) || seen.exists(id) || record !== sent[id] || padding != 0)
        $fatal(1, "save_delay_bound: record %0d (ID 0x%04h) is no saved ray as the build keeps it",
               n, id);
      seen[id] = 1;
    end
  end

  delay = saving[1] - plain[1];
  first_delay = saving[0] - plain[0];
  $display("MEASURE save_delay_bound rays_saved=%0d first_batch_no_save=%0d first_batch_saved=%0d second_batch_no_save=%0d second_batch_behind_save=%0d delay=%0d two_d=%0d",
           DELAY_RAYS, plain[0], saving[0], plain[1], saving[1], delay, 2 * DELAY_RAYS);
  if (saving[1] > 3500)
    $display("MEASURE save_delay_bound target=3500 second_batch_behind_save=%0d misses_by=%0d (the known miss of the specification)",
             saving[1], saving[1] - 3500);
  else
    $display("MEASURE save_delay_bound target=3500 second_batch_behind_save=%0d meets_it_by=%0d, the specification expects a miss",
             saving[1], 3500 - saving[1]);

  // Without a save both batches meet the bound. Behind the save the next batch waits about
  // 2D cycles more, and we allow a quarter of that either way.
  if (plain[0] > 3500 || plain[1] > 3500)
    $fatal(1, "save_delay_bound: without the save the batches took %0d and %0d cycles, bound 3500",
           plain[0], plain[1]);
  if (delay < 3 * DELAY_RAYS / 2 || delay > 5 * DELAY_RAYS / 2)
    $fatal(1, "save_delay_bound: the save delays the next batch by %0d cycles, the specification gives about %0d",
           delay, 2 * DELAY_RAYS);
  if (first_delay < 3 * DELAY_RAYS / 2 || first_delay > 5 * DELAY_RAYS / 2)
    $fatal(1, "save_delay_bound: saving the first batch takes %0d cycles more than sending it out, about %0d expected",
           first_delay, 2 * DELAY_RAYS);
endtask

// Output stalled with the store full

// Store full behind a stalled output: rays of contexts 0, 1 and 3, a third of their floats
// rounding corners. Context 2 stays free for a restore.
task automatic fp16_fill_store(input string name, input logic [31:0] corners[$]);
  u_sink.set_never();
  for (int n = 0; n < 2600; n++) begin
    payload_t ray;
    int c;
    c = $urandom % 3;
    ray = make_ray(c == 2 ? 3 : c, 10);
    for (int k = 0; k < N_LANES; k++)
      if (($urandom % 3) == 0) ray.data[32*k+:32] = corners[$urandom%corners.size()];
    u_source.push(ray);
  end
  wait_store_full(name, 30_000);
endtask

// The beat held at the output is a rounded ray the input took
task automatic fp16_check_held_beat(input string name);
  payload_t beat;
  bit found;
  if (pkt_tvalid !== 1'b1 || pkt_tready !== 1'b0)
    $fatal(1, "%s: no beat held at the output (TVALID %b, TREADY %b)", name, pkt_tvalid,
           pkt_tready);
  beat = {pkt_tuser, pkt_tdata};
  found = 0;
  foreach (u_source.accepted[i])
    if (u_source.accepted[i].user.ray_id == beat.user.ray_id) begin
      found = 1;
      if (beat.data !== fp16_ray(u_source.accepted[i]).data)
        $fatal(1, "%s: held beat of ray ID 0x%04h has TDATA 0x%h, the rounded ray is 0x%h", name,
               beat.user.ray_id, beat.data, fp16_ray(u_source.accepted[i]).data);
    end
  if (!found) $fatal(1, "%s: held beat carries ray ID 0x%04h, which the input never took", name,
                     beat.user.ray_id);
endtask

// ABORT of the context whose batch is in pass 2, with the output stalled and the store full.
// The output stays under random backpressure afterwards.
task automatic fp16_test_abort_pass2_held();
  string name;
  logic [31:0] corners[$];
  logic [31:0] status;
  payload_t others[$];
  int first, aborted, beat_first;
  name = "fp16_abort_pass2_held";
  fp16_start(300_000);
  fp16_corner_grids();
  reg_write(REG_WATERMARK, 0);
  u_scoreboard.bound_check = 0;
  fp16_corner_floats(corners);
  first = u_source.accepted.size();
  beat_first = u_sink.received.size();
  fp16_fill_store(name, corners);

  reg_read(REG_STATUS, status);
  if (!status[12]) $fatal(1, "%s: pass 2 not busy with a full store (STATUS 0x%08h)", name, status);
  fp16_check_held_beat(name);
  aborted = int'(pkt_tuser[17:16]);
  $display("MEASURE %s free_count=%0d held_id=0x%04h aborted_context=%0d status=0x%08h", name,
           u_dut.free_count, pkt_tuser[15:0], aborted, status);

  command(OP_ABORT, aborted);
  repeat (400) @(posedge clk);
  fp16_check_held_beat(name);
  u_sink.set_random(60);
  wait_irq_bit(IRQ_ABORT_DONE_LSB + aborted, 50_000);
  u_scoreboard.note_abort_done(aborted);
  flush_and_drain(100_000);

  // The other contexts lose nothing and leave rounded
  for (int i = first; i < u_source.accepted.size(); i++)
    if (u_source.accepted[i].user.ctx != CTX_W'(aborted)) others.push_back(u_source.accepted[i]);
  fp16_check_output(name, others, beat_first, 0);
  check_state(aborted, CTX_DISABLED);
endtask

// SAVE of the context whose batch is in pass 2, with the output stalled and the store full.
// The output stays under random backpressure afterwards.
task automatic fp16_test_save_pass2_held();
  string name;
  logic [31:0] corners[$];
  logic [31:0] area, status;
  payload_t others[$], saved[$];
  int first, beat_first, saving, taken_before, records, outputs;
  bit error;
  name = "fp16_save_pass2_held";
  fp16_start(300_000);
  clear_tallies();
  area = random_area(32'h0068_0000);
  memory_random(70, 20);
  fp16_corner_grids();
  reg_write(REG_WATERMARK, 0);
  u_scoreboard.bound_check = 0;
  fp16_corner_floats(corners);
  first = u_source.accepted.size();
  beat_first = u_sink.received.size();
  fp16_fill_store(name, corners);

  reg_read(REG_STATUS, status);
  if (!status[12]) $fatal(1, "%s: pass 2 not busy with a full store (STATUS 0x%08h)", name, status);
  fp16_check_held_beat(name);
  saving = int'(pkt_tuser[17:16]);
  $display("MEASURE %s free_count=%0d held_id=0x%04h saved_context=%0d status=0x%08h", name,
           u_dut.free_count, pkt_tuser[15:0], saving, status);

  stop_context_input(saving);
  taken_before = tally_taken[saving];
  start_save(saving, area);
  if (tally_taken[saving] != taken_before)
    $fatal(1, "%s: dispatch took a ray of context %0d during the SAVE write", name, saving);
  repeat (400) @(posedge clk);
  fp16_check_held_beat(name);
  u_sink.set_random(60);
  wait_save_end(saving, 100_000, error);
  if (error) $fatal(1, "%s: the save ended with SAVE_ERROR", name);
  flush_and_drain(100_000);

  // Records hold widened binary16 rays, and the other contexts lose nothing
  read_field(REG_SAVE_RECORDS, records);
  check_save_split(name, saving, first, area, records, beat_first, saved, outputs);
  if (outputs != taken_before)
    $fatal(1, "%s: %0d rays of context %0d left on the output, dispatch had taken %0d before the SAVE",
           name, outputs, saving, taken_before);
  foreach (saved[n])
    if (fp16_ray(saved[n]) !== saved[n])
      $fatal(1, "%s: record %0d (ID 0x%04h) is not a widened binary16 ray", name, n,
             saved[n].user.ray_id);
  for (int i = first; i < u_source.accepted.size(); i++)
    if (u_source.accepted[i].user.ctx != CTX_W'(saving)) others.push_back(u_source.accepted[i]);
  fp16_check_output(name, others, beat_first, 0);
  $display("MEASURE %s saved=%0d output_before_save=%0d", name, records, outputs);
endtask

// Row F1: 16 records from a 4 KB-aligned area, read while a full store keeps the input from
// taking any of them, then taken once the output moves again
task automatic fp16_test_restore_aligned_full();
  string name;
  logic [31:0] corners[$];
  logic [31:0] area, status;
  payload_t records[$];
  longint start;
  int beat_first, restored, beats_waiting, bursts_waiting;
  bit error;
  name = "fp16_restore_aligned_full";
  fp16_start(300_000);
  memory_setup(2, 12, 100, 0);
  fp16_corner_grids();
  reg_write(REG_WATERMARK, 0);
  u_scoreboard.bound_check = 0;
  fp16_corner_floats(corners);
  fp16_fill_store(name, corners);

  area = (32'h0070_0000 + 32'($urandom_range(0, 15)) * 32'h1000);
  for (int n = 0; n < 16; n++) begin
    payload_t ray;
    ray = make_ray($urandom % N_CTX);
    for (int k = 0; k < N_LANES; k++)
      if (($urandom % 2) == 0) ray.data[32*k+:32] = corners[$urandom%corners.size()];
    if (n == 5) ray.data[32*LANE_TMAX+:32] = 32'hFF80_0A01;
    place_record(area, n, ray);
    ray.user.ctx = 2;
    records.push_back(ray);
  end

  // The reader reads what fits and waits, RREADY high all along
  beat_first = u_sink.received.size();
  clear_bus_log();
  rready_low_cycles = 0;
  start_restore(2, area, records.size());
  start = cycle;
  repeat (3000) @(posedge clk);
  reg_read(REG_STATUS, status);
  if (!status[9]) $fatal(1, "%s: restore not busy with the store full (STATUS 0x%08h)", name, status);
  if (u_dut.free_count != 0 || ray_tready !== 1'b0)
    $fatal(1, "%s: the store or the input moved while the output was stalled", name);
  check_counter(REG_CNT_RAYS_RESTORED, 0, "CNT_RAYS_RESTORED");
  beats_waiting = int'(u_memory.read_beats);
  bursts_waiting = bus_reads.size();
  $display("MEASURE %s area=0x%08h beats_read_while_full=%0d bursts=%0d", name, area,
           beats_waiting, bursts_waiting);

  // Output moves, the restore completes and every record leaves once, rounded
  u_sink.set_random(60);
  wait_restore_end(100_000, error);
  if (error) $fatal(1, "%s: the restore ended with RESTORE_ERROR", name);
  read_field(REG_RESTORE_RECORDS, restored);
  if (restored != records.size())
    $fatal(1, "%s: RESTORE_RECORDS reads %0d, expected %0d", name, restored, records.size());
  if (rready_low_cycles != 0)
    $fatal(1, "%s: RREADY low in %0d cycles while the restore ran", name, rready_low_cycles);
  if (u_memory.read_beats != RECORD_BEATS * records.size())
    $fatal(1, "%s: %0d R beats for %0d records", name, u_memory.read_beats, records.size());
  check_burst_run(name, 0, 0, bus_reads.size() - 1, area, records.size() * RECORD_BYTES);
  flush_and_drain(100_000);
  fp16_check_output(name, records, beat_first, 0);
  check_counter(REG_CNT_RAYS_RESTORED, records.size(), "CNT_RAYS_RESTORED");
  $display("MEASURE %s restore_cycles=%0d bursts=%0d", name, cycle - start, bus_reads.size());
endtask

task automatic run_fp16_test(input string name);
  case (name)
    "fp16_registers": fork fp16_test_registers(); join
    "fp16_rounding_ports": fork fp16_test_rounding_ports(); join
    "fp16_nan_rays": fork fp16_test_nan_rays(); join
    "fp16_directions": fork fp16_test_directions(); join
    "fp16_far_origins": fork fp16_test_far_origins(); join
    "fp16_treelet_faces": fork fp16_test_treelet_faces(); join
    "fp16_restore_fp32_records": fork fp16_test_restore_fp32_records(); join
    "fp16_round_trip": fork fp16_test_round_trip(); join
    "fp16_bypass_skid": fork fp16_test_bypass_skid(); join
    "fp16_reset_first_access": fork fp16_test_reset_first_access(); join
    "fp16_abort_pass2_held": fork fp16_test_abort_pass2_held(); join
    "fp16_save_pass2_held": fork fp16_test_save_pass2_held(); join
    "fp16_restore_aligned_full": fork fp16_test_restore_aligned_full(); join
    "save_delay_bound": fork test_save_delay_bound(); join
    default: $fatal(1, "no test %s", name);
  endcase
endtask

// Functions called from many places, compiled once
class fp16_functions;
  // Single to binary16 by roundTiesToEven, NaNs quieted with the top 9 payload bits
  static function logic [15:0] fp16_half_of(input logic [31:0] f);
    longint unsigned significand, kept, rest, half_point;
    int exponent, shift;
    logic [14:0] magnitude;
    exponent = int'(f[30:23]);
    if (exponent == 255) return f[22:0] == 0 ? {f[31], 15'h7C00} : {f[31], 5'h1F, 1'b1, f[21:13]};
    if (exponent == 0) return {f[31], 15'h0};
    if (exponent >= 143) return {f[31], 15'h7C00};

    // Keep the bits down to the binary16 quantum: 2^(e - 137) when normal, 2^-24 below
    significand = 64'({1'b1, f[22:0]});
    shift = exponent >= 113 ? 13 : 126 - exponent;
    if (shift > 40) return {f[31], 15'h0};
    kept = significand >> shift;
    rest = significand & ((64'd1 << shift) - 1);
    half_point = 64'd1 << (shift - 1);
    if (rest > half_point || (rest == half_point && kept[0])) kept++;

    // A carry out of the mantissa moves into the exponent field, up to infinity
    if (exponent >= 113) magnitude = 15'(((exponent - 112) << 10) + int'(kept) - 1024);
    else magnitude = 15'(kept);
    return {f[31], magnitude};
  endfunction

  static function logic [31:0] fp16_single_of(input logic [15:0] h);
    int lead;
    if (h[14:10] == 5'h1F) return {h[15], 8'hFF, h[9:0], 13'h0};
    if (h[14:10] != 0) return {h[15], 8'(int'(h[14:10]) + 112), h[9:0], 13'h0};
    if (h[9:0] == 0) return {h[15], 31'h0};
    lead = 0;
    for (int i = 0; i < HALF_MANT_W; i++) if (h[i]) lead = i;
    return {h[15], 8'(lead + 103), 23'(32'(h[9:0]) << (23 - lead))};
  endfunction

  // A float as the build keeps it
  static function logic [31:0] fp16_rounded(input logic [31:0] f);
    return PAYLOAD_FP16 ? fp16_single_of(fp16_half_of(f)) : f;
  endfunction

  static function payload_t fp16_ray(input payload_t ray);
    payload_t rounded;
    rounded = ray;
    for (int i = 0; i < N_LANES; i++) rounded.data[32*i+:32] = fp16_rounded(ray.data[32*i+:32]);
    return rounded;
  endfunction

  static function key_t fp16_key(input payload_t rounded);
    return key_with_table(rounded, fp16_grid[int'(rounded.user.ctx)], fp16_table);
  endfunction

  // Rounding corners, both signs: ties to even in both directions with their single-ulp
  // neighbours and sticky bits, in normal and subnormal binades, then the specials
  static function void fp16_corner_floats(output logic [31:0] list[$]);
    int exponents[11] = '{104, 105, 110, 112, 113, 114, 120, 127, 134, 141, 142};
    logic [31:0] magnitudes[$];
    list.delete();
    foreach (exponents[i]) begin
      int shift;
      logic [22:0] upper, tie, even, odd;
      logic [22:0] mantissas[8];
      shift = exponents[i] >= 113 ? 13 : 126 - exponents[i];
      upper = 23'($urandom) & ~((23'd1 << (shift + 1)) - 23'd1);
      tie = 23'd1 << (shift - 1);
      even = upper | tie;
      odd = upper | (23'd1 << shift) | tie;
      mantissas = '{even, odd, even - 23'd1, even + 23'd1, odd - 23'd1, odd + 23'd1, 23'd1,
                    23'h7F_FFFF};
      foreach (mantissas[k]) magnitudes.push_back({1'b0, 8'(exponents[i]), mantissas[k]});
    end
    foreach (FP16_SPECIAL_FLOATS[k]) magnitudes.push_back(FP16_SPECIAL_FLOATS[k]);
    foreach (magnitudes[i]) begin
      list.push_back(magnitudes[i]);
      list.push_back(magnitudes[i] | 32'h8000_0000);
    end
  endfunction

  // Lanes that rounding changes, for the MEASURE lines
  static function int fp16_changed_lanes(input payload_t rays[$]);
    int changed;
    changed = 0;
    foreach (rays[i])
      for (int k = 0; k < N_LANES; k++)
        if (fp16_rounded(rays[i].data[32*k+:32]) !== rays[i].data[32*k+:32]) changed++;
    return changed;
  endfunction
endclass

function automatic logic [15:0] fp16_half_of(input logic [31:0] f);
  return fp16_functions::fp16_half_of(f);
endfunction

function automatic logic [31:0] fp16_single_of(input logic [15:0] h);
  return fp16_functions::fp16_single_of(h);
endfunction

function automatic logic [31:0] fp16_rounded(input logic [31:0] f);
  return fp16_functions::fp16_rounded(f);
endfunction

function automatic payload_t fp16_ray(input payload_t ray);
  return fp16_functions::fp16_ray(ray);
endfunction

function automatic key_t fp16_key(input payload_t rounded);
  return fp16_functions::fp16_key(rounded);
endfunction

function automatic void fp16_corner_floats(output logic [31:0] list[$]);
  fp16_functions::fp16_corner_floats(list);
endfunction

function automatic int fp16_changed_lanes(input payload_t rays[$]);
  return fp16_functions::fp16_changed_lanes(rays);
endfunction
