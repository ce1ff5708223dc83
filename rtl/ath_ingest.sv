// Ray stream slave and the only writer of payload slots. Stream rays, restored rays and close
// markers take turns into a two-entry input buffer, so the input readies never see a ready
// from further down. At the head of the buffer a ray of a context that does not admit is
// discarded, and any other ray waits in order for its context's quota and a free slot. It then
// moves to one output stage that writes the payload to the store and offers keygen the key
// fields no earlier than the cycle in which the store takes the write. In the FP16 build the
// eight floats are rounded to binary16 on the way into the output stage, which keeps the halves,
// and keygen gets them widened back to singles after it.
module ath_ingest
  import ath_pkg::*;
#(
    parameter bit PAYLOAD_FP16 = 1'b0
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // ray stream
    input  logic                      i_ray_valid,
    output logic                      o_ray_ready,
    input  payload_t                  i_ray_data,
    // restored rays
    input  logic                      i_restore_valid,
    output logic                      o_restore_ready,
    input  payload_t                  i_restore_data,
    // close markers
    input  logic                      i_mark_valid,
    output logic                      o_mark_ready,
    input  mark_cause_e               i_mark_cause,
    input  logic        [  CTX_W-1:0] i_mark_ctx,
    // context state and quotas
    input  ctx_state_e                i_ctx_state     [N_CTX],
    input  logic        [COUNT_W-1:0] i_quota_min     [N_CTX],
    input  logic        [COUNT_W-1:0] i_quota_max     [N_CTX],
    // slot frees
    input  logic                      i_free_valid,
    input  slot_t                     i_free_slot,
    input  logic        [  CTX_W-1:0] i_free_ctx,
    // payload write
    output logic                      o_store_wr_valid,
    input  logic                      i_store_wr_ready,
    output slot_t                     o_store_wr_slot,
    output logic [store_width(PAYLOAD_FP16)-1:0] o_store_wr_data,
    // key fields
    output logic                      o_kg_valid,
    input  logic                      i_kg_ready,
    output kg_in_t                    o_kg_data,
    // status
    output logic        [COUNT_W-1:0] o_free_count,
    output logic        [COUNT_W-1:0] o_occupancy     [N_CTX],
    output logic                      o_alloc_wait,
    // events
    output logic                      o_ev_ray_in,
    output logic                      o_ev_restored,
    output logic                      o_ev_drop,
    output logic                      o_ev_nan,
    output logic                      o_ev_in_stall,
    output logic        [  N_CTX-1:0] o_admit
);

  localparam int unsigned FLOAT_EXP_LSB = 23;
  localparam int unsigned FLOAT_FRAC_W = 23;
  localparam int unsigned FLOAT_SIGN = FLOAT_W - 1;

  // Keygen reads the origin and direction, lanes 0 to 5
  localparam int unsigned KEY_LANES = LANE_DIR_Z + 1;

  typedef struct packed {
    logic marker;
    logic restored;
    mark_cause_e cause;
    payload_t payload;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  typedef enum logic [1:0] {
    SRC_STREAM  = 2'd0,
    SRC_RESTORE = 2'd1,
    SRC_MARK    = 2'd2
  } source_e;

  function automatic logic admits(ctx_state_e state);
    return (state == CTX_ACTIVE) || (state == CTX_SAVING);
  endfunction

  function automatic logic [FLOAT_W-1:0] lane(logic [TDATA_W-1:0] data, int unsigned index);
    return data[index*FLOAT_W+:FLOAT_W];
  endfunction

  // Sign bit left out, a NaN of either sign counts
  function automatic logic is_nan(logic [FLOAT_SIGN-1:0] magnitude);
    return (magnitude[FLOAT_EXP_LSB+:FLOAT_EXP_W] == '1) && (magnitude[FLOAT_FRAC_W-1:0] != '0);
  endfunction

  // Arbiter
  source_e last_src_r;
  logic buffer_ready;
  logic room;
  logic ray_turn;
  logic restore_turn;
  logic mark_turn;
  logic ray_take;
  logic restore_take;
  logic mark_take;
  logic push;
  entry_t push_entry;

  // Head of the input buffer
  logic head_valid;
  logic [ENTRY_W-1:0] head_bits;
  entry_t head;
  logic [CTX_W-1:0] head_ctx;
  logic head_ray;
  logic head_admit;
  logic head_drop;
  logic head_nan;
  logic slot_ok;
  logic alloc;
  logic s1_load;
  logic head_pop;

  // Quota and free list
  logic [N_CTX-1:0] grant;
  logic fl_valid;
  slot_t fl_slot;

  // Output stage
  logic s1_valid_r;
  logic s1_written_r;
  logic s1_marker_r;
  mark_cause_e s1_cause_r;
  logic s1_nan_r;
  slot_t s1_slot_r;
  // Declared outside g_single so that the FP32 netlist keeps the name s1_payload_r. The FP16
  // build keeps its payload in g_half and leaves this register unread, so synthesis removes it
  // and lint is told so here.
  /* verilator lint_off UNUSEDSIGNAL */
  payload_t s1_payload_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic s1_room;
  logic store_take;
  logic kg_take;

  // The source after the last winner goes first
  always_comb begin
    unique case (last_src_r)
      SRC_STREAM: begin
        restore_turn = 1'b1;
        mark_turn = !i_restore_valid;
        ray_turn = !i_restore_valid && !i_mark_valid;
      end
      SRC_RESTORE: begin
        mark_turn = 1'b1;
        ray_turn = !i_mark_valid;
        restore_turn = !i_mark_valid && !i_ray_valid;
      end
      default: begin
        ray_turn = 1'b1;
        restore_turn = !i_ray_valid;
        mark_turn = !i_ray_valid && !i_restore_valid;
      end
    endcase
  end

  assign room = i_rst_n && buffer_ready;
  assign o_ray_ready = room && ray_turn;
  assign o_restore_ready = room && restore_turn;
  assign o_mark_ready = room && mark_turn;

  assign ray_take = i_ray_valid && o_ray_ready;
  assign restore_take = i_restore_valid && o_restore_ready;
  assign mark_take = i_mark_valid && o_mark_ready;

  assign push = ray_take || restore_take || mark_take;

  always_comb begin
    push_entry = '0;
    if (mark_take) begin
      push_entry.marker = 1'b1;
      push_entry.cause = i_mark_cause;
      push_entry.payload.user.ctx = i_mark_ctx;
    end else if (restore_take) begin
      push_entry.restored = 1'b1;
      push_entry.payload  = i_restore_data;
    end else begin
      push_entry.payload = i_ray_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_src_r <= SRC_MARK;
    end else if (ray_take) begin
      last_src_r <= SRC_STREAM;
    end else if (restore_take) begin
      last_src_r <= SRC_RESTORE;
    end else if (mark_take) begin
      last_src_r <= SRC_MARK;
    end
  end

  // Input buffer
  ath_reg_slice #(
      .WIDTH(ENTRY_W)
  ) u_buffer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(push),
      .o_ready(buffer_ready),
      .i_data (push_entry),
      .o_valid(head_valid),
      .i_ready(head_pop),
      .o_data (head_bits)
  );

  // Slot grant
  // Rounding keeps every NaN a NaN and makes none, so in the FP16 build the NaN flag is taken
  // from the unrounded head, beside the rounding rather than behind it.
  always_comb begin
    head = entry_t'(head_bits);
    head_ctx = head.payload.user.ctx;
    head_ray = head_valid && !head.marker;
    head_nan = 1'b0;
    for (int index = 0; index < N_LANES; index++) begin
      head_nan = head_nan || is_nan(lane(head.payload.data, index) [FLOAT_SIGN-1:0]);
    end
  end

  // Context check
  // The state is looked at again in every cycle that a ray waits, so an abort or a disable
  // discards a ray that has no slot yet.
  assign head_admit = admits(i_ctx_state[head_ctx]);
  assign head_drop = head_ray && !head_admit;

  assign slot_ok = grant[head_ctx] && fl_valid;
  assign s1_room = !s1_valid_r || kg_take;
  assign alloc = head_ray && head_admit && slot_ok && s1_room;
  assign s1_load = alloc || (head_valid && head.marker && s1_room);
  assign head_pop = head_drop || s1_load;
  assign o_alloc_wait = head_ray && head_admit && !slot_ok;

  ath_ingest_quota u_quota (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ctx_state (i_ctx_state),
      .i_quota_min (i_quota_min),
      .i_quota_max (i_quota_max),
      .i_free_count(o_free_count),
      .i_alloc     (alloc),
      .i_alloc_ctx (head_ctx),
      .i_free      (i_free_valid),
      .i_free_ctx  (i_free_ctx),
      .o_grant     (grant),
      .o_occupancy (o_occupancy)
  );

  ath_freelist u_freelist (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_free_valid (i_free_valid),
      .i_free_slot  (i_free_slot),
      .o_alloc_valid(fl_valid),
      .i_alloc_ready(alloc),
      .o_alloc_slot (fl_slot),
      .o_count      (o_free_count)
  );

  // Output stage
  // Keygen may take the item in the cycle the store takes the write, never earlier, because
  // dispatch can read the slot a few cycles after keygen.
  assign o_store_wr_valid = s1_valid_r && !s1_marker_r && !s1_written_r;
  assign o_kg_valid = s1_valid_r && (s1_marker_r || s1_written_r || i_store_wr_ready);
  assign store_take = o_store_wr_valid && i_store_wr_ready;
  assign kg_take = o_kg_valid && i_kg_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r   <= 1'b0;
      s1_written_r <= 1'b0;
      s1_marker_r  <= 1'b0;
    end else if (s1_load) begin
      s1_valid_r   <= 1'b1;
      s1_written_r <= 1'b0;
      s1_marker_r  <= head.marker;
    end else if (kg_take) begin
      s1_valid_r <= 1'b0;
    end else if (store_take) begin
      s1_written_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_load) begin
      s1_cause_r <= head.cause;
      s1_nan_r <= head_nan;
      s1_slot_r <= fl_slot;
      s1_payload_r <= head.payload;
    end
  end

  assign o_store_wr_slot = s1_slot_r;

  // Payload and key fields
  // The FP16 stage keeps the halves and widens the six key floats behind it, so the rounding
  // is the only logic between the head and the stage. The widening then shares a cycle with
  // keygen's first stage.
  if (PAYLOAD_FP16) begin : g_half
    half_payload_t head_half;
    half_payload_t s1_half_r;
    logic [FLOAT_W-1:0] key_float[KEY_LANES];

    assign head_half.user = head.payload.user;
    for (genvar index = 0; index < N_LANES; index++) begin : g_round
      ath_fp16_round u_round (
          .i_value(float_t'(lane(head.payload.data, index))),
          .o_value(head_half.data[index*HALF_W+:HALF_W])
      );
    end

    always_ff @(posedge i_clk) begin
      if (s1_load) begin
        s1_half_r <= head_half;
      end
    end

    assign o_store_wr_data = s1_half_r;

    for (genvar index = 0; index < KEY_LANES; index++) begin : g_widen
      ath_fp16_widen u_widen (
          .i_value(half_t'(s1_half_r.data[index*HALF_W+:HALF_W])),
          .o_value(key_float[index])
      );
    end

    always_comb begin
      o_kg_data = '0;
      o_kg_data.marker = s1_marker_r;
      o_kg_data.cause = s1_cause_r;
      o_kg_data.ctx = s1_half_r.user.ctx;
      o_kg_data.slot = s1_slot_r;
      o_kg_data.nan = s1_nan_r;
      o_kg_data.dir_x = key_float[LANE_DIR_X];
      o_kg_data.dir_y = key_float[LANE_DIR_Y];
      o_kg_data.dir_z = key_float[LANE_DIR_Z];
      o_kg_data.origin_x = key_float[LANE_ORIGIN_X];
      o_kg_data.origin_y = key_float[LANE_ORIGIN_Y];
      o_kg_data.origin_z = key_float[LANE_ORIGIN_Z];
    end
  end else begin : g_single
    assign o_store_wr_data = s1_payload_r;

    always_comb begin
      o_kg_data = '0;
      o_kg_data.marker = s1_marker_r;
      o_kg_data.cause = s1_cause_r;
      o_kg_data.ctx = s1_payload_r.user.ctx;
      o_kg_data.slot = s1_slot_r;
      o_kg_data.nan = s1_nan_r;
      o_kg_data.dir_x = lane(s1_payload_r.data, LANE_DIR_X);
      o_kg_data.dir_y = lane(s1_payload_r.data, LANE_DIR_Y);
      o_kg_data.dir_z = lane(s1_payload_r.data, LANE_DIR_Z);
      o_kg_data.origin_x = lane(s1_payload_r.data, LANE_ORIGIN_X);
      o_kg_data.origin_y = lane(s1_payload_r.data, LANE_ORIGIN_Y);
      o_kg_data.origin_z = lane(s1_payload_r.data, LANE_ORIGIN_Z);
    end
  end

  // Events
  assign o_ev_ray_in = alloc;
  assign o_ev_restored = alloc && head.restored;
  assign o_ev_nan = alloc && head_nan;
  assign o_ev_drop = head_drop;
  assign o_ev_in_stall = i_rst_n && i_ray_valid && !o_ray_ready;

  // Admission per context, so a save never completes in the cycle one of its rays takes a slot
  always_comb begin
    o_admit = '0;
    o_admit[head_ctx] = alloc;
  end

`ifndef SYNTHESIS

  logic [N_SLOTS-1:0] sim_busy_r;
  int sim_occ_sum;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sim_busy_r <= '0;
    end else begin
      if (i_free_valid) begin
        sim_busy_r[i_free_slot] <= 1'b0;
      end
      if (alloc) begin
        sim_busy_r[fl_slot] <= 1'b1;
      end
    end
  end

  always_comb begin
    sim_occ_sum = 0;
    for (int ctx = 0; ctx < N_CTX; ctx++) begin
      sim_occ_sum += int'(o_occupancy[ctx]);
    end
  end

  a_conservation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sim_occ_sum + int'(o_free_count) == N_SLOTS);
  a_alloc_of_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> !sim_busy_r[fl_slot]);
  a_free_of_busy_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free_valid |-> sim_busy_r[i_free_slot]);
  a_no_alloc_and_free_same_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(alloc && i_free_valid && (fl_slot == i_free_slot)));
  a_store_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_store_wr_valid && !i_store_wr_ready |=>
      o_store_wr_valid && $stable(
      o_store_wr_slot
  ) && $stable(
      o_store_wr_data
  ));
  a_kg_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_kg_valid && !i_kg_ready |=> o_kg_valid && $stable(
      o_kg_data
  ));
  a_kg_after_store :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      kg_take && !s1_marker_r |-> s1_written_r || store_take);
  a_ray_in_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ray_valid && !o_ray_ready |=> i_ray_valid && $stable(
      i_ray_data
  ));
  // The reader withdraws a record on offer when its restore is stopped, but never changes it
  a_restore_in_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_restore_valid && !o_restore_ready |=> !i_restore_valid || $stable(
      i_restore_data
  ));
  a_mark_in_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mark_valid && !o_mark_ready |=> i_mark_valid && $stable(
      {i_mark_cause, i_mark_ctx}
  ));
  a_one_take_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {ray_take, restore_take, mark_take}
  ));
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n && $past(
      !i_rst_n
  ) |-> !o_ray_ready && !o_restore_ready && !o_mark_ready && !o_store_wr_valid && !o_kg_valid);

  // Store word of the build
  if ($bits(o_store_wr_data) != (PAYLOAD_FP16 ? 154 : 282)
      || $bits(o_store_wr_data) != (PAYLOAD_FP16 ? $bits(half_payload_t) : $bits(payload_t)))
  begin : g_width_error
    $error("store write port of %0d bits in a build of %0d", $bits(o_store_wr_data),
           PAYLOAD_FP16 ? 154 : 282);
  end

  if (PAYLOAD_FP16) begin : g_half_checks
    logic [N_LANES-1:0] head_sign;
    logic [N_LANES-1:0] half_sign;
    logic [N_LANES-1:0] half_nan;
    logic [KEY_LANES-1:0] stored_sign;
    logic [KEY_LANES-1:0] key_sign;

    always_comb begin
      for (int index = 0; index < N_LANES; index++) begin
        half_t value;
        value = half_t'(g_half.head_half.data[index*HALF_W+:HALF_W]);
        head_sign[index] = head.payload.data[index*FLOAT_W+FLOAT_SIGN];
        half_sign[index] = value.sign;
        half_nan[index] = (value.exponent == '1) && (value.mantissa != '0);
      end
      for (int index = 0; index < KEY_LANES; index++) begin
        stored_sign[index] = g_half.s1_half_r.data[index*HALF_W+HALF_W-1];
        key_sign[index] = g_half.key_float[index][FLOAT_SIGN];
      end
    end

    a_round_keeps_sign :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) head_ray |-> half_sign == head_sign);
    a_round_keeps_nan :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) head_ray |-> head_nan == (|half_nan));
    a_widen_keeps_sign :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_valid_r |-> key_sign == stored_sign);
  end

`endif

endmodule
