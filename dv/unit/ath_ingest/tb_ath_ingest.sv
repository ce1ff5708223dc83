`timescale 1ns / 1ps

// Unit testbench of the ingest unit, self-checking against its own model of the heads
module tb_ath_ingest
  import ath_pkg::*;
#(
    parameter bit PAYLOAD_FP16 = 1'b0
);

  localparam int unsigned STORE_W = store_width(PAYLOAD_FP16);

  localparam longint CYCLE_LIMIT = 1500000;
  localparam int unsigned PROGRESS_LIMIT = 6000;
  localparam int unsigned SETTLE_CYCLES = 64;
  localparam int unsigned SETTLE_LIMIT = 20000;
  localparam int unsigned DRAIN_LIMIT = 40000;
  localparam int unsigned ERROR_LIMIT = 20;
  localparam int unsigned FREE_SCAN = 8;
  localparam int unsigned SUM_MIN_MAX = 1024;
  localparam int unsigned INPUTS = N_RAY_INPUTS;
  localparam int unsigned RAY_HEADS = N_RAY_INPUTS + 1;
  localparam int unsigned HEADS = N_INGEST_HEADS;
  localparam int unsigned RESTORE = int'(HEAD_RESTORE);
  localparam int unsigned MARK = int'(HEAD_MARK);
  localparam int unsigned BUFFER_DEPTH = 2;
  // Free slots above which a context at default quotas is sure of its grant
  localparam int unsigned GRANT_MARGIN = 16;
  localparam int unsigned FAIR_BOUND = 4;

  // One ray or marker from its handshake until keygen takes it
  typedef struct {
    bit marker;
    int source;
    mark_cause_e cause;
    logic [CTX_W-1:0] ctx;
    payload_t payload;
    bit follow;
    longint accepted;
    longint moved;
    int behind_marker;
    bit written;
    slot_t slot;
    longint write_cycle;
  } item_t;

  typedef struct {
    slot_t slot;
    logic [CTX_W-1:0] ctx;
    longint due;
  } held_t;

  typedef struct {
    mark_cause_e cause;
    logic [CTX_W-1:0] ctx;
  } mark_t;

  // The unit's ports in one cycle, as the model reads them a cycle later
  typedef struct {
    bit valid;
    longint cycle;
    logic [INPUTS-1:0] ray_valid;
    logic [INPUTS-1:0] ray_ready;
    payload_t [INPUTS-1:0] ray_data;
    logic restore_valid;
    logic restore_ready;
    payload_t restore_data;
    logic mark_valid;
    logic mark_ready;
    mark_cause_e mark_cause;
    logic [CTX_W-1:0] mark_ctx;
    ctx_state_e [N_CTX-1:0] state;
    logic [N_CTX-1:0] port;
    logic ev_ray_in;
    logic ev_ray_in1;
    logic ev_restored;
    logic ev_drop;
    logic ev_wrong_port;
    logic ev_nan;
    logic [N_CTX-1:0] admit;
    logic [N_CTX-1:0] ctx_wait;
    logic [N_INGEST_HEADS-1:0] ev_move;
    bit room;
    int free_count;
  } snap_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = ~clk;

  // Unit ports
  logic [INPUTS-1:0] ray_valid;
  logic [INPUTS-1:0] ray_ready;
  payload_t ray_data[INPUTS];
  logic restore_valid;
  logic restore_ready;
  payload_t restore_data;
  logic mark_valid;
  logic mark_ready;
  mark_cause_e mark_cause;
  logic [CTX_W-1:0] mark_ctx;
  ctx_state_e ctx_state[N_CTX];
  logic [N_CTX-1:0] ctx_port;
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
  logic [N_CTX-1:0] ctx_wait;
  logic ev_ray_in;
  logic ev_ray_in1;
  logic ev_restored;
  logic [N_INGEST_HEADS-1:0] ev_move;
  logic ev_drop;
  logic ev_wrong_port;
  logic ev_nan;
  logic ev_in_stall;
  logic ev_in1_stall;
  logic [N_CTX-1:0] admit;

  ath_ingest #(
      .PAYLOAD_FP16(PAYLOAD_FP16)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_ray_valid     (ray_valid[0]),
      .o_ray_ready     (ray_ready[0]),
      .i_ray_data      (ray_data[0]),
      .i_ray1_valid    (ray_valid[1]),
      .o_ray1_ready    (ray_ready[1]),
      .i_ray1_data     (ray_data[1]),
      .i_restore_valid (restore_valid),
      .o_restore_ready (restore_ready),
      .i_restore_data  (restore_data),
      .i_mark_valid    (mark_valid),
      .o_mark_ready    (mark_ready),
      .i_mark_cause    (mark_cause),
      .i_mark_ctx      (mark_ctx),
      .i_ctx_state     (ctx_state),
      .i_ctx_port      (ctx_port),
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
      .o_ctx_wait      (ctx_wait),
      .o_ev_ray_in     (ev_ray_in),
      .o_ev_ray_in1    (ev_ray_in1),
      .o_ev_restored   (ev_restored),
      .o_ev_drop       (ev_drop),
      .o_ev_wrong_port (ev_wrong_port),
      .o_ev_nan        (ev_nan),
      .o_ev_in_stall   (ev_in_stall),
      .o_ev_in1_stall  (ev_in1_stall),
      .o_ev_move       (ev_move),
      .o_admit         (admit)
  );

  // Stimulus knobs
  int unsigned ray_pct[INPUTS];
  int unsigned wrong_pct;
  int unsigned restore_pct;
  int unsigned mark_pct;
  int unsigned store_pct;
  int unsigned kg_pct;
  int unsigned special_pct;
  int unsigned corner_pct;
  bit latency_check;
  bit latency_strict;
  int unsigned free_delay_min;
  int unsigned free_delay_max;
  bit free_hold;
  int unsigned free_budget;
  logic [N_CTX-1:0] free_keep;
  bit state_churn;
  bit quota_churn;
  bit port_churn;
  bit quota_check;
  bit grant_known;
  bit first_access_check;
  bit abort_on_restore_take;
  logic [N_CTX-1:0] ray_ctx_mask[INPUTS];
  logic [N_CTX-1:0] restore_ctx_mask;
  payload_t ray_script[INPUTS][$];
  mark_t mark_script[$];

  // Model state
  item_t in_q[INPUTS][$];
  item_t restore_q[$];
  item_t mark_q[$];
  item_t stage_q[$];
  ingest_head_e last_winner;
  int marker_seq;
  snap_t prev;
  held_t held_q[$];
  bit busy[N_SLOTS];
  int unsigned use_count[N_SLOTS];
  int taken_rays[N_CTX];
  int freed_rays[N_CTX];
  int unsigned seed_index;
  longint cycle;
  longint last_progress;
  bit rst_prev;
  logic [RAY_ID_W-1:0] next_ray_id;
  int streak[HEADS];
  logic [RAY_ID_W-1:0] aborted_record_id;
  bit aborted_record_armed;

  // Previous cycle, for the slot taken by an admission
  bit step_valid;
  logic [N_CTX-1:0] admit_prev;
  logic [COUNT_W-1:0] occupancy_prev[N_CTX];
  bit free_prev;
  logic [CTX_W-1:0] free_ctx_prev;

  // Counters
  int errors;
  int cnt_accepted[HEADS];
  int cnt_moved[HEADS];
  int cnt_admitted[RAY_HEADS];
  int cnt_dropped[RAY_HEADS];
  int cnt_wrong_port[INPUTS];
  int cnt_kg_rays;
  int cnt_kg_source[RAY_HEADS];
  int cnt_kg_nan;
  int cnt_kg_marks;
  int cnt_ev_ray_in;
  int cnt_ev_ray_in1;
  int cnt_ev_restored;
  int cnt_ev_nan;
  int cnt_ev_drop;
  int cnt_ev_wrong_port;
  int cnt_stall[INPUTS];
  int cnt_restore_stall;
  int cnt_passed_marker;
  int cnt_followed;
  int cnt_aborted_record;
  int cnt_wait_cycles[N_CTX];
  int max_streak[HEADS];
  int cnt_admit[N_CTX];
  int unsigned nan_lane_seen[N_LANES];
  logic [7:0] octant_seen;
  int cnt_latency_checked;
  int cnt_store_held;
  int cnt_kg_held;
  longint mark_latency_q[$];
  mark_cause_e mark_done_cause_q[$];

  // Rounding seen at the ports, FP16 build
  int cnt_rounded[HEADS];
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

  function automatic string head_name(int head);
    unique case (head)
      0: return "input 0";
      1: return "input 1";
      2: return "restore";
      default: return "marker";
    endcase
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
    int corner;
    int tie;
    sign = 1'($urandom);
    corner = $urandom_range(9);
    unique case (corner)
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
        tie = $urandom_range(4);
        unique case (tie)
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
    int kind;
    if (PAYLOAD_FP16 && $urandom_range(99) < corner_pct) begin
      return corner_float();
    end
    sign = 1'($urandom);
    if ($urandom_range(99) < special) begin
      kind = $urandom_range(5);
      unique case (kind)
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
      return CTX_W'($urandom_range(N_CTX - 1));
    end
    do begin
      ctx = CTX_W'($urandom_range(N_CTX - 1));
    end while (!mask[ctx]);
    return ctx;
  endfunction

  // Contexts that an input owns, or a context of the other input for a wrong-input ray
  function automatic logic [CTX_W-1:0] pick_input_ctx(int port);
    logic [N_CTX-1:0] owned;
    owned = port ? ctx_port : ~ctx_port;
    if (wrong_pct != 0 && $urandom_range(99) < wrong_pct && owned != '1) begin
      return pick_ctx(~owned);
    end
    return pick_ctx(ray_ctx_mask[port] & owned);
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

  function automatic void clear_counters();
    for (int head = 0; head < HEADS; head++) begin
      cnt_accepted[head] = 0;
      cnt_moved[head] = 0;
      streak[head] = 0;
      max_streak[head] = 0;
      cnt_rounded[head] = 0;
    end
    for (int head = 0; head < RAY_HEADS; head++) begin
      cnt_admitted[head] = 0;
      cnt_dropped[head] = 0;
      cnt_kg_source[head] = 0;
    end
    for (int port = 0; port < INPUTS; port++) begin
      cnt_wrong_port[port] = 0;
      cnt_stall[port] = 0;
    end
    for (int ctx = 0; ctx < N_CTX; ctx++) begin
      cnt_wait_cycles[ctx] = 0;
    end
    cnt_kg_rays = 0;
    cnt_kg_nan = 0;
    cnt_kg_marks = 0;
    cnt_ev_ray_in = 0;
    cnt_ev_ray_in1 = 0;
    cnt_ev_restored = 0;
    cnt_ev_nan = 0;
    cnt_ev_drop = 0;
    cnt_ev_wrong_port = 0;
    cnt_restore_stall = 0;
    cnt_passed_marker = 0;
    cnt_followed = 0;
    cnt_aborted_record = 0;
    mark_latency_q.delete();
    mark_done_cause_q.delete();
  endfunction

  function automatic void model_clear();
    for (int port = 0; port < INPUTS; port++) begin
      in_q[port].delete();
    end
    restore_q.delete();
    mark_q.delete();
    stage_q.delete();
    held_q.delete();
    last_winner = HEAD_MARK;
    prev.valid = 1'b0;
    for (int slot = 0; slot < N_SLOTS; slot++) begin
      busy[slot] = 1'b0;
      use_count[slot] = 0;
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
    aborted_record_armed = 1'b0;
    clear_counters();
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

  function automatic void count_rounding(payload_t payload, int source);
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
    cnt_rounded[source] += int'(changed);
  endfunction

  function automatic snap_t sample();
    snap_t now;
    now.valid = 1'b1;
    now.cycle = cycle;
    now.ray_valid = ray_valid;
    now.ray_ready = ray_ready;
    for (int port = 0; port < INPUTS; port++) begin
      now.ray_data[port] = ray_data[port];
    end
    now.restore_valid = restore_valid;
    now.restore_ready = restore_ready;
    now.restore_data = restore_data;
    now.mark_valid = mark_valid;
    now.mark_ready = mark_ready;
    now.mark_cause = mark_cause;
    now.mark_ctx = mark_ctx;
    for (int ctx = 0; ctx < N_CTX; ctx++) begin
      now.state[ctx] = ctx_state[ctx];
    end
    now.port = ctx_port;
    now.ev_ray_in = ev_ray_in;
    now.ev_ray_in1 = ev_ray_in1;
    now.ev_restored = ev_restored;
    now.ev_drop = ev_drop;
    now.ev_wrong_port = ev_wrong_port;
    now.ev_nan = ev_nan;
    now.admit = admit;
    now.ctx_wait = ctx_wait;
    now.ev_move = ev_move;
    // The output stage holds an item exactly when it offers the store or keygen
    now.room = !(store_valid || kg_valid) || (kg_valid && kg_ready);
    now.free_count = int'(free_count);
    return now;
  endfunction

  function automatic bit head_present(int head);
    if (head < INPUTS) return in_q[head].size() != 0;
    return restore_q.size() != 0;
  endfunction

  function automatic item_t head_item(int head);
    if (head < INPUTS) return in_q[head][0];
    return restore_q[0];
  endfunction

  function automatic bit follow_left();
    for (int port = 0; port < INPUTS; port++) begin
      foreach (in_q[port][i]) begin
        if (in_q[port][i].follow) return 1'b1;
      end
    end
    return restore_q.size() != 0 && restore_q[0].follow;
  endfunction

  // Decisions of one cycle, from its ports and the marker ready of the cycle after. The
  // marker is the one head that moves without an event, and its head reads empty the cycle
  // after it moves.
  function automatic void decide(snap_t s, logic mark_ready_next);
    bit present[RAY_HEADS];
    bit discard[RAY_HEADS];
    bit wrong[RAY_HEADS];
    bit known[HEADS];
    bit can_wait[N_CTX];
    bit marker_present;
    bit followed;
    int winner;

    marker_present = mark_q.size() != 0;
    followed = follow_left();
    for (int ctx = 0; ctx < N_CTX; ctx++) begin
      can_wait[ctx] = 1'b0;
    end
    for (int head = 0; head < RAY_HEADS; head++) begin
      present[head] = head_present(head);
      discard[head] = 1'b0;
      wrong[head] = 1'b0;
      known[head] = 1'b0;
      if (present[head]) begin
        logic [CTX_W-1:0] ctx;
        ctx = head_item(head).ctx;
        wrong[head] = (head < INPUTS) && (s.port[ctx] != 1'(head));
        discard[head] = !admits(s.state[ctx]) || wrong[head];
        known[head] = discard[head] || (grant_known && s.room && s.free_count > GRANT_MARGIN);
        if (!discard[head]) can_wait[ctx] = 1'b1;
      end
    end
    known[MARK] = marker_present && !followed && s.room;

    // Which head moved
    winner = -1;
    if (s.ev_ray_in && s.ev_drop) begin
      fail("admission and discard in one cycle");
    end
    if (s.ev_ray_in) begin
      int source;
      if (s.ev_ray_in1 && s.ev_restored) begin
        fail("admission from input 1 and from the restore head in one cycle");
      end
      source = s.ev_ray_in1 ? 1 : (s.ev_restored ? RESTORE : 0);
      if (!present[source]) begin
        fail($sformatf("admission from %s with no ray at its head", head_name(source)));
      end else if (discard[source]) begin
        fail($sformatf("%s admitted a ray of context %0d that it must discard", head_name(source),
                       head_item(source).ctx));
      end else begin
        winner = source;
      end
    end else begin
      if (s.ev_ray_in1 || s.ev_restored || s.ev_nan || s.admit != '0) begin
        fail("admission event or admit bit without an admission");
      end
      if (s.ev_drop) begin
        // Discards always can move, so the first one in round-robin order is the one
        for (int step = 1; step <= HEADS; step++) begin
          int head = (int'(last_winner) + step) % HEADS;
          if (head < RAY_HEADS && present[head] && discard[head]) begin
            winner = head;
            break;
          end
        end
        if (winner < 0) begin
          fail("discard event with no ray to discard at a head");
        end
      end
    end
    if (s.ev_wrong_port && !s.ev_drop) begin
      fail("wrong-input event without a discard");
    end
    if (marker_present && mark_ready_next) begin
      if (s.ev_ray_in || s.ev_drop) begin
        fail("marker and ray moved in one cycle");
      end else begin
        winner = MARK;
      end
    end

    // The move output names the same head
    if (s.ev_move != ((winner >= 0) ? N_INGEST_HEADS'(1) << winner : '0)) begin
      fail($sformatf("move output %b, but %s moved", s.ev_move,
                     (winner >= 0) ? head_name(winner) : "no head"));
    end

    // Round robin from the head after the last winner
    if (winner >= 0) begin
      for (int step = 1; step <= HEADS; step++) begin
        int head = (int'(last_winner) + step) % HEADS;
        if (head == winner) break;
        if (known[head]) begin
          fail($sformatf("%s could move and was passed over for %s", head_name(head),
                         head_name(winner)));
        end
      end
    end else begin
      for (int head = 0; head < HEADS; head++) begin
        if (known[head]) begin
          fail($sformatf("%s could move and nothing moved", head_name(head)));
        end
      end
    end
    for (int head = 0; head < HEADS; head++) begin
      if (known[head] && head != winner) begin
        streak[head]++;
        if (streak[head] > max_streak[head]) max_streak[head] = streak[head];
        if (streak[head] >= FAIR_BOUND) begin
          fail($sformatf("%s could move for %0d cycles and did not", head_name(head), streak[head]));
        end
      end else begin
        streak[head] = 0;
      end
    end

    // Waits: only for a ray that waits at a head, never in the cycle its context takes a slot,
    // and never for output room alone
    for (int ctx = 0; ctx < N_CTX; ctx++) begin
      if (s.ctx_wait[ctx] && !can_wait[ctx]) begin
        fail($sformatf("wait of context %0d with no admitted ray of it at a head", ctx));
      end
      if (s.ctx_wait[ctx] && grant_known && s.free_count > GRANT_MARGIN) begin
        fail($sformatf("wait of context %0d with its grant and free slots", ctx));
      end
      cnt_wait_cycles[ctx] += int'(s.ctx_wait[ctx]);
    end

    // The move
    if (winner == MARK) begin
      item_t item;
      item = mark_q.pop_front();
      if (followed) begin
        fail($sformatf("marker (cause %s, context %0d) moved ahead of an entry it follows",
                       item.cause.name(), item.ctx));
      end
      if (!s.room) begin
        fail("marker moved with no room in the output stage");
      end
      item.moved = s.cycle;
      stage_q.push_back(item);
      cnt_moved[MARK]++;
    end else if (winner >= 0) begin
      item_t item;
      if (winner < INPUTS) item = in_q[winner].pop_front();
      else item = restore_q.pop_front();
      item.moved = s.cycle;
      cnt_moved[winner]++;
      if (item.follow) cnt_followed++;
      if (item.behind_marker >= 0 && mark_q.size() != 0 && mark_q[0].behind_marker == item.behind_marker) begin
        cnt_passed_marker++;
      end
      if (s.ev_ray_in) begin
        if (!s.room) begin
          fail("ray admitted with no room in the output stage");
        end
        if (s.free_count == 0) begin
          fail("ray admitted with no free slot");
        end
        if (s.ev_nan != ray_has_nan(item.payload)) begin
          fail("NaN event disagrees with the ray");
        end
        if (s.admit != (N_CTX'(1) << item.ctx)) begin
          fail($sformatf("admit %b for a ray of context %0d", s.admit, item.ctx));
        end
        if (s.ctx_wait[item.ctx]) begin
          fail($sformatf("context %0d waits in the cycle it takes a slot", item.ctx));
        end
        cnt_admitted[winner]++;
        stage_q.push_back(item);
      end else begin
        if (s.ev_wrong_port != wrong[winner]) begin
          fail($sformatf("wrong-input event %0b for a discard at %s, expected %0b", s.ev_wrong_port,
                         head_name(winner), wrong[winner]));
        end
        cnt_dropped[winner]++;
        if (wrong[winner]) cnt_wrong_port[winner]++;
        if (winner == RESTORE && aborted_record_armed
            && item.payload.user.ray_id == aborted_record_id) begin
          cnt_aborted_record++;
        end
      end
      if (winner == RESTORE && aborted_record_armed
          && item.payload.user.ray_id == aborted_record_id) begin
        aborted_record_armed = 1'b0;
      end
    end
    if (winner >= 0) begin
      last_winner = ingest_head_e'(winner);
    end
    cnt_ev_ray_in += int'(s.ev_ray_in);
    cnt_ev_ray_in1 += int'(s.ev_ray_in1);
    cnt_ev_restored += int'(s.ev_restored);
    cnt_ev_nan += int'(s.ev_nan);
    cnt_ev_drop += int'(s.ev_drop);
    cnt_ev_wrong_port += int'(s.ev_wrong_port);

    // A marker loaded in this cycle follows the entries that stay, of every context for a
    // FLUSH and of its own for an ABORT or SAVE
    if (s.mark_valid && s.mark_ready) begin
      item_t item;
      if (mark_q.size() != 0) begin
        fail("marker taken while the marker head is full");
      end
      for (int port = 0; port < INPUTS; port++) begin
        foreach (in_q[port][i]) begin
          if (s.mark_cause == MARK_FLUSH || in_q[port][i].ctx == s.mark_ctx) begin
            in_q[port][i].follow = 1'b1;
          end
        end
      end
      foreach (restore_q[i]) begin
        if (s.mark_cause == MARK_FLUSH || restore_q[i].ctx == s.mark_ctx) begin
          restore_q[i].follow = 1'b1;
        end
      end
      item = '{marker: 1'b1, source: MARK, cause: s.mark_cause, ctx: s.mark_ctx, payload: '0,
               follow: 1'b0, accepted: s.cycle, moved: -1, behind_marker: marker_seq, written: 1'b0,
               slot: '0, write_cycle: -1};
      marker_seq++;
      mark_q.push_back(item);
      cnt_accepted[MARK]++;
    end

    // Rays taken in this cycle get no bit
    for (int port = 0; port < INPUTS; port++) begin
      if (s.ray_valid[port] && s.ray_ready[port]) begin
        item_t item;
        item = '{marker: 1'b0, source: port, cause: MARK_FLUSH, ctx: s.ray_data[port].user.ctx,
                 payload: s.ray_data[port], follow: 1'b0, accepted: s.cycle, moved: -1,
                 behind_marker: (mark_q.size() != 0) ? mark_q[0].behind_marker : -1,
                 written: 1'b0, slot: '0, write_cycle: -1};
        in_q[port].push_back(item);
        cnt_accepted[port]++;
        if (in_q[port].size() > BUFFER_DEPTH) begin
          fail($sformatf("input %0d took a ray with %0d in its buffer", port, BUFFER_DEPTH));
        end
      end
    end
    if (s.restore_valid && s.restore_ready) begin
      item_t item;
      item = '{marker: 1'b0, source: RESTORE, cause: MARK_FLUSH, ctx: s.restore_data.user.ctx,
               payload: s.restore_data, follow: 1'b0, accepted: s.cycle, moved: -1,
               behind_marker: (mark_q.size() != 0) ? mark_q[0].behind_marker : -1,
               written: 1'b0, slot: '0, write_cycle: -1};
      if (restore_q.size() != 0) begin
        fail("record taken while the restore head is full");
      end
      restore_q.push_back(item);
      cnt_accepted[RESTORE]++;
    end
  endfunction

  // Store writes and keygen items, in the order the heads moved
  function automatic void check_stage();
    if ((store_valid || kg_valid) && stage_q.size() == 0) begin
      fail("output stage offers an item that no head moved");
      return;
    end
    if (store_valid && (stage_q[0].marker || stage_q[0].written)) begin
      fail("store write offered for a marker or a second time");
    end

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
      if (store_data != store_image(stage_q[0].payload)) begin
        fail($sformatf("store data of ray %0h from %s differs from the ray accepted",
                       stage_q[0].payload.user.ray_id, head_name(stage_q[0].source)));
      end
      busy[store_slot] = 1'b1;
      use_count[store_slot]++;
      stage_q[0].written = 1'b1;
      stage_q[0].slot = store_slot;
      stage_q[0].write_cycle = cycle;
    end

    if (kg_valid && !stage_q[0].marker && !stage_q[0].written) begin
      fail("keygen item offered ahead of its store write");
    end
    if (kg_valid && kg_ready) begin
      item_t item;
      item = stage_q.pop_front();
      last_progress = cycle;
      if (latency_check && cycle != item.moved + 1) begin
        fail($sformatf("%s item moved in cycle %0d reached keygen in %0d", head_name(item.source),
                       item.moved, cycle));
      end
      if (latency_strict && cycle != item.accepted + 2) begin
        fail($sformatf("%s item accepted in cycle %0d reached keygen in %0d",
                       head_name(item.source), item.accepted, cycle));
      end
      cnt_latency_checked += int'(latency_check || latency_strict);
      if (kg_data.marker != item.marker) begin
        fail($sformatf("keygen item with marker %0b where the %s item was expected", kg_data.marker,
                       head_name(item.source)));
      end else if (item.marker) begin
        if (kg_data.cause != item.cause || kg_data.ctx != item.ctx) begin
          fail($sformatf("marker %s of context %0d at keygen, expected %s of context %0d",
                         kg_data.cause.name(), kg_data.ctx, item.cause.name(), item.ctx));
        end
        mark_latency_q.push_back(cycle - item.accepted);
        mark_done_cause_q.push_back(item.cause);
        cnt_kg_marks++;
      end else begin
        payload_t payload;
        kg_in_t expected;
        payload = model_ray(item.payload);
        expected = expect_kg(payload, item.slot);
        if (kg_data.ctx != expected.ctx || kg_data.slot != expected.slot
            || kg_data.nan != expected.nan || kg_data.dir_x != expected.dir_x
            || kg_data.dir_y != expected.dir_y || kg_data.dir_z != expected.dir_z
            || kg_data.origin_x != expected.origin_x || kg_data.origin_y != expected.origin_y
            || kg_data.origin_z != expected.origin_z) begin
          fail($sformatf("keygen fields %p, expected %p", kg_data, expected));
        end
        count_rounding(item.payload, item.source);
        cnt_kg_rays++;
        cnt_kg_source[item.source]++;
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
        taken_rays[item.ctx]++;
        held_q.push_back('{slot: item.slot, ctx: item.ctx,
                         due: cycle + longint'($urandom_range(free_delay_min, free_delay_max))});
      end
    end
  endfunction

  // Monitor
  function automatic void monitor();

    if (prev.valid) begin
      decide(prev, mark_ready);
    end

    // Readies from the model's fill: two entries per input, one record, one marker
    for (int port = 0; port < INPUTS; port++) begin
      if (ray_ready[port] != (in_q[port].size() < BUFFER_DEPTH)) begin
        fail($sformatf("input %0d ready %0b with %0d rays in its buffer", port, ray_ready[port],
                       in_q[port].size()));
      end
    end
    if (restore_ready != (restore_q.size() == 0)) begin
      fail($sformatf("restore ready %0b with %0d records in its head", restore_ready,
                     restore_q.size()));
    end
    if (mark_ready != (mark_q.size() == 0)) begin
      fail($sformatf("marker ready %0b with %0d markers in its head", mark_ready, mark_q.size()));
    end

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

    if (ev_in_stall !== (ray_valid[0] && !ray_ready[0])) begin
      fail("input 0 stall event disagrees with the handshake");
    end
    if (ev_in1_stall !== (ray_valid[1] && !ray_ready[1])) begin
      fail("input 1 stall event disagrees with the handshake");
    end
    for (int port = 0; port < INPUTS; port++) begin
      cnt_stall[port] += int'(ray_valid[port] && !ray_ready[port]);
    end
    cnt_restore_stall += int'(restore_valid && !restore_ready);
    if (first_access_check && !rst_prev) begin
      for (int port = 0; port < INPUTS; port++) begin
        if (!(ray_valid[port] && ray_ready[port])) begin
          fail($sformatf("input %0d did not take its ray in the first cycle after reset", port));
        end
      end
    end

    check_occupancy();
    if (quota_check) begin
      check_quota();
    end
    if (free_valid) begin
      freed_rays[free_ctx]++;
    end

    check_stage();

    // Occupancy moves by last cycle's admission and free
    if (step_valid) begin
      for (int ctx = 0; ctx < N_CTX; ctx++) begin
        int step = int'(admit_prev[ctx]) - int'(free_prev && free_ctx_prev == CTX_W'(ctx));
        if (int'(occupancy[ctx]) != int'(occupancy_prev[ctx]) + step) begin
          fail($sformatf(
               "context %0d went from %0d to %0d slots with admission %b",
               ctx,
               occupancy_prev[ctx],
               occupancy[ctx],
               admit_prev
               ));
        end
        cnt_admit[ctx] += int'(admit_prev[ctx]);
      end
    end
    step_valid = 1'b1;
    admit_prev = admit;
    occupancy_prev = occupancy;
    free_prev = free_valid;
    free_ctx_prev = free_ctx;

    prev = sample();

    if (stage_q.size() == 0 && mark_q.size() == 0 && restore_q.size() == 0
        && in_q[0].size() == 0 && in_q[1].size() == 0) begin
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

    for (int port = 0; port < INPUTS; port++) begin
      if (!ray_valid[port] || ray_ready[port]) begin
        if (ray_script[port].size() != 0) begin
          ray_valid[port] <= 1'b1;
          ray_data[port]  <= ray_script[port].pop_front();
        end else if ($urandom_range(99) < ray_pct[port]) begin
          ray_valid[port] <= 1'b1;
          ray_data[port]  <= make_ray(pick_input_ctx(port));
        end else begin
          ray_valid[port] <= 1'b0;
        end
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

    // An abort decided in the cycle the restore head takes a record: the state shows from the
    // next cycle and the reader offers nothing more
    if (abort_on_restore_take && restore_valid && restore_ready) begin
      ctx_state[restore_data.user.ctx] <= CTX_ABORTING;
      restore_valid <= 1'b0;
      restore_pct = 0;
      abort_on_restore_take = 1'b0;
      aborted_record_id = restore_data.user.ray_id;
      aborted_record_armed = 1'b1;
    end

    if (!mark_valid || mark_ready) begin
      if (mark_script.size() != 0) begin
        mark_t next;
        next = mark_script.pop_front();
        mark_valid <= 1'b1;
        mark_cause <= next.cause;
        mark_ctx <= next.ctx;
      end else if ($urandom_range(99) < mark_pct) begin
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
      int scanned = 0;
      for (int i = 0; i < held_q.size() && scanned < FREE_SCAN; i++) begin
        if (free_keep[held_q[i].ctx]) continue;
        scanned++;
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
    if (port_churn && $urandom_range(63) == 0) begin
      ctx_port[$urandom_range(N_CTX-1)] <= 1'($urandom);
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
        if (ray_ready != '0 || restore_ready || mark_ready || store_valid || kg_valid
            || admit != '0) begin
          fail("ready, valid or admission output high in reset");
        end
      end
      if (ray_ready != '0) begin
        fail("ray input ready in reset");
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
    ray_pct = '{0, 0};
    wrong_pct = 0;
    restore_pct = 0;
    mark_pct = 0;
    store_pct = 100;
    kg_pct = 100;
    special_pct = 5;
    corner_pct = PAYLOAD_FP16 ? 20 : 0;
    latency_check = 1'b0;
    latency_strict = 1'b0;
    free_delay_min = 0;
    free_delay_max = 50;
    free_hold = 1'b0;
    free_budget = 0;
    free_keep = '0;
    state_churn = 1'b0;
    quota_churn = 1'b0;
    port_churn = 1'b0;
    quota_check = 1'b0;
    grant_known = 1'b0;
    first_access_check = 1'b0;
    abort_on_restore_take = 1'b0;
    ray_ctx_mask = '{'1, '1};
    restore_ctx_mask = '1;
    ctx_port = '0;
    for (int port = 0; port < INPUTS; port++) begin
      ray_script[port].delete();
    end
    mark_script.delete();
    for (int ctx = 0; ctx < N_CTX; ctx++) begin
      ctx_state[ctx] = CTX_ACTIVE;
      quota_min[ctx] = QUOTA_MIN_RESET;
      quota_max[ctx] = QUOTA_MAX_RESET;
    end
  endtask

  task automatic start_case();
    @(negedge clk);
    defaults();
    ray_valid = '0;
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

  task automatic expect_waiting(int ctx, string step);
    if (!ctx_wait[ctx]) begin
      fail($sformatf("%s: no wait of context %0d with its head ray refused", step, ctx));
    end
  endtask

  task automatic expect_wait_bits(logic [N_CTX-1:0] expected, string step);
    if (ctx_wait !== expected) begin
      fail($sformatf("%s: wait bits %b, expected %b", step, ctx_wait, expected));
    end
  endtask

  // Lets the held slots go and waits until the scripted rays are all presented
  task automatic release_script();
    int waited = 0;
    free_hold = 1'b0;
    while ((ray_script[0].size() != 0 || ray_script[1].size() != 0) && waited < DRAIN_LIMIT) begin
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
    ray_pct = '{0, 0};
    restore_pct = 0;
    mark_pct = 0;
    for (int port = 0; port < INPUTS; port++) begin
      ray_script[port].delete();
    end
    mark_script.delete();
    state_churn = 1'b0;
    quota_churn = 1'b0;
    port_churn = 1'b0;
    grant_known = 1'b0;
    free_hold = 1'b0;
    free_keep = '0;
    if (store_pct == 0) store_pct = 50;
    if (kg_pct == 0) kg_pct = 50;
    while (quiet < 8 && waited < DRAIN_LIMIT) begin
      @(negedge clk);
      waited++;
      if (stage_q.size() == 0 && mark_q.size() == 0 && restore_q.size() == 0
          && in_q[0].size() == 0 && in_q[1].size() == 0 && held_q.size() == 0
          && ray_valid == '0 && !restore_valid && !mark_valid && !store_valid && !kg_valid
          && !free_valid) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
    if (waited >= DRAIN_LIMIT) begin
      fail($sformatf(
           "drain timed out with %0d items in the output stage queue and %0d slots held",
           stage_q.size(),
           held_q.size()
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
    if (cnt_ev_ray_in != cnt_kg_rays || cnt_ev_ray_in1 != cnt_kg_source[1]
        || cnt_ev_restored != cnt_kg_source[RESTORE] || cnt_ev_nan != cnt_kg_nan) begin
      fail($sformatf(
           "events in %0d, in1 %0d, restored %0d, NaN %0d; rays %0d, %0d, %0d, %0d",
           cnt_ev_ray_in,
           cnt_ev_ray_in1,
           cnt_ev_restored,
           cnt_ev_nan,
           cnt_kg_rays,
           cnt_kg_source[1],
           cnt_kg_source[RESTORE],
           cnt_kg_nan
           ));
    end
    if (cnt_ev_drop != cnt_dropped.sum() || cnt_ev_wrong_port != cnt_wrong_port.sum()) begin
      fail($sformatf("%0d discard and %0d wrong-input events, model %0d and %0d", cnt_ev_drop,
                     cnt_ev_wrong_port, cnt_dropped.sum(), cnt_wrong_port.sum()));
    end
    for (int head = 0; head < HEADS; head++) begin
      if (cnt_accepted[head] != cnt_moved[head]) begin
        fail($sformatf("%s took %0d items and moved %0d", head_name(head), cnt_accepted[head],
                       cnt_moved[head]));
      end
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

  `include "tb_ath_ingest_cases.svh"

  // The first edge samples the unit's random start state, so its assertions skip that edge.
  // The scope is ignored by Verilator, which turns every assertion off and on again.
  initial begin
    $assertoff(0, u_dut);
    @(posedge clk);
    #0.5 $asserton(0, u_dut);
  end

  initial begin
    int unsigned seed;
    string only;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    cases_passed = 0;
    cases_failed = 0;
    next_ray_id = '0;
    marker_seq = 0;
    octant_seen = '0;
    cnt_latency_checked = 0;
    cnt_store_held = 0;
    cnt_kg_held = 0;
    cnt_lane_to_infinity = 0;
    cnt_lane_to_zero = 0;
    cnt_lane_subnormal = 0;
    cnt_lane_tie = 0;
    cnt_lane_quieted = 0;
    prev.valid = 1'b0;
    // Reset counts as held before time 0, so the first edge is not checked for quiet outputs
    rst_prev = 1'b1;
    rst_n = 1'b0;
    defaults();
    ray_valid = '0;
    restore_valid = 1'b0;
    mark_valid = 1'b0;
    mark_cause = MARK_FLUSH;
    mark_ctx = '0;
    free_valid = 1'b0;
    free_slot = '0;
    free_ctx = '0;
    store_ready = 1'b0;
    kg_ready = 1'b0;
    ray_data = '{'0, '0};
    restore_data = '0;
    for (int index = 0; index < N_LANES; index++) begin
      nan_lane_seen[index] = 0;
    end
    if (!$value$plusargs("case=%s", only)) only = "";
    run_cases(only);

    $display("ath_ingest: %0d passed, %0d failed", cases_passed, cases_failed);
    if (cases_failed != 0) begin
      $fatal(1, "ath_ingest unit test failed");
    end
    $finish;
  end

endmodule
