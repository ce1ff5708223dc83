// Cover points inside the batch unit, bound into ath_batch for its unit test and the top level
module tb_cover_batch
  import ath_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic [4:0] close_flags,
    input logic close_now,
    input logic pressure_cause,
    input logic wait_pressure,
    input logic above_watermark,
    input logic marker_accept,
    input logic [BATCH_LEN_W-1:0] count,
    input logic [BATCH_LEN_W-1:0] threshold,
    input logic filling_bank0,
    input logic [$clog2(BYPASS_DEPTH + 1)-1:0] bypass_count
);

  cp_close_several_causes: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      close_now && $countones(close_flags) > 1);
  cp_marker_on_empty_batch: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      marker_accept && count == '0);
  cp_threshold_below_count: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      count != '0 && threshold <= count);
  cp_batch_waits_for_bank: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      count != '0 && !filling_bank0);
  cp_close_pressure_wait: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      close_now && pressure_cause && wait_pressure && above_watermark);
  cp_bypass_full: cover property (@(posedge i_clk) disable iff (!i_rst_n)
      bypass_count == $bits(bypass_count)'(BYPASS_DEPTH));

endmodule

bind ath_batch tb_cover_batch u_tb_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .close_flags    ({close_fill, close_marker, close_timeout, close_pressure, close_standing}),
    .close_now      (close_now),
    .pressure_cause (close_cause == CLOSE_PRESSURE),
    .wait_pressure  (wait_pressure),
    .above_watermark(i_free_count > i_watermark),
    .marker_accept  (marker_accept),
    .count          (count_r),
    .threshold      (i_threshold),
    .filling_bank0  (filling_bank0),
    .bypass_count   (byp_count)
);
