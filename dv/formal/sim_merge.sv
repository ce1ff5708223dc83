// Random-stimulus run of the merge proof rules for one cell (WAYS = 2) or the tree (WAYS = 8)
module sim_merge #(
    parameter  int unsigned WAYS       = 2,
    parameter  int unsigned KEY_W      = 4,
    parameter  int unsigned TAG_W      = 3,
    parameter  int unsigned GROUP_W    = 3,
    parameter  int unsigned COUNT_W    = 4,
    parameter  int unsigned WAIT_BOUND = 4,
    parameter  int unsigned READY_GAP  = 2,
    parameter  int unsigned CYCLES     = 200000,
    localparam int unsigned LEAF_W     = $clog2(WAYS)
);

  localparam int unsigned WAIT_W = 5;
  localparam int unsigned ELEM_W = KEY_W + TAG_W + 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic progress = 1'b0;
  logic progress_check = 1'b0;

  logic [WAYS-1:0] leaf_valid;
  logic [KEY_W-1:0] leaf_key[WAYS];
  logic [TAG_W-1:0] leaf_tag[WAYS];
  logic [WAYS-1:0] leaf_last;
  logic [WAYS-1:0] leaf_empty;
  logic [WAYS-1:0] leaf_ready;
  logic root_valid;
  logic root_ready;
  logic [KEY_W-1:0] root_key;
  logic [TAG_W-1:0] root_tag;
  logic root_last;
  logic root_empty;

  logic [GROUP_W-1:0] group;
  logic [TAG_W-1:0] token_tag[2];
  logic [LEAF_W-1:0] token_leaf[2];

  logic [WAYS-1:0] leaf_xfer;
  logic [WAYS-1:0] leaf_stall;
  logic [WAYS-1:0] leaf_open;
  logic [KEY_W-1:0] leaf_prev_key[WAYS];
  logic [GROUP_W-1:0] leaf_group[WAYS];
  logic [WAYS-1:0] leaf_tag_free;
  logic [WAYS-1:0] leaf_lead_ok;
  logic root_xfer;
  logic root_stall;
  logic root_open;
  logic [KEY_W-1:0] root_prev_key;
  logic [GROUP_W-1:0] root_group;
  logic group_end;
  logic [COUNT_W-1:0] root_count_now;
  logic [COUNT_W-1:0] leaf_count_sum;
  logic leaf_data_any;
  logic [WAIT_W-1:0] wait_cycles;
  logic [1:0] token_out;
  logic [1:0] token_in;
  logic [1:0] token_done;
  logic [1:0] token_match;
  logic [1:0] token_close;
  logic [KEY_W-1:0] token_key[2];
  logic token_same_group;

  logic [WAYS-1:0][ELEM_W-1:0] leaf_elem;
  logic [ELEM_W-1:0] root_elem;
  int unsigned run_left[WAYS];
  logic sparse = 1'b0;

  int unsigned groups_seen = 0;
  int unsigned markers_seen = 0;
  int unsigned tokens_seen = 0;
  int unsigned ties_seen = 0;

  always #5 clk = ~clk;

  if (WAYS == 2) begin : g_cell
    ath_merge_cell #(
        .KEY_W(KEY_W),
        .TAG_W(TAG_W)
    ) u_dut (
        .i_clk        (clk),
        .i_rst_n      (rst_n),
        .i_left_valid (leaf_valid[0]),
        .o_left_ready (leaf_ready[0]),
        .i_left_key   (leaf_key[0]),
        .i_left_tag   (leaf_tag[0]),
        .i_left_last  (leaf_last[0]),
        .i_left_empty (leaf_empty[0]),
        .i_right_valid(leaf_valid[1]),
        .o_right_ready(leaf_ready[1]),
        .i_right_key  (leaf_key[1]),
        .i_right_tag  (leaf_tag[1]),
        .i_right_last (leaf_last[1]),
        .i_right_empty(leaf_empty[1]),
        .o_out_valid  (root_valid),
        .i_out_ready  (root_ready),
        .o_out_key    (root_key),
        .o_out_tag    (root_tag),
        .o_out_last   (root_last),
        .o_out_empty  (root_empty)
    );
  end else begin : g_tree
    ath_merge #(
        .KEY_W(KEY_W),
        .TAG_W(TAG_W)
    ) u_dut (
        .i_clk       (clk),
        .i_rst_n     (rst_n),
        .i_leaf_valid(leaf_valid),
        .o_leaf_ready(leaf_ready),
        .i_leaf_key  (leaf_key),
        .i_leaf_tag  (leaf_tag),
        .i_leaf_last (leaf_last),
        .i_leaf_empty(leaf_empty),
        .o_root_valid(root_valid),
        .i_root_ready(root_ready),
        .o_root_key  (root_key),
        .o_root_tag  (root_tag),
        .o_root_last (root_last),
        .o_root_empty(root_empty)
    );
  end

  merge_monitor #(
      .WAYS   (WAYS),
      .KEY_W  (KEY_W),
      .TAG_W  (TAG_W),
      .GROUP_W(GROUP_W),
      .COUNT_W(COUNT_W),
      .WAIT_W (WAIT_W)
  ) u_monitor (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_leaf_valid      (leaf_valid),
      .i_leaf_ready      (leaf_ready),
      .i_leaf_key        (leaf_key),
      .i_leaf_tag        (leaf_tag),
      .i_leaf_last       (leaf_last),
      .i_leaf_empty      (leaf_empty),
      .i_root_valid      (root_valid),
      .i_root_ready      (root_ready),
      .i_root_key        (root_key),
      .i_root_tag        (root_tag),
      .i_root_last       (root_last),
      .i_root_empty      (root_empty),
      .i_group           (group),
      .i_token_leaf      (token_leaf),
      .i_token_tag       (token_tag),
      .o_leaf_xfer       (leaf_xfer),
      .o_leaf_stall      (leaf_stall),
      .o_leaf_open       (leaf_open),
      .o_leaf_prev_key   (leaf_prev_key),
      .o_leaf_group      (leaf_group),
      .o_leaf_tag_free   (leaf_tag_free),
      .o_leaf_lead_ok    (leaf_lead_ok),
      .o_root_xfer       (root_xfer),
      .o_root_stall      (root_stall),
      .o_root_open       (root_open),
      .o_root_prev_key   (root_prev_key),
      .o_root_group      (root_group),
      .o_group_end       (group_end),
      .o_root_count_now  (root_count_now),
      .o_leaf_count_sum  (leaf_count_sum),
      .o_leaf_data_any   (leaf_data_any),
      .o_wait            (wait_cycles),
      .o_token_out       (token_out),
      .o_token_in        (token_in),
      .o_token_done      (token_done),
      .o_token_match     (token_match),
      .o_token_close     (token_close),
      .o_token_key       (token_key),
      .o_token_same_group(token_same_group)
  );

  always_comb begin
    for (int leaf = 0; leaf < WAYS; leaf++) begin
      leaf_elem[leaf] = {leaf_key[leaf], leaf_tag[leaf], leaf_last[leaf], leaf_empty[leaf]};
    end
    root_elem = {root_key, root_tag, root_last, root_empty};
  end

  // Choices
  initial begin
    group = GROUP_W'($urandom);
    token_leaf[0] = LEAF_W'($urandom_range(WAYS - 2));
    token_leaf[1] = LEAF_W'($urandom_range(WAYS - 1, 32'(token_leaf[0]) + 1));
    token_tag[0] = TAG_W'($urandom);
    token_tag[1] = token_tag[0] + TAG_W'($urandom_range((1 << TAG_W) - 1, 1));
  end

  // A token entering at this edge is busy already
  function automatic logic token_busy(input int t);
    return token_in[t] || token_done[t] || (leaf_xfer[token_leaf[t]] && !leaf_empty[token_leaf[t]]
        && leaf_tag[token_leaf[t]] == token_tag[t]);
  endfunction

  // Tag for a new element, a token tag only where it is legal
  function automatic logic [TAG_W-1:0] pick_tag(input int leaf);
    logic [TAG_W-1:0] tag;
    tag = TAG_W'($urandom);
    for (int t = 0; t < 2; t++) begin
      if (tag == token_tag[t] && (LEAF_W'(leaf) != token_leaf[t] || token_busy(t))) begin
        tag = ~token_tag[0] & ~token_tag[1];
        while (tag == token_tag[0] || tag == token_tag[1]) begin
          tag = tag + 1'b1;
        end
      end
    end
    return tag;
  endfunction

  // Leaf drivers
  // The first element is drawn while reset is asserted, so that in the progress run
  // every leaf is valid from the first cycle after reset, as the proof assumes.
  always_ff @(posedge clk) begin
    for (int leaf = 0; leaf < WAYS; leaf++) begin
      // Next element, a run of up to six or a marker for an empty run
      if (!rst_n || leaf_xfer[leaf]) begin
        if (!rst_n || leaf_last[leaf]) begin
          run_left[leaf] = (sparse && $urandom_range(7) != 0) ? 0 : $urandom_range(6);
          leaf_key[leaf] <= KEY_W'($urandom_range(3));
        end else if (leaf_key[leaf] != '1 && $urandom_range(3) == 0) begin
          leaf_key[leaf] <= leaf_key[leaf] + 1'b1;
        end
        if (run_left[leaf] == 0) begin
          leaf_empty[leaf] <= 1'b1;
          leaf_last[leaf]  <= 1'b1;
        end else begin
          run_left[leaf] = run_left[leaf] - 1;
          leaf_empty[leaf] <= 1'b0;
          leaf_last[leaf]  <= run_left[leaf] == 0;
        end
        leaf_tag[leaf] <= pick_tag(leaf);
      end

      if (!rst_n) begin
        leaf_valid[leaf] <= progress;
      end else if (!leaf_stall[leaf]) begin
        leaf_valid[leaf] <= progress || ($urandom_range(3) != 0);
      end
    end
  end

  // Stretches of mostly empty runs, so that every leaf of a tree group can be empty
  always_ff @(posedge clk) begin
    if ($urandom_range(999) == 0) begin
      sparse <= !sparse;
    end
  end

  // Root sink, never low for READY_GAP cycles in a row while progress is checked
  always_ff @(posedge clk) begin
    if (progress) begin
      root_ready <= (READY_GAP < 2) || !root_ready || ($urandom_range(1) == 0);
    end else begin
      root_ready <= $urandom_range(3) != 0;
    end
  end

  // Input rules
  for (genvar leaf = 0; leaf < WAYS; leaf++) begin : g_leaf_rules
    m_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        leaf_valid[leaf] && !leaf_ready[leaf] |=> leaf_valid[leaf] && $stable(leaf_elem[leaf]));
    m_sorted :
    assert property (@(posedge clk) disable iff (!rst_n)
        leaf_valid[leaf] && leaf_open[leaf] |-> !leaf_empty[leaf] && leaf_key[leaf] >= leaf_prev_key[leaf]);
    m_marker_last :
    assert property (@(posedge clk) disable iff (!rst_n)
        leaf_valid[leaf] && leaf_empty[leaf] |-> leaf_last[leaf]);
    m_token_unique :
    assert property (@(posedge clk) disable iff (!rst_n) leaf_valid[leaf] |-> leaf_tag_free[leaf]);
  end

  // Sorted runs and handshakes out
  p_root_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      root_valid && !root_ready |=> root_valid && $stable(root_elem));
  p_root_sorted :
  assert property (@(posedge clk) disable iff (!rst_n)
      root_xfer && root_open |-> !root_empty && root_key >= root_prev_key);
  p_marker_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      root_xfer && root_empty |-> root_last && !root_open);

  // Counted permutation
  p_group_count :
  assert property (@(posedge clk) disable iff (!rst_n) group_end |-> root_count_now == leaf_count_sum);
  p_group_marker :
  assert property (@(posedge clk) disable iff (!rst_n) group_end |-> root_empty == !leaf_data_any);
  p_group_lead :
  assert property (@(posedge clk) disable iff (!rst_n) &leaf_lead_ok);

  for (genvar t = 0; t < 2; t++) begin : g_token
    p_once :
    assert property (@(posedge clk) disable iff (!rst_n) token_out[t] |-> token_in[t] && token_match[t]);
    p_kept :
    assert property (@(posedge clk) disable iff (!rst_n) token_close[t] && token_in[t] |-> token_out[t]);
  end

  p_tie_left_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      token_out[1] && token_in[0] && token_same_group |-> token_key[1] < token_key[0]);
  p_tie_right_later :
  assert property (@(posedge clk) disable iff (!rst_n)
      token_out[0] && token_done[1] && token_same_group |-> token_key[1] < token_key[0]);

  // Progress
  p_progress :
  assert property (@(posedge clk) disable iff (!rst_n) progress_check |-> wait_cycles <= WAIT_W'(WAIT_BOUND));

  // Traffic counts
  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (group_end) begin
        groups_seen <= groups_seen + 1;
        markers_seen <= markers_seen + 32'(root_empty);
      end
      tokens_seen <= tokens_seen + 32'(token_out[0]) + 32'(token_out[1]);
      if (token_out[1] && token_done[0] && token_same_group && token_key[0] == token_key[1]) begin
        ties_seen <= ties_seen + 1;
      end
    end
  end

  // Random traffic, then a reset and a run with every leaf valid
  initial begin
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    rst_n <= 1'b0;
    progress <= 1'b1;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    progress_check <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    $display("sim_merge WAYS=%0d: %0d groups of the counted group, %0d markers, %0d tokens, %0d ties",
             WAYS, groups_seen, markers_seen, tokens_seen, ties_seen);
    if (groups_seen == 0 || markers_seen == 0 || tokens_seen == 0 || ties_seen == 0) begin
      $fatal(1, "sim_merge: traffic did not reach every case");
    end
    $finish;
  end

endmodule
