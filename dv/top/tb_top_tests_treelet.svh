// Top-level tests of treelet keys and the treelet table

// Treelet table as written
logic [31:0] tree_low_mirror[N_TREELETS];
logic [31:0] tree_high_mirror[N_TREELETS];

localparam logic [31:0] TREE_LOW_AT_RESET = 32'h3FFF_FFFF;
localparam logic [31:0] TREE_HIGH_UNUSED = 32'h4000_0000;
localparam int NO_MATCH = 31;

// Reset, with the key log on
task automatic treelet_start(input longint limit);
  start_test(limit);
  reset_tree_mirror();
  for (int c = 0; c < N_CTX; c++) begin
    key_grid[c].exponent = 0;
    key_grid[c].base = '{0, 0, 0};
    key_grid[c].mode = KEY_ORIGIN;
    key_grid[c].dir_bits = 3;
  end
  expected_key.delete();
  key_log_on = 1;
  clear_key_log();
endtask

// One table word, read back after the write
task automatic tree_word_write(input int entry, input bit high, input logic [31:0] data,
                               input bit refused = 0, input logic [3:0] strb = 4'hF);
  logic [31:0] merged;
  merged = high ? tree_high_mirror[entry] : tree_low_mirror[entry];
  for (int b = 0; b < 4; b++) if (strb[b]) merged[8*b+:8] = data[8*b+:8];
  reg_write(tree_address(entry, high), data, refused, strb);
  if (!refused) begin
    if (high) tree_high_mirror[entry] = merged & ~TREE_HIGH_UNUSED;
    else tree_low_mirror[entry] = merged;
  end
  u_apb.read_check(tree_address(entry, high),
                   high ? tree_high_mirror[entry] : tree_low_mirror[entry]);
endtask

// Table writes are queued and then made from one call site, which keeps the tests' code small
typedef struct {
  int entry;
  bit high;
  logic [31:0] data;
  bit refused;
  logic [3:0] strb;
} tree_write_t;

tree_write_t queued_words[$];

function automatic void queue_word_write(input int entry, input bit high, input logic [31:0] data,
                                         input bit refused = 0, input logic [3:0] strb = 4'hF);
  queued_words.push_back('{entry: entry, high: high, data: data, refused: refused, strb: strb});
endfunction

function automatic void queue_entry_write(input int entry, input int owner, input bit enabled,
                                          input int low_x, input int low_y, input int low_z,
                                          input int high_x, input int high_y, input int high_z);
  queue_word_write(entry, 0, tree_low_word(owner, low_x, low_y, low_z));
  queue_word_write(entry, 1, tree_high_word(enabled, high_x, high_y, high_z));
endfunction

task automatic write_queued_words();
  while (queued_words.size() != 0) begin
    tree_write_t word;
    word = queued_words.pop_front();
    tree_word_write(word.entry, word.high, word.data, word.refused, word.strb);
  end
endtask

task automatic tree_entry_write(input int entry, input int owner, input bit enabled,
                                input int low_x, input int low_y, input int low_z,
                                input int high_x, input int high_y, input int high_z);
  queue_entry_write(entry, owner, enabled, low_x, low_y, low_z, high_x, high_y, high_z);
  write_queued_words();
endtask

// Expected keys, apart from the reference model

task automatic treelet_send(input payload_t ray);
  treelet_expect(ray, int'(ray.user.ctx));
  key_sent.push_back(ray);
  u_source.push(ray);
endtask

// Stimulus

// The caller gives the treelet from the specification, and our arithmetic must agree
task automatic send_treelet_origin(input string name, input int c, input logic [31:0] x,
                                   input logic [31:0] y, input logic [31:0] z,
                                   input int expected_t);
  payload_t ray;
  int t;
  ray = treelet_ray(c, x, y, z, octant_direction($urandom % 8));
  t = treelet_index_of(ray, c);
  if (t != expected_t)
    $fatal(1, "%s: testbench puts origin (0x%08h, 0x%08h, 0x%08h) of context %0d in treelet %0d, expected %0d",
           name, x, y, z, c, t, expected_t);
  treelet_send(ray);
endtask

task automatic send_treelet_cell(input string name, input int c, input real x, input real y,
                                 input real z, input int expected_t);
  send_treelet_origin(name, c, grid_float(c, 0, x), grid_float(c, 1, y), grid_float(c, 2, z),
                      expected_t);
endtask

// Random table, with every owner idle
task automatic random_tree_table(input int owners);
  for (int i = 0; i < N_TREELETS; i++) begin
    int owner;
    int low[3], high[3];
    bit enabled;
    random_tree_entry(owners, owner, low, high, enabled);
    tree_entry_write(i, owner, enabled, low[0], low[1], low[2], high[0], high[1], high[2]);
  end
endtask

// Cases that treelet_random builds into its table for two of its treelet-mode contexts
typedef enum int {
  CASE_OVERLAP,
  CASE_OTHER_OWNER,
  CASE_DISABLED,
  CASE_OUTSIDE,
  CASE_CLAMPED,
  N_TREELET_CASES
} treelet_case_e;

localparam string TREELET_CASE_NAMES[N_TREELET_CASES] = '{
    "overlap", "other_owner", "disabled", "outside", "clamped"
};

// Per context: the overlapping pair of entries, and the cells held by both of them, by a
// disabled entry of the context alone, by an entry of another context alone and by no entry
int case_pair[N_CTX][2];
int case_cells[N_CTX][4][3];
int treelet_case_count[N_TREELET_CASES];

// A random table around seven cells, each with a different value on every axis. For each
// context in steered, two enabled entries share one cell, a disabled entry of the context
// holds the next and an enabled entry of another context the third. Every other entry is
// drawn as in random_tree_table and then cut back so that it holds none of the seven, and
// the last of them lies outside every entry.
task automatic steered_tree_table(input int steered[2]);
  int owner[N_TREELETS];
  bit enabled[N_TREELETS];
  int low[N_TREELETS][3], high[N_TREELETS][3];
  int around[N_TREELETS];
  int points[7][3];
  int slots[$];

  for (int i = 0; i < N_TREELETS; i++) begin
    int box_low[3], box_high[3];
    random_tree_entry(4'hF, owner[i], box_low, box_high, enabled[i]);
    low[i] = box_low;
    high[i] = box_high;
    around[i] = -1;
  end
  for (int axis = 0; axis < 3; axis++) begin
    int values[$];
    values.delete();
    while (values.size() < 7) begin
      int value;
      bit taken;
      value = $urandom_range(0, 1023);
      taken = 0;
      foreach (values[n]) if (values[n] == value) taken = 1;
      if (!taken) values.push_back(value);
    end
    foreach (values[n]) points[n][axis] = values[n];
  end

  // Special entries in random slots
  for (int i = 0; i < N_TREELETS; i++) slots.push_back(i);
  slots.shuffle();
  foreach (steered[s]) begin
    int c, first, second;
    c = steered[s];
    first = slots[4*s] < slots[4*s+1] ? slots[4*s] : slots[4*s+1];
    second = slots[4*s] < slots[4*s+1] ? slots[4*s+1] : slots[4*s];
    case_pair[c] = '{first, second};
    for (int n = 0; n < 3; n++) case_cells[c][n] = points[3*s+n];
    case_cells[c][3] = points[6];
    for (int n = 0; n < 4; n++) begin
      int entry, box_low[3], box_high[3];
      entry = n == 0 ? first : n == 1 ? second : slots[4*s+n];
      box_around(points[3*s+(n < 2 ? 0 : n - 1)], box_low, box_high);
      low[entry] = box_low;
      high[entry] = box_high;
    end
    // The lower entry of the pair reaches x cell 0, so that an origin clamped there lands in it
    low[first][0] = 0;
    around[first] = 3 * s;
    around[second] = 3 * s;
    around[slots[4*s+2]] = 3 * s + 1;
    around[slots[4*s+3]] = 3 * s + 2;
    owner[first] = c;
    owner[second] = c;
    owner[slots[4*s+2]] = c;
    owner[slots[4*s+3]] = (c + 1 + $urandom % (N_CTX - 1)) % N_CTX;
    enabled[first] = 1;
    enabled[second] = 1;
    enabled[slots[4*s+2]] = 0;
    enabled[slots[4*s+3]] = 1;
  end

  // Cut every entry clear of the cells it is not built around
  for (int i = 0; i < N_TREELETS; i++)
    for (int n = 0; n < 7; n++)
      if (n != around[i] && cells_inside(points[n], low[i], high[i])) begin
        int axis;
        if (around[i] >= 0) begin
          // Keep the built-around cell, and the x reach of the pair's lower entry
          axis = 1 + $urandom % 2;
          if (points[n][axis] < points[around[i]][axis]) low[i][axis] = points[n][axis] + 1;
          else high[i][axis] = points[n][axis] - 1;
        end else begin
          axis = $urandom % 3;
          if (points[n][axis] - low[i][axis] >= high[i][axis] - points[n][axis])
            high[i][axis] = points[n][axis] - 1;
          else low[i][axis] = points[n][axis] + 1;
        end
      end

  for (int i = 0; i < N_TREELETS; i++)
    queue_entry_write(i, owner[i], enabled[i], low[i][0], low[i][1], low[i][2], high[i][0],
                      high[i][1], high[i][2]);
  write_queued_words();
endtask

// Rays of the steered contexts at the cells of each case, or random treelet traffic
task automatic send_treelet_cases(input int count, input int steered[2]);
  for (int n = 0; n < count; n++) begin
    if ($urandom % 100 < 20) treelet_send(treelet_case_ray(steered[$urandom%2], $urandom % 5));
    else send_treelet_mix(1, 4'hF);
    count_treelet_case(key_sent[$]);
  end
endtask

// Checks

// One flushed batch of count rays
task automatic flush_one_batch(input int count, input longint limit = 100_000);
  u_source.wait_idle();
  u_scoreboard.predicted_sizes.push_back(count);
  u_scoreboard.predicted_causes.push_back(CLOSE_MARKER);
  command(OP_FLUSH, 0);
  drain(limit);
endtask

// One treelet per packet of a treelet-mode context
task automatic check_treelet_packets(input string name);
  int first;
  first = 0;
  foreach (key_beats[i]) begin
    int c;
    key_t key, head;
    c = int'(key_beats[i].user.ctx);
    key = expected_key[int'(key_beats[i].user.ray_id)];
    head = expected_key[int'(key_beats[first].user.ray_id)];
    if (key_grid[c].mode == KEY_TREELET && key.morton[29:25] != head.morton[29:25])
      $fatal(1, "%s: ray ID 0x%04h of treelet %0d shares a packet with ray ID 0x%04h of treelet %0d",
             name, key_beats[i].user.ray_id, key.morton[29:25], key_beats[first].user.ray_id,
             head.morton[29:25]);
    if (key_beat_last[i]) first = i + 1;
  end
endtask

task automatic expect_register(input string name, input logic [APB_ADDR_W-1:0] addr,
                               input logic [31:0] expected);
  logic [31:0] value;
  reg_read(addr, value);
  if (value !== expected)
    $fatal(1, "%s: register 0x%03h reads 0x%08h, expected 0x%08h", name, addr, value, expected);
endtask

task automatic expect_grid(input string name, input int c);
  logic [APB_ADDR_W-1:0] offsets[4] = '{REG_CTX_EXP, REG_CTX_BASE_X, REG_CTX_BASE_Y, REG_CTX_BASE_Z};
  logic [31:0] values[4];
  values[0] = 32'(unsigned'(key_grid[c].exponent)) & 32'hFF;
  for (int axis = 0; axis < 3; axis++)
    values[axis+1] = 32'(unsigned'(key_grid[c].base[axis])) & 32'hFF_FFFF;
  foreach (offsets[i]) expect_register(name, ctx_reg(c, offsets[i]), values[i]);
endtask

// Register map of release 1.3
task automatic test_treelet_registers();
  string name;
  logic [APB_ADDR_W-1:0] unmapped[5] = '{12'h2FC, 12'h380, 12'h384, 12'h3FC, 12'h400};
  name = "treelet_registers";
  treelet_start(40_000);

  // Reset values
  expect_register(name, REG_ID, ID_RELEASE);
  for (int round = 0; round < 2; round++) begin
    for (int i = 0; i < N_TREELETS; i++) begin
      expect_register(name, tree_address(i, 0), 32'h3FFF_FFFF);
      expect_register(name, tree_address(i, 1), 32'h0000_0000);
    end
    for (int c = 0; c < N_CTX; c++) begin
      expect_register(name, ctx_reg(c, REG_CTX_KEY), 32'h30);
      expect_grid(name, c);
    end
    if (round != 0) break;

    // MODE and DIR_BITS on an idle context
    reg_write(ctx_reg(0, REG_CTX_KEY), 32'h33, 1);
    reg_write(ctx_reg(0, REG_CTX_KEY), 32'h02, 1);
    reg_write(ctx_reg(0, REG_CTX_KEY), 32'h62, 1);
    reg_write(ctx_reg(0, REG_CTX_KEY), 32'h03, 1);
    expect_register(name, ctx_reg(0, REG_CTX_KEY), 32'h30);
    reg_write(ctx_reg(0, REG_CTX_KEY), 32'h32);
    expect_register(name, ctx_reg(0, REG_CTX_KEY), 32'h32);
    reg_write(ctx_reg(0, REG_CTX_KEY), 32'hFFFF_FF9E);
    expect_register(name, ctx_reg(0, REG_CTX_KEY), 32'h12);
    reg_write(ctx_reg(0, REG_CTX_KEY), 32'hFFFF_FFF3, 1, 4'b0001);
    reg_write(ctx_reg(0, REG_CTX_KEY), 32'h0000_0003, 0, 4'b0010);
    expect_register(name, ctx_reg(0, REG_CTX_KEY), 32'h12);
    reg_write(ctx_reg(0, REG_CTX_KEY), 32'h0000_0031, 0, 4'b0001);
    expect_register(name, ctx_reg(0, REG_CTX_KEY), 32'h31);
    for (int c = 1; c < N_CTX; c++) begin
      reg_write(ctx_reg(c, REG_CTX_KEY), 32'h53, 1);
      reg_write(ctx_reg(c, REG_CTX_KEY), 32'h52);
      expect_register(name, ctx_reg(c, REG_CTX_KEY), 32'h52);
      reg_write(ctx_reg(c, REG_CTX_KEY), 32'h13, 1);
      expect_register(name, ctx_reg(c, REG_CTX_KEY), 32'h52);
    end

    // Every entry with its own pattern, then all read back, so no two words alias
    for (int i = 0; i < N_TREELETS; i++) begin
      queue_word_write(i, 0, 32'h9C5A_3E71 ^ (32'(i) * 32'h0301_0407));
      queue_word_write(i, 1, ~(32'h9C5A_3E71 ^ (32'(i) * 32'h0301_0407)));
      write_queued_words();
    end
    for (int i = 0; i < N_TREELETS; i++) begin
      expect_register(name, tree_address(i, 0), tree_low_mirror[i]);
      expect_register(name, tree_address(i, 1), tree_high_mirror[i]);
    end

    // Byte strobes
    queue_word_write(3, 0, 32'hFFFF_FFFF, 0, 4'b0101);
    queue_word_write(3, 0, 32'h0000_0000, 0, 4'b1000);
    queue_word_write(3, 1, 32'hC000_0000, 0, 4'b1000);
    queue_word_write(3, 1, 32'h4000_0000, 0, 4'b1000);
    queue_word_write(3, 1, 32'h1234_5678, 0, 4'b0000);
    queue_word_write(15, 1, 32'hFFFF_FFFF, 0, 4'b0010);
    queue_word_write(15, 0, 32'h5555_AAAA, 0, 4'b1100);
    write_queued_words();

    // Unaligned and unmapped neighbours change nothing
    for (int offset = 1; offset < 4; offset++) begin
      u_apb.read_check(tree_address(0, 0) + APB_ADDR_W'(offset), 0, 0, 1);
      reg_write(tree_address(0, 0) + APB_ADDR_W'(offset), 32'h0, 1);
      reg_write(tree_address(15, 1) + APB_ADDR_W'(offset), 32'h0, 1);
    end
    foreach (unmapped[i]) begin
      u_apb.read_check(unmapped[i], 0, 0, 1);
      reg_write(unmapped[i], 32'hFFFF_FFFF, 1);
    end
    for (int i = 0; i < N_TREELETS; i++) begin
      expect_register(name, tree_address(i, 0), tree_low_mirror[i]);
      expect_register(name, tree_address(i, 1), tree_high_mirror[i]);
    end

    // A reset brings every value back
    repeat (4) @(posedge clk);
    apply_reset(8);
    repeat (2) @(posedge clk);
    reset_tree_mirror();
  end
  key_log_on = 0;
endtask

// Key examples of the specification, then without entry 0
task automatic test_treelet_examples();
  string name;
  logic [34:0] example_keys[6] = '{
      35'h2_0000_054E, 35'h2_0000_0569, 35'h2_0600_1F81, 35'h2_3E00_0560, 35'h2_3E00_0520,
      35'h2_3F24_9769
  };
  logic [34:0] without_entry_0[6] = '{
      35'h2_3E00_054E, 35'h2_0600_0569, 35'h2_0600_1F81, 35'h2_3E00_0560, 35'h2_3E00_0520,
      35'h2_3F24_9769
  };
  real positions[6][3] = '{
      '{12.5, 20.0, 39.9},
      '{15.0, 25.0, 35.0},
      '{50.0, 50.0, 50.0},
      '{9.99, 25.0, 35.0},
      '{-1.0, 25.0, 35.0},
      '{0.0, 25.0, 35.0}
  };
  logic [95:0] directions[2];
  name = "treelet_examples";
  directions[0] = direction(FLOAT_ONE, FLOAT_ONE, FLOAT_ONE);
  directions[1] = direction(FLOAT_ONE | FLOAT_SIGN, 32'h4000_0000, FLOAT_NEG_ZERO);
  treelet_start(60_000);
  configure_keys(1, KEY_TREELET, 3, 0, 0, 0, 0);
  queue_entry_write(0, 1, 1, 10, 20, 30, 19, 29, 39);
  queue_entry_write(3, 1, 1, 15, 0, 0, 100, 100, 100);
  write_queued_words();
  for (int round = 0; round < 3; round++) begin
    if (round == 1) tree_word_write(0, 0, tree_low_word(2, 10, 20, 30));
    if (round == 2) tree_entry_write(0, 1, 0, 10, 20, 30, 19, 29, 39);
    enable(1);
    clear_key_log();
    foreach (positions[i]) begin
      for (int octant = 0; octant < 2; octant++) begin
        payload_t ray;
        logic [34:0] expected;
        ray = treelet_ray(1, float_bits(positions[i][0]), float_bits(positions[i][1]),
                          float_bits(positions[i][2]), directions[octant]);
        if (i == 5) ray.data[32*LANE_ORIGIN_X+:32] = FLOAT_INF;
        expected = round == 0 ? example_keys[i] : without_entry_0[i];
        if (octant == 1) expected[32:30] = 3'b101;
        if (treelet_key_of(ray, 1) != expected)
          $fatal(1, "%s: testbench key 0x%09h for example %0d in round %0d, the specification gives 0x%09h",
                 name, treelet_key_of(ray, 1), i, round, expected);
        treelet_send(ray);
      end
    end
    flush_one_batch(12);
    check_batch_order(name);
    check_output_keys(name, 4'b0010);
    command(OP_DISABLE, 1);
    repeat (8) @(posedge clk);
  end
  key_log_on = 0;
endtask

// The corner tasks list their origins first and send them from one call site. The simulator
// inlines every call of a task into the test's function, and about 80 sends made that one
// function take most of the testbench's compile time.
typedef struct {
  int c;
  logic [31:0] x;
  logic [31:0] y;
  logic [31:0] z;
  int expected;
} corner_point_t;

corner_point_t corner_points[$];

task automatic send_corner_points(input string name);
  foreach (corner_points[i])
    send_treelet_origin(name, corner_points[i].c, corner_points[i].x, corner_points[i].y,
                        corner_points[i].z, corner_points[i].expected);
  corner_points.delete();
endtask

// Directed origins of round 0
task automatic corner_points_table(input string name);
  int low[3] = '{100, 200, 300};
  int high[3] = '{140, 260, 330};
  real middle[3] = '{120.5, 230.5, 315.5};

  // Box A (entry 2): every face, its lowest and highest float, and the floats one cell out
  for (int axis = 0; axis < 3; axis++) begin
    logic [31:0] origin[3];
    for (int side = 0; side < 4; side++) begin
      for (int other = 0; other < 3; other++) origin[other] = grid_float(1, other, middle[other]);
      case (side)
        0: origin[axis] = grid_float(1, axis, real'(low[axis]));
        1: origin[axis] = float_below(grid_float(1, axis, real'(low[axis])));
        2: origin[axis] = float_below(grid_float(1, axis, real'(high[axis] + 1)));
        default: origin[axis] = grid_float(1, axis, real'(high[axis] + 1));
      endcase
      add_corner_origin(1, origin[0], origin[1], origin[2], side[0] ? NO_MATCH : 2);
    end
  end
  add_corner_cell(1, 100.0, 200.0, 300.0, 2);
  add_corner_cell(1, 140.5, 260.5, 330.5, 2);

  // Overlaps: A with entry 5, entry 1 inside entry 5
  add_corner_cell(1, 135.5, 250.5, 325.5, 2);
  add_corner_cell(1, 135.5, 250.5, 320.0, 2);
  add_corner_cell(1, 160.5, 280.5, 350.5, 5);
  add_corner_cell(1, 172.5, 292.5, 392.5, 1);
  add_corner_cell(1, 176.5, 292.5, 392.5, 5);

  // Entry 4 is empty on y
  add_corner_cell(1, 20.5, 7.5, 20.5, NO_MATCH);
  add_corner_cell(1, 20.5, 5.5, 20.5, NO_MATCH);
  add_corner_cell(1, 20.5, 10.5, 20.5, NO_MATCH);

  // Entries of contexts 0 and 2 and a disabled entry
  add_corner_cell(1, 95.5, 195.5, 295.5, NO_MATCH);
  add_corner_cell(1, 610.5, 610.5, 610.5, NO_MATCH);
  add_corner_cell(1, 660.5, 660.5, 660.5, 9);

  // Entry 7 at x = 0 and entry 8 at x = 1023, with origins clamped onto them
  add_corner_cell(1, 0.0, 420.5, 420.5, 7);
  add_corner_cell(1, 0.5, 420.5, 420.5, 7);
  add_corner_origin(1, float_below(grid_float(1, 0, 0.0)), grid_float(1, 1, 420.5),
                    grid_float(1, 2, 420.5), NO_MATCH);
  add_corner_cell(1, -1.0e6, 420.5, 420.5, NO_MATCH);
  add_corner_origin(1, FLOAT_NEG_INF, grid_float(1, 1, 420.5), grid_float(1, 2, 420.5),
                    NO_MATCH);
  add_corner_cell(1, 1023.0, 510.5, 510.5, 8);
  add_corner_cell(1, 1023.5, 510.5, 510.5, 8);
  add_corner_cell(1, 1024.0, 510.5, 510.5, NO_MATCH);
  add_corner_cell(1, 5000.0, 510.5, 510.5, NO_MATCH);
  add_corner_origin(1, FLOAT_INF, grid_float(1, 1, 510.5), grid_float(1, 2, 510.5),
                    NO_MATCH);
  add_corner_origin(1, FLOAT_MAX, grid_float(1, 1, 510.5), grid_float(1, 2, 510.5),
                    NO_MATCH);

  // Entry 12 is the single cell at the grid's low corner, entry 13 a single cell inside
  add_corner_cell(1, 0.0, 0.0, 0.0, 12);
  add_corner_cell(1, 0.5, 0.5, 0.5, 12);
  for (int axis = 0; axis < 3; axis++) begin
    logic [31:0] origin[3];
    for (int other = 0; other < 3; other++) origin[other] = grid_float(1, other, 0.0);
    origin[axis] = float_below(origin[axis]);
    add_corner_origin(1, origin[0], origin[1], origin[2], NO_MATCH);
  end
  add_corner_cell(1, 300.5, 300.5, 300.5, 13);
  add_corner_cell(1, 300.5, 300.5, 299.5, NO_MATCH);
  add_corner_cell(1, 301.0, 300.5, 300.5, NO_MATCH);

  // Entry 15 alone
  add_corner_cell(1, 925.5, 125.5, 125.5, 15);

  // Zeros and denormals land on box A's low corner, the negative denormal one cell out
  add_corner_origin(1, FLOAT_ZERO, FLOAT_ZERO, FLOAT_ZERO, 2);
  add_corner_origin(1, FLOAT_NEG_ZERO, FLOAT_NEG_ZERO, FLOAT_NEG_ZERO, 2);
  add_corner_origin(1, FLOAT_NEG_ZERO, FLOAT_ZERO, FLOAT_NEG_ZERO, 2);
  add_corner_origin(1, FLOAT_ZERO, grid_float(1, 1, 230.5), FLOAT_NEG_ZERO, 2);
  add_corner_origin(1, 32'h0000_0001, FLOAT_ZERO, 32'h007F_FFFF, 2);
  add_corner_origin(1, 32'h8000_0001, FLOAT_ZERO, FLOAT_ZERO, NO_MATCH);
  add_corner_origin(1, FLOAT_ZERO, 32'h8000_0001, FLOAT_ZERO, NO_MATCH);

  // Infinities
  add_corner_origin(1, FLOAT_INF, grid_float(1, 1, 230.5), grid_float(1, 2, 315.5),
                    NO_MATCH);
  add_corner_origin(1, grid_float(1, 0, 120.5), FLOAT_INF, grid_float(1, 2, 315.5),
                    NO_MATCH);
  add_corner_origin(1, grid_float(1, 0, 120.5), grid_float(1, 1, 230.5), FLOAT_NEG_INF,
                    NO_MATCH);
  add_corner_origin(1, FLOAT_INF, FLOAT_INF, FLOAT_INF, NO_MATCH);

  // Context 2 owns entries 0 and 10
  add_corner_cell(2, 95.5, 195.5, 295.5, 0);
  add_corner_cell(2, 150.5, 250.5, 350.5, 0);
  add_corner_cell(2, 10.5, 10.5, 10.5, 10);
  add_corner_cell(2, 1023.5, 5.5, 5.5, 10);
  add_corner_cell(2, 1024.0, 5.5, 5.5, NO_MATCH);
  add_corner_cell(2, -0.5, 5.5, 5.5, NO_MATCH);
  send_corner_points(name);
endtask

task automatic corner_points_nested(input string name);
  add_corner_cell(1, 75.5, 150.5, 150.5, 0);
  add_corner_cell(1, 50.0, 100.0, 100.0, 0);
  add_corner_cell(1, 75.5, 200.5, 200.5, 0);
  add_corner_cell(1, 49.5, 150.5, 150.5, NO_MATCH);
  for (int i = 0; i < N_TREELETS; i++) begin
    add_corner_cell(1, real'(100 + 20 * i), 150.5, 150.5, i);
    add_corner_cell(1, real'(100 + 20 * i) + 0.5, 150.5, 150.5, i);
    add_corner_cell(1, real'(101 + 20 * i), 150.5, 150.5, i == 15 ? NO_MATCH : i + 1);
  end
  add_corner_cell(1, 400.5, 150.5, 150.5, 15);
  add_corner_cell(1, 400.5, 201.0, 150.5, NO_MATCH);
  add_corner_cell(2, 75.5, 150.5, 150.5, NO_MATCH);
  add_corner_cell(2, 400.5, 150.5, 150.5, NO_MATCH);
  send_corner_points(name);
endtask

task automatic test_treelet_corners();
  string name;
  int count;
  name = "treelet_corners";
  treelet_start(150_000);
  for (int round = 0; round < 2; round++) begin
    if (round == 0) begin
      configure_keys(0, KEY_ORIGIN, 3, 0, -500, -500, -500);
      configure_keys(1, KEY_TREELET, 3, 1, -100, -200, -300);
      configure_keys(2, KEY_TREELET, 3, 0, 0, 0, 0);
      configure_keys(3, KEY_DIRECTION, 2, 0, -200, -200, -200);
      queue_entry_write(0, 2, 1, 90, 190, 290, 200, 300, 400);
      queue_entry_write(1, 1, 1, 170, 290, 390, 175, 295, 395);
      queue_entry_write(2, 1, 1, 100, 200, 300, 140, 260, 330);
      queue_entry_write(3, 0, 1, 0, 0, 0, 1023, 1023, 1023);
      queue_entry_write(4, 1, 1, 10, 10, 10, 50, 5, 50);
      queue_entry_write(5, 1, 1, 130, 240, 320, 180, 300, 400);
      queue_entry_write(6, 1, 0, 600, 600, 600, 700, 700, 700);
      queue_entry_write(7, 1, 1, 0, 400, 400, 20, 450, 450);
      queue_entry_write(8, 1, 1, 1000, 500, 500, 1023, 520, 520);
      queue_entry_write(9, 1, 1, 650, 650, 650, 800, 800, 800);
      queue_entry_write(10, 2, 1, 0, 0, 0, 1023, 1023, 1023);
      queue_entry_write(11, 3, 1, 0, 0, 0, 1023, 1023, 1023);
      queue_entry_write(12, 1, 1, 0, 0, 0, 0, 0, 0);
      queue_entry_write(13, 1, 1, 300, 300, 300, 300, 300, 300);
      queue_entry_write(15, 1, 1, 900, 100, 100, 950, 150, 150);
      write_queued_words();
      reg_write(REG_PREFIX, 5);
    end else begin
      disable_all();
      reg_write(REG_PREFIX, 0);
      configure_keys(1, KEY_TREELET, 3, -2, -1000, -900, -950);
      for (int i = 0; i < N_TREELETS; i++)
        tree_entry_write(i, 1, 1, 50, 100, 100, 100 + 20 * i, 200, 200);
    end
    for (int c = 0; c < N_CTX; c++) enable(c);

    clear_key_log();
    for (int copy = 0; copy < 2; copy++) begin
      if (round == 0) corner_points_table(name);
      else corner_points_nested(name);
      for (int i = 0; i < 3; i++) begin
        payload_t ray;
        ray = ray_near_box(1, 2);
        ray.data[32*(i == 0 ? LANE_ORIGIN_Y : i == 1 ? LANE_DIR_Z : LANE_TMAX)+:32] = 32'h7FC0_0001;
        treelet_send(ray);
      end
    end
    for (int i = 0; i < 40; i++) begin
      treelet_send(make_ray(0, 20));
      treelet_send(make_ray(3, 20));
    end
    count = key_sent.size();
    flush_one_batch(count);
    check_batch_order(name);
    check_output_keys(name, 4'hF);
    if (round == 0) check_treelet_packets(name);
  end
  reg_write(REG_PREFIX, 0);
  key_log_on = 0;
endtask

// Random treelet traffic
task automatic send_treelet_mix(input int count, input int context_mask);
  for (int i = 0; i < count; i++) begin
    payload_t ray;
    int c, pick;
    do c = $urandom % N_CTX; while (!context_mask[c]);
    pick = $urandom % 100;
    if (key_grid[c].mode != KEY_TREELET) begin
      ray = make_ray(c, 20);
    end else if (pick < 55) begin
      ray = ray_near_box(c, 3);
    end else if (pick < 70) begin
      ray = ray_on_face(c);
    end else if (pick < 80 && key_sent.size() != 0) begin
      payload_t earlier;
      earlier = key_sent[$urandom%key_sent.size()];
      ray = make_ray(c);
      ray.data = earlier.data;
    end else if (pick < 88) begin
      ray = ray_near_box(c, 0);
      ray.data[32*(LANE_ORIGIN_X+$urandom%3)+:32] = special_float();
    end else if (pick < 90) begin
      ray = ray_near_box(c, 0);
      ray.data[32*($urandom%N_LANES)+:32] = 32'h7FC0_0000 | 32'($urandom % 1024) |
          (32'($urandom % 2) << 31);
    end else begin
      ray = make_ray(c, 20);
    end
    treelet_send(ray);
  end
endtask

// All three key modes in one batch
task automatic test_treelet_mixed_batch();
  string name;
  int count = 960;
  name = "treelet_mixed_batch";
  treelet_start(100_000);
  configure_keys(0, KEY_ORIGIN, 3, 1, -300, -300, -300);
  configure_keys(1, KEY_DIRECTION, 3, 0, -200, -200, -200);
  configure_keys(2, KEY_TREELET, 3, 0, -50, -60, -70);
  configure_keys(3, KEY_TREELET, 5, 2, 0, -10, -20);
  random_tree_table(4'b1100);
  queue_entry_write(14, 0, 1, 0, 0, 0, 1023, 1023, 1023);
  queue_entry_write(15, 1, 1, 0, 0, 0, 1023, 1023, 1023);
  write_queued_words();
  for (int c = 0; c < N_CTX; c++) enable(c);
  reg_write(REG_PREFIX, 5);

  send_treelet_mix(count, 4'hF);
  flush_one_batch(count);
  check_batch_order(name);
  check_output_keys(name, 4'hF);
  check_treelet_packets(name);
  reg_write(REG_PREFIX, 0);
  key_log_on = 0;
endtask

// Random tables, modes and grids. Two treelet-mode contexts of each round get a table built
// around overlapping entries, a disabled entry, an entry of another context and a free cell.
task automatic test_treelet_random();
  string name;
  name = "treelet_random";
  treelet_start(400_000);
  for (int round = 0; round < 4; round++) begin
    int steered[2];
    clear_key_log();
    if (round != 0) disable_all();
    steered = '{round % N_CTX, (round + 2) % N_CTX};
    for (int c = 0; c < N_CTX; c++) begin
      key_mode_e mode;
      int exponent, span;
      mode = key_mode_e'($urandom % 3);
      if (c == steered[0] || c == steered[1]) mode = KEY_TREELET;
      exponent = random_between(-3, 4);
      span = exponent >= 0 ? 2000 >> exponent : 2000;
      configure_keys(c, mode, $urandom_range(DIR_BITS_MIN, DIR_BITS_MAX), exponent,
                     -random_between(0, span), -random_between(0, span),
                     -random_between(0, span));
    end
    steered_tree_table(steered);
    for (int c = 0; c < N_CTX; c++) enable(c);

    case (round)
      1: begin
        u_scoreboard.bound_check = 0;
        u_sink.set_random(60);
        u_source.gap_percent = 20;
      end
      2: reg_write(REG_PREFIX, 5);
      3: reg_write(REG_PREFIX, $urandom_range(1, 12));
      default: ;
    endcase
    foreach (treelet_case_count[i]) treelet_case_count[i] = 0;
    send_treelet_cases(2500, steered);
    $display("%s: round %0d, contexts %0d and %0d steered, rays overlap=%0d other_owner=%0d disabled=%0d outside=%0d clamped=%0d",
             name, round, steered[0], steered[1], treelet_case_count[CASE_OVERLAP],
             treelet_case_count[CASE_OTHER_OWNER], treelet_case_count[CASE_DISABLED],
             treelet_case_count[CASE_OUTSIDE], treelet_case_count[CASE_CLAMPED]);
    foreach (treelet_case_count[i])
      if (treelet_case_count[i] == 0)
        $fatal(1, "%s: round %0d sent no ray of the %s case", name, round, TREELET_CASE_NAMES[i]);
    flush_and_drain(200_000);
    check_output_keys(name, 4'hF);
    if (round == 2) check_treelet_packets(name);
    u_sink.set_always();
    u_source.gap_percent = 0;
    u_scoreboard.bound_check = 1;
    reg_write(REG_PREFIX, 0);
  end
  key_log_on = 0;
endtask

// Rays at each box's centre and one cell past it
task automatic send_box_probes(input string name, input int c, input int entries[$]);
  foreach (entries[n]) begin
    int i;
    real centre[3];
    i = entries[n];
    for (int axis = 0; axis < 3; axis++)
      centre[axis] = real'(tree_low(i, axis) + tree_high(i, axis)) / 2.0 + 0.25;
    for (int copy = 0; copy < 2; copy++) begin
      payload_t ray;
      ray = treelet_ray(c, grid_float(c, 0, centre[0]), grid_float(c, 1, centre[1]),
                        grid_float(c, 2, centre[2]), octant_direction($urandom % 8));
      treelet_send(ray);
      ray = treelet_ray(c, grid_float(c, 0, real'(tree_high(i, 0) + 1)),
                        grid_float(c, 1, centre[1]), grid_float(c, 2, centre[2]),
                        octant_direction($urandom % 8));
      treelet_send(ray);
    end
  end
endtask

task automatic expect_centre(input string name, input int i, input int c, input int t);
  if (centre_treelet(i, c) != t)
    $fatal(1, "%s: testbench puts the centre of entry %0d in treelet %0d of context %0d, expected %0d",
           name, i, centre_treelet(i, c), c, t);
endtask

// Table write rule
task automatic test_treelet_write_rules();
  string name;
  int probes[$];
  bit error;
  logic [31:0] area = 32'h0006_0000;
  name = "treelet_write_rules";
  treelet_start(200_000);
  configure_keys(0, KEY_ORIGIN, 3, 0, -500, -500, -500);
  configure_keys(1, KEY_TREELET, 3, 0, 0, 0, 0);
  configure_keys(2, KEY_TREELET, 3, 0, 0, 0, 0);
  configure_keys(3, KEY_DIRECTION, 3, 0, -200, -200, -200);
  for (int i = 0; i < 9; i++) begin
    int owner, corner;
    bit enable_bit;
    owner = i < 3 ? 0 : i < 6 || i == 7 ? 1 : i == 6 ? 2 : 3;
    enable_bit = !(i == 1 || i == 3);
    corner = 20 + 40 * i;
    tree_entry_write(i, owner, enable_bit, corner, corner, corner, corner + 9, corner + 9,
                     corner + 9);
  end
  probes = '{0, 1, 2, 3, 4, 5, 6, 7, 8};
  enable(0);
  enable(1);
  enable(3);

  // Context 1 ACTIVE, with rays of contexts 0, 1 and 3 arriving throughout
  clear_key_log();
  u_source.gap_percent = 50;
  send_treelet_mix(300, 4'b1011);
  queue_word_write(0, 0, tree_low_word(1, 20, 20, 20), 1);
  queue_word_write(1, 0, tree_low_word(1, 60, 60, 60));
  queue_word_write(1, 1, tree_high_word(1, 69, 69, 69), 1);
  queue_word_write(2, 1, tree_high_word(1, 105, 105, 105));
  queue_word_write(3, 0, tree_low_word(0, 140, 140, 140));
  queue_word_write(3, 1, tree_high_word(1, 149, 149, 149));
  queue_word_write(4, 1, tree_high_word(0, 189, 189, 189), 1);
  queue_word_write(5, 0, tree_low_word(2, 220, 220, 220), 1);
  queue_word_write(6, 0, tree_low_word(1, 260, 260, 260), 1);
  queue_word_write(6, 0, tree_low_word(0, 260, 260, 260));
  queue_word_write(7, 1, tree_high_word(1, 290, 290, 290), 1, 4'b0111);
  queue_word_write(7, 0, tree_low_word(1, 290, 290, 290), 1, 4'b0111);
  queue_word_write(7, 0, 32'h0000_0000, 1, 4'b1000);
  queue_word_write(7, 1, 32'h0000_0000, 1, 4'b0000);
  queue_word_write(8, 0, tree_low_word(0, 340, 340, 340));
  queue_word_write(2, 0, tree_low_word(2, 100, 100, 100));
  queue_word_write(1, 1, tree_high_word(0, 64, 64, 64));
  queue_word_write(1, 0, tree_low_word(1, 61, 61, 61));
  write_queued_words();
  check_state(1, CTX_ACTIVE);
  u_source.wait_idle();
  u_source.gap_percent = 0;

  // The refused writes left context 1's treelets as they were
  expect_centre(name, 0, 1, NO_MATCH);
  expect_centre(name, 1, 1, NO_MATCH);
  expect_centre(name, 3, 1, NO_MATCH);
  expect_centre(name, 4, 1, 4);
  expect_centre(name, 5, 1, 5);
  expect_centre(name, 6, 1, NO_MATCH);
  expect_centre(name, 7, 1, 7);
  send_box_probes(name, 1, probes);
  flush_and_drain(40_000);
  check_output_keys(name, 4'b1011);

  // The accepted hand-overs reach context 2
  enable(2);
  clear_key_log();
  expect_centre(name, 2, 2, 2);
  expect_centre(name, 6, 2, NO_MATCH);
  send_box_probes(name, 2, probes);
  flush_and_drain(20_000);
  check_output_keys(name, 4'b0100);
  command(OP_DISABLE, 2);
  repeat (8) @(posedge clk);

  // Context 1 DISABLED while its rays wait behind the stalled output
  clear_key_log();
  u_sink.set_never();
  send_treelet_mix(200, 4'b0011);
  u_source.wait_idle();
  command(OP_FLUSH, 0);
  wait_held_behind(name, 1);
  command(OP_DISABLE, 1);
  check_state(1, CTX_DISABLED);
  expect_occupied(name, 1, "after the DISABLE");
  queue_word_write(4, 1, tree_high_word(0, 189, 189, 189), 1);
  queue_word_write(5, 0, tree_low_word(2, 220, 220, 220), 1);
  queue_word_write(6, 0, tree_low_word(1, 260, 260, 260), 1);
  queue_word_write(1, 1, tree_high_word(1, 69, 69, 69), 1);
  write_queued_words();
  expect_occupied(name, 1, "after the refused writes");
  u_sink.set_always();
  drain(40_000);
  check_output_keys(name, 4'b0001);

  // Idle again: the same writes are taken, and the next rays see them
  u_apb.read_check(ctx_reg(1, REG_CTX_OCC), 0, 32'hFFF);
  queue_word_write(4, 1, tree_high_word(0, 189, 189, 189));
  queue_word_write(4, 1, tree_high_word(1, 189, 189, 189));
  queue_word_write(1, 1, tree_high_word(1, 69, 69, 69));
  write_queued_words();
  enable(1);
  clear_key_log();
  expect_centre(name, 1, 1, 1);
  expect_centre(name, 4, 1, 4);
  send_box_probes(name, 1, probes);
  flush_and_drain(20_000);
  check_output_keys(name, 4'b0010);

  // SAVING: the save writer gets no AWREADY, so the save cannot end
  memory_setup(2, 10, 100, 0);
  u_memory.aw_ready_percent = 0;
  clear_key_log();
  send_box_probes(name, 1, probes);
  u_source.wait_idle();
  repeat (40) @(posedge clk);
  start_save(1, area);
  repeat (200) @(posedge clk);
  check_state(1, CTX_SAVING);
  queue_word_write(4, 1, tree_high_word(0, 189, 189, 189), 1);
  queue_word_write(5, 0, tree_low_word(2, 220, 220, 220), 1);
  queue_word_write(0, 0, tree_low_word(1, 20, 20, 20), 1);
  write_queued_words();
  check_state(1, CTX_SAVING);
  u_memory.aw_ready_percent = 100;
  wait_save_end(1, 20_000, error);
  if (error) $fatal(1, "%s: SAVE_ERROR with a memory that answers OKAY", name);
  u_apb.read_check(REG_SAVE_RECORDS, 36);
  check_record_order(name, area, key_sent);
  check_state(1, CTX_DISABLED);
  tree_word_write(5, 0, tree_low_word(2, 220, 220, 220));

  // In origin mode context 1 locks nothing: its entries are handed over while it runs
  configure_keys(1, KEY_ORIGIN, 3, 0, 0, 0, 0);
  enable(1);
  queue_word_write(4, 1, tree_high_word(0, 189, 189, 189));
  queue_word_write(7, 0, tree_low_word(2, 290, 290, 290));
  queue_word_write(0, 0, tree_low_word(1, 20, 20, 20));
  queue_word_write(0, 1, tree_high_word(1, 29, 29, 29));
  write_queued_words();
  clear_key_log();
  send_box_probes(name, 1, probes);
  flush_and_drain(20_000);
  check_output_keys(name, 4'b0010);
  key_log_on = 0;
endtask

task automatic set_grid_word(input int c, input logic [APB_ADDR_W-1:0] offset,
                             input logic [31:0] value, input bit refused = 0,
                             input logic [3:0] strb = 4'hF);
  reg_write(ctx_reg(c, offset), value, refused, strb);
  if (!refused && strb == 4'hF)
    case (offset)
      REG_CTX_EXP: key_grid[c].exponent = value[7:0];
      REG_CTX_BASE_X: key_grid[c].base[0] = value[23:0];
      REG_CTX_BASE_Y: key_grid[c].base[1] = value[23:0];
      default: key_grid[c].base[2] = value[23:0];
    endcase
  expect_grid("treelet_grid_rules", c);
endtask

// Grid writes, queued and then made in order
typedef struct {
  int c;
  logic [APB_ADDR_W-1:0] offset;
  logic [31:0] value;
  bit refused;
  logic [3:0] strb;
} grid_write_t;

grid_write_t queued_grid[$];

function automatic void queue_grid_write(input int c, input logic [APB_ADDR_W-1:0] offset,
                                         input logic [31:0] value, input bit refused = 0,
                                         input logic [3:0] strb = 4'hF);
  queued_grid.push_back('{c: c, offset: offset, value: value, refused: refused, strb: strb});
endfunction

task automatic write_queued_grid();
  while (queued_grid.size() != 0) begin
    grid_write_t word;
    word = queued_grid.pop_front();
    set_grid_word(word.c, word.offset, word.value, word.refused, word.strb);
  end
endtask

// Refused grid writes of context 1
task automatic refuse_grid_writes(input string name);
  queue_grid_write(1, REG_CTX_EXP, 32'h03, 1);
  queue_grid_write(1, REG_CTX_EXP, 32'(unsigned'(key_grid[1].exponent)) & 32'hFF, 1);
  queue_grid_write(1, REG_CTX_EXP, 32'h00, 1, 4'b0000);
  queue_grid_write(1, REG_CTX_BASE_X, 32'hFF_FFD8, 1);
  queue_grid_write(1, REG_CTX_BASE_Y, 32'h00_0010, 1, 4'b0001);
  queue_grid_write(1, REG_CTX_BASE_Z, 32'(unsigned'(key_grid[1].base[2])) & 32'hFF_FFFF, 1);
  write_queued_grid();
endtask

// Grid rule in treelet mode
task automatic test_treelet_grid_rules();
  string name;
  int probes[$];
  name = "treelet_grid_rules";
  treelet_start(200_000);
  configure_keys(0, KEY_ORIGIN, 3, 1, -300, -300, -300);
  configure_keys(1, KEY_TREELET, 3, 2, -50, -60, -70);
  configure_keys(2, KEY_TREELET, 3, 0, 0, 0, 0);
  configure_keys(3, KEY_DIRECTION, 2, 0, -200, -200, -200);
  queue_entry_write(0, 1, 1, 40, 40, 40, 80, 80, 80);
  queue_entry_write(1, 1, 1, 100, 100, 100, 150, 150, 150);
  queue_entry_write(2, 1, 1, 200, 10, 300, 260, 30, 310);
  queue_entry_write(3, 2, 1, 0, 0, 0, 1023, 1023, 1023);
  write_queued_words();
  probes = '{0, 1, 2};
  enable(0);
  enable(1);
  enable(3);

  // ACTIVE, beside the idle context 2
  clear_key_log();
  send_box_probes(name, 1, probes);
  send_treelet_mix(100, 4'b1001);
  refuse_grid_writes(name);
  queue_grid_write(2, REG_CTX_EXP, 32'h01);
  queue_grid_write(2, REG_CTX_BASE_Y, 32'hFF_FFF0);
  write_queued_grid();
  for (int i = 0; i < 3; i++) expect_centre(name, i, 1, i);
  send_box_probes(name, 1, probes);
  flush_and_drain(20_000);
  check_output_keys(name, 4'hF);

  // The scoreboard checks the rays around these writes, and we check the later ones
  clear_key_log();
  fork
    send_treelet_mix(400, 4'b1001);
    begin
      repeat (100) @(posedge clk);
      queue_grid_write(0, REG_CTX_EXP, 32'h02);
      queue_grid_write(0, REG_CTX_BASE_X, 32'hFF_FF9C);
      queue_grid_write(3, REG_CTX_EXP, 32'h01);
      queue_grid_write(3, REG_CTX_BASE_Z, 32'hFF_FFCE);
      write_queued_grid();
    end
  join
  flush_and_drain(20_000);
  clear_key_log();
  send_treelet_mix(200, 4'b1001);
  flush_and_drain(20_000);
  check_output_keys(name, 4'b1001);

  // DISABLED while its rays wait behind the stalled output
  clear_key_log();
  u_sink.set_never();
  send_treelet_mix(200, 4'b0011);
  u_source.wait_idle();
  command(OP_FLUSH, 0);
  wait_held_behind(name, 1);
  command(OP_DISABLE, 1);
  check_state(1, CTX_DISABLED);
  expect_occupied(name, 1, "after the DISABLE");
  refuse_grid_writes(name);
  expect_occupied(name, 1, "after the refused writes");
  u_sink.set_always();
  drain(40_000);
  check_output_keys(name, 4'b0001);

  // ABORTING
  enable(1);
  clear_key_log();
  u_sink.set_never();
  send_treelet_mix(200, 4'b0011);
  u_source.wait_idle();
  command(OP_FLUSH, 0);
  wait_held_behind(name, 1);
  command(OP_ABORT, 1);
  check_state(1, CTX_ABORTING);
  refuse_grid_writes(name);
  check_state(1, CTX_ABORTING);
  u_sink.set_always();
  wait_irq_bit(IRQ_ABORT_DONE_LSB + 1, 20_000);
  u_scoreboard.note_abort_done(1);
  drain(40_000);
  check_output_keys(name, 4'b0001);

  // Idle: the grid moves to e = 3 with the boxes, and MODE 3 is still refused
  u_apb.read_check(ctx_reg(1, REG_CTX_OCC), 0, 32'hFFF);
  queue_grid_write(1, REG_CTX_EXP, 32'h03);
  queue_grid_write(1, REG_CTX_BASE_X, 32'hFF_FFE7);
  queue_grid_write(1, REG_CTX_BASE_Y, 32'hFF_FFE2);
  queue_grid_write(1, REG_CTX_BASE_Z, 32'h00_0005);
  write_queued_grid();
  reg_write(ctx_reg(1, REG_CTX_KEY), 32'h33, 1);
  expect_key_register(name, 1, 32'h32);
  queue_entry_write(0, 1, 1, 20, 20, 20, 40, 40, 40);
  queue_entry_write(1, 1, 1, 50, 50, 50, 75, 75, 75);
  queue_entry_write(2, 1, 1, 100, 5, 150, 130, 15, 155);
  write_queued_words();
  enable(1);
  clear_key_log();
  for (int i = 0; i < 3; i++) expect_centre(name, i, 1, i);
  send_box_probes(name, 1, probes);
  send_treelet_mix(200, 4'b1011);
  flush_and_drain(20_000);
  check_output_keys(name, 4'hF);
  key_log_on = 0;
endtask

// Save, then restore into another context
task automatic treelet_save_leg(input string name, input int from, input int to,
                                input logic [31:0] area, input int count);
  payload_t sent[$];
  bit error;
  clear_key_log();
  for (int i = 0; i < count; i++) begin
    payload_t ray;
    if (key_grid[from].mode == KEY_TREELET) ray = ray_near_box(from, 3);
    else begin
      ray = ray_near_box(1, 3);
      ray.user.ctx = CTX_W'(from);
    end
    if (i % 16 == 5) ray.data[32*LANE_TMIN+:32] = 32'hFFC0_0000;
    treelet_send(ray);
  end
  u_source.wait_idle();
  repeat (40) @(posedge clk);
  sent = key_sent;
  start_save(from, area);
  wait_save_end(from, 20_000, error);
  if (error) $fatal(1, "%s: SAVE_ERROR with a memory that answers OKAY", name);
  u_apb.read_check(REG_SAVE_RECORDS, count);
  check_state(from, CTX_DISABLED);
  check_record_order(name, area, sent);
  if (key_beats.size() != 0)
    $fatal(1, "%s: %0d rays of the saved context %0d left", name, key_beats.size(), from);

  clear_key_log();
  foreach (sent[n]) begin
    payload_t ray;
    ray = read_record(area, n);
    ray.user.ctx = CTX_W'(to);
    treelet_expect(ray, to);
    key_sent.push_back(ray);
  end
  start_restore(to, area, count);
  wait_restore_end(20_000, error);
  if (error) $fatal(1, "%s: RESTORE_ERROR with a memory that answers OKAY", name);
  flush_one_batch(count, 20_000);
  check_batch_order(name);
  check_output_keys(name, 4'b0001 << to);
endtask

task automatic test_treelet_save_restore();
  string name;
  name = "treelet_save_restore";
  treelet_start(150_000);
  memory_setup(2, 20, 80, 10);
  configure_keys(0, KEY_TREELET, 3, 2, 0, -10, -20);
  configure_keys(1, KEY_TREELET, 3, 0, -100, -100, -100);
  configure_keys(2, KEY_ORIGIN, 3, 1, -50, -50, -50);
  configure_keys(3, KEY_DIRECTION, 2, 0, -200, -200, -200);
  queue_entry_write(0, 1, 1, 100, 100, 100, 120, 130, 140);
  queue_entry_write(1, 1, 1, 110, 90, 95, 160, 125, 118);
  queue_entry_write(2, 1, 1, 50, 50, 50, 99, 99, 99);
  queue_entry_write(3, 1, 0, 0, 0, 0, 1023, 1023, 1023);
  queue_entry_write(4, 0, 1, 120, 120, 100, 180, 150, 130);
  queue_entry_write(5, 0, 1, 0, 0, 0, 126, 126, 126);
  queue_entry_write(6, 2, 1, 0, 0, 0, 1023, 1023, 1023);
  write_queued_words();
  for (int c = 0; c < N_CTX; c++) enable(c);

  treelet_save_leg(name, 1, 2, 32'h0004_0000, 70);
  enable(1);
  treelet_save_leg(name, 3, 1, 32'h0005_0FC0, 50);
  treelet_save_leg(name, 1, 0, 32'h0006_0000, 40);
  key_log_on = 0;
endtask

// Throughput with every context in treelet mode
task automatic test_throughput_treelet();
  string name;
  real rate;
  longint span;
  name = "throughput_treelet";
  treelet_start(300_000);
  for (int c = 0; c < N_CTX; c++) begin
    int exponent, reach;
    exponent = $urandom_range(0, 4);
    reach = 2000 >> exponent;
    configure_keys(c, KEY_TREELET, 3, exponent, -random_between(0, reach),
                   -random_between(0, reach), -random_between(0, reach));
  end
  for (int i = 0; i < N_TREELETS; i++) begin
    int c;
    int low[3], high[3];
    c = i % N_CTX;
    for (int axis = 0; axis < 3; axis++) begin
      int centre, half;
      centre = -int'(key_grid[c].base[axis]) + random_between(-48, 48);
      half = random_between(2, 96);
      low[axis] = centre - half < 0 ? 0 : centre - half;
      high[axis] = centre + half > 1023 ? 1023 : centre + half;
    end
    tree_entry_write(i, c, 1, low[0], low[1], low[2], high[0], high[1], high[2]);
  end
  for (int c = 0; c < N_CTX; c++) enable(c);
  u_scoreboard.bound_check = 0;
  u_scoreboard.clear_measurements();
  for (int i = 0; i < 16384; i++) begin
    int c;
    c = $urandom % N_CTX;
    treelet_send(($urandom % 100) < 60 ? ray_near_box(c, 8) : make_ray(c, 10));
  end
  flush_and_drain(100_000);
  span = u_scoreboard.last_output_cycle - u_scoreboard.first_accept_cycle + 1;
  rate = real'(u_scoreboard.total_beats) / real'(span);
  $display("MEASURE %s rays_per_cycle=%0.3f max_close_to_dispatch=%0d rays=%0d cycles=%0d batches=%0d fill=%0d marker=%0d timeout=%0d pressure=%0d",
           name, rate, u_scoreboard.max_close_to_dispatch, u_scoreboard.total_beats, span,
           u_scoreboard.batches_done, u_scoreboard.count_close[CLOSE_FILL],
           u_scoreboard.count_close[CLOSE_MARKER], u_scoreboard.count_close[CLOSE_TIMEOUT],
           u_scoreboard.count_close[CLOSE_PRESSURE]);
  check_output_keys(name, 4'hF);
  if (u_scoreboard.total_beats != 16384)
    $fatal(1, "%s: %0d rays out, expected 16384", name, u_scoreboard.total_beats);
  if (rate < 0.45) $fatal(1, "%s: %0.3f rays per cycle, target at least 0.45", name, rate);
  if (u_scoreboard.max_close_to_dispatch > 3500)
    $fatal(1, "%s: %0d cycles from close to last dispatch, bound 3500", name,
           u_scoreboard.max_close_to_dispatch);
  key_log_on = 0;
endtask

// Treelet workload scene in world units. Boxes 13 and 15 lie wholly off the grid and box 14
// reaches past its edge.
localparam int WORKLOAD_RAYS = 1024;
localparam int WORKLOAD_SURFACES = 3;

function automatic void workload_boxes(output real boxes[N_TREELETS][6]);
  boxes = '{
      '{2.2, 3.9, 0.4, 5.3, -2.7, -0.9},
      '{-5.4, -1.1, 0.0, 1.7, 3.3, 11.9},
      '{32.1, 34.6, -0.5, 7.2, 25.0, 27.6},
      '{-30.2, -24.9, 0.0, 6.6, 12.4, 18.8},
      '{-44.0, -15.5, 9.7, 11.2, -36.2, -31.0},
      '{27.2, 39.8, 6.4, 18.9, 19.7, 33.1},
      '{14.9, 23.3, 0.3, 96.4, -8.7, 2.6},
      '{-12.0, 7.9, 51.8, 57.3, -46.6, -22.0},
      '{-41.7, -17.2, 0.2, 37.9, -33.4, -9.8},
      '{-12.6, 8.3, 0.1, 52.6, -47.1, -21.5},
      '{45.5, 47.0, 0.0, 9.8, -55.0, 55.0},
      '{-58.3, 44.1, 12.2, 14.9, 40.3, 46.8},
      '{-55.3, 61.7, -3.1, 0.4, -52.9, 58.2},
      '{70.5, 95.0, -2.0, 30.0, 0.0, 20.0},
      '{50.3, 92.0, 0.0, 80.5, -70.0, -40.2},
      '{-10.0, 10.0, -45.0, -25.0, -10.0, 10.0}
  };
endfunction

// Driver conversion of a float box
task automatic write_driver_box(input int entry, input int c, input real box[6]);
  int low[3], high[3];
  bit enable_bit;
  enable_bit = 1;
  for (int axis = 0; axis < 3; axis++) begin
    longint below, above;
    below = treelet_floor(float_bits(box[2*axis]), int'(key_grid[c].exponent)) -
        longint'(key_grid[c].base[axis]);
    above = treelet_floor(float_bits(box[2*axis+1]), int'(key_grid[c].exponent)) -
        longint'(key_grid[c].base[axis]);
    if (above < 0 || below > 1023) enable_bit = 0;
    low[axis] = below < 0 ? 0 : below > 1023 ? 1023 : int'(below);
    high[axis] = above < 0 ? 0 : above > 1023 ? 1023 : int'(above);
  end
  tree_entry_write(entry, c, enable_bit, low[0], low[1], low[2], high[0], high[1], high[2]);
endtask

// Rays from surfaces inside the boxes, in octant 0
function automatic void workload_rays(input real boxes[N_TREELETS][6],
                                      output logic [191:0] geometry[WORKLOAD_RAYS]);
  for (int n = 0; n < WORKLOAD_RAYS; n++) begin
    int box, surface, normal;
    real point[3], dir[3];
    box = $urandom % N_TREELETS;
    surface = $urandom % WORKLOAD_SURFACES;
    normal = (box + surface) % 3;
    for (int axis = 0; axis < 3; axis++) begin
      real low, high, share;
      low = boxes[box][2*axis];
      high = boxes[box][2*axis+1];
      share = axis == normal ? real'(surface + 1) / real'(WORKLOAD_SURFACES + 1) :
          0.02 + 0.96 * random_unit();
      point[axis] = low + share * (high - low);
      dir[axis] = 0.02 + random_unit();
    end
    normalize(dir);
    geometry[n] = {
      float_bits(dir[2]), float_bits(dir[1]), float_bits(dir[0]),
      float_bits(point[2]), float_bits(point[1]), float_bits(point[0])
    };
  end
endfunction

// One FILL batch and its packet figures
task automatic workload_run(input string name, input logic [191:0] geometry[WORKLOAD_RAYS],
                            input int prefix);
  int packets, treelets_total, spanning, last_t;
  bit seen[int];
  bit run_treelets[int];
  string mode;
  mode = key_grid[0].mode == KEY_TREELET ? "treelet" : "origin";
  reg_write(REG_PREFIX, prefix);
  clear_key_log();
  u_scoreboard.predicted_sizes.push_back(WORKLOAD_RAYS);
  u_scoreboard.predicted_causes.push_back(CLOSE_FILL);
  foreach (geometry[n]) begin
    payload_t ray;
    ray = make_ray(0);
    ray.data[191:0] = geometry[n];
    treelet_send(ray);
  end
  u_source.wait_idle();
  drain(30_000);
  check_batch_order(name);
  check_output_keys(name, 4'b0001);

  packets = 0;
  treelets_total = 0;
  spanning = 0;
  last_t = -1;
  seen.delete();
  run_treelets.delete();
  foreach (key_beats[i]) begin
    int t;
    t = treelet_index_of(key_beats[i], 0);
    seen[t] = 1;
    run_treelets[t] = 1;
    if (key_grid[0].mode == KEY_TREELET && t < last_t)
      $fatal(1, "%s: ray ID 0x%04h of treelet %0d leaves after treelet %0d", name,
             key_beats[i].user.ray_id, t, last_t);
    last_t = t;
    if (key_beat_last[i]) begin
      if (key_grid[0].mode == KEY_TREELET && prefix == 5 && seen.size() != 1)
        $fatal(1, "%s: the packet ending with ray ID 0x%04h spans %0d treelets at PREFIX 5",
               name, key_beats[i].user.ray_id, seen.size());
      packets++;
      treelets_total += seen.size();
      if (seen.size() > 1) spanning++;
      seen.delete();
    end
  end
  $display("MEASURE %s keys=%s prefix=%0d packets=%0d rays_per_packet=%0.2f treelets_per_packet=%0.2f spanning_share=%0.3f treelets=%0d",
           name, mode, prefix, packets, real'(WORKLOAD_RAYS) / packets,
           real'(treelets_total) / packets, real'(spanning) / packets, run_treelets.size());
endtask

task automatic test_treelet_workload();
  string name;
  real boxes[N_TREELETS][6];
  logic [191:0] geometry[WORKLOAD_RAYS];
  int disabled, off_grid;
  name = "treelet_workload";
  treelet_start(150_000);
  workload_boxes(boxes);
  configure_keys(0, KEY_ORIGIN, 3, -3, -480, -160, -480);
  for (int i = 0; i < N_TREELETS; i++) write_driver_box(i, 0, boxes[i]);
  disabled = 0;
  for (int i = 0; i < N_TREELETS; i++) disabled += !tree_enabled(i);
  if (disabled != 2 || tree_enabled(13) || tree_enabled(15) || tree_high(14, 0) != 1023 ||
      tree_low(14, 2) != 0)
    $fatal(1, "%s: the driver conversion left %0d boxes disabled", name, disabled);
  workload_rays(boxes, geometry);
  enable(0);
  workload_run(name, geometry, 0);

  command(OP_DISABLE, 0);
  repeat (8) @(posedge clk);
  configure_keys(0, KEY_TREELET, 3, -3, -480, -160, -480);

  // Rays in overlapping boxes, and rays off the grid, some of them clamped onto the mountain
  foreach (treelet_case_count[i]) treelet_case_count[i] = 0;
  off_grid = 0;
  foreach (geometry[n]) begin
    payload_t ray;
    int cells[3];
    ray.data = '0;
    ray.data[191:0] = geometry[n];
    ray.user = '0;
    count_treelet_case(ray);
    if (treelet_cells(ray.data, 0, cells)) off_grid++;
  end
  $display("%s: rays overlap=%0d off_grid=%0d clamped_onto_entry=%0d outside=%0d", name,
           treelet_case_count[CASE_OVERLAP], off_grid, treelet_case_count[CASE_CLAMPED],
           treelet_case_count[CASE_OUTSIDE]);
  if (treelet_case_count[CASE_OVERLAP] == 0 || off_grid == 0 ||
      treelet_case_count[CASE_CLAMPED] == 0)
    $fatal(1, "%s: the rays miss a case, %0d in overlaps, %0d off the grid, %0d clamped onto an entry",
           name, treelet_case_count[CASE_OVERLAP], off_grid, treelet_case_count[CASE_CLAMPED]);
  enable(0);
  workload_run(name, geometry, 0);
  workload_run(name, geometry, 5);
  reg_write(REG_PREFIX, 0);
  key_log_on = 0;
endtask

// Functions called from many places, compiled once
class treelet_functions;
  static function logic [APB_ADDR_W-1:0] tree_address(input int entry, input bit high);
    return APB_ADDR_W'(32'h300 + 8 * entry + (high ? 4 : 0));
  endfunction

  static function void reset_tree_mirror();
    for (int i = 0; i < N_TREELETS; i++) begin
      tree_low_mirror[i] = TREE_LOW_AT_RESET;
      tree_high_mirror[i] = 32'h0;
    end
  endfunction

  static function logic [31:0] tree_low_word(input int owner, input int x, input int y,
                                             input int z);
    return {2'(owner), 10'(z), 10'(y), 10'(x)};
  endfunction

  static function logic [31:0] tree_high_word(input bit enabled, input int x, input int y,
                                              input int z);
    return {enabled, 1'b0, 10'(z), 10'(y), 10'(x)};
  endfunction

  static function int tree_low(input int entry, input int axis);
    return int'(tree_low_mirror[entry][10*axis+:10]);
  endfunction

  static function int tree_high(input int entry, input int axis);
    return int'(tree_high_mirror[entry][10*axis+:10]);
  endfunction

  static function int tree_owner(input int entry);
    return int'(tree_low_mirror[entry][31:30]);
  endfunction

  static function bit tree_enabled(input int entry);
    return tree_high_mirror[entry][31];
  endfunction

  // floor(o × 2^-e), held at ±2^40 beyond that
  static function longint treelet_floor(input logic [31:0] f, input int exponent);
    longint unsigned mantissa, magnitude;
    int scale;
    bit inexact;
    if (f[30:23] == 8'hFF) return f[31] ? -(64'sd1 <<< 40) : (64'sd1 <<< 40);
    mantissa = f[30:23] == 0 ? 64'(f[22:0]) : 64'({1'b1, f[22:0]});
    scale = (f[30:23] == 0 ? -149 : int'(f[30:23]) - 150) - exponent;
    if (mantissa == 0) return 0;
    inexact = 0;
    if (scale > 16) begin
      magnitude = 64'd1 << 40;
    end else if (scale >= 0) begin
      magnitude = mantissa << scale;
    end else if (scale < -40) begin
      magnitude = 0;
      inexact = 1;
    end else begin
      magnitude = mantissa >> (-scale);
      inexact = (mantissa & ((64'd1 << (-scale)) - 1)) != 0;
    end
    return f[31] ? -longint'(magnitude + 64'(inexact)) : longint'(magnitude);
  endfunction

  // Origin cells of context c, and whether a clamp acted
  static function bit treelet_cells(input logic [TDATA_W-1:0] data, input int c,
                                    output int cells[3]);
    bit clamped;
    clamped = 0;
    for (int axis = 0; axis < 3; axis++) begin
      longint value;
      value = treelet_floor(data[32*(LANE_ORIGIN_X+axis)+:32], int'(key_grid[c].exponent)) -
          longint'(key_grid[c].base[axis]);
      if (value < 0 || value > 1023) clamped = 1;
      cells[axis] = value < 0 ? 0 : value > 1023 ? 1023 : int'(value);
    end
    return clamped;
  endfunction

  static function bit box_holds(input int entry, input int cells[3]);
    for (int axis = 0; axis < 3; axis++)
      if (cells[axis] < tree_low(entry, axis) || cells[axis] > tree_high(entry, axis)) return 0;
    return 1;
  endfunction

  static function int treelet_index_of(input payload_t ray, input int c);
    int cells[3];
    if (treelet_cells(ray.data, c, cells)) return NO_MATCH;
    for (int i = 0; i < N_TREELETS; i++)
      if (tree_enabled(i) && tree_owner(i) == c && box_holds(i, cells)) return i;
    return NO_MATCH;
  endfunction

  static function key_t treelet_key_of(input payload_t ray, input int c);
    key_t key;
    int cells[3];
    logic [MORTON_W-1:0] morton;
    key.ctx = CTX_W'(c);
    if (ray_has_nan(ray.data)) begin
      key.octant = '1;
      key.morton = '1;
      return key;
    end
    key.octant = {
      ray.data[32*LANE_DIR_X+31], ray.data[32*LANE_DIR_Y+31], ray.data[32*LANE_DIR_Z+31]
    };
    void'(treelet_cells(ray.data, c, cells));
    morton = '0;
    for (int i = 0; i < CELL_W; i++) begin
      morton[3*i+2] = cells[0][i];
      morton[3*i+1] = cells[1][i];
      morton[3*i] = cells[2][i];
    end
    key.morton = {5'(treelet_index_of(ray, c)), morton[29:5]};
    return key;
  endfunction

  // Expected key in the context's own mode
  static function void treelet_expect(input payload_t ray, input int c);
    payload_t keyed;
    keyed = ray;
    keyed.user.ctx = CTX_W'(c);
    if (key_grid[c].mode == KEY_TREELET)
      expected_key[int'(ray.user.ray_id)] = treelet_key_of(keyed, c);
    else expected_key[int'(ray.user.ray_id)] = key_of(keyed, key_grid[c]);
  endfunction

  static function real power_of_two(input int exponent);
    real value;
    value = 1.0;
    for (int i = 0; i < exponent; i++) value *= 2.0;
    for (int i = 0; i > exponent; i--) value /= 2.0;
    return value;
  endfunction

  // Float at a grid position, cell k spanning k to k + 1
  static function logic [31:0] grid_float(input int c, input int axis, input real position);
    return float_bits((position + real'(int'(key_grid[c].base[axis]))) *
                      power_of_two(int'(key_grid[c].exponent)));
  endfunction

  static function logic [31:0] float_below(input logic [31:0] f);
    if (f[30:0] == 0) return 32'h8000_0001;
    return f[31] ? f + 1 : f - 1;
  endfunction

  static function logic [95:0] octant_direction(input int octant);
    logic [31:0] axes[3];
    for (int axis = 0; axis < 3; axis++) begin
      axes[axis] = random_float();
      axes[axis][31] = octant[2-axis];
    end
    return {axes[2], axes[1], axes[0]};
  endfunction

  static function payload_t treelet_ray(input int c, input logic [31:0] x, input logic [31:0] y,
                                        input logic [31:0] z, input logic [95:0] dir);
    payload_t ray;
    ray = make_ray(c);
    ray.data[32*LANE_ORIGIN_X+:32] = x;
    ray.data[32*LANE_ORIGIN_Y+:32] = y;
    ray.data[32*LANE_ORIGIN_Z+:32] = z;
    ray.data[32*LANE_DIR_X+:96] = dir;
    return ray;
  endfunction

  static function int random_between(input int low, input int high);
    return low + int'($urandom_range(0, high - low));
  endfunction

  // One entry of random_tree_table
  static function void random_tree_entry(input int owners, output int owner, output int low[3],
                                         output int high[3], output bit enabled);
    int axis, pick;
    do owner = $urandom % N_CTX; while (!owners[owner]);
    for (axis = 0; axis < 3; axis++) begin
      int centre, half;
      centre = $urandom_range(0, 1023);
      // Draw before the case, because Verilator evaluates a $urandom selector once per item
      pick = $urandom % 4;
      case (pick)
        0: half = 0;
        1: half = $urandom_range(1, 8);
        2: half = $urandom_range(8, 64);
        default: half = $urandom_range(64, 300);
      endcase
      low[axis] = centre - half < 0 ? 0 : centre - half;
      high[axis] = centre + half > 1023 ? 1023 : centre + half;
    end
    axis = $urandom % 3;
    pick = $urandom % 16;
    case (pick)
      0: if (high[axis] < 1023) low[axis] = random_between(high[axis] + 1, 1023);
      1: low[axis] = 0;
      2: high[axis] = 1023;
      default: ;
    endcase
    enabled = ($urandom % 8) != 0;
  endfunction

  static function void box_around(input int point[3], output int low[3], output int high[3]);
    for (int axis = 0; axis < 3; axis++) begin
      low[axis] = point[axis] - int'($urandom_range(0, 120));
      high[axis] = point[axis] + int'($urandom_range(0, 120));
      if (low[axis] < 0) low[axis] = 0;
      if (high[axis] > 1023) high[axis] = 1023;
    end
  endfunction

  static function bit cells_inside(input int point[3], input int low[3], input int high[3]);
    for (int axis = 0; axis < 3; axis++)
      if (point[axis] < low[axis] || point[axis] > high[axis]) return 0;
    return 1;
  endfunction

  // Origin inside the given cells of context c, clear of the cell edges
  static function logic [31:0] inside_cell(input int c, input int axis, input int position);
    return grid_float(c, axis, real'(position) + 0.125 + 0.75 * random_unit());
  endfunction

  // Ray of context c for one case of the steered table
  static function payload_t treelet_case_ray(input int c, input int kind);
    int cells[3];
    logic [31:0] origin[3];
    case (kind)
      CASE_OVERLAP: begin
        // Any cell that both entries of the pair hold
        for (int axis = 0; axis < 3; axis++) begin
          int low, high;
          low = tree_low(case_pair[c][0], axis) > tree_low(case_pair[c][1], axis) ?
              tree_low(case_pair[c][0], axis) : tree_low(case_pair[c][1], axis);
          high = tree_high(case_pair[c][0], axis) < tree_high(case_pair[c][1], axis) ?
              tree_high(case_pair[c][0], axis) : tree_high(case_pair[c][1], axis);
          cells[axis] = random_between(low, high);
        end
      end
      CASE_OTHER_OWNER: cells = case_cells[c][2];
      CASE_DISABLED: cells = case_cells[c][1];
      CASE_OUTSIDE: cells = case_cells[c][3];
      default: cells = case_cells[c][0];
    endcase
    for (int axis = 0; axis < 3; axis++) origin[axis] = inside_cell(c, axis, cells[axis]);
    // Clamped from below in x onto the pair's lower entry
    if (kind == CASE_CLAMPED)
      origin[0] = grid_float(c, 0, -0.5 - real'($urandom_range(0, 40)));
    return treelet_ray(c, origin[0], origin[1], origin[2], octant_direction($urandom % 8));
  endfunction

  // The cases of one ray of a treelet-mode context, from the table as written and the
  // matching rule. An entry below the ray's treelet decides its key by its ENABLE or OWNER.
  static function void count_treelet_case(input payload_t ray);
    int c, t, cells[3], match_count;
    bit clamped, in_any, other_owner, disabled, clamped_in;
    c = int'(ray.user.ctx);
    if (key_grid[c].mode != KEY_TREELET || ray_has_nan(ray.data)) return;
    clamped = treelet_cells(ray.data, c, cells);
    t = treelet_index_of(ray, c);
    match_count = 0;
    in_any = 0;
    other_owner = 0;
    disabled = 0;
    clamped_in = 0;
    for (int i = 0; i < N_TREELETS; i++)
      if (box_holds(i, cells)) begin
        in_any = 1;
        if (tree_enabled(i) && tree_owner(i) == c) begin
          if (clamped) clamped_in = 1;
          else match_count++;
        end else if (!clamped && i < t) begin
          if (tree_enabled(i)) other_owner = 1;
          else if (tree_owner(i) == c) disabled = 1;
        end
      end
    if (match_count >= 2) treelet_case_count[CASE_OVERLAP]++;
    if (other_owner) treelet_case_count[CASE_OTHER_OWNER]++;
    if (disabled) treelet_case_count[CASE_DISABLED]++;
    if (!clamped && !in_any) treelet_case_count[CASE_OUTSIDE]++;
    if (clamped_in) treelet_case_count[CASE_CLAMPED]++;
  endfunction

  // Random ray near a box of context c
  static function payload_t ray_near_box(input int c, input int margin);
    int owned[$];
    int entry;
    logic [31:0] origin[3];
    owned.delete();
    for (int i = 0; i < N_TREELETS; i++)
      if (tree_enabled(i) && tree_owner(i) == c) owned.push_back(i);
    entry = owned.size() == 0 ? -1 : owned[$urandom%owned.size()];
    for (int axis = 0; axis < 3; axis++) begin
      int low, high;
      low = entry < 0 ? 0 : tree_low(entry, axis);
      high = entry < 0 ? 1023 : tree_high(entry, axis);
      if (low > high) begin
        int swap;
        swap = low;
        low = high;
        high = swap;
      end
      origin[axis] = grid_float(c, axis, real'(random_between(low - margin, high + margin)) +
                                random_unit());
    end
    return treelet_ray(c, origin[0], origin[1], origin[2], octant_direction($urandom % 8));
  endfunction

  static function logic [31:0] special_float();
    int pick;
    pick = $urandom % 8;
    case (pick)
      0: return FLOAT_ZERO;
      1: return FLOAT_NEG_ZERO;
      2: return FLOAT_INF;
      3: return FLOAT_NEG_INF;
      4: return 32'h0000_0001;
      5: return 32'h8000_0001;
      6: return FLOAT_MAX;
      default: return FLOAT_MAX | FLOAT_SIGN;
    endcase
  endfunction

  // Ray on an exact box face or one cell out
  static function payload_t ray_on_face(input int c);
    payload_t ray;
    int axis, boundary, pick;
    ray = ray_near_box(c, 0);
    axis = $urandom % 3;
    pick = $urandom % 4;
    case (pick)
      0: boundary = 0;
      1: boundary = -1;
      2: boundary = 1023;
      default: boundary = 1024;
    endcase
    for (int i = 0; i < N_TREELETS; i++)
      if (tree_enabled(i) && tree_owner(i) == c && ($urandom % 3) == 0) begin
        boundary = ($urandom % 2) != 0 ? tree_low(i, axis) - int'($urandom % 2) :
            tree_high(i, axis) + 1;
        break;
      end
    ray.data[32*(LANE_ORIGIN_X+axis)+:32] = grid_float(c, axis, real'(boundary));
    if ($urandom % 2 != 0)
      ray.data[32*(LANE_ORIGIN_X+axis)+:32] = float_below(ray.data[32*(LANE_ORIGIN_X+axis)+:32]);
    return ray;
  endfunction

  static function void add_corner_origin(input int c, input logic [31:0] x, input logic [31:0] y,
                                         input logic [31:0] z, input int expected);
    corner_points.push_back('{c: c, x: x, y: y, z: z, expected: expected});
  endfunction

  static function void add_corner_cell(input int c, input real x, input real y, input real z,
                                       input int expected);
    add_corner_origin(c, grid_float(c, 0, x), grid_float(c, 1, y), grid_float(c, 2, z), expected);
  endfunction

  // Treelet of a box's centre in context c
  static function int centre_treelet(input int i, input int c);
    payload_t ray;
    real centre[3];
    for (int axis = 0; axis < 3; axis++)
      centre[axis] = real'(tree_low(i, axis) + tree_high(i, axis)) / 2.0 + 0.25;
    ray.data = '0;
    for (int axis = 0; axis < 3; axis++)
      ray.data[32*(LANE_ORIGIN_X+axis)+:32] = grid_float(c, axis, centre[axis]);
    return treelet_index_of(ray, c);
  endfunction
endclass

function automatic logic [APB_ADDR_W-1:0] tree_address(input int entry, input bit high);
  return treelet_functions::tree_address(entry, high);
endfunction

function automatic void reset_tree_mirror();
  treelet_functions::reset_tree_mirror();
endfunction

function automatic logic [31:0] tree_low_word(input int owner, input int x, input int y,
                                              input int z);
  return treelet_functions::tree_low_word(owner, x, y, z);
endfunction

function automatic logic [31:0] tree_high_word(input bit enabled, input int x, input int y,
                                               input int z);
  return treelet_functions::tree_high_word(enabled, x, y, z);
endfunction

function automatic int tree_low(input int entry, input int axis);
  return treelet_functions::tree_low(entry, axis);
endfunction

function automatic int tree_high(input int entry, input int axis);
  return treelet_functions::tree_high(entry, axis);
endfunction

function automatic int tree_owner(input int entry);
  return treelet_functions::tree_owner(entry);
endfunction

function automatic bit tree_enabled(input int entry);
  return treelet_functions::tree_enabled(entry);
endfunction

function automatic longint treelet_floor(input logic [31:0] f, input int exponent);
  return treelet_functions::treelet_floor(f, exponent);
endfunction

function automatic bit treelet_cells(input logic [TDATA_W-1:0] data, input int c,
                                     output int cells[3]);
  return treelet_functions::treelet_cells(data, c, cells);
endfunction

function automatic bit box_holds(input int entry, input int cells[3]);
  return treelet_functions::box_holds(entry, cells);
endfunction

function automatic int treelet_index_of(input payload_t ray, input int c);
  return treelet_functions::treelet_index_of(ray, c);
endfunction

function automatic key_t treelet_key_of(input payload_t ray, input int c);
  return treelet_functions::treelet_key_of(ray, c);
endfunction

function automatic void treelet_expect(input payload_t ray, input int c);
  treelet_functions::treelet_expect(ray, c);
endfunction

function automatic real power_of_two(input int exponent);
  return treelet_functions::power_of_two(exponent);
endfunction

function automatic logic [31:0] grid_float(input int c, input int axis, input real position);
  return treelet_functions::grid_float(c, axis, position);
endfunction

function automatic logic [31:0] float_below(input logic [31:0] f);
  return treelet_functions::float_below(f);
endfunction

function automatic logic [95:0] octant_direction(input int octant);
  return treelet_functions::octant_direction(octant);
endfunction

function automatic payload_t treelet_ray(input int c, input logic [31:0] x, input logic [31:0] y,
                                         input logic [31:0] z, input logic [95:0] dir);
  return treelet_functions::treelet_ray(c, x, y, z, dir);
endfunction

function automatic int random_between(input int low, input int high);
  return treelet_functions::random_between(low, high);
endfunction

function automatic payload_t ray_near_box(input int c, input int margin);
  return treelet_functions::ray_near_box(c, margin);
endfunction

function automatic logic [31:0] special_float();
  return treelet_functions::special_float();
endfunction

function automatic payload_t ray_on_face(input int c);
  return treelet_functions::ray_on_face(c);
endfunction

function automatic void add_corner_origin(input int c, input logic [31:0] x, input logic [31:0] y,
                                          input logic [31:0] z, input int expected);
  treelet_functions::add_corner_origin(c, x, y, z, expected);
endfunction

function automatic void add_corner_cell(input int c, input real x, input real y, input real z,
                                        input int expected);
  treelet_functions::add_corner_cell(c, x, y, z, expected);
endfunction

function automatic int centre_treelet(input int i, input int c);
  return treelet_functions::centre_treelet(i, c);
endfunction

function automatic void random_tree_entry(input int owners, output int owner, output int low[3],
                                          output int high[3], output bit enabled);
  treelet_functions::random_tree_entry(owners, owner, low, high, enabled);
endfunction

function automatic void box_around(input int point[3], output int low[3], output int high[3]);
  treelet_functions::box_around(point, low, high);
endfunction

function automatic bit cells_inside(input int point[3], input int low[3], input int high[3]);
  return treelet_functions::cells_inside(point, low, high);
endfunction

function automatic payload_t treelet_case_ray(input int c, input int kind);
  return treelet_functions::treelet_case_ray(c, kind);
endfunction

function automatic void count_treelet_case(input payload_t ray);
  treelet_functions::count_treelet_case(ray);
endfunction
