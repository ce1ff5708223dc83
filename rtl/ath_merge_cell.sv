// Two-input streaming merge cell of the sort tree.
// Each input feeds a two-entry buffer whose entries stay in place, and the cell keeps a
// registered key compare for all four pairs of left and right entries, so choosing the
// next output is a mux of flip-flops and no key comparator sits in the select loop.
// The runs of one group are merged with ties to the left, a side whose run has ended
// waits while the other drains, and the final output of the group carries run-last.
module ath_merge_cell #(
    parameter int unsigned KEY_W = 35,
    parameter int unsigned TAG_W = 11
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_left_valid,
    output logic             o_left_ready,
    input  logic [KEY_W-1:0] i_left_key,
    input  logic [TAG_W-1:0] i_left_tag,
    input  logic             i_left_last,
    input  logic             i_left_empty,
    input  logic             i_right_valid,
    output logic             o_right_ready,
    input  logic [KEY_W-1:0] i_right_key,
    input  logic [TAG_W-1:0] i_right_tag,
    input  logic             i_right_last,
    input  logic             i_right_empty,
    output logic             o_out_valid,
    input  logic             i_out_ready,
    output logic [KEY_W-1:0] o_out_key,
    output logic [TAG_W-1:0] o_out_tag,
    output logic             o_out_last,
    output logic             o_out_empty
);

  localparam int SIDES = 2;
  localparam int LEFT = 0;
  localparam int RIGHT = 1;
  localparam int DEPTH = 2;
  localparam int GROUP_W = 4;
  localparam int GROUPS = (int'(KEY_W) + GROUP_W - 1) / GROUP_W;
  localparam int WIDE_W = GROUPS * GROUP_W;

  typedef logic [KEY_W-1:0] key_t;

  typedef struct packed {
    logic             empty;
    logic             last;
    key_t             key;
    logic [TAG_W-1:0] tag;
  } elem_t;

  // Less-or-equal as a look-ahead tree. Inside each 4-bit group the borrow is a flat
  // sum of products, and the group results combine pairwise in log2(GROUPS) levels.
  function automatic logic key_le(input key_t a, input key_t b);
    logic [WIDE_W-1:0] a_wide;
    logic [WIDE_W-1:0] b_wide;
    logic [WIDE_W-1:0] bit_lt;
    logic [WIDE_W-1:0] bit_eq;
    logic [GROUPS-1:0] lt;
    logic [GROUPS-1:0] eq;

    a_wide = WIDE_W'(a);
    b_wide = WIDE_W'(b);
    bit_lt = ~a_wide & b_wide;
    bit_eq = ~(a_wide ^ b_wide);

    // Group compare
    for (int g = 0; g < GROUPS; g++) begin
      lt[g] = 1'b0;
      eq[g] = 1'b1;
      for (int i = GROUP_W - 1; i >= 0; i--) begin
        lt[g] = lt[g] | (eq[g] & bit_lt[g*GROUP_W+i]);
        eq[g] = eq[g] & bit_eq[g*GROUP_W+i];
      end
    end

    // Group tree
    for (int span = 1; span < GROUPS; span = span * 2) begin
      for (int g = 0; g + span < GROUPS; g = g + 2 * span) begin
        lt[g] = lt[g+span] | (eq[g+span] & lt[g]);
        eq[g] = eq[g+span] & eq[g];
      end
    end

    return lt[0] | eq[0];
  endfunction

  elem_t             in_elem       [SIDES];
  logic  [SIDES-1:0] in_valid;
  logic  [SIDES-1:0] in_ready;
  logic  [SIDES-1:0] push;
  logic  [SIDES-1:0] pop;

  elem_t             slot_r        [SIDES] [DEPTH];
  logic  [DEPTH-1:0] slot_valid_r  [SIDES];
  logic  [DEPTH-1:0] slot_valid_nxt[SIDES];
  logic  [SIDES-1:0] rd_ptr_r;
  logic  [SIDES-1:0] rd_ptr_nxt;
  logic  [SIDES-1:0] wr_ptr;
  key_t              key_nxt       [SIDES] [DEPTH];
  logic  [DEPTH-1:0] left_le_r     [DEPTH];
  logic  [DEPTH-1:0] left_le_nxt   [DEPTH];

  elem_t             head          [SIDES];
  logic  [SIDES-1:0] head_valid;
  logic  [SIDES-1:0] settled;
  logic  [SIDES-1:0] is_data;
  logic  [SIDES-1:0] is_marker;
  logic  [SIDES-1:0] done_r;
  logic  [SIDES-1:0] done_nxt;
  logic              head_left_le;
  logic              take_left;
  logic              take_right;
  logic              take_marker;
  logic              final_out;
  logic              out_free;
  logic              emit;

  elem_t             out_r;
  elem_t             out_nxt;
  logic              out_valid_r;
  logic              out_valid_nxt;

  assign in_valid[LEFT] = i_left_valid;
  assign in_elem[LEFT] = '{
          empty: i_left_empty,
          last: i_left_last,
          key: i_left_key,
          tag: i_left_tag
      };
  assign in_valid[RIGHT] = i_right_valid;
  assign in_elem[RIGHT] = '{
          empty: i_right_empty,
          last: i_right_last,
          key: i_right_key,
          tag: i_right_tag
      };

  // Input buffers
  // Ready is gated with reset because the slot flags are cleared only at the first
  // clock edge of reset.
  always_comb begin
    for (int s = 0; s < SIDES; s++) begin
      in_ready[s] = i_rst_n && !(&slot_valid_r[s]);
      push[s] = in_valid[s] && in_ready[s];
      wr_ptr[s] = rd_ptr_r[s] ^ slot_valid_r[s][rd_ptr_r[s]];
      rd_ptr_nxt[s] = rd_ptr_r[s] ^ pop[s];
      slot_valid_nxt[s] = slot_valid_r[s];
      if (pop[s]) begin
        slot_valid_nxt[s][rd_ptr_r[s]] = 1'b0;
      end
      if (push[s]) begin
        slot_valid_nxt[s][wr_ptr[s]] = 1'b1;
      end
    end
  end

  assign o_left_ready  = in_ready[LEFT];
  assign o_right_ready = in_ready[RIGHT];

  // Look-ahead compares
  // Each compare sees the value its two entries will hold after this edge, so the
  // registered bit always matches the stored keys and any pop can use it at once.
  always_comb begin
    for (int s = 0; s < SIDES; s++) begin
      for (int i = 0; i < DEPTH; i++) begin
        key_nxt[s][i] = (push[s] && (wr_ptr[s] == 1'(i))) ? in_elem[s].key : slot_r[s][i].key;
      end
    end
    for (int i = 0; i < DEPTH; i++) begin
      for (int j = 0; j < DEPTH; j++) begin
        left_le_nxt[i][j] = key_le(key_nxt[LEFT][i], key_nxt[RIGHT][j]);
      end
    end
  end

  // Head state
  always_comb begin
    for (int s = 0; s < SIDES; s++) begin
      head[s] = slot_r[s][rd_ptr_r[s]];
      head_valid[s] = slot_valid_r[s][rd_ptr_r[s]];
      settled[s] = done_r[s] || head_valid[s];
      is_data[s] = !done_r[s] && head_valid[s] && !head[s].empty;
      is_marker[s] = !done_r[s] && head_valid[s] && head[s].empty;
    end
  end

  assign head_left_le = left_le_r[rd_ptr_r[LEFT]][rd_ptr_r[RIGHT]];

  // Select
  assign take_left = is_data[LEFT] && (!is_data[RIGHT] || head_left_le);
  assign take_right = is_data[RIGHT] && !take_left;
  assign take_marker = is_marker[LEFT] && is_marker[RIGHT];
  assign out_free = !out_valid_r || i_out_ready;
  assign emit = out_free && (&settled) && (take_left || take_right || take_marker);

  // The group ends with this output when the other side has nothing left to give
  always_comb begin
    if (take_left) begin
      final_out = head[LEFT].last && !is_data[RIGHT];
    end else if (take_right) begin
      final_out = head[RIGHT].last && !is_data[LEFT];
    end else begin
      final_out = 1'b1;
    end
  end

  // An empty-run marker leaves together with the final output of the other side
  assign pop[LEFT] = emit && (take_left || take_marker ||
                              (take_right && final_out && is_marker[LEFT]));
  assign pop[RIGHT] = emit && (take_right || take_marker ||
                               (take_left && final_out && is_marker[RIGHT]));

  // Run end
  always_comb begin
    done_nxt = done_r;
    if (emit && final_out) begin
      done_nxt = '0;
    end else if (emit && take_left && head[LEFT].last) begin
      done_nxt[LEFT] = 1'b1;
    end else if (emit && take_right && head[RIGHT].last) begin
      done_nxt[RIGHT] = 1'b1;
    end
  end

  // Output register
  always_comb begin
    out_nxt = take_right ? head[RIGHT] : head[LEFT];
    out_nxt.last = final_out;
    out_valid_nxt = emit || (out_valid_r && !i_out_ready);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < SIDES; s++) begin
        slot_valid_r[s] <= '0;
      end
      rd_ptr_r    <= '0;
      done_r      <= '0;
      out_valid_r <= 1'b0;
    end else begin
      for (int s = 0; s < SIDES; s++) begin
        slot_valid_r[s] <= slot_valid_nxt[s];
      end
      rd_ptr_r    <= rd_ptr_nxt;
      done_r      <= done_nxt;
      out_valid_r <= out_valid_nxt;
    end
  end

  // Data path is not reset
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SIDES; s++) begin
      if (push[s]) begin
        slot_r[s][wr_ptr[s]] <= in_elem[s];
      end
    end
    left_le_r <= left_le_nxt;
    // Loading whenever the register is free keeps the select off the 48 enables
    if (out_free) begin
      out_r <= out_nxt;
    end
  end

  assign o_out_valid = out_valid_r;
  assign o_out_key   = out_r.key;
  assign o_out_tag   = out_r.tag;
  assign o_out_last  = out_r.last;
  assign o_out_empty = out_r.empty;

`ifndef SYNTHESIS
  // Sampled, so that every simulator disables the same attempts around a one-cycle reset
  // verilog_format: off
  let in_reset = !$sampled(i_rst_n);
  // verilog_format: on

  // Assertion bookkeeping
  // Counts are kept per group in a ring of eight slots per side. The buffers keep an
  // input within three groups of the output, and a_group_lead checks that it never wraps.
  localparam int COUNT_W = 16;
  localparam int GROUP_SLOTS = 8;
  localparam int GROUP_IDX_W = 3;

  logic [SIDES-1:0] in_xfer;
  logic out_xfer;
  logic [COUNT_W-1:0] in_group_r[SIDES];
  logic [COUNT_W-1:0] out_group_r;
  logic [GROUP_IDX_W-1:0] in_slot[SIDES];
  logic [GROUP_IDX_W-1:0] out_slot;
  logic [COUNT_W-1:0] in_count_r[SIDES][GROUP_SLOTS];
  logic [COUNT_W-1:0] out_count_r;
  logic [COUNT_W-1:0] out_count_now;
  logic [COUNT_W-1:0] in_count_sum;
  key_t in_prev_key_r[SIDES];
  logic [SIDES-1:0] in_open_r;
  key_t out_prev_key_r;
  logic out_open_r;

  assign in_xfer = in_valid & in_ready;
  assign out_xfer = o_out_valid && i_out_ready;
  assign out_count_now = out_count_r + COUNT_W'(!o_out_empty);
  assign in_slot[LEFT] = in_group_r[LEFT][GROUP_IDX_W-1:0];
  assign in_slot[RIGHT] = in_group_r[RIGHT][GROUP_IDX_W-1:0];
  assign out_slot = out_group_r[GROUP_IDX_W-1:0];
  assign in_count_sum = in_count_r[LEFT][out_slot] + in_count_r[RIGHT][out_slot];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < SIDES; s++) begin
        in_group_r[s] <= '0;
        for (int g = 0; g < GROUP_SLOTS; g++) begin
          in_count_r[s][g] <= '0;
        end
      end
      in_open_r   <= '0;
      out_group_r <= '0;
      out_count_r <= '0;
      out_open_r  <= 1'b0;
    end else begin
      for (int s = 0; s < SIDES; s++) begin
        if (out_xfer && o_out_last) begin
          in_count_r[s][out_slot] <= '0;
        end
        if (in_xfer[s]) begin
          if (!in_elem[s].empty) begin
            in_count_r[s][in_slot[s]] <= in_count_r[s][in_slot[s]] + 1'b1;
          end
          if (in_elem[s].last) begin
            in_group_r[s] <= in_group_r[s] + 1'b1;
          end
          in_open_r[s] <= !in_elem[s].last;
          in_prev_key_r[s] <= in_elem[s].key;
        end
      end
      if (out_xfer) begin
        out_prev_key_r <= o_out_key;
        out_open_r <= !o_out_last;
        out_count_r <= o_out_last ? '0 : out_count_now;
        if (o_out_last) begin
          out_group_r <= out_group_r + 1'b1;
        end
      end
    end
  end

  // Handshakes
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_out_valid && !i_out_ready |=> o_out_valid &&
      $stable(
      {o_out_key, o_out_tag, o_out_last, o_out_empty}
  ));
  a_left_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_left_valid && !o_left_ready |=> i_left_valid &&
      $stable(
      {i_left_key, i_left_tag, i_left_last, i_left_empty}
  ));
  a_right_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_right_valid && !o_right_ready |=> i_right_valid &&
      $stable(
      {i_right_key, i_right_tag, i_right_last, i_right_empty}
  ));
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_left_ready && !o_right_ready);

  // Input runs
  a_left_sorted :
  assert property (@(posedge i_clk) disable iff (in_reset)
      in_xfer[LEFT] && in_open_r[LEFT] |-> !i_left_empty && i_left_key >= in_prev_key_r[LEFT]);
  a_right_sorted :
  assert property (@(posedge i_clk) disable iff (in_reset)
      in_xfer[RIGHT] && in_open_r[RIGHT] |-> !i_right_empty && i_right_key >= in_prev_key_r[RIGHT]);
  a_left_marker_last :
  assert property (@(posedge i_clk) disable iff (in_reset)
      in_xfer[LEFT] && i_left_empty |-> i_left_last);
  a_right_marker_last :
  assert property (@(posedge i_clk) disable iff (in_reset)
      in_xfer[RIGHT] && i_right_empty |-> i_right_last);

  // Output runs
  a_out_sorted :
  assert property (@(posedge i_clk) disable iff (in_reset)
      out_xfer && out_open_r |-> !o_out_empty && o_out_key >= out_prev_key_r);
  a_group_count :
  assert property (@(posedge i_clk) disable iff (in_reset)
      out_xfer && o_out_last |-> out_count_now == in_count_sum);
  a_group_lead :
  assert property (@(posedge i_clk) disable iff (in_reset)
      (in_group_r[LEFT] - out_group_r < COUNT_W'(GROUP_SLOTS)) &&
      (in_group_r[RIGHT] - out_group_r < COUNT_W'(GROUP_SLOTS)));
  a_marker_alone :
  assert property (@(posedge i_clk) disable iff (in_reset)
      out_xfer && o_out_empty |-> o_out_last && out_count_r == '0);

  // Select state
  a_compare_matches :
  assert property (@(posedge i_clk) disable iff (in_reset)
      (left_le_r[0][0] == (slot_r[LEFT][0].key <= slot_r[RIGHT][0].key)) &&
      (left_le_r[0][1] == (slot_r[LEFT][0].key <= slot_r[RIGHT][1].key)) &&
      (left_le_r[1][0] == (slot_r[LEFT][1].key <= slot_r[RIGHT][0].key)) &&
      (left_le_r[1][1] == (slot_r[LEFT][1].key <= slot_r[RIGHT][1].key)));
  a_no_dead_state :
  assert property (@(posedge i_clk) disable iff (in_reset)
      !(&done_r) && !(done_r[LEFT] && is_marker[RIGHT]) && !(done_r[RIGHT] && is_marker[LEFT]));
  a_buffer_order :
  assert property (@(posedge i_clk) disable iff (in_reset)
      (slot_valid_r[LEFT][rd_ptr_r[LEFT]] || !slot_valid_r[LEFT][!rd_ptr_r[LEFT]]) &&
      (slot_valid_r[RIGHT][rd_ptr_r[RIGHT]] || !slot_valid_r[RIGHT][!rd_ptr_r[RIGHT]]));
`endif

endmodule
