// Random-stimulus run of the ingest head proof rules
module sim_ingest
  import ath_pkg::*;
#(
    parameter  int unsigned CONTEXTS  = N_CTX,
    parameter  int unsigned DATA_W    = 16,
    parameter  int unsigned CYCLES    = 200000,
    localparam int unsigned CONTEXT_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1,
    localparam int unsigned ENTRY_W   = DATA_W + 1 + CTX_W,
    localparam int unsigned HEADS     = N_INGEST_HEADS
);

  localparam int unsigned RAY_HEADS = N_RAY_INPUTS + 1;
  localparam int unsigned ENTRIES = RAY_HEADS + N_RAY_INPUTS;
  localparam int unsigned MARK_BIT = CTX_W;
  localparam int unsigned PHASE_CYCLES = 400;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [N_RAY_INPUTS-1:0] ray_valid;
  logic [N_RAY_INPUTS-1:0] ray_ready;
  logic [ENTRY_W-1:0] ray_data[N_RAY_INPUTS];
  logic restore_valid;
  logic restore_ready;
  logic [ENTRY_W-1:0] restore_data;
  logic mark_valid;
  logic mark_ready;
  mark_cause_e mark_cause;
  logic [CONTEXT_W-1:0] mark_ctx;
  logic [CONTEXTS-1:0] ctx_admits;
  logic [CONTEXTS-1:0] ctx_port;
  logic [CONTEXTS-1:0] grant;
  logic slot_valid;
  logic room;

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

  logic [N_RAY_INPUTS-1:0] ray_stalled_r;
  logic restore_stalled_r;
  logic mark_stalled_r;

  // Rates of the current phase, in percent
  int unsigned valid_rate[RAY_HEADS];
  int unsigned mark_rate;
  int unsigned slot_rate;
  int unsigned room_rate;
  int unsigned grant_rate;
  int unsigned admit_rate;
  int unsigned token_rate;

  // Traffic counts
  int unsigned moves[HEADS];
  int unsigned discards[N_RAY_INPUTS];
  int unsigned tokens_followed;
  int unsigned markers_behind;
  int unsigned all_able;
  int unsigned able_not_moved;
  logic [HEADS-1:0] pending_r;
  int unsigned pending_age_r[HEADS];

  always #5 clk = ~clk;

  ingest_heads #(
      .CONTEXTS (CONTEXTS),
      .DATA_W(DATA_W)
  ) u_heads (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_ray_valid        (ray_valid),
      .o_ray_ready        (ray_ready),
      .i_ray_data         (ray_data),
      .i_restore_valid    (restore_valid),
      .o_restore_ready    (restore_ready),
      .i_restore_data     (restore_data),
      .i_mark_valid       (mark_valid),
      .o_mark_ready       (mark_ready),
      .i_mark_cause       (mark_cause),
      .i_mark_ctx         (mark_ctx),
      .i_ctx_admits       (ctx_admits),
      .i_ctx_port         (ctx_port),
      .i_grant            (grant),
      .i_slot_valid       (slot_valid),
      .i_room             (room),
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

  function automatic logic chance(int unsigned rate);
    return $urandom_range(99) < rate;
  endfunction

  // Most rays come on the input that owns their context. Restored records take any context.
  function automatic logic [ENTRY_W-1:0] new_entry(int port);
    logic [ENTRY_W-1:0] entry;
    int unsigned ctx;
    entry = ENTRY_W'({$urandom, $urandom});
    ctx = $urandom_range(CONTEXTS - 1);
    for (int tries = 0; tries < 8 && port >= 0 && 32'(ctx_port[ctx]) != port; tries++) begin
      if (chance(90)) begin
        ctx = $urandom_range(CONTEXTS - 1);
      end
    end
    entry[CTX_W-1:0] = CTX_W'(ctx);
    entry[MARK_BIT] = 1'b0;
    return entry;
  endfunction

  // Rates change every phase, from idle sources to saturation
  always_ff @(posedge clk) begin
    if (!rst_n || ($urandom_range(PHASE_CYCLES - 1) == 0)) begin
      for (int source = 0; source < RAY_HEADS; source++) begin
        valid_rate[source] <= ($urandom_range(3) == 0) ? 0 : $urandom_range(100);
      end
      mark_rate <= $urandom_range(50);
      slot_rate <= $urandom_range(40, 100);
      room_rate <= $urandom_range(40, 100);
      grant_rate <= $urandom_range(30, 100);
      admit_rate <= $urandom_range(70, 100);
      token_rate <= $urandom_range(10, 100);
    end
  end

  // Offers left standing at the last edge
  always_ff @(posedge clk) begin
    ray_stalled_r <= ray_valid & ~ray_ready;
    restore_stalled_r <= restore_valid && !restore_ready;
    mark_stalled_r <= mark_valid && !mark_ready;
  end

  // Sources and flags change after the falling edge, when every ready of the cycle is known.
  // The token is set only on an entry that is taken at the next edge, so it is never left
  // standing. A ray or marker left standing is held, and a restore record may be withdrawn
  // but is never changed, as the sources of ath_ingest behave.
  always @(negedge clk) begin
    logic token_free;
    logic valid;
    logic [ENTRY_W-1:0] entry;
    token_free = rst_n && !token_inside && chance(token_rate);
    for (int port = 0; port < N_RAY_INPUTS; port++) begin
      if (!(rst_n && ray_stalled_r[port])) begin
        valid = chance(valid_rate[port]);
        entry = new_entry(port);
        if (token_free && valid && ray_ready[port] && chance(50)) begin
          entry[MARK_BIT] = 1'b1;
          token_free = 1'b0;
        end
        ray_valid[port] <= valid;
        ray_data[port] <= entry;
      end
    end
    if (rst_n && restore_stalled_r) begin
      restore_valid <= chance(95);
    end else begin
      valid = chance(valid_rate[RAY_HEADS-1]);
      entry = new_entry(-1);
      if (token_free && valid && restore_ready) begin
        entry[MARK_BIT] = 1'b1;
      end
      restore_valid <= valid;
      restore_data <= entry;
    end
    if (!(rst_n && mark_stalled_r)) begin
      mark_valid <= chance(mark_rate);
      mark_cause <= mark_cause_e'($urandom_range(2));
      mark_ctx <= CONTEXT_W'($urandom_range(CONTEXTS - 1));
    end
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      ctx_admits[ctx] <= chance(admit_rate);
      grant[ctx] <= chance(grant_rate);
      if (!rst_n || $urandom_range(199) == 0) begin
        ctx_port[ctx] <= 1'($urandom_range(1));
      end
    end
    slot_valid <= chance(slot_rate);
    room <= chance(room_rate);
  end

  // Input rules
  m_token_alone :
  assert property (@(posedge clk) disable iff (!rst_n) token_take |-> !token_inside);
  m_token_one_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      $countones({ray_valid[0] && ray_ready[0] && ray_data[0][MARK_BIT],
                  ray_valid[1] && ray_ready[1] && ray_data[1][MARK_BIT],
                  restore_valid && restore_ready && restore_data[MARK_BIT]}) <= 1);

  // 1. One head moves per cycle, the round robin's choice
  p_one_move :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(move));
  p_move_able :
  assert property (@(posedge clk) disable iff (!rst_n) (move & ~able) == '0);
  p_move_if_able :
  assert property (@(posedge clk) disable iff (!rst_n) able != '0 |-> move != '0);
  p_round_robin :
  assert property (@(posedge clk) disable iff (!rst_n) move == expected);
  p_events :
  assert property (@(posedge clk) disable iff (!rst_n) events == events_expected);
  p_ctx_wait :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_wait == ctx_wait_expected);

  // 2. A head that can move in four cycles in a row moves in one of them
  for (genvar head = 0; head < HEADS; head++) begin : g_head
    p_within_four :
    assert property (@(posedge clk) disable iff (!rst_n)
        able[head] && waited[head] == 2'd3 |-> move[head]);
    p_within_four_sequence :
    assert property (@(posedge clk) disable iff (!rst_n)
        able[head] && !move[head] ##1 able[head] && !move[head] ##1 able[head] && !move[head]
        ##1 able[head] |-> move[head]);
  end

  // 3. The marker never passes an entry it follows, and the bits mark exactly those entries
  p_marker_after_bits :
  assert property (@(posedge clk) disable iff (!rst_n) move[HEAD_MARK] |-> entry_follow == '0);
  p_marker_behind_token :
  assert property (@(posedge clk) disable iff (!rst_n) move[HEAD_MARK] |-> !token_followed);
  p_token_bit :
  assert property (@(posedge clk) disable iff (!rst_n) token_follow_bit == token_followed);
  p_bits_on_entries :
  assert property (@(posedge clk) disable iff (!rst_n) (entry_follow & ~entry_valid) == '0);
  p_bits_with_marker :
  assert property (@(posedge clk) disable iff (!rst_n) entry_follow != '0 |-> markers == 2'd1);

  // 4. Entries and the marker leave exactly once, unchanged
  p_entries_held :
  assert property (@(posedge clk) disable iff (!rst_n) entry_count == held);
  p_token_once :
  assert property (@(posedge clk) disable iff (!rst_n) token_copies == 3'(token_inside));
  p_token_moves_inside :
  assert property (@(posedge clk) disable iff (!rst_n) token_moving |-> token_inside);
  p_token_intact :
  assert property (@(posedge clk) disable iff (!rst_n) token_moving |-> token_intact);
  p_marker_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      markers <= 2'd1 && mark_ready == (markers == 2'd0));
  p_marker_moves_held :
  assert property (@(posedge clk) disable iff (!rst_n) move[HEAD_MARK] |-> markers == 2'd1);
  p_marker_intact :
  assert property (@(posedge clk) disable iff (!rst_n) move[HEAD_MARK] |-> mark_intact);

  // Traffic counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      moves <= '{default: 0};
      discards <= '{default: 0};
      pending_r <= '0;
      pending_age_r <= '{default: 0};
      tokens_followed <= 0;
      markers_behind <= 0;
      all_able <= 0;
      able_not_moved <= 0;
    end else begin
      for (int head = 0; head < HEADS; head++) begin
        moves[head] <= moves[head] + 32'(move[head]);
        if (move[head]) begin
          pending_r[head] <= 1'b0;
        end else if (pending_r[head]) begin
          pending_age_r[head] <= pending_age_r[head] + 1;
        end else if (able[head]) begin
          pending_r[head] <= 1'b1;
          pending_age_r[head] <= 1;
        end
        if (pending_r[head] && pending_age_r[head] == 3 && !move[head]) begin
          able_not_moved <= able_not_moved + 1;
        end
      end
      for (int port = 0; port < N_RAY_INPUTS; port++) begin
        discards[port] <= discards[port] + 32'(move[port] && wrong_port[port]);
      end
      tokens_followed <= tokens_followed + 32'(token_moving && token_followed);
      markers_behind <= markers_behind + 32'(move[HEAD_MARK] && token_inside && !token_followed);
      all_able <= all_able + 32'(able == '1);
    end
  end

  initial begin
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES) @(posedge clk);
    $display("sim_ingest: moves %0d/%0d/%0d/%0d (input 0, input 1, restore, marker)", moves[0],
             moves[1], moves[2], moves[3]);
    $display("sim_ingest: wrong-input discards %0d/%0d, %0d cycles with four heads able",
             discards[0], discards[1], all_able);
    $display("sim_ingest: %0d followed tokens left before their marker, %0d markers passed a token",
             tokens_followed, markers_behind);
    $display("sim_ingest: %0d heads able once and not moved in four cycles", able_not_moved);
    if (moves[0] == 0 || moves[1] == 0 || moves[2] == 0 || moves[3] == 0 || discards[0] == 0
        || discards[1] == 0 || tokens_followed == 0 || markers_behind == 0 || all_able == 0) begin
      $fatal(1, "sim_ingest: some traffic never happened");
    end
    $finish;
  end

endmodule
