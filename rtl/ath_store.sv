module ath_store
  import ath_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_wr_valid,
    output logic o_wr_ready,
    input  slot_t i_wr_slot,
    input  payload_t i_wr_data,
    input  logic i_rd_valid,
    input  slot_t i_rd_slot,
    output logic o_rd_valid,
    output payload_t o_rd_data
);

  // placeholder until the unit lands
  assign o_wr_ready = '0;
  assign o_rd_valid = '0;
  assign o_rd_data = '0;

endmodule
