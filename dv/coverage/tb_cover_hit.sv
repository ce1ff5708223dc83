// Cover points on the hit return path, bound into ath_rsu for the coverage build
module tb_cover_hit
  import ath_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_hit_tvalid,
    input logic o_hit_tready,
    input logic o_hitpkt_tvalid,
    input logic i_hitpkt_tready,
    input logic o_hitpkt_tlast,
    input logic [HIT_COUNT_W-1:0] hit_free_entries,
    input logic [HIT_COUNT_W-1:0] hit_open_count,
    input logic ev_hit_close,
    input hit_close_e ev_hit_close_cause
);

  // Hand-over causes
  cp_hit_close_fill: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ev_hit_close && ev_hit_close_cause == HIT_CLOSE_FILL);
  cp_hit_close_flush: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ev_hit_close && ev_hit_close_cause == HIT_CLOSE_FLUSH);
  cp_hit_close_standing: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ev_hit_close && ev_hit_close_cause == HIT_CLOSE_STANDING);
  cp_hit_close_bins: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ev_hit_close && ev_hit_close_cause == HIT_CLOSE_BINS);
  cp_hit_close_timeout: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ev_hit_close && ev_hit_close_cause == HIT_CLOSE_TIMEOUT);
  cp_hit_close_one: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ev_hit_close && hit_open_count == HIT_COUNT_W'(1));
  cp_hit_close_224: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      ev_hit_close && hit_open_count == HIT_COUNT_W'(HIT_HELD_MAX));

  // Store and streams
  cp_hit_store_full: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      hit_free_entries == '0);
  cp_hit_input_stall: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hit_tvalid && !o_hit_tready);
  cp_hit_entry_wait: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hit_tvalid && !o_hit_tready && hit_free_entries == '0);
  cp_hit_output_stall: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hitpkt_tvalid && !i_hitpkt_tready);
  cp_hit_packet: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hitpkt_tvalid && i_hitpkt_tready && o_hitpkt_tlast);

endmodule

bind ath_rsu tb_cover_hit u_tb_cover_hit (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_hit_tvalid      (i_hit_tvalid),
    .o_hit_tready      (o_hit_tready),
    .o_hitpkt_tvalid   (o_hitpkt_tvalid),
    .i_hitpkt_tready   (i_hitpkt_tready),
    .o_hitpkt_tlast    (o_hitpkt_tlast),
    .hit_free_entries  (hit_free_entries),
    .hit_open_count    (hit_open_count),
    .ev_hit_close      (ev_hit_close),
    .ev_hit_close_cause(ev_hit_close_cause)
);
