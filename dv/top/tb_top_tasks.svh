// Common testbench tasks, included in tb_top

int unsigned next_id = 0;

// Direction key examples of the specification: x, y, z, b, face, u bin, v bin, dir
localparam logic [31:0] DIRECTION_EXAMPLES[10][8] = '{
    '{32'h4000_0000, 32'h3F00_0000, 32'hBFC0_0000, 3, 0, 2, 6, 28},
    '{32'h4000_0000, 32'h3F00_0000, 32'hBFC0_0000, 5, 0, 8, 24, 448},
    '{32'h4000_0000, 32'h3F00_0000, 32'hBFC0_0000, 1, 0, 0, 1, 1},
    '{32'h3E80_0000, 32'hC080_0000, 32'h4040_0000, 3, 1, 0, 6, 20},
    '{32'h3F80_0000, 32'h3F80_0000, 32'h3FC0_0000, 3, 2, 5, 5, 51},
    '{32'h3F80_0000, 32'hBF80_0000, 32'h3F00_0000, 3, 0, 7, 4, 58},
    '{32'h7F80_0000, 32'h7E00_0000, 32'h0000_0000, 3, 0, 0, 0, 0},
    '{32'h7F80_0000, 32'hFF80_0000, 32'h3F80_0000, 3, 0, 7, 0, 42},
    '{32'h0080_0000, 32'h0070_0000, 32'h0000_0000, 3, 0, 7, 0, 42},
    '{32'h0000_0000, 32'h8000_0000, 32'h0000_0000, 3, 0, 0, 0, 0}
};

// Model arithmetic against the worked examples of the key definition
function automatic void model_selftest();
  payload_t ray;
  grid_t grid;
  key_t key;
  if (cell_of(32'h40B8_0000, 1, 0) != 2) $fatal(1, "model: 5.75, e 1");
  if (cell_of(32'hC0B8_0000, 1, -10) != 7) $fatal(1, "model: -5.75, e 1");
  if (cell_of(32'h3E99_999A, -2, 0) != 1) $fatal(1, "model: 0.3, e -2");
  if (cell_of(32'h8000_0000, 0, -4) != 4) $fatal(1, "model: -0.0, base -4");
  if (cell_of(32'h7149_F2CA, 0, 0) != 1023) $fatal(1, "model: 1e30");
  if (cell_of(32'h0000_0001, -127, 0) != 0) $fatal(1, "model: smallest denormal");
  if (cell_of(32'h7F80_0000, 0, 5000) != 1023 || cell_of(32'hFF80_0000, 0, -5000) != 0)
    $fatal(1, "model: infinities");
  if (interleave(1, 2, 3) != 29) $fatal(1, "model: Morton example");
  ray = '0;
  ray.user.ctx = 2;
  ray.data[32*LANE_ORIGIN_X+:32] = 32'hC040_0000;
  ray.data[32*LANE_ORIGIN_Y+:32] = 32'h4000_0000;
  ray.data[32*LANE_ORIGIN_Z+:32] = 32'h4040_0000;
  ray.data[32*LANE_DIR_X+:32] = 32'hBF80_0000;
  ray.data[32*LANE_DIR_Y+:32] = 32'h4000_0000;
  ray.data[32*LANE_DIR_Z+:32] = 32'h8000_0000;
  grid.exponent = 0;
  grid.base[0] = -4;
  grid.base[1] = 0;
  grid.base[2] = 0;
  grid.mode = KEY_ORIGIN;
  grid.dir_bits = 3;
  key = key_of(ray, grid);
  if (key != 35'h5_4000_001D) $fatal(1, "model: key example gives 0x%09h", key);

  // Direction key examples: direction, b, then face, bins u and v, and dir
  foreach (DIRECTION_EXAMPLES[i]) begin
    logic [31:0] axes[3];
    int unsigned bits, face, u_bin, v_bin, field;
    axes = '{DIRECTION_EXAMPLES[i][0], DIRECTION_EXAMPLES[i][1], DIRECTION_EXAMPLES[i][2]};
    bits = DIRECTION_EXAMPLES[i][3];
    face = face_of(axes[0], axes[1], axes[2]);
    u_bin = bin_of(axes[face == 0 ? 1 : 0], axes[face], bits);
    v_bin = bin_of(axes[face == 2 ? 1 : 2], axes[face], bits);
    for (int axis = 0; axis < 3; axis++) ray.data[32*(LANE_DIR_X+axis)+:32] = axes[axis];
    field = direction_of(ray.data, bits);
    if (face != DIRECTION_EXAMPLES[i][4] || u_bin != DIRECTION_EXAMPLES[i][5] ||
        v_bin != DIRECTION_EXAMPLES[i][6] ||
        field != (face << (2 * bits) | DIRECTION_EXAMPLES[i][7]))
      $fatal(1, "model: direction example %0d gives face %0d, bins %0d and %0d, field 0x%03h", i,
             face, u_bin, v_bin, field);
  end

  // Full direction key: context 1, cells (512, 0, 0), b 3
  ray = '0;
  ray.user.ctx = 1;
  ray.data[32*LANE_ORIGIN_X+:32] = 32'h4400_0000;
  ray.data[32*LANE_DIR_X+:32] = 32'h4000_0000;
  ray.data[32*LANE_DIR_Y+:32] = 32'h3F00_0000;
  ray.data[32*LANE_DIR_Z+:32] = 32'hBFC0_0000;
  grid.base[0] = 0;
  grid.mode = KEY_DIRECTION;
  grid.dir_bits = 3;
  key = key_of(ray, grid);
  if (key != 35'h2_4720_0000) $fatal(1, "model: direction key example gives 0x%09h", key);

  // A NaN ray keeps its key in direction mode
  ray.data[32*LANE_TMAX+:32] = 32'h7FC0_0000;
  key = key_of(ray, grid);
  if (key != {2'd1, 3'b111, 30'h3FFF_FFFF}) $fatal(1, "model: NaN direction key 0x%09h", key);
endfunction

// Reset for a number of cycles; the model resets with the block
task automatic apply_reset(input int cycles = 8);
  @(posedge clk);
  #(RESET_SKEW);
  rst_n = 1'b0;
  repeat (cycles) @(posedge clk);
  #(RESET_SKEW);
  rst_n = 1'b1;
endtask

task automatic reg_write(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                         input bit expect_error = 0, input logic [3:0] strb = 4'hF);
  u_apb.write(addr, data, expect_error, strb);
endtask

task automatic reg_read(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
  u_apb.read(addr, data);
endtask

task automatic command(input int opcode, input int c, input bit immediate = 0);
  u_apb.write(REG_CMD, 32'(opcode) | (32'(c) << 8), 0, 4'hF, immediate);
endtask

localparam int OP_ENABLE = 1;
localparam int OP_DISABLE = 2;
localparam int OP_FLUSH = 3;
localparam int OP_ABORT = 4;
localparam int OP_SAVE = 5;
localparam int OP_RESTORE = 6;

// ID of release 1.5, as the register table gives it
localparam logic [31:0] ID_RELEASE = 32'h4154_0105;

task automatic configure_context(input int c, input int exponent, input int base_x,
                                 input int base_y, input int base_z, input bit bypass = 0);
  reg_write(ctx_reg(c, REG_CTX_EXP), 32'(exponent) & 32'hFF);
  reg_write(ctx_reg(c, REG_CTX_BASE_X), 32'(base_x) & 32'hFF_FFFF);
  reg_write(ctx_reg(c, REG_CTX_BASE_Y), 32'(base_y) & 32'hFF_FFFF);
  reg_write(ctx_reg(c, REG_CTX_BASE_Z), 32'(base_z) & 32'hFF_FFFF);
  reg_write(ctx_reg(c, REG_CTX_CFG), 32'(bypass));
endtask

// Grid and treelet mode of a context that is DISABLED and holds no slot. It stays disabled,
// so its entries can be written before the ENABLE.
task automatic configure_treelet_context(input int c, input int exponent, input int base_x,
                                         input int base_y, input int base_z,
                                         input bit bypass = 0);
  logic [31:0] key_word;
  key_word = (32'(DIR_BITS_RESET) << 4) | 32'(KEY_TREELET);
  configure_context(c, exponent, base_x, base_y, base_z, bypass);
  reg_write(ctx_reg(c, REG_CTX_KEY), key_word);
  u_apb.read_check(ctx_reg(c, REG_CTX_KEY), key_word);
endtask

// Treelet entry as TREE_LO, then TREE_HI, each refused or not as the caller expects. Both
// words are read back, against the written values when both writes are taken and against
// the scoreboard's table otherwise.
task automatic write_treelet_entry(input int index, input int owner, input int low_x,
                                   input int low_y, input int low_z, input int high_x,
                                   input int high_y, input int high_z, input bit enabled = 1,
                                   input bit low_refused = 0, input bit high_refused = 0);
  logic [31:0] low_word, high_word, value;
  low_word = treelet_low_word(owner, low_x, low_y, low_z);
  high_word = treelet_high_word(enabled, high_x, high_y, high_z);
  reg_write(tree_reg(index, REG_TREE_LO), low_word, low_refused);
  reg_write(tree_reg(index, REG_TREE_HI), high_word, high_refused);
  if (!low_refused && !high_refused) begin
    u_apb.read_check(tree_reg(index, REG_TREE_LO), low_word);
    u_apb.read_check(tree_reg(index, REG_TREE_HI), high_word);
  end else begin
    reg_read(tree_reg(index, REG_TREE_LO), value);
    reg_read(tree_reg(index, REG_TREE_HI), value);
  end
endtask

task automatic random_configuration(input int c, input bit bypass = 0);
  int exponent;
  int span;
  exponent = $urandom_range(0, 4);
  span = 2000 >> exponent;
  configure_context(c, exponent, -int'($urandom_range(0, span)), -int'($urandom_range(0, span)),
                    -int'($urandom_range(0, span)), bypass);
endtask

// Rays close to a state change may be admitted or not, so the model leaves them open; we let
// the change settle before new rays arrive to keep the prediction exact.
task automatic enable(input int c);
  command(OP_ENABLE, c);
  repeat (40) @(posedge clk);
endtask

// Ray with a fresh ID; some reuse an earlier origin and direction signs to make equal keys
payload_t recent[$];

// Rays of contexts in coherent_mask all point into octant 0, as primary rays do
task automatic send_random(input int count, input int context_mask = 4'hF,
                           input int equal_percent = 20, input int coherent_mask = 0);
  payload_t ray;
  for (int i = 0; i < count; i++) begin
    int c;
    do c = $urandom % N_CTX; while (!context_mask[c]);
    ray = make_ray(c, equal_percent);
    if (coherent_mask[c])
      for (int axis = 0; axis < 3; axis++) ray.data[32*(LANE_DIR_X+axis)+31] = 1'b0;
    u_source.push(ray);
  end
endtask

// Wait until the model expects nothing more and every slot is free
task automatic drain(input longint limit = 100_000);
  longint start;
  u_source.wait_idle(limit);
  start = cycle;
  while (u_scoreboard.outstanding() != 0 || u_dut.free_count !== 12'(N_SLOTS)) begin
    @(posedge clk);
    if (cycle - start > limit)
      $fatal(1, "drain: %0d rays still expected and %0d slots free after %0d cycles",
             u_scoreboard.outstanding(), u_dut.free_count, limit);
  end
  repeat (32) @(posedge clk);
endtask

task automatic flush_and_drain(input longint limit = 100_000);
  u_source.wait_idle(limit);
  command(OP_FLUSH, 0);
  drain(limit);
endtask

// Counters over APB against the model's counts
task automatic check_counter(input logic [APB_ADDR_W-1:0] addr, input longint expected,
                             input string name, input longint slack = 0);
  logic [31:0] value;
  reg_read(addr, value);
  if (value < 32'(expected) || value > 32'(expected + slack))
    $fatal(1, "counter %s reads %0d, the model counts %0d (slack %0d)", name, value, expected,
           slack);
endtask

task automatic check_counters();
  logic [31:0] value;

  // The scoreboard sees the engine ends in this read
  reg_read(REG_IRQ_STATUS, value);
  u_scoreboard.final_engine_check();
  u_apb.read_check(REG_SAVE_RECORDS, 0, 32'h0);
  u_apb.read_check(REG_RESTORE_RECORDS, 0, 32'h0);

  check_counter(REG_CNT_RAYS_IN, u_scoreboard.count_in, "CNT_RAYS_IN");
  check_counter(REG_CNT_RAYS_OUT, u_scoreboard.count_out, "CNT_RAYS_OUT");
  check_counter(REG_CNT_PACKETS, u_scoreboard.count_packets, "CNT_PACKETS");
  check_counter(REG_CNT_FULL_PACKETS, u_scoreboard.count_full, "CNT_FULL_PACKETS");
  check_counter(REG_CNT_RAYS_DROPPED, u_scoreboard.count_dropped, "CNT_RAYS_DROPPED");
  check_counter(REG_CNT_NAN_RAYS, u_scoreboard.count_nan, "CNT_NAN_RAYS");
  check_counter(REG_CNT_CLOSE_FILL, u_scoreboard.count_close[CLOSE_FILL], "CNT_CLOSE_FILL");
  check_counter(REG_CNT_CLOSE_MARKER, u_scoreboard.count_close[CLOSE_MARKER], "CNT_CLOSE_MARKER");
  check_counter(REG_CNT_CLOSE_TIMEOUT, u_scoreboard.count_close[CLOSE_TIMEOUT],
                "CNT_CLOSE_TIMEOUT");
  check_counter(REG_CNT_CLOSE_PRESSURE, u_scoreboard.count_close[CLOSE_PRESSURE],
                "CNT_CLOSE_PRESSURE");
  check_counter(REG_CNT_CLOSE_STANDING, u_scoreboard.count_close[CLOSE_STANDING],
                "CNT_CLOSE_STANDING");
  check_counter(REG_CNT_IN_STALL, u_scoreboard.count_in_stall, "CNT_IN_STALL");
  check_counter(REG_CNT_RAYS_IN1, u_scoreboard.count_in1, "CNT_RAYS_IN1");
  check_counter(REG_CNT_IN1_STALL, u_scoreboard.count_in1_stall, "CNT_IN1_STALL");
  check_counter(REG_CNT_OUT_STALL, u_scoreboard.count_out_stall, "CNT_OUT_STALL");
  check_counter(REG_CNT_RAYS_SAVED, u_scoreboard.count_saved, "CNT_RAYS_SAVED");
  check_counter(REG_CNT_RAYS_RESTORED, u_scoreboard.count_restored, "CNT_RAYS_RESTORED");
endtask

// Quiescent block: all slots free, nothing held, the model empty
task automatic check_idle();
  u_apb.read_check(REG_FREE_COUNT, N_SLOTS, 32'hFFF);
  for (int c = 0; c < N_CTX; c++) u_apb.read_check(ctx_reg(c, REG_CTX_OCC), 0, 32'hFFF);
  u_apb.read_check(REG_STATUS, 0, 32'h1C00);
endtask

task automatic finish(input string name);
  u_source.wait_idle();
  u_source1.wait_idle();
  repeat (16) @(posedge clk);
  u_scoreboard.final_check();
  check_idle();
  check_counters();
  hit_finish_checks();
  $display("PASS %s", name);
  $finish;
endtask

// Start from reset with the usual setup
task automatic start_test(input longint limit);
  watchdog_limit = limit;
  apply_reset(8);
  repeat (2) @(posedge clk);
endtask

task automatic wait_irq_bit(input int bit_index, input longint limit);
  logic [31:0] value;
  longint start;
  start = cycle;
  do begin
    reg_read(REG_IRQ_STATUS, value);
    if (cycle - start > limit)
      $fatal(1, "IRQ_STATUS bit %0d not set within %0d cycles", bit_index, limit);
  end while (!value[bit_index]);
endtask

// Save and restore

task automatic start_save(input int c, input logic [31:0] addr);
  reg_write(REG_SAVE_ADDR, addr);
  command(OP_SAVE, c);
endtask

task automatic start_restore(input int c, input logic [31:0] addr, input int count);
  reg_write(REG_RESTORE_ADDR, addr);
  reg_write(REG_RESTORE_COUNT, 32'(count));
  command(OP_RESTORE, c);
endtask

task automatic wait_save_end(input int c, input longint limit, output bit error);
  logic [31:0] value, seen;
  longint start;
  start = cycle;
  do begin
    reg_read(REG_IRQ_STATUS, value);
    seen = value & ((32'd1 << (IRQ_SAVE_DONE_LSB + c)) | (32'd1 << IRQ_SAVE_ERROR));
    if (seen == 0 && cycle - start > limit)
      $fatal(1, "save of context %0d did not end within %0d cycles", c, limit);
  end while (seen == 0);
  reg_write(REG_IRQ_STATUS, seen);
  error = seen[IRQ_SAVE_ERROR];
endtask

task automatic wait_restore_end(input longint limit, output bit error);
  logic [31:0] value, seen;
  longint start;
  start = cycle;
  do begin
    reg_read(REG_IRQ_STATUS, value);
    seen = value & ((32'd1 << IRQ_RESTORE_DONE) | (32'd1 << IRQ_RESTORE_ERROR));
    if (seen == 0 && cycle - start > limit)
      $fatal(1, "restore did not end within %0d cycles", limit);
  end while (seen == 0);
  reg_write(REG_IRQ_STATUS, seen);
  error = seen[IRQ_RESTORE_ERROR];
endtask

// The simulator inlines a module function at every call but compiles a class method once,
// so functions called from many places are static methods of a class, each with a
// forwarder of the same name. Tasks stay in the module, because with waits inside class
// methods the same seed gave other stimulus, as the processes then resume in another order
// and draw from the shared random sequence in another order.
class common_functions;
  static function logic [APB_ADDR_W-1:0] ctx_reg(input int c, input logic [APB_ADDR_W-1:0] offset);
    return REG_CTX_BASE + APB_ADDR_W'(c * REG_CTX_STRIDE) + offset;
  endfunction

  static function logic [APB_ADDR_W-1:0] tree_reg(input int index,
                                                  input logic [APB_ADDR_W-1:0] offset);
    return REG_TREE_BASE + APB_ADDR_W'(index * REG_TREE_STRIDE) + offset;
  endfunction

  static function payload_t make_ray(input int c, input int equal_percent = 0);
    payload_t ray;
    ray = random_ray(next_id, c);
    next_id++;
    if (next_id > 65535) $fatal(1, "testbench: ray IDs exhausted, they must stay unique in a test");
    if (recent.size() != 0 && ($urandom % 100) < equal_percent) begin
      payload_t earlier;
      earlier = recent[$urandom % recent.size()];
      ray.data[95:0] = earlier.data[95:0];
      for (int axis = 0; axis < 3; axis++)
        ray.data[32*(LANE_DIR_X+axis)+31] = earlier.data[32*(LANE_DIR_X+axis)+31];
    end
    recent.push_back(ray);
    if (recent.size() > 64) void'(recent.pop_front());
    return ray;
  endfunction
endclass

function automatic logic [APB_ADDR_W-1:0] ctx_reg(input int c, input logic [APB_ADDR_W-1:0] offset);
  return common_functions::ctx_reg(c, offset);
endfunction

function automatic logic [APB_ADDR_W-1:0] tree_reg(input int index,
                                                   input logic [APB_ADDR_W-1:0] offset);
  return common_functions::tree_reg(index, offset);
endfunction

function automatic payload_t make_ray(input int c, input int equal_percent = 0);
  return common_functions::make_ray(c, equal_percent);
endfunction

// Ray input ownership

// A PORT change is taken only while the context is disabled, holds no slot and holds no hit.
// Callers change PORT with the context settled, so the flags read just before the write are
// those of its decode cycle.
function automatic bit port_change_allowed(input int c);
  return u_dut.ctx_state[c] == CTX_DISABLED && u_dut.occupancy[c] == 0 &&
         u_dut.hits_held[c] == 0;
endfunction

task automatic set_ctx_port(input int c, input bit port);
  logic [31:0] old_word, word;
  bit refused;
  reg_read(ctx_reg(c, REG_CTX_CFG), old_word);
  refused = old_word[CTX_CFG_PORT_BIT] != port && !port_change_allowed(c);
  word = old_word & (32'd1 << CTX_CFG_BYPASS_BIT);
  word |= 32'(port) << CTX_CFG_PORT_BIT;
  reg_write(ctx_reg(c, REG_CTX_CFG), word, refused);
  if (refused) begin
    u_apb.read_check(ctx_reg(c, REG_CTX_CFG), old_word, 32'h3);
    $fatal(1, "set_ctx_port: PORT %0d of context %0d refused, state %0d, CTX_OCC %0d, HIT_HELD %0d",
           port, c, u_dut.ctx_state[c], u_dut.occupancy[c], u_dut.hits_held[c]);
  end
  u_apb.read_check(ctx_reg(c, REG_CTX_CFG), word, 32'h3);
  u_scoreboard.port_written(c, port);
endtask

// A PORT change that must be refused, with BYPASS flipped in the same write
task automatic expect_port_refused(input int c, input bit port);
  logic [31:0] old_word, word, new_word;
  reg_read(ctx_reg(c, REG_CTX_CFG), old_word);
  if (old_word[CTX_CFG_PORT_BIT] == port)
    $fatal(1, "expect_port_refused: context %0d already has PORT %0d", c, port);
  if (port_change_allowed(c))
    $fatal(1, "expect_port_refused: context %0d is disabled and empty, the change is legal", c);
  word = (~old_word) & (32'd1 << CTX_CFG_BYPASS_BIT);
  word |= 32'(port) << CTX_CFG_PORT_BIT;
  reg_write(ctx_reg(c, REG_CTX_CFG), word, 1);
  reg_read(ctx_reg(c, REG_CTX_CFG), new_word);
  if (new_word[1:0] !== old_word[1:0])
    $fatal(1, "expect_port_refused: CTX_CFG of context %0d went from 0x%08h to 0x%08h", c, old_word,
           new_word);
  u_scoreboard.port_written(c, old_word[CTX_CFG_PORT_BIT]);
endtask
