module ath_merge #(
    parameter int unsigned KEY_W = 35,
    parameter int unsigned TAG_W = 11,
    localparam int unsigned WAYS = 8
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic [WAYS-1:0] i_leaf_valid,
    output logic [WAYS-1:0] o_leaf_ready,
    input  logic [KEY_W-1:0] i_leaf_key[WAYS],
    input  logic [TAG_W-1:0] i_leaf_tag[WAYS],
    input  logic [WAYS-1:0] i_leaf_last,
    input  logic [WAYS-1:0] i_leaf_empty,
    output logic o_root_valid,
    input  logic i_root_ready,
    output logic [KEY_W-1:0] o_root_key,
    output logic [TAG_W-1:0] o_root_tag,
    output logic o_root_last,
    output logic o_root_empty
);

  // placeholder until the unit lands
  assign o_leaf_ready = '0;
  assign o_root_valid = '0;
  assign o_root_key = '0;
  assign o_root_tag = '0;
  assign o_root_last = '0;
  assign o_root_empty = '0;

endmodule
