// Eight-way merge tree built from seven two-input cells in three levels.
// Links are numbered as a heap with the root at 0, so cell n reads links 2n+1 (left,
// lower leaves) and 2n+2 (right) and the leaves occupy links 7 to 14 in order. Each
// leaf presents one run or one empty-run marker per group, and the root gives the
// stable merge of the group, or a single marker when every leaf was empty.
module ath_merge #(
    parameter  int unsigned KEY_W = 35,
    parameter  int unsigned TAG_W = 11,
    localparam int unsigned WAYS  = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [ WAYS-1:0] i_leaf_valid,
    output logic [ WAYS-1:0] o_leaf_ready,
    input  logic [KEY_W-1:0] i_leaf_key  [WAYS],
    input  logic [TAG_W-1:0] i_leaf_tag  [WAYS],
    input  logic [ WAYS-1:0] i_leaf_last,
    input  logic [ WAYS-1:0] i_leaf_empty,
    output logic             o_root_valid,
    input  logic             i_root_ready,
    output logic [KEY_W-1:0] o_root_key,
    output logic [TAG_W-1:0] o_root_tag,
    output logic             o_root_last,
    output logic             o_root_empty
);

  localparam int CELLS = int'(WAYS) - 1;
  localparam int LINKS = 2 * int'(WAYS) - 1;
  localparam int FIRST_LEAF = CELLS;

  logic [LINKS-1:0] link_valid;
  logic [LINKS-1:0] link_ready;
  logic [KEY_W-1:0] link_key[LINKS];
  logic [TAG_W-1:0] link_tag[LINKS];
  logic [LINKS-1:0] link_last;
  logic [LINKS-1:0] link_empty;

  // Leaves
  for (genvar leaf = 0; leaf < WAYS; leaf++) begin : g_leaf
    assign link_valid[FIRST_LEAF+leaf] = i_leaf_valid[leaf];
    assign o_leaf_ready[leaf]          = link_ready[FIRST_LEAF+leaf];
    assign link_key[FIRST_LEAF+leaf]   = i_leaf_key[leaf];
    assign link_tag[FIRST_LEAF+leaf]   = i_leaf_tag[leaf];
    assign link_last[FIRST_LEAF+leaf]  = i_leaf_last[leaf];
    assign link_empty[FIRST_LEAF+leaf] = i_leaf_empty[leaf];
  end

  // Cells
  for (genvar node = 0; node < CELLS; node++) begin : g_cell
    ath_merge_cell #(
        .KEY_W(KEY_W),
        .TAG_W(TAG_W)
    ) u_cell (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_left_valid (link_valid[2*node+1]),
        .o_left_ready (link_ready[2*node+1]),
        .i_left_key   (link_key[2*node+1]),
        .i_left_tag   (link_tag[2*node+1]),
        .i_left_last  (link_last[2*node+1]),
        .i_left_empty (link_empty[2*node+1]),
        .i_right_valid(link_valid[2*node+2]),
        .o_right_ready(link_ready[2*node+2]),
        .i_right_key  (link_key[2*node+2]),
        .i_right_tag  (link_tag[2*node+2]),
        .i_right_last (link_last[2*node+2]),
        .i_right_empty(link_empty[2*node+2]),
        .o_out_valid  (link_valid[node]),
        .i_out_ready  (link_ready[node]),
        .o_out_key    (link_key[node]),
        .o_out_tag    (link_tag[node]),
        .o_out_last   (link_last[node]),
        .o_out_empty  (link_empty[node])
    );
  end

  // Root
  assign o_root_valid = link_valid[0];
  assign link_ready[0] = i_root_ready;
  assign o_root_key = link_key[0];
  assign o_root_tag = link_tag[0];
  assign o_root_last = link_last[0];
  assign o_root_empty = link_empty[0];

`ifndef SYNTHESIS
  // Sampled, so that every simulator disables the same attempts around a one-cycle reset
  // verilog_format: off
  let in_reset = !$sampled(i_rst_n);
  // verilog_format: on

  // Assertion bookkeeping
  // Counts are kept per group in a ring of sixteen slots per leaf. A path from a leaf
  // to the root holds nine elements, and a_leaf_group_lead checks that it never wraps.
  localparam int COUNT_W = 16;
  localparam int GROUP_SLOTS = 16;
  localparam int GROUP_IDX_W = 4;

  logic [WAYS-1:0] leaf_xfer;
  logic root_xfer;
  logic [COUNT_W-1:0] leaf_group_r[WAYS];
  logic [COUNT_W-1:0] root_group_r;
  logic [GROUP_IDX_W-1:0] root_slot;
  logic [WAYS-1:0] leaf_lead_ok;
  logic [COUNT_W-1:0] leaf_count_r[WAYS][GROUP_SLOTS];
  logic [COUNT_W-1:0] leaf_count_sum;
  logic [COUNT_W-1:0] root_count_r;
  logic [COUNT_W-1:0] root_count_now;
  logic [KEY_W-1:0] root_prev_key_r;
  logic root_open_r;

  assign leaf_xfer = i_leaf_valid & o_leaf_ready;
  assign root_xfer = o_root_valid && i_root_ready;
  assign root_count_now = root_count_r + COUNT_W'(!o_root_empty);
  assign root_slot = root_group_r[GROUP_IDX_W-1:0];

  always_comb begin
    leaf_count_sum = '0;
    for (int leaf = 0; leaf < WAYS; leaf++) begin
      leaf_count_sum = leaf_count_sum + leaf_count_r[leaf][root_slot];
      leaf_lead_ok[leaf] = leaf_group_r[leaf] - root_group_r < COUNT_W'(GROUP_SLOTS);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int leaf = 0; leaf < WAYS; leaf++) begin
        leaf_group_r[leaf] <= '0;
        for (int g = 0; g < GROUP_SLOTS; g++) begin
          leaf_count_r[leaf][g] <= '0;
        end
      end
      root_group_r <= '0;
      root_count_r <= '0;
      root_open_r  <= 1'b0;
    end else begin
      for (int leaf = 0; leaf < WAYS; leaf++) begin
        if (root_xfer && o_root_last) begin
          leaf_count_r[leaf][root_slot] <= '0;
        end
        if (leaf_xfer[leaf]) begin
          if (!i_leaf_empty[leaf]) begin
            leaf_count_r[leaf][leaf_group_r[leaf][GROUP_IDX_W-1:0]] <=
                leaf_count_r[leaf][leaf_group_r[leaf][GROUP_IDX_W-1:0]] + 1'b1;
          end
          if (i_leaf_last[leaf]) begin
            leaf_group_r[leaf] <= leaf_group_r[leaf] + 1'b1;
          end
        end
      end
      if (root_xfer) begin
        root_prev_key_r <= o_root_key;
        root_open_r <= !o_root_last;
        root_count_r <= o_root_last ? '0 : root_count_now;
        if (o_root_last) begin
          root_group_r <= root_group_r + 1'b1;
        end
      end
    end
  end

  a_root_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_root_valid && !i_root_ready |=> o_root_valid &&
      $stable(
      {o_root_key, o_root_tag, o_root_last, o_root_empty}
  ));
  a_root_sorted :
  assert property (@(posedge i_clk) disable iff (in_reset)
      root_xfer && root_open_r |-> !o_root_empty && o_root_key >= root_prev_key_r);
  a_root_group_count :
  assert property (@(posedge i_clk) disable iff (in_reset)
      root_xfer && o_root_last |-> root_count_now == leaf_count_sum);
  a_leaf_group_lead :
  assert property (@(posedge i_clk) disable iff (in_reset) &leaf_lead_ok);
  a_root_marker_alone :
  assert property (@(posedge i_clk) disable iff (in_reset)
      root_xfer && o_root_empty |-> o_root_last && root_count_r == '0);
  a_leaf_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> o_leaf_ready == '0);
`endif

endmodule
