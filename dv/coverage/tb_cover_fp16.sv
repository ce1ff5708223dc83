// Cover points on how the floats taken at the ray input round to binary16, bound into ath_rsu
module tb_cover_fp16
  import ath_pkg::*;
#(
    parameter bit ENABLED = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic ray_take,
    input logic [TDATA_W-1:0] ray_data
);

  typedef struct packed {
    logic tie_up;
    logic tie_down;
    logic overflow;
    logic underflow;
    logic subnormal;
    logic nan_quieted;
    logic nan_low_payload;
  } rounding_t;

  // Rounding class of one single, from its fields alone
  function automatic rounding_t classify(input logic [31:0] f);
    rounding_t seen;
    longint unsigned significand, kept, rest, half_point;
    int exponent, shift;
    seen = '0;
    exponent = int'(f[30:23]);

    // NaNs, infinities, zeros and single subnormals
    if (exponent == 255) begin
      seen.nan_quieted = f[22:0] != 0 && !f[22];
      seen.nan_low_payload = f[22:0] != 0 && f[22:13] == 0;
      return seen;
    end
    if (exponent == 0) begin
      seen.underflow = f[22:0] != 0;
      return seen;
    end
    if (exponent >= 143) begin
      seen.overflow = 1'b1;
      return seen;
    end
    if (exponent < 86) begin
      seen.underflow = 1'b1;
      return seen;
    end

    // Normal singles: the bits below the binary16 quantum decide
    significand = 64'({1'b1, f[22:0]});
    shift = exponent >= 113 ? 13 : 126 - exponent;
    kept = significand >> shift;
    rest = significand & ((64'd1 << shift) - 1);
    half_point = 64'd1 << (shift - 1);
    seen.tie_up = rest == half_point && kept[0];
    seen.tie_down = rest == half_point && !kept[0];
    if (rest > half_point || (rest == half_point && kept[0])) kept++;
    seen.overflow = exponent == 142 && kept == 2048;
    seen.underflow = kept == 0;
    seen.subnormal = exponent < 113 && kept != 0 && kept < 1024;
    return seen;
  endfunction

  // The cover points exist only in the FP16 build, whose ingest rounds
  if (ENABLED) begin : g_points
    rounding_t lanes_seen;

    always_comb begin
      lanes_seen = '0;
      for (int k = 0; k < N_LANES; k++) lanes_seen |= classify(ray_data[32*k+:32]);
    end

    cp_round_tie_even_up: cover property (@(posedge i_clk) disable iff (!i_rst_n)
        ray_take && lanes_seen.tie_up);
    cp_round_tie_even_down: cover property (@(posedge i_clk) disable iff (!i_rst_n)
        ray_take && lanes_seen.tie_down);
    cp_round_overflow: cover property (@(posedge i_clk) disable iff (!i_rst_n)
        ray_take && lanes_seen.overflow);
    cp_round_underflow: cover property (@(posedge i_clk) disable iff (!i_rst_n)
        ray_take && lanes_seen.underflow);
    cp_round_subnormal: cover property (@(posedge i_clk) disable iff (!i_rst_n)
        ray_take && lanes_seen.subnormal);
    cp_round_nan_quieted: cover property (@(posedge i_clk) disable iff (!i_rst_n)
        ray_take && lanes_seen.nan_quieted);
    cp_round_nan_low_payload: cover property (@(posedge i_clk) disable iff (!i_rst_n)
        ray_take && lanes_seen.nan_low_payload);
  end

endmodule

bind ath_rsu tb_cover_fp16 #(
    .ENABLED(PAYLOAD_FP16)
) u_tb_cover_fp16 (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .ray_take(i_ray_tvalid && o_ray_tready),
    .ray_data(i_ray_tdata)
);
