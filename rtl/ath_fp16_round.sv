// Rounds a single to binary16 with roundTiesToEven. A normal result keeps the top ten
// mantissa bits, and a result below the normal range first shifts the significand right by
// up to twelve places, so one barrel shift serves both. The sticky bit comes from a mask of
// the shift amount, and the increment carries out of the mantissa into the exponent, which
// gives the step up to the smallest normal and to infinity.
module ath_fp16_round
  import ath_pkg::*;
(
    input  float_t i_value,
    output half_t  o_value
);

  localparam int unsigned FLOAT_BIAS = (1 << (FLOAT_EXP_W - 1)) - 1;
  localparam int unsigned HALF_BIAS = (1 << (HALF_EXP_W - 1)) - 1;
  localparam int unsigned DROPPED_W = FLOAT_MANT_W - HALF_MANT_W;  // 13
  localparam int unsigned QUIET_PAYLOAD_W = HALF_MANT_W - 1;

  // Kept mantissa, guard and round bits
  localparam int unsigned WINDOW_W = HALF_MANT_W + 2;
  localparam int unsigned STICKY_W = DROPPED_W - 2;

  // At this shift the hidden bit sits on the round bit, below the guard, so every larger
  // shift gives the same zero. The amount saturates here.
  localparam int unsigned SHIFT_MAX = WINDOW_W;
  localparam int unsigned SHIFT_W = $clog2(SHIFT_MAX + 1);

  localparam logic [FLOAT_EXP_W-1:0] REBIAS = FLOAT_EXP_W'(FLOAT_BIAS - HALF_BIAS);  // 112
  localparam logic [FLOAT_EXP_W-1:0] NORMAL_MIN = REBIAS + 1'b1;  // 113
  localparam logic [FLOAT_EXP_W-1:0] FINITE_MAX = REBIAS + FLOAT_EXP_W'((1 << HALF_EXP_W) - 2);
  localparam logic [FLOAT_EXP_W-1:0] SATURATE_MAX = NORMAL_MIN - FLOAT_EXP_W'(SHIFT_MAX);  // 101

  logic is_nan;
  logic overflow;
  logic below_normal;
  logic saturate;
  logic [HALF_EXP_W-1:0] rebiased_exponent;
  logic [HALF_EXP_W-1:0] result_exponent;
  logic [SHIFT_W-1:0] shift;
  logic [WINDOW_W-1:0] window;
  logic [WINDOW_W-1:0] spill_mask;
  logic [HALF_MANT_W-1:0] kept_mantissa;
  logic lsb;
  logic guard;
  logic round;
  logic sticky;
  logic increment;
  logic mantissa_carry;
  logic [HALF_MANT_W-1:0] rounded_mantissa;
  logic [HALF_EXP_W-1:0] rounded_exponent;

  // Exponent range
  assign is_nan = i_value.exponent == '1 && i_value.mantissa != '0;
  assign overflow = i_value.exponent > FINITE_MAX;
  assign below_normal = i_value.exponent < NORMAL_MIN;
  assign saturate = i_value.exponent <= SATURATE_MAX;

  assign rebiased_exponent = HALF_EXP_W'(i_value.exponent - REBIAS);
  assign result_exponent = below_normal ? '0 : rebiased_exponent;

  // Alignment
  always_comb begin
    if (saturate) begin
      shift = SHIFT_W'(SHIFT_MAX);
    end else if (below_normal) begin
      shift = SHIFT_W'(NORMAL_MIN - i_value.exponent);
    end else begin
      shift = '0;
    end
  end

  // The hidden bit is set for single subnormals too. They always saturate, so it never
  // reaches the guard bit.
  assign window = WINDOW_W'({1'b1, i_value.mantissa[FLOAT_MANT_W-1-:WINDOW_W]} >> shift);
  assign kept_mantissa = window[WINDOW_W-1-:HALF_MANT_W];
  assign lsb = kept_mantissa[0];
  assign guard = window[1];
  assign round = window[0];

  // Sticky from the bits below the round bit, the spilled window bits included
  assign spill_mask = ~({WINDOW_W{1'b1}} << shift);
  assign sticky = i_value.mantissa[STICKY_W-1:0] != '0 ||
      (i_value.mantissa[FLOAT_MANT_W-1-:WINDOW_W] & spill_mask) != '0;

  // Round to nearest even
  assign increment = guard && (lsb || round || sticky);
  assign mantissa_carry = increment && kept_mantissa == '1;
  assign rounded_mantissa = kept_mantissa + HALF_MANT_W'(increment);
  assign rounded_exponent = result_exponent + HALF_EXP_W'(mantissa_carry);

  // Result
  always_comb begin
    o_value.sign = i_value.sign;
    if (is_nan) begin
      o_value.exponent = '1;
      o_value.mantissa = {1'b1, i_value.mantissa[FLOAT_MANT_W-2-:QUIET_PAYLOAD_W]};
    end else if (overflow) begin
      o_value.exponent = '1;
      o_value.mantissa = '0;
    end else begin
      o_value.exponent = rounded_exponent;
      o_value.mantissa = rounded_mantissa;
    end
  end

`ifndef SYNTHESIS

  logic output_nan;

  assign output_nan = o_value.exponent == '1 && o_value.mantissa != '0;

  always_comb begin
    if (!$isunknown(i_value)) begin
      a_sign : assert final (o_value.sign == i_value.sign);

      a_nan_quiet : assert final (!is_nan || (output_nan && o_value.mantissa[HALF_MANT_W-1]));

      a_no_new_nan : assert final (is_nan || !output_nan);

      // 65,520 and above to infinity, 2^-25 and below to zero
      a_overflow_limit :
      assert final (is_nan || {i_value.exponent, i_value.mantissa} < 31'h477F_F000
          || {o_value.exponent, o_value.mantissa} == 15'h7C00);

      a_underflow_limit :
      assert final ({i_value.exponent, i_value.mantissa} > 31'h3300_0000
          || {o_value.exponent, o_value.mantissa} == '0);
    end
  end

`endif

endmodule
