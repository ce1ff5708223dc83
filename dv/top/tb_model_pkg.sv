// Reference arithmetic for keys, and ray stimulus helpers
package tb_model_pkg;
  import ath_pkg::*;

  typedef struct {
    logic signed [EXP_W-1:0] exponent;
    logic signed [BASE_W-1:0] base[3];
    key_mode_e mode;
    int unsigned dir_bits;
  } grid_t;

  // Treelet table as the registers hold it, TREE_LO and TREE_HI of each entry
  typedef struct {
    logic [31:0] low_word[N_TREELETS];
    logic [31:0] high_word[N_TREELETS];
  } treelet_table_t;

  localparam logic [31:0] TREE_LO_RESET = {2'd0, {3{10'd1023}}};
  localparam logic [31:0] TREE_HI_RESET = 32'd0;
  // TREE_HI bit 30 reads 0
  localparam logic [31:0] TREE_HI_MASK = 32'hBFFF_FFFF;
  localparam int unsigned NO_TREELET = 31;

  // What ended a sorted packet. END_EITHER is a decision where PREFIX changed in flight and
  // both outcomes are legal.
  typedef enum int {
    END_FULL,
    END_BATCH,
    END_NOT_OUTPUT,
    END_CONTEXT_OCTANT,
    END_PREFIX,
    END_EITHER,
    N_PACKET_ENDS
  } packet_end_e;

  // Set by the scoreboard in the FP16 build, where key_of(), treelet_box() and as_built() work
  // on floats rounded to binary16 as the block does. Verilator refuses a package variable in
  // a function that is not inlined, so only those small wrappers read it.
  bit payload_fp16 = 0;

  function automatic bit is_nan(input logic [31:0] f);
    /*verilator no_inline_task*/
    return f[30:23] == 8'hFF && f[22:0] != 0;
  endfunction

  // Exact floor(o * 2^-e) in integer arithmetic. Infinities and values past 2^40 give
  // +-2^62, which is beyond every base plus 1023.
  function automatic longint signed floor_scaled(input logic [31:0] f, input int exponent);
    /*verilator no_inline_task*/
    longint unsigned mantissa, quotient;
    int scale;
    bit negative, inexact;
    negative = f[31];

    if (f[30:23] == 8'hFF) return negative ? -(64'sd1 <<< 62) : (64'sd1 <<< 62);
    split_float(f, mantissa, scale);
    scale -= exponent;

    if (mantissa == 0) return 0;
    if (scale >= 0) begin
      if (scale > 38) return negative ? -(64'sd1 <<< 62) : (64'sd1 <<< 62);
      return negative ? -longint'(mantissa << scale) : longint'(mantissa << scale);
    end
    if (-scale >= 40) return negative ? -1 : 0;
    quotient = mantissa >> (-scale);
    inexact = (mantissa & ((64'd1 << (-scale)) - 1)) != 0;
    return negative ? -longint'(quotient + inexact) : longint'(quotient);
  endfunction

  // Exact cell: floor(o * 2^-e) - base, clamped to 0..1023
  function automatic int unsigned cell_of(input logic [31:0] f, input int exponent,
                                          input int base);
    /*verilator no_inline_task*/
    longint signed result;
    result = floor_scaled(f, exponent) - longint'(base);
    if (result < 0) return 0;
    if (result > 1023) return 1023;
    return int'(result);
  endfunction

  // No clamp acts: floor(o * 2^-e) - base lies in 0..1023
  function automatic bit cell_on_grid(input logic [31:0] f, input int exponent, input int base);
    /*verilator no_inline_task*/
    longint signed result;
    result = floor_scaled(f, exponent) - longint'(base);
    return result >= 0 && result <= 1023;
  endfunction

  function automatic logic [MORTON_W-1:0] interleave(input int unsigned x, input int unsigned y,
                                                     input int unsigned z);
    /*verilator no_inline_task*/
    logic [MORTON_W-1:0] morton;
    for (int i = 0; i < CELL_W; i++) begin
      morton[3*i+2] = x[i];
      morton[3*i+1] = y[i];
      morton[3*i]   = z[i];
    end
    return morton;
  endfunction

  function automatic logic [31:0] lane(input logic [TDATA_W-1:0] data, input int index);
    /*verilator no_inline_task*/
    return data[32*index+:32];
  endfunction

  function automatic bit ray_has_nan(input logic [TDATA_W-1:0] data);
    /*verilator no_inline_task*/
    for (int i = 0; i < N_LANES; i++) if (is_nan(lane(data, i))) return 1;
    return 0;
  endfunction

  // Single to binary16, roundTiesToEven. We count the result in quanta of 2^quantum, the
  // spacing of binary16 at the single's exponent, and never below the subnormal spacing 2^-24.
  function automatic logic [15:0] half_of(input logic [31:0] f);
    /*verilator no_inline_task*/
    longint unsigned mantissa, count, rest, tie;
    int exponent, quantum, shift;
    logic sign;
    sign = f[31];

    // Infinities, NaNs, zeros and single subnormals
    if (f[30:23] == 8'hFF) return f[22:0] == 0 ? {sign, 5'h1F, 10'h000} : {sign, 5'h1F, 1'b1, f[21:13]};
    if (f[30:23] == 0) return {sign, 15'd0};

    // f is mantissa * 2^(exponent - 23)
    mantissa = {1'b1, f[22:0]};
    exponent = int'(f[30:23]) - 127;
    quantum = exponent - 10 > -24 ? exponent - 10 : -24;
    shift = quantum - (exponent - 23);
    if (shift > 30) return {sign, 15'd0};
    count = mantissa >> shift;
    rest = mantissa & ((64'd1 << shift) - 1);
    tie = 64'd1 << (shift - 1);
    if (rest > tie || (rest == tie && count[0])) count++;

    // A carry past 11 bits moves to the next binade
    if (count >= 2048) begin
      count >>= 1;
      quantum++;
    end
    if (count < 1024) return {sign, 5'd0, 10'(count)};
    if (quantum + 25 >= 31) return {sign, 5'h1F, 10'h000};
    return {sign, 5'(quantum + 25), 10'(count)};
  endfunction

  // Binary16 to single, exact
  function automatic logic [31:0] single_of(input logic [15:0] h);
    /*verilator no_inline_task*/
    int top;
    if (h[14:10] == 5'h1F) return {h[15], 8'hFF, h[9:0], 13'd0};
    if (h[14:10] != 0) return {h[15], 8'(int'(h[14:10]) + 112), h[9:0], 13'd0};
    if (h[9:0] == 0) return {h[15], 31'd0};
    top = 0;
    for (int i = 0; i < 10; i++) if (h[i]) top = i;
    return {h[15], 8'(top + 103), 23'({h[9:0], 13'd0} << (10 - top))};
  endfunction

  function automatic logic [31:0] rounded(input logic [31:0] f);
    /*verilator no_inline_task*/
    return single_of(half_of(f));
  endfunction

  function automatic logic [TDATA_W-1:0] rounded_data(input logic [TDATA_W-1:0] data);
    /*verilator no_inline_task*/
    logic [TDATA_W-1:0] result;
    for (int i = 0; i < N_LANES; i++) result[32*i+:32] = rounded(data[32*i+:32]);
    return result;
  endfunction

  // The ray as the block keeps it: rounded in the FP16 build, unchanged in the FP32 build
  function automatic payload_t as_built(input payload_t ray);
    payload_t result;
    result = ray;
    if (payload_fp16) result.data = rounded_data(ray.data);
    return result;
  endfunction

  // Rounding examples of the specification and every binary16 value widened and rounded back
  localparam logic [31:0] HALF_EXAMPLES[25][3] = '{
      '{32'h3F80_0000, 16'h3C00, 32'h3F80_0000},
      '{32'h3F80_1000, 16'h3C00, 32'h3F80_0000},
      '{32'h3F80_3000, 16'h3C02, 32'h3F80_4000},
      '{32'h3F80_1001, 16'h3C01, 32'h3F80_2000},
      '{32'h477F_E000, 16'h7BFF, 32'h477F_E000},
      '{32'h477F_EFFF, 16'h7BFF, 32'h477F_E000},
      '{32'h477F_F000, 16'h7C00, 32'h7F80_0000},
      '{32'h3380_0000, 16'h0001, 32'h3380_0000},
      '{32'h3300_0000, 16'h0000, 32'h0000_0000},
      '{32'h3300_0001, 16'h0001, 32'h3380_0000},
      '{32'h33C0_0000, 16'h0002, 32'h3400_0000},
      '{32'h3420_0000, 16'h0002, 32'h3400_0000},
      '{32'h387F_C000, 16'h03FF, 32'h387F_C000},
      '{32'h387F_E000, 16'h0400, 32'h3880_0000},
      '{32'h8000_0001, 16'h8000, 32'h8000_0000},
      '{32'h8000_0000, 16'h8000, 32'h8000_0000},
      '{32'hFF80_0000, 16'hFC00, 32'hFF80_0000},
      '{32'h7F80_0001, 16'h7E00, 32'h7FC0_0000},
      '{32'hFFC0_0000, 16'hFE00, 32'hFFC0_0000},
      '{32'h7FBF_E000, 16'h7FFF, 32'h7FFF_E000},
      '{32'hC77F_F000, 16'hFC00, 32'hFF80_0000},
      '{32'h387F_F000, 16'h0400, 32'h3880_0000},
      '{32'h0040_0000, 16'h0000, 32'h0000_0000},
      '{32'h42C8_0F5C, 16'h5640, 32'h42C8_0000},
      '{32'h42C8_0FDF, 16'h5640, 32'h42C8_0000}
  };

  function automatic void half_selftest();
    /*verilator no_inline_task*/
    foreach (HALF_EXAMPLES[i])
      if (half_of(HALF_EXAMPLES[i][0]) != 16'(HALF_EXAMPLES[i][1]) ||
          rounded(HALF_EXAMPLES[i][0]) != HALF_EXAMPLES[i][2])
        $fatal(1, "model: 0x%08h rounds to 0x%04h and widens to 0x%08h", HALF_EXAMPLES[i][0],
               half_of(HALF_EXAMPLES[i][0]), rounded(HALF_EXAMPLES[i][0]));
    for (int h = 0; h < 65536; h++) begin
      logic [15:0] value, back;
      value = 16'(h);
      back = half_of(single_of(value));
      if (value[14:10] == 5'h1F && value[9:0] != 0) value[9] = 1'b1;
      if (back != value) $fatal(1, "model: binary16 0x%04h comes back as 0x%04h", h, back);
    end
  endfunction

  // Magnitude as mantissa times 2^scale, denormals included
  function automatic void split_float(input logic [31:0] f, output longint unsigned mantissa,
                                      output int scale);
    /*verilator no_inline_task*/
    if (f[30:23] == 0) begin
      mantissa = f[22:0];
      scale = -149;
    end else begin
      mantissa = {1'b1, f[22:0]};
      scale = int'(f[30:23]) - 150;
    end
  endfunction

  // Face: the axis of largest magnitude, the lower axis on ties. Bits [30:0] of a float that
  // is not a NaN order as its magnitude does.
  function automatic int unsigned face_of(input logic [31:0] x, input logic [31:0] y,
                                          input logic [31:0] z);
    /*verilator no_inline_task*/
    if (x[30:0] >= y[30:0] && x[30:0] >= z[30:0]) return 0;
    if (y[30:0] >= z[30:0]) return 1;
    return 2;
  endfunction

  // Exact min(floor(2^bits * |minor| / |major|), 2^bits - 1) for a minor no larger than
  // the major
  function automatic int unsigned bin_of(input logic [31:0] minor, input logic [31:0] major,
                                         input int unsigned bits);
    /*verilator no_inline_task*/
    longint unsigned minor_mantissa, major_mantissa, quotient;
    int minor_scale, major_scale, shift;
    int unsigned top;
    top = (1 << bits) - 1;

    // Zero and infinite majors
    if (major[30:0] == 0) return 0;
    if (major[30:23] == 8'hFF) return minor[30:23] == 8'hFF ? top : 0;
    if (minor[30:0] == 0) return 0;

    // Both finite and non-zero: (mm * 2^ms) * 2^bits / (MM * 2^MS). With the minor no larger
    // than the major, mm << shift stays below 2^bits * MM < 2^29.
    split_float(minor, minor_mantissa, minor_scale);
    split_float(major, major_mantissa, major_scale);
    shift = int'(bits) + minor_scale - major_scale;
    if (shift >= 0) quotient = (minor_mantissa << shift) / major_mantissa;
    else if (-shift >= 40) quotient = 0;
    else quotient = minor_mantissa / (major_mantissa << (-shift));
    return quotient > top ? top : int'(quotient);
  endfunction

  // Direction field {face, dir[2b-1:0]} with u in the upper bit of each pair
  function automatic int unsigned direction_of(input logic [TDATA_W-1:0] data,
                                               input int unsigned bits);
    /*verilator no_inline_task*/
    logic [31:0] axes[3];
    int unsigned face, u_bin, v_bin, dir;
    int u_axis, v_axis;
    for (int axis = 0; axis < 3; axis++) axes[axis] = lane(data, LANE_DIR_X + axis);
    face = face_of(axes[0], axes[1], axes[2]);
    u_axis = face == 0 ? 1 : 0;
    v_axis = face == 2 ? 1 : 2;
    u_bin = bin_of(axes[u_axis], axes[face], bits);
    v_bin = bin_of(axes[v_axis], axes[face], bits);
    dir = 0;
    for (int i = 0; i < int'(bits); i++) begin
      dir[2*i+1] = u_bin[i];
      dir[2*i] = v_bin[i];
    end
    return (face << (2 * bits)) | dir;
  endfunction

  // Treelet table

  function automatic treelet_table_t treelet_table_reset();
    /*verilator no_inline_task*/
    treelet_table_t treelets;
    for (int i = 0; i < N_TREELETS; i++) begin
      treelets.low_word[i] = TREE_LO_RESET;
      treelets.high_word[i] = TREE_HI_RESET;
    end
    return treelets;
  endfunction

  function automatic logic [31:0] treelet_low_word(input int unsigned owner, input int unsigned x,
                                                   input int unsigned y, input int unsigned z);
    /*verilator no_inline_task*/
    return {2'(owner), 10'(z), 10'(y), 10'(x)};
  endfunction

  function automatic logic [31:0] treelet_high_word(input bit enable, input int unsigned x,
                                                    input int unsigned y, input int unsigned z);
    /*verilator no_inline_task*/
    return {enable, 1'b0, 10'(z), 10'(y), 10'(x)};
  endfunction

  function automatic bit treelet_enabled(input logic [31:0] high_word);
    /*verilator no_inline_task*/
    return high_word[31];
  endfunction

  function automatic int unsigned treelet_owner(input logic [31:0] low_word);
    /*verilator no_inline_task*/
    return int'(low_word[31:30]);
  endfunction

  // Cell bound of an axis in a TREE_LO or TREE_HI word, axis 0 is x
  function automatic int unsigned treelet_bound(input logic [31:0] word, input int axis);
    /*verilator no_inline_task*/
    return int'(word[10*axis+:10]);
  endfunction

  // Lowest entry that is enabled, owned by the ray's context and holds its cells with no
  // clamp on any axis, or 31
  function automatic int unsigned treelet_of(input payload_t ray, input grid_t grid,
                                             input treelet_table_t treelets);
    /*verilator no_inline_task*/
    int unsigned cells[3];
    for (int axis = 0; axis < 3; axis++) begin
      logic [31:0] origin;
      origin = lane(ray.data, LANE_ORIGIN_X + axis);
      if (!cell_on_grid(origin, int'(grid.exponent), int'(grid.base[axis]))) return NO_TREELET;
      cells[axis] = cell_of(origin, int'(grid.exponent), int'(grid.base[axis]));
    end
    for (int i = 0; i < N_TREELETS; i++) begin
      bit contains;
      if (!treelet_enabled(treelets.high_word[i]) ||
          treelet_owner(treelets.low_word[i]) != int'(ray.user.ctx))
        continue;
      contains = 1;
      for (int axis = 0; axis < 3; axis++)
        if (cells[axis] < treelet_bound(treelets.low_word[i], axis) ||
            cells[axis] > treelet_bound(treelets.high_word[i], axis))
          contains = 0;
      if (contains) return i;
    end
    return NO_TREELET;
  endfunction

  // Key of a ray in any mode, with the treelet table of its key pipeline entry
  function automatic key_t key_with_table(input payload_t ray, input grid_t grid,
                                          input treelet_table_t treelets);
    /*verilator no_inline_task*/
    key_t key;
    int unsigned cells[3];
    int unsigned bits;
    key.ctx = ray.user.ctx;
    if (ray_has_nan(ray.data)) begin
      key.octant = '1;
      key.morton = '1;
      return key;
    end
    key.octant = {
      ray.data[32*LANE_DIR_X+31], ray.data[32*LANE_DIR_Y+31], ray.data[32*LANE_DIR_Z+31]
    };
    for (int axis = 0; axis < 3; axis++)
      cells[axis] = cell_of(lane(ray.data, LANE_ORIGIN_X + axis), int'(grid.exponent),
                           int'(grid.base[axis]));
    key.morton = interleave(cells[0], cells[1], cells[2]);

    case (grid.mode)
      KEY_ORIGIN: ;

      // {face, dir, top 28 - 2b bits of the Morton code}
      KEY_DIRECTION: begin
        bits = grid.dir_bits;
        if (bits < DIR_BITS_MIN || bits > DIR_BITS_MAX)
          $fatal(1, "model: DIR_BITS %0d in direction mode", bits);
        key.morton = MORTON_W'(direction_of(ray.data, bits)) << (28 - 2 * bits) |
            key.morton >> (2 * bits + 2);
      end

      // {t, top 25 bits of the Morton code}
      KEY_TREELET:
      key.morton = MORTON_W'(treelet_of(ray, grid, treelets)) << (MORTON_W - TREELET_W) |
          key.morton >> TREELET_W;

      default: $fatal(1, "model: key mode %0d", grid.mode);
    endcase
    return key;
  endfunction

  // Key in origin or direction mode, which never read the treelet table, of the ray as the
  // build keeps it
  function automatic key_t key_of(input payload_t ray, input grid_t grid);
    if (grid.mode == KEY_TREELET)
      $fatal(1, "model: a treelet key needs the table (key_with_table)");
    return key_with_table(as_built(ray), grid, treelet_table_reset());
  endfunction

  // Driver conversion of a float box to the cells of a grid. Each bound is clamped to the
  // grid, and a box wholly off the grid on some axis is left disabled, because its clamped
  // slab along the edge would take on-grid rays of other boxes.
  function automatic void box_cells(input logic [31:0] minimum[3], input logic [31:0] maximum[3],
                                    input grid_t grid, output bit enable,
                                    output int unsigned low[3], output int unsigned high[3]);
    /*verilator no_inline_task*/
    enable = 1;
    for (int axis = 0; axis < 3; axis++) begin
      longint signed below, above;
      if (is_nan(minimum[axis]) || is_nan(maximum[axis])) $fatal(1, "model: NaN box bound");
      below = floor_scaled(minimum[axis], int'(grid.exponent)) - longint'(grid.base[axis]);
      above = floor_scaled(maximum[axis], int'(grid.exponent)) - longint'(grid.base[axis]);
      if (above < 0 || below > 1023) enable = 0;
      low[axis] = cell_of(minimum[axis], int'(grid.exponent), int'(grid.base[axis]));
      high[axis] = cell_of(maximum[axis], int'(grid.exponent), int'(grid.base[axis]));
    end
  endfunction

  // The FP16 driver rounds each bound to binary16 first, so every ray inside the box still
  // matches once it is rounded
  function automatic void treelet_box(input logic [31:0] minimum[3],
                                      input logic [31:0] maximum[3], input grid_t grid,
                                      output bit enable,
                                      output int unsigned low[3], output int unsigned high[3]);
    logic [31:0] lower[3], upper[3];
    for (int axis = 0; axis < 3; axis++) begin
      lower[axis] = payload_fp16 ? rounded(minimum[axis]) : minimum[axis];
      upper[axis] = payload_fp16 ? rounded(maximum[axis]) : maximum[axis];
    end
    box_cells(lower, upper, grid, enable, low, high);
  endfunction

  // Treelet key examples of the specification, with entries 0 and 3
  localparam logic [31:0] TREELET_ORIGINS[6][3] = '{
      '{32'h4148_0000, 32'h41A0_0000, 32'h421F_999A},
      '{32'h4170_0000, 32'h41C8_0000, 32'h420C_0000},
      '{32'h4248_0000, 32'h4248_0000, 32'h4248_0000},
      '{32'h411F_D70A, 32'h41C8_0000, 32'h420C_0000},
      '{32'hBF80_0000, 32'h41C8_0000, 32'h420C_0000},
      '{32'h7F80_0000, 32'h41C8_0000, 32'h420C_0000}
  };
  localparam logic [KEY_W-1:0] TREELET_KEYS[6] = '{
      35'h2_0000_054E, 35'h2_0000_0569, 35'h2_0600_1F81, 35'h2_3E00_0560, 35'h2_3E00_0520,
      35'h2_3F24_9769
  };

  // Model arithmetic against the treelet examples and the driver conversion
  function automatic void treelet_selftest();
    /*verilator no_inline_task*/
    treelet_table_t treelets;
    grid_t grid;
    payload_t ray;
    key_t key;
    bit enable;
    int unsigned low[3], high[3];
    treelets = treelet_table_reset();
    treelets.low_word[0] = treelet_low_word(1, 10, 20, 30);
    treelets.high_word[0] = treelet_high_word(1, 19, 29, 39);
    treelets.low_word[3] = treelet_low_word(1, 15, 0, 0);
    treelets.high_word[3] = treelet_high_word(1, 100, 100, 100);
    grid.exponent = 0;
    grid.base = '{0, 0, 0};
    grid.mode = KEY_TREELET;
    grid.dir_bits = 3;
    ray = '0;
    ray.user.ctx = 1;
    for (int axis = 0; axis < 3; axis++) ray.data[32*(LANE_DIR_X+axis)+:32] = 32'h3F80_0000;
    foreach (TREELET_KEYS[i]) begin
      for (int axis = 0; axis < 3; axis++)
        ray.data[32*(LANE_ORIGIN_X+axis)+:32] = TREELET_ORIGINS[i][axis];
      key = key_with_table(ray, grid, treelets);
      if (key != TREELET_KEYS[i]) $fatal(1, "model: treelet example %0d gives 0x%09h", i, key);
    end

    // Entry 0 owned by another context or disabled, and a NaN ray
    for (int axis = 0; axis < 3; axis++)
      ray.data[32*(LANE_ORIGIN_X+axis)+:32] = TREELET_ORIGINS[0][axis];
    treelets.low_word[0] = treelet_low_word(2, 10, 20, 30);
    if (treelet_of(ray, grid, treelets) != NO_TREELET)
      $fatal(1, "model: entry of context 2 matches");
    treelets.low_word[0] = treelet_low_word(1, 10, 20, 30);
    treelets.high_word[0] = treelet_high_word(0, 19, 29, 39);
    if (treelet_of(ray, grid, treelets) != NO_TREELET) $fatal(1, "model: disabled entry matches");
    ray.data[32*LANE_TMIN+:32] = 32'hFFC0_0000;
    if (key_with_table(ray, grid, treelets) != {2'd1, 3'b111, 30'h3FFF_FFFF})
      $fatal(1, "model: NaN treelet key");

    // A box with x from -5000 to -2000 at e 0 and base 0 is left disabled
    box_cells('{32'hC59C_4000, 32'h0000_0000, 32'h0000_0000},
              '{32'hC4FA_0000, 32'h4348_0000, 32'h4348_0000}, grid, enable, low, high);
    if (enable || low[0] != 0 || high[0] != 0 || high[1] != 200 || high[2] != 200)
      $fatal(1, "model: off-grid box converts to enable %0d", enable);
  endfunction

  // Random finite float with a magnitude between 2^-4 and 2^10
  function automatic logic [31:0] random_float();
    /*verilator no_inline_task*/
    return {1'($urandom), 8'($urandom_range(123, 136)), 23'($urandom)};
  endfunction

  // Ray with random floats and a given ID and context
  function automatic payload_t random_ray(input int unsigned id, input int unsigned ctx);
    /*verilator no_inline_task*/
    payload_t ray;
    for (int i = 0; i < N_LANES; i++) ray.data[32*i+:32] = random_float();
    ray.user.ray_id = RAY_ID_W'(id);
    ray.user.ctx = CTX_W'(ctx);
    ray.user.flags = FLAGS_W'($urandom);
    return ray;
  endfunction

endpackage
