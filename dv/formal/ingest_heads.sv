// Ingest heads as ath_ingest builds them, with the bookkeeping of the arbitration proofs.
// The two input buffers, the restore head and the arbiter are the RTL. A ray entry is
// {payload, mark, context}, and the environment sets the mark on at most one entry inside
// at a time, the token that the proof follows.
module ingest_heads
  import ath_pkg::*;
#(
    parameter  int unsigned CONTEXTS   = N_CTX,
    parameter  int unsigned DATA_W     = 2,
    localparam int unsigned CONTEXT_W  = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1,
    localparam int unsigned ENTRY_W    = DATA_W + 1 + CTX_W,
    localparam int unsigned RAY_HEADS  = N_RAY_INPUTS + 1,
    localparam int unsigned ENTRIES    = RAY_HEADS + N_RAY_INPUTS,
    localparam int unsigned HEADS      = N_INGEST_HEADS,
    localparam int unsigned EVENT_W    = 3 + CONTEXT_W
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // sources
    input  logic     [N_RAY_INPUTS-1:0] i_ray_valid,
    output logic     [N_RAY_INPUTS-1:0] o_ray_ready,
    input  logic     [     ENTRY_W-1:0] i_ray_data       [N_RAY_INPUTS],
    input  logic                        i_restore_valid,
    output logic                        o_restore_ready,
    input  logic     [     ENTRY_W-1:0] i_restore_data,
    input  logic                        i_mark_valid,
    output logic                        o_mark_ready,
    input  mark_cause_e                 i_mark_cause,
    input  logic     [   CONTEXT_W-1:0] i_mark_ctx,
    // per-context flags
    input  logic     [    CONTEXTS-1:0] i_ctx_admits,
    input  logic     [    CONTEXTS-1:0] i_ctx_port,
    input  logic     [    CONTEXTS-1:0] i_grant,
    input  logic                        i_slot_valid,
    input  logic                        i_room,
    // arbitration
    output logic     [       HEADS-1:0] o_move,
    output logic     [       HEADS-1:0] o_able,
    output logic     [       HEADS-1:0] o_expected,
    output logic     [       HEADS-1:0] o_wrong_port,
    output logic     [     EVENT_W-1:0] o_events,
    output logic     [     EVENT_W-1:0] o_events_expected,
    output logic     [    CONTEXTS-1:0] o_ctx_wait,
    output logic     [    CONTEXTS-1:0] o_ctx_wait_expected,
    output logic     [             1:0] o_waited         [HEADS],
    // entries
    output logic     [     ENTRIES-1:0] o_entry_valid,
    output logic     [     ENTRIES-1:0] o_entry_follow,
    output logic     [             2:0] o_entry_count,
    output logic     [             2:0] o_held,
    // followed token
    output logic                        o_token_take,
    output logic                        o_token_inside,
    output logic                        o_token_moving,
    output logic                        o_token_intact,
    output logic                        o_token_followed,
    output logic                        o_token_follow_bit,
    output logic     [             2:0] o_token_copies,
    // marker
    output logic     [             1:0] o_markers,
    output logic                        o_mark_intact
);

  localparam int unsigned RESTORE = int'(HEAD_RESTORE);
  localparam int unsigned MARK_BIT = CTX_W;

  typedef logic [ENTRY_W-1:0] entry_t;

  // Buffers
  logic [1:0] buffer_valid[N_RAY_INPUTS];
  logic [CTX_W-1:0] buffer_ctx[N_RAY_INPUTS][2];
  logic [1:0] buffer_follow[N_RAY_INPUTS];
  logic [1:0] buffer_follow_set[N_RAY_INPUTS];
  entry_t buffer_head[N_RAY_INPUTS];
  entry_t buffer_second[N_RAY_INPUTS];

  // Restore head
  logic restore_valid;
  logic [CTX_W-1:0] restore_ctx;
  logic restore_follow;
  entry_t restore_head;
  logic restore_take;

  // Arbiter
  logic [ENTRIES-1:0] entry_valid;
  logic [CONTEXT_W-1:0] entry_ctx[ENTRIES];
  logic [ENTRIES-1:0] entry_follow;
  entry_t entry_data[ENTRIES];
  logic [ENTRIES-1:0] follow_set;
  logic [HEADS-1:0] move;
  mark_cause_e mark_cause;
  logic [CONTEXT_W-1:0] mark_ctx;
  logic admit;
  logic drop;
  logic wrong_port;
  logic [CONTEXT_W-1:0] move_ctx;
  logic [CONTEXTS-1:0] ctx_wait;

  // Bookkeeping
  ingest_head_e last_r;
  logic [1:0] waited_r[HEADS];
  logic [2:0] held_r;
  logic [2:0] takes;
  logic [2:0] ray_moves;
  logic [RAY_HEADS-1:0] token_source;
  logic token_inside_r;
  logic token_followed_r;
  entry_t token_data_r;
  entry_t moved_data;
  logic [1:0] markers_r;
  mark_cause_e marker_cause_r;
  logic [CONTEXT_W-1:0] marker_ctx_r;
  logic mark_take;

  // Input buffers
  for (genvar port = 0; port < N_RAY_INPUTS; port++) begin : g_input
    ath_ingest_buffer #(
        .WIDTH  (ENTRY_W),
        .CTX_LSB(0)
    ) u_buffer (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_valid     (i_ray_valid[port]),
        .o_ready     (o_ray_ready[port]),
        .i_data      (i_ray_data[port]),
        .o_valid     (buffer_valid[port]),
        .o_ctx       (buffer_ctx[port]),
        .o_follow    (buffer_follow[port]),
        .o_head_data (buffer_head[port]),
        .i_pop       (move[port]),
        .i_follow_set(buffer_follow_set[port])
    );

    // The second entry has no data port
    assign buffer_second[port] = u_buffer.second_data_r;
  end

  // Restore head
  ath_ingest_restore #(
      .WIDTH  (ENTRY_W),
      .CTX_LSB(0)
  ) u_restore (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (i_restore_valid),
      .o_ready     (o_restore_ready),
      .i_data      (i_restore_data),
      .o_valid     (restore_valid),
      .o_ctx       (restore_ctx),
      .o_follow    (restore_follow),
      .o_data      (restore_head),
      .i_pop       (move[HEAD_RESTORE]),
      .i_follow_set(follow_set[RESTORE])
  );

  assign restore_take = i_restore_valid && o_restore_ready;

  // Entries as the arbiter sees them
  always_comb begin
    for (int port = 0; port < N_RAY_INPUTS; port++) begin
      entry_valid[port] = buffer_valid[port][0];
      entry_ctx[port] = CONTEXT_W'(buffer_ctx[port][0]);
      entry_follow[port] = buffer_follow[port][0];
      entry_data[port] = buffer_head[port];
      entry_valid[RAY_HEADS+port] = buffer_valid[port][1];
      entry_ctx[RAY_HEADS+port] = CONTEXT_W'(buffer_ctx[port][1]);
      entry_follow[RAY_HEADS+port] = buffer_follow[port][1];
      entry_data[RAY_HEADS+port] = buffer_second[port];
      buffer_follow_set[port][0] = follow_set[port];
      buffer_follow_set[port][1] = follow_set[RAY_HEADS+port];
    end
    entry_valid[RESTORE] = restore_valid;
    entry_ctx[RESTORE] = CONTEXT_W'(restore_ctx);
    entry_follow[RESTORE] = restore_follow;
    entry_data[RESTORE] = restore_head;
  end

  ath_ingest_arbiter #(
      .CONTEXTS(CONTEXTS)
  ) u_arbiter (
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
      .i_ctx_admits  (i_ctx_admits),
      .i_ctx_port    (i_ctx_port),
      .i_grant       (i_grant),
      .i_slot_valid  (i_slot_valid),
      .i_room        (i_room),
      .o_move        (move),
      .o_admit       (admit),
      .o_drop        (drop),
      .o_wrong_port  (wrong_port),
      .o_move_ctx    (move_ctx),
      .o_ctx_wait    (ctx_wait)
  );

  assign o_move = move;
  assign o_events = {admit, drop, wrong_port, move_ctx};
  assign o_ctx_wait = ctx_wait;
  assign o_entry_valid = entry_valid;
  assign o_entry_follow = entry_follow;

  // Can-move, events and waits by the rules of the specification
  always_comb begin
    o_events_expected = '0;
    o_ctx_wait_expected = '0;
    for (int head = 0; head < RAY_HEADS; head++) begin
      logic [CONTEXT_W-1:0] ctx;
      logic discard;
      ctx = entry_ctx[head];
      o_wrong_port[head] = (head < N_RAY_INPUTS) && (32'(i_ctx_port[ctx]) != head);
      discard = !i_ctx_admits[ctx] || o_wrong_port[head];
      o_able[head] = entry_valid[head] && (discard || (i_grant[ctx] && i_slot_valid && i_room));
      if (move[head]) begin
        o_events_expected = {!discard, discard, o_wrong_port[head], ctx};
      end
      if (entry_valid[head] && !discard && !(i_grant[ctx] && i_slot_valid)) begin
        o_ctx_wait_expected[ctx] = 1'b1;
      end
    end
    o_wrong_port[HEAD_MARK] = 1'b0;
    o_able[HEAD_MARK] = (markers_r == 2'd1) && (entry_follow == '0) && i_room;
  end

  // Round robin from the head after the last winner
  always_comb begin
    o_expected = '0;
    for (int step = 1; step <= HEADS; step++) begin
      int unsigned head;
      head = (int'(last_r) + step) % HEADS;
      if (o_able[head] && (o_expected == '0)) begin
        o_expected[head] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= HEAD_MARK;
    end else begin
      for (int head = 0; head < HEADS; head++) begin
        if (move[head]) begin
          last_r <= ingest_head_e'(head);
        end
      end
    end
  end

  // Cycles in a row that a head could move and did not, up to three
  always_ff @(posedge i_clk) begin
    for (int head = 0; head < HEADS; head++) begin
      if (!i_rst_n || !o_able[head] || move[head]) begin
        waited_r[head] <= '0;
      end else if (waited_r[head] != 2'd3) begin
        waited_r[head] <= waited_r[head] + 1'b1;
      end
    end
  end

  assign o_waited = waited_r;

  // Entries taken less those moved
  always_comb begin
    takes = 3'(i_ray_valid[0] && o_ray_ready[0]) + 3'(i_ray_valid[1] && o_ray_ready[1])
        + 3'(restore_take);
    ray_moves = 3'(move[0]) + 3'(move[1]) + 3'(move[2]);
    o_entry_count = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      o_entry_count += 3'(entry_valid[entry]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_r + takes - ray_moves;
    end
  end

  assign o_held = held_r;

  // Followed token
  always_comb begin
    for (int port = 0; port < N_RAY_INPUTS; port++) begin
      token_source[port] = i_ray_valid[port] && o_ray_ready[port] && i_ray_data[port][MARK_BIT];
    end
    token_source[RESTORE] = restore_take && i_restore_data[MARK_BIT];
    o_token_take = token_source != '0;
    o_token_moving = 1'b0;
    moved_data = '0;
    for (int head = 0; head < RAY_HEADS; head++) begin
      o_token_moving = o_token_moving || (move[head] && entry_data[head][MARK_BIT]);
      moved_data = moved_data | (move[head] ? entry_data[head] : '0);
    end
    o_token_copies = '0;
    o_token_follow_bit = 1'b0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (entry_valid[entry] && entry_data[entry][MARK_BIT]) begin
        o_token_copies += 3'd1;
        o_token_follow_bit = o_token_follow_bit || entry_follow[entry];
      end
    end
  end

  assign mark_take = i_mark_valid && o_mark_ready;

  // A marker loaded while the token is inside and not moving must follow it if it is a FLUSH
  // or of the token's context
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      token_inside_r   <= 1'b0;
      token_followed_r <= 1'b0;
    end else begin
      if (o_token_take) begin
        token_inside_r <= 1'b1;
        token_data_r <= token_source[0] ? i_ray_data[0]
            : token_source[1] ? i_ray_data[1] : i_restore_data;
      end else if (o_token_moving) begin
        token_inside_r <= 1'b0;
      end
      if (mark_take) begin
        token_followed_r <= token_inside_r && !o_token_moving && ((i_mark_cause == MARK_FLUSH)
            || (CONTEXT_W'(token_data_r[CTX_W-1:0]) == i_mark_ctx));
      end else if (o_token_moving) begin
        token_followed_r <= 1'b0;
      end
    end
  end

  assign o_token_inside = token_inside_r;
  assign o_token_followed = token_followed_r;
  assign o_token_intact = moved_data == token_data_r;

  // Marker
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      markers_r <= '0;
    end else begin
      markers_r <= markers_r + 2'(mark_take) - 2'(move[HEAD_MARK]);
    end
    if (mark_take) begin
      marker_cause_r <= i_mark_cause;
      marker_ctx_r <= i_mark_ctx;
    end
  end

  assign o_markers = markers_r;
  assign o_mark_intact = (mark_cause == marker_cause_r) && (mark_ctx == marker_ctx_r);

endmodule
