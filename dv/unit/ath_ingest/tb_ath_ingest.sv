`timescale 1ns / 1ps

// Unit testbench of the ingest unit, self-checking against its own model of the stream
module tb_ath_ingest
  import ath_pkg::*;
#(
    parameter bit PAYLOAD_FP16 = 1'b0
);

  localparam int unsigned STORE_W = store_width(PAYLOAD_FP16);

  localparam longint CYCLE_LIMIT = 600000;
  localparam int unsigned PROGRESS_LIMIT = 6000;
  localparam int unsigned SETTLE_CYCLES = 64;
  localparam int unsigned SETTLE_LIMIT = 20000;
  localparam int unsigned DRAIN_LIMIT = 40000;
  localparam int unsigned ERROR_LIMIT = 20;
  localparam int unsigned FREE_SCAN = 8;
  localparam int unsigned SUM_MIN_MAX = 1024;

  typedef struct {
    bit marker;
    bit restored;
    bit admitted;
    mark_cause_e cause;
    logic [CTX_W-1:0] ctx;
    payload_t payload;
    longint group;
    longint accepted;
  } expect_t;

  typedef struct {
    slot_t slot;
    logic [CTX_W-1:0] ctx;
    longint due;
  } held_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  // Unit ports
  logic ray_valid;
  logic ray_ready;
  payload_t ray_data;
  logic restore_valid;
  logic restore_ready;
  payload_t restore_data;
  logic mark_valid;
  logic mark_ready;
  mark_cause_e mark_cause;
  logic [CTX_W-1:0] mark_ctx;
  ctx_state_e ctx_state[N_CTX];
  logic [COUNT_W-1:0] quota_min[N_CTX];
  logic [COUNT_W-1:0] quota_max[N_CTX];
  logic free_valid;
  slot_t free_slot;
  logic [CTX_W-1:0] free_ctx;
  logic store_valid;
  logic store_ready;
  slot_t store_slot;
  logic [STORE_W-1:0] store_data;
  logic kg_valid;
  logic kg_ready;
  kg_in_t kg_data;
  logic [COUNT_W-1:0] free_count;
  logic [COUNT_W-1:0] occupancy[N_CTX];
  logic alloc_wait;
  logic ev_ray_in;
  logic ev_restored;
  logic ev_drop;
  logic ev_nan;
  logic ev_in_stall;
  logic [N_CTX-1:0] admit;

  ath_ingest #(
      .PAYLOAD_FP16(PAYLOAD_FP16)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_ray_valid     (ray_valid),
      .o_ray_ready     (ray_ready),
      .i_ray_data      (ray_data),
      .i_restore_valid (restore_valid),
      .o_restore_ready (restore_ready),
      .i_restore_data  (restore_data),
      .i_mark_valid    (mark_valid),
      .o_mark_ready    (mark_ready),
      .i_mark_cause    (mark_cause),
      .i_mark_ctx      (mark_ctx),
      .i_ctx_state     (ctx_state),
      .i_quota_min     (quota_min),
      .i_quota_max     (quota_max),
      .i_free_valid    (free_valid),
      .i_free_slot     (free_slot),
      .i_free_ctx      (free_ctx),
      .o_store_wr_valid(store_valid),
      .i_store_wr_ready(store_ready),
      .o_store_wr_slot (store_slot),
      .o_store_wr_data (store_data),
      .o_kg_valid      (kg_valid),
      .i_kg_ready      (kg_ready),
      .o_kg_data       (kg_data),
      .o_free_count    (free_count),
      .o_occupancy     (occupancy),
      .o_alloc_wait    (alloc_wait),
      .o_ev_ray_in     (ev_ray_in),
      .o_ev_restored   (ev_restored),
      .o_ev_drop       (ev_drop),
      .o_ev_nan        (ev_nan),
      .o_ev_in_stall   (ev_in_stall),
      .o_admit         (admit)
  );

  // Stimulus knobs
  int unsigned ray_pct;
  int unsigned restore_pct;
  int unsigned mark_pct;
  int unsigned store_pct;
  int unsigned kg_pct;
  int unsigned special_pct;
  int unsigned corner_pct;
  bit latency_check;
  int unsigned free_delay_min;
  int unsigned free_delay_max;
  bit free_hold;
  int unsigned free_budget;
  bit state_churn;
  bit quota_churn;
  bit quota_check;
  bit first_access_check;
  logic [N_CTX-1:0] ray_ctx_mask;
  logic [N_CTX-1:0] restore_ctx_mask;
  payload_t ray_script[$];

  // Model state
  expect_t exp_q[$];
  held_t held_q[$];
  bit busy[N_SLOTS];
  bit written[N_SLOTS];
  logic [STORE_W-1:0] stored[N_SLOTS];
  longint write_cycle[N_SLOTS];
  int unsigned use_count[N_SLOTS];
  int taken_rays[N_CTX];
  int freed_rays[N_CTX];
  int unsigned seed_index;
  longint cycle;
  longint last_progress;
  bit rst_prev;
  logic [RAY_ID_W-1:0] next_ray_id;

  // Previous cycle, for the slot taken by an admission
  bit step_valid;
  logic [N_CTX-1:0] admit_prev;
  logic [COUNT_W-1:0] occupancy_prev[N_CTX];
  logic [COUNT_W-1:0] free_count_prev;
  bit free_prev;
  logic [CTX_W-1:0] free_ctx_prev;
  int head_ctx_prev;

  // Counters
  int errors;
  int cnt_accepted;
  int cnt_dropped;
  int cnt_kg_rays;
  int cnt_kg_restored;
  int cnt_kg_nan;
  int cnt_kg_marks;
  int cnt_ev_ray_in;
  int cnt_ev_restored;
  int cnt_ev_nan;
  int cnt_stall;
  int cnt_ray_takes;
  int cnt_restore_takes;
  int cnt_restore_stall;
  int cnt_admit[N_CTX];
  int unsigned nan_lane_seen[N_LANES];
  logic [7:0] octant_seen;
  int cnt_latency_checked;
  int cnt_store_held;
  int cnt_kg_held;

  // Rounding seen at the ports, FP16 build
  int cnt_rounded_stream;
  int cnt_rounded_restored;
  int cnt_lane_to_infinity;
  int cnt_lane_to_zero;
  int cnt_lane_subnormal;
  int cnt_lane_tie;
  int cnt_lane_quieted;

  // Held handshakes
  bit store_held;
  slot_t store_slot_held;
  logic [STORE_W-1:0] store_data_held;
  bit kg_held;
  kg_in_t kg_data_held;
  int cases_passed;
  int cases_failed;

  // Reference functions
  function automatic logic [FLOAT_W-1:0] lane_of(payload_t payload, int unsigned index);
    return payload.data[index*FLOAT_W+:FLOAT_W];
  endfunction

  function automatic bit float_is_nan(logic [FLOAT_W-1:0] value);
    return (value[30:23] == 8'hFF) && (value[22:0] != 23'd0);
  endfunction

  function automatic bit ray_has_nan(payload_t payload);
    bit found = 1'b0;
    for (int index = 0; index < N_LANES; index++) begin
      found |= float_is_nan(lane_of(payload, index));
    end
    return found;
  endfunction

  function automatic bit admits(ctx_state_e state);
    return (state == CTX_ACTIVE) || (state == CTX_SAVING);
  endfunction

  `include "fp16_reference.svh"

  // The ray as the build keeps it, and as keygen must see it
  function automatic logic [STORE_W-1:0] store_image(payload_t payload);
    half_payload_t half;
    if (!PAYLOAD_FP16) return STORE_W'(payload);
    half.user = payload.user;
    for (int index = 0; index < N_LANES; index++) begin
      half.data[index*HALF_W+:HALF_W] = half_of(lane_of(payload, index));
    end
    return STORE_W'(half);
  endfunction

  function automatic payload_t model_ray(payload_t payload);
    payload_t rounded;
    if (!PAYLOAD_FP16) return payload;
    rounded = payload;
    for (int index = 0; index < N_LANES; index++) begin
      rounded.data[index*FLOAT_W+:FLOAT_W] = single_of(half_of(lane_of(payload, index)));
    end
    return rounded;
  endfunction

  // Floats at the rounding boundaries: exact, just below, at and just above a tie, the overflow
  // threshold and the zero boundary
  function automatic logic [FLOAT_W-1:0] corner_float();
    logic sign;
    int exponent;
    int cut;
    logic [23:0] significand;
    logic [23:0] below;
    logic [23:0] pattern;
    sign = 1'($urandom);
    unique case ($urandom_range(9))
      0: return {sign, 31'h477FF000};  // 65,520
      1: return {sign, 31'h477FEFFF};
      2: return {sign, 31'h477FE000};  // 65,504
      3: return {sign, 31'h33000000};  // 2^-25
      4: return {sign, 31'h33000001};
      5: return {sign, 31'h387FE000};  // largest subnormal and a half
      6: return {sign, 8'h00, 23'($urandom_range(1, 23'h7F_FFFF))};
      default: begin
        exponent = $urandom_range(103, 142);
        cut = (exponent >= 113) ? 13 : 13 + 113 - exponent;
        significand = {1'b1, 23'($urandom)};
        below = (24'(1) << cut) - 1;
        unique case ($urandom_range(4))
          0: pattern = 24'(1) << (cut - 1);
          1: pattern = (24'(1) << (cut - 1)) - 1;
          2: pattern = (24'(1) << (cut - 1)) + 1;
          3: pattern = '0;
          default: pattern = below;
        endcase
        significand = (significand & ~below) | (pattern & below);
        return {sign, 8'(exponent), significand[22:0]};
      end
    endcase
  endfunction

  function automatic logic [FLOAT_W-1:0] random_float(int unsigned special);
    logic sign;
    if (PAYLOAD_FP16 && $urandom_range(99) < corner_pct) begin
      return corner_float();
    end
    sign = 1'($urandom);
    if ($urandom_range(99) < special) begin
      unique case ($urandom_range(
          5
      ))
        0: return {sign, 31'd0};
        1: return {sign, 8'hFF, 23'd0};
        2: return {sign, 8'hFF, 23'($urandom_range(1, 23'h7F_FFFF))};
        3: return {sign, 8'h00, 23'($urandom)};
        4: return {sign, 8'hFE, 23'($urandom)};
        default: return {sign, 8'hFF, 1'b1, 22'($urandom)};
      endcase
    end
    return {sign, 8'($urandom_range(100, 150)), 23'($urandom)};
  endfunction

  function automatic payload_t make_ray(logic [CTX_W-1:0] ctx);
    payload_t payload;
    payload.user.ray_id = next_ray_id;
    payload.user.ctx = ctx;
    payload.user.flags = 8'($urandom);
    next_ray_id++;
    for (int index = 0; index < N_LANES; index++) begin
      payload.data[index*FLOAT_W+:FLOAT_W] = random_float(special_pct);
    end
    return payload;
  endfunction

  function automatic logic [CTX_W-1:0] pick_ctx(logic [N_CTX-1:0] mask);
    logic [CTX_W-1:0] ctx;
    if (mask == '0) begin
      return '0;
    end
    do begin
      ctx = CTX_W'($urandom_range(N_CTX - 1));
    end while (!mask[ctx]);
    return ctx;
  endfunction

  function automatic kg_in_t expect_kg(payload_t payload, slot_t slot);
    kg_in_t item;
    item = '0;
    item.ctx = payload.user.ctx;
    item.slot = slot;
    item.nan = ray_has_nan(payload);
    item.dir_x = lane_of(payload, LANE_DIR_X);
    item.dir_y = lane_of(payload, LANE_DIR_Y);
    item.dir_z = lane_of(payload, LANE_DIR_Z);
    item.origin_x = lane_of(payload, LANE_ORIGIN_X);
    item.origin_y = lane_of(payload, LANE_ORIGIN_Y);
    item.origin_z = lane_of(payload, LANE_ORIGIN_Z);
    return item;
  endfunction

  function automatic void fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors >= ERROR_LIMIT) begin
      $display("ath_ingest: %0d passed, %0d failed", cases_passed, cases_failed + 1);
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic void model_clear();
    exp_q.delete();
    held_q.delete();
    for (int slot = 0; slot < N_SLOTS; slot++) begin
      busy[slot] = 1'b0;
      written[slot] = 1'b0;
      use_count[slot] = 0;
      write_cycle[slot] = -1;
    end
    store_held = 1'b0;
    kg_held = 1'b0;
    for (int ctx = 0; ctx < N_CTX; ctx++) begin
      taken_rays[ctx] = 0;
      freed_rays[ctx] = 0;
      cnt_admit[ctx]  = 0;
    end
    step_valid = 1'b0;
    seed_index = 0;
    cnt_accepted = 0;
    cnt_dropped = 0;
    cnt_kg_rays = 0;
    cnt_kg_restored = 0;
    cnt_kg_nan = 0;
    cnt_kg_marks = 0;
    cnt_ev_ray_in = 0;
    cnt_ev_restored = 0;
    cnt_ev_nan = 0;
    cnt_stall = 0;
    cnt_ray_takes = 0;
    cnt_restore_takes = 0;
    cnt_restore_stall = 0;
    last_progress = cycle;
  endfunction

  // Occupancy lies between the rays keygen took less those freed, and one more for the ray
  // that holds a slot in the output stage
  function automatic void check_occupancy();
    int excess_sum = 0;
    int occ_sum = 0;
    for (int ctx = 0; ctx < N_CTX; ctx++) begin
      int excess = int'(occupancy[ctx]) - (taken_rays[ctx] - freed_rays[ctx]);
      if (excess < 0 || excess > 1) begin
        fail($sformatf(
             "occupancy of context %0d is %0d, model %0d",
             ctx,
             occupancy[ctx],
             taken_rays[ctx] - freed_rays[ctx]
             ));
      end
      excess_sum += excess;
      occ_sum += int'(occupancy[ctx]);
    end
    if (excess_sum > 1) begin
      fail($sformatf("%0d slots allocated but not passed to keygen", excess_sum));
    end
    if (occ_sum + int'(free_count) != N_SLOTS) begin
      fail($sformatf("occupancy %0d plus free count %0d is not %0d", occ_sum, free_count, N_SLOTS));
    end
  endfunction

  function automatic void check_quota();
    int reserved = 0;
    for (int ctx = 0; ctx < N_CTX; ctx++) begin
      if (occupancy[ctx] > quota_max[ctx]) begin
        fail($sformatf(
             "context %0d holds %0d slots over its maximum %0d", ctx, occupancy[ctx], quota_max[ctx]
             ));
      end
      if (admits(ctx_state[ctx]) && occupancy[ctx] < quota_min[ctx]) begin
        reserved += int'(quota_min[ctx]) - int'(occupancy[ctx]);
      end
    end
    if (int'(free_count) < reserved) begin
      fail($sformatf("free count %0d below the reserved %0d", free_count, reserved));
    end
  endfunction

  task automatic random_quotas();
    int budget = SUM_MIN_MAX;
    for (int ctx = 0; ctx < N_CTX; ctx++) begin
      int minimum = $urandom_range(0, budget < 400 ? budget : 400);
      budget -= minimum;
      quota_min[ctx] <= COUNT_W'(minimum);
      quota_max[ctx] <= COUNT_W'($urandom_range((minimum > 0) ? minimum : 1, N_SLOTS));
    end
  endtask

  // With both sides ready and slots to spare, an item accepted in cycle t goes to the store
  // and keygen in t+2
  function automatic void check_latency(string what, longint accepted, longint now);
    if (latency_check) begin
      cnt_latency_checked++;
      if (now - accepted != 2) begin
        fail($sformatf("%s accepted in cycle %0d reached keygen in %0d", what, accepted, now));
      end
    end
  endfunction

  function automatic void count_rounding(payload_t payload, bit restored);
    bit changed = 1'b0;
    if (!PAYLOAD_FP16) return;
    for (int index = 0; index < N_LANES; index++) begin
      logic [FLOAT_W-1:0] value;
      logic [HALF_W-1:0] half;
      value = lane_of(payload, index);
      half = half_of(value);
      changed |= single_of(half) != value;
      cnt_lane_to_infinity += int'(half[14:0] == 15'h7C00 && value[30:23] != 8'hFF);
      cnt_lane_to_zero += int'(half[14:0] == 15'd0 && value[30:0] != 31'd0);
      cnt_lane_subnormal += int'(half[14:10] == 5'd0 && half[9:0] != 10'd0);
      cnt_lane_quieted += int'(float_is_nan(value) && !value[22]);
      cnt_lane_tie += int'(value[30:23] >= 8'd113 && value[30:23] < 8'd143 && value[12:0] == 13'h1000);
    end
    if (changed && restored) cnt_rounded_restored++;
    if (changed && !restored) cnt_rounded_stream++;
  endfunction

  // Monitor
  function automatic void monitor();

    // An offer that was not taken stays as it was
    if (store_held && !(store_valid && store_slot == store_slot_held
                        && store_data == store_data_held)) begin
      fail("store write changed before it was taken");
    end
    if (kg_held && !(kg_valid && kg_data == kg_data_held)) begin
      fail("keygen item changed before it was taken");
    end
    cnt_store_held += int'(store_held);
    cnt_kg_held += int'(kg_held);
    store_held = store_valid && !store_ready;
    store_slot_held = store_slot;
    store_data_held = store_data;
    kg_held = kg_valid && !kg_ready;
    kg_data_held = kg_data;

    if (ev_in_stall !== (ray_valid && !ray_ready)) begin
      fail("input stall event disagrees with the handshake");
    end
    if (ray_valid && !ray_ready) begin
      cnt_stall++;
    end
    if (restore_valid && !restore_ready) begin
      cnt_restore_stall++;
    end
    cnt_ray_takes += int'(ray_valid && ray_ready);
    cnt_restore_takes += int'(restore_valid && restore_ready);
    if (first_access_check && !rst_prev) begin
      if (!(ray_valid && ray_ready)) begin
        fail("ray not accepted in the first cycle after reset");
      end
    end

    check_occupancy();
    if (quota_check) begin
      check_quota();
    end

    if (free_valid) begin
      freed_rays[free_ctx]++;
    end

    // Store writes
    if (store_valid && store_ready) begin
      if (busy[store_slot]) begin
        fail($sformatf("slot %0d handed out while still in use", store_slot));
      end
      if (seed_index < N_SLOTS) begin
        if (int'(store_slot) != seed_index) begin
          fail($sformatf("slot %0d handed out after reset, expected %0d", store_slot, seed_index));
        end
        seed_index++;
      end
      busy[store_slot] = 1'b1;
      written[store_slot] = 1'b1;
      stored[store_slot] = store_data;
      write_cycle[store_slot] = cycle;
      use_count[store_slot]++;
    end

    // Keygen items, after the store write of the same cycle
    if (kg_valid && kg_ready) begin
      last_progress = cycle;
      if (kg_data.marker) begin
        if (exp_q.size() == 0 || !exp_q[0].marker) begin
          fail("close marker ahead of a ray accepted before it, or not expected");
        end else begin
          if (kg_data.cause != exp_q[0].cause || kg_data.ctx != exp_q[0].ctx) begin
            fail("close marker with wrong cause or context");
          end
          check_latency("close marker", exp_q[0].accepted, cycle);
          void'(exp_q.pop_front());
          cnt_kg_marks++;
        end
      end else if (!written[kg_data.slot]) begin
        fail($sformatf("keygen item for slot %0d ahead of its store write", kg_data.slot));
      end else begin
        logic [STORE_W-1:0] image;
        tuser_t user;
        payload_t payload;
        int found;
        kg_in_t expected;
        image = stored[kg_data.slot];
        user = tuser_t'(image[STORE_W-1-:TUSER_W]);
        written[kg_data.slot] = 1'b0;
        found = -1;
        for (int i = 0; i < exp_q.size() && exp_q[i].group == exp_q[0].group; i++) begin
          if (!exp_q[i].marker && exp_q[i].admitted && store_image(exp_q[i].payload) == image) begin
            found = i;
            break;
          end
        end
        if (found < 0) begin
          fail($sformatf("ray %0h out of order, lost or corrupted", user.ray_id));
        end else begin
          payload_t accepted;
          accepted = exp_q[found].payload;
          payload = model_ray(accepted);
          if (exp_q[found].restored) begin
            cnt_kg_restored++;
          end
          if (write_cycle[kg_data.slot] != cycle && latency_check) begin
            fail($sformatf("store write of slot %0d in cycle %0d, keygen item in %0d", kg_data.slot,
                           write_cycle[kg_data.slot], cycle));
          end
          check_latency("ray", exp_q[found].accepted, cycle);
          count_rounding(accepted, exp_q[found].restored);
          exp_q.delete(found);
          expected = expect_kg(payload, kg_data.slot);
          if (kg_data.ctx != expected.ctx || kg_data.slot != expected.slot
              || kg_data.nan != expected.nan || kg_data.dir_x != expected.dir_x
              || kg_data.dir_y != expected.dir_y || kg_data.dir_z != expected.dir_z
              || kg_data.origin_x != expected.origin_x || kg_data.origin_y != expected.origin_y
              || kg_data.origin_z != expected.origin_z) begin
            fail($sformatf("keygen fields %p, expected %p", kg_data, expected));
          end
          cnt_kg_rays++;
          if (expected.nan) begin
            int nan_lanes = 0;
            int last_lane = 0;
            cnt_kg_nan++;
            for (int index = 0; index < N_LANES; index++) begin
              if (float_is_nan(lane_of(payload, index))) begin
                nan_lanes++;
                last_lane = index;
              end
            end
            if (nan_lanes == 1) begin
              nan_lane_seen[last_lane]++;
            end
          end
          octant_seen[{expected.dir_x[FLOAT_W-1], expected.dir_y[FLOAT_W-1], expected.dir_z[FLOAT_W-1]}] = 1'b1;
        end
        taken_rays[user.ctx]++;
        held_q.push_back('{slot: kg_data.slot, ctx: user.ctx,
                         due: cycle + longint'($urandom_range(free_delay_min, free_delay_max))});
      end
    end

    // Admission per context
    // A slot was taken in the last cycle when the free count fell by one against that cycle's
    // free. The admission then names the oldest undecided ray's context, and else none.
    if (step_valid) begin
      logic [N_CTX-1:0] expected;
      expected = '0;
      if (int'(free_count) == int'(free_count_prev) + int'(free_prev) - 1) begin
        if (head_ctx_prev < 0) begin
          fail("slot taken with no ray waiting");
        end else begin
          expected[head_ctx_prev] = 1'b1;
        end
      end
      if (admit_prev !== expected) begin
        fail($sformatf("admission %b, expected %b", admit_prev, expected));
      end
      for (int ctx = 0; ctx < N_CTX; ctx++) begin
        int step = int'(expected[ctx]) - int'(free_prev && free_ctx_prev == CTX_W'(ctx));
        if (int'(occupancy[ctx]) != int'(occupancy_prev[ctx]) + step) begin
          fail($sformatf(
               "context %0d went from %0d to %0d slots with admission %b",
               ctx,
               occupancy_prev[ctx],
               occupancy[ctx],
               admit_prev
               ));
        end
        cnt_admit[ctx] += int'(expected[ctx]);
      end
    end

    head_ctx_prev = -1;
    for (int i = 0; i < exp_q.size(); i++) begin
      if (!exp_q[i].marker && !exp_q[i].admitted) begin
        head_ctx_prev = int'(exp_q[i].ctx);
        break;
      end
    end
    if (admit !== '0 && (head_ctx_prev < 0 || admit !== N_CTX'(1) << head_ctx_prev)) begin
      fail($sformatf("admission %b, oldest waiting ray of context %0d", admit, head_ctx_prev));
    end
    step_valid = 1'b1;
    admit_prev = admit;
    occupancy_prev = occupancy;
    free_count_prev = free_count;
    free_prev = free_valid;
    free_ctx_prev = free_ctx;

    // Admission or discard of the oldest undecided ray, judged on this cycle's context state
    if (ev_drop || ev_ray_in) begin
      int oldest = -1;
      for (int i = 0; i < exp_q.size(); i++) begin
        if (!exp_q[i].marker && !exp_q[i].admitted) begin
          oldest = i;
          break;
        end
      end
      if (ev_drop && ev_ray_in) begin
        fail("one ray both admitted and discarded");
      end else if (oldest < 0) begin
        fail("admission or discard event with no ray waiting");
      end else if (ev_drop) begin
        if (admits(ctx_state[exp_q[oldest].ctx])) begin
          fail($sformatf("ray of admitting context %0d discarded", exp_q[oldest].ctx));
        end
        exp_q.delete(oldest);
        cnt_dropped++;
      end else begin
        if (!admits(ctx_state[exp_q[oldest].ctx])) begin
          fail($sformatf(
               "ray of context %0d admitted in state %s",
               exp_q[oldest].ctx,
               ctx_state[exp_q[oldest].ctx].name()
               ));
        end
        if (ev_restored != exp_q[oldest].restored) begin
          fail("restored event disagrees with the ray's source");
        end
        if (ev_nan != ray_has_nan(model_ray(exp_q[oldest].payload))) begin
          fail("NaN event disagrees with the ray");
        end
        exp_q[oldest].admitted = 1'b1;
      end
    end
    if (!ev_ray_in && (ev_restored || ev_nan)) begin
      fail("restored or NaN event without an admitted ray");
    end
    cnt_ev_ray_in += int'(ev_ray_in);
    cnt_ev_restored += int'(ev_restored);
    cnt_ev_nan += int'(ev_nan);
    if (cnt_ev_ray_in < cnt_kg_rays || cnt_ev_ray_in > cnt_kg_rays + 1) begin
      fail($sformatf("%0d ray-in events for %0d rays at keygen", cnt_ev_ray_in, cnt_kg_rays));
    end

    // Acceptances, rays of one cycle ahead of that cycle's marker
    if (ray_valid && ray_ready) begin
      cnt_accepted++;
      exp_q.push_back('{marker: 1'b0, restored: 1'b0, admitted: 1'b0, cause: MARK_FLUSH,
                      ctx: ray_data.user.ctx, payload: ray_data, group: cycle, accepted: cycle});
    end
    if (restore_valid && restore_ready) begin
      cnt_accepted++;
      exp_q.push_back('{marker: 1'b0, restored: 1'b1, admitted: 1'b0, cause: MARK_FLUSH,
                      ctx: restore_data.user.ctx, payload: restore_data, group: cycle,
                      accepted: cycle});
    end
    if (mark_valid && mark_ready) begin
      exp_q.push_back('{marker: 1'b1, restored: 1'b0, admitted: 1'b0, cause: mark_cause,
                      ctx: mark_ctx, payload: '0, group: cycle, accepted: cycle});
    end

    if (exp_q.size() == 0) begin
      last_progress = cycle;
    end
    if (!free_hold && (cycle - last_progress > PROGRESS_LIMIT)) begin
      fail("no keygen progress");
      last_progress = cycle;
    end
  endfunction

  // Drivers
  task automatic drive();
    store_ready <= ($urandom_range(99) < store_pct);
    kg_ready <= ($urandom_range(99) < kg_pct);

    if (!ray_valid || ray_ready) begin
      if (ray_script.size() != 0) begin
        ray_valid <= 1'b1;
        ray_data  <= ray_script.pop_front();
      end else if ($urandom_range(99) < ray_pct) begin
        ray_valid <= 1'b1;
        ray_data  <= make_ray(pick_ctx(ray_ctx_mask));
      end else begin
        ray_valid <= 1'b0;
      end
    end

    if (!restore_valid || restore_ready) begin
      if ($urandom_range(99) < restore_pct) begin
        restore_valid <= 1'b1;
        restore_data  <= make_ray(pick_ctx(restore_ctx_mask));
      end else begin
        restore_valid <= 1'b0;
      end
    end

    if (!mark_valid || mark_ready) begin
      if ($urandom_range(99) < mark_pct) begin
        mark_valid <= 1'b1;
        mark_cause <= mark_cause_e'($urandom_range(2));
        mark_ctx   <= CTX_W'($urandom);
      end else begin
        mark_valid <= 1'b0;
      end
    end

    // Dispatch frees at most one slot a cycle
    free_valid <= 1'b0;
    if (!free_hold || free_budget != 0) begin
      for (int i = 0; i < held_q.size() && i < FREE_SCAN; i++) begin
        if (held_q[i].due <= cycle) begin
          free_valid <= 1'b1;
          free_slot  <= held_q[i].slot;
          free_ctx   <= held_q[i].ctx;
          busy[held_q[i].slot] = 1'b0;
          held_q.delete(i);
          if (free_hold) begin
            free_budget--;
          end
          break;
        end
      end
    end

    if (state_churn && $urandom_range(63) == 0) begin
      ctx_state[$urandom_range(N_CTX-1)] <= ctx_state_e'($urandom_range(3));
    end
    if (quota_churn && $urandom_range(127) == 0) begin
      random_quotas();
    end
  endtask

  always @(posedge clk) begin
    cycle++;
    if (cycle > CYCLE_LIMIT) begin
      $display("ath_ingest: %0d passed, %0d failed", cases_passed, cases_failed + 1);
      $fatal(1, "cycle limit reached");
    end
    if (!rst_n) begin
      if (!rst_prev) begin
        if (ray_ready || restore_ready || mark_ready || store_valid || kg_valid || admit != '0) begin
          fail("ready, valid or admission output high in reset");
        end
      end
      model_clear();
      restore_valid <= 1'b0;
      mark_valid <= 1'b0;
      free_valid <= 1'b0;
      store_ready <= 1'b0;
      kg_ready <= 1'b0;
    end else begin
      monitor();
      drive();
    end
    rst_prev = rst_n;
  end

  // Sequencing
  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic defaults();
    ray_pct = 0;
    restore_pct = 0;
    mark_pct = 0;
    store_pct = 100;
    kg_pct = 100;
    special_pct = 5;
    corner_pct = PAYLOAD_FP16 ? 20 : 0;
    latency_check = 1'b0;
    free_delay_min = 0;
    free_delay_max = 50;
    free_hold = 1'b0;
    free_budget = 0;
    state_churn = 1'b0;
    quota_churn = 1'b0;
    quota_check = 1'b0;
    first_access_check = 1'b0;
    ray_ctx_mask = '1;
    restore_ctx_mask = '1;
    ray_script.delete();
    for (int ctx = 0; ctx < N_CTX; ctx++) begin
      ctx_state[ctx] = CTX_ACTIVE;
      quota_min[ctx] = QUOTA_MIN_RESET;
      quota_max[ctx] = QUOTA_MAX_RESET;
    end
  endtask

  task automatic start_case();
    @(negedge clk);
    defaults();
    ray_valid = 1'b0;
    apply_reset(3);
  endtask

  task automatic run(int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Waits until occupancy and free count hold still
  task automatic settle();
    int stable = 0;
    int waited = 0;
    logic [COUNT_W-1:0] last_occ[N_CTX];
    last_occ = occupancy;
    while (stable < SETTLE_CYCLES && waited < SETTLE_LIMIT) begin
      @(negedge clk);
      waited++;
      stable   = (occupancy == last_occ) ? stable + 1 : 0;
      last_occ = occupancy;
    end
    if (waited >= SETTLE_LIMIT) begin
      fail("occupancy did not settle");
    end
  endtask

  task automatic expect_occupancy(int ctx, int value, string step);
    if (int'(occupancy[ctx]) != value) begin
      fail($sformatf(
           "%s: context %0d holds %0d slots, expected %0d", step, ctx, occupancy[ctx], value));
    end
  endtask

  task automatic expect_waiting(string step);
    if (!alloc_wait) begin
      fail($sformatf("%s: no allocation wait with the head ray refused", step));
    end
  endtask

  // Lets the held slots go and waits until the scripted rays are all presented
  task automatic release_script();
    int waited = 0;
    free_hold = 1'b0;
    while (ray_script.size() != 0 && waited < DRAIN_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= DRAIN_LIMIT) begin
      fail("scripted rays not taken");
    end
  endtask

  task automatic drain();
    int waited = 0;
    int quiet = 0;
    ray_pct = 0;
    restore_pct = 0;
    mark_pct = 0;
    ray_script.delete();
    state_churn = 1'b0;
    quota_churn = 1'b0;
    free_hold   = 1'b0;
    if (store_pct == 0) store_pct = 50;
    if (kg_pct == 0) kg_pct = 50;
    while (quiet < 8 && waited < DRAIN_LIMIT) begin
      @(negedge clk);
      waited++;
      if (exp_q.size() == 0 && held_q.size() == 0 && !ray_valid && !restore_valid && !mark_valid
          && !store_valid && !kg_valid && !free_valid) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
    if (waited >= DRAIN_LIMIT) begin
      fail($sformatf(
           "drain timed out with %0d items expected and %0d slots held", exp_q.size(), held_q.size()
           ));
    end
    if (int'(free_count) != N_SLOTS) begin
      fail($sformatf("free count %0d after drain", free_count));
    end
    for (int ctx = 0; ctx < N_CTX; ctx++) begin
      expect_occupancy(ctx, 0, "drain");
    end
    if (cnt_admit.sum() != cnt_kg_rays) begin
      fail($sformatf("%0d admissions for %0d rays at keygen", cnt_admit.sum(), cnt_kg_rays));
    end
    if (cnt_ev_ray_in != cnt_kg_rays || cnt_ev_restored != cnt_kg_restored
        || cnt_ev_nan != cnt_kg_nan) begin
      fail($sformatf(
           "events in %0d, restored %0d, NaN %0d; rays %0d, %0d, %0d",
           cnt_ev_ray_in,
           cnt_ev_restored,
           cnt_ev_nan,
           cnt_kg_rays,
           cnt_kg_restored,
           cnt_kg_nan
           ));
    end
  endtask

  task automatic end_case(string name, int errors_before);
    if (errors == errors_before) begin
      cases_passed++;
      $display("PASS %s", name);
    end else begin
      cases_failed++;
      $display("FAIL %s", name);
    end
  endtask

  // Cases
  task automatic case_first_cycle();
    int errors_start = errors;
    start_case();
    // A ray waits through reset and must go in the first cycle after it
    rst_n = 1'b0;
    ray_valid = 1'b1;
    ray_data = make_ray(2'd1);
    first_access_check = 1'b1;
    run(4);
    rst_n = 1'b1;
    run(2);
    first_access_check = 1'b0;
    drain();
    if (cnt_kg_rays != 1) begin
      fail($sformatf("%0d rays after the first-cycle access", cnt_kg_rays));
    end
    end_case("first_cycle_after_reset", errors_start);
  endtask

  task automatic case_random_traffic();
    int errors_start = errors;
    start_case();
    quota_min = '{60, 200, 0, 120};
    quota_max = '{1500, 2048, 700, 900};
    quota_check = 1'b1;
    ray_pct = 90;
    restore_pct = 25;
    mark_pct = 3;
    store_pct = 70;
    kg_pct = 70;
    free_delay_max = 400;
    run(25000);
    drain();
    for (int slot = 0; slot < N_SLOTS; slot++) begin
      if (use_count[slot] == 0) begin
        fail($sformatf("slot %0d never handed out", slot));
        break;
      end
    end
    for (int ctx = 0; ctx < N_CTX; ctx++) begin
      if (cnt_admit[ctx] == 0) begin
        fail($sformatf("no admission of context %0d checked", ctx));
      end
    end
    end_case("random_traffic", errors_start);
  endtask

  task automatic case_full_rate();
    int errors_start = errors;
    start_case();
    ray_pct = 100;
    free_delay_min = 40;
    free_delay_max = 40;
    run(3000);
    cnt_stall = 0;
    run(7000);
    if (cnt_stall != 0) begin
      fail($sformatf("%0d stall cycles at full rate", cnt_stall));
    end
    drain();
    for (int slot = 0; slot < N_SLOTS; slot++) begin
      if (use_count[slot] < 2) begin
        fail($sformatf("slot %0d handed out %0d times", slot, use_count[slot]));
        break;
      end
    end
    end_case("full_rate_alloc_free", errors_start);
  endtask

  task automatic case_fields();
    int errors_start = errors;
    start_case();
    store_pct = 60;
    kg_pct = 60;
    // NaN in each float alone, infinity in each float alone
    for (int index = 0; index < N_LANES; index++) begin
      payload_t payload;
      special_pct = 0;
      payload = make_ray(CTX_W'(index));
      payload.data[index*FLOAT_W+:FLOAT_W] = {1'($urandom), 8'hFF, 23'($urandom_range(1, 100))};
      ray_script.push_back(payload);
      payload = make_ray(CTX_W'(index));
      payload.data[index*FLOAT_W+:FLOAT_W] = {1'($urandom), 8'hFF, 23'd0};
      ray_script.push_back(payload);
    end
    // Signed zeros in every octant
    for (int octant = 0; octant < 8; octant++) begin
      payload_t payload;
      payload = make_ray(2'd0);
      payload.data[LANE_DIR_X*FLOAT_W+:FLOAT_W] = {octant[2], 31'd0};
      payload.data[LANE_DIR_Y*FLOAT_W+:FLOAT_W] = {octant[1], 31'd0};
      payload.data[LANE_DIR_Z*FLOAT_W+:FLOAT_W] = {octant[0], 8'hFF, 23'd0};
      ray_script.push_back(payload);
    end
    run(200);
    special_pct = 30;
    ray_pct = 80;
    run(3000);
    drain();
    for (int index = 0; index < N_LANES; index++) begin
      if (nan_lane_seen[index] == 0) begin
        fail($sformatf("no ray with a NaN in float %0d alone", index));
      end
    end
    if (octant_seen != 8'hFF) begin
      fail($sformatf("octants seen %b", octant_seen));
    end
    end_case("keygen_fields", errors_start);
  endtask

  task automatic case_drops();
    int errors_start = errors;
    start_case();
    ctx_state = '{CTX_ACTIVE, CTX_SAVING, CTX_DISABLED, CTX_ABORTING};
    ray_pct = 85;
    restore_pct = 30;
    mark_pct = 2;
    store_pct = 60;
    kg_pct = 60;
    run(3000);
    if (cnt_dropped == 0) begin
      fail("no ray discarded");
    end
    state_churn = 1'b1;
    run(8000);
    drain();
    end_case("discard_disabled_aborting", errors_start);
  endtask

  task automatic case_quota_max();
    int errors_start = errors;
    start_case();
    quota_max[0] = 12'd37;
    quota_check = 1'b1;
    free_hold = 1'b1;
    for (int i = 0; i < 60; i++) begin
      ray_script.push_back(make_ray(2'd0));
    end
    settle();
    expect_occupancy(0, 37, "maximum reached");
    expect_waiting("maximum reached");
    quota_max[0] = 12'd45;
    settle();
    expect_occupancy(0, 45, "maximum raised");
    expect_waiting("maximum raised");
    release_script();
    drain();
    if (cnt_kg_rays != 60) begin
      fail($sformatf("%0d of 60 rays went through", cnt_kg_rays));
    end
    end_case("quota_maximum", errors_start);
  endtask

  // A maximum lowered below the occupancy takes no slot away. The waiting rays of context 0
  // get a slot only once single frees bring it strictly below the new maximum.
  task automatic case_quota_lowered();
    int errors_start = errors;
    int through;
    start_case();
    quota_max[0] = 12'd20;
    free_hold = 1'b1;
    free_delay_max = 0;
    for (int i = 0; i < 30; i++) begin
      ray_script.push_back(make_ray(2'd0));
    end
    settle();
    expect_occupancy(0, 20, "maximum reached");
    quota_max[0] = 12'd16;
    settle();
    expect_occupancy(0, 20, "maximum lowered to 16");
    expect_waiting("maximum lowered to 16");

    // Down to the new maximum, no grant
    for (int occ = 19; occ >= 16; occ--) begin
      free_budget = 1;
      run(60);
      expect_occupancy(0, occ, "single free above the maximum");
      expect_waiting($sformatf("context 0 at %0d of 16", occ));
      if (cnt_kg_rays != 20) begin
        fail($sformatf("%0d rays through at occupancy %0d, maximum 16", cnt_kg_rays, occ));
      end
    end

    // Below it, one ray for each slot freed
    through = 20;
    for (int frees = 1; frees <= 3; frees++) begin
      free_budget = frees;
      run(60);
      through += frees;
      expect_occupancy(0, 16, $sformatf("after %0d frees below the maximum", frees));
      expect_waiting($sformatf("after %0d frees below the maximum", frees));
      if (cnt_kg_rays != through) begin
        fail($sformatf("%0d rays through after %0d frees, expected %0d", cnt_kg_rays, frees,
                       through));
      end
    end
    release_script();
    drain();
    if (cnt_kg_rays != 30) begin
      fail($sformatf("%0d of 30 rays went through", cnt_kg_rays));
    end
    end_case("quota_lowered_below_occupancy", errors_start);
  endtask

  // Minimums {0, 340, 340, 344}, one busy context, the others active and idle, then disabled
  task automatic case_reservations();
    int errors_start = errors;
    start_case();
    quota_min   = '{0, 340, 340, 344};
    quota_check = 1'b1;
    free_hold   = 1'b1;
    for (int i = 0; i < 2100; i++) begin
      ray_script.push_back(make_ray(2'd0));
    end
    settle();
    expect_occupancy(0, 1024, "busy context 0, others reserving");
    expect_waiting("busy context 0, others reserving");
    quota_check  = 1'b0;
    ctx_state[1] = CTX_DISABLED;
    ctx_state[2] = CTX_DISABLED;
    ctx_state[3] = CTX_DISABLED;
    settle();
    expect_occupancy(0, 2048, "busy context 0, others disabled");
    release_script();
    drain();
    if (cnt_kg_rays != 2100) begin
      fail($sformatf("%0d of 2100 rays went through", cnt_kg_rays));
    end

    start_case();
    quota_min = '{0, 340, 340, 344};
    quota_max[3] = 12'd1300;
    quota_check = 1'b1;
    free_hold = 1'b1;
    for (int i = 0; i < 2100; i++) begin
      ray_script.push_back(make_ray(2'd3));
    end
    settle();
    expect_occupancy(3, 1300, "busy context 3 at its maximum");
    quota_max[3] = 12'd2048;
    settle();
    expect_occupancy(3, 1368, "busy context 3, others reserving");
    expect_waiting("busy context 3, others reserving");
    quota_check  = 1'b0;
    ctx_state[1] = CTX_DISABLED;
    settle();
    expect_occupancy(3, 1708, "busy context 3, context 1 disabled");
    drain();
    end_case("maximal_reservations", errors_start);
  endtask

  // Below-minimum grants against a full headroom, then headroom released by a disable
  task automatic case_headroom();
    int errors_start = errors;
    start_case();
    quota_min   = '{0, 340, 340, 344};
    quota_check = 1'b1;
    free_hold   = 1'b1;
    for (int i = 0; i < 1024; i++) begin
      ray_script.push_back(make_ray(2'd0));
    end
    for (int i = 0; i < 800; i++) begin
      ray_script.push_back(make_ray(2'd1));
    end
    settle();
    expect_occupancy(0, 1024, "context 0 up to the headroom");
    expect_occupancy(1, 340, "context 1 up to its minimum");
    if (int'(free_count) != 684) begin
      fail($sformatf("free count %0d, expected 684", free_count));
    end
    expect_waiting("context 1 at its minimum");
    quota_check  = 1'b0;
    ctx_state[2] = CTX_DISABLED;
    settle();
    expect_occupancy(1, 680, "context 1 with context 2 disabled");
    if (int'(free_count) != 344) begin
      fail($sformatf("free count %0d, expected 344", free_count));
    end
    drain();
    end_case("headroom", errors_start);
  endtask

  // A reservation that appears while context 0 is already past it must stop context 0. A new
  // state counts in its own cycle. A new minimum counts from the cycle after it shows, so one
  // grant is allowed in the cycle of the write and none after.
  task automatic settle_after(bit by_state);
    int waited = 0;
    int occ_before;
    int occ_first;
    start_case();
    free_hold = 1'b1;
    ray_ctx_mask = 4'b0001;
    ray_pct = 100;
    if (by_state) begin
      ctx_state[1] = CTX_DISABLED;
      quota_min[1] = 12'd1024;
    end
    while (occupancy[0] < 1100 && waited < SETTLE_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    occ_before = int'(occupancy[0]);
    if (int'(free_count) > 1024) begin
      fail($sformatf("testbench: %0d free slots before the reservation", free_count));
    end
    if (by_state) begin
      ctx_state[1] = CTX_ACTIVE;
    end else begin
      quota_min[1] = 12'd1024;
    end

    @(negedge clk);
    occ_first = int'(occupancy[0]);
    if (occ_first > occ_before + (by_state ? 0 : 1)) begin
      fail($sformatf(
           "context 0 grew from %0d to %0d in the cycle context 1 reserved 1024 slots by %s",
           occ_before,
           occ_first,
           by_state ? "state" : "quota"
           ));
    end

    settle();
    if (int'(occupancy[0]) != occ_first) begin
      fail($sformatf(
           "context 0 grew from %0d to %0d after context 1 reserved 1024 slots by %s",
           occ_first,
           occupancy[0],
           by_state ? "state" : "quota"
           ));
    end
    expect_waiting("reservation raised");
    drain();
  endtask

  task automatic case_settling();
    int errors_start = errors;
    settle_after(1'b0);
    end_case("reservation_change_settling", errors_start);
  endtask

  // A context that turns ACTIVE reserves its minimum from the first cycle it shows ACTIVE, so
  // the busy context, already past the free slots left above that reservation, must not take
  // a slot in that cycle either
  task automatic case_reservation_by_state();
    int errors_start = errors;
    settle_after(1'b1);
    end_case("reservation_by_state", errors_start);
  endtask

  // A ray that waits for a slot stays through SAVE and is discarded by an abort
  task automatic case_waiting_ray();
    int errors_start = errors;
    start_case();
    free_hold = 1'b1;
    for (int i = 0; i < N_SLOTS; i++) begin
      ray_script.push_back(make_ray(2'd0));
    end
    settle();
    expect_occupancy(0, N_SLOTS, "context 0 holds every slot");
    ray_script.push_back(make_ray(2'd1));
    run(20);
    expect_waiting("context 1 ray with no free slot");
    ctx_state[1] = CTX_SAVING;
    run(20);
    expect_waiting("context 1 saving");
    ctx_state[1] = CTX_ABORTING;
    run(5);
    if (alloc_wait || cnt_dropped != 1) begin
      fail($sformatf("waiting ray not discarded on abort, %0d discarded", cnt_dropped));
    end
    ctx_state[1] = CTX_ACTIVE;
    ray_script.push_back(make_ray(2'd1));
    run(20);
    expect_waiting("context 1 active again");
    release_script();
    drain();
    if (cnt_kg_rays != N_SLOTS + 1 || cnt_dropped != 1) begin
      fail($sformatf(
           "%0d rays through and %0d discarded, expected %0d and 1",
           cnt_kg_rays,
           cnt_dropped,
           N_SLOTS + 1
           ));
    end
    end_case("waiting_ray_save_and_abort", errors_start);
  endtask

  // Restored rays alone at full rate, sharing evenly with the stream, and among markers
  task automatic case_arbitration();
    int errors_start = errors;
    start_case();
    restore_pct = 100;
    free_delay_min = 40;
    free_delay_max = 40;
    run(1000);
    cnt_restore_stall = 0;
    run(2000);
    if (cnt_restore_stall != 0) begin
      fail($sformatf("%0d restore stall cycles with the stream idle", cnt_restore_stall));
    end
    ray_pct = 100;
    run(100);
    cnt_ray_takes = 0;
    cnt_restore_takes = 0;
    run(2000);
    if (cnt_ray_takes + cnt_restore_takes < 1998
        || cnt_ray_takes - cnt_restore_takes > 1 || cnt_restore_takes - cnt_ray_takes > 1) begin
      fail($sformatf(
           "stream took %0d and restore %0d of 2000 cycles", cnt_ray_takes, cnt_restore_takes));
    end
    ray_pct = 0;
    mark_pct = 30;
    store_pct = 70;
    kg_pct = 70;
    run(3000);
    drain();
    end_case("round_robin_arbitration", errors_start);
  endtask

  // With every slot held, each single free must reach the ray waiting for it
  task automatic case_single_frees();
    int errors_start = errors;
    start_case();
    free_hold = 1'b1;
    free_delay_max = 0;
    for (int i = 0; i < N_SLOTS + 4; i++) begin
      ray_script.push_back(make_ray(2'd0));
    end
    settle();
    expect_occupancy(0, N_SLOTS, "every slot taken");
    for (int round = 1; round <= 4; round++) begin
      free_budget = 1;
      run(60);
      expect_occupancy(0, N_SLOTS, $sformatf("after single free %0d", round));
      if (cnt_kg_rays != N_SLOTS + round) begin
        fail($sformatf("freed slot %0d not handed out again", round));
      end
    end
    drain();
    end_case("single_free_slots", errors_start);
  endtask

  task automatic case_markers();
    int errors_start = errors;
    start_case();
    ray_pct = 70;
    restore_pct = 30;
    mark_pct = 40;
    store_pct = 50;
    kg_pct = 50;
    run(8000);
    if (cnt_kg_marks < 100) begin
      fail($sformatf("only %0d markers went through", cnt_kg_marks));
    end
    drain();
    end_case("marker_ordering", errors_start);
  endtask

  task automatic case_config_churn();
    int errors_start = errors;
    start_case();
    ray_pct = 90;
    restore_pct = 20;
    mark_pct = 2;
    store_pct = 80;
    kg_pct = 80;
    free_delay_max = 600;
    state_churn = 1'b1;
    quota_churn = 1'b1;
    run(20000);
    drain();
    end_case("quota_and_state_changes", errors_start);
  endtask

  task automatic case_reset_in_traffic();
    int errors_start = errors;
    start_case();
    quota_min = '{100, 0, 50, 0};
    quota_max = '{800, 2048, 2048, 300};
    for (int round = 0; round < 8; round++) begin
      ray_pct = 90;
      restore_pct = 20;
      mark_pct = 3;
      store_pct = 70;
      kg_pct = 70;
      free_delay_max = 300;
      run($urandom_range(300, 3000));
      @(negedge clk);
      rst_n = 1'b0;
      ray_valid = 1'b1;
      ray_data = make_ray(2'd0);
      first_access_check = 1'b1;
      run($urandom_range(1, 3));
      rst_n = 1'b1;
      run(2);
      first_access_check = 1'b0;
    end
    run(2000);
    drain();
    end_case("reset_in_traffic", errors_start);
  endtask

  // Stream, restored rays and markers at full rate: each item reaches the store and keygen
  // two cycles after it is accepted, in both builds
  task automatic case_no_added_cycle();
    int errors_start = errors;
    int checked_before = cnt_latency_checked;
    start_case();
    ray_pct = 100;
    restore_pct = 60;
    mark_pct = 5;
    special_pct = 20;
    free_delay_min = 40;
    free_delay_max = 40;
    run(100);
    latency_check = 1'b1;
    run(4000);
    latency_check = 1'b0;
    drain();
    if (cnt_latency_checked - checked_before < 3900) begin
      fail($sformatf("latency checked on %0d items", cnt_latency_checked - checked_before));
    end
    end_case("no_added_cycle", errors_start);
  endtask

  // The testbench's own rounding against values the specification gives
  task automatic case_reference_rounding();
    int errors_start = errors;
    logic [FLOAT_W-1:0] single_in[12] = '{
        32'h7F800001, 32'hFFC00000, 32'h477FF000, 32'hC77FEF00, 32'h33000000, 32'hB3000001,
        32'h80000001, 32'h80000000, 32'hFF800000, 32'h42C80FDF, 32'h3F800000, 32'h387FE000};
    logic [HALF_W-1:0] half_out[12] = '{
        16'h7E00, 16'hFE00, 16'h7C00, 16'hFBFF, 16'h0000, 16'h8001,
        16'h8000, 16'h8000, 16'hFC00, 16'h5640, 16'h3C00, 16'h0400};
    logic [HALF_W-1:0] half_in[5] = '{16'h0001, 16'h83FF, 16'h7E00, 16'hFD55, 16'h7BFF};
    logic [FLOAT_W-1:0] single_out[5] = '{
        32'h33800000, 32'hB87FC000, 32'h7FC00000, 32'hFFAAA000, 32'h477FE000};
    for (int index = 0; index < 12; index++) begin
      if (half_of(single_in[index]) != half_out[index]) begin
        fail($sformatf("reference rounds %08h to %04h, expected %04h", single_in[index],
                       half_of(single_in[index]), half_out[index]));
      end
    end
    for (int index = 0; index < 5; index++) begin
      if (single_of(half_in[index]) != single_out[index]) begin
        fail($sformatf("reference widens %04h to %08h, expected %08h", half_in[index],
                       single_of(half_in[index]), single_out[index]));
      end
    end
    end_case("reference_rounding", errors_start);
  endtask

  // Rounding corners on both inputs, with held store writes and keygen items
  task automatic case_rounding_at_ports();
    int errors_start = errors;
    start_case();
    corner_pct = 60;
    special_pct = 20;
    ray_pct = 80;
    restore_pct = 50;
    mark_pct = 3;
    store_pct = 50;
    kg_pct = 60;
    free_delay_max = 200;
    // Signs that rounding must keep: tiny and zero directions in every octant
    for (int octant = 0; octant < 8; octant++) begin
      payload_t payload;
      payload = make_ray(2'd1);
      payload.data[LANE_DIR_X*FLOAT_W+:FLOAT_W] = {octant[2], 31'h33000000};
      payload.data[LANE_DIR_Y*FLOAT_W+:FLOAT_W] = {octant[1], 8'h00, 23'd5};
      payload.data[LANE_DIR_Z*FLOAT_W+:FLOAT_W] = {octant[0], 31'h477FF000};
      ray_script.push_back(payload);
    end
    run(12000);
    drain();
    if (cnt_rounded_stream == 0 || cnt_rounded_restored == 0 || cnt_lane_to_infinity == 0
        || cnt_lane_to_zero == 0 || cnt_lane_subnormal == 0 || cnt_lane_tie == 0
        || cnt_lane_quieted == 0 || cnt_store_held == 0 || cnt_kg_held == 0) begin
      fail($sformatf(
           "rounded rays %0d stream, %0d restored; lanes %0d to infinity, %0d to zero, %0d subnormal, %0d ties, %0d quieted; %0d held writes, %0d held items",
           cnt_rounded_stream, cnt_rounded_restored, cnt_lane_to_infinity, cnt_lane_to_zero,
           cnt_lane_subnormal, cnt_lane_tie, cnt_lane_quieted, cnt_store_held, cnt_kg_held));
    end
    if (octant_seen != 8'hFF) begin
      fail($sformatf("octants seen %b", octant_seen));
    end
    $display("  rounded rays: %0d stream, %0d restored", cnt_rounded_stream, cnt_rounded_restored);
    end_case("rounding_at_ports", errors_start);
  endtask

  // The first edge samples the unit's random start state, so its assertions skip that edge.
  // The scope is ignored by Verilator, which turns every assertion off and on again.
  initial begin
    $assertoff(0, u_dut);
    @(posedge clk);
    #0.5 $asserton(0, u_dut);
  end

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    cases_passed = 0;
    cases_failed = 0;
    next_ray_id = '0;
    octant_seen = '0;
    cnt_latency_checked = 0;
    cnt_store_held = 0;
    cnt_kg_held = 0;
    cnt_rounded_stream = 0;
    cnt_rounded_restored = 0;
    cnt_lane_to_infinity = 0;
    cnt_lane_to_zero = 0;
    cnt_lane_subnormal = 0;
    cnt_lane_tie = 0;
    cnt_lane_quieted = 0;
    // Reset counts as held before time 0, so the first edge is not checked for quiet outputs
    rst_prev = 1'b1;
    rst_n = 1'b0;
    defaults();
    ray_valid = 1'b0;
    restore_valid = 1'b0;
    mark_valid = 1'b0;
    mark_cause = MARK_FLUSH;
    mark_ctx = '0;
    free_valid = 1'b0;
    free_slot = '0;
    free_ctx = '0;
    store_ready = 1'b0;
    kg_ready = 1'b0;
    ray_data = '0;
    restore_data = '0;
    for (int index = 0; index < N_LANES; index++) begin
      nan_lane_seen[index] = 0;
    end

    // One case alone
    if ($test$plusargs("case=reservation_by_state")) begin
      case_reservation_by_state();
    end else begin
      case_first_cycle();
      case_random_traffic();
      case_full_rate();
      case_fields();
      case_drops();
      case_quota_max();
      case_quota_lowered();
      case_reservations();
      case_headroom();
      case_settling();
      case_reservation_by_state();
      case_waiting_ray();
      case_arbitration();
      case_single_frees();
      case_markers();
      case_config_churn();
      case_reset_in_traffic();
      case_no_added_cycle();
      if (PAYLOAD_FP16) begin
        case_reference_rounding();
        case_rounding_at_ports();
      end
    end

    $display("ath_ingest: %0d passed, %0d failed", cases_passed, cases_failed);
    if (cases_failed != 0) begin
      $fatal(1, "ath_ingest unit test failed");
    end
    $finish;
  end

endmodule
