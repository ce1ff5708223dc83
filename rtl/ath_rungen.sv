module ath_rungen
  import ath_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_valid,
    output logic o_ready,
    input  sort_elem_t i_data,
    output logic o_valid,
    input  logic i_ready,
    output sort_elem_t o_data
);

  // placeholder until the unit lands
  assign o_ready = '0;
  assign o_valid = '0;
  assign o_data = '0;

endmodule
