// Direction-key workloads: throughput over the sphere and a glossy patch

task automatic set_direction_keys(input int c, input int dir_bits);
  logic [31:0] value;
  value = (32'(dir_bits) << 4) | 32'(KEY_DIRECTION);
  reg_write(ctx_reg(c, REG_CTX_KEY), value);
  u_apb.read_check(ctx_reg(c, REG_CTX_KEY), value);
endtask

// The direction examples of the key definition
function automatic void direction_cell_selftest();
  logic [95:0] examples[10] = '{
      {32'hBFC0_0000, 32'h3F00_0000, 32'h4000_0000},
      {32'hBFC0_0000, 32'h3F00_0000, 32'h4000_0000},
      {32'hBFC0_0000, 32'h3F00_0000, 32'h4000_0000},
      {32'h4040_0000, 32'hC080_0000, 32'h3E80_0000},
      {32'h3FC0_0000, 32'h3F80_0000, 32'h3F80_0000},
      {32'h3F00_0000, 32'hBF80_0000, 32'h3F80_0000},
      {32'h0000_0000, 32'h7E00_0000, 32'h7F80_0000},
      {32'h3F80_0000, 32'hFF80_0000, 32'h7F80_0000},
      {32'h0000_0000, 32'h0070_0000, 32'h0080_0000},
      {32'h0000_0000, 32'h8000_0000, 32'h0000_0000}
  };
  int bits[10] = '{3, 5, 1, 3, 3, 3, 3, 3, 3, 3};
  int expected[10][3] = '{
      '{0, 2, 6},
      '{0, 8, 24},
      '{0, 0, 1},
      '{1, 0, 6},
      '{2, 5, 5},
      '{0, 7, 4},
      '{0, 0, 0},
      '{0, 7, 0},
      '{0, 7, 0},
      '{0, 0, 0}
  };
  foreach (examples[i]) begin
    int face, u, v;
    direction_cell(examples[i], bits[i], face, u, v);
    if (face != expected[i][0] || u != expected[i][1] || v != expected[i][2])
      $fatal(1, "testbench: direction example %0d gives face %0d and bins %0d, %0d", i, face, u, v);
  end
endfunction

// Random contexts with sphere directions. Some rays repeat an earlier origin and direction,
// which gives equal keys.
task automatic send_sphere(input int count, input int equal_percent);
  logic [191:0] earlier[$];
  for (int i = 0; i < count; i++) begin
    payload_t ray;
    ray = make_ray($urandom % N_CTX);
    if (earlier.size() != 0 && ($urandom % 100) < equal_percent)
      ray.data[191:0] = earlier[$urandom%earlier.size()];
    else ray.data[32*LANE_DIR_X+:96] = sphere_direction();
    earlier.push_back(ray.data[191:0]);
    if (earlier.size() > 64) void'(earlier.pop_front());
    u_source.push(ray);
  end
endtask

// Glossy patch: 2 by 2 units centred on (40, 3, -25), bent as y = 0.075 (x^2 + z^2) in patch
// coordinates so that the normal tilts by up to 8.5 degrees at the corners. Each of 16 by 16
// surface points, 0.125 apart, sends four rays within 10 degrees (a 20-degree cone) of the
// mirror direction of one incoming direction (0.45, -0.75, 0.5).
// CTX_EXP -6 gives cells of 1/64 unit, so neighbouring points lie eight cells apart, and the
// bases (2432, 128, -1728) put the points at cells 68 to 188 in x and z and 64 to 73 in y,
// far from the clamp. At b = 3 the direction key keeps the cells to 4 or 8, so the points
// also stay apart within a bin.
localparam int GLOSSY_SIDE = 16;
localparam int GLOSSY_RAYS_PER_POINT = 4;
localparam int GLOSSY_RAYS = GLOSSY_SIDE * GLOSSY_SIDE * GLOSSY_RAYS_PER_POINT;
localparam int GLOSSY_DIR_BITS = 3;

typedef struct {
  logic [191:0] geometry;
  int point;
} glossy_ray_t;

function automatic void glossy_workload(output glossy_ray_t workload[GLOSSY_RAYS]);
  real incoming[3];
  real cone_cos;
  int n;
  incoming = '{0.45, -0.75, 0.5};
  normalize(incoming);
  cone_cos = $cos(10.0 * 3.141592653589793 / 180.0);
  n = 0;
  for (int row = 0; row < GLOSSY_SIDE; row++) begin
    for (int column = 0; column < GLOSSY_SIDE; column++) begin
      real s, t, along;
      real position[3], normal[3], mirror[3], side[3], up[3];
      s = -1.0 + (real'(column) + 0.5) * 2.0 / GLOSSY_SIDE;
      t = -1.0 + (real'(row) + 0.5) * 2.0 / GLOSSY_SIDE;
      position = '{40.0 + s, 3.0 + 0.075 * (s * s + t * t), -25.0 + t};
      normal = '{-0.15 * s, 1.0, -0.15 * t};
      normalize(normal);
      along = incoming[0] * normal[0] + incoming[1] * normal[1] + incoming[2] * normal[2];
      for (int axis = 0; axis < 3; axis++)
        mirror[axis] = incoming[axis] - 2.0 * along * normal[axis];

      // Basis around the mirror direction
      side = '{mirror[1], -mirror[0], 0.0};
      normalize(side);
      up = '{mirror[1] * side[2] - mirror[2] * side[1], mirror[2] * side[0] - mirror[0] * side[2],
             mirror[0] * side[1] - mirror[1] * side[0]};

      for (int k = 0; k < GLOSSY_RAYS_PER_POINT; k++) begin
        real cos_theta, sin_theta, phi;
        real direction[3];
        cos_theta = 1.0 - random_unit() * (1.0 - cone_cos);
        sin_theta = $sqrt(1.0 - cos_theta * cos_theta);
        phi = 6.283185307179586 * random_unit();
        for (int axis = 0; axis < 3; axis++)
          direction[axis] = cos_theta * mirror[axis] +
              sin_theta * ($cos(phi) * side[axis] + $sin(phi) * up[axis]);
        workload[n].point = row * GLOSSY_SIDE + column;
        workload[n].geometry = {
          float_bits(direction[2]), float_bits(direction[1]), float_bits(direction[0]),
          float_bits(position[2]), float_bits(position[1]), float_bits(position[0])
        };
        n++;
      end
    end
  end
endfunction

// One pass of the workload as a single FILL batch, then its packet figures. In direction mode
// the output must follow {octant, face, dir}, and PREFIX 2 + 2b must keep every packet in
// one bin.
task automatic glossy_run(input glossy_ray_t workload[GLOSSY_RAYS], input bit direction_keys,
                          input int prefix);
  int first, packets, bins_total, points_total, last_order;
  int point_of[int];
  bit bins_seen[int];
  bit points_seen[int];
  bit bins_run[int];
  string mode;
  mode = direction_keys ? "direction" : "origin";
  reg_write(REG_PREFIX, prefix);
  first = u_sink.received.size();
  u_scoreboard.predicted_sizes.push_back(GLOSSY_RAYS);
  u_scoreboard.predicted_causes.push_back(CLOSE_FILL);
  foreach (workload[i]) begin
    payload_t ray;
    ray = make_ray(0);
    ray.data[191:0] = workload[i].geometry;
    point_of[int'(ray.user.ray_id)] = workload[i].point;
    u_source.push(ray);
  end
  u_source.wait_idle();
  drain(30_000);
  if (u_sink.received.size() - first != GLOSSY_RAYS)
    $fatal(1, "glossy: %0d rays out with %s keys, expected %0d", u_sink.received.size() - first,
           mode, GLOSSY_RAYS);

  packets = 0;
  bins_total = 0;
  points_total = 0;
  last_order = -1;
  bins_seen.delete();
  points_seen.delete();
  for (int i = first; i < u_sink.received.size(); i++) begin
    payload_t ray;
    int order;
    ray = u_sink.received[i];
    bins_seen[ray_bin(ray, GLOSSY_DIR_BITS)] = 1;
    bins_run[ray_bin(ray, GLOSSY_DIR_BITS)] = 1;
    points_seen[point_of[int'(ray.user.ray_id)]] = 1;
    order = ray_direction_order(ray, GLOSSY_DIR_BITS);
    if (direction_keys && order < last_order)
      $fatal(1, "glossy: ray %0d leaves out of direction order at position %0d", ray.user.ray_id,
             i - first);
    last_order = order;
    if (u_sink.received_last[i]) begin
      if (direction_keys && prefix == 2 + 2 * GLOSSY_DIR_BITS && bins_seen.size() != 1)
        $fatal(1, "glossy: packet ending with ray %0d spans %0d direction bins at PREFIX %0d",
               ray.user.ray_id, bins_seen.size(), prefix);
      packets++;
      bins_total += bins_seen.size();
      points_total += points_seen.size();
      bins_seen.delete();
      points_seen.delete();
    end
  end
  $display("MEASURE glossy keys=%s prefix=%0d packets=%0d rays_per_packet=%0.2f bins_per_packet=%0.2f points_per_packet=%0.2f bins=%0d",
           mode, prefix, packets, real'(GLOSSY_RAYS) / packets, real'(bins_total) / packets,
           real'(points_total) / packets, bins_run.size());
endtask

task automatic test_glossy();
  glossy_ray_t workload[GLOSSY_RAYS];
  direction_cell_selftest();
  glossy_workload(workload);
  start_test(150_000);
  configure_context(0, -6, 2432, 128, -1728);
  u_apb.read_check(ctx_reg(0, REG_CTX_KEY), 32'h30);
  enable(0);
  repeat (4) @(posedge clk);
  glossy_run(workload, 0, 0);

  // CTX_KEY takes a write only while the context is disabled and empty
  command(OP_DISABLE, 0);
  repeat (8) @(posedge clk);
  set_direction_keys(0, GLOSSY_DIR_BITS);
  enable(0);
  glossy_run(workload, 1, 0);
  glossy_run(workload, 1, 2 + 2 * GLOSSY_DIR_BITS);
endtask

// Functions called from many places, compiled once
class workload_functions;
  // Float of a real, truncated toward zero. Stimulus only, so the normal range is enough.
  static function logic [31:0] float_bits(input real value);
    logic [63:0] bits;
    int unbiased;
    bits = $realtobits(value);
    if (bits[62:0] == 0) return {bits[63], 31'h0};
    unbiased = int'(bits[62:52]) - 1023;
    if (unbiased < -126 || unbiased > 127)
      $fatal(1, "testbench: %g is outside the normal float range", value);
    return {bits[63], 8'(unbiased + 127), bits[51:29]};
  endfunction

  static function real random_unit();
    return real'($urandom) / 4294967296.0;
  endfunction

  // Face and minor-axis bins of a direction, computed here from the float bits apart from the
  // reference model, so that the glossy figures mean the same in every key mode
  static function int minor_bin(input logic [31:0] minor, input logic [31:0] major,
                                input int dir_bits);
    longint unsigned minor_mantissa, major_mantissa, quotient;
    int minor_scale, major_scale, shift;
    if (major[30:23] == 8'hFF) return minor[30:23] == 8'hFF ? (1 << dir_bits) - 1 : 0;
    if (major[30:0] == 0) return 0;
    minor_mantissa = minor[30:23] == 0 ? minor[22:0] : {1'b1, minor[22:0]};
    major_mantissa = major[30:23] == 0 ? major[22:0] : {1'b1, major[22:0]};
    minor_scale = minor[30:23] == 0 ? -149 : int'(minor[30:23]) - 150;
    major_scale = major[30:23] == 0 ? -149 : int'(major[30:23]) - 150;

    // The minor is never larger than the major, so a positive shift stays below 2^30
    shift = minor_scale - major_scale + dir_bits;
    if (shift >= 0) quotient = (minor_mantissa << shift) / major_mantissa;
    else if (shift < -40) quotient = 0;
    else quotient = minor_mantissa / (major_mantissa << (-shift));
    if (quotient > longint'((1 << dir_bits) - 1)) quotient = (1 << dir_bits) - 1;
    return int'(quotient);
  endfunction

  static function void direction_cell(input logic [95:0] direction, input int dir_bits,
                                      output int face, output int u, output int v);
    logic [30:0] magnitude[3];
    for (int axis = 0; axis < 3; axis++) magnitude[axis] = direction[32*axis+:31];
    if (magnitude[0] >= magnitude[1] && magnitude[0] >= magnitude[2]) face = 0;
    else if (magnitude[1] >= magnitude[2]) face = 1;
    else face = 2;
    case (face)
      0: begin
        u = minor_bin(direction[63:32], direction[31:0], dir_bits);
        v = minor_bin(direction[95:64], direction[31:0], dir_bits);
      end
      1: begin
        u = minor_bin(direction[31:0], direction[63:32], dir_bits);
        v = minor_bin(direction[95:64], direction[63:32], dir_bits);
      end
      default: begin
        u = minor_bin(direction[31:0], direction[95:64], dir_bits);
        v = minor_bin(direction[63:32], direction[95:64], dir_bits);
      end
    endcase
  endfunction

  // Direction bin of a ray as {face, u, v}, and its sort order as {octant, face, dir}
  static function int ray_bin(input payload_t ray, input int dir_bits);
    int face, u, v;
    direction_cell(ray.data[32*LANE_DIR_X+:96], dir_bits, face, u, v);
    return (face << (2 * dir_bits)) | (u << dir_bits) | v;
  endfunction

  static function int ray_direction_order(input payload_t ray, input int dir_bits);
    int face, u, v, dir;
    direction_cell(ray.data[32*LANE_DIR_X+:96], dir_bits, face, u, v);
    dir = 0;
    for (int i = 0; i < dir_bits; i++)
      dir |= (((u >> i) & 1) << (2 * i + 1)) | (((v >> i) & 1) << (2 * i));
    return (int'(ray.data[32*LANE_DIR_X+31]) << (2 * dir_bits + 4)) |
        (int'(ray.data[32*LANE_DIR_Y+31]) << (2 * dir_bits + 3)) |
        (int'(ray.data[32*LANE_DIR_Z+31]) << (2 * dir_bits + 2)) | (face << (2 * dir_bits)) | dir;
  endfunction

  // Uniform over the sphere, so every face and the whole bin range are reached
  static function logic [95:0] sphere_direction();
    real z, phi, radius;
    z = 2.0 * random_unit() - 1.0;
    phi = 6.283185307179586 * random_unit();
    radius = $sqrt(1.0 - z * z);
    return {float_bits(z), float_bits(radius * $sin(phi)), float_bits(radius * $cos(phi))};
  endfunction

  static function void normalize(inout real vector[3]);
    real length;
    length = $sqrt(vector[0] * vector[0] + vector[1] * vector[1] + vector[2] * vector[2]);
    for (int axis = 0; axis < 3; axis++) vector[axis] /= length;
  endfunction
endclass

function automatic logic [31:0] float_bits(input real value);
  return workload_functions::float_bits(value);
endfunction

function automatic real random_unit();
  return workload_functions::random_unit();
endfunction

function automatic int minor_bin(input logic [31:0] minor, input logic [31:0] major,
                                 input int dir_bits);
  return workload_functions::minor_bin(minor, major, dir_bits);
endfunction

function automatic void direction_cell(input logic [95:0] direction, input int dir_bits,
                                       output int face, output int u, output int v);
  workload_functions::direction_cell(direction, dir_bits, face, u, v);
endfunction

function automatic int ray_bin(input payload_t ray, input int dir_bits);
  return workload_functions::ray_bin(ray, dir_bits);
endfunction

function automatic int ray_direction_order(input payload_t ray, input int dir_bits);
  return workload_functions::ray_direction_order(ray, dir_bits);
endfunction

function automatic logic [95:0] sphere_direction();
  return workload_functions::sphere_direction();
endfunction

function automatic void normalize(inout real vector[3]);
  workload_functions::normalize(vector);
endfunction
