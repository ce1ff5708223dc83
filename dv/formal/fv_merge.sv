// Formal harness of one merge cell (WAYS = 2) or the merge tree (WAYS = 8)
module fv_merge #(
    parameter  int unsigned WAYS       = 2,
    parameter  int unsigned KEY_W      = 4,
    parameter  int unsigned TAG_W      = 3,
    parameter  int unsigned GROUP_W    = 3,
    parameter  int unsigned COUNT_W    = 4,
    parameter  bit          PROGRESS   = 1'b0,
    parameter  bit          RUNS       = 1'b1,
    parameter  bit          COUNTS     = 1'b1,
    parameter  bit          TOKENS     = 1'b1,
    parameter  int unsigned READY_GAP  = 1,
    parameter  int unsigned WAIT_BOUND = 4,
    localparam int unsigned LEAF_W     = $clog2(WAYS)
) (
    input logic                            i_clk,
    input logic [WAYS-1:0]                 i_leaf_valid,
    input logic [WAYS-1:0][KEY_W-1:0]      i_leaf_key,
    input logic [WAYS-1:0][TAG_W-1:0]      i_leaf_tag,
    input logic [WAYS-1:0]                 i_leaf_last,
    input logic [WAYS-1:0]                 i_leaf_empty,
    input logic                            i_root_ready,
    input logic [GROUP_W-1:0]              i_group,
    input logic [1:0][TAG_W-1:0]           i_token_tag,
    input logic [1:0][LEAF_W-1:0]          i_token_leaf
);

  localparam int unsigned WAIT_W = 5;
  localparam int unsigned ELEM_W = KEY_W + TAG_W + 2;

  logic [WAYS-1:0] leaf_valid;
  logic [KEY_W-1:0] leaf_key[WAYS];
  logic [TAG_W-1:0] leaf_tag[WAYS];
  logic [WAYS-1:0] leaf_last;
  logic [WAYS-1:0] leaf_empty;
  logic root_ready;

  // Choices, held from the first cycle
  logic [GROUP_W-1:0] group;
  logic [TAG_W-1:0] token_tag[2];
  logic [LEAF_W-1:0] token_leaf[2];

  logic init_r = 1'b1;
  logic rst_n;

  logic [WAYS-1:0] leaf_ready;
  logic root_valid;
  logic [KEY_W-1:0] root_key;
  logic [TAG_W-1:0] root_tag;
  logic root_last;
  logic root_empty;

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

  logic [ELEM_W-1:0] leaf_elem[WAYS];
  logic [ELEM_W-1:0] root_elem;
  logic [WAYS-1:0] leaf_stall_r;
  logic [ELEM_W-1:0] leaf_elem_r[WAYS];
  logic root_stall_r;
  logic [ELEM_W-1:0] root_elem_r;
  logic [WAIT_W-1:0] unready_r;

  logic [GROUP_W+2*(TAG_W+LEAF_W)-1:0] choices_r;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    choices_r <= {i_group, i_token_tag, i_token_leaf};
  end

  assign group = i_group;
  assign token_tag[0] = i_token_tag[0];
  assign token_tag[1] = i_token_tag[1];
  assign token_leaf[0] = i_token_leaf[0];
  assign token_leaf[1] = i_token_leaf[1];

  assign rst_n = !init_r;

  // Free inputs
  always_comb begin
    for (int leaf = 0; leaf < WAYS; leaf++) begin
      leaf_key[leaf] = i_leaf_key[leaf];
      leaf_tag[leaf] = i_leaf_tag[leaf];
    end
  end

  assign leaf_valid = i_leaf_valid;
  assign leaf_last  = i_leaf_last;
  assign leaf_empty = i_leaf_empty;
  assign root_ready = i_root_ready;

  if (WAYS == 2) begin : g_cell
    ath_merge_cell #(
        .KEY_W(KEY_W),
        .TAG_W(TAG_W)
    ) u_dut (
        .i_clk        (i_clk),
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
        .i_clk       (i_clk),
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
      .i_clk             (i_clk),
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

  // Held data
  always_comb begin
    for (int leaf = 0; leaf < WAYS; leaf++) begin
      leaf_elem[leaf] = {leaf_key[leaf], leaf_tag[leaf], leaf_last[leaf], leaf_empty[leaf]};
    end
    root_elem = {root_key, root_tag, root_last, root_empty};
  end

  always_ff @(posedge i_clk) begin
    leaf_stall_r <= rst_n ? leaf_stall : '0;
    root_stall_r <= rst_n && root_stall;
    leaf_elem_r  <= leaf_elem;
    root_elem_r  <= root_elem;
    if (!rst_n || root_ready) begin
      unready_r <= '0;
    end else if (unready_r != '1) begin
      unready_r <= unready_r + 1'b1;
    end
  end

  // Input rules
  always_comb begin
    if (rst_n) begin
      m_choices_held : assume ({i_group, i_token_tag, i_token_leaf} == choices_r);
      m_token_tags : assume (token_tag[0] != token_tag[1]);
      m_token_leaves : assume (token_leaf[0] < token_leaf[1]);
      if (PROGRESS) begin
        m_leaf_valid : assume (&leaf_valid);
        m_root_ready : assume (root_ready || (unready_r < WAIT_W'(READY_GAP - 1)));
      end
    end
  end

  for (genvar leaf = 0; leaf < WAYS; leaf++) begin : g_leaf_rules
    always_comb begin
      if (rst_n) begin
        m_held : assume (!leaf_stall_r[leaf] || (leaf_valid[leaf] && leaf_elem[leaf] == leaf_elem_r[leaf]));
        m_sorted : assume (!leaf_valid[leaf] || !leaf_open[leaf]
            || (!leaf_empty[leaf] && leaf_key[leaf] >= leaf_prev_key[leaf]));
        m_marker_last : assume (!leaf_valid[leaf] || !leaf_empty[leaf] || leaf_last[leaf]);
        m_token_unique : assume (!TOKENS || !leaf_valid[leaf] || leaf_tag_free[leaf]);
      end
    end
  end

  // Sorted runs and handshakes out
  always_comb begin
    if (rst_n && RUNS) begin
      p_root_held : assert (!root_stall_r || (root_valid && root_elem == root_elem_r));
      p_root_sorted : assert (!root_xfer || !root_open || (!root_empty && root_key >= root_prev_key));
      p_marker_alone : assert (!root_xfer || !root_empty || (root_last && !root_open));
    end
  end

  // Counted permutation
  always_comb begin
    if (rst_n && COUNTS) begin
      p_group_count : assert (!group_end || root_count_now == leaf_count_sum);
      p_group_marker : assert (!group_end || root_empty == !leaf_data_any);
      p_group_lead : assert (&leaf_lead_ok);
    end
  end

  // Tokens and ties
  always_comb begin
    if (rst_n && TOKENS) begin
      p_tie_left_first : assert (!(token_out[1] && token_in[0] && token_same_group)
          || token_key[1] < token_key[0]);
      p_tie_right_later : assert (!(token_out[0] && token_done[1] && token_same_group)
          || token_key[1] < token_key[0]);
    end
  end

  for (genvar t = 0; t < 2; t++) begin : g_token
    always_comb begin
      if (rst_n && TOKENS) begin
        p_once : assert (!token_out[t] || (token_in[t] && token_match[t]));
        p_kept : assert (!token_close[t] || !token_in[t] || token_out[t]);
      end
    end
  end

  // Progress
  always_comb begin
    if (rst_n && PROGRESS) begin
      p_progress : assert (wait_cycles <= WAIT_W'(WAIT_BOUND));
    end
  end

  // Traffic
  always_comb begin
    if (rst_n) begin
      c_long_group : cover (group_end && !root_empty && root_count_now >= COUNT_W'(3));
      c_marker_group : cover (group_end && root_empty);
      c_tie : cover (token_out[1] && token_done[0] && token_same_group && token_key[0] == token_key[1]);
      c_right_first : cover (token_out[0] && token_done[1] && token_same_group);
      c_stalls : cover (root_stall && (|leaf_stall));
    end
  end

endmodule
