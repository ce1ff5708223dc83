// Unit testbench of the key generator against a real-arithmetic cell model
`timescale 1ns / 1ps

module tb_ath_keygen;
  import ath_pkg::*;

  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int STALL_LIMIT = 10_000;
  localparam int MAX_REPORTS = 20;
  localparam int N_AXES = 3;
  localparam int GRID_MAX = 1023;
  localparam int BASE_MIN = -(1 << 23);
  localparam int BASE_MAX = (1 << 23) - 1;

  // Stimulus entry: a ray or marker, or a configuration write applied before the next item
  typedef struct {
    bit is_config;
    int config_ctx;
    int config_exp;
    int config_base[N_AXES];
    kg_in_t item;
  } stim_t;

  typedef struct {
    kg_out_t data;
    logic [FLOAT_W-1:0] origin[N_AXES];
    int exponent;
    int base[N_AXES];
  } expect_t;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  kg_in_t in_data;
  logic [EXP_W-1:0] cfg_exp[N_CTX];
  logic [BASE_W-1:0] cfg_base[N_CTX][3];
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

  initial clk = 1'b0;
  always #1 clk = ~clk;

  ath_keygen u_dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_valid   (in_valid),
      .o_ready   (in_ready),
      .i_data    (in_data),
      .i_ctx_exp (cfg_exp),
      .i_ctx_base(cfg_base),
      .o_valid   (out_valid),
      .i_ready   (out_ready),
      .o_data    (out_data)
  );

  // Float conversion
  // Our simulator treats $bitstoshortreal as the 64-bit $bitstoreal, so the float32 is widened
  // to a double bit pattern here. Denormals are scaled as integers, which is exact.
  function automatic real f32_to_real(logic [FLOAT_W-1:0] bits);
    logic [7:0] fexp;
    logic [22:0] frac;
    real magnitude;
    fexp = bits[30:23];
    frac = bits[22:0];
    if (fexp == 8'h00) begin
      magnitude = real'(frac) * (2.0 ** (-149));
      return bits[31] ? -magnitude : magnitude;
    end
    if (fexp == 8'hFF) begin
      return $bitstoreal({bits[31], 11'h7FF, frac, 29'b0});
    end
    return $bitstoreal({bits[31], 11'(fexp) + 11'd896, frac, 29'b0});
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

  function automatic bit is_nan(logic [FLOAT_W-1:0] bits);
    return (bits[30:23] == 8'hFF) && (bits[22:0] != 0);
  endfunction

  // Cell model: real scale, floor, wide clamp, then integer base and grid clamp
  function automatic int cell_model(logic [FLOAT_W-1:0] bits, int exponent, int base);
    real scaled;
    real floored;
    longint offset;
    scaled  = f32_to_real(bits) * (2.0 ** (-exponent));
    floored = $floor(scaled);
    if (floored > 2.0 ** 40) floored = 2.0 ** 40;
    if (floored < -(2.0 ** 40)) floored = -(2.0 ** 40);
    offset = longint'(floored) - longint'(base);
    if (offset < 0) return 0;
    if (offset > GRID_MAX) return GRID_MAX;
    return int'(offset);
  endfunction

  function automatic kg_out_t key_model(kg_in_t item, int exponent, int base[N_AXES]);
    kg_out_t result;
    int cells[N_AXES];
    logic [MORTON_W-1:0] morton;
    result = '0;
    result.marker = item.marker;
    result.cause = item.cause;
    result.ctx = item.ctx;
    if (item.marker) return result;
    cells[0] = cell_model(item.origin_x, exponent, base[0]);
    cells[1] = cell_model(item.origin_y, exponent, base[1]);
    cells[2] = cell_model(item.origin_z, exponent, base[2]);
    for (int axis = 0; axis < N_AXES; axis++) begin
      if (!item.nan) begin
        if (cells[axis] == 0) cells_low++;
        else if (cells[axis] == GRID_MAX) cells_high++;
        else cells_inside++;
      end
    end
    morton = '0;
    for (int level = CELL_W - 1; level >= 0; level--) begin
      morton = {
        morton[MORTON_W-4:0], 1'(cells[0] >> level), 1'(cells[1] >> level), 1'(cells[2] >> level)
      };
    end
    result.nan = item.nan;
    result.pair.slot = item.slot;
    result.pair.key.ctx = item.ctx;
    result.pair.key.octant = item.nan ? 3'b111 : item.dir_sign;
    result.pair.key.morton = item.nan ? {MORTON_W{1'b1}} : morton;
    return result;
  endfunction

  // Stimulus builders
  function automatic kg_in_t make_ray(int ctx, logic [FLOAT_W-1:0] x, logic [FLOAT_W-1:0] y,
                                      logic [FLOAT_W-1:0] z, bit nan);
    kg_in_t item;
    item.marker = 1'b0;
    item.cause = mark_cause_e'($urandom_range(2));
    item.ctx = CTX_W'(ctx);
    item.slot = slot_t'($urandom);
    item.dir_sign = OCTANT_W'($urandom);
    item.origin_x = x;
    item.origin_y = y;
    item.origin_z = z;
    item.nan = nan || is_nan(x) || is_nan(y) || is_nan(z);
    return item;
  endfunction

  function automatic kg_in_t make_marker();
    kg_in_t item;
    item = kg_in_t'({$urandom, $urandom, $urandom, $urandom});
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

  task automatic push_config(int ctx, int exponent, int base[N_AXES]);
    stim_t entry;
    entry.is_config   = 1'b1;
    entry.config_ctx  = ctx;
    entry.config_exp  = exponent;
    entry.config_base = base;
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
    logic [FLOAT_W-1:0] values[N_AXES];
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
      for (int axis = 0; axis < N_AXES; axis++) begin
        real offset;
        offset = real'(base[axis]) + real'($urandom_range(1040)) - 8.0 +
            real'($urandom) / 4294967296.0;
        values[axis] = real_to_f32(offset * (2.0 ** exponent));
      end
      push_item(make_ray(index / 64 % N_CTX, values[0], values[1], values[2], 1'b0));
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
    end
    if (stim_q.size() > 0 && (force_present || $urandom_range(99) < in_valid_pct)) begin
      stim_t entry;
      entry = stim_q.pop_front();
      in_valid <= 1'b1;
      in_data  <= entry.item;
      presenting = 1'b1;
    end else begin
      in_valid <= 1'b0;
      in_data  <= kg_in_t'({$urandom, $urandom, $urandom, $urandom});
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
        int exponent;
        int base[N_AXES];
        exponent = int'($signed(cfg_exp[in_data.ctx]));
        for (int axis = 0; axis < N_AXES; axis++) begin
          base[axis] = int'($signed(cfg_base[in_data.ctx][axis]));
        end
        entry.data = key_model(in_data, exponent, base);
        entry.origin = '{in_data.origin_x, in_data.origin_y, in_data.origin_z};
        entry.exponent = exponent;
        entry.base = base;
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

      // Sink
      if (held && !(out_valid && out_data == held_data)) begin
        report_failure("output changed while stalled");
      end
      held = out_valid && !out_ready;
      held_data = out_data;
      if (out_valid && out_ready) begin
        idle_cycles <= 0;
        if (expect_q.size() == 0) begin
          report_failure("output with nothing expected");
        end else begin
          check_output(expect_q.pop_front(), out_data);
        end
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
    end
    if (match) begin
      passed++;
    end else begin
      report_failure($sformatf(
                     "expected %h got %h (origin %h %h %h, e %0d, base %0d %0d %0d)",
                     expected.data,
                     actual,
                     expected.origin[0],
                     expected.origin[1],
                     expected.origin[2],
                     expected.exponent,
                     expected.base[0],
                     expected.base[1],
                     expected.base[2]
                     ));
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

  task automatic run_phase(string name, int valid_pct, int ready_pct, int churn_pct);
    int start_passed;
    start_passed = passed;
    in_valid_pct = valid_pct;
    out_ready_pct = ready_pct;
    config_churn_pct = churn_pct;
    drain();
    $display("phase %-22s %0d items checked", name, passed - start_passed);
  endtask

  task automatic apply_reset(int length);
    int start_passed;
    start_passed = passed;
    reset_left   = length;
    repeat (length + 3) @(posedge clk);
    if (rst_n !== 1'b1 || passed == start_passed) report_failure("reset sequence did not run");
  endtask

  initial begin
    int base[N_AXES];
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
    rays_out = 0;
    markers_out = 0;
    nan_out = 0;
    cells_low = 0;
    cells_high = 0;
    cells_inside = 0;
    in_data = '0;
    base = '{0, 0, 0};
    for (int ctx = 0; ctx < N_CTX; ctx++) begin
      cfg_exp[ctx] = '0;
      for (int axis = 0; axis < N_AXES; axis++) cfg_base[ctx][axis] = '0;
    end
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
      build_random_floats(4_000);
      in_valid_pct = 100;
      out_ready_pct = 100;
      config_churn_pct = 0;
      @(posedge clk);
      start_cycle = cycles;
      count = stim_q.size();
      drain();
      if (cycles - start_cycle > count + 8) begin
        report_failure($sformatf(
                       "%0d items took %0d cycles at full rate", count, cycles - start_cycle));
      end else begin
        passed++;
      end
      $display("phase %-22s %0d items in %0d cycles", "full rate", count, cycles - start_cycle);
    end

    $display("rays %0d, markers %0d, NaN rays %0d, cells low %0d, high %0d, inside %0d", rays_out,
             markers_out, nan_out, cells_low, cells_high, cells_inside);
    if (cells_inside < 10_000 || cells_low < 1_000 || cells_high < 1_000 || nan_out < 100 ||
        markers_out < 1_000) begin
      report_failure("stimulus missed a class of cells, NaN rays or markers");
    end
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
