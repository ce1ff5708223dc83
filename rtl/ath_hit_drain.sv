// Hit drain: takes a closed batch's bin table from the gather and sends its hits out as packets,
// bin by bin in key order and each bin's list from its head, at one store read per cycle. The
// link read with an entry is the next read address, and the next bin's head waits in row 1 of a
// shifting bin table, so neither a list step nor a bin switch costs a cycle. Each hit's fate and
// TDEST are decided when its read returns, and an output hit waits in a hold register until the
// fate of the next hit of its bin sets its TLAST.
module ath_hit_drain
  import ath_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // batch hand-over
    input logic i_hand_valid,
    output logic o_hand_ready,
    input hit_bin_t i_hand_bins[HIT_BINS],
    input logic [HIT_NBINS_W-1:0] i_hand_nbins,
    // store read
    output logic o_rd_valid,
    output hit_entry_t o_rd_entry,
    input hit_rec_t i_rd_data,
    input hit_entry_t i_rd_link,
    // context states and owning inputs
    input ctx_state_e i_ctx_state[N_CTX],
    input logic [N_CTX-1:0] i_ctx_port,
    // entry frees
    output logic o_free_valid,
    output hit_entry_t o_free_entry,
    // hit packet output
    output logic o_pkt_valid,
    input logic i_pkt_ready,
    output hit_rec_t o_pkt_data,
    output logic o_pkt_last,
    output logic o_pkt_dest,
    // status and events
    output logic o_busy,
    output logic [HIT_COUNT_W-1:0] o_entries,
    output logic o_ev_hit_out,
    output logic o_ev_packet,
    output logic o_ev_drop,
    output logic [CTX_W-1:0] o_drop_ctx,
    output logic o_ev_out_stall
);

  // A read takes a credit and gives it back when its hit is dropped or leaves the output. Four
  // credits keep one read per cycle going: the read, the hold register, the output beat and the
  // cycle the returned credit needs to reach the read decision. The beat buffer has one entry
  // per credit, so a hit leaving the hold register always finds room.
  localparam int unsigned CREDITS = 4;
  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1);
  localparam int unsigned PKT_COUNT_W = $clog2(HIT_PACKET_MAX + 1);

  typedef struct packed {
    logic last;
    logic dest;
    hit_rec_t rec;
  } beat_t;

  // Hits of a handed-over batch, as a balanced adder tree. No partial sum exceeds the
  // batch total, which fits the count width.
  function automatic logic [HIT_COUNT_W-1:0] tree_sum(
      input logic [HIT_COUNT_W-1:0] terms[HIT_BINS]);
    logic [HIT_COUNT_W-1:0] partial[HIT_BINS];
    partial = terms;
    for (int width = HIT_BINS / 2; width >= 1; width = width / 2) begin
      for (int index = 0; index < width; index++) begin
        partial[index] = partial[2*index] + partial[2*index+1];
      end
    end
    return partial[0];
  endfunction

  // Hand-over
  logic busy_r;
  logic busy_nxt;
  logic hand;
  logic [HIT_COUNT_W-1:0] hand_counts[HIT_BINS];
  logic [HIT_COUNT_W-1:0] hand_total;

  assign o_hand_ready = !busy_r;
  assign hand = i_hand_valid && !busy_r;

  always_comb begin
    for (int bin = 0; bin < HIT_BINS; bin++) begin
      hand_counts[bin] = (bin < int'(i_hand_nbins)) ? i_hand_bins[bin].count : '0;
    end
    hand_total = tree_sum(hand_counts);
  end

  // Bin table, current bin in row 0
  logic [HIT_COUNT_W-1:0] count_r[HIT_BINS];
  hit_entry_t head_r[HIT_BINS];
  logic [HIT_NBINS_W-1:0] bins_left_r;
  logic [HIT_NBINS_W-1:0] bins_left_nxt;
  logic first_r;
  logic walking;
  logic credit_ok;
  logic issue;
  logic bin_end;

  assign walking = (bins_left_r != '0);
  assign issue   = walking && credit_ok;
  assign bin_end = (count_r[0] == HIT_COUNT_W'(1));

  always_ff @(posedge i_clk) begin
    if (hand) begin
      for (int bin = 0; bin < HIT_BINS; bin++) begin
        count_r[bin] <= i_hand_bins[bin].count;
        head_r[bin]  <= i_hand_bins[bin].head;
      end
    end else if (issue && bin_end) begin
      for (int bin = 0; bin < HIT_BINS - 1; bin++) begin
        count_r[bin] <= count_r[bin+1];
        head_r[bin]  <= head_r[bin+1];
      end
    end else if (issue) begin
      count_r[0] <= count_r[0] - 1'b1;
    end
  end

  always_comb begin
    bins_left_nxt = bins_left_r;
    if (hand) begin
      bins_left_nxt = i_hand_nbins;
    end else if (issue && bin_end) begin
      bins_left_nxt = bins_left_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bins_left_r <= '0;
      first_r <= 1'b1;
    end else begin
      bins_left_r <= bins_left_nxt;
      if (hand || issue) begin
        first_r <= hand || bin_end;
      end
    end
  end

  // List walk. The link mux is the only logic between the store's read data and its read
  // address, and both of its choices and its select come from flip-flops or the store. While
  // the walk waits for a credit, the store holds the link of the last entry read.
  assign o_rd_valid = issue;
  assign o_rd_entry = first_r ? head_r[0] : i_rd_link;

  // Read return, fate and free
  logic rd_pend_r;
  logic rd_bin_end_r;
  hit_entry_t rd_entry_r;
  logic [N_CTX-1:0] ctx_drops;
  logic rd_out;
  logic rd_drop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_pend_r <= 1'b0;
    end else begin
      rd_pend_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      rd_entry_r   <= o_rd_entry;
      rd_bin_end_r <= bin_end;
    end
  end

  // The fates are decoded from the context states first, so the read data only selects one
  // bit. The drop leaves the drain in this cycle and reaches other units' counters.
  always_comb begin
    for (int c = 0; c < N_CTX; c++) begin
      ctx_drops[c] = (i_ctx_state[c] != CTX_ACTIVE) && (i_ctx_state[c] != CTX_SAVING);
    end
  end

  assign rd_drop = rd_pend_r && ctx_drops[i_rd_data.user.ctx];
  assign rd_out = rd_pend_r && !rd_drop;

  // The record is in the hold register or discarded by the end of this cycle, so the entry
  // can go back to the gather now
  assign o_free_valid = rd_pend_r;
  assign o_free_entry = rd_entry_r;

  // Hold register. pkt_count_r is the held hit's place in its packet while the next hit must
  // decide its TLAST, and 0 once the held hit is known to end its packet.
  logic hold_valid_r;
  hit_rec_t hold_rec_r;
  logic hold_dest_r;
  logic [PKT_COUNT_W-1:0] pkt_count_r;
  logic hold_open;
  logic hold_leave;
  logic hold_last;
  logic [PKT_COUNT_W-1:0] rd_place;
  logic rd_ends;

  assign hold_open = (pkt_count_r != '0);
  assign hold_leave = hold_valid_r && (!hold_open || rd_pend_r);
  assign hold_last = !hold_open || rd_drop;

  assign rd_place = pkt_count_r + 1'b1;
  assign rd_ends = rd_bin_end_r || (rd_place == PKT_COUNT_W'(HIT_PACKET_MAX));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
      pkt_count_r  <= '0;
    end else begin
      hold_valid_r <= rd_out || (hold_valid_r && !hold_leave);
      if (rd_pend_r) begin
        pkt_count_r <= (rd_out && !rd_ends) ? rd_place : '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_out) begin
      hold_rec_r  <= i_rd_data;
      hold_dest_r <= i_ctx_port[i_rd_data.user.ctx];
    end
  end

  // Beat buffer
  beat_t beat_in;
  beat_t beat_head;
  logic beat_valid;
  logic beat_push_ready;
  logic [CREDIT_W-1:0] beat_count;
  logic pkt_take;

  assign beat_in.last = hold_last;
  assign beat_in.dest = hold_dest_r;
  assign beat_in.rec  = hold_rec_r;

  ath_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(CREDITS)
  ) u_beat_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(hold_leave),
      .o_push_ready(beat_push_ready),
      .i_push_data (beat_in),
      .o_pop_valid (beat_valid),
      .i_pop_ready (i_pkt_ready),
      .o_pop_data  (beat_head),
      .o_count     (beat_count)
  );

  assign pkt_take = beat_valid && i_pkt_ready;

  assign o_pkt_valid = i_rst_n && beat_valid;
  assign o_pkt_data = beat_head.rec;
  // The buffer's storage is not reset, so TLAST is gated to be known whenever valid is low
  assign o_pkt_last = o_pkt_valid && beat_head.last;
  assign o_pkt_dest = beat_head.dest;

  // Credits
  logic [CREDIT_W-1:0] credit_r;
  logic [CREDIT_W-1:0] credit_nxt;

  assign credit_ok  = (credit_r != CREDIT_W'(CREDITS));
  assign credit_nxt = credit_r + CREDIT_W'(issue) - CREDIT_W'(pkt_take) - CREDIT_W'(rd_drop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= '0;
    end else begin
      credit_r <= credit_nxt;
    end
  end

  // Busy from hand-over until the last hit has left or been dropped
  assign busy_nxt = hand || (bins_left_nxt != '0) || (credit_nxt != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else begin
      busy_r <= busy_nxt;
    end
  end

  assign o_busy = busy_r;

  // Entries handed over and not yet freed
  logic [HIT_COUNT_W-1:0] entries_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entries_r <= '0;
    end else if (hand) begin
      entries_r <= hand_total;
    end else if (o_free_valid) begin
      entries_r <= entries_r - 1'b1;
    end
  end

  assign o_entries = entries_r;

  // Events
  assign o_ev_hit_out = pkt_take;
  assign o_ev_packet = pkt_take && beat_head.last;
  assign o_ev_drop = rd_drop;
  assign o_drop_ctx = i_rd_data.user.ctx;
  assign o_ev_out_stall = beat_valid && !i_pkt_ready;

`ifndef SYNTHESIS
  // Sampled, so that every simulator disables the same attempts around a one-cycle reset
  // verilog_format: off
  let in_reset = !$sampled(i_rst_n);
  // verilog_format: on

  // Batch bookkeeping for the checks below
  logic [HIT_ENTRIES-1:0] freed_r;
  int batch_hits_r;
  int batch_gone_r;
  int batch_freed_r;
  int hand_sum;
  logic hand_counts_legal;
  logic [PKT_COUNT_W-1:0] out_beats_r;
  hit_key_t out_key_r;
  logic out_dest_r;
  logic out_started_r;
  hit_key_t out_key;

  assign out_key = hit_key_t'({o_pkt_data.user.ctx, o_pkt_data.user.shader});

  always_comb begin
    hand_sum = 0;
    hand_counts_legal = 1'b1;
    for (int bin = 0; bin < HIT_BINS; bin++) begin
      if (bin < int'(i_hand_nbins)) begin
        hand_sum += int'(i_hand_bins[bin].count);
        hand_counts_legal &= (i_hand_bins[bin].count != '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freed_r <= '0;
      batch_hits_r <= 0;
      batch_gone_r <= 0;
      batch_freed_r <= 0;
      out_beats_r <= '0;
      out_started_r <= 1'b0;
    end else begin
      if (hand) begin
        freed_r <= '0;
        batch_hits_r <= hand_sum;
        batch_gone_r <= 0;
        batch_freed_r <= 0;
        out_started_r <= 1'b0;
      end else begin
        if (o_free_valid) begin
          freed_r[o_free_entry] <= 1'b1;
          batch_freed_r <= batch_freed_r + 1;
        end
        batch_gone_r <= batch_gone_r + int'(pkt_take) + int'(rd_drop);
        if (pkt_take) begin
          out_started_r <= 1'b1;
        end
      end
      if (pkt_take) begin
        out_beats_r <= o_pkt_last ? '0 : out_beats_r + 1'b1;
        out_key_r   <= out_key;
        out_dest_r  <= o_pkt_dest;
      end
    end
  end

  // Hit packet output
  a_pkt_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_pkt_valid && !i_pkt_ready |=> o_pkt_valid && $stable(
      o_pkt_data
  ) && $stable(
      o_pkt_last
  ) && $stable(
      o_pkt_dest
  ));
  a_pkt_last_needs_valid :
  assert property (@(posedge i_clk) disable iff (in_reset) !o_pkt_valid |-> !o_pkt_last);
  a_pkt_max_beats :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_pkt_valid |-> out_beats_r < PKT_COUNT_W'(HIT_PACKET_MAX));
  a_pkt_one_key :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_pkt_valid && (out_beats_r != '0) |-> out_key == out_key_r);
  a_pkt_one_dest :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_pkt_valid && (out_beats_r != '0) |-> o_pkt_dest == out_dest_r);
  a_batch_key_order :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_pkt_valid && out_started_r |-> out_key >= out_key_r);

  // Hits and entries of a batch
  a_hand_batch_legal :
  assert property (@(posedge i_clk) disable iff (in_reset)
      hand |-> (i_hand_nbins != '0) && (int'(i_hand_nbins) <= HIT_BINS) && hand_counts_legal
      && (hand_sum <= HIT_HELD_MAX));
  a_no_excess_hits :
  assert property (@(posedge i_clk) disable iff (in_reset) batch_gone_r <= batch_hits_r);
  a_free_once :
  assert property (@(posedge i_clk) disable iff (in_reset) o_free_valid |-> !freed_r[o_free_entry]);
  a_entries_match :
  assert property (@(posedge i_clk) disable iff (in_reset)
      int'(o_entries) == batch_hits_r - batch_freed_r);
  a_idle_empty :
  assert property (@(posedge i_clk) disable iff (in_reset)
      !busy_r |-> !walking && !rd_pend_r && !hold_valid_r && !beat_valid && (credit_r == '0)
      && (o_entries == '0) && (batch_gone_r == batch_hits_r));
  a_hand_when_idle :
  assert property (@(posedge i_clk) disable iff (in_reset)
      hand |-> !o_busy && (o_entries == '0) && !o_free_valid);

  // Pipeline
  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (in_reset)
      (credit_r <= CREDIT_W'(CREDITS))
      && (32'(beat_count) + 32'(hold_valid_r) + 32'(rd_pend_r) <= 32'(credit_r)));
  a_beat_room :
  assert property (@(posedge i_clk) disable iff (in_reset) hold_leave |-> beat_push_ready);
  a_open_packet_held :
  assert property (@(posedge i_clk) disable iff (in_reset) hold_open |-> hold_valid_r);
  a_read_known :
  assert property (@(posedge i_clk) disable iff (in_reset) o_rd_valid |-> !$isunknown(o_rd_entry));
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pkt_valid && !o_pkt_last);
`endif

endmodule
