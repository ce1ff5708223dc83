// Unit testbench of the key generator against an exact integer key model
`timescale 1ns / 1ps

module tb_ath_keygen;
  import ath_pkg::*;

  localparam int WATCHDOG_CYCLES = 6_000_000;
  localparam int STALL_LIMIT = 10_000;
  localparam int MAX_REPORTS = 20;
  localparam int N_AXES = 3;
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
    kg_in_t item;
  } stim_t;

  typedef struct {
    kg_out_t data;
    kg_in_t item;
    int exponent;
    int base[N_AXES];
    key_mode_e mode;
    int dir_bits;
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

  // Cell model: floor(o × 2^-e) - base, clamped to the grid, in integers
  function automatic int cell_model(logic [FLOAT_W-1:0] bits, int exponent, int base);
    magnitude_t mag;
    magnitude_t whole;
    int shift;
    longint floored;
    longint offset;
    if (is_inf(bits)) return bits[31] ? 0 : GRID_MAX;
    mag   = magnitude(bits);
    shift = 149 + exponent;
    whole = mag >> shift;
    if (whole > (magnitude_t'(1) << 40)) whole = magnitude_t'(1) << 40;
    floored = longint'(whole);
    if (bits[31]) begin
      if ((mag & ((magnitude_t'(1) << shift) - 1)) != 0) floored++;
      floored = -floored;
    end
    offset = floored - longint'(base);
    if (offset < 0) return 0;
    if (offset > GRID_MAX) return GRID_MAX;
    return int'(offset);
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

  function automatic kg_out_t key_model(kg_in_t item, int exponent, int base[N_AXES],
                                        key_mode_e mode, int bits);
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
    else result.pair.key.morton = morton;
    return result;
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
    key = key_model(item, 0, base, KEY_DIRECTION, 3);
    if (key.pair.key != 35'h2_4720_0000) report_failure("direction key example");
    item.ctx = 2'd2;
    item.origin_x = 32'hC040_0000;
    item.origin_y = 32'h4000_0000;
    item.origin_z = 32'h4040_0000;
    item.dir_x = 32'hBF80_0000;
    item.dir_y = 32'h4000_0000;
    item.dir_z = 32'h8000_0000;
    base = '{-4, 0, 0};
    key = key_model(item, 0, base, KEY_ORIGIN, 3);
    if (key.pair.key != 35'h5_4000_001D) report_failure("origin key example");
  endfunction

  // Classes of checked cases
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
    mode_name = (entry.mode == KEY_DIRECTION) ? "direction" : "origin";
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

  task automatic push_item(kg_in_t item);
    stim_t entry;
    entry.is_config = 1'b0;
    entry.item = item;
    stim_q.push_back(entry);
    if ($urandom_range(99) < 6) begin
      entry.item = make_marker();
      stim_q.push_back(entry);
    end
  endtask

  task automatic push_config(int ctx, int exponent, int base[N_AXES], key_mode_e mode = KEY_ORIGIN,
                             int dir_bits = DIR_BITS_RESET);
    stim_t entry;
    entry.is_config = 1'b1;
    entry.config_ctx = ctx;
    entry.config_exp = exponent;
    entry.config_base = base;
    entry.config_mode = mode;
    entry.config_dir_bits = dir_bits;
    stim_q.push_back(entry);
  endtask

  function automatic int random_base();
    case ($urandom_range(
        3
    ))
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

  // Whole encoding space in every lane, random mode and b per context
  task automatic build_random_keys(int count);
    int ctx;
    triple_t origin;
    triple_t dir;
    for (int index = 0; index < count; index++) begin
      if (index % 256 == 0) begin
        for (int ctx = 0; ctx < N_CTX; ctx++) begin
          int base[N_AXES];
          base = '{random_base(), random_base(), random_base()};
          push_config(ctx, $urandom_range(255) - 128, base, key_mode_e'($urandom_range(3) != 0),
                      random_dir_bits());
        end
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

  // Source, sink and checker
  function automatic void present_next();
    while (stim_q.size() > 0 && stim_q[0].is_config) begin
      stim_t entry;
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
        entry.item = in_data;
        entry.data = key_model(in_data, entry.exponent, entry.base, entry.mode, entry.dir_bits);
        entry.accept_cycle = cycles;
        entry.first_valid = -1;
        entry.stalled = 1'b0;
        expect_q.push_back(entry);
        presenting = 1'b0;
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
        cfg_mode[ctx] <= key_mode_e'($urandom_range(1));
        cfg_dir_bits[ctx] <= DIR_BITS_W'(random_dir_bits());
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
    if (match) begin
      passed++;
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
                           int key_churn = 0);
    int start_checked;
    start_checked = rays_out + markers_out;
    in_valid_pct = valid_pct;
    out_ready_pct = ready_pct;
    config_churn_pct = churn_pct;
    key_churn_pct = key_churn;
    drain();
    $display("phase %-22s %0d items checked", name, rays_out + markers_out - start_checked);
    if (rays_out + markers_out == start_checked) begin
      report_failure({"phase ", name, " checked nothing"});
    end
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
    string required  [$];
    string lane_names[7];
    string missing;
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
    latency_seen_min = 1 << 30;
    latency_seen_max = -1;
    in_data = '0;
    for (int ctx = 0; ctx < N_CTX; ctx++) begin
      cfg_exp[ctx] = '0;
      for (int axis = 0; axis < N_AXES; axis++) cfg_base[ctx][axis] = '0;
      cfg_mode[ctx] = KEY_ORIGIN;
      cfg_dir_bits[ctx] = DIR_BITS_RESET;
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

    // Reset with traffic in every stage, then a ray in the first cycle after reset
    build_random_grid(2_000);
    in_valid_pct  = 100;
    out_ready_pct = 30;
    repeat (200) @(posedge clk);
    apply_reset(3);
    run_phase("reset in traffic", 100, 100, 0);
    build_random_grid(200);
    run_phase("short bursts", 30, 20, 10);

    // Full rate both sides: one item per cycle
    begin
      int start_cycle;
      int count;
      build_random_keys(4_000);
      in_valid_pct = 100;
      out_ready_pct = 100;
      config_churn_pct = 0;
      key_churn_pct = 0;
      @(posedge clk);
      start_cycle = cycles;
      count = 0;
      foreach (stim_q[i]) if (!stim_q[i].is_config) count++;
      drain();
      if (cycles - start_cycle > count + KEY_LATENCY + 2) begin
        report_failure($sformatf(
                       "%0d items took %0d cycles at full rate", count, cycles - start_cycle));
      end else begin
        passed++;
      end
      $display("phase %-22s %0d items in %0d cycles", "full rate", count, cycles - start_cycle);
    end

    $display("rays %0d, markers %0d, NaN rays %0d, cells low %0d, high %0d, inside %0d", rays_out,
             markers_out, nan_out, cells_low, cells_high, cells_inside);
    $display("latency from %0d to %0d edges, expected %0d with the sink ready", latency_seen_min,
             latency_seen_max, KEY_LATENCY);
    if (cells_inside < 10_000 || cells_low < 1_000 || cells_high < 1_000 || nan_out < 100 ||
        markers_out < 1_000) begin
      report_failure("stimulus missed a class of cells, NaN rays or markers");
    end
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
