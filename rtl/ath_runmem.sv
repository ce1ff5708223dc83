module ath_runmem
  import ath_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    // bank 0 fill
    input  logic i_fill_valid,
    output logic o_fill_ready,
    input  sort_elem_t i_fill_data,
    // pass sequencing
    input  logic i_bank0_open,
    input  logic i_pass1_start,
    input  logic i_pass2_start,
    output logic o_bank0_written,
    output logic o_pass1_read_done,
    output logic o_pass1_write_done,
    output logic o_pass2_read_done,
    // merge tree leaves
    output logic [MERGE_WAYS-1:0] o_leaf_valid,
    input  logic [MERGE_WAYS-1:0] i_leaf_ready,
    output merge_elem_t o_leaf_data[MERGE_WAYS],
    // merge tree root
    input  logic i_root_valid,
    output logic o_root_ready,
    input  merge_elem_t i_root_data,
    // pass-2 output
    output logic o_out_valid,
    input  logic i_out_ready,
    output sort_elem_t o_out_data
);

  // placeholder until the unit lands
  assign o_fill_ready = '0;
  assign o_bank0_written = '0;
  assign o_pass1_read_done = '0;
  assign o_pass1_write_done = '0;
  assign o_pass2_read_done = '0;
  assign o_leaf_valid = '0;
  always_comb o_leaf_data = '{default: '0};
  assign o_root_ready = '0;
  assign o_out_valid = '0;
  assign o_out_data = '0;

endmodule
