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
    if (f[30:23] == 0) begin
      mantissa = f[22:0];
      scale = -149;
    end else begin
      mantissa = {1'b1, f[22:0]};
      scale = int'(f[30:23]) - 150;
    end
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

  function automatic key_t key_of(input payload_t ray, input grid_t grid);
    /*verilator no_inline_task*/
    key_t key;
    int unsigned cells[3];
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
