// Reference arithmetic for keys, and ray stimulus helpers
package tb_model_pkg;
  import ath_pkg::*;

  typedef struct {
    logic signed [EXP_W-1:0] exponent;
    logic signed [BASE_W-1:0] base[3];
    key_mode_e mode;
    int unsigned dir_bits;
  } grid_t;

  function automatic bit is_nan(input logic [31:0] f);
    /*verilator no_inline_task*/
    return f[30:23] == 8'hFF && f[22:0] != 0;
  endfunction

  // Exact cell: floor(o * 2^-e) - base, clamped to 0..1023, in integer arithmetic
  function automatic int unsigned cell_of(input logic [31:0] f, input int exponent,
                                          input int base);
    /*verilator no_inline_task*/
    longint signed floor_value;
    longint unsigned mantissa;
    int scale;
    bit negative;
    longint signed result;
    negative = f[31];

    if (f[30:23] == 8'hFF) begin
      return negative ? 0 : 1023;
    end
    split_float(f, mantissa, scale);
    scale -= exponent;

    if (mantissa == 0) begin
      floor_value = 0;
    end else if (scale >= 0) begin
      // Anything past 2^40 is beyond every base plus 1023
      if (scale > 38) floor_value = negative ? -(64'sd1 <<< 62) : (64'sd1 <<< 62);
      else floor_value = negative ? -longint'(mantissa << scale) : longint'(mantissa << scale);
    end else if (-scale >= 40) begin
      floor_value = negative ? -1 : 0;
    end else begin
      longint unsigned quotient;
      bit inexact;
      quotient = mantissa >> (-scale);
      inexact = (mantissa & ((64'd1 << (-scale)) - 1)) != 0;
      floor_value = negative ? -longint'(quotient + inexact) : longint'(quotient);
    end

    result = floor_value - longint'(base);
    if (result < 0) return 0;
    if (result > 1023) return 1023;
    return int'(result);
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

  function automatic key_t key_of(input payload_t ray, input grid_t grid);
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
    if (grid.mode == KEY_ORIGIN) return key;

    // Direction mode: {face, dir, top 28 - 2b bits of the Morton code}
    bits = grid.dir_bits;
    if (bits < DIR_BITS_MIN || bits > DIR_BITS_MAX)
      $fatal(1, "model: DIR_BITS %0d in direction mode", bits);
    key.morton = MORTON_W'(direction_of(ray.data, bits)) << (28 - 2 * bits) |
        key.morton >> (2 * bits + 2);
    return key;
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
