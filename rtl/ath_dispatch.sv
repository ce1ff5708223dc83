// Packetizer from the pass-2 stream and the bypass FIFO to the packet and save outputs. A ray's
// fate and TDEST are fixed in the cycle it is taken, and it waits in a one-entry hold stage until
// the next ray of its source decides its TLAST. It then goes down the payload read pipe, where its
// slot is freed, into a beat buffer that feeds both outputs in order.
module ath_dispatch
  import ath_pkg::*;
#(
    parameter bit PAYLOAD_FP16 = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,
    // pass-2 stream and bypass FIFO
    input logic i_sort_valid,
    output logic o_sort_ready,
    input sort_elem_t i_sort_data,
    input logic i_byp_valid,
    output logic o_byp_ready,
    input byp_elem_t i_byp_data,
    // configuration and state
    input ctx_state_e i_ctx_state[N_CTX],
    input logic [N_CTX-1:0] i_ctx_port,
    input logic [4:0] i_prefix_len,
    // payload read
    output logic o_store_rd_valid,
    output slot_t o_store_rd_slot,
    input logic i_store_rd_valid,
    input logic [store_width(PAYLOAD_FP16)-1:0] i_store_rd_data,
    // slot frees
    output logic o_free_valid,
    output slot_t o_free_slot,
    output logic [CTX_W-1:0] o_free_ctx,
    // packet output
    output logic o_pkt_valid,
    input logic i_pkt_ready,
    output payload_t o_pkt_data,
    output logic o_pkt_last,
    output logic o_pkt_dest,
    // save diversion
    output logic o_save_valid,
    input logic i_save_ready,
    output payload_t o_save_data,
    // status and events
    output logic [N_CTX-1:0] o_ctx_busy,
    output logic o_ev_ray_out,
    output logic o_ev_packet,
    output logic o_ev_full_packet,
    output logic o_ev_drop,
    output logic o_ev_out_stall
);

  // Sorted rays that must go between two bypass packets while a batch streams
  localparam int unsigned BYPASS_SHARE = 48;
  localparam int unsigned SHARE_W = $clog2(BYPASS_SHARE + 1);
  localparam int unsigned PKT_COUNT_W = $clog2(PACKET_MAX + 1);

  // A read-type ray holds a credit from the cycle it leaves the hold stage until its beat is taken:
  // one cycle in the read request register, the store latency, and one in the beat buffer.
  localparam int unsigned BEAT_DEPTH = STORE_RD_LAT + 2;
  localparam int unsigned CREDIT_W = $clog2(BEAT_DEPTH + 1);

  // Float fields
  localparam int unsigned MANT_W = 23;

  typedef enum logic [1:0] {
    FATE_OUT  = 2'd0,
    FATE_SAVE = 2'd1,
    FATE_DROP = 2'd2
  } fate_e;

  typedef struct packed {
    fate_e fate;
    logic dest;
    sort_elem_t elem;
  } sort_in_t;

  typedef struct packed {
    fate_e fate;
    logic dest;
    byp_elem_t elem;
  } byp_in_t;

  typedef struct packed {
    logic bypass;
    logic batch_last;
    logic [CTX_W-1:0] ctx;
    logic [OCTANT_W-1:0] octant;
    logic [MORTON_W-1:0] morton;
    slot_t slot;
    fate_e fate;
    logic dest;
  } hold_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [OCTANT_W-1:0] octant;
    slot_t slot;
    fate_e fate;
    logic dest;
    logic last;
    logic full;
  } ray_t;

  typedef struct packed {
    logic divert;
    logic last;
    logic full;
    logic dest;
    logic nan;
    logic [OCTANT_W-1:0] octant;
    logic [CTX_W-1:0] ctx;
    payload_t payload;
  } beat_t;

  function automatic fate_e fate_of(ctx_state_e state);
    unique case (state)
      CTX_ACTIVE: return FATE_OUT;
      CTX_SAVING: return FATE_SAVE;
      default: return FATE_DROP;
    endcase
  endfunction

  function automatic logic has_nan(logic [TDATA_W-1:0] data);
    logic nan;
    nan = 1'b0;
    for (int lane = 0; lane < N_LANES; lane++) begin
      nan |= (data[lane*FLOAT_W+MANT_W+:FLOAT_EXP_W] == '1) && (data[lane*FLOAT_W+:MANT_W] != '0);
    end
    return nan;
  endfunction

  // Input slices, fate and TDEST sampled on entry
  sort_in_t sort_in;
  sort_in_t sort_head;
  logic sort_head_valid;
  logic sort_slice_ready;
  byp_in_t byp_in;
  byp_in_t byp_head;
  logic byp_head_valid;
  logic byp_slice_ready;
  logic take_sort;
  logic take_byp;

  assign sort_in.fate = fate_of(i_ctx_state[i_sort_data.pair.key.ctx]);
  assign sort_in.dest = i_ctx_port[i_sort_data.pair.key.ctx];
  assign sort_in.elem = i_sort_data;
  assign byp_in.fate  = fate_of(i_ctx_state[i_byp_data.ctx]);
  assign byp_in.dest  = i_ctx_port[i_byp_data.ctx];
  assign byp_in.elem  = i_byp_data;

  ath_reg_slice #(
      .WIDTH($bits(sort_in_t))
  ) u_sort_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_sort_valid),
      .o_ready(sort_slice_ready),
      .i_data (sort_in),
      .o_valid(sort_head_valid),
      .i_ready(take_sort),
      .o_data (sort_head)
  );

  ath_reg_slice #(
      .WIDTH($bits(byp_in_t))
  ) u_byp_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_byp_valid),
      .o_ready(byp_slice_ready),
      .i_data (byp_in),
      .o_valid(byp_head_valid),
      .i_ready(take_byp),
      .o_data (byp_head)
  );

  // The slice's skid flag is clear in reset, so ready is gated to stay low there
  assign o_sort_ready = sort_slice_ready && i_rst_n;
  assign o_byp_ready  = byp_slice_ready && i_rst_n;

  // Hold stage
  logic hold_valid_r;
  hold_t hold_r;
  hold_t hold_nxt;
  logic [PKT_COUNT_W-1:0] pkt_count_r;
  logic [PKT_COUNT_W-1:0] pkt_count_nxt;
  logic [MORTON_W-1:0] pkt_morton_r;
  logic [MORTON_W-1:0] pkt_morton_nxt;
  logic sort_open_r;
  logic sort_open_nxt;
  logic [SHARE_W-1:0] share_r;
  logic [SHARE_W-1:0] share_nxt;
  logic [SHARE_W-1:0] share_base;

  logic [MORTON_W-1:0] prefix_mask;
  logic hold_out;
  logic hold_read;
  logic sort_open;
  logic bypass_start_ok;
  logic sort_break;
  logic byp_break;
  logic can_leave;
  logic hold_last;
  logic run_end;
  logic pick_sort;
  logic pick_byp;
  logic credit_ok;
  logic leave;
  logic hold_free;
  logic same_packet;

  // Top prefix bits of the Morton code
  always_comb begin
    for (int bit_index = 0; bit_index < MORTON_W; bit_index++) begin
      prefix_mask[bit_index] = ((MORTON_W - bit_index) <= int'(i_prefix_len));
    end
  end

  assign hold_out = (hold_r.fate == FATE_OUT);
  assign hold_read = (hold_r.fate != FATE_DROP);
  assign sort_open = sort_open_r || sort_head_valid;
  assign bypass_start_ok = byp_head_valid && (!sort_open || (share_r == SHARE_W'(BYPASS_SHARE)));

  assign sort_break = (sort_head.elem.pair.key.ctx != hold_r.ctx)
      || (sort_head.elem.pair.key.octant != hold_r.octant)
      || (pkt_count_r == PKT_COUNT_W'(PACKET_MAX))
      || (((sort_head.elem.pair.key.morton ^ pkt_morton_r) & prefix_mask) != '0);
  assign byp_break = (byp_head.elem.ctx != hold_r.ctx) || (byp_head.elem.octant != hold_r.octant)
      || (pkt_count_r == PKT_COUNT_W'(PACKET_MAX));

  // Packet decision and source pick. A bypass packet may only follow a sorted ray that breaks on
  // its own key, batch end or fate, never on the next ray's fate alone, so every fate that decides
  // a TLAST belongs to the ray taken in the same cycle. A bypass ray that is not output ends the
  // bypass run before it is taken, because it counts for the share as a packet of its own.
  always_comb begin
    can_leave = 1'b0;
    hold_last = 1'b1;
    run_end   = 1'b0;
    pick_sort = 1'b0;
    pick_byp  = 1'b0;
    if (!hold_valid_r) begin
      pick_byp  = bypass_start_ok;
      pick_sort = !bypass_start_ok && sort_head_valid;
    end else if (!hold_r.bypass) begin
      if (hold_r.batch_last || !hold_out) begin
        can_leave = 1'b1;
        pick_byp  = bypass_start_ok;
      end else begin
        can_leave = sort_head_valid;
        hold_last = sort_break || (sort_head.fate != FATE_OUT);
        pick_byp  = sort_break && bypass_start_ok;
      end
      pick_sort = !pick_byp && sort_head_valid;
    end else begin
      can_leave = 1'b1;
      if (hold_out && byp_head_valid) begin
        run_end   = byp_break || (byp_head.fate != FATE_OUT);
        hold_last = run_end;
      end else begin
        run_end = 1'b1;
      end
      if (!run_end) begin
        pick_byp = 1'b1;
      end else begin
        pick_sort = sort_head_valid;
        pick_byp  = !sort_open && byp_head_valid;
      end
    end
  end

  // Beat buffer credits
  logic [CREDIT_W-1:0] credit_r;
  logic [CREDIT_W-1:0] credit_nxt;
  logic beat_valid;
  beat_t beat_head;
  logic beat_pop;

  assign beat_pop = beat_valid && (beat_head.divert ? i_save_ready : i_pkt_ready);
  assign credit_ok = (credit_r != CREDIT_W'(BEAT_DEPTH)) || beat_pop;

  assign leave = hold_valid_r && can_leave && (!hold_read || credit_ok);
  assign hold_free = !hold_valid_r || leave;
  assign take_sort = hold_free && pick_sort;
  assign take_byp = hold_free && pick_byp;
  assign same_packet = leave && hold_out && !hold_last;

  always_comb begin
    hold_nxt = hold_r;
    if (take_byp) begin
      hold_nxt.bypass = 1'b1;
      hold_nxt.batch_last = 1'b0;
      hold_nxt.ctx = byp_head.elem.ctx;
      hold_nxt.octant = byp_head.elem.octant;
      hold_nxt.morton = '0;
      hold_nxt.slot = byp_head.elem.slot;
      hold_nxt.fate = byp_head.fate;
      hold_nxt.dest = byp_head.dest;
    end else if (take_sort) begin
      hold_nxt.bypass = 1'b0;
      hold_nxt.batch_last = sort_head.elem.batch_last;
      hold_nxt.ctx = sort_head.elem.pair.key.ctx;
      hold_nxt.octant = sort_head.elem.pair.key.octant;
      hold_nxt.morton = sort_head.elem.pair.key.morton;
      hold_nxt.slot = sort_head.elem.pair.slot;
      hold_nxt.fate = sort_head.fate;
      hold_nxt.dest = sort_head.dest;
    end
  end

  always_comb begin
    pkt_count_nxt  = pkt_count_r;
    pkt_morton_nxt = pkt_morton_r;
    if (take_sort || take_byp) begin
      if (same_packet) begin
        pkt_count_nxt = pkt_count_r + 1'b1;
      end else begin
        pkt_count_nxt  = PKT_COUNT_W'(1);
        pkt_morton_nxt = hold_nxt.morton;
      end
    end
  end

  // Bypass share count
  always_comb begin
    share_base = (leave && hold_r.bypass && run_end) ? '0 : share_r;
    share_nxt  = share_base;
    if (take_sort && (share_base != SHARE_W'(BYPASS_SHARE))) begin
      share_nxt = share_base + 1'b1;
    end
  end

  assign sort_open_nxt = take_sort ? !sort_head.elem.batch_last : sort_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
      sort_open_r  <= 1'b0;
      share_r      <= '0;
      pkt_count_r  <= '0;
    end else begin
      hold_valid_r <= take_sort || take_byp || (hold_valid_r && !leave);
      sort_open_r  <= sort_open_nxt;
      share_r      <= share_nxt;
      pkt_count_r  <= pkt_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    hold_r <= hold_nxt;
    pkt_morton_r <= pkt_morton_nxt;
  end

  // Read pipe, one stage per cycle of store latency
  logic pipe_valid_r[STORE_RD_LAT+1];
  ray_t pipe_r[STORE_RD_LAT+1];
  ray_t ray_leave;
  ray_t ray_done;
  logic done_valid;
  logic done_read;

  always_comb begin
    ray_leave.ctx = hold_r.ctx;
    ray_leave.octant = hold_r.octant;
    ray_leave.slot = hold_r.slot;
    ray_leave.fate = hold_r.fate;
    ray_leave.dest = hold_r.dest;
    ray_leave.last = hold_out && hold_last;
    ray_leave.full = hold_out && hold_last && (pkt_count_r == PKT_COUNT_W'(PACKET_MAX));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage <= STORE_RD_LAT; stage++) begin
        pipe_valid_r[stage] <= 1'b0;
      end
    end else begin
      pipe_valid_r[0] <= leave;
      for (int stage = 1; stage <= STORE_RD_LAT; stage++) begin
        pipe_valid_r[stage] <= pipe_valid_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    pipe_r[0] <= ray_leave;
    for (int stage = 1; stage <= STORE_RD_LAT; stage++) begin
      pipe_r[stage] <= pipe_r[stage-1];
    end
  end

  assign o_store_rd_valid = pipe_valid_r[0] && (pipe_r[0].fate != FATE_DROP);
  assign o_store_rd_slot = pipe_r[0].slot;

  // Drops travel the pipe without a read, so frees stay in take order and one per cycle
  assign ray_done = pipe_r[STORE_RD_LAT];
  assign done_valid = pipe_valid_r[STORE_RD_LAT];
  assign done_read = done_valid && (ray_done.fate != FATE_DROP);

  assign o_free_valid = done_valid;
  assign o_free_slot = ray_done.slot;
  assign o_free_ctx = ray_done.ctx;
  assign o_ev_drop = done_valid && (ray_done.fate == FATE_DROP);

  // Beat buffer
  beat_t beat_in;
  logic beat_push_ready;
  logic [CREDIT_W-1:0] beat_count;
  payload_t rd_payload;

  // The FP16 build widens the read data on its way into the buffer. The NaN flag is found on the
  // widened payload as in the FP32 build, one OR tree behind the widening.
  if (PAYLOAD_FP16) begin : g_half
    half_payload_t rd_half;

    assign rd_half = half_payload_t'(i_store_rd_data);
    assign rd_payload.user = rd_half.user;
    for (genvar index = 0; index < N_LANES; index++) begin : g_widen
      ath_fp16_widen u_widen (
          .i_value(half_t'(rd_half.data[index*HALF_W+:HALF_W])),
          .o_value(rd_payload.data[index*FLOAT_W+:FLOAT_W])
      );
    end
  end else begin : g_single
    assign rd_payload = i_store_rd_data;
  end

  always_comb begin
    beat_in.divert = (ray_done.fate == FATE_SAVE);
    beat_in.last = ray_done.last;
    beat_in.full = ray_done.full;
    beat_in.dest = ray_done.dest;
    beat_in.nan = has_nan(rd_payload.data);
    beat_in.octant = ray_done.octant;
    beat_in.ctx = ray_done.ctx;
    beat_in.payload = rd_payload;
  end

  ath_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(BEAT_DEPTH)
  ) u_beat_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(done_read),
      .o_push_ready(beat_push_ready),
      .i_push_data (beat_in),
      .o_pop_valid (beat_valid),
      .i_pop_ready (beat_pop),
      .o_pop_data  (beat_head),
      .o_count     (beat_count)
  );

  always_comb begin
    credit_nxt = credit_r;
    if ((leave && hold_read) && !beat_pop) begin
      credit_nxt = credit_r + 1'b1;
    end else if (!(leave && hold_read) && beat_pop) begin
      credit_nxt = credit_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= '0;
    end else begin
      credit_r <= credit_nxt;
    end
  end

  // Outputs
  always_comb begin
    o_pkt_data = beat_head.payload;
    o_pkt_data.user.flags[FLAG_NAN] = beat_head.nan;
    o_pkt_data.user.flags[FLAG_OCTANT_LSB+:OCTANT_W] = beat_head.octant;
  end

  assign o_pkt_valid  = i_rst_n && beat_valid && !beat_head.divert;
  // TLAST is gated so that it is known in reset, when the buffer's storage is not
  assign o_pkt_last   = o_pkt_valid && beat_head.last;
  assign o_pkt_dest   = beat_head.dest;
  assign o_save_valid = beat_valid && beat_head.divert;
  assign o_save_data  = beat_head.payload;

  // Rays freed but not yet gone
  logic [CREDIT_W-1:0] busy_count_r[N_CTX];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int ctx = 0; ctx < N_CTX; ctx++) begin
        busy_count_r[ctx] <= '0;
      end
    end else begin
      for (int ctx = 0; ctx < N_CTX; ctx++) begin
        busy_count_r[ctx] <= busy_count_r[ctx]
            + CREDIT_W'(done_read && (ray_done.ctx == CTX_W'(ctx)))
            - CREDIT_W'(beat_pop && (beat_head.ctx == CTX_W'(ctx)));
      end
    end
  end

  always_comb begin
    for (int ctx = 0; ctx < N_CTX; ctx++) begin
      o_ctx_busy[ctx] = (busy_count_r[ctx] != '0);
    end
  end

  // Events
  logic pkt_take;
  logic ev_ray_out_r;
  logic ev_packet_r;
  logic ev_full_packet_r;
  logic ev_out_stall_r;

  assign pkt_take = o_pkt_valid && i_pkt_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_ray_out_r     <= 1'b0;
      ev_packet_r      <= 1'b0;
      ev_full_packet_r <= 1'b0;
      ev_out_stall_r   <= 1'b0;
    end else begin
      ev_ray_out_r     <= pkt_take;
      ev_packet_r      <= pkt_take && beat_head.last;
      ev_full_packet_r <= pkt_take && beat_head.last && beat_head.full;
      ev_out_stall_r   <= o_pkt_valid && !i_pkt_ready;
    end
  end

  assign o_ev_ray_out = ev_ray_out_r;
  assign o_ev_packet = ev_packet_r;
  assign o_ev_full_packet = ev_full_packet_r;
  assign o_ev_out_stall = ev_out_stall_r;

`ifndef SYNTHESIS
  // Sampled, so that every simulator disables the same attempts around a one-cycle reset
  // verilog_format: off
  let in_reset = !$sampled(i_rst_n);
  // verilog_format: on

  // Packet shape at the output
  logic [PKT_COUNT_W-1:0] out_beats_r;
  logic [CTX_W-1:0] out_ctx_r;
  logic [OCTANT_W-1:0] out_octant_r;
  logic out_dest_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_beats_r <= '0;
    end else if (pkt_take) begin
      out_beats_r <= o_pkt_last ? '0 : out_beats_r + 1'b1;
    end
    if (pkt_take && (out_beats_r == '0)) begin
      out_ctx_r <= beat_head.ctx;
      out_octant_r <= beat_head.octant;
      out_dest_r <= beat_head.dest;
    end
  end

  a_pkt_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_pkt_valid && !i_pkt_ready |=> o_pkt_valid && $stable(
      o_pkt_data
  ) && $stable(
      o_pkt_last
  ) && $stable(
      o_pkt_dest
  ));
  a_save_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_save_valid && !i_save_ready |=> o_save_valid && $stable(
      o_save_data
  ));
  a_pkt_max_beats :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_pkt_valid |-> out_beats_r < PKT_COUNT_W'(PACKET_MAX));
  a_pkt_same_key :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_pkt_valid && (out_beats_r != '0)
      |-> (beat_head.ctx == out_ctx_r) && (beat_head.octant == out_octant_r));
  a_pkt_same_dest :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_pkt_valid && (out_beats_r != '0) |-> o_pkt_dest == out_dest_r);
  a_rd_data_expected :
  assert property (@(posedge i_clk) disable iff (in_reset) i_store_rd_valid == done_read);
  a_free_one :
  assert property (@(posedge i_clk) disable iff (in_reset) $onehot0(
      {done_read, o_ev_drop}
  ) && (o_free_valid == (done_read || o_ev_drop)));
  a_beat_room :
  assert property (@(posedge i_clk) disable iff (in_reset) done_read |-> beat_push_ready);
  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (in_reset)
      (credit_r <= CREDIT_W'(BEAT_DEPTH)) && (beat_count <= credit_r));
  a_take_one_source :
  assert property (@(posedge i_clk) disable iff (in_reset) !(take_sort && take_byp));
  a_hold_knows_next :
  assert property (@(posedge i_clk) disable iff (in_reset)
      leave && hold_out && !hold_r.bypass && !hold_r.batch_last |-> sort_head_valid);
  a_byp_run_finishes :
  assert property (@(posedge i_clk) disable iff (in_reset)
      same_packet |-> (hold_r.bypass ? take_byp : take_sort));

  // Store word of the build
  if ($bits(i_store_rd_data) != (PAYLOAD_FP16 ? HALF_PAYLOAD_W : PAYLOAD_W)
      || $bits(i_store_rd_data) != (PAYLOAD_FP16 ? $bits(half_payload_t) : $bits(payload_t)))
  begin : g_width_error
    $error("store read port of %0d bits in a build of %0d", $bits(i_store_rd_data),
           PAYLOAD_FP16 ? HALF_PAYLOAD_W : PAYLOAD_W);
  end

  // Widening is exact, so rounding a widened lane gives back the stored one. NaN lanes are left
  // out because rounding quiets a signalling NaN.
  if (PAYLOAD_FP16) begin : g_half_checks
    logic [N_LANES-1:0] lane_exact;

    for (genvar index = 0; index < N_LANES; index++) begin : g_lane
      half_t stored;
      half_t rounded;

      assign stored = half_t'(g_half.rd_half.data[index*HALF_W+:HALF_W]);
      ath_fp16_round u_round (
          .i_value(float_t'(rd_payload.data[index*FLOAT_W+:FLOAT_W])),
          .o_value(rounded)
      );
      assign lane_exact[index] = (rounded == stored)
          || ((stored.exponent == '1) && (stored.mantissa != '0));
    end

    a_widen_exact :
    assert property (@(posedge i_clk) disable iff (in_reset) done_read |-> &lane_exact);
  end
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pkt_valid && !o_pkt_last);
`endif

endmodule
