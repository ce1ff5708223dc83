// Widens a binary16 to a single, which is always exact. A normal value is rebiased. A
// subnormal is normalized by a shifter of four steps that each move the mantissa left by
// eight, four, two or one places when its top bits are zero, and the steps taken form the
// leading-zero count for the exponent.
module ath_fp16_widen
  import ath_pkg::*;
(
    input  half_t  i_value,
    output float_t o_value
);

  localparam int unsigned FLOAT_BIAS = (1 << (FLOAT_EXP_W - 1)) - 1;
  localparam int unsigned HALF_BIAS = (1 << (HALF_EXP_W - 1)) - 1;
  localparam int unsigned PAD_W = FLOAT_MANT_W - HALF_MANT_W;  // 13
  localparam int unsigned ZEROS_W = $clog2(HALF_MANT_W);
  localparam int unsigned FRACTION_W = HALF_MANT_W - 1;

  localparam logic [FLOAT_EXP_W-1:0] REBIAS = FLOAT_EXP_W'(FLOAT_BIAS - HALF_BIAS);  // 112

  logic is_special;
  logic is_zero;
  logic is_subnormal;
  logic [FLOAT_EXP_W-1:0] rebiased_exponent;
  // Split for Verilator, which otherwise takes the shift chain for a loop (UNOPTFLAT)
  logic [HALF_MANT_W-1:0] normalize_steps[ZEROS_W+1] /* verilator split_var */;
  logic [ZEROS_W-1:0] leading_zeros /* verilator split_var */;
  logic [FRACTION_W-1:0] fraction;
  logic [FLOAT_EXP_W-1:0] subnormal_exponent;

  assign is_special = i_value.exponent == '1;
  assign is_zero = i_value.exponent == '0 && i_value.mantissa == '0;
  assign is_subnormal = i_value.exponent == '0 && i_value.mantissa != '0;

  assign rebiased_exponent = FLOAT_EXP_W'(i_value.exponent) + REBIAS;

  // Leading-zero count and shift
  assign normalize_steps[ZEROS_W] = i_value.mantissa;

  for (genvar step = 0; step < ZEROS_W; step++) begin : g_normalize
    localparam int unsigned STEP_W = 1 << step;

    assign leading_zeros[step] = normalize_steps[step+1][HALF_MANT_W-1-:STEP_W] == '0;
    assign normalize_steps[step] = leading_zeros[step] ?
        normalize_steps[step+1] << STEP_W : normalize_steps[step+1];
  end

  // The leading one is now the top bit and becomes the hidden bit
  assign fraction = normalize_steps[0][FRACTION_W-1:0];
  assign subnormal_exponent = REBIAS - FLOAT_EXP_W'(leading_zeros);

  // Result
  always_comb begin
    o_value.sign = i_value.sign;
    if (is_special) begin
      o_value.exponent = '1;
      o_value.mantissa = {i_value.mantissa, PAD_W'(0)};
    end else if (is_zero) begin
      o_value.exponent = '0;
      o_value.mantissa = '0;
    end else if (is_subnormal) begin
      o_value.exponent = subnormal_exponent;
      o_value.mantissa = {fraction, (PAD_W + 1)'(0)};
    end else begin
      o_value.exponent = rebiased_exponent;
      o_value.mantissa = {i_value.mantissa, PAD_W'(0)};
    end
  end

`ifndef SYNTHESIS

  half_t round_back;
  half_t quieted;

  ath_fp16_round u_round_back (
      .i_value(o_value),
      .o_value(round_back)
  );

  assign quieted = '{
          sign: i_value.sign,
          exponent: i_value.exponent,
          mantissa: {1'b1, i_value.mantissa[HALF_MANT_W-2:0]}
      };

  always_comb begin
    if (!$isunknown(i_value)) begin
      a_round_trip : assert final (is_special && i_value.mantissa != '0 || round_back == i_value);

      a_nan_round_trip :
      assert final (!is_special || i_value.mantissa == '0 || round_back == quieted);

      a_normalized : assert final (!is_subnormal || normalize_steps[0][HALF_MANT_W-1]);
    end
  end

`endif

endmodule
