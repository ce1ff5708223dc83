// Formal harness of the binary16 converters
module fv_fp16
  import ath_pkg::*;
#(
    parameter bit ROUND_TRIP   = 1'b1,
    parameter bit SINGLE_RULES = 1'b1,
    parameter bit REFERENCE    = 1'b1
) (
    input half_t  i_half,
    input float_t i_single
);

  // Reference rounding works on the exact value, with every dropped bit kept
  localparam int unsigned EXACT_FRACTION_W = 128;
  localparam int unsigned WHOLE_W = FLOAT_MANT_W + 1;
  localparam int unsigned EXACT_W = WHOLE_W + EXACT_FRACTION_W;
  localparam int unsigned FLOAT_EXP_MAX = (1 << FLOAT_EXP_W) - 1;
  localparam int unsigned FLOAT_BIAS = (1 << (FLOAT_EXP_W - 1)) - 1;
  localparam int unsigned HALF_BIAS = (1 << (HALF_EXP_W - 1)) - 1;
  localparam int unsigned HALF_NORMAL_MIN = FLOAT_BIAS - HALF_BIAS + 1;  // single exponent 113
  localparam int unsigned SUBNORMAL_STEP = HALF_BIAS + HALF_MANT_W - 1;  // 2^-24 is the step
  localparam int unsigned DROPPED_W = FLOAT_MANT_W - HALF_MANT_W;
  localparam logic [HALF_W-2:0] HALF_INFINITY = {{HALF_EXP_W{1'b1}}, {HALF_MANT_W{1'b0}}};

  // Binary16 magnitudes are ordered like their encodings. In a normal binade the encoding is
  // the binade times 1,024 plus the mantissa, and below 2^-14 it is the value in steps of
  // 2^-24, so both cases round a fixed-point number to an integer.
  function automatic half_t reference_round(float_t value);
    logic [EXACT_W-1:0] exact;
    logic [WHOLE_W-1:0] whole;
    logic [EXACT_FRACTION_W-1:0] fraction;
    logic [WHOLE_W-1:0] encoding;
    int unsigned exponent;
    half_t result;

    exponent = int'(value.exponent);
    result.sign = value.sign;
    if (exponent == FLOAT_EXP_MAX) begin
      result.exponent = '1;
      result.mantissa = value.mantissa == '0 ? '0 : {1'b1, value.mantissa[FLOAT_MANT_W-2-:HALF_MANT_W-1]};
      return result;
    end

    if (exponent >= HALF_NORMAL_MIN) begin
      whole = WHOLE_W'((exponent - HALF_NORMAL_MIN + 1) * (1 << HALF_MANT_W) +
                       int'(value.mantissa[FLOAT_MANT_W-1:DROPPED_W]));
      fraction = {value.mantissa[DROPPED_W-1:0], (EXACT_FRACTION_W - DROPPED_W)'(0)};
    end else begin
      exact = {exponent != 0, value.mantissa, EXACT_FRACTION_W'(0)} >>
          (FLOAT_BIAS - SUBNORMAL_STEP + FLOAT_MANT_W - (exponent == 0 ? 1 : exponent));
      whole = exact[EXACT_W-1-:WHOLE_W];
      fraction = exact[EXACT_FRACTION_W-1:0];
    end

    encoding = whole + WHOLE_W'(fraction[EXACT_FRACTION_W-1] &&
                                (fraction[EXACT_FRACTION_W-2:0] != '0 || whole[0]));
    {result.exponent, result.mantissa} = encoding >= WHOLE_W'(HALF_INFINITY) ?
        HALF_INFINITY : encoding[HALF_W-2:0];
    return result;
  endfunction

  function automatic float_t reference_widen(half_t value);
    int unsigned top;
    float_t result;

    result.sign = value.sign;
    result.exponent = FLOAT_EXP_W'(value.exponent) + FLOAT_EXP_W'(FLOAT_BIAS - HALF_BIAS);
    result.mantissa = {value.mantissa, DROPPED_W'(0)};
    if (value.exponent == '1) begin
      result.exponent = '1;
    end else if (value.exponent == '0 && value.mantissa == '0) begin
      result.exponent = '0;
    end else if (value.exponent == '0) begin
      top = 0;
      for (int position = 0; position < HALF_MANT_W; position++) begin
        if (value.mantissa[position]) begin
          top = position;
        end
      end
      result.exponent = FLOAT_EXP_W'(FLOAT_BIAS - SUBNORMAL_STEP + top);
      result.mantissa = FLOAT_MANT_W'({value.mantissa, FLOAT_MANT_W'(0)} >> top);
    end
    return result;
  endfunction

  float_t widened;
  half_t  round_back;
  half_t  quieted;
  half_t  rounded;
  logic   half_nan;
  logic   single_nan;
  logic   rounded_nan;

  ath_fp16_widen u_widen (
      .i_value(i_half),
      .o_value(widened)
  );

  ath_fp16_round u_round_back (
      .i_value(widened),
      .o_value(round_back)
  );

  ath_fp16_round u_round (
      .i_value(i_single),
      .o_value(rounded)
  );

  assign half_nan = i_half.exponent == '1 && i_half.mantissa != '0;
  assign single_nan = i_single.exponent == '1 && i_single.mantissa != '0;
  assign rounded_nan = rounded.exponent == '1 && rounded.mantissa != '0;

  assign quieted = '{
          sign: i_half.sign,
          exponent: i_half.exponent,
          mantissa: {1'b1, i_half.mantissa[HALF_MANT_W-2:0]}
      };

  always_comb begin
    if (ROUND_TRIP) begin
      p_round_trip : assert (half_nan || round_back == i_half);
      p_nan_quieted : assert (!half_nan || round_back == quieted);
    end

    if (SINGLE_RULES) begin
      p_sign : assert (rounded.sign == i_single.sign);
      p_no_new_nan : assert (single_nan || !rounded_nan);
      p_nan_quiet : assert (!single_nan || rounded_nan && rounded.mantissa[HALF_MANT_W-1]);
    end

    if (REFERENCE) begin
      p_round_reference : assert (rounded == reference_round(i_single));
      p_widen_reference : assert (widened == reference_widen(i_half));
    end
  end

endmodule
