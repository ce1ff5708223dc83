// Key generator with the DIR_BITS values the register file can hold
module keygen_legal
  import ath_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    output logic o_ready,
    input kg_in_t i_data,
    input logic [EXP_W-1:0] i_ctx_exp[N_CTX],
    input logic [BASE_W-1:0] i_ctx_base[N_CTX][3],
    input key_mode_e i_ctx_key_mode[N_CTX],
    input logic [DIR_BITS_W-1:0] i_ctx_dir_bits[N_CTX],
    input treelet_entry_t i_treelets[N_TREELETS],
    output logic o_valid,
    input logic i_ready,
    output kg_out_t o_data
);

  ath_keygen unit (.*);

  // The register file refuses a DIR_BITS outside 1 to 5 and resets it to 3
  always_comb begin
    for (int ctx = 0; ctx < N_CTX; ctx++) begin
      assume (i_ctx_dir_bits[ctx] >= DIR_BITS_W'(DIR_BITS_MIN) &&
              i_ctx_dir_bits[ctx] <= DIR_BITS_W'(DIR_BITS_MAX));
    end
  end

endmodule
