// Ray input side and the only writer of payload slots. Each ray input has its own two-entry
// buffer, restored rays wait in a one-record head and close markers in a one-marker head, and
// an arbiter moves one of the four heads per cycle. A ray that its context does not admit on
// that input is discarded, an admitted ray takes a slot and passes one output stage that writes
// the store and feeds keygen, and a marker moves once the entries it follows have moved. In the
// FP16 build every ray is rounded to binary16 before it enters a buffer or the restore head.
module ath_ingest
  import ath_pkg::*;
#(
    parameter bit PAYLOAD_FP16 = 1'b0
) (
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    // ray input 0
    input  logic                                        i_ray_valid,
    output logic                                        o_ray_ready,
    input  payload_t                                    i_ray_data,
    // ray input 1
    input  logic                                        i_ray1_valid,
    output logic                                        o_ray1_ready,
    input  payload_t                                    i_ray1_data,
    // restored rays
    input  logic                                        i_restore_valid,
    output logic                                        o_restore_ready,
    input  payload_t                                    i_restore_data,
    // close markers
    input  logic                                        i_mark_valid,
    output logic                                        o_mark_ready,
    input  mark_cause_e                                 i_mark_cause,
    input  logic        [                    CTX_W-1:0] i_mark_ctx,
    // context state, owner and quotas
    input  ctx_state_e                                  i_ctx_state     [N_CTX],
    input  logic        [                    N_CTX-1:0] i_ctx_port,
    input  logic        [                  COUNT_W-1:0] i_quota_min     [N_CTX],
    input  logic        [                  COUNT_W-1:0] i_quota_max     [N_CTX],
    // slot frees
    input  logic                                        i_free_valid,
    input  slot_t                                       i_free_slot,
    input  logic        [                    CTX_W-1:0] i_free_ctx,
    // payload write
    output logic                                        o_store_wr_valid,
    input  logic                                        i_store_wr_ready,
    output slot_t                                       o_store_wr_slot,
    output logic        [store_width(PAYLOAD_FP16)-1:0] o_store_wr_data,
    // key fields
    output logic                                        o_kg_valid,
    input  logic                                        i_kg_ready,
    output kg_in_t                                      o_kg_data,
    // status
    output logic        [                  COUNT_W-1:0] o_free_count,
    output logic        [                  COUNT_W-1:0] o_occupancy     [N_CTX],
    output logic        [                    N_CTX-1:0] o_ctx_wait,
    // events
    output logic                                        o_ev_ray_in,
    output logic                                        o_ev_ray_in1,
    output logic                                        o_ev_restored,
    output logic                                        o_ev_drop,
    output logic                                        o_ev_wrong_port,
    output logic                                        o_ev_nan,
    output logic                                        o_ev_in_stall,
    output logic                                        o_ev_in1_stall,
    output logic        [           N_INGEST_HEADS-1:0] o_ev_move,
    output logic        [                    N_CTX-1:0] o_admit
);

  // Entry: the NaN flag above the ray as the build stores it
  localparam int unsigned STORE_W = store_width(PAYLOAD_FP16);
  localparam int unsigned ENTRY_W = STORE_W + 1;
  localparam int unsigned NAN_BIT = STORE_W;
  localparam int unsigned CTX_LSB = STORE_W - TUSER_W + TUSER_CTX_LSB;

  localparam int unsigned BUFFER_DEPTH = 2;
  localparam int unsigned HEAD = 0;
  localparam int unsigned SECOND = 1;
  localparam int unsigned RAY_HEADS = N_RAY_INPUTS + 1;
  localparam int unsigned ENTRIES = RAY_HEADS + N_RAY_INPUTS;
  localparam int unsigned RESTORE = int'(HEAD_RESTORE);

  // Keygen reads the origin and direction, lanes 0 to 5
  localparam int unsigned KEY_LANES = LANE_DIR_Z + 1;

  typedef logic [ENTRY_W-1:0] entry_t;

  function automatic logic admits(ctx_state_e state);
    return (state == CTX_ACTIVE) || (state == CTX_SAVING);
  endfunction

  // Ray inputs
  logic [N_RAY_INPUTS-1:0] ray_valid;
  logic [N_RAY_INPUTS-1:0] ray_ready;
  payload_t ray_data[N_RAY_INPUTS];
  logic [BUFFER_DEPTH-1:0] buffer_valid[N_RAY_INPUTS];
  logic [CTX_W-1:0] buffer_ctx[N_RAY_INPUTS][BUFFER_DEPTH];
  logic [BUFFER_DEPTH-1:0] buffer_follow[N_RAY_INPUTS];
  logic [BUFFER_DEPTH-1:0] buffer_follow_set[N_RAY_INPUTS];
  entry_t buffer_head[N_RAY_INPUTS];

  // Restore head
  entry_t restore_entry;
  logic restore_valid;
  logic [CTX_W-1:0] restore_ctx;
  logic restore_follow;
  entry_t restore_head;

  // Arbiter
  logic [ENTRIES-1:0] entry_valid;
  logic [CTX_W-1:0] entry_ctx[ENTRIES];
  logic [ENTRIES-1:0] entry_follow;
  logic [ENTRIES-1:0] follow_set;
  entry_t head_entry[RAY_HEADS];
  logic [N_CTX-1:0] ctx_admits;
  logic [N_INGEST_HEADS-1:0] move;
  logic alloc;
  logic drop;
  logic wrong_port;
  logic [CTX_W-1:0] move_ctx;
  mark_cause_e mark_cause;
  logic [CTX_W-1:0] mark_ctx;
  entry_t move_entry;

  // Quota and free list
  logic [N_CTX-1:0] grant;
  logic fl_valid;
  slot_t fl_slot;

  // Output stage
  logic s1_valid_r;
  logic s1_written_r;
  logic s1_marker_r;
  mark_cause_e s1_cause_r;
  logic [CTX_W-1:0] s1_ctx_r;
  logic s1_nan_r;
  slot_t s1_slot_r;
  logic [STORE_W-1:0] s1_ray_r;
  logic [FLOAT_W-1:0] key_float[KEY_LANES];
  logic s1_load;
  logic s1_room;
  logic store_take;
  logic kg_take;

  // Input buffers
  assign ray_valid = {i_ray1_valid, i_ray_valid};
  assign ray_data[0] = i_ray_data;
  assign ray_data[1] = i_ray1_data;
  assign o_ray_ready = ray_ready[0];
  assign o_ray1_ready = ray_ready[1];

  for (genvar port = 0; port < N_RAY_INPUTS; port++) begin : g_input
    entry_t ray_entry;

    ath_ingest_entry #(
        .PAYLOAD_FP16(PAYLOAD_FP16)
    ) u_entry (
        .i_payload(ray_data[port]),
        .o_entry  (ray_entry)
    );

    ath_ingest_buffer #(
        .WIDTH  (ENTRY_W),
        .CTX_LSB(CTX_LSB)
    ) u_buffer (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_valid     (ray_valid[port]),
        .o_ready     (ray_ready[port]),
        .i_data      (ray_entry),
        .o_valid     (buffer_valid[port]),
        .o_ctx       (buffer_ctx[port]),
        .o_follow    (buffer_follow[port]),
        .o_head_data (buffer_head[port]),
        .i_pop       (move[port]),
        .i_follow_set(buffer_follow_set[port])
    );
  end

  // Restore head
  ath_ingest_entry #(
      .PAYLOAD_FP16(PAYLOAD_FP16)
  ) u_restore_entry (
      .i_payload(i_restore_data),
      .o_entry  (restore_entry)
  );

  ath_ingest_restore #(
      .WIDTH  (ENTRY_W),
      .CTX_LSB(CTX_LSB)
  ) u_restore (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (i_restore_valid),
      .o_ready     (o_restore_ready),
      .i_data      (restore_entry),
      .o_valid     (restore_valid),
      .o_ctx       (restore_ctx),
      .o_follow    (restore_follow),
      .o_data      (restore_head),
      .i_pop       (move[HEAD_RESTORE]),
      .i_follow_set(follow_set[RESTORE])
  );

  // Entries as the arbiter sees them
  always_comb begin
    for (int port = 0; port < N_RAY_INPUTS; port++) begin
      entry_valid[port] = buffer_valid[port][HEAD];
      entry_ctx[port] = buffer_ctx[port][HEAD];
      entry_follow[port] = buffer_follow[port][HEAD];
      entry_valid[RAY_HEADS+port] = buffer_valid[port][SECOND];
      entry_ctx[RAY_HEADS+port] = buffer_ctx[port][SECOND];
      entry_follow[RAY_HEADS+port] = buffer_follow[port][SECOND];
      buffer_follow_set[port][HEAD] = follow_set[port];
      buffer_follow_set[port][SECOND] = follow_set[RAY_HEADS+port];
      head_entry[port] = buffer_head[port];
    end
    entry_valid[RESTORE] = restore_valid;
    entry_ctx[RESTORE] = restore_ctx;
    entry_follow[RESTORE] = restore_follow;
    head_entry[RESTORE] = restore_head;
  end

  always_comb begin
    for (int ctx = 0; ctx < N_CTX; ctx++) begin
      ctx_admits[ctx] = admits(i_ctx_state[ctx]);
    end
  end

  // Arbiter
  ath_ingest_arbiter u_arbiter (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_entry_valid (entry_valid),
      .i_entry_ctx   (entry_ctx),
      .i_entry_follow(entry_follow),
      .o_follow_set  (follow_set),
      .i_mark_valid  (i_mark_valid),
      .o_mark_ready  (o_mark_ready),
      .i_mark_cause  (i_mark_cause),
      .i_mark_ctx    (i_mark_ctx),
      .o_mark_cause  (mark_cause),
      .o_mark_ctx    (mark_ctx),
      .i_ctx_admits  (ctx_admits),
      .i_ctx_port    (i_ctx_port),
      .i_grant       (grant),
      .i_slot_valid  (fl_valid),
      .i_room        (s1_room),
      .o_move        (move),
      .o_admit       (alloc),
      .o_drop        (drop),
      .o_wrong_port  (wrong_port),
      .o_move_ctx    (move_ctx),
      .o_ctx_wait    (o_ctx_wait)
  );

  // The select is one-hot, so the payload mux is an AND-OR
  always_comb begin
    move_entry = '0;
    for (int head = 0; head < RAY_HEADS; head++) begin
      move_entry = move_entry | (move[head] ? head_entry[head] : '0);
    end
  end

  ath_ingest_quota u_quota (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ctx_state (i_ctx_state),
      .i_quota_min (i_quota_min),
      .i_quota_max (i_quota_max),
      .i_free_count(o_free_count),
      .i_alloc     (alloc),
      .i_alloc_ctx (move_ctx),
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
  assign s1_room = !s1_valid_r || kg_take;
  assign s1_load = alloc || move[HEAD_MARK];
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
      s1_marker_r  <= move[HEAD_MARK];
    end else if (kg_take) begin
      s1_valid_r <= 1'b0;
    end else if (store_take) begin
      s1_written_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_load) begin
      s1_cause_r <= move[HEAD_MARK] ? mark_cause : MARK_FLUSH;
      s1_ctx_r   <= move[HEAD_MARK] ? mark_ctx : move_ctx;
      s1_nan_r   <= move_entry[NAN_BIT];
      s1_slot_r  <= fl_slot;
      s1_ray_r   <= move_entry[STORE_W-1:0];
    end
  end

  assign o_store_wr_slot = s1_slot_r;
  assign o_store_wr_data = s1_ray_r;

  // Key fields
  // The FP16 stage keeps the halves and widens the six key floats behind it, so the widening
  // shares a cycle with keygen's first stage
  if (PAYLOAD_FP16) begin : g_half
    for (genvar index = 0; index < KEY_LANES; index++) begin : g_widen
      ath_fp16_widen u_widen (
          .i_value(half_t'(s1_ray_r[index*HALF_W+:HALF_W])),
          .o_value(key_float[index])
      );
    end
  end else begin : g_single
    for (genvar index = 0; index < KEY_LANES; index++) begin : g_lane
      assign key_float[index] = s1_ray_r[index*FLOAT_W+:FLOAT_W];
    end
  end

  always_comb begin
    o_kg_data = '0;
    o_kg_data.marker = s1_marker_r;
    o_kg_data.cause = s1_cause_r;
    o_kg_data.ctx = s1_ctx_r;
    o_kg_data.slot = s1_slot_r;
    o_kg_data.nan = s1_nan_r;
    o_kg_data.dir_x = key_float[LANE_DIR_X];
    o_kg_data.dir_y = key_float[LANE_DIR_Y];
    o_kg_data.dir_z = key_float[LANE_DIR_Z];
    o_kg_data.origin_x = key_float[LANE_ORIGIN_X];
    o_kg_data.origin_y = key_float[LANE_ORIGIN_Y];
    o_kg_data.origin_z = key_float[LANE_ORIGIN_Z];
  end

  // Events
  assign o_ev_ray_in = alloc;
  assign o_ev_ray_in1 = alloc && move[HEAD_RAY1];
  assign o_ev_restored = alloc && move[HEAD_RESTORE];
  assign o_ev_nan = alloc && move_entry[NAN_BIT];
  assign o_ev_drop = drop;
  assign o_ev_wrong_port = wrong_port;
  assign o_ev_in_stall = i_rst_n && i_ray_valid && !o_ray_ready;
  assign o_ev_in1_stall = i_rst_n && i_ray1_valid && !o_ray1_ready;
  assign o_ev_move = move;

  // Admission per context, so a save never completes in the cycle one of its rays takes a slot
  always_comb begin
    o_admit = '0;
    o_admit[move_ctx] = alloc;
  end

`ifndef SYNTHESIS
  // Sampled, so that every simulator disables the same attempts around a one-cycle reset
  // verilog_format: off
  let in_reset = !$sampled(i_rst_n);
  // verilog_format: on


  logic [N_SLOTS-1:0] sim_busy_r;
  int sim_occ_sum;
  int sim_rays_r;
  int sim_entries;
  int sim_takes;
  int sim_ray_moves;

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

  // Rays held in the buffers and the restore head, against those taken less those moved
  always_comb begin
    sim_entries = 0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      sim_entries += int'(entry_valid[entry]);
    end
    sim_takes = int'(i_ray_valid && o_ray_ready) + int'(i_ray1_valid && o_ray1_ready)
        + int'(i_restore_valid && o_restore_ready);
    sim_ray_moves = int'(alloc) + int'(drop);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sim_rays_r <= 0;
    end else begin
      sim_rays_r <= sim_rays_r + sim_takes - sim_ray_moves;
    end
  end

  a_conservation :
  assert property (@(posedge i_clk) disable iff (in_reset)
      sim_occ_sum + int'(o_free_count) == N_SLOTS);
  a_alloc_of_free_slot :
  assert property (@(posedge i_clk) disable iff (in_reset) alloc |-> !sim_busy_r[fl_slot]);
  a_free_of_busy_slot :
  assert property (@(posedge i_clk) disable iff (in_reset) i_free_valid |-> sim_busy_r[i_free_slot]);
  a_no_alloc_and_free_same_slot :
  assert property (@(posedge i_clk) disable iff (in_reset)
      !(alloc && i_free_valid && (fl_slot == i_free_slot)));
  a_no_ray_lost_or_duplicated :
  assert property (@(posedge i_clk) disable iff (in_reset) sim_entries == sim_rays_r);
  a_one_move_per_cycle :
  assert property (@(posedge i_clk) disable iff (in_reset) $onehot0(
      {o_ev_ray_in, o_ev_drop, move[HEAD_MARK]}
  ));
  a_marker_after_followed :
  assert property (@(posedge i_clk) disable iff (in_reset) move[HEAD_MARK] |-> entry_follow == '0);
  a_store_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_store_wr_valid && !i_store_wr_ready |=>
      o_store_wr_valid && $stable(
      o_store_wr_slot
  ) && $stable(
      o_store_wr_data
  ));
  a_kg_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_kg_valid && !i_kg_ready |=> o_kg_valid && $stable(
      o_kg_data
  ));
  a_kg_after_store :
  assert property (@(posedge i_clk) disable iff (in_reset)
      kg_take && !s1_marker_r |-> s1_written_r || store_take);
  // The reader withdraws a record on offer when its restore is stopped, but never changes it
  a_restore_in_held :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_restore_valid && !o_restore_ready |=> !i_restore_valid || $stable(
      i_restore_data
  ));
  a_tready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_ray_ready && !o_ray1_ready);
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n && $past(
      !i_rst_n
  ) |-> !o_restore_ready && !o_mark_ready && !o_store_wr_valid && !o_kg_valid && !o_ev_ray_in &&
      !o_ev_drop);

  // Store word of the build
  if ($bits(
          o_store_wr_data
      ) != (PAYLOAD_FP16 ? HALF_PAYLOAD_W : PAYLOAD_W) || $bits(
          o_store_wr_data
      ) != (PAYLOAD_FP16 ? $bits(
          half_payload_t
      ) : $bits(
          payload_t
      ))) begin : g_width_error
    $error(
        "store write port of %0d bits in a build of %0d",
        $bits(
            o_store_wr_data
        ),
        PAYLOAD_FP16 ? HALF_PAYLOAD_W : PAYLOAD_W
    );
  end

  if (PAYLOAD_FP16) begin : g_half_checks
    logic [KEY_LANES-1:0] stored_sign;
    logic [KEY_LANES-1:0] key_sign;

    always_comb begin
      for (int index = 0; index < KEY_LANES; index++) begin
        stored_sign[index] = s1_ray_r[index*HALF_W+HALF_W-1];
        key_sign[index] = key_float[index][FLOAT_W-1];
      end
    end

    a_widen_keeps_sign :
    assert property (@(posedge i_clk) disable iff (in_reset) s1_valid_r |-> key_sign == stored_sign);
  end

`endif

endmodule
