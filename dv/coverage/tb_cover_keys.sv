// Cover points on the key modes, bound into ath_rsu for the coverage build
module tb_cover_keys
  import ath_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic apb_write_ok,
    input logic [APB_ADDR_W-1:0] apb_addr,
    input logic [APB_DATA_W-1:0] apb_wdata,
    input logic [3:0] apb_strb,
    input logic sorted_take,
    input logic [CTX_W-1:0] sorted_ctx,
    input logic sorted_last
);

  // Mode of each context, from the CTX_KEY writes that the block accepted. A write is accepted
  // only while its context holds no ray, so this is also the mode of every ray on the sorted
  // stream.
  key_mode_e mode[N_CTX];
  logic [1:0] batch_modes;

  function automatic logic [1:0] mode_bit(input key_mode_e m);
    return m == KEY_DIRECTION ? 2'b10 : 2'b01;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < N_CTX; c++) mode[c] <= KEY_ORIGIN;
      batch_modes <= '0;
    end else begin
      if (apb_write_ok && apb_strb[0] && apb_addr >= REG_CTX_BASE &&
          apb_addr < REG_CTX_BASE + APB_ADDR_W'(N_CTX * REG_CTX_STRIDE) &&
          apb_addr[4:0] == REG_CTX_KEY[4:0])
        mode[apb_addr[6:5]] <= key_mode_e'(apb_wdata[0]);
      if (sorted_take) batch_modes <= sorted_last ? '0 : batch_modes | mode_bit(mode[sorted_ctx]);
    end
  end

  cp_batch_both_modes: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      sorted_take && sorted_last && (batch_modes | mode_bit(mode[sorted_ctx])) == 2'b11);

endmodule

bind ath_rsu tb_cover_keys u_tb_cover_keys (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .apb_write_ok(i_apb_psel && i_apb_penable && i_apb_pwrite && o_apb_pready && !o_apb_pslverr),
    .apb_addr    (i_apb_paddr),
    .apb_wdata   (i_apb_pwdata),
    .apb_strb    (i_apb_pstrb),
    .sorted_take (sorted_valid && sorted_ready),
    .sorted_ctx  (sorted_data.pair.key.ctx),
    .sorted_last (sorted_data.batch_last)
);
