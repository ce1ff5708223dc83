// Decides which of the four ingest heads moves in each cycle. Every head first decides on its
// own, from registered flags, whether it can move, and a round robin that starts after the last
// winner picks one of them. A ray to discard can always move, an admitted ray needs its
// context's grant, a free slot and output room, and the marker needs room and no follow bit
// left. The module also holds the marker head and sets the follow bits when a marker is loaded.
module ath_ingest_arbiter
  import ath_pkg::*;
#(
    parameter  int unsigned CONTEXTS  = N_CTX,
    localparam int unsigned CONTEXT_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1,
    localparam int unsigned RAY_HEADS = N_RAY_INPUTS + 1,
    localparam int unsigned ENTRIES   = RAY_HEADS + N_RAY_INPUTS
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // ray heads (input 0, input 1, restore), then the second entry of each input
    input  logic        [       ENTRIES-1:0] i_entry_valid,
    input  logic        [     CONTEXT_W-1:0] i_entry_ctx   [ENTRIES],
    input  logic        [       ENTRIES-1:0] i_entry_follow,
    output logic        [       ENTRIES-1:0] o_follow_set,
    // close markers
    input  logic                             i_mark_valid,
    output logic                             o_mark_ready,
    input  mark_cause_e                      i_mark_cause,
    input  logic        [     CONTEXT_W-1:0] i_mark_ctx,
    output mark_cause_e                      o_mark_cause,
    output logic        [     CONTEXT_W-1:0] o_mark_ctx,
    // per-context flags
    input  logic        [      CONTEXTS-1:0] i_ctx_admits,
    input  logic        [      CONTEXTS-1:0] i_ctx_port,
    input  logic        [      CONTEXTS-1:0] i_grant,
    input  logic                             i_slot_valid,
    input  logic                             i_room,
    // decision
    output logic        [N_INGEST_HEADS-1:0] o_move,
    output logic                             o_admit,
    output logic                             o_drop,
    output logic                             o_wrong_port,
    output logic        [     CONTEXT_W-1:0] o_move_ctx,
    output logic        [      CONTEXTS-1:0] o_ctx_wait
);

  // Marker head
  logic mark_valid_r;
  mark_cause_e mark_cause_r;
  logic [CONTEXT_W-1:0] mark_ctx_r;
  logic mark_valid;
  logic mark_take;

  // Per-head decisions
  logic [RAY_HEADS-1:0] discard;
  logic [RAY_HEADS-1:0] wrong_port;
  logic [RAY_HEADS-1:0] slot_ok;
  logic [RAY_HEADS-1:0] waiting;
  logic [N_INGEST_HEADS-1:0] can_move;
  logic follow_left;

  // Round robin
  ingest_head_e last_r;

  // Marker head
  assign o_mark_ready = i_rst_n && !mark_valid_r;
  assign mark_take = i_mark_valid && o_mark_ready;
  assign mark_valid = i_rst_n && mark_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_valid_r <= 1'b0;
    end else if (mark_take) begin
      mark_valid_r <= 1'b1;
    end else if (o_move[HEAD_MARK]) begin
      mark_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (mark_take) begin
      mark_cause_r <= i_mark_cause;
      mark_ctx_r   <= i_mark_ctx;
    end
  end

  assign o_mark_cause = mark_cause_r;
  assign o_mark_ctx   = mark_ctx_r;

  // Ray heads
  // Only the two stream heads can be on the wrong input. A restored ray comes from neither.
  always_comb begin
    for (int head = 0; head < RAY_HEADS; head++) begin
      logic [CONTEXT_W-1:0] ctx;
      ctx = i_entry_ctx[head];
      wrong_port[head] = (head < N_RAY_INPUTS) && (i_ctx_port[ctx] != 1'(head));
      discard[head] = !i_ctx_admits[ctx] || wrong_port[head];
      slot_ok[head] = i_grant[ctx] && i_slot_valid;
      can_move[head] = i_entry_valid[head] && (discard[head] || (slot_ok[head] && i_room));
      waiting[head] = i_entry_valid[head] && !discard[head] && !slot_ok[head];
    end
  end

  // Marker
  assign follow_left = |i_entry_follow;
  assign can_move[HEAD_MARK] = mark_valid && !follow_left && i_room;

  // The head after the last winner goes first
  always_comb begin
    o_move = '0;
    for (int step = 1; step <= N_INGEST_HEADS; step++) begin
      ingest_head_e head;
      head = ingest_head_e'((int'(last_r) + step) % N_INGEST_HEADS);
      if (can_move[head] && (o_move == '0)) begin
        o_move[head] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= HEAD_MARK;
    end else begin
      for (int head = 0; head < N_INGEST_HEADS; head++) begin
        if (o_move[head]) begin
          last_r <= ingest_head_e'(head);
        end
      end
    end
  end

  // Decision
  always_comb begin
    o_admit = 1'b0;
    o_drop = 1'b0;
    o_wrong_port = 1'b0;
    o_move_ctx = '0;
    for (int head = 0; head < RAY_HEADS; head++) begin
      o_admit = o_admit || (o_move[head] && !discard[head]);
      o_drop = o_drop || (o_move[head] && discard[head]);
      o_wrong_port = o_wrong_port || (o_move[head] && wrong_port[head]);
      o_move_ctx = o_move_ctx | (o_move[head] ? i_entry_ctx[head] : '0);
    end
  end

  // Waits, independent of output room
  always_comb begin
    o_ctx_wait = '0;
    for (int head = 0; head < RAY_HEADS; head++) begin
      if (waiting[head]) begin
        o_ctx_wait[i_entry_ctx[head]] = 1'b1;
      end
    end
  end

  // Follow bits
  // A FLUSH follows every entry and an ABORT or SAVE those of its own context. A head that
  // moves in the load cycle is already ahead of the marker and gets no bit.
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      logic moving;
      moving = (entry < RAY_HEADS) && o_move[entry];
      o_follow_set[entry] = mark_take && i_entry_valid[entry] && !moving
          && ((i_mark_cause == MARK_FLUSH) || (i_entry_ctx[entry] == i_mark_ctx));
    end
  end

`ifndef SYNTHESIS
  // Sampled, so that every simulator disables the same attempts around a one-cycle reset
  // verilog_format: off
  let in_reset = !$sampled(i_rst_n);
  // verilog_format: on


  // The properties are plain expressions at each edge, with registers for the previous cycle,
  // so that a proof can take them as they stand
  logic [1:0] sim_passed_r[N_INGEST_HEADS];
  logic sim_mark_kept_r;
  logic sim_mark_moved_r;
  logic sim_mark_refused_r;
  mark_cause_e sim_mark_cause_r;
  logic [CONTEXT_W-1:0] sim_mark_ctx_r;
  mark_cause_e sim_offer_cause_r;
  logic [CONTEXT_W-1:0] sim_offer_ctx_r;

  // Cycles in a row that a head could move and another one moved
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sim_passed_r <= '{default: '0};
    end else begin
      for (int head = 0; head < N_INGEST_HEADS; head++) begin
        if (!can_move[head] || o_move[head]) begin
          sim_passed_r[head] <= '0;
        end else if (sim_passed_r[head] != 2'd3) begin
          sim_passed_r[head] <= sim_passed_r[head] + 1'b1;
        end
      end
    end
  end

  // Marker head and offer, one cycle back
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sim_mark_kept_r <= 1'b0;
      sim_mark_moved_r <= 1'b0;
      sim_mark_refused_r <= 1'b0;
    end else begin
      sim_mark_kept_r <= mark_valid_r && !o_move[HEAD_MARK];
      sim_mark_moved_r <= o_move[HEAD_MARK];
      sim_mark_refused_r <= i_mark_valid && !o_mark_ready;
    end
    sim_mark_cause_r <= mark_cause_r;
    sim_mark_ctx_r <= mark_ctx_r;
    sim_offer_cause_r <= i_mark_cause;
    sim_offer_ctx_r <= i_mark_ctx;
  end

  a_one_move_per_cycle :
  assert property (@(posedge i_clk) disable iff (in_reset) (o_move & (o_move - 1'b1)) == '0);
  a_move_only_if_able :
  assert property (@(posedge i_clk) disable iff (in_reset) (o_move & ~can_move) == '0);
  a_move_if_any_able :
  assert property (@(posedge i_clk) disable iff (in_reset) (can_move == '0) || (o_move != '0));
  a_marker_after_followed :
  assert property (@(posedge i_clk) disable iff (in_reset) !o_move[HEAD_MARK] || !follow_left);
  a_marker_with_room :
  assert property (@(posedge i_clk) disable iff (in_reset) !o_move[HEAD_MARK] || i_room);
  a_admit_rule :
  assert property (@(posedge i_clk) disable iff (in_reset)
      !o_admit || (i_room && i_slot_valid && i_grant[o_move_ctx] && i_ctx_admits[o_move_ctx]));
  a_admit_not_waiting :
  assert property (@(posedge i_clk) disable iff (in_reset) !o_admit || !o_ctx_wait[o_move_ctx]);
  a_discard_never_waits :
  assert property (@(posedge i_clk) disable iff (in_reset)
      (i_entry_valid[RAY_HEADS-1:0] & discard & ~can_move[RAY_HEADS-1:0]) == '0);
  a_set_only_on_load :
  assert property (@(posedge i_clk) disable iff (in_reset) (o_follow_set == '0) || mark_take);
  a_no_bit_on_mover :
  assert property (@(posedge i_clk) disable iff (in_reset)
      (o_follow_set[RAY_HEADS-1:0] & o_move[RAY_HEADS-1:0]) == '0);
  a_follow_only_with_marker :
  assert property (@(posedge i_clk) disable iff (in_reset) mark_valid_r || !follow_left);
  a_mark_ready_low_in_reset :
  assert property (@(posedge i_clk) i_rst_n || !o_mark_ready);
  // A marker is kept until it moves and moves once
  a_marker_kept :
  assert property (@(posedge i_clk) disable iff (in_reset)
      !sim_mark_kept_r || (mark_valid_r && (mark_cause_r == sim_mark_cause_r)
      && (mark_ctx_r == sim_mark_ctx_r)));
  a_marker_moves_once :
  assert property (@(posedge i_clk) disable iff (in_reset) !sim_mark_moved_r || !mark_valid_r);
  a_mark_in_held :
  assert property (@(posedge i_clk) disable iff (in_reset)
      !sim_mark_refused_r || (i_mark_valid && (i_mark_cause == sim_offer_cause_r)
      && (i_mark_ctx == sim_offer_ctx_r)));

  for (genvar head = 0; head < N_INGEST_HEADS; head++) begin : g_fair
    a_moves_within_four :
    assert property (@(posedge i_clk) disable iff (in_reset)
        !can_move[head] || (sim_passed_r[head] != 2'd3) || o_move[head]);
  end

`endif

endmodule
