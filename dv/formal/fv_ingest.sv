// Formal harness of the ingest heads: arbitration, close-marker order and conservation
// SLOT_ONLY is for a cover task. Every context admits, holds its grant and owns the input its
// rays come on, and the output has room, so only the free list's slot decides whether a ray
// can move.
module fv_ingest
  import ath_pkg::*;
#(
    parameter  int unsigned CONTEXTS  = N_CTX,
    parameter  int unsigned DATA_W    = 2,
    parameter  bit          SLOT_ONLY = 1'b0,
    localparam int unsigned CONTEXT_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1,
    localparam int unsigned ENTRY_W   = DATA_W + 1 + CTX_W,
    localparam int unsigned HEADS     = N_INGEST_HEADS
) (
    input logic                            i_clk,
    input logic [N_RAY_INPUTS-1:0]         i_ray_valid,
    input logic [N_RAY_INPUTS-1:0][ENTRY_W-1:0] i_ray_data,
    input logic                            i_restore_valid,
    input logic [ENTRY_W-1:0]              i_restore_data,
    input logic                            i_mark_valid,
    input logic [1:0]                      i_mark_cause,
    input logic [CONTEXT_W-1:0]            i_mark_ctx,
    input logic [CONTEXTS-1:0]             i_ctx_admits,
    input logic [CONTEXTS-1:0]             i_ctx_port,
    input logic [CONTEXTS-1:0]             i_grant,
    input logic                            i_slot_valid,
    input logic                            i_room
);

  localparam int unsigned RAY_HEADS = N_RAY_INPUTS + 1;
  localparam int unsigned ENTRIES = RAY_HEADS + N_RAY_INPUTS;
  localparam int unsigned MARK_BIT = CTX_W;

  logic init_r = 1'b1;
  logic rst_n;

  logic [ENTRY_W-1:0] ray_data[N_RAY_INPUTS];
  logic [N_RAY_INPUTS-1:0] ray_ready;
  logic restore_ready;
  logic mark_ready;

  logic [HEADS-1:0] move;
  logic [HEADS-1:0] able;
  logic [HEADS-1:0] expected;
  logic [HEADS-1:0] wrong_port;
  logic [3+CONTEXT_W-1:0] events;
  logic [3+CONTEXT_W-1:0] events_expected;
  logic [CONTEXTS-1:0] ctx_wait;
  logic [CONTEXTS-1:0] ctx_wait_expected;
  logic [1:0] waited[HEADS];
  logic [ENTRIES-1:0] entry_valid;
  logic [ENTRIES-1:0] entry_follow;
  logic [2:0] entry_count;
  logic [2:0] held;
  logic token_take;
  logic token_inside;
  logic token_moving;
  logic token_intact;
  logic token_followed;
  logic token_follow_bit;
  logic [2:0] token_copies;
  logic [1:0] markers;
  logic mark_intact;

  // Head that could move once and has not moved since, for the cover task
  logic [HEADS-1:0] pending_r;
  logic [2:0] pending_age_r[HEADS];

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  assign rst_n = !init_r;

  always_comb begin
    for (int port = 0; port < N_RAY_INPUTS; port++) begin
      ray_data[port] = i_ray_data[port];
    end
  end

  ingest_heads #(
      .CONTEXTS (CONTEXTS),
      .DATA_W(DATA_W)
  ) u_heads (
      .i_clk              (i_clk),
      .i_rst_n            (rst_n),
      .i_ray_valid        (i_ray_valid),
      .o_ray_ready        (ray_ready),
      .i_ray_data         (ray_data),
      .i_restore_valid    (i_restore_valid),
      .o_restore_ready    (restore_ready),
      .i_restore_data     (i_restore_data),
      .i_mark_valid       (i_mark_valid),
      .o_mark_ready       (mark_ready),
      .i_mark_cause       (mark_cause_e'(i_mark_cause)),
      .i_mark_ctx         (i_mark_ctx),
      .i_ctx_admits       (i_ctx_admits),
      .i_ctx_port         (i_ctx_port),
      .i_grant            (i_grant),
      .i_slot_valid       (i_slot_valid),
      .i_room             (i_room),
      .o_move             (move),
      .o_able             (able),
      .o_expected         (expected),
      .o_wrong_port       (wrong_port),
      .o_events           (events),
      .o_events_expected  (events_expected),
      .o_ctx_wait         (ctx_wait),
      .o_ctx_wait_expected(ctx_wait_expected),
      .o_waited           (waited),
      .o_entry_valid      (entry_valid),
      .o_entry_follow     (entry_follow),
      .o_entry_count      (entry_count),
      .o_held             (held),
      .o_token_take       (token_take),
      .o_token_inside     (token_inside),
      .o_token_moving     (token_moving),
      .o_token_intact     (token_intact),
      .o_token_followed   (token_followed),
      .o_token_follow_bit (token_follow_bit),
      .o_token_copies     (token_copies),
      .o_markers          (markers),
      .o_mark_intact      (mark_intact)
  );

  // Environment
  // Contexts above CONTEXTS do not exist. The token is taken on one source at a time and
  // only while no token is inside.
  always_comb begin
    if (rst_n) begin
      m_ray_context_0 : assume (32'(i_ray_data[0][CTX_W-1:0]) < CONTEXTS);
      m_ray_context_1 : assume (32'(i_ray_data[1][CTX_W-1:0]) < CONTEXTS);
      m_restore_context : assume (32'(i_restore_data[CTX_W-1:0]) < CONTEXTS);
      m_token_alone : assume (!token_inside || !token_take);
      m_token_one_source : assume (32'(i_ray_valid[0] && ray_ready[0] && i_ray_data[0][MARK_BIT])
          + 32'(i_ray_valid[1] && ray_ready[1] && i_ray_data[1][MARK_BIT])
          + 32'(i_restore_valid && restore_ready && i_restore_data[MARK_BIT]) <= 1);
    end
  end

  if (SLOT_ONLY) begin : g_slot_only
    always_comb begin
      if (rst_n) begin
        m_admitted : assume ((&i_ctx_admits) && (&i_grant) && i_room);
        m_right_port : assume (wrong_port == '0);
      end
    end
  end

  // 1. One head moves per cycle, and it is the round robin's choice
  always_comb begin
    if (rst_n) begin
      p_one_move : assert ((move & (move - 1'b1)) == '0);
      p_move_able : assert ((move & ~able) == '0);
      p_move_if_able : assert ((able == '0) || (move != '0));
      p_round_robin : assert (move == expected);
      p_events : assert (events == events_expected);
      p_ctx_wait : assert (ctx_wait == ctx_wait_expected);
    end
  end

  // 2. A head that can move in four cycles in a row moves in one of them
  for (genvar head = 0; head < HEADS; head++) begin : g_head
    always_comb begin
      if (rst_n) begin
        p_within_four : assert (!(able[head] && (waited[head] == 2'd3)) || move[head]);
      end
    end
  end

  // 3. The marker never passes an entry it follows, and the bits mark exactly those entries
  always_comb begin
    if (rst_n) begin
      p_marker_after_bits : assert (!move[HEAD_MARK] || (entry_follow == '0));
      p_marker_behind_token : assert (!move[HEAD_MARK] || !token_followed);
      p_token_bit : assert (token_follow_bit == token_followed);
      p_bits_on_entries : assert ((entry_follow & ~entry_valid) == '0);
      p_bits_with_marker : assert ((entry_follow == '0) || (markers == 2'd1));
    end
  end

  // 4. Entries and the marker leave exactly once, unchanged
  always_comb begin
    if (rst_n) begin
      p_entries_held : assert (entry_count == held);
      p_token_once : assert (token_copies == 3'(token_inside));
      p_token_moves_inside : assert (!token_moving || token_inside);
      p_token_intact : assert (!token_moving || token_intact);
      p_marker_once : assert ((markers <= 2'd1) && (mark_ready == (markers == 2'd0)));
      p_marker_moves_held : assert (!move[HEAD_MARK] || (markers == 2'd1));
      p_marker_intact : assert (!move[HEAD_MARK] || mark_intact);
    end
  end

  // Traffic
  always_ff @(posedge i_clk) begin
    for (int head = 0; head < HEADS; head++) begin
      if (!rst_n || move[head]) begin
        pending_r[head] <= 1'b0;
        pending_age_r[head] <= '0;
      end else if (pending_r[head]) begin
        if (pending_age_r[head] != 3'd7) begin
          pending_age_r[head] <= pending_age_r[head] + 1'b1;
        end
      end else if (able[head]) begin
        pending_r[head] <= 1'b1;
        pending_age_r[head] <= 3'd1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      c_marker_waits_input_1 : cover (markers == 2'd1 && entry_follow[1] && entry_follow[4]
          && move[0]);
      c_marker_after_token : cover (move[HEAD_MARK] && !token_followed && token_inside);
      c_token_followed_leaves : cover (token_moving && token_followed && markers == 2'd1);
      c_four_heads_able : cover (able == '1);
      c_head_three_waits : cover (able[0] && waited[0] == 2'd3 && move[0]);
      // The rule without "in every cycle" is false: input 0 could move in some cycle and has
      // not moved in that cycle or the three after it
      c_able_once_not_moved : cover (pending_r[0] && pending_age_r[0] == 3'd3 && !move[0]);
    end
  end

endmodule
