// Run, count and token bookkeeping around a merge cell or the merge tree.
// Leaves and root are observed only. Counts and group numbers wrap, so we count the
// elements of one chosen group (i_group, taken modulo 2^GROUP_W) and check on every
// leaf that it never runs 2^GROUP_W - 1 groups ahead of the root. Two tokens are
// followed, each the data element that carries its tag on its own leaf.
module merge_monitor #(
    parameter  int unsigned WAYS    = 2,
    parameter  int unsigned KEY_W   = 4,
    parameter  int unsigned TAG_W   = 3,
    parameter  int unsigned GROUP_W = 3,
    parameter  int unsigned COUNT_W = 4,
    parameter  int unsigned WAIT_W  = 4,
    localparam int unsigned LEAF_W  = (WAYS > 1) ? $clog2(WAYS) : 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [   WAYS-1:0] i_leaf_valid,
    input  logic [   WAYS-1:0] i_leaf_ready,
    input  logic [  KEY_W-1:0] i_leaf_key          [WAYS],
    input  logic [  TAG_W-1:0] i_leaf_tag          [WAYS],
    input  logic [   WAYS-1:0] i_leaf_last,
    input  logic [   WAYS-1:0] i_leaf_empty,
    input  logic               i_root_valid,
    input  logic               i_root_ready,
    input  logic [  KEY_W-1:0] i_root_key,
    input  logic [  TAG_W-1:0] i_root_tag,
    input  logic               i_root_last,
    input  logic               i_root_empty,
    input  logic [GROUP_W-1:0] i_group,
    input  logic [ LEAF_W-1:0] i_token_leaf        [2],
    input  logic [  TAG_W-1:0] i_token_tag         [2],
    // Leaves
    output logic [   WAYS-1:0] o_leaf_xfer,
    output logic [   WAYS-1:0] o_leaf_stall,
    output logic [   WAYS-1:0] o_leaf_open,
    output logic [  KEY_W-1:0] o_leaf_prev_key     [WAYS],
    output logic [GROUP_W-1:0] o_leaf_group        [WAYS],
    output logic [   WAYS-1:0] o_leaf_tag_free,
    output logic [   WAYS-1:0] o_leaf_lead_ok,
    // Root
    output logic               o_root_xfer,
    output logic               o_root_stall,
    output logic               o_root_open,
    output logic [  KEY_W-1:0] o_root_prev_key,
    output logic [GROUP_W-1:0] o_root_group,
    output logic               o_group_end,
    output logic [COUNT_W-1:0] o_root_count_now,
    output logic [COUNT_W-1:0] o_leaf_count_sum,
    output logic               o_leaf_data_any,
    output logic [ WAIT_W-1:0] o_wait,
    // Tokens
    output logic [        1:0] o_token_out,
    output logic [        1:0] o_token_in,
    output logic [        1:0] o_token_done,
    output logic [        1:0] o_token_match,
    output logic [        1:0] o_token_close,
    output logic [  KEY_W-1:0] o_token_key         [2],
    output logic               o_token_same_group
);

  localparam logic [GROUP_W-1:0] LEAD_LIMIT = '1;

  logic [GROUP_W-1:0] leaf_group_r[WAYS];
  logic [COUNT_W-1:0] leaf_count_r[WAYS];
  logic [   WAYS-1:0] leaf_data_r;
  logic [   WAYS-1:0] leaf_open_r;
  logic [  KEY_W-1:0] leaf_prev_key_r[WAYS];

  logic [GROUP_W-1:0] root_group_r;
  logic [COUNT_W-1:0] root_count_r;
  logic               root_open_r;
  logic [  KEY_W-1:0] root_prev_key_r;
  logic [ WAIT_W-1:0] wait_r;

  logic [        1:0] token_in_r;
  logic [        1:0] token_done_r;
  logic [  KEY_W-1:0] token_key_r[2];
  logic [GROUP_W-1:0] token_group_r[2];
  logic [        1:0] token_enter;

  // Transfers
  assign o_leaf_xfer  = i_leaf_valid & i_leaf_ready;
  assign o_leaf_stall = i_leaf_valid & ~i_leaf_ready;
  assign o_root_xfer  = i_root_valid && i_root_ready;
  assign o_root_stall = i_root_valid && !i_root_ready;

  // Leaf state
  always_comb begin
    for (int leaf = 0; leaf < WAYS; leaf++) begin
      o_leaf_open[leaf] = leaf_open_r[leaf];
      o_leaf_prev_key[leaf] = leaf_prev_key_r[leaf];
      o_leaf_group[leaf] = leaf_group_r[leaf];
      o_leaf_lead_ok[leaf] = GROUP_W'(leaf_group_r[leaf] - root_group_r) != LEAD_LIMIT;
    end
  end

  // Group totals
  always_comb begin
    o_leaf_count_sum = '0;
    for (int leaf = 0; leaf < WAYS; leaf++) begin
      o_leaf_count_sum = o_leaf_count_sum + leaf_count_r[leaf];
    end
  end

  assign o_leaf_data_any = |leaf_data_r;
  assign o_root_open = root_open_r;
  assign o_root_prev_key = root_prev_key_r;
  assign o_root_group = root_group_r;
  assign o_group_end = o_root_xfer && i_root_last && (root_group_r == i_group);
  assign o_root_count_now = root_count_r + COUNT_W'(!i_root_empty);
  assign o_wait = wait_r;

  // Tokens
  // A token tag on a data element is legal only on the token's own leaf, and only
  // while that token is idle, so each followed element is unique in flight.
  always_comb begin
    for (int leaf = 0; leaf < WAYS; leaf++) begin
      o_leaf_tag_free[leaf] = 1'b1;
      for (int t = 0; t < 2; t++) begin
        if (!i_leaf_empty[leaf] && i_leaf_tag[leaf] == i_token_tag[t]
            && (LEAF_W'(leaf) != i_token_leaf[t] || token_in_r[t] || token_done_r[t])) begin
          o_leaf_tag_free[leaf] = 1'b0;
        end
      end
    end
    for (int t = 0; t < 2; t++) begin
      token_enter[t] = o_leaf_xfer[i_token_leaf[t]] && !i_leaf_empty[i_token_leaf[t]]
          && (i_leaf_tag[i_token_leaf[t]] == i_token_tag[t]) && !token_in_r[t] && !token_done_r[t];
      o_token_out[t] = o_root_xfer && !i_root_empty && (i_root_tag == i_token_tag[t]);
      o_token_match[t] = (i_root_key == token_key_r[t]) && (root_group_r == token_group_r[t]);
      o_token_close[t] = o_root_xfer && i_root_last && (root_group_r == token_group_r[t])
          && (token_in_r[t] || token_done_r[t]);
    end
  end

  assign o_token_in = token_in_r;
  assign o_token_done = token_done_r;
  assign o_token_key = token_key_r;
  assign o_token_same_group = token_group_r[0] == token_group_r[1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int leaf = 0; leaf < WAYS; leaf++) begin
        leaf_group_r[leaf] <= '0;
        leaf_count_r[leaf] <= '0;
      end
      leaf_data_r  <= '0;
      leaf_open_r  <= '0;
      root_group_r <= '0;
      root_count_r <= '0;
      root_open_r  <= 1'b0;
      wait_r       <= '0;
      token_in_r   <= '0;
      token_done_r <= '0;
    end else begin
      for (int leaf = 0; leaf < WAYS; leaf++) begin
        if (o_leaf_xfer[leaf]) begin
          leaf_open_r[leaf] <= !i_leaf_last[leaf];
          leaf_prev_key_r[leaf] <= i_leaf_key[leaf];
          if (i_leaf_last[leaf]) begin
            leaf_group_r[leaf] <= leaf_group_r[leaf] + 1'b1;
          end
          if (i_leaf_last[leaf] && (leaf_group_r[leaf] + 1'b1 == i_group)) begin
            leaf_count_r[leaf] <= '0;
            leaf_data_r[leaf]  <= 1'b0;
          end else if (!i_leaf_empty[leaf] && (leaf_group_r[leaf] == i_group)) begin
            leaf_count_r[leaf] <= leaf_count_r[leaf] + 1'b1;
            leaf_data_r[leaf]  <= 1'b1;
          end
        end
      end

      if (o_root_xfer) begin
        root_open_r <= !i_root_last;
        root_prev_key_r <= i_root_key;
        if (i_root_last) begin
          root_group_r <= root_group_r + 1'b1;
        end
        if (i_root_last && (root_group_r + 1'b1 == i_group)) begin
          root_count_r <= '0;
        end else if (root_group_r == i_group) begin
          root_count_r <= o_root_count_now;
        end
      end

      // Cycles without a root transfer, saturating
      if (o_root_xfer) begin
        wait_r <= '0;
      end else if (wait_r != '1) begin
        wait_r <= wait_r + 1'b1;
      end

      for (int t = 0; t < 2; t++) begin
        if (token_enter[t]) begin
          token_in_r[t] <= 1'b1;
          token_key_r[t] <= i_leaf_key[i_token_leaf[t]];
          token_group_r[t] <= leaf_group_r[i_token_leaf[t]];
        end else if (o_token_out[t]) begin
          token_in_r[t] <= 1'b0;
          token_done_r[t] <= 1'b1;
        end
        if (o_token_close[t]) begin
          token_in_r[t] <= 1'b0;
          token_done_r[t] <= 1'b0;
        end
      end
    end
  end

endmodule
