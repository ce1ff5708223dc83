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
    parameter  bit          HELPERS    = 1'b0,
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

  // Induction helpers
  // We state the invariants of one cell for every cell of the tree. Links are numbered as in
  // ath_merge (root 0, leaves from WAYS - 1), so cell n reads links 2n+1 and 2n+2 and drives
  // link n. Each link remembers its last transfer, its group and what it sent of the counted
  // group, taken from the monitor where the monitor already keeps them.
  if (HELPERS) begin : g_helpers
    localparam int CELLS = int'(WAYS) - 1;
    localparam int LINKS = 2 * int'(WAYS) - 1;
    localparam int SIDES = 2;

    logic [LINKS-1:0] link_valid;
    logic [LINKS-1:0] link_ready;
    logic [KEY_W-1:0] link_key[LINKS];
    logic [LINKS-1:0] link_last;
    logic [LINKS-1:0] link_empty;
    logic [LINKS-1:0] link_open_r;
    logic [KEY_W-1:0] link_key_r[LINKS];
    logic [LINKS-1:0] link_open;
    logic [KEY_W-1:0] link_prev_key[LINKS];
    logic [GROUP_W-1:0] link_group_r[LINKS];
    logic [GROUP_W-1:0] link_group[LINKS];

    logic [COUNT_W-1:0] cell_count[CELLS];
    logic [CELLS-1:0] cell_data;
    logic [COUNT_W-1:0] link_count_r[LINKS];
    logic [LINKS-1:0] link_data_r;
    logic [COUNT_W-1:0] link_count[LINKS];
    logic [LINKS-1:0] link_data;

    localparam int LOCATIONS = 5;
    localparam int OUT_LOC = 4;
    localparam int RANK_W = 4;

    logic [LOCATIONS-1:0] token_at[2][CELLS];
    logic [5:0] token_copies[2];
    logic [CELLS-1:0] on_path[2];
    logic [CELLS-1:0] path_side[2];
    logic [CELLS-1:0] common;
    logic [CELLS-1:0] is_lca;
    logic [1:0] beyond;
    logic [RANK_W-1:0] rank[2];

    logic [KEY_W-1:0] slot_key[CELLS][SIDES][2];
    logic slot_last[CELLS][SIDES][2];
    logic slot_empty[CELLS][SIDES][2];
    logic [TAG_W-1:0] slot_tag[CELLS][SIDES][2];
    logic [1:0] slot_valid[CELLS][SIDES];
    logic [SIDES-1:0] rd_ptr[CELLS];
    logic [SIDES-1:0] done[CELLS];
    logic [1:0] left_le[CELLS][2];
    logic [CELLS-1:0] out_valid;
    logic [KEY_W-1:0] out_key[CELLS];
    logic [CELLS-1:0] out_last;
    logic [CELLS-1:0] out_empty;
    logic [TAG_W-1:0] out_tag[CELLS];

    if (WAYS == 2) begin : g_cell_links
      assign link_valid = {leaf_valid[1], leaf_valid[0], root_valid};
      assign link_ready = {leaf_ready[1], leaf_ready[0], root_ready};
      assign link_key = '{root_key, leaf_key[0], leaf_key[1]};
      assign link_last = {leaf_last[1], leaf_last[0], root_last};
      assign link_empty = {leaf_empty[1], leaf_empty[0], root_empty};
    end else begin : g_tree_links
      assign link_valid = g_tree.u_dut.link_valid;
      assign link_ready = g_tree.u_dut.link_ready;
      assign link_key = g_tree.u_dut.link_key;
      assign link_last = g_tree.u_dut.link_last;
      assign link_empty = g_tree.u_dut.link_empty;
    end

    for (genvar n = 0; n < CELLS; n++) begin : g_cell_state
      for (genvar side = 0; side < SIDES; side++) begin : g_side
        for (genvar i = 0; i < 2; i++) begin : g_slot
          if (WAYS == 2) begin : g_one
            assign slot_key[n][side][i] = g_cell.u_dut.slot_r[side][i].key;
            assign slot_last[n][side][i] = g_cell.u_dut.slot_r[side][i].last;
            assign slot_empty[n][side][i] = g_cell.u_dut.slot_r[side][i].empty;
            assign slot_tag[n][side][i] = g_cell.u_dut.slot_r[side][i].tag;
          end else begin : g_many
            assign slot_key[n][side][i] = g_tree.u_dut.g_cell[n].u_cell.slot_r[side][i].key;
            assign slot_last[n][side][i] = g_tree.u_dut.g_cell[n].u_cell.slot_r[side][i].last;
            assign slot_empty[n][side][i] = g_tree.u_dut.g_cell[n].u_cell.slot_r[side][i].empty;
            assign slot_tag[n][side][i] = g_tree.u_dut.g_cell[n].u_cell.slot_r[side][i].tag;
          end
        end
        if (WAYS == 2) begin : g_one
          assign slot_valid[n][side] = g_cell.u_dut.slot_valid_r[side];
          assign left_le[n][side] = g_cell.u_dut.left_le_r[side];
        end else begin : g_many
          assign slot_valid[n][side] = g_tree.u_dut.g_cell[n].u_cell.slot_valid_r[side];
          assign left_le[n][side] = g_tree.u_dut.g_cell[n].u_cell.left_le_r[side];
        end
      end
      if (WAYS == 2) begin : g_one
        assign rd_ptr[n] = g_cell.u_dut.rd_ptr_r;
        assign done[n] = g_cell.u_dut.done_r;
        assign out_valid[n] = g_cell.u_dut.out_valid_r;
        assign out_key[n] = g_cell.u_dut.out_r.key;
        assign out_last[n] = g_cell.u_dut.out_r.last;
        assign out_empty[n] = g_cell.u_dut.out_r.empty;
        assign out_tag[n] = g_cell.u_dut.out_r.tag;
      end else begin : g_many
        assign rd_ptr[n] = g_tree.u_dut.g_cell[n].u_cell.rd_ptr_r;
        assign done[n] = g_tree.u_dut.g_cell[n].u_cell.done_r;
        assign out_valid[n] = g_tree.u_dut.g_cell[n].u_cell.out_valid_r;
        assign out_key[n] = g_tree.u_dut.g_cell[n].u_cell.out_r.key;
        assign out_last[n] = g_tree.u_dut.g_cell[n].u_cell.out_r.last;
        assign out_empty[n] = g_tree.u_dut.g_cell[n].u_cell.out_r.empty;
        assign out_tag[n] = g_tree.u_dut.g_cell[n].u_cell.out_r.tag;
      end
    end

    always_ff @(posedge i_clk) begin
      for (int l = 0; l < LINKS; l++) begin
        if (!rst_n) begin
          link_open_r[l] <= 1'b0;
          link_group_r[l] <= '0;
        end else if (link_valid[l] && link_ready[l]) begin
          link_open_r[l] <= !link_last[l];
          link_key_r[l] <= link_key[l];
          link_group_r[l] <= link_group_r[l] + GROUP_W'(link_last[l]);
        end
      end
    end

    // Counted-group data sent over each link, kept as the monitor keeps it for the leaves
    always_ff @(posedge i_clk) begin
      for (int l = 0; l < LINKS; l++) begin
        if (!rst_n) begin
          link_count_r[l] <= '0;
          link_data_r[l] <= 1'b0;
        end else if (link_valid[l] && link_ready[l]) begin
          if (link_last[l] && (link_group[l] + 1'b1 == group)) begin
            link_count_r[l] <= '0;
            link_data_r[l] <= 1'b0;
          end else if (!link_empty[l] && link_group[l] == group) begin
            link_count_r[l] <= link_count_r[l] + 1'b1;
            link_data_r[l] <= 1'b1;
          end
        end
      end
    end

    // Paths from the two token leaves, and the cell where they meet
    always_comb begin
      int link;
      for (int t = 0; t < 2; t++) begin
        on_path[t] = '0;
        path_side[t] = '0;
        link = CELLS + int'(token_leaf[t]);
        for (int level = 0; level < LEAF_W; level++) begin
          on_path[t][(link-1)>>1] = 1'b1;
          path_side[t][(link-1)>>1] = (link % 2) == 0;
          link = (link - 1) >> 1;
        end
      end
      common = on_path[0] & on_path[1];
      for (int n = 0; n < CELLS; n++) begin
        is_lca[n] = common[n];
        for (int m = n + 1; m < CELLS; m++) begin
          if (common[m]) begin
            is_lca[n] = 1'b0;
          end
        end
      end
    end

    // A token is beyond the meeting cell once that cell has chosen it. The rank orders the
    // places above that cell, lower ranks leaving the root first.
    always_comb begin
      for (int t = 0; t < 2; t++) begin
        token_copies[t] = '0;
        beyond[t] = token_done[t];
        rank[t] = '0;
        for (int n = CELLS - 1; n >= 0; n--) begin
          for (int k = 0; k < LOCATIONS; k++) begin
            token_copies[t] += 6'(token_at[t][n][k]);
          end
          if (common[n] && (token_at[t][n][OUT_LOC] || (!is_lca[n] && token_at[t][n] != '0))) begin
            beyond[t] = 1'b1;
            rank[t] = RANK_W'(3 * $clog2(n + 2) - 2);
            if (!token_at[t][n][OUT_LOC]) begin
              rank[t] += (token_at[t][n][1] || token_at[t][n][3]) ? RANK_W'(2) : RANK_W'(1);
            end
          end
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        h_token_copies_0 : assert (!TOKENS || token_copies[0] == 6'(token_in[0]));
        h_token_copies_1 : assert (!TOKENS || token_copies[1] == 6'(token_in[1]));
        h_token_done_0 : assert (!TOKENS || !token_done[0] || (!token_in[0]
            && u_monitor.token_group_r[0] == root_group && root_open));
        h_token_done_1 : assert (!TOKENS || !token_done[1] || (!token_in[1]
            && u_monitor.token_group_r[1] == root_group && root_open));
        h_tie_order : assert (!TOKENS || !(beyond[0] && beyond[1] && token_same_group
            && (token_in[0] || token_done[0]) && (token_in[1] || token_done[1])
            && rank[1] < rank[0]) || token_key[1] < token_key[0]);
      end
    end

    always_comb begin
      link_open = link_open_r;
      link_prev_key = link_key_r;
      link_group = link_group_r;
      link_count = link_count_r;
      link_data = link_data_r;
      link_open[0] = root_open;
      link_prev_key[0] = root_prev_key;
      link_group[0] = root_group;
      link_count[0] = u_monitor.root_count_r;
      for (int leaf = 0; leaf < WAYS; leaf++) begin
        link_open[CELLS+leaf] = leaf_open[leaf];
        link_prev_key[CELLS+leaf] = leaf_prev_key[leaf];
        link_group[CELLS+leaf] = leaf_group[leaf];
        link_count[CELLS+leaf] = u_monitor.leaf_count_r[leaf];
        link_data[CELLS+leaf] = u_monitor.leaf_data_r[leaf];
      end
    end

    for (genvar n = 0; n < CELLS; n++) begin : g_cell_rules
      logic group_open;
      logic [KEY_W-1:0] emitted_key;
      logic [SIDES-1:0] marker_head;
      logic [GROUP_W-1:0] emit_group;
      logic [GROUP_W-1:0] head_group[SIDES];
      logic [SIDES-1:0][1:0] side_data;
      logic out_data;

      // The latest element the cell chose, still in its output register or already taken
      assign group_open = out_valid[n] ? !out_last[n] : link_open[n];
      assign emitted_key = out_valid[n] ? out_key[n] : link_prev_key[n];
      assign emit_group = link_group[n] + GROUP_W'(out_valid[n] && out_last[n]);
      assign out_data = out_valid[n] && !out_empty[n] && link_group[n] == group;

      // Token places: head and second of the left side, then of the right side, then the output
      logic [KEY_W-1:0] loc_key[LOCATIONS];
      logic [GROUP_W-1:0] loc_group[LOCATIONS];
      logic [LOCATIONS-1:0] loc_side;
      logic [LOCATIONS-1:0] places[2];

      assign token_at[0][n] = places[0];
      assign token_at[1][n] = places[1];

      always_comb begin
        for (int side = 0; side < SIDES; side++) begin
          for (int k = 0; k < 2; k++) begin
            logic entry;
            logic valid;
            entry = rd_ptr[n][side] ^ 1'(k);
            valid = slot_valid[n][side][entry];
            loc_key[2*side+k] = slot_key[n][side][entry];
            loc_group[2*side+k] = head_group[side]
                + ((k == 1) ? GROUP_W'(slot_last[n][side][rd_ptr[n][side]]) : '0);
            loc_side[2*side+k] = 1'(side);
            for (int t = 0; t < 2; t++) begin
              places[t][2*side+k] = valid && !slot_empty[n][side][entry]
                  && slot_tag[n][side][entry] == token_tag[t];
            end
          end
        end
        loc_key[OUT_LOC] = out_key[n];
        loc_group[OUT_LOC] = link_group[n];
        loc_side[OUT_LOC] = 1'b0;
        for (int t = 0; t < 2; t++) begin
          places[t][OUT_LOC] = out_valid[n] && !out_empty[n] && out_tag[n] == token_tag[t];
        end
      end

      for (genvar t = 0; t < 2; t++) begin : g_token_places
        for (genvar k = 0; k < LOCATIONS; k++) begin : g_place
          always_comb begin
            if (rst_n) begin
              h_token_place : assert (!TOKENS || !token_at[t][n][k] || (token_in[t]
                  && loc_key[k] == token_key[t] && loc_group[k] == u_monitor.token_group_r[t]
                  && on_path[t][n] && (k == OUT_LOC || loc_side[k] == path_side[t][n])));
            end
          end
        end
      end

      always_comb begin
        cell_count[n] = COUNT_W'(out_data);
        for (int side = 0; side < SIDES; side++) begin
          cell_count[n] += COUNT_W'(side_data[side][0]) + COUNT_W'(side_data[side][1]);
        end
        cell_data[n] = out_data || (|side_data);
      end

      // The inputs that reached the counted group sent what is still in the cell plus what
      // the output sent, once the output has reached that group too. After the output has
      // passed the group, and until an input comes round to it again, the output count is
      // the sum of the input counts.
      logic [GROUP_W-1:0] group_ahead;
      logic [SIDES-1:0] fresh;
      logic [COUNT_W-1:0] fresh_count;
      logic fresh_data;
      logic [COUNT_W-1:0] input_count;
      logic input_data;

      always_comb begin
        group_ahead = group - link_group[n];
        fresh_count = '0;
        fresh_data = 1'b0;
        input_count = '0;
        input_data = 1'b0;
        for (int side = 0; side < SIDES; side++) begin
          fresh[side] = GROUP_W'(link_group[2*n+1+side] - link_group[n]) >= group_ahead;
          if (fresh[side]) begin
            fresh_count += link_count[2*n+1+side];
            fresh_data |= link_data[2*n+1+side];
          end
          input_count += link_count[2*n+1+side];
          input_data |= link_data[2*n+1+side];
        end
      end

      always_comb begin
        if (rst_n) begin
          h_count : assert (!COUNTS || (fresh == '0 && group_ahead != '0)
              || fresh_count == cell_count[n] + ((group_ahead == '0) ? link_count[n] : '0));
          h_data : assert (!COUNTS || (fresh == '0 && group_ahead != '0)
              || fresh_data == (cell_data[n] || (group_ahead == '0 && link_data[n])));
          h_passed : assert (!COUNTS || fresh != '0 || group_ahead == '0
              || (input_count == link_count[n] && input_data == link_data[n]));
          h_out_data : assert (!COUNTS || group_ahead != '0 || !link_data[n] || link_open[n]);
        end
      end

      always_comb begin
        if (rst_n) begin
          h_out_sorted : assert (!out_valid[n] || !link_open[n]
              || (!out_empty[n] && out_key[n] >= link_prev_key[n]));
          h_out_marker : assert (!out_valid[n] || !out_empty[n] || (out_last[n] && !link_open[n]));
          h_done_open : assert (done[n] == '0 || group_open);
          h_no_dead : assert (done[n] != 2'b11);
          h_one_marker : assert (!group_open || marker_head != 2'b11);
          h_right_chosen : assert (!TOKENS || !(is_lca[n] && beyond[1]
              && (token_in[1] || token_done[1]) && emit_group == u_monitor.token_group_r[1])
              || emitted_key >= token_key[1]);
          h_right_ahead : assert (!TOKENS || !(is_lca[n] && beyond[1] && !beyond[0]
              && (token_in[1] || token_done[1]) && emit_group == u_monitor.token_group_r[1]
              && !done[n][0]) || (slot_valid[n][0][rd_ptr[n][0]]
              ? (slot_empty[n][0][rd_ptr[n][0]] || slot_key[n][0][rd_ptr[n][0]] > token_key[1])
              : (link_open[2*n+1] && link_prev_key[2*n+1] > token_key[1])));
        end
      end

      for (genvar side = 0; side < SIDES; side++) begin : g_side_rules
        localparam int IN = 2 * n + 1 + side;
        logic head_ptr;
        logic head_valid;
        logic second_valid;
        logic tail_ptr;

        assign head_ptr = rd_ptr[n][side];
        assign head_valid = slot_valid[n][side][head_ptr];
        assign second_valid = slot_valid[n][side][!head_ptr];
        assign tail_ptr = second_valid ? !head_ptr : head_ptr;
        assign marker_head[side] = !done[n][side] && head_valid && slot_empty[n][side][head_ptr];

        // Group of the head, counting back the run ends behind it on the input link
        assign head_group[side] = link_group[IN]
            - GROUP_W'(head_valid && slot_last[n][side][head_ptr])
            - GROUP_W'(second_valid && slot_last[n][side][!head_ptr]);
        assign side_data[side][0] = head_valid && !slot_empty[n][side][head_ptr]
            && head_group[side] == group;
        assign side_data[side][1] = second_valid && !slot_empty[n][side][!head_ptr]
            && head_group[side] + GROUP_W'(slot_last[n][side][head_ptr]) == group;

        always_comb begin
          if (rst_n) begin
            h_order : assert (head_valid || !second_valid);
            h_marker_last : assert ((!head_valid || !slot_empty[n][side][head_ptr]
                || slot_last[n][side][head_ptr]) && (!second_valid
                || !slot_empty[n][side][!head_ptr] || slot_last[n][side][!head_ptr]));
            h_run_order : assert (!head_valid || !second_valid || slot_last[n][side][head_ptr]
                || (!slot_empty[n][side][!head_ptr]
                && slot_key[n][side][!head_ptr] >= slot_key[n][side][head_ptr]));
            h_tail : assert (!head_valid || (slot_key[n][side][tail_ptr] == link_prev_key[IN]
                && slot_last[n][side][tail_ptr] == !link_open[IN]));
            h_head_above : assert (!group_open || done[n][side] || !head_valid
                || slot_empty[n][side][head_ptr] || slot_key[n][side][head_ptr] >= emitted_key);
            h_drained : assert (!group_open || done[n][side] || head_valid || link_open[IN]);
            h_drained_key : assert (!group_open || done[n][side] || head_valid
                || link_prev_key[IN] >= emitted_key);
            h_dead_marker : assert (!done[n][!side] || !head_valid || !slot_empty[n][side][head_ptr]);
            h_group : assert (head_group[side] == emit_group + GROUP_W'(done[n][side]));
          end
        end
      end

      for (genvar i = 0; i < 2; i++) begin : g_left
        for (genvar j = 0; j < 2; j++) begin : g_right
          always_comb begin
            if (rst_n) begin
              h_compare : assert (left_le[n][i][j] == (slot_key[n][0][i] <= slot_key[n][1][j]));
            end
          end
        end
      end
    end
  end

  // Traffic
  always_comb begin
    if (rst_n) begin
      c_long_group : cover (group_end && !root_empty && root_count_now >= COUNT_W'(3));
      c_marker_group : cover (group_end && root_empty);
      c_tie : cover (token_out[1] && token_done[0] && token_same_group && token_key[0] == token_key[1]);
      c_right_first : cover (token_out[0] && token_done[1] && token_same_group);
      // The progress root is never stalled when READY_GAP is 1, so there a leaf stall is enough
      c_stalls : cover ((root_stall || (PROGRESS && READY_GAP == 1)) && (|leaf_stall));
    end
  end

endmodule
