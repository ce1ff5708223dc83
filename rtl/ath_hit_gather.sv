// Hit gather: the hit input and the open hit batch, kept as a table of bins in key order.
// An admitted hit waits in a two-entry input buffer whose head is compared with every bin, and
// the registered match and insertion vectors drive the bin update in the next stage, where the
// hit goes into its bin's reserved store entry with a newly allocated entry as the link.
// The bin table itself is the hand-over to the drain, so the update stage holds still from the
// decision through the transfer, two cycles when the drain is idle.
module ath_hit_gather
  import ath_pkg::*;
#(
    parameter  int unsigned ENTRIES = HIT_ENTRIES,
    parameter  int unsigned BINS    = HIT_BINS,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES)
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // hit input
    input  logic                           i_hit_valid,
    output logic                           o_hit_ready,
    input  hit_rec_t                       i_hit_data,
    // configuration and state
    input  ctx_state_e                     i_ctx_state     [   N_CTX],
    input  logic       [  HIT_COUNT_W-1:0] i_threshold,
    input  logic       [HIT_TIMEOUT_W-1:0] i_timeout,
    input  logic                           i_flush,
    // store write
    output logic                           o_wr_valid,
    output hit_entry_t                     o_wr_entry,
    output hit_rec_t                       o_wr_data,
    output hit_entry_t                     o_wr_link,
    // hand-over to the drain
    output logic                           o_hand_valid,
    input  logic                           i_hand_ready,
    output hit_bin_t                       o_hand_bins     [HIT_BINS],
    output logic       [  HIT_NBINS_W-1:0] o_hand_nbins,
    // drain activity
    input  logic                           i_free_valid,
    input  hit_entry_t                     i_free_entry,
    input  logic                           i_out_valid,
    input  logic       [        CTX_W-1:0] i_out_ctx,
    input  logic                           i_drop_valid,
    input  logic       [        CTX_W-1:0] i_drop_ctx,
    // status and events
    output logic       [  HIT_COUNT_W-1:0] o_held          [   N_CTX],
    output logic       [        N_CTX-1:0] o_admit,
    output logic       [  HIT_COUNT_W-1:0] o_open_count,
    output logic       [  HIT_COUNT_W-1:0] o_free_entries,
    output logic                           o_flush_pending,
    output logic                           o_ev_hit_in,
    output logic                           o_ev_drop,
    output logic                           o_ev_close,
    output hit_close_e                     o_ev_close_cause
);

  localparam int unsigned PENDING_W = $clog2(ENTRIES + 1);
  localparam int unsigned AGE_W = HIT_TIMEOUT_W;
  localparam int unsigned BUF_DEPTH = 2;

  // Input buffer, entry 0 is the head
  logic handshake;
  logic admitted;
  logic hit_admit;
  logic ready_r;
  logic ready_nxt;
  logic [BUF_DEPTH-1:0] buf_valid_r;
  logic [BUF_DEPTH-1:0] buf_valid_nxt;
  hit_rec_t buf_data_r[BUF_DEPTH];
  hit_rec_t buf_data_nxt[BUF_DEPTH];
  logic [AGE_W-1:0] buf_age_r[BUF_DEPTH];
  logic [AGE_W-1:0] buf_age_nxt[BUF_DEPTH];
  logic head_move;

  // Match stage
  hit_key_t head_key;
  hit_key_t up_key;
  logic [BINS-1:0] head_match;
  logic [BINS-1:0] head_above;
  logic [BINS-1:0] base_match;
  logic [BINS-1:0] base_above;
  logic [BINS-1:0] match_nxt;
  logic [BINS-1:0] above_nxt;
  logic head_equal_up;
  logic head_below_up;

  // Update stage
  logic up_valid_r;
  hit_rec_t up_data_r;
  logic [AGE_W-1:0] up_age_r;
  logic [BINS-1:0] up_match_r;
  logic [BINS-1:0] up_above_r;
  logic [BINS-1:0] insert_at;
  logic [BINS-1:0] shift_in;
  logic [BINS-1:0] first_unused;
  logic [BINS-1:0] write_select;
  logic matched;
  logic joins;
  logic insert;
  logic freeze;
  logic [ENTRY_W-1:0] write_entry;

  // Bin table
  logic [BINS-1:0] row_used_r;
  hit_key_t row_key_r[BINS];
  logic [HIT_COUNT_W-1:0] row_count_r[BINS];
  logic [ENTRY_W-1:0] row_head_r[BINS];
  logic [ENTRY_W-1:0] row_reserved_r[BINS];
  logic [BINS-1:0] row_used_nxt;
  hit_key_t row_key_nxt[BINS];
  logic [HIT_COUNT_W-1:0] row_count_nxt[BINS];
  logic [ENTRY_W-1:0] row_head_nxt[BINS];
  logic [ENTRY_W-1:0] row_reserved_nxt[BINS];
  logic [HIT_COUNT_W-1:0] table_count_r;
  logic [HIT_COUNT_W-1:0] table_count_nxt;
  logic [HIT_NBINS_W-1:0] nbins_r;
  logic [N_CTX-1:0] present_r;
  logic [N_CTX-1:0] present_nxt;

  // Entry allocation
  logic [ENTRIES-1:0] free_map_r;
  logic [ENTRIES-1:0] free_map_nxt;
  logic cand_valid_r;
  logic [ENTRY_W-1:0] cand_r;
  logic refill;
  logic map_any;
  logic [ENTRY_W-1:0] map_first;
  logic free_bypass;
  logic [ENTRY_W-1:0] free_entry;
  logic [HIT_COUNT_W-1:0] free_count_r;

  // Hand-over
  logic [N_CTX-1:0] stopping;
  logic cause_fill;
  logic cause_flush;
  logic cause_standing;
  logic cause_bins;
  logic cause_timeout;
  logic standing_r;
  logic close_now;
  hit_close_e close_cause;
  hit_close_e cause_r;
  logic hand_valid_r;
  logic hand_xfer;
  logic [PENDING_W-1:0] handed;
  logic [PENDING_W-1:0] pending_r;
  logic [PENDING_W-1:0] pending_nxt;
  logic [PENDING_W-1:0] flush_hits_r;
  logic [PENDING_W-1:0] flush_left;
  logic [AGE_W-1:0] batch_age_r;
  logic [AGE_W-1:0] batch_age_nxt;

  // Held hits
  logic [HIT_COUNT_W-1:0] held_r[N_CTX];

  function automatic logic [AGE_W-1:0] age_step(input logic [AGE_W-1:0] age);
    return (age == '1) ? age : age + 1'b1;
  endfunction

  // Lowest set bit as a balanced tree of two-way picks
  function automatic logic [ENTRY_W:0] lowest_set(input logic [ENTRIES-1:0] bits);
    logic [ENTRIES-1:0] found;
    logic [ENTRY_W-1:0] index [ENTRIES];
    for (int i = 0; i < ENTRIES; i++) begin
      found[i] = bits[i];
      index[i] = ENTRY_W'(i);
    end
    for (int level = 0; level < ENTRY_W; level++) begin
      for (int i = 0; i < (ENTRIES >> (level + 1)); i++) begin
        index[i] = found[2*i] ? index[2*i] : index[2*i+1];
        found[i] = found[2*i] || found[2*i+1];
      end
    end
    return {found[0], index[0]};
  endfunction

  // Input handshake and context check
  assign handshake = i_hit_valid && ready_r;
  assign admitted = (i_ctx_state[i_hit_data.user.ctx] == CTX_ACTIVE) ||
      (i_ctx_state[i_hit_data.user.ctx] == CTX_SAVING);
  assign hit_admit = handshake && admitted;

  // The held count rises a cycle after the handshake, so the context unit also sees the
  // admission itself and no abort or save completes under a hit taken in its last cycle
  for (genvar c = 0; c < N_CTX; c++) begin : g_admit
    assign o_admit[c] = hit_admit && (i_hit_data.user.ctx == CTX_W'(c));
  end

  // TREADY is a flop gated by the reset. It promises room for one more hit in the next cycle,
  // so the buffer needs a second entry for the hit that arrives while the head is stuck.
  assign o_hit_ready = i_rst_n && ready_r;

  always_comb begin
    for (int i = 0; i < BUF_DEPTH; i++) begin
      buf_data_nxt[i] = buf_data_r[i];
      buf_age_nxt[i]  = age_step(buf_age_r[i]);
    end
    buf_valid_nxt = buf_valid_r;
    if (head_move) begin
      buf_valid_nxt   = {1'b0, buf_valid_r[1]};
      buf_data_nxt[0] = buf_data_r[1];
      buf_age_nxt[0]  = age_step(buf_age_r[1]);
    end
    if (hit_admit) begin
      if (!buf_valid_nxt[0]) begin
        buf_valid_nxt[0] = 1'b1;
        buf_data_nxt[0]  = i_hit_data;
        buf_age_nxt[0]   = AGE_W'(1);
      end else begin
        buf_valid_nxt[1] = 1'b1;
        buf_data_nxt[1]  = i_hit_data;
        buf_age_nxt[1]   = AGE_W'(1);
      end
    end
  end

  assign ready_nxt = !(&buf_valid_nxt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_valid_r <= '0;
      ready_r <= 1'b0;
    end else begin
      buf_valid_r <= buf_valid_nxt;
      ready_r <= ready_nxt;
    end
    buf_data_r <= buf_data_nxt;
    buf_age_r  <= buf_age_nxt;
  end

  // Match against the table as it stands
  assign head_key = '{ctx: buf_data_r[0].user.ctx, shader: buf_data_r[0].user.shader};
  assign up_key   = '{ctx: up_data_r.user.ctx, shader: up_data_r.user.shader};

  always_comb begin
    for (int i = 0; i < BINS; i++) begin
      head_match[i] = row_used_r[i] && (head_key == row_key_r[i]);
      head_above[i] = !row_used_r[i] || (head_key < row_key_r[i]);
    end
  end

  assign head_equal_up = (head_key == up_key);
  assign head_below_up = (head_key < up_key);

  // Forwarding. The vectors must describe the table after this cycle's update. A transfer
  // empties the table, and an insert places the update hit at its row and moves the rows
  // above it up by one.
  assign base_match = hand_xfer ? '0 : head_match;
  assign base_above = hand_xfer ? '1 : head_above;

  always_comb begin
    for (int i = 0; i < BINS; i++) begin
      match_nxt[i] = base_match[i];
      above_nxt[i] = base_above[i];
      if (insert && insert_at[i]) begin
        match_nxt[i] = head_equal_up;
        above_nxt[i] = head_below_up;
      end else if (insert && shift_in[i]) begin
        match_nxt[i] = base_match[i-1];
        above_nxt[i] = base_above[i-1];
      end
    end
  end

  assign head_move = buf_valid_r[0] && (!up_valid_r || joins);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_valid_r <= 1'b0;
    end else if (head_move) begin
      up_valid_r <= 1'b1;
    end else if (joins) begin
      up_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_move) begin
      up_data_r  <= buf_data_r[0];
      up_age_r   <= age_step(buf_age_r[0]);
      up_match_r <= match_nxt;
      up_above_r <= above_nxt;
    end else begin
      up_age_r   <= age_step(up_age_r);
      up_match_r <= hand_xfer ? '0 : up_match_r;
      up_above_r <= hand_xfer ? '1 : up_above_r;
    end
  end

  // Update stage. Nothing joins from the decision through the transfer, which keeps the
  // offered batch still and keeps o_wr_entry off i_hand_ready.
  assign matched = |up_match_r;
  assign freeze  = close_now || hand_valid_r;
  assign joins   = up_valid_r && !freeze && cand_valid_r && (matched || !row_used_r[BINS-1]);
  assign insert  = joins && !matched;

  always_comb begin
    for (int i = 0; i < BINS; i++) begin
      if (i == 0) begin
        insert_at[i] = up_above_r[i];
        shift_in[i] = 1'b0;
        first_unused[i] = !row_used_r[i];
      end else begin
        insert_at[i] = up_above_r[i] && !up_above_r[i-1];
        shift_in[i] = up_above_r[i-1] && row_used_r[i-1];
        first_unused[i] = !row_used_r[i] && row_used_r[i-1];
      end
    end
  end

  assign write_select = matched ? up_match_r : first_unused;

  always_comb begin
    write_entry = '0;
    for (int i = 0; i < BINS; i++) begin
      write_entry |= write_select[i] ? row_reserved_r[i] : '0;
    end
  end

  // Bin table update
  always_comb begin
    for (int i = 0; i < BINS; i++) begin
      row_used_nxt[i] = hand_xfer ? 1'b0 : row_used_r[i];
      row_key_nxt[i] = row_key_r[i];
      row_count_nxt[i] = hand_xfer ? '0 : row_count_r[i];
      row_head_nxt[i] = row_head_r[i];
      row_reserved_nxt[i] = row_reserved_r[i];
      if (joins && up_match_r[i]) begin
        row_count_nxt[i] = row_count_r[i] + 1'b1;
        row_reserved_nxt[i] = cand_r;
      end
      if (insert && insert_at[i]) begin
        row_used_nxt[i] = 1'b1;
        row_key_nxt[i] = up_key;
        row_count_nxt[i] = HIT_COUNT_W'(1);
        row_head_nxt[i] = write_entry;
        row_reserved_nxt[i] = cand_r;
      end else if (insert && shift_in[i]) begin
        row_used_nxt[i] = 1'b1;
        row_key_nxt[i] = row_key_r[i-1];
        row_count_nxt[i] = row_count_r[i-1];
        row_head_nxt[i] = row_head_r[i-1];
        row_reserved_nxt[i] = row_reserved_r[i-1];
      end
    end
  end

  assign table_count_nxt = (hand_xfer ? '0 : table_count_r) + HIT_COUNT_W'(joins);

  always_comb begin
    present_nxt = hand_xfer ? '0 : present_r;
    if (joins) begin
      present_nxt[up_data_r.user.ctx] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_used_r <= '0;
      table_count_r <= '0;
      nbins_r <= '0;
      present_r <= '0;
      for (int i = 0; i < BINS; i++) begin
        row_count_r[i] <= '0;
        row_reserved_r[i] <= ENTRY_W'(i);
      end
    end else begin
      row_used_r <= row_used_nxt;
      table_count_r <= table_count_nxt;
      nbins_r <= (hand_xfer ? '0 : nbins_r) + HIT_NBINS_W'(insert);
      present_r <= present_nxt;
      row_count_r <= row_count_nxt;
      row_reserved_r <= row_reserved_nxt;
    end
    row_key_r  <= row_key_nxt;
    row_head_r <= row_head_nxt;
  end

  // Entry allocation. One free entry waits as the candidate, out of the map, so the search
  // never sits in the update stage. A free that finds the map empty goes straight there.
  assign free_entry = i_free_entry[ENTRY_W-1:0];
  assign {map_any, map_first} = lowest_set(free_map_r);
  assign refill = !cand_valid_r || joins;
  assign free_bypass = refill && !map_any && i_free_valid;

  always_comb begin
    free_map_nxt = free_map_r;
    if (refill && map_any) begin
      free_map_nxt[map_first] = 1'b0;
    end
    if (i_free_valid && !free_bypass) begin
      free_map_nxt[free_entry] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < ENTRIES; i++) begin
        free_map_r[i] <= (i >= BINS);
      end
      cand_valid_r <= 1'b0;
      free_count_r <= HIT_COUNT_W'(ENTRIES - BINS);
    end else begin
      free_map_r <= free_map_nxt;
      if (refill) begin
        cand_valid_r <= map_any || i_free_valid;
      end
      free_count_r <= free_count_r - HIT_COUNT_W'(joins) + HIT_COUNT_W'(i_free_valid);
    end
    if (refill) begin
      cand_r <= map_any ? map_first : free_entry;
    end
  end

  // Hand-over causes, in counter order
  always_comb begin
    for (int c = 0; c < N_CTX; c++) begin
      stopping[c] = (i_ctx_state[c] == CTX_ABORTING) || (i_ctx_state[c] == CTX_SAVING);
    end
  end

  // FILL and TIMEOUT compare with the threshold and timeout of this cycle, not a cycle ahead,
  // because a write decoded in the cycle before already counts for this decision. Both sides
  // of each compare are flip-flops.
  assign cause_fill = (table_count_r >= i_threshold);
  assign cause_flush = (flush_hits_r != '0) && (flush_hits_r <= PENDING_W'(table_count_r));
  assign cause_standing = standing_r;
  assign cause_bins = up_valid_r && (up_match_r == '0) && row_used_r[BINS-1];
  assign cause_timeout = (i_timeout != '0) && (batch_age_r >= i_timeout);
  assign close_now = !hand_valid_r && i_hand_ready && (table_count_r != '0) &&
      (cause_fill || cause_flush || cause_standing || cause_bins || cause_timeout);

  always_comb begin
    if (cause_fill) begin
      close_cause = HIT_CLOSE_FILL;
    end else if (cause_flush) begin
      close_cause = HIT_CLOSE_FLUSH;
    end else if (cause_standing) begin
      close_cause = HIT_CLOSE_STANDING;
    end else if (cause_bins) begin
      close_cause = HIT_CLOSE_BINS;
    end else begin
      close_cause = HIT_CLOSE_TIMEOUT;
    end
  end

  assign hand_xfer = hand_valid_r && i_hand_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hand_valid_r <= 1'b0;
      cause_r <= HIT_CLOSE_FILL;
    end else begin
      if (close_now) begin
        hand_valid_r <= 1'b1;
        cause_r <= close_cause;
      end else if (hand_xfer) begin
        hand_valid_r <= 1'b0;
      end
    end
  end

  // Admitted hits not yet handed over, and those of them that a flush covers. A hit admitted
  // in the cycle of the flush command counts as before it.
  assign handed = hand_xfer ? PENDING_W'(table_count_r) : '0;
  assign pending_nxt = pending_r + PENDING_W'(hit_admit) - handed;
  assign flush_left = (flush_hits_r > handed) ? flush_hits_r - handed : '0;

  // Age of the oldest hit not yet handed over. After a transfer that is the oldest hit still
  // in the pipeline, since no hit joins in the transfer cycle.
  always_comb begin
    batch_age_nxt = '0;
    if (hand_xfer) begin
      if (up_valid_r) begin
        batch_age_nxt = age_step(up_age_r);
      end else if (buf_valid_r[0]) begin
        batch_age_nxt = age_step(buf_age_r[0]);
      end else if (hit_admit) begin
        batch_age_nxt = AGE_W'(1);
      end
    end else if (pending_r != '0) begin
      batch_age_nxt = age_step(batch_age_r);
    end else if (hit_admit) begin
      batch_age_nxt = AGE_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      flush_hits_r <= '0;
      batch_age_r <= '0;
      standing_r <= 1'b0;
    end else begin
      pending_r <= pending_nxt;
      flush_hits_r <= i_flush ? pending_nxt : flush_left;
      batch_age_r <= batch_age_nxt;
      standing_r <= (present_nxt & stopping) != '0;
    end
  end

  // Held hits per context
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < N_CTX; c++) begin
      if (!i_rst_n) begin
        held_r[c] <= '0;
      end else begin
        held_r[c] <= held_r[c] + HIT_COUNT_W'(hit_admit && (i_hit_data.user.ctx == CTX_W'(c)))
            - HIT_COUNT_W'(i_out_valid && (i_out_ctx == CTX_W'(c)))
            - HIT_COUNT_W'(i_drop_valid && (i_drop_ctx == CTX_W'(c)));
      end
    end
  end

  // Outputs
  assign o_wr_valid = joins;
  assign o_wr_entry = hit_entry_t'(write_entry);
  assign o_wr_data  = up_data_r;
  assign o_wr_link  = hit_entry_t'(cand_r);

  always_comb begin
    for (int i = 0; i < HIT_BINS; i++) begin
      o_hand_bins[i] = '0;
      if (i < BINS) begin
        o_hand_bins[i].key   = row_key_r[i];
        o_hand_bins[i].count = row_count_r[i];
        o_hand_bins[i].head  = hit_entry_t'(row_head_r[i]);
      end
    end
  end

  assign o_hand_valid = hand_valid_r;
  assign o_hand_nbins = nbins_r;
  assign o_held = held_r;
  assign o_open_count = table_count_r;
  assign o_free_entries = free_count_r;
  assign o_flush_pending = (flush_hits_r != '0);
  assign o_ev_hit_in = hit_admit;
  assign o_ev_drop = handshake && !admitted;
  assign o_ev_close = hand_xfer;
  assign o_ev_close_cause = cause_r;

`ifndef SYNTHESIS
  // Sampled, so that every simulator disables the same attempts around a one-cycle reset
  // verilog_format: off
  let in_reset = !$sampled(i_rst_n);
  // verilog_format: on

  localparam int unsigned SUM_W = 16;

  // Entries handed to the drain and not yet freed, and the free set kept apart from the map
  logic [SUM_W-1:0] drain_entries_r;
  logic [ENTRIES-1:0] shadow_free_r;
  logic [ENTRIES-1:0] free_set;
  logic [SUM_W-1:0] shadow_free_count;
  logic [SUM_W-1:0] row_count_sum;
  logic [SUM_W-1:0] rows_used;
  logic [SUM_W-1:0] held_sum;
  logic [SUM_W-1:0] pipeline_hits;
  logic [BINS*$bits(hit_bin_t)-1:0] hand_flat;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_entries_r <= '0;
      for (int i = 0; i < ENTRIES; i++) begin
        shadow_free_r[i] <= (i >= BINS);
      end
    end else begin
      drain_entries_r <= drain_entries_r + (hand_xfer ? SUM_W'(table_count_r) : '0) -
          SUM_W'(i_free_valid);
      if (joins) begin
        shadow_free_r[cand_r] <= 1'b0;
      end
      if (i_free_valid) begin
        shadow_free_r[free_entry] <= 1'b1;
      end
    end
  end

  always_comb begin
    free_set = free_map_r;
    if (cand_valid_r) begin
      free_set[cand_r] = 1'b1;
    end
    shadow_free_count = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      shadow_free_count += SUM_W'(shadow_free_r[i]);
    end
    row_count_sum = '0;
    rows_used = '0;
    for (int i = 0; i < BINS; i++) begin
      row_count_sum += SUM_W'(row_count_r[i]);
      rows_used += SUM_W'(row_used_r[i]);
      hand_flat[i*$bits(hit_bin_t)+:$bits(hit_bin_t)] = o_hand_bins[i];
    end
    held_sum = '0;
    for (int c = 0; c < N_CTX; c++) begin
      held_sum += SUM_W'(held_r[c]);
    end
    pipeline_hits = SUM_W'(up_valid_r) + SUM_W'(buf_valid_r[0]) + SUM_W'(buf_valid_r[1]);
  end

  // Entry conservation and ownership
  a_entries_conserved :
  assert property (@(posedge i_clk) disable iff (in_reset)
      32'(free_count_r) + 32'(table_count_r) + 32'(drain_entries_r) + BINS == ENTRIES);
  a_free_set :
  assert property (@(posedge i_clk) disable iff (in_reset) free_set == shadow_free_r);
  a_free_count :
  assert property (@(posedge i_clk) disable iff (in_reset)
      shadow_free_count == SUM_W'(free_count_r));
  a_candidate_not_in_map :
  assert property (@(posedge i_clk) disable iff (in_reset) cand_valid_r |-> !free_map_r[cand_r]);
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (in_reset) joins |-> shadow_free_r[cand_r]);
  a_free_held :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_free_valid |-> !shadow_free_r[free_entry] && (drain_entries_r != '0));
  a_write_not_free :
  assert property (@(posedge i_clk) disable iff (in_reset)
      joins |-> !shadow_free_r[write_entry] && (write_entry != cand_r));

  for (genvar i = 0; i < BINS; i++) begin : g_row_checks
    a_reserved_not_free :
    assert property (@(posedge i_clk) disable iff (in_reset) !shadow_free_r[row_reserved_r[i]]);
    a_used_count :
    assert property (@(posedge i_clk) disable iff (in_reset)
        row_used_r[i] ? (row_count_r[i] != '0) : (row_count_r[i] == '0));
    if (i > 0) begin : g_above
      a_rows_ordered :
      assert property (@(posedge i_clk) disable iff (in_reset)
          row_used_r[i] |-> row_used_r[i-1] && (row_key_r[i-1] < row_key_r[i]));
    end
    for (genvar j = i + 1; j < BINS; j++) begin : g_pair
      a_reserved_distinct :
      assert property (@(posedge i_clk) disable iff (in_reset)
          row_reserved_r[i] != row_reserved_r[j]);
    end
  end

  // Table counts
  a_table_count :
  assert property (@(posedge i_clk) disable iff (in_reset) row_count_sum == SUM_W'(table_count_r));
  a_nbins :
  assert property (@(posedge i_clk) disable iff (in_reset) rows_used == SUM_W'(nbins_r));
  a_pending :
  assert property (@(posedge i_clk) disable iff (in_reset)
      SUM_W'(pending_r) == SUM_W'(table_count_r) + pipeline_hits);
  a_flush_covered :
  assert property (@(posedge i_clk) disable iff (in_reset) flush_hits_r <= pending_r);

  // Input. TREADY is ready_r and nothing else, so no input reaches it in the same cycle.
  a_ready_registered :
  assert property (@(posedge i_clk) disable iff (in_reset) $past(
      i_rst_n
  ) |-> o_hit_ready == $past(
      ready_nxt
  ));
  a_buffer_room :
  assert property (@(posedge i_clk) disable iff (in_reset)
      hit_admit |-> !buf_valid_r[1] || head_move);
  a_buffer_order :
  assert property (@(posedge i_clk) disable iff (in_reset) buf_valid_r[1] |-> buf_valid_r[0]);

  // Hand-over
  a_hand_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_hand_valid && !i_hand_ready |=> o_hand_valid && $stable(
      hand_flat
  ) && $stable(
      o_hand_nbins
  ));
  a_hand_not_empty :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_hand_valid |-> (o_hand_nbins != '0) && (o_open_count != '0));
  a_hand_after_write :
  assert property (@(posedge i_clk) disable iff (in_reset) o_hand_valid |-> !$past(joins));
  a_close_needs_idle :
  assert property (@(posedge i_clk) disable iff (in_reset) close_now |-> i_hand_ready);

  // Drain and register-file rules at the inputs
  a_ready_drain_empty :
  assert property (@(posedge i_clk) disable iff (in_reset) i_hand_ready |-> drain_entries_r == '0);
  a_threshold_max :
  assert property (@(posedge i_clk) disable iff (in_reset) 32'(i_threshold) <= ENTRIES - BINS);

  // Under those two rules a decision with no free entry sees a table of ENTRIES - BINS hits,
  // so FILL holds and a hit waiting for an entry needs no cause of its own.
  a_no_free_fill :
  assert property (@(posedge i_clk) disable iff (in_reset)
      close_now && (free_count_r == '0) |-> cause_fill);

  // Held hits. Every hit still inside the gather is held, and a count never wraps.
  for (genvar c = 0; c < N_CTX; c++) begin : g_held_checks
    logic [HIT_COUNT_W+1:0] held_next;
    assign held_next = {2'b0, held_r[c]}
        + (HIT_COUNT_W + 2)'(hit_admit && (i_hit_data.user.ctx == CTX_W'(c)))
        - (HIT_COUNT_W + 2)'(i_out_valid && (i_out_ctx == CTX_W'(c)))
        - (HIT_COUNT_W + 2)'(i_drop_valid && (i_drop_ctx == CTX_W'(c)));
    a_held_no_underflow :
    assert property (@(posedge i_clk) disable iff (in_reset) !held_next[HIT_COUNT_W+1]);
    a_held_no_wrap :
    assert property (@(posedge i_clk) disable iff (in_reset) !held_next[HIT_COUNT_W]);
  end
  a_held_covers_pending :
  assert property (@(posedge i_clk) disable iff (in_reset) held_sum >= SUM_W'(pending_r));
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_hit_ready);
`endif

endmodule
