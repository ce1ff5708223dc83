// Unit testbench of the key generator against an exact integer key model
`timescale 1ns / 1ps

module tb_ath_keygen;
  import ath_pkg::*;

  localparam int WATCHDOG_CYCLES = 6_000_000;
  localparam int STALL_LIMIT = 10_000;
  localparam int MAX_REPORTS = 20;
  localparam int GRID_MAX = 1023;
  localparam int BASE_MIN = -(1 << 23);
  localparam int BASE_MAX = (1 << 23) - 1;
  localparam int KEY_LATENCY = 5;

  // Float magnitudes as integers in units of 2^-149. FLT_MAX needs 277 bits and a bin
  // numerator five more.
  localparam int MAG_W = 288;
  typedef logic [MAG_W-1:0] magnitude_t;

  localparam logic [FLOAT_W-1:0] PLUS_INF = 32'h7F80_0000;
  localparam logic [FLOAT_W-1:0] MINUS_INF = 32'hFF80_0000;
  localparam logic [FLOAT_W-1:0] FLT_MAX = 32'h7F7F_FFFF;
  localparam logic [FLOAT_W-1:0] ONE = 32'h3F80_0000;

  // Direction x in [0], y in [1], z in [2]
  typedef logic [N_AXES-1:0][FLOAT_W-1:0] triple_t;

  // Stimulus entry: a ray or marker, or a configuration write applied before the next item
  typedef struct {
    bit is_config;
    int config_ctx;
    int config_exp;
    int config_base[N_AXES];
    key_mode_e config_mode;
    int config_dir_bits;
    bit is_table;
    int table_index;
    treelet_entry_t table_entry;
    bit literal;
    logic [KEY_W-1:0] literal_key;
    kg_in_t item;
  } stim_t;

  typedef struct {
    kg_out_t data;
    kg_in_t item;
    int exponent;
    int base[N_AXES];
    key_mode_e mode;
    int dir_bits;
    treelet_entry_t treelets[N_TREELETS];
    int treelet;
    bit literal;
    logic [KEY_W-1:0] literal_key;
    int accept_cycle;
    int first_valid;
    bit stalled;
  } expect_t;

  typedef struct {
    int face;
    int u_axis;
    int v_axis;
    int u_bin;
    int v_bin;
    int code;
    logic [MORTON_W-1:0] low;
  } direction_t;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  kg_in_t in_data;
  logic [EXP_W-1:0] cfg_exp[N_CTX];
  logic [BASE_W-1:0] cfg_base[N_CTX][3];
  key_mode_e cfg_mode[N_CTX];
  logic [DIR_BITS_W-1:0] cfg_dir_bits[N_CTX];
  treelet_entry_t cfg_treelets[N_TREELETS];
  logic out_valid;
  logic out_ready;
  kg_out_t out_data;

  stim_t stim_q[$];
  expect_t expect_q[$];
  int passed;
  int failed;
  int cycles;
  int idle_cycles;
  int in_valid_pct;
  int out_ready_pct;
  int config_churn_pct;
  int key_churn_pct;
  bit presenting;
  bit force_present;
  int reset_cycles;
  int rays_out;
  int markers_out;
  int nan_out;
  int cells_low;
  int cells_high;
  int cells_inside;
  kg_out_t held_data;
  bit held;
  int reset_left;
  bit first_cycle;
  int previous_taken;
  int latency_seen_min;
  int latency_seen_max;
  int covered[string];

  // Treelet stimulus state: what the builders have queued, and what the source last accepted
  treelet_entry_t planned_treelets[N_TREELETS];
  int planned_exp[N_CTX];
  int planned_base[N_CTX][N_AXES];
  int table_churn_pct;
  bit presented_literal;
  logic [KEY_W-1:0] presented_key;
  int literal_checked;
  int treelet_exact;
  bit last_was_ray;
  key_mode_e last_mode;
  int last_accept;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  ath_keygen u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_valid       (in_valid),
      .o_ready       (in_ready),
      .i_data        (in_data),
      .i_ctx_exp     (cfg_exp),
      .i_ctx_base    (cfg_base),
      .i_ctx_key_mode(cfg_mode),
      .i_ctx_dir_bits(cfg_dir_bits),
      .i_treelets    (cfg_treelets),
      .o_valid       (out_valid),
      .i_ready       (out_ready),
      .o_data        (out_data)
  );

  // Float decoding
  function automatic bit is_nan(logic [FLOAT_W-1:0] bits);
    return (bits[30:23] == 8'hFF) && (bits[22:0] != 0);
  endfunction

  function automatic bit is_inf(logic [FLOAT_W-1:0] bits);
    return bits[30:0] == 31'h7F80_0000;
  endfunction

  function automatic bit is_denormal(logic [FLOAT_W-1:0] bits);
    return bits[30:23] == 8'h00 && bits[22:0] != 0;
  endfunction

  // |f| × 2^149 for a finite float
  function automatic magnitude_t magnitude(logic [FLOAT_W-1:0] bits);
    if (bits[30:23] == 8'h00) return magnitude_t'(bits[22:0]);
    return magnitude_t'({1'b1, bits[22:0]}) << (int'(bits[30:23]) - 1);
  endfunction

  // |a| >= |b|, neither a NaN
  function automatic bit not_smaller(logic [FLOAT_W-1:0] a, logic [FLOAT_W-1:0] b);
    if (is_inf(a)) return 1'b1;
    if (is_inf(b)) return 1'b0;
    return magnitude(a) >= magnitude(b);
  endfunction

  function automatic bit same_magnitude(logic [FLOAT_W-1:0] a, logic [FLOAT_W-1:0] b);
    return not_smaller(a, b) && not_smaller(b, a);
  endfunction

  // Offset model: floor(o × 2^-e) - base in integers, before the clamp. Infinities are
  // placed far beyond either end of the grid.
  function automatic longint offset_model(logic [FLOAT_W-1:0] bits, int exponent, int base);
    magnitude_t mag;
    magnitude_t whole;
    int shift;
    longint floored;
    if (is_inf(bits)) return bits[31] ? -(longint'(1) << 48) : (longint'(1) << 48);
    mag   = magnitude(bits);
    shift = 149 + exponent;
    whole = mag >> shift;
    if (whole > (magnitude_t'(1) << 40)) whole = magnitude_t'(1) << 40;
    floored = longint'(whole);
    if (bits[31]) begin
      if ((mag & ((magnitude_t'(1) << shift) - 1)) != 0) floored++;
      floored = -floored;
    end
    return floored - longint'(base);
  endfunction

  function automatic int cell_model(logic [FLOAT_W-1:0] bits, int exponent, int base);
    longint offset;
    offset = offset_model(bits, exponent, base);
    if (offset < 0) return 0;
    if (offset > GRID_MAX) return GRID_MAX;
    return int'(offset);
  endfunction

  // The cell was not clamped
  function automatic bit on_grid(logic [FLOAT_W-1:0] bits, int exponent, int base);
    longint offset;
    offset = offset_model(bits, exponent, base);
    return offset >= 0 && offset <= GRID_MAX;
  endfunction

  // Direction model: face, minor bins and the low 30 key bits
  function automatic int dir_bin(logic [FLOAT_W-1:0] minor, logic [FLOAT_W-1:0] major, int bits);
    magnitude_t quotient;
    int top;
    top = (1 << bits) - 1;
    if (is_inf(major)) return is_inf(minor) ? top : 0;
    if (magnitude(major) == 0) return 0;
    quotient = (magnitude(minor) << bits) / magnitude(major);
    return (quotient > magnitude_t'(top)) ? top : int'(quotient);
  endfunction

  function automatic direction_t direction_model(triple_t dir, logic [MORTON_W-1:0] morton,
                                                 int bits);
    direction_t result;
    logic [MORTON_W-1:0] dir_code;
    if (not_smaller(dir[0], dir[1]) && not_smaller(dir[0], dir[2])) result.face = 0;
    else if (not_smaller(dir[1], dir[2])) result.face = 1;
    else result.face = 2;
    result.u_axis = (result.face == 0) ? 1 : 0;
    result.v_axis = (result.face == 2) ? 1 : 2;
    result.u_bin = dir_bin(dir[result.u_axis], dir[result.face], bits);
    result.v_bin = dir_bin(dir[result.v_axis], dir[result.face], bits);
    dir_code = '0;
    for (int i = 0; i < bits; i++) begin
      dir_code[2*i+1] = result.u_bin[i];
      dir_code[2*i]   = result.v_bin[i];
    end
    result.code = int'(dir_code);
    result.low = (MORTON_W'(result.face) << 28) | (dir_code << (28 - 2 * bits)) |
        (morton >> (2 * bits + 2));
    return result;
  endfunction

  function automatic logic [MORTON_W-1:0] morton_model(kg_in_t item, int exponent,
                                                       int base[N_AXES]);
    int cells[N_AXES];
    logic [MORTON_W-1:0] morton;
    cells[0] = cell_model(item.origin_x, exponent, base[0]);
    cells[1] = cell_model(item.origin_y, exponent, base[1]);
    cells[2] = cell_model(item.origin_z, exponent, base[2]);
    morton   = '0;
    for (int i = 0; i < CELL_W; i++) begin
      morton[3*i+2] = cells[0][i];
      morton[3*i+1] = cells[1][i];
      morton[3*i]   = cells[2][i];
    end
    return morton;
  endfunction

  function automatic triple_t directions(kg_in_t item);
    return {item.dir_z, item.dir_y, item.dir_x};
  endfunction

  function automatic triple_t origin_floats(kg_in_t item);
    return {item.origin_z, item.origin_y, item.origin_x};
  endfunction

  // Treelet model: box test, owner and enable, then the lowest matching index
  function automatic bit box_holds(treelet_entry_t entry, int cells[N_AXES]);
    for (int axis = 0; axis < N_AXES; axis++) begin
      if (cells[axis] < int'(entry.low[axis]) || cells[axis] > int'(entry.high[axis])) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit treelet_match(treelet_entry_t entry, int ctx, int cells[N_AXES]);
    return entry.enable && int'(entry.owner) == ctx && box_holds(entry, cells);
  endfunction

  function automatic int treelet_model(kg_in_t item, int exponent, int base[N_AXES],
                                       treelet_entry_t treelets[N_TREELETS]);
    triple_t origin;
    int cells[N_AXES];
    origin = origin_floats(item);
    for (int axis = 0; axis < N_AXES; axis++) begin
      if (!on_grid(origin[axis], exponent, base[axis])) return int'(TREELET_NONE);
      cells[axis] = cell_model(origin[axis], exponent, base[axis]);
    end
    for (int index = 0; index < N_TREELETS; index++) begin
      if (treelet_match(treelets[index], int'(item.ctx), cells)) return index;
    end
    return int'(TREELET_NONE);
  endfunction

  function automatic kg_out_t key_model(kg_in_t item, int exponent, int base[N_AXES],
                                        key_mode_e mode, int bits,
                                        treelet_entry_t treelets[N_TREELETS]);
    kg_out_t result;
    logic [MORTON_W-1:0] morton;
    result = '0;
    result.marker = item.marker;
    result.cause = item.cause;
    result.ctx = item.ctx;
    if (item.marker) return result;
    result.nan = item.nan;
    result.pair.slot = item.slot;
    result.pair.key.ctx = item.ctx;
    if (item.nan) begin
      result.pair.key.octant = '1;
      result.pair.key.morton = '1;
      return result;
    end
    morton = morton_model(item, exponent, base);
    result.pair.key.octant = {item.dir_x[31], item.dir_y[31], item.dir_z[31]};
    if (mode == KEY_DIRECTION)
      result.pair.key.morton = direction_model(directions(item), morton, bits).low;
    else if (mode == KEY_TREELET)
      result.pair.key.morton = {
        TREELET_W'(treelet_model(item, exponent, base, treelets)), morton[MORTON_W-1:TREELET_W]
      };
    else result.pair.key.morton = morton;
    return result;
  endfunction

  // Table entries
  function automatic treelet_entry_t reset_entry();
    treelet_entry_t entry;
    entry.enable = 1'b0;
    entry.owner  = '0;
    for (int axis = 0; axis < N_AXES; axis++) begin
      entry.low[axis]  = TREE_LOW_RESET;
      entry.high[axis] = TREE_HIGH_RESET;
    end
    return entry;
  endfunction

  function automatic treelet_entry_t make_entry(bit enable, int owner, int low_x, int low_y,
                                                int low_z, int high_x, int high_y, int high_z);
    treelet_entry_t entry;
    entry.enable = enable;
    entry.owner = CTX_W'(owner);
    entry.low = {cell_t'(low_z), cell_t'(low_y), cell_t'(low_x)};
    entry.high = {cell_t'(high_z), cell_t'(high_y), cell_t'(high_x)};
    return entry;
  endfunction

  // A cube of side 2 × radius + 1 around one cell, cut at the grid's edge
  function automatic treelet_entry_t cube_entry(int owner, int centre, int radius);
    int low;
    int high;
    low  = (centre - radius < 0) ? 0 : centre - radius;
    high = (centre + radius > GRID_MAX) ? GRID_MAX : centre + radius;
    return make_entry(1'b1, owner, low, low, low, high, high, high);
  endfunction

  // Worked examples of the treelet keys: context 1, e = 0, base 0, direction (1, 1, 1)
  localparam int N_EXAMPLES = 6;

  function automatic triple_t example_origin(int index);
    case (index)
      0: return {32'h421F_999A, 32'h41A0_0000, 32'h4148_0000};
      1: return {32'h420C_0000, 32'h41C8_0000, 32'h4170_0000};
      2: return {32'h4248_0000, 32'h4248_0000, 32'h4248_0000};
      3: return {32'h420C_0000, 32'h41C8_0000, 32'h411F_D70A};
      4: return {32'h420C_0000, 32'h41C8_0000, 32'hBF80_0000};
      default: return {32'h420C_0000, 32'h41C8_0000, PLUS_INF};
    endcase
  endfunction

  function automatic logic [KEY_W-1:0] example_key(int index);
    case (index)
      0: return 35'h2_0000_054E;
      1: return 35'h2_0000_0569;
      2: return 35'h2_0600_1F81;
      3: return 35'h2_3E00_0560;
      4: return 35'h2_3E00_0520;
      default: return 35'h2_3F24_9769;
    endcase
  endfunction

  // The first example with entry 0 given to context 2 or disabled: t = 31
  localparam logic [KEY_W-1:0] EXAMPLE_UNMATCHED_KEY = 35'h2_3E00_054E;

  function automatic void example_table(ref treelet_entry_t treelets[N_TREELETS]);
    foreach (treelets[index]) treelets[index] = reset_entry();
    treelets[0] = make_entry(1'b1, 1, 10, 20, 30, 19, 29, 39);
    treelets[3] = make_entry(1'b1, 1, 15, 0, 0, 100, 100, 100);
  endfunction

  function automatic kg_in_t example_ray(int index);
    kg_in_t  item;
    triple_t origin;
    item = '0;
    origin = example_origin(index);
    item.ctx = 2'd1;
    item.slot = slot_t'(index);
    item.origin_x = origin[0];
    item.origin_y = origin[1];
    item.origin_z = origin[2];
    item.dir_x = ONE;
    item.dir_y = ONE;
    item.dir_z = ONE;
    return item;
  endfunction

  // Model against the worked examples of the specification
  function automatic void model_selftest();
    logic [FLOAT_W-1:0] origins[6];
    int exponents[6];
    int bases[6];
    int cells[6];
    triple_t examples[$];
    int bits[$];
    int faces[$];
    int codes[$];
    kg_in_t item;
    kg_out_t key;
    int base[N_AXES];
    treelet_entry_t treelets[N_TREELETS];
    origins = '{32'h40B8_0000, 32'hC0B8_0000, 32'h3E99_999A, 32'h8000_0000, 32'h7149_F2CA, 1};
    exponents = '{1, 1, -2, 0, 0, -127};
    bases = '{0, -10, 0, -4, 0, 0};
    cells = '{2, 7, 1, 4, 1023, 0};
    foreach (origins[i]) begin
      if (cell_model(origins[i], exponents[i], bases[i]) != cells[i])
        report_failure($sformatf("cell model disagrees with cell example %0d", i));
    end

    examples = '{
        {32'hBFC0_0000, 32'h3F00_0000, 32'h4000_0000},
        {32'hBFC0_0000, 32'h3F00_0000, 32'h4000_0000},
        {32'hBFC0_0000, 32'h3F00_0000, 32'h4000_0000},
        {32'h4040_0000, 32'hC080_0000, 32'h3E80_0000},
        {32'h3FC0_0000, 32'h3F80_0000, 32'h3F80_0000},
        {32'h3F00_0000, 32'hBF80_0000, 32'h3F80_0000},
        {32'h0000_0000, 32'h7E00_0000, PLUS_INF},
        {32'h3F80_0000, MINUS_INF, PLUS_INF},
        {32'h0000_0000, 32'h0070_0000, 32'h0080_0000},
        {32'h0000_0000, 32'h8000_0000, 32'h0000_0000}
    };
    bits = '{3, 5, 1, 3, 3, 3, 3, 3, 3, 3};
    faces = '{0, 0, 0, 1, 2, 0, 0, 0, 0, 0};
    codes = '{28, 448, 1, 20, 51, 58, 0, 42, 42, 0};
    foreach (examples[i]) begin
      direction_t found;
      found = direction_model(examples[i], '0, bits[i]);
      if (found.face != faces[i] || found.code != codes[i])
        report_failure($sformatf(
                       "direction example %0d gives face %0d dir %0d", i, found.face, found.code));
    end

    item = '0;
    item.ctx = 2'd1;
    item.origin_x = 32'h4400_0000;
    item.dir_x = 32'h4000_0000;
    item.dir_y = 32'h3F00_0000;
    item.dir_z = 32'hBFC0_0000;
    base = '{0, 0, 0};
    foreach (treelets[index]) treelets[index] = reset_entry();
    key = key_model(item, 0, base, KEY_DIRECTION, 3, treelets);
    if (key.pair.key != 35'h2_4720_0000) report_failure("direction key example");
    item.ctx = 2'd2;
    item.origin_x = 32'hC040_0000;
    item.origin_y = 32'h4000_0000;
    item.origin_z = 32'h4040_0000;
    item.dir_x = 32'hBF80_0000;
    item.dir_y = 32'h4000_0000;
    item.dir_z = 32'h8000_0000;
    base = '{-4, 0, 0};
    key = key_model(item, 0, base, KEY_ORIGIN, 3, treelets);
    if (key.pair.key != 35'h5_4000_001D) report_failure("origin key example");

    base = '{0, 0, 0};
    example_table(treelets);
    for (int index = 0; index < N_EXAMPLES; index++) begin
      key = key_model(example_ray(index), 0, base, KEY_TREELET, 3, treelets);
      if (key.pair.key != example_key(index))
        report_failure($sformatf("treelet example %0d gives key %h", index, key.pair.key));
    end
    treelets[0].owner = 2'd2;
    key = key_model(example_ray(0), 0, base, KEY_TREELET, 3, treelets);
    if (key.pair.key != EXAMPLE_UNMATCHED_KEY) report_failure("treelet example with owner 2");
    treelets[0].owner = 2'd1;
    treelets[0].enable = 1'b0;
    key = key_model(example_ray(0), 0, base, KEY_TREELET, 3, treelets);
    if (key.pair.key != EXAMPLE_UNMATCHED_KEY) report_failure("treelet example disabled");
  endfunction

  // Classes of checked cases
  function automatic string mode_label(key_mode_e mode);
    case (mode)
      KEY_DIRECTION: return "direction";
      KEY_TREELET: return "treelet";
      default: return "origin";
    endcase
  endfunction

  function automatic void hit(string name);
    if (!covered.exists(name)) covered[name] = 0;
    covered[name]++;
  endfunction

  function automatic void classify(expect_t entry);
    kg_in_t item;
    triple_t dir;
    logic [FLOAT_W-1:0] lanes[6];
    string lane_names[6];
    string mode_name;
    direction_t found;
    int bits;
    int top;
    item = entry.item;
    bits = entry.dir_bits;
    top  = (1 << bits) - 1;
    if (item.marker) begin
      hit("marker");
      return;
    end
    mode_name = mode_label(entry.mode);
    lanes = '{item.origin_x, item.origin_y, item.origin_z, item.dir_x, item.dir_y, item.dir_z};
    lane_names = '{"origin x", "origin y", "origin z", "direction x", "direction y", "direction z"};
    if (item.nan) begin
      bit any;
      any = 1'b0;
      foreach (lanes[i]) begin
        if (is_nan(lanes[i])) begin
          hit($sformatf("%s mode, NaN in %s", mode_name, lane_names[i]));
          any = 1'b1;
        end
      end
      if (!any) hit($sformatf("%s mode, NaN in tmin or tmax only", mode_name));
      return;
    end
    if (entry.mode == KEY_ORIGIN) begin
      hit($sformatf("context %0d origin mode", item.ctx));
      return;
    end
    if (entry.mode == KEY_TREELET) begin
      classify_treelet(entry);
      return;
    end

    hit($sformatf("context %0d direction mode, b = %0d", item.ctx, bits));
    dir   = directions(item);
    found = direction_model(dir, '0, bits);
    hit($sformatf("face %0d", found.face));
    for (int a = 0; a < N_AXES; a++) begin
      if (dir[a] == 32'h0000_0000) hit("component +0");
      if (dir[a] == 32'h8000_0000) hit("component -0");
      if (dir[a] == PLUS_INF) hit("component +inf");
      if (dir[a] == MINUS_INF) hit("component -inf");
      for (int b = a + 1; b < N_AXES; b++) begin
        if (same_magnitude(dir[a], dir[b]) && dir[a][30:0] != 0) begin
          if (a == found.face) hit($sformatf("face %0d, minor tied with the major", found.face));
          else hit($sformatf("face %0d, minors tied", found.face));
        end
      end
    end
    if (dir[0][30:0] == 0 && dir[1][30:0] == 0 && dir[2][30:0] == 0) hit("all-zero direction");
    if (same_magnitude(dir[0], dir[1]) && same_magnitude(dir[1], dir[2]) && dir[0][30:0] != 0)
      hit("three-way tie");
    if (is_denormal(dir[found.face])) hit("denormal major");

    for (int side = 0; side < 2; side++) begin
      int axis;
      logic [FLOAT_W-1:0] major;
      logic [FLOAT_W-1:0] minor;
      magnitude_t remainder;
      int bin;
      axis  = (side == 0) ? found.u_axis : found.v_axis;
      bin   = (side == 0) ? found.u_bin : found.v_bin;
      major = dir[found.face];
      minor = dir[axis];
      if (is_inf(major)) begin
        if (is_inf(minor)) hit("infinite major and minor");
        else if (minor[30:0] == FLT_MAX[30:0]) hit("infinite major, FLT_MAX minor");
        else if (minor[30:0] == {8'(255 - bits), 23'h0})
          hit($sformatf("b = %0d, infinite major, minor 2^(128-b)", bits));
        else hit("infinite major, other finite minor");
        continue;
      end
      if (major[30:0] == 0) continue;
      if (is_denormal(minor)) hit("denormal minor");
      if (major[30:23] != 0 && minor[30:23] != 0) begin
        if (int'(major[30:23]) - int'(minor[30:23]) == bits)
          hit($sformatf("b = %0d, exponent gap b", bits));
        if (int'(major[30:23]) - int'(minor[30:23]) == bits + 1)
          hit($sformatf("b = %0d, exponent gap b+1", bits));
      end
      if (same_magnitude(minor, major)) hit("minor equal to the major");
      else if (bin == top) hit($sformatf("b = %0d, top bin below the major", bits));
      remainder = (magnitude(minor) << bits) % magnitude(major);
      if (minor[30:0] != 0 && !same_magnitude(minor, major) && remainder == 0)
        hit($sformatf("b = %0d, exact bin boundary", bits));
      if (bin == 0 && minor[30:0] != 0) hit($sformatf("b = %0d, non-zero minor in bin 0", bits));
    end
  endfunction

  function automatic void classify_treelet(expect_t entry);
    string axis_names[N_AXES];
    triple_t origin;
    int cells[N_AXES];
    int ctx;
    bit grid;
    int matching;
    axis_names = '{"x", "y", "z"};
    origin = origin_floats(entry.item);
    ctx = int'(entry.item.ctx);
    hit($sformatf("context %0d treelet mode", ctx));
    grid = 1'b1;
    for (int axis = 0; axis < N_AXES; axis++) begin
      cells[axis] = cell_model(origin[axis], entry.exponent, entry.base[axis]);
      if (!on_grid(origin[axis], entry.exponent, entry.base[axis])) grid = 1'b0;
      if (is_inf(origin[axis])) hit("treelet mode, infinite origin");
    end

    // Clamped cells that a box would hold if the clamp were ignored
    if (!grid) begin
      hit("treelet none, off grid");
      foreach (entry.treelets[index]) begin
        if (treelet_match(entry.treelets[index], ctx, cells)) begin
          hit("clamped origin, clamped cells inside a box");
          break;
        end
      end
      return;
    end

    if (entry.treelet == int'(TREELET_NONE)) hit("treelet none, on grid");
    else hit($sformatf("treelet t = %0d", entry.treelet));
    matching = 0;
    foreach (entry.treelets[index]) begin
      if (treelet_match(entry.treelets[index], ctx, cells)) matching++;
    end
    if (matching > 1) hit("overlapping entries, lower index wins");
    if (entry.treelet != int'(TREELET_NONE)) begin
      treelet_entry_t found;
      found = entry.treelets[entry.treelet];
      for (int axis = 0; axis < N_AXES; axis++) begin
        if (cells[axis] == int'(found.low[axis])) hit({"on low face ", axis_names[axis]});
        if (cells[axis] == int'(found.high[axis])) hit({"on high face ", axis_names[axis]});
        if (origin[axis] == 32'h0000_0000) hit("+0 origin in a box");
        if (origin[axis] == 32'h8000_0000) hit("-0 origin in a box");
      end
    end

    // Entries that miss the ray for exactly one reason
    foreach (entry.treelets[index]) begin
      treelet_entry_t box;
      int outside;
      int missed;
      box = entry.treelets[index];
      outside = 0;
      missed = 0;
      for (int axis = 0; axis < N_AXES; axis++) begin
        if (cells[axis] < int'(box.low[axis]) || cells[axis] > int'(box.high[axis])) begin
          outside++;
          missed = axis;
        end
      end
      if (outside == 0 && !box.enable && int'(box.owner) == ctx) hit("disabled box");
      if (outside == 0 && box.enable && int'(box.owner) != ctx) hit("box of another context");
      if (outside == 1 && box.enable && int'(box.owner) == ctx) begin
        if (box.low[missed] > box.high[missed]) hit("entry empty on an axis");
        else if (cells[missed] == int'(box.low[missed]) - 1)
          hit({"one cell below low face ", axis_names[missed]});
        else if (cells[missed] == int'(box.high[missed]) + 1)
          hit({"one cell above high face ", axis_names[missed]});
      end
    end
  endfunction

  // Nearest float toward zero, for building stimulus only
  function automatic logic [FLOAT_W-1:0] real_to_f32(real value);
    logic [63:0] bits;
    int unbiased;
    int shift;
    logic [53:0] mantissa;
    bits = $realtobits(value);
    if (bits[62:52] == 11'h7FF) return {bits[63], 8'hFF, (bits[51:0] != 0) ? 23'h400000 : 23'h0};
    if (bits[62:52] == 11'h000) return {bits[63], 31'h0};
    unbiased = int'(bits[62:52]) - 1023;
    if (unbiased > 127) return {bits[63], 8'hFF, 23'h0};
    if (unbiased >= -126) return {bits[63], 8'(unbiased + 127), bits[51:29]};
    shift = 52 - (unbiased + 149);
    if (shift > 53) return {bits[63], 31'h0};
    mantissa = {2'b01, bits[51:0]} >> shift;
    return {bits[63], 8'h00, mantissa[22:0]};
  endfunction

  // mantissa × 2^exponent, exact while the mantissa fits the float
  function automatic logic [FLOAT_W-1:0] float_of(longint mantissa, int exponent);
    return real_to_f32(real'(mantissa) * (2.0 ** exponent));
  endfunction

  function automatic logic [FLOAT_W-1:0] random_normal(int low, int high);
    return {1'b0, 8'($urandom_range(high, low)), 23'($urandom)};
  endfunction

  function automatic logic [FLOAT_W-1:0] random_denormal();
    return {1'b0, 8'h00, 23'($urandom_range(23'h7F_FFFF, 1))};
  endfunction

  // Positive float of smaller magnitude, zero for a zero
  function automatic logic [FLOAT_W-1:0] smaller(logic [FLOAT_W-1:0] bits);
    if (bits[30:0] == 0) return '0;
    return {1'b0, 31'($urandom_range(32'(bits[30:0]) - 1, 0))};
  endfunction

  function automatic logic [FLOAT_W-1:0] random_sign(logic [FLOAT_W-1:0] bits);
    return {1'($urandom), bits[30:0]};
  endfunction

  function automatic logic [FLOAT_W-1:0] random_nan();
    int pick;
    pick = $urandom_range(3);
    case (pick)
      0: return 32'h7FC0_0000;
      1: return 32'h7F80_0001;
      2: return 32'hFFFF_FFFF;
      default: return {1'($urandom), 8'hFF, 23'($urandom_range(23'h7F_FFFF, 1))};
    endcase
  endfunction

  function automatic logic [FLOAT_W-1:0] random_float();
    logic [FLOAT_W-1:0] bits;
    bits = $urandom;
    while (is_nan(bits)) bits = $urandom;
    return bits;
  endfunction

  function automatic kg_in_t random_item();
    logic [255:0] raw;
    for (int i = 0; i < 8; i++) raw[32*i+:32] = $urandom;
    return kg_in_t'(raw[$bits(kg_in_t)-1:0]);
  endfunction

  // Stimulus builders
  function automatic kg_in_t make_full_ray(int ctx, triple_t origin, triple_t dir, bit nan);
    kg_in_t item;
    item.marker = 1'b0;
    item.cause = mark_cause_e'($urandom_range(2));
    item.ctx = CTX_W'(ctx);
    item.slot = slot_t'($urandom);
    item.origin_x = origin[0];
    item.origin_y = origin[1];
    item.origin_z = origin[2];
    item.dir_x = dir[0];
    item.dir_y = dir[1];
    item.dir_z = dir[2];
    item.nan = nan;
    for (int axis = 0; axis < N_AXES; axis++) item.nan |= is_nan(origin[axis]) | is_nan(dir[axis]);
    return item;
  endfunction

  // Origin-mode stimulus, directions drawn over every encoding
  function automatic kg_in_t make_ray(int ctx, logic [FLOAT_W-1:0] x, logic [FLOAT_W-1:0] y,
                                      logic [FLOAT_W-1:0] z, bit nan);
    return make_full_ray(ctx, {z, y, x}, {$urandom, $urandom, $urandom}, nan);
  endfunction

  function automatic kg_in_t make_marker();
    kg_in_t item;
    item = random_item();
    item.marker = 1'b1;
    item.cause = mark_cause_e'($urandom_range(2));
    return item;
  endfunction

  // A literal key from the specification is checked besides the model's
  task automatic push_item(kg_in_t item, bit literal = 1'b0, logic [KEY_W-1:0] literal_key = '0);
    stim_t entry;
    entry.is_config = 1'b0;
    entry.is_table = 1'b0;
    entry.literal = literal;
    entry.literal_key = literal_key;
    entry.item = item;
    stim_q.push_back(entry);
    if ($urandom_range(99) < 6) begin
      entry.literal = 1'b0;
      entry.item = make_marker();
      stim_q.push_back(entry);
    end
  endtask

  task automatic push_config(int ctx, int exponent, int base[N_AXES], key_mode_e mode = KEY_ORIGIN,
                             int dir_bits = DIR_BITS_RESET);
    stim_t entry;
    entry.is_config = 1'b1;
    entry.is_table = 1'b0;
    entry.literal = 1'b0;
    entry.config_ctx = ctx;
    entry.config_exp = exponent;
    entry.config_base = base;
    entry.config_mode = mode;
    entry.config_dir_bits = dir_bits;
    stim_q.push_back(entry);
    planned_exp[ctx]  = exponent;
    planned_base[ctx] = base;
  endtask

  // Table writes wait at the head of the stimulus until no ray in flight could match the
  // entry before or after the write, as the register file guarantees in the block
  task automatic push_entry(int index, treelet_entry_t value);
    stim_t entry;
    entry.is_config = 1'b0;
    entry.is_table = 1'b1;
    entry.literal = 1'b0;
    entry.table_index = index;
    entry.table_entry = value;
    stim_q.push_back(entry);
    planned_treelets[index] = value;
  endtask

  task automatic push_table(treelet_entry_t treelets[N_TREELETS]);
    for (int index = 0; index < N_TREELETS; index++) push_entry(index, treelets[index]);
  endtask

  task automatic clear_table();
    for (int index = 0; index < N_TREELETS; index++) push_entry(index, reset_entry());
  endtask

  function automatic key_mode_e random_mode();
    int pick;
    pick = $urandom_range(3);
    case (pick)
      0: return KEY_ORIGIN;
      3: return KEY_TREELET;
      default: return KEY_DIRECTION;
    endcase
  endfunction

  // Random box, sometimes empty on an axis, thin, at the grid's edge or the whole grid
  function automatic treelet_entry_t random_treelet_entry();
    treelet_entry_t entry;
    entry.enable = $urandom_range(99) < 80;
    entry.owner  = CTX_W'($urandom);
    for (int axis = 0; axis < N_AXES; axis++) begin
      int low;
      int size;
      int pick;
      pick = $urandom_range(7);
      case (pick)
        0: size = 0;
        1, 2: size = $urandom_range(15);
        3, 4: size = $urandom_range(127);
        default: size = $urandom_range(1023);
      endcase
      low  = $urandom_range(GRID_MAX);
      pick = $urandom_range(9);
      if (pick == 0) low = 0;
      if (pick == 1) low = GRID_MAX - size;
      if (low < 0) low = 0;
      entry.low[axis]  = cell_t'(low);
      entry.high[axis] = cell_t'((low + size > GRID_MAX) ? GRID_MAX : low + size);
      if ($urandom_range(29) == 0) begin
        entry.high[axis] = cell_t'($urandom_range(GRID_MAX - 1));
        entry.low[axis]  = entry.high[axis] + 1;
      end
    end
    return entry;
  endfunction

  task automatic push_random_entries(int count);
    repeat (count) push_entry($urandom_range(N_TREELETS - 1), random_treelet_entry());
  endtask

  // Floats of a cell on the grid of e and base: its lowest, its highest, or one inside
  function automatic logic [FLOAT_W-1:0] cell_low_float(int position, int exponent, int base);
    return real_to_f32((real'(base) + real'(position)) * (2.0 ** exponent));
  endfunction

  function automatic logic [FLOAT_W-1:0] cell_high_float(int position, int exponent, int base);
    logic [FLOAT_W-1:0] next;
    next = cell_low_float(position + 1, exponent, base);
    if (next[30:0] == 0) return 32'h8000_0001;
    return next[31] ? next + 1 : next - 1;
  endfunction

  function automatic logic [FLOAT_W-1:0] cell_float(int position, int exponent, int base);
    int  pick;
    real fraction;
    pick = $urandom_range(3);
    fraction = real'($urandom_range(1023) + 1) / 1025.0;
    case (pick)
      0: return cell_low_float(position, exponent, base);
      1: return cell_high_float(position, exponent, base);
      default: return real_to_f32((real'(base) + real'(position) + fraction) * (2.0 ** exponent));
    endcase
  endfunction

  function automatic triple_t cells_origin(int ctx, int x, int y, int z);
    triple_t origin;
    int cells[N_AXES];
    cells = '{x, y, z};
    for (int axis = 0; axis < N_AXES; axis++) begin
      origin[axis] = cell_float(cells[axis], planned_exp[ctx], planned_base[ctx][axis]);
    end
    return origin;
  endfunction

  function automatic triple_t random_direction();
    return {random_float(), random_float(), random_float()};
  endfunction

  // Ray whose origin lies in the given cells of its context's grid
  task automatic push_cells(int ctx, int x, int y, int z);
    push_item(make_full_ray(ctx, cells_origin(ctx, x, y, z), random_direction(), 1'b0));
  endtask

  task automatic push_origin(int ctx, logic [FLOAT_W-1:0] x, logic [FLOAT_W-1:0] y,
                             logic [FLOAT_W-1:0] z);
    push_item(make_full_ray(ctx, {z, y, x}, random_direction(), 1'b0));
  endtask

  // Origin in, on or next to a box of the planned table, preferably one the context owns
  function automatic triple_t treelet_origin(int ctx);
    triple_t origin;
    treelet_entry_t box;
    int pick;
    pick = $urandom_range(N_TREELETS - 1);
    for (int tries = 0; tries < 16; tries++) begin
      if (planned_treelets[pick].enable && int'(planned_treelets[pick].owner) == ctx) break;
      pick = $urandom_range(N_TREELETS - 1);
    end
    box = planned_treelets[pick];
    for (int axis = 0; axis < N_AXES; axis++) begin
      int low;
      int high;
      int position;
      int choice;
      low = int'(box.low[axis]);
      high = int'(box.high[axis]);
      choice = $urandom_range(9);
      case (choice)
        0: position = low;
        1: position = high;
        2: position = low - 1;
        3: position = high + 1;
        4: position = $urandom_range(GRID_MAX + 8) - 4;
        default: position = (low <= high) ? $urandom_range(high, low) : $urandom_range(GRID_MAX);
      endcase
      origin[axis] = cell_float(position, planned_exp[ctx], planned_base[ctx][axis]);
      choice = $urandom_range(239);
      if (choice < 6) begin
        case (choice)
          0: origin[axis] = 32'h0000_0000;
          1: origin[axis] = 32'h8000_0000;
          2: origin[axis] = PLUS_INF;
          3: origin[axis] = MINUS_INF;
          4: origin[axis] = 32'h8000_0001;
          default: origin[axis] = random_sign(FLT_MAX);
        endcase
      end
    end
    return origin;
  endfunction

  function automatic int random_base();
    int pick;
    pick = $urandom_range(3);
    case (pick)
      0: return $urandom_range(2047) - 1024;
      1: return BASE_MIN;
      2: return BASE_MAX;
      default: return int'($signed(24'($urandom)));
    endcase
  endfunction

  function automatic int random_dir_bits();
    return $urandom_range(DIR_BITS_MAX, DIR_BITS_MIN);
  endfunction

  // Origin near the grid of a context, a little beyond it on either side
  function automatic triple_t grid_origin(int exponent, int base[N_AXES]);
    triple_t origin;
    for (int axis = 0; axis < N_AXES; axis++) begin
      real offset;
      offset = real'(base[axis]) + real'($urandom_range(1040)) - 8.0 +
          real'($urandom) / 4294967296.0;
      origin[axis] = real_to_f32(offset * (2.0 ** exponent));
    end
    return origin;
  endfunction

  // k * 2^e and its neighbours one ulp either side, NaN neighbours left out
  function automatic void add_boundary(ref logic [FLOAT_W-1:0] list[$], input longint k,
                                       input int exponent);
    logic [FLOAT_W-1:0] bits;
    bits = real_to_f32(real'(k) * (2.0 ** exponent));
    list.push_back(bits);
    if (bits[30:0] != 31'h7F80_0000) list.push_back(bits + 1);
    if (bits[30:0] != 31'h0) list.push_back(bits - 1);
  endfunction

  // Every e with four base sets, values at and around cell boundaries on each axis
  task automatic build_boundary_sweep();
    int base_sets[N_CTX][N_AXES];
    logic [FLOAT_W-1:0] values[N_AXES][$];
    int rays;
    base_sets[0] = '{0, -1, 5};
    base_sets[1] = '{BASE_MIN, BASE_MAX, -512};
    base_sets[2] = '{1000, -1000, 1 << 22};
    for (int exponent = -128; exponent <= 127; exponent++) begin
      base_sets[3] = '{random_base(), random_base(), random_base()};
      for (int ctx = 0; ctx < N_CTX; ctx++) begin
        push_config(ctx, exponent, base_sets[ctx]);
      end
      for (int ctx = 0; ctx < N_CTX; ctx++) begin
        rays = 0;
        for (int axis = 0; axis < N_AXES; axis++) begin
          longint base;
          values[axis].delete();
          base = longint'(base_sets[ctx][axis]);
          add_boundary(values[axis], base - 2, exponent);
          add_boundary(values[axis], base - 1, exponent);
          add_boundary(values[axis], base, exponent);
          add_boundary(values[axis], base + 1, exponent);
          add_boundary(values[axis], base + 1022, exponent);
          add_boundary(values[axis], base + 1023, exponent);
          add_boundary(values[axis], base + 1024, exponent);
          add_boundary(values[axis], base + longint'($urandom_range(1023)), exponent);
          add_boundary(values[axis], 0, exponent);
          add_boundary(values[axis], -1, exponent);
          if (values[axis].size() > rays) rays = values[axis].size();
        end
        for (int index = 0; index < rays; index++) begin
          push_item(make_ray(
                    ctx,
                    values[0][index%values[0].size()],
                    values[1][(index+3)%values[1].size()],
                    values[2][(index+7)%values[2].size()],
                    1'b0
                    ));
        end
      end
    end
  endtask

  // Zeros, denormals, infinities, extremes and NaN over a spread of exponents
  task automatic build_specials();
    logic [FLOAT_W-1:0] specials[$];
    int exponents[$];
    int base[N_AXES];
    specials = '{
        32'h0000_0000,
        32'h8000_0000,
        32'h0000_0001,
        32'h8000_0001,
        32'h007F_FFFF,
        32'h807F_FFFF,
        32'h0040_0000,
        32'h8040_0000,
        32'h0080_0000,
        32'h8080_0000,
        32'h7F7F_FFFF,
        32'hFF7F_FFFF,
        32'h7F80_0000,
        32'hFF80_0000,
        32'h3F80_0000,
        32'hBF80_0000,
        32'h4B7F_FFFF,
        32'hCB7F_FFFF,
        32'h7149_F2CA,
        32'hF149_F2CA
    };
    for (int index = 0; index < 16; index++) begin
      specials.push_back({1'($urandom), 8'h00, 23'($urandom)});
    end
    exponents = '{-128, -127, -126, -125, -120, -100, -24, -23, -1, 0, 1, 23, 24, 100, 126, 127};
    for (int index = 0; index < 8; index++) exponents.push_back($urandom_range(255) - 128);
    foreach (exponents[e_index]) begin
      for (int base_set = 0; base_set < 4; base_set++) begin
        case (base_set)
          0: base = '{0, 0, 0};
          1: base = '{-1, -1024, -3};
          2: base = '{BASE_MIN, BASE_MAX, 0};
          default: base = '{random_base(), random_base(), random_base()};
        endcase
        push_config(base_set, exponents[e_index], base);
        foreach (specials[x_index]) begin
          push_item(make_ray(
                    base_set,
                    specials[x_index],
                    specials[(x_index+5)%specials.size()],
                    specials[(x_index+11)%specials.size()],
                    1'b0
                    ));
        end
        // NaN in an origin, and a NaN elsewhere in the ray flagged by ingest
        push_item(make_ray(base_set, 32'h7FC0_0000, 32'h3F80_0000, 32'h0, 1'b1));
        push_item(make_ray(base_set, 32'h0, 32'hFF80_0001, 32'h0, 1'b1));
        push_item(make_ray(base_set, 32'h3F80_0000, 32'h3F80_0000, 32'h7FFF_FFFF, 1'b1));
        push_item(make_ray(base_set, 32'h0, 32'h0, 32'h0, 1'b1));
      end
    end
  endtask

  // Random full-range bit patterns
  task automatic build_random_floats(int count);
    for (int index = 0; index < count; index++) begin
      push_item(make_ray(
                $urandom_range(N_CTX - 1), $urandom, $urandom, $urandom, $urandom_range(99) < 3));
    end
  endtask

  // Random values near the grid of the context, chosen from the configuration in force
  task automatic build_random_grid(int count);
    int exponent;
    int base[N_AXES];
    triple_t dir;
    for (int index = 0; index < count; index++) begin
      if (index % 64 == 0) begin
        exponent = $urandom_range(255) - 128;
        base = '{random_base(), random_base(), random_base()};
        if ($urandom_range(1))
          base = '{
              $urandom_range(4095) - 2048,
              $urandom_range(4095) - 2048,
              $urandom_range(4095) - 2048
          };
        push_config(index / 64 % N_CTX, exponent, base);
      end
      dir = {$urandom, $urandom, $urandom};
      push_item(make_full_ray(index / 64 % N_CTX, grid_origin(exponent, base), dir, 1'b0));
    end
  endtask

  // Direction corner list
  function automatic void add_triple(ref triple_t list[$], input logic [FLOAT_W-1:0] x,
                                     input logic [FLOAT_W-1:0] y, input logic [FLOAT_W-1:0] z);
    list.push_back({random_sign(z), random_sign(y), random_sign(x)});
  endfunction

  // Every axis order, so each magnitude is tried as x, y and z
  function automatic void add_permutations(ref triple_t list[$], input logic [FLOAT_W-1:0] a,
                                           input logic [FLOAT_W-1:0] b,
                                           input logic [FLOAT_W-1:0] c);
    add_triple(list, a, b, c);
    add_triple(list, a, c, b);
    add_triple(list, b, a, c);
    add_triple(list, b, c, a);
    add_triple(list, c, a, b);
    add_triple(list, c, b, a);
  endfunction

  function automatic void add_shuffled(ref triple_t list[$], input logic [FLOAT_W-1:0] a,
                                       input logic [FLOAT_W-1:0] b, input logic [FLOAT_W-1:0] c);
    int pick;
    pick = $urandom_range(5);
    case (pick)
      0: add_triple(list, a, b, c);
      1: add_triple(list, a, c, b);
      2: add_triple(list, b, a, c);
      3: add_triple(list, b, c, a);
      4: add_triple(list, c, a, b);
      default: add_triple(list, c, b, a);
    endcase
  endfunction

  function automatic void build_direction_corners(ref triple_t list[$]);
    logic [FLOAT_W-1:0] major;
    logic [FLOAT_W-1:0] minor;
    logic [FLOAT_W-1:0] two_power;

    // Examples of the specification
    add_triple(list, 32'h4000_0000, 32'h3F00_0000, 32'hBFC0_0000);
    add_triple(list, 32'h3E80_0000, 32'hC080_0000, 32'h4040_0000);
    add_triple(list, ONE, ONE, 32'h3FC0_0000);
    add_triple(list, ONE, 32'hBF80_0000, 32'h3F00_0000);
    add_triple(list, PLUS_INF, 32'h7E00_0000, 32'h0);
    add_triple(list, PLUS_INF, MINUS_INF, ONE);
    add_triple(list, 32'h0080_0000, 32'h0070_0000, 32'h0);

    // Ties between axes
    repeat (4) begin
      major = random_normal(1, 254);
      minor = smaller(major);
      add_permutations(list, major, major, minor);
      add_permutations(list, major, minor, minor);
      add_permutations(list, major, major, major);
      add_permutations(list, major, major, 32'h0);
    end
    add_permutations(list, 32'h0000_0001, 32'h0000_0001, 32'h0);
    add_permutations(list, FLT_MAX, FLT_MAX, ONE);

    // Exponent gaps of b and b+1, with the minor's mantissa equal, one either side, random
    for (int bits = DIR_BITS_MIN; bits <= DIR_BITS_MAX; bits++) begin
      for (int gap = bits; gap <= bits + 1; gap++) begin
        repeat (2) begin
          major = random_normal(gap + 1, 254);
          for (int variant = 0; variant < 4; variant++) begin
            minor = {1'b0, major[30:23] - 8'(gap), major[22:0]};
            if (variant == 1 && major[22:0] != 0) minor = minor - 1;
            if (variant == 2 && major[22:0] != 23'h7F_FFFF) minor = minor + 1;
            if (variant == 3) minor[22:0] = 23'($urandom);
            add_shuffled(list, major, minor, smaller(minor));
          end
        end
      end
    end

    // Minors at k/2^b of the major and one ulp either side, normal and denormal majors
    for (int bits = DIR_BITS_MIN; bits <= DIR_BITS_MAX; bits++) begin
      repeat (6) begin
        longint mantissa;
        int exponent;
        int k;
        k = $urandom_range((1 << bits) - 1, 1);
        if ($urandom_range(3) == 0) begin
          mantissa = longint'($urandom_range((1 << 18) - 1, 1)) << 5;
          exponent = -149;
        end else begin
          mantissa = longint'((1 << 18) | $urandom_range((1 << 18) - 1)) << 5;
          exponent = $urandom_range(253) - 149;
        end
        major = float_of(mantissa, exponent);
        minor = float_of(mantissa * k, exponent - bits);
        add_shuffled(list, major, minor, smaller(minor));
        add_shuffled(list, major, minor - 1, smaller(minor));
        add_shuffled(list, major, minor + 1, 32'h0);
      end
    end

    // Denormal majors and minors
    repeat (6) begin
      major = random_denormal();
      minor = smaller(major);
      add_shuffled(list, major, minor, smaller(minor));
      add_shuffled(list, random_normal(1, 24), random_denormal(), random_denormal());
    end
    add_permutations(list, 32'h007F_FFFF, 32'h0000_0001, 32'h0);
    add_shuffled(list, 32'h0080_0000, 32'h007F_FFFF, 32'h0000_0001);

    // Zeros of either sign, the all-zero direction in every octant
    for (int signs = 0; signs < 8; signs++) begin
      list.push_back({signs[0], 31'h0, signs[1], 31'h0, signs[2], 31'h0});
    end
    repeat (2) begin
      add_permutations(list, random_normal(1, 254), 32'h0, 32'h0);
      add_permutations(list, random_denormal(), 32'h0, 32'h0);
    end

    // Infinite majors with minors of 2^(128-b), FLT_MAX and infinity
    for (int bits = DIR_BITS_MIN; bits <= DIR_BITS_MAX; bits++) begin
      two_power = {1'b0, 8'(255 - bits), 23'h0};
      add_shuffled(list, PLUS_INF, two_power, 32'h0);
      add_shuffled(list, PLUS_INF, two_power, two_power);
      add_shuffled(list, PLUS_INF, two_power + 1, two_power - 1);
    end
    add_permutations(list, PLUS_INF, FLT_MAX, 32'h0);
    add_permutations(list, PLUS_INF, FLT_MAX, FLT_MAX);
    add_permutations(list, PLUS_INF, PLUS_INF, 32'h0);
    add_permutations(list, PLUS_INF, PLUS_INF, FLT_MAX);
    add_permutations(list, PLUS_INF, PLUS_INF, PLUS_INF);
    add_permutations(list, PLUS_INF, 32'h0000_0001, 32'h0);
    add_permutations(list, FLT_MAX, 32'h7F00_0000, 32'h0000_0001);
  endfunction

  // Corners through every context, with every b in every context and both modes side by side
  task automatic build_direction_rounds();
    triple_t corners[$];
    int exponent;
    int base[N_AXES];
    build_direction_corners(corners);
    for (int round = 0; round < 7; round++) begin
      for (int ctx = 0; ctx < N_CTX; ctx++) begin
        key_mode_e mode;
        int bits;
        mode = KEY_DIRECTION;
        bits = 1 + (round + ctx) % 5;
        if (round >= 5 && ctx % 2 == round % 2) mode = KEY_ORIGIN;
        exponent = $urandom_range(4) - 2;
        base = '{-512, -512, -512};
        push_config(ctx, exponent, base, mode, bits);
        foreach (corners[i]) begin
          push_item(make_full_ray(ctx, grid_origin(exponent, base), corners[i], 1'b0));
        end
      end
    end
  endtask

  // A NaN in each of the six floats and in tmin or tmax alone, in both modes
  task automatic build_nan_lanes();
    int base[N_AXES];
    base = '{-512, -512, -512};
    for (int ctx = 0; ctx < N_CTX; ctx++) begin
      push_config(ctx, 0, base, (ctx % 2 == 0) ? KEY_DIRECTION : KEY_ORIGIN, random_dir_bits());
      for (int lane = 0; lane <= 6; lane++) begin
        repeat (8) begin
          triple_t origin;
          triple_t dir;
          origin = grid_origin(0, base);
          dir = {random_float(), random_float(), random_float()};
          if (lane < 3) origin[lane] = random_nan();
          else if (lane < 6) dir[lane-3] = random_nan();
          push_item(make_full_ray(ctx, origin, dir, lane == 6));
        end
      end
    end
  endtask

  // Whole encoding space in every lane, random mode and b per context. Table writes can
  // hold the input while treelet-mode rays are in flight, so a run at full rate writes the
  // table only before its first ray.
  task automatic build_random_keys(int count, bit rewrites = 1'b1);
    int ctx;
    triple_t origin;
    triple_t dir;
    for (int index = 0; index < count; index++) begin
      if (index % 256 == 0) begin
        for (int ctx = 0; ctx < N_CTX; ctx++) begin
          int base[N_AXES];
          base = '{random_base(), random_base(), random_base()};
          push_config(ctx, $urandom_range(255) - 128, base, random_mode(), random_dir_bits());
        end
        if (index == 0 || rewrites) push_random_entries(4);
      end
      ctx = $urandom_range(N_CTX - 1);
      origin = {$urandom, $urandom, $urandom};
      dir = {$urandom, $urandom, $urandom};
      push_item(make_full_ray(ctx, origin, dir, $urandom_range(99) < 3));
    end
  endtask

  // Directions whose components lie within a few binades, so every bin is reached
  task automatic build_random_directions(int count);
    int exponent;
    int base[N_AXES];
    for (int index = 0; index < count; index++) begin
      triple_t dir;
      int top;
      if (index % 64 == 0) begin
        exponent = $urandom_range(6) - 3;
        base = '{
            $urandom_range(1023) - 1536,
            $urandom_range(1023) - 1536,
            $urandom_range(1023) - 1536
        };
        push_config(index / 64 % N_CTX, exponent, base, KEY_DIRECTION, random_dir_bits());
      end
      top = $urandom_range(254, 8);
      for (int axis = 0; axis < N_AXES; axis++) begin
        dir[axis] = {1'($urandom), 8'(top - $urandom_range(7)), 23'($urandom)};
      end
      push_item(make_full_ray(index / 64 % N_CTX, grid_origin(exponent, base), dir, 1'b0));
    end
  endtask

  // Treelet builders. Every table write goes through push_entry, so no entry that a ray in
  // flight could match changes under it.
  task automatic set_modes(key_mode_e mode0, key_mode_e mode1, key_mode_e mode2, key_mode_e mode3);
    int zero[N_AXES];
    zero = '{0, 0, 0};
    push_config(0, 0, zero, mode0);
    push_config(1, 0, zero, mode1);
    push_config(2, 0, zero, mode2);
    push_config(3, 0, zero, mode3);
  endtask

  // Worked examples, checked against the literal keys as well as the model
  task automatic build_treelet_examples();
    treelet_entry_t treelets[N_TREELETS];
    kg_in_t item;
    set_modes(KEY_ORIGIN, KEY_TREELET, KEY_DIRECTION, KEY_TREELET);
    example_table(treelets);
    push_table(treelets);
    repeat (4) begin
      for (int index = 0; index < N_EXAMPLES; index++) begin
        item = example_ray(index);
        item.slot = slot_t'($urandom);
        push_item(item, 1'b1, example_key(index));
      end
    end

    // Same origins from the other contexts
    for (int ctx = 0; ctx < N_CTX; ctx++) begin
      if (ctx == 1) continue;
      for (int index = 0; index < N_EXAMPLES; index++) begin
        item = example_ray(index);
        item.ctx = CTX_W'(ctx);
        push_item(item);
      end
    end

    // Entry 0 handed to context 2, then disabled
    push_entry(0, make_entry(1'b1, 2, 10, 20, 30, 19, 29, 39));
    repeat (3) push_item(example_ray(0), 1'b1, EXAMPLE_UNMATCHED_KEY);
    push_entry(0, make_entry(1'b0, 1, 10, 20, 30, 19, 29, 39));
    repeat (3) push_item(example_ray(0), 1'b1, EXAMPLE_UNMATCHED_KEY);
  endtask

  // Each face of a box at its lowest and highest float, and the cells just outside
  task automatic build_treelet_faces();
    int boxes[4];
    int zero[N_AXES];
    int offset[N_AXES];
    zero   = '{0, 0, 0};
    offset = '{-100, 250, -7};
    push_config(0, 0, zero, KEY_ORIGIN);
    push_config(1, 0, zero, KEY_TREELET);
    push_config(2, 0, zero, KEY_DIRECTION, 2);
    push_config(3, -3, offset, KEY_TREELET);
    clear_table();
    push_entry(5, make_entry(1'b1, 1, 100, 200, 300, 199, 299, 399));
    push_entry(11, make_entry(1'b1, 3, 0, 40, 900, 63, 40, 1023));
    push_entry(12, make_entry(1'b1, 1, 700, 700, 700, 700, 700, 700));
    push_entry(2, make_entry(1'b1, 3, 512, 0, 7, 515, 1023, 9));
    boxes = '{5, 11, 12, 2};
    foreach (boxes[b]) begin
      treelet_entry_t box;
      int ctx;
      int base[N_AXES];
      box  = planned_treelets[boxes[b]];
      ctx  = int'(box.owner);
      base = planned_base[ctx];
      for (int axis = 0; axis < N_AXES; axis++) begin
        int edges[4];
        edges = '{
            int'(box.low[axis]) - 1,
            int'(box.low[axis]),
            int'(box.high[axis]),
            int'(box.high[axis]) + 1
        };
        foreach (edges[k]) begin
          for (int top = 0; top < 2; top++) begin
            triple_t origin;
            for (int other = 0; other < N_AXES; other++) begin
              int interior;
              interior = $urandom_range(int'(box.high[other]), int'(box.low[other]));
              origin[other] = cell_float(interior, planned_exp[ctx], base[other]);
            end
            if (top) origin[axis] = cell_high_float(edges[k], planned_exp[ctx], base[axis]);
            else origin[axis] = cell_low_float(edges[k], planned_exp[ctx], base[axis]);
            push_item(make_full_ray(ctx, origin, random_direction(), 1'b0));
          end
        end
      end
    end
  endtask

  // Overlaps, empty axes, other owners, disabled entries, the grid's edge and nested boxes
  task automatic build_treelet_cases();
    treelet_entry_t treelets[N_TREELETS];
    treelet_entry_t whole;
    logic [FLOAT_W-1:0] below[6];
    logic [FLOAT_W-1:0] above[6];
    logic [FLOAT_W-1:0] shifted[9];
    int cells[3][N_AXES];
    set_modes(KEY_ORIGIN, KEY_TREELET, KEY_DIRECTION, KEY_TREELET);
    whole = make_entry(1'b1, 1, 0, 0, 0, GRID_MAX, GRID_MAX, GRID_MAX);

    // Overlapping boxes, the lower index wins whatever the sizes
    foreach (treelets[index]) treelets[index] = reset_entry();
    treelets[1] = cube_entry(1, 150, 50);
    treelets[2] = cube_entry(1, 510, 10);
    treelets[3] = cube_entry(1, 750, 50);
    treelets[4] = cube_entry(1, 750, 5);
    treelets[6] = cube_entry(1, 520, 70);
    treelets[9] = cube_entry(1, 500, 200);
    push_table(treelets);
    push_cells(1, 510, 510, 510);
    push_cells(1, 500, 520, 519);
    push_cells(1, 460, 589, 455);
    push_cells(1, 310, 690, 300);
    push_cells(1, 750, 750, 750);
    push_cells(1, 700, 700, 700);
    push_cells(1, 100, 150, 200);
    push_cells(1, 99, 150, 150);
    repeat (40)
      push_cells(1, $urandom_range(800, 250), $urandom_range(800, 250), $urandom_range(800, 250));

    // Entries empty on one axis, the reset box enabled, and one ordinary box
    foreach (treelets[index]) treelets[index] = reset_entry();
    treelets[0] = make_entry(1'b1, 1, 0, 500, 0, GRID_MAX, 499, GRID_MAX);
    treelets[1] = make_entry(1'b1, 1, 100, 100, 100, 99, 200, 200);
    treelets[2] = make_entry(1'b1, 1, 0, 0, 601, GRID_MAX, GRID_MAX, 600);
    treelets[3] = reset_entry();
    treelets[3].enable = 1'b1;
    treelets[3].owner = 2'd1;
    treelets[4] = cube_entry(1, 805, 5);
    push_table(treelets);
    push_cells(1, 512, 499, 512);
    push_cells(1, 512, 500, 512);
    push_cells(1, 99, 150, 150);
    push_cells(1, 100, 150, 150);
    push_cells(1, 150, 150, 150);
    push_cells(1, 5, 5, 600);
    push_cells(1, 5, 5, 601);
    push_cells(1, 0, 0, 0);
    push_cells(1, GRID_MAX, GRID_MAX, GRID_MAX);
    push_cells(1, 805, 805, 805);
    repeat (20)
      push_cells(1, $urandom_range(GRID_MAX), $urandom_range(GRID_MAX), $urandom_range(GRID_MAX));

    // Whole-grid entries of the other contexts ahead of the context's own box
    foreach (treelets[index]) treelets[index] = reset_entry();
    treelets[0] = whole;
    treelets[0].owner = 2'd2;
    treelets[1] = whole;
    treelets[1].owner = 2'd3;
    treelets[2] = whole;
    treelets[2].owner = 2'd0;
    treelets[7] = cube_entry(1, 250, 50);
    treelets[8] = cube_entry(0, 250, 50);
    push_table(treelets);
    cells[0] = '{250, 250, 250};
    cells[1] = '{50, 50, 50};
    cells[2] = '{GRID_MAX, 0, 512};
    for (int round = 0; round < 2; round++) begin
      if (round == 1) set_modes(KEY_TREELET, KEY_TREELET, KEY_TREELET, KEY_TREELET);
      repeat (3) begin
        foreach (cells[i]) begin
          for (int ctx = 0; ctx < N_CTX; ctx++) begin
            push_cells(ctx, cells[i][0], cells[i][1], cells[i][2]);
          end
        end
      end
    end
    set_modes(KEY_ORIGIN, KEY_TREELET, KEY_DIRECTION, KEY_TREELET);

    // Disabled entries ahead of an enabled one, then that one disabled too
    foreach (treelets[index]) treelets[index] = reset_entry();
    for (int index = 0; index < 4; index++) begin
      treelets[index] = whole;
      treelets[index].enable = 1'b0;
    end
    treelets[4] = cube_entry(1, 15, 5);
    treelets[5] = whole;
    treelets[5].enable = 1'b0;
    push_table(treelets);
    repeat (2) begin
      push_cells(1, 15, 15, 15);
      push_cells(1, 10, 20, 10);
      push_cells(1, 500, 500, 500);
    end
    push_entry(4, make_entry(1'b0, 1, 10, 10, 10, 20, 20, 20));
    repeat (2) begin
      push_cells(1, 15, 15, 15);
      push_cells(1, 10, 20, 10);
    end

    // Boxes at the grid's corners. Origins clamped onto the edge from outside miss them, and
    // zeros of either sign hit them.
    foreach (treelets[index]) treelets[index] = reset_entry();
    treelets[0] = make_entry(1'b1, 1, 0, 0, 0, 10, 10, 10);
    treelets[1] = make_entry(1'b1, 1, 1013, 1013, 1013, GRID_MAX, GRID_MAX, GRID_MAX);
    treelets[2] = make_entry(1'b1, 3, 0, 0, 0, 14, 14, 14);
    push_table(treelets);
    push_config(3, 0, '{-4, -4, -4}, KEY_TREELET);
    below = '{32'hBF80_0000, 32'hBF00_0000, 32'h8000_0001, 32'hF149_F2CA, MINUS_INF, 32'hFF7F_FFFF};
    above = '{32'h4480_0000, 32'h4480_1000, 32'h459C_4000, FLT_MAX, PLUS_INF, 32'h7149_F2CA};
    shifted = '{
        32'h0000_0000,
        32'h8000_0000,
        32'h8000_0001,
        32'hC080_0000,
        32'hC080_0001,
        32'h4128_0000,
        32'h4130_0000,
        PLUS_INF,
        MINUS_INF
    };
    for (int axis = 0; axis < N_AXES; axis++) begin
      triple_t origin;
      foreach (below[i]) begin
        origin = {32'h40B0_0000, 32'h40B0_0000, 32'h40B0_0000};
        origin[axis] = below[i];
        push_origin(1, origin[0], origin[1], origin[2]);
        origin = {32'h447F_2000, 32'h447F_2000, 32'h447F_2000};
        origin[axis] = above[i];
        push_origin(1, origin[0], origin[1], origin[2]);
      end
      origin = {32'h40B0_0000, 32'h40B0_0000, 32'h40B0_0000};
      origin[axis] = 32'h0000_0000;
      push_origin(1, origin[0], origin[1], origin[2]);
      origin[axis] = 32'h8000_0000;
      push_origin(1, origin[0], origin[1], origin[2]);
      origin = {32'h447F_2000, 32'h447F_2000, 32'h447F_2000};
      origin[axis] = 32'h447F_C000;
      push_origin(1, origin[0], origin[1], origin[2]);
      origin[axis] = 32'h447F_FFFF;
      push_origin(1, origin[0], origin[1], origin[2]);
      foreach (shifted[i]) begin
        origin = {32'h4020_0000, 32'h4020_0000, 32'h4020_0000};
        origin[axis] = shifted[i];
        push_origin(3, origin[0], origin[1], origin[2]);
      end
    end
    push_origin(1, 32'h0000_0000, 32'h0000_0000, 32'h0000_0000);
    push_origin(1, 32'h8000_0000, 32'h8000_0000, 32'h8000_0000);
    push_origin(3, 32'h8000_0000, 32'h8000_0000, 32'h8000_0000);
    push_origin(1, PLUS_INF, PLUS_INF, PLUS_INF);
    push_origin(1, MINUS_INF, MINUS_INF, MINUS_INF);
    push_config(3, 0, '{0, 0, 0}, KEY_TREELET);

    // Nested cubes around one cell, entry 15 the whole grid. A ray just outside cube k - 1
    // and inside cube k gets t = k, and the centre lies in all 16.
    for (int index = 0; index < N_TREELETS - 1; index++)
      treelets[index] = cube_entry(1, 512, 4 * (index + 1));
    treelets[N_TREELETS-1] = whole;
    push_table(treelets);
    repeat (3) push_cells(1, 512, 512, 512);
    for (int k = 0; k < N_TREELETS; k++) begin
      repeat (2) begin
        int point[N_AXES];
        int axis;
        int sign;
        axis = $urandom_range(N_AXES - 1);
        sign = $urandom_range(1) ? 1 : -1;
        point = '{512, 512, 512};
        point[axis] = 512 + sign * (4 * k + 1);
        push_cells(1, point[0], point[1], point[2]);
        if (k < N_TREELETS - 1) begin
          point[axis] = 512 + sign * 4 * (k + 1);
          push_cells(1, point[0], point[1], point[2]);
        end
      end
    end
    push_cells(1, 5, 5, 5);
    push_cells(1, GRID_MAX, 0, GRID_MAX);
    push_cells(3, 512, 512, 512);
  endtask

  // A NaN in each float and in tmin or tmax alone, with origins in the context's boxes
  task automatic build_treelet_nan();
    set_modes(KEY_TREELET, KEY_TREELET, KEY_TREELET, KEY_TREELET);
    for (int index = 0; index < N_TREELETS; index++) begin
      treelet_entry_t entry;
      entry = random_treelet_entry();
      if (index < N_CTX) entry = make_entry(1'b1, index, 0, 0, 0, GRID_MAX, GRID_MAX, GRID_MAX);
      push_entry(index, entry);
    end
    for (int ctx = 0; ctx < N_CTX; ctx++) begin
      for (int lane = 0; lane <= 6; lane++) begin
        repeat (8) begin
          triple_t origin;
          triple_t dir;
          origin = treelet_origin(ctx);
          dir = random_direction();
          if (lane < 3) origin[lane] = random_nan();
          else if (lane < 6) dir[lane-3] = random_nan();
          push_item(make_full_ray(ctx, origin, dir, lane == 6));
        end
      end
    end
  endtask

  // Random tables, grids and modes, origins around the boxes
  task automatic build_random_treelets(int count, bit treelet_only = 1'b0, bit rewrites = 1'b1);
    for (int index = 0; index < count; index++) begin
      int ctx;
      int base[N_AXES];
      triple_t origin;
      if (index == 0 || (rewrites && index % 128 == 0)) begin
        for (int config_ctx = 0; config_ctx < N_CTX; config_ctx++) begin
          key_mode_e mode;
          int pick;
          pick = $urandom_range(3);
          case (pick)
            0: base = '{0, 0, 0};
            1: base = '{random_base(), random_base(), random_base()};
            default:
            base = '{
                $urandom_range(2047) - 1024,
                $urandom_range(2047) - 1024,
                $urandom_range(2047) - 1024
            };
          endcase
          mode = $urandom_range(1) ? KEY_TREELET : random_mode();
          if (treelet_only) mode = KEY_TREELET;
          push_config(config_ctx, $urandom_range(6) - 3, base, mode, random_dir_bits());
        end
        push_random_entries($urandom_range(8, 1));
      end
      ctx  = $urandom_range(N_CTX - 1);
      base = planned_base[ctx];
      if ($urandom_range(9) == 0) origin = grid_origin(planned_exp[ctx], base);
      else origin = treelet_origin(ctx);
      push_item(make_full_ray(ctx, origin, random_direction(), $urandom_range(99) < 2));
    end
  endtask

  // Contexts 0 to 3 in origin, treelet, direction and treelet mode, rays round robin
  task automatic build_mode_interleave(int count);
    int zero[N_AXES];
    zero = '{0, 0, 0};
    push_config(0, 0, zero, KEY_ORIGIN);
    push_config(1, 0, zero, KEY_TREELET);
    push_config(2, 0, zero, KEY_DIRECTION, random_dir_bits());
    push_config(3, -1, '{-300, 0, 200}, KEY_TREELET);
    for (int index = 0; index < N_TREELETS; index++) begin
      treelet_entry_t entry;
      entry = random_treelet_entry();
      entry.owner = (index % 2 == 0) ? 2'd1 : 2'd3;
      push_entry(index, entry);
    end
    for (int index = 0; index < count; index++) begin
      int ctx;
      ctx = ($urandom_range(3) == 0) ? $urandom_range(N_CTX - 1) : index % N_CTX;
      push_item(make_full_ray(ctx, treelet_origin(ctx), random_direction(), 1'b0));
    end
  endtask

  // An entry is in use while a treelet-mode ray of its owner is in flight
  function automatic bit entry_in_use(treelet_entry_t entry);
    if (!entry.enable) return 1'b0;
    foreach (expect_q[i]) begin
      if (!expect_q[i].item.marker && expect_q[i].mode == KEY_TREELET &&
          expect_q[i].item.ctx == entry.owner)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit table_write_allowed(int index, treelet_entry_t value);
    return !entry_in_use(cfg_treelets[index]) && !entry_in_use(value);
  endfunction

  // Source, sink and checker
  function automatic void present_next();
    while (stim_q.size() > 0 && (stim_q[0].is_config || stim_q[0].is_table)) begin
      stim_t entry;
      if (stim_q[0].is_table) begin
        if (!table_write_allowed(stim_q[0].table_index, stim_q[0].table_entry)) begin
          hit("table write waits for rays in flight");
          in_valid <= 1'b0;
          in_data  <= random_item();
          force_present = 1'b0;
          return;
        end
        entry = stim_q.pop_front();
        cfg_treelets[entry.table_index] <= entry.table_entry;
        continue;
      end
      entry = stim_q.pop_front();
      cfg_exp[entry.config_ctx] <= EXP_W'(entry.config_exp);
      for (int axis = 0; axis < N_AXES; axis++) begin
        cfg_base[entry.config_ctx][axis] <= BASE_W'(entry.config_base[axis]);
      end
      cfg_mode[entry.config_ctx] <= entry.config_mode;
      cfg_dir_bits[entry.config_ctx] <= DIR_BITS_W'(entry.config_dir_bits);
    end
    if (stim_q.size() > 0 && (force_present || $urandom_range(99) < in_valid_pct)) begin
      stim_t entry;
      entry = stim_q.pop_front();
      in_valid <= 1'b1;
      in_data  <= entry.item;
      presented_literal = entry.literal;
      presented_key = entry.literal_key;
      presenting = 1'b1;
    end else begin
      if (stim_q.size() > 0) hit("input gap");
      in_valid <= 1'b0;
      in_data  <= random_item();
    end
    force_present = 1'b0;
  endfunction

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (!rst_n) begin
      reset_cycles <= reset_cycles + 1;
      if (in_ready !== 1'b0) report_failure("o_ready high during reset");
      if (reset_cycles > 0 && out_valid !== 1'b0) report_failure("o_valid high during reset");
      in_valid <= 1'b0;
      presenting = 1'b0;
      held = 1'b0;
      expect_q.delete();
      if (reset_left > 0) begin
        reset_left--;
      end else begin
        // Release with an item waiting for the first cycle out of reset
        rst_n <= 1'b1;
        first_cycle   = stim_q.size() > 0;
        force_present = 1'b1;
        present_next();
      end
    end else begin
      reset_cycles <= 0;
      if (first_cycle) begin
        if (in_ready !== 1'b1 || in_valid !== 1'b1)
          report_failure("no transfer in the first cycle");
        else passed++;
        first_cycle = 1'b0;
      end

      // Source
      if (in_valid && in_ready) begin
        expect_t entry;
        int ctx;
        ctx = int'(in_data.ctx);
        entry.exponent = int'($signed(cfg_exp[ctx]));
        for (int axis = 0; axis < N_AXES; axis++) begin
          entry.base[axis] = int'($signed(cfg_base[ctx][axis]));
        end
        entry.mode = cfg_mode[ctx];
        entry.dir_bits = int'(cfg_dir_bits[ctx]);
        entry.treelets = cfg_treelets;
        entry.item = in_data;
        entry.data = key_model(in_data, entry.exponent, entry.base, entry.mode, entry.dir_bits,
                               entry.treelets);
        entry.treelet = -1;
        if (entry.mode == KEY_TREELET && !in_data.marker && !in_data.nan)
          entry.treelet = treelet_model(in_data, entry.exponent, entry.base, entry.treelets);
        entry.literal = presented_literal;
        entry.literal_key = presented_key;
        entry.accept_cycle = cycles;
        entry.first_valid = -1;
        entry.stalled = 1'b0;
        expect_q.push_back(entry);
        presenting = 1'b0;

        // Rays of two modes in consecutive cycles
        if (!in_data.marker) begin
          if (last_was_ray && last_accept == cycles - 1 && last_mode != entry.mode)
            hit($sformatf(
                "%s mode after %s mode back to back", mode_label(entry.mode), mode_label(last_mode)
                ));
          last_mode   = entry.mode;
          last_accept = cycles;
        end
        last_was_ray = !in_data.marker;
      end
      if (!presenting) present_next();

      // Configuration churn applies between items and is sampled at acceptance
      if ($urandom_range(99) < config_churn_pct) begin
        int ctx;
        ctx = $urandom_range(N_CTX - 1);
        cfg_exp[ctx] <= EXP_W'($urandom);
        for (int axis = 0; axis < N_AXES; axis++) cfg_base[ctx][axis] <= BASE_W'(random_base());
      end
      if ($urandom_range(99) < key_churn_pct) begin
        int ctx;
        ctx = $urandom_range(N_CTX - 1);
        cfg_mode[ctx] <= random_mode();
        cfg_dir_bits[ctx] <= DIR_BITS_W'(random_dir_bits());
      end

      // Table churn under traffic, held back where a ray in flight could match the entry
      if ($urandom_range(99) < table_churn_pct) begin
        int index;
        treelet_entry_t value;
        index = $urandom_range(N_TREELETS - 1);
        value = random_treelet_entry();
        if (table_write_allowed(index, value)) begin
          cfg_treelets[index] <= value;
          hit("table write under traffic");
        end
      end

      // Latency: an item may leave no earlier than KEY_LATENCY edges after its handshake, and
      // exactly then when the sink was ready at every edge in between and nothing queued ahead.
      foreach (expect_q[i]) begin
        if (!out_ready && cycles < expect_q[i].accept_cycle + KEY_LATENCY)
          expect_q[i].stalled = 1'b1;
      end
      if (out_valid && expect_q.size() > 0 && expect_q[0].first_valid < 0)
        expect_q[0].first_valid = cycles;

      // Sink
      if (held && !(out_valid && out_data == held_data)) begin
        report_failure("output changed while stalled");
      end
      held = out_valid && !out_ready;
      held_data = out_data;
      if (held) hit("output stall");
      if (out_valid && out_ready) begin
        idle_cycles <= 0;
        if (expect_q.size() == 0) begin
          report_failure("output with nothing expected");
        end else begin
          expect_t entry;
          entry = expect_q.pop_front();
          check_latency(entry);
          check_output(entry, out_data);
        end
        previous_taken = cycles;
      end else begin
        idle_cycles <= idle_cycles + 1;
      end
      out_ready <= ($urandom_range(99) < out_ready_pct);

      // The unit still samples reset high at this edge, so the cycle above ran as any other
      if (reset_left > 0) begin
        rst_n <= 1'b0;
        reset_left--;
      end
    end
  end

  function automatic void report_failure(string message);
    failed++;
    if (failed <= MAX_REPORTS) $display("FAIL cycle %0d: %s", cycles, message);
  endfunction

  function automatic void check_latency(expect_t entry);
    int latency;
    latency = entry.first_valid - entry.accept_cycle;
    if (latency < latency_seen_min) latency_seen_min = latency;
    if (latency > latency_seen_max) latency_seen_max = latency;
    if (latency < KEY_LATENCY) begin
      report_failure($sformatf(
                     "item accepted at edge %0d offered after %0d edges, expected %0d",
                     entry.accept_cycle,
                     latency,
                     KEY_LATENCY
                     ));
    end else if (!entry.stalled && previous_taken < entry.accept_cycle + KEY_LATENCY) begin
      hit("latency exact");
      if (entry.mode == KEY_TREELET && !entry.item.marker) begin
        hit("latency exact, treelet mode");
        treelet_exact++;
      end
      if (latency != KEY_LATENCY)
        report_failure($sformatf(
                       "item accepted at edge %0d offered after %0d edges with the sink ready, not %0d",
                       entry.accept_cycle,
                       latency,
                       KEY_LATENCY
                       ));
    end
  endfunction

  function automatic void check_output(expect_t expected, kg_out_t actual);
    bit match;
    if (expected.data.marker) begin
      match = actual.marker && actual.cause == expected.data.cause && actual.ctx == expected.data.ctx;
      markers_out++;
    end else begin
      match = !actual.marker && actual.ctx == expected.data.ctx && actual.nan == expected.data.nan &&
          actual.pair == expected.data.pair;
      rays_out++;
      if (expected.data.nan) nan_out++;
      count_cells(expected);
    end
    classify(expected);
    if (expected.literal) begin
      literal_checked++;
      if (actual.pair.key == expected.literal_key && !actual.marker) passed++;
      else
        report_failure($sformatf(
                       "specification example: origin %h %h %h expected key %h got %h",
                       expected.item.origin_x,
                       expected.item.origin_y,
                       expected.item.origin_z,
                       expected.literal_key,
                       actual.pair.key
                       ));
    end
    if (match) begin
      passed++;
    end else if (expected.mode == KEY_TREELET && !expected.data.marker && !expected.data.nan) begin
      string clamp_note;
      triple_t origin;
      int cells[N_AXES];
      origin = origin_floats(expected.item);
      for (int axis = 0; axis < N_AXES; axis++) begin
        cells[axis] = cell_model(origin[axis], expected.exponent, expected.base[axis]);
      end
      clamp_note = "";
      if (!origin_on_grid(expected)) clamp_note = " (clamped)";
      report_failure($sformatf(
                     "treelet key expected %h got %h: context %0d, t %0d seen %0d, cells %0d %0d %0d%s, origin %h %h %h, e %0d, base %0d %0d %0d",
                     expected.data.pair.key,
                     actual.pair.key,
                     expected.item.ctx,
                     expected.treelet,
                     actual.pair.key.morton[MORTON_W-1-:TREELET_W],
                     cells[0],
                     cells[1],
                     cells[2],
                     clamp_note,
                     expected.item.origin_x,
                     expected.item.origin_y,
                     expected.item.origin_z,
                     expected.exponent,
                     expected.base[0],
                     expected.base[1],
                     expected.base[2]
                     ));
      if (failed <= MAX_REPORTS) print_table(expected);
    end else begin
      report_failure($sformatf(
                     "expected %h got %h (%s mode, b %0d, origin %h %h %h, direction %h %h %h, e %0d, base %0d %0d %0d)",
                     expected.data,
                     actual,
                     expected.mode.name(),
                     expected.dir_bits,
                     expected.item.origin_x,
                     expected.item.origin_y,
                     expected.item.origin_z,
                     expected.item.dir_x,
                     expected.item.dir_y,
                     expected.item.dir_z,
                     expected.exponent,
                     expected.base[0],
                     expected.base[1],
                     expected.base[2]
                     ));
    end
  endfunction

  function automatic bit origin_on_grid(expect_t expected);
    triple_t origin;
    origin = origin_floats(expected.item);
    for (int axis = 0; axis < N_AXES; axis++) begin
      if (!on_grid(origin[axis], expected.exponent, expected.base[axis])) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void print_table(expect_t expected);
    foreach (expected.treelets[index]) begin
      treelet_entry_t entry;
      entry = expected.treelets[index];
      if (entry.enable || int'(entry.owner) == int'(expected.item.ctx))
        $display(
            "  entry %2d enable %0d owner %0d low %0d %0d %0d high %0d %0d %0d",
            index,
            entry.enable,
            entry.owner,
            entry.low[0],
            entry.low[1],
            entry.low[2],
            entry.high[0],
            entry.high[1],
            entry.high[2]
        );
    end
  endfunction

  function automatic void count_cells(expect_t expected);
    int cells[N_AXES];
    if (expected.item.nan) return;
    cells[0] = cell_model(expected.item.origin_x, expected.exponent, expected.base[0]);
    cells[1] = cell_model(expected.item.origin_y, expected.exponent, expected.base[1]);
    cells[2] = cell_model(expected.item.origin_z, expected.exponent, expected.base[2]);
    foreach (cells[axis]) begin
      if (cells[axis] == 0) cells_low++;
      else if (cells[axis] == GRID_MAX) cells_high++;
      else cells_inside++;
    end
  endfunction

  // Phase control
  task automatic drain();
    while (stim_q.size() > 0 || expect_q.size() > 0 || presenting) begin
      @(posedge clk);
      if (idle_cycles > STALL_LIMIT) begin
        $display("FAIL: no output for %0d cycles with %0d expected", STALL_LIMIT, expect_q.size());
        $fatal(1);
      end
    end
  endtask

  task automatic run_phase(string name, int valid_pct, int ready_pct, int churn_pct,
                           int key_churn = 0, int table_churn = 0);
    int start_checked;
    start_checked = rays_out + markers_out;
    in_valid_pct = valid_pct;
    out_ready_pct = ready_pct;
    config_churn_pct = churn_pct;
    key_churn_pct = key_churn;
    table_churn_pct = table_churn;
    drain();
    $display("phase %-22s %0d items checked", name, rays_out + markers_out - start_checked);
    if (rays_out + markers_out == start_checked) begin
      report_failure({"phase ", name, " checked nothing"});
    end
  endtask

  // Sink always ready, and every treelet-mode ray must leave exactly five cycles after entry
  task automatic run_treelet_latency(string name, int valid_pct);
    int start_rays;
    int start_exact;
    start_rays  = rays_out;
    start_exact = treelet_exact;
    run_phase(name, valid_pct, 100, 0);
    if (treelet_exact - start_exact != rays_out - start_rays) begin
      report_failure($sformatf(
                     "%s: %0d of %0d treelet-mode rays had the exact latency checked",
                     name,
                     treelet_exact - start_exact,
                     rays_out - start_rays
                     ));
    end else begin
      passed++;
    end
  endtask

  // One item per cycle on both sides
  task automatic run_full_rate(string name);
    int start_cycle;
    int count;
    in_valid_pct = 100;
    out_ready_pct = 100;
    config_churn_pct = 0;
    key_churn_pct = 0;
    table_churn_pct = 0;
    @(posedge clk);
    start_cycle = cycles;
    count = 0;
    foreach (stim_q[i]) if (!stim_q[i].is_config && !stim_q[i].is_table) count++;
    drain();
    if (cycles - start_cycle > count + KEY_LATENCY + 2) begin
      report_failure($sformatf("%0d items took %0d cycles at full rate", count, cycles - start_cycle
                     ));
    end else begin
      passed++;
    end
    $display("phase %-22s %0d items in %0d cycles", name, count, cycles - start_cycle);
  endtask

  task automatic apply_reset(int length);
    int start_passed;
    start_passed = passed;
    reset_left   = length;
    repeat (length + 3) @(posedge clk);
    if (rst_n !== 1'b1 || passed == start_passed) report_failure("reset sequence did not run");
  endtask

  // Every class must have been checked at least once
  task automatic check_classes();
    string required[$];
    string lane_names[7];
    string axis_names[N_AXES];
    string mode_names[3];
    string missing;
    axis_names = '{"x", "y", "z"};
    mode_names = '{"origin", "direction", "treelet"};
    required = '{
        "face 0",
        "face 1",
        "face 2",
        "face 0, minor tied with the major",
        "face 1, minor tied with the major",
        "face 0, minors tied",
        "face 1, minors tied",
        "face 2, minors tied",
        "three-way tie",
        "minor equal to the major",
        "all-zero direction",
        "component +0",
        "component -0",
        "component +inf",
        "component -inf",
        "denormal major",
        "denormal minor",
        "infinite major and minor",
        "infinite major, FLT_MAX minor",
        "infinite major, other finite minor",
        "marker",
        "input gap",
        "output stall",
        "latency exact"
    };
    for (int bits = DIR_BITS_MIN; bits <= DIR_BITS_MAX; bits++) begin
      required.push_back($sformatf("b = %0d, exponent gap b", bits));
      required.push_back($sformatf("b = %0d, exponent gap b+1", bits));
      required.push_back($sformatf("b = %0d, exact bin boundary", bits));
      required.push_back($sformatf("b = %0d, top bin below the major", bits));
      required.push_back($sformatf("b = %0d, non-zero minor in bin 0", bits));
      required.push_back($sformatf("b = %0d, infinite major, minor 2^(128-b)", bits));
      for (int ctx = 0; ctx < N_CTX; ctx++) begin
        required.push_back($sformatf("context %0d direction mode, b = %0d", ctx, bits));
      end
    end
    for (int ctx = 0; ctx < N_CTX; ctx++)
      required.push_back($sformatf("context %0d origin mode", ctx));
    lane_names = '{
        "origin x",
        "origin y",
        "origin z",
        "direction x",
        "direction y",
        "direction z",
        "tmin or tmax only"
    };
    foreach (lane_names[lane]) begin
      required.push_back($sformatf("origin mode, NaN in %s", lane_names[lane]));
      required.push_back($sformatf("direction mode, NaN in %s", lane_names[lane]));
      required.push_back($sformatf("treelet mode, NaN in %s", lane_names[lane]));
    end

    // Treelet keys
    for (int ctx = 0; ctx < N_CTX; ctx++)
      required.push_back($sformatf("context %0d treelet mode", ctx));
    for (int index = 0; index < N_TREELETS; index++)
      required.push_back($sformatf("treelet t = %0d", index));
    foreach (axis_names[axis]) begin
      required.push_back({"on low face ", axis_names[axis]});
      required.push_back({"on high face ", axis_names[axis]});
      required.push_back({"one cell below low face ", axis_names[axis]});
      required.push_back({"one cell above high face ", axis_names[axis]});
    end
    required.push_back("treelet none, on grid");
    required.push_back("treelet none, off grid");
    required.push_back("clamped origin, clamped cells inside a box");
    required.push_back("overlapping entries, lower index wins");
    required.push_back("entry empty on an axis");
    required.push_back("box of another context");
    required.push_back("disabled box");
    required.push_back("+0 origin in a box");
    required.push_back("-0 origin in a box");
    required.push_back("treelet mode, infinite origin");
    required.push_back("latency exact, treelet mode");
    required.push_back("table write waits for rays in flight");
    required.push_back("table write under traffic");
    foreach (mode_names[first]) begin
      foreach (mode_names[second]) begin
        if (first != second)
          required.push_back(
              $sformatf("%s mode after %s mode back to back", mode_names[second], mode_names[first]
              ));
      end
    end

    foreach (covered[name]) $display("class %-44s %0d", name, covered[name]);
    missing = "";
    foreach (required[i]) begin
      if (!covered.exists(required[i])) missing = {missing, " [", required[i], "]"};
    end
    if (missing != "") report_failure({"classes never checked:", missing});
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    cycles = 0;
    idle_cycles = 0;
    reset_cycles = 0;
    presenting = 1'b0;
    force_present = 1'b0;
    held = 1'b0;
    reset_left = 0;
    first_cycle = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    in_valid_pct = 100;
    out_ready_pct = 100;
    config_churn_pct = 0;
    key_churn_pct = 0;
    rays_out = 0;
    markers_out = 0;
    nan_out = 0;
    cells_low = 0;
    cells_high = 0;
    cells_inside = 0;
    previous_taken = -1;
    table_churn_pct = 0;
    presented_literal = 1'b0;
    presented_key = '0;
    literal_checked = 0;
    treelet_exact = 0;
    last_was_ray = 1'b0;
    last_mode = KEY_ORIGIN;
    last_accept = -2;
    latency_seen_min = 1 << 30;
    latency_seen_max = -1;
    in_data = '0;
    for (int ctx = 0; ctx < N_CTX; ctx++) begin
      cfg_exp[ctx] = '0;
      for (int axis = 0; axis < N_AXES; axis++) cfg_base[ctx][axis] = '0;
      cfg_mode[ctx] = KEY_ORIGIN;
      cfg_dir_bits[ctx] = DIR_BITS_RESET;
      planned_exp[ctx] = 0;
      for (int axis = 0; axis < N_AXES; axis++) planned_base[ctx][axis] = 0;
    end
    for (int index = 0; index < N_TREELETS; index++) begin
      cfg_treelets[index] = reset_entry();
      planned_treelets[index] = reset_entry();
    end
    if (KEY_LATENCY < 1) report_failure("KEY_LATENCY is not set from the specification");
    model_selftest();
    rst_n = 1'b0;
    reset_left = 4;
    repeat (6) @(posedge clk);

    build_boundary_sweep();
    run_phase("boundary sweep", 100, 100, 0);
    build_boundary_sweep();
    run_phase("boundary backpressure", 70, 40, 0);

    build_specials();
    run_phase("specials", 90, 80, 0);

    build_random_grid(20_000);
    run_phase("random near grid", 100, 60, 0);

    build_random_floats(20_000);
    run_phase("random floats churn", 80, 70, 30);

    build_direction_rounds();
    run_phase("direction corners", 100, 100, 0);
    build_direction_rounds();
    run_phase("direction corners gaps", 60, 50, 0);

    build_nan_lanes();
    run_phase("NaN lanes", 80, 70, 0);

    build_random_keys(20_000);
    run_phase("random keys", 90, 80, 0);

    build_random_directions(20_000);
    run_phase("random directions", 100, 70, 0);

    build_random_keys(10_000);
    run_phase("key mode churn", 80, 70, 30, 30);

    build_treelet_examples();
    run_phase("treelet examples", 100, 100, 0);
    build_treelet_faces();
    run_phase("treelet faces", 100, 100, 0);
    build_treelet_faces();
    run_phase("treelet faces stalls", 70, 40, 0);
    build_treelet_cases();
    run_phase("treelet cases", 100, 100, 0);
    build_treelet_cases();
    run_phase("treelet cases stalls", 60, 50, 0);
    build_treelet_nan();
    run_phase("treelet NaN", 80, 70, 0);
    build_mode_interleave(2_000);
    run_phase("modes interleaved", 100, 100, 0);
    build_mode_interleave(2_000);
    run_phase("modes interleaved stalls", 90, 60, 0);
    build_random_treelets(2_000, 1'b1);
    run_treelet_latency("treelet latency", 100);
    build_random_treelets(500, 1'b1);
    run_treelet_latency("treelet latency sparse", 15);
    build_random_treelets(20_000);
    run_phase("random treelets", 80, 60, 0);
    build_random_treelets(10_000);
    run_phase("treelet table churn", 80, 60, 20, 20, 30);

    // Reset with traffic in every stage, then a ray in the first cycle after reset
    build_random_grid(2_000);
    in_valid_pct  = 100;
    out_ready_pct = 30;
    repeat (200) @(posedge clk);
    apply_reset(3);
    run_phase("reset in traffic", 100, 100, 0);
    build_random_grid(200);
    run_phase("short bursts", 30, 20, 10);

    build_random_keys(4_000, 1'b0);
    run_full_rate("full rate");
    build_random_treelets(4_000, 1'b1, 1'b0);
    run_full_rate("treelet full rate");

    $display("rays %0d, markers %0d, NaN rays %0d, cells low %0d, high %0d, inside %0d", rays_out,
             markers_out, nan_out, cells_low, cells_high, cells_inside);
    $display("latency from %0d to %0d edges, expected %0d with the sink ready", latency_seen_min,
             latency_seen_max, KEY_LATENCY);
    if (cells_inside < 10_000 || cells_low < 1_000 || cells_high < 1_000 || nan_out < 100 ||
        markers_out < 1_000) begin
      report_failure("stimulus missed a class of cells, NaN rays or markers");
    end
    $display("specification examples checked %0d", literal_checked);
    if (literal_checked < 4 * N_EXAMPLES + 6)
      report_failure("treelet examples were not all checked");
    check_classes();
    $display("ath_keygen: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycles > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog at %0d cycles", cycles);
      $display("ath_keygen: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1);
    end
  end

endmodule
