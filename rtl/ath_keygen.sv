module ath_keygen
  import ath_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_valid,
    output logic o_ready,
    input  kg_in_t i_data,
    input  logic [EXP_W-1:0] i_ctx_exp[N_CTX],
    input  logic [BASE_W-1:0] i_ctx_base[N_CTX][3],
    output logic o_valid,
    input  logic i_ready,
    output kg_out_t o_data
);

  // placeholder until the unit lands
  assign o_ready = '0;
  assign o_valid = '0;
  assign o_data = '0;

endmodule
