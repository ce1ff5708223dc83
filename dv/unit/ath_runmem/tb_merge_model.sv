// Behavioural stand-in for the 8-way merge tree, testbench only
module tb_merge_model #(
    parameter  int unsigned KEY_W = 35,
    parameter  int unsigned TAG_W = 11,
    localparam int unsigned WAYS  = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [WAYS-1:0] i_leaf_valid,
    output logic [WAYS-1:0] o_leaf_ready,
    input logic [KEY_W-1:0] i_leaf_key[WAYS],
    input logic [TAG_W-1:0] i_leaf_tag[WAYS],
    input logic [WAYS-1:0] i_leaf_last,
    input logic [WAYS-1:0] i_leaf_empty,
    output logic o_root_valid,
    input logic i_root_ready,
    output logic [KEY_W-1:0] o_root_key,
    output logic [TAG_W-1:0] o_root_tag,
    output logic o_root_last,
    output logic o_root_empty
);

  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned ENTRY_W = KEY_W + TAG_W + 2;

  // Leaves whose run in the current group has ended
  logic [WAYS-1:0] done_r;
  logic [ENTRY_W-1:0] out_mem_r[OUT_DEPTH];
  int unsigned out_count_r;
  int unsigned out_rd_r;

  logic act;
  logic emit;
  logic [ENTRY_W-1:0] emit_entry;
  logic [WAYS-1:0] done_nxt;
  logic root_pop;

  assign root_pop = o_root_valid && i_root_ready;
  assign o_root_valid = i_rst_n && (out_count_r != 0);
  assign {o_root_key, o_root_tag, o_root_last, o_root_empty} = out_mem_r[out_rd_r];

  // Merge step: acts once every leaf head of the group is known
  always_comb begin
    int   sel;
    logic known;
    logic any_marker;
    logic others_done;
    o_leaf_ready = '0;
    done_nxt = done_r;
    emit = 1'b0;
    emit_entry = '0;
    sel = -1;
    known = 1'b1;
    any_marker = 1'b0;
    for (int leaf = 0; leaf < WAYS; leaf++) begin
      if (!done_r[leaf] && !i_leaf_valid[leaf]) begin
        known = 1'b0;
      end
    end
    act = i_rst_n && known && (out_count_r < OUT_DEPTH) && !(&done_r);
    if (act) begin
      for (int leaf = 0; leaf < WAYS; leaf++) begin
        if (!done_r[leaf] && i_leaf_empty[leaf]) begin
          o_leaf_ready[leaf] = 1'b1;
          done_nxt[leaf] = 1'b1;
          any_marker = 1'b1;
        end else if (!done_r[leaf]) begin
          if (sel < 0 || i_leaf_key[leaf] < i_leaf_key[sel]) begin
            sel = leaf;
          end
        end
      end
      if (sel >= 0) begin
        o_leaf_ready[sel] = 1'b1;
        others_done = 1'b1;
        for (int leaf = 0; leaf < WAYS; leaf++) begin
          if (leaf != sel && !done_nxt[leaf]) begin
            others_done = 1'b0;
          end
        end
        if (i_leaf_last[sel]) begin
          done_nxt[sel] = 1'b1;
        end
        emit = 1'b1;
        emit_entry = {i_leaf_key[sel], i_leaf_tag[sel], i_leaf_last[sel] && others_done, 1'b0};
      end else if (any_marker && (&done_nxt)) begin
        emit = 1'b1;
        emit_entry = {{KEY_W{1'b0}}, {TAG_W{1'b0}}, 1'b1, 1'b1};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= '0;
      out_count_r <= 0;
      out_rd_r <= 0;
    end else begin
      done_r <= (&done_nxt) ? '0 : done_nxt;
      if (emit) begin
        out_mem_r[(out_rd_r+out_count_r)%OUT_DEPTH] <= emit_entry;
      end
      if (root_pop) begin
        out_rd_r <= (out_rd_r + 1) % OUT_DEPTH;
      end
      out_count_r <= out_count_r + (emit ? 1 : 0) - (root_pop ? 1 : 0);
    end
  end

endmodule
