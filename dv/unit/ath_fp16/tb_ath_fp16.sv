// Unit testbench of the binary16 rounding and widening modules against an integer model
`timescale 1ns / 1ps

module tb_ath_fp16;
  import ath_pkg::*;

  localparam int RANDOM_UNIFORM = 2_000_000;
  localparam int RANDOM_NEAR = 2_000_000;

  localparam logic [HALF_W-1:0] HALF_INF = 16'h7C00;
  localparam int N_CLASSES = 6;

  typedef enum int {
    CLASS_TIE_UP,
    CLASS_TIE_DOWN,
    CLASS_OVERFLOW,
    CLASS_UNDERFLOW,
    CLASS_SUBNORMAL,
    CLASS_NAN_QUIETED
  } round_class_e;

  localparam string CLASS_NAMES[N_CLASSES] = '{
      "tie_up", "tie_down", "overflow", "underflow", "subnormal", "nan_quieted"};

  float_t round_in;
  half_t round_out;
  half_t widen_in;
  float_t widen_out;

  longint class_count[N_CLASSES];
  longint checked;
  string summary;

  ath_fp16_round u_round (
      .i_value(round_in),
      .o_value(round_out)
  );

  ath_fp16_widen u_widen (
      .i_value(widen_in),
      .o_value(widen_out)
  );

  // Reference rounding
  // The value is m x 2^(e-23) with the hidden bit in m. We keep the bits at or above the result's
  // quantum, 2^(e-10) for a normal binary16 and 2^-24 below, and round on the rest. Adding the
  // kept count on top of (e+14) << 10 carries a rounded-up 2048 into the next exponent and a
  // subnormal 1024 into the smallest normal.
  function automatic half_t model_round(float_t value);
    int exponent;
    int shift;
    longint significand;
    longint kept;
    longint rest;
    longint halfway;
    int bits;

    if (value.exponent == '1) begin
      if (value.mantissa == 0) return half_t'({value.sign, HALF_INF[14:0]});
      return half_t'({value.sign, 5'h1F, 1'b1, value.mantissa[21:13]});
    end
    if (value.exponent == 0) return half_t'({value.sign, 15'd0});

    exponent = int'(value.exponent) - 127;
    significand = longint'({1'b1, value.mantissa});
    shift = exponent >= -14 ? 13 : -1 - exponent;
    if (shift > 40) return half_t'({value.sign, 15'd0});

    kept = significand >> shift;
    rest = significand & ((64'd1 << shift) - 1);
    halfway = 64'd1 << (shift - 1);
    if (rest > halfway || (rest == halfway && kept[0])) kept++;

    if (exponent >= -14) bits = (exponent + 14) * 1024 + int'(kept);
    else bits = int'(kept);
    if (bits >= int'(HALF_INF)) return half_t'({value.sign, HALF_INF[14:0]});
    return half_t'({value.sign, 15'(bits)});
  endfunction

  // Reference widening
  function automatic float_t model_widen(half_t value);
    int lead;

    if (value.exponent == '1) return float_t'({value.sign, 8'hFF, value.mantissa, 13'd0});
    if (value.exponent != 0)
      return float_t'({value.sign, 8'(int'(value.exponent) + 112), value.mantissa, 13'd0});
    if (value.mantissa == 0) return float_t'({value.sign, 31'd0});

    // Subnormal m x 2^-24 with its leading one at bit lead
    lead = 0;
    for (int i = 0; i < HALF_MANT_W; i++) if (value.mantissa[i]) lead = i;
    return float_t'({value.sign, 8'(lead + 103), 23'(32'(value.mantissa) << (23 - lead))});
  endfunction

  // Rounding class of one input, from the model
  function automatic void count_classes(float_t value, half_t result);
    int exponent;
    int shift;
    longint significand;
    longint rest;

    if (value.exponent == '1) begin
      if (value.mantissa != 0 && !value.mantissa[22]) class_count[CLASS_NAN_QUIETED]++;
      return;
    end
    if (value.exponent != 0 && result.exponent == '1) class_count[CLASS_OVERFLOW]++;
    if ((value.exponent != 0 || value.mantissa != 0) && result.exponent == 0 &&
        result.mantissa == 0)
      class_count[CLASS_UNDERFLOW]++;
    if (result.exponent == 0 && result.mantissa != 0) class_count[CLASS_SUBNORMAL]++;
    if (value.exponent == 0) return;

    exponent = int'(value.exponent) - 127;
    shift = exponent >= -14 ? 13 : -1 - exponent;
    if (shift > 40) return;
    significand = longint'({1'b1, value.mantissa});
    rest = significand & ((64'd1 << shift) - 1);
    if (rest == (64'd1 << (shift - 1))) begin
      if (((significand >> shift) & 1) != 0) class_count[CLASS_TIE_UP]++;
      else class_count[CLASS_TIE_DOWN]++;
    end
  endfunction

  task automatic check_round(logic [FLOAT_W-1:0] word);
    half_t expected;
    expected = model_round(float_t'(word));
    round_in = float_t'(word);
    #1;
    if (round_out !== expected)
      $fatal(1, "round: input 0x%08h expected 0x%04h seen 0x%04h", word, expected, round_out);
    count_classes(float_t'(word), expected);
    checked++;
  endtask

  // Spec values, checked against the model as well as the module
  task automatic check_literal(logic [FLOAT_W-1:0] word, logic [HALF_W-1:0] expected);
    if (model_round(float_t'(word)) !== half_t'(expected))
      $fatal(1, "model: input 0x%08h gives 0x%04h, the rule gives 0x%04h", word,
             model_round(float_t'(word)), expected);
    check_round(word);
  endtask

  task automatic check_both_signs(logic [FLOAT_W-1:0] word);
    check_round({1'b0, word[30:0]});
    check_round({1'b1, word[30:0]});
  endtask

  // Every binary16 value widened, then rounded back through the rounding module
  task automatic sweep_halves();
    for (int h = 0; h < 65536; h++) begin
      half_t half;
      float_t expected;
      half = half_t'(16'(h));
      expected = model_widen(half);
      widen_in = half;
      #1;
      if (widen_out !== expected)
        $fatal(1, "widen: input 0x%04h expected 0x%08h seen 0x%08h", half, expected, widen_out);

      round_in = widen_out;
      #1;
      if (half.exponent == '1 && half.mantissa != 0) begin
        if (round_out !== half_t'({half.sign, 5'h1F, 1'b1, half.mantissa[8:0]}))
          $fatal(1, "round trip: NaN 0x%04h widened to 0x%08h rounds to 0x%04h", half,
                 widen_out, round_out);
      end else if (round_out !== half)
        $fatal(1, "round trip: 0x%04h widened to 0x%08h rounds to 0x%04h", half, widen_out,
               round_out);
      checked += 2;
    end
  endtask

  // Each finite binary16 value, the singles beside it and around the midpoint to the next one up.
  // Above 65,504 we take 65,536 as the next value, so the last midpoint is the overflow threshold.
  task automatic sweep_midpoints();
    for (int h = 0; h < 'h7C00; h++) begin
      logic [FLOAT_W-1:0] low;
      logic [FLOAT_W-1:0] high;
      logic [FLOAT_W-1:0] middle;
      low = model_widen(half_t'(16'(h)));
      high = h == 'h7BFF ? 32'h4780_0000 : model_widen(half_t'(16'(h + 1)));
      middle = h == 0 ? 32'h3300_0000 : low + ((high - low) >> 1);
      if (low[30:0] != 0) begin
        check_both_signs(low - 1);
        check_both_signs(low);
      end
      check_both_signs(low + 1);
      check_both_signs(middle - 1);
      check_both_signs(middle);
      check_both_signs(middle + 1);
    end
  endtask

  // Every single exponent, mantissas at and around the rounding boundary of each quantum that
  // applies. Binary16 normals round at bit 13, subnormal results at bit -1 - e.
  task automatic sweep_exponents();
    int shifts[$];
    longint tails[$];
    longint heads[$];
    for (int exponent = 0; exponent < 256; exponent++) begin
      shifts = {13};
      if (exponent - 127 < -14 && exponent - 127 >= -25) shifts.push_back(-1 - (exponent - 127));
      foreach (shifts[s]) begin
        int shift;
        longint halfway;
        longint top;
        shift = shifts[s];
        halfway = 64'd1 << (shift - 1);
        top = shift >= 23 ? 0 : (64'd1 << (23 - shift)) - 1;
        heads = {0, 1, 2, 3, top - 1, top, longint'($urandom) & top, longint'($urandom) & top};
        tails = {0, 1, halfway - 2, halfway - 1, halfway, halfway + 1, halfway + 2,
                 halfway | (longint'($urandom) & (halfway - 1)), (64'd1 << shift) - 1};
        foreach (heads[i])
          foreach (tails[j])
            check_both_signs({1'b0, 8'(exponent), 23'((heads[i] << shift) | tails[j])});
      end
    end
  endtask

  task automatic sweep_nans();
    logic [FLOAT_MANT_W-1:0] payloads[$];
    payloads = {23'h000001, 23'h001FFF, 23'h000AAA, 23'h001000, 23'h002000, 23'h3FE000,
                23'h3FFFFF, 23'h200000, 23'h400000, 23'h400001, 23'h401FFF, 23'h7FE000,
                23'h7FFFFF, 23'h5A6000, 23'h1B2000};
    foreach (payloads[i]) check_both_signs({1'b0, 8'hFF, payloads[i]});
    repeat (20000) begin
      logic [FLOAT_MANT_W-1:0] payload;
      payload = 23'($urandom);
      if (payload == 0) payload = 1;
      check_both_signs({1'b0, 8'hFF, payload});
    end
  endtask

  task automatic sweep_random();
    repeat (RANDOM_UNIFORM) check_round($urandom);
    repeat (RANDOM_NEAR) begin
      logic [FLOAT_W-1:0] word;
      word = $urandom;
      word[30:23] = 8'(97 + $urandom_range(0, 46));
      check_round(word);
    end
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    foreach (class_count[i]) class_count[i] = 0;
    checked = 0;
    round_in = '0;
    widen_in = '0;
    #1;

    // Rule values
    check_literal(32'h7F80_0001, 16'h7E00);
    check_literal(32'hFFC0_0000, 16'hFE00);
    check_literal(32'h7F80_0000, 16'h7C00);
    check_literal(32'hFF80_0000, 16'hFC00);
    check_literal(32'h0000_0000, 16'h0000);
    check_literal(32'h8000_0000, 16'h8000);
    check_literal(32'h477F_E000, 16'h7BFF);
    check_literal(32'h477F_EFFF, 16'h7BFF);
    check_literal(32'h477F_F000, 16'h7C00);
    check_literal(32'hC77F_F000, 16'hFC00);
    check_literal(32'h477F_F001, 16'h7C00);
    check_literal(32'h477F_DFFF, 16'h7BFF);
    check_literal(32'h4780_0000, 16'h7C00);
    check_literal(32'h7F7F_FFFF, 16'h7C00);
    check_literal(32'h3380_0000, 16'h0001);
    check_literal(32'h337F_FFFF, 16'h0001);
    check_literal(32'h3380_0001, 16'h0001);
    check_literal(32'h3300_0000, 16'h0000);
    check_literal(32'hB300_0000, 16'h8000);
    check_literal(32'h3300_0001, 16'h0001);
    check_literal(32'h32FF_FFFF, 16'h0000);
    check_literal(32'h33C0_0000, 16'h0002);
    check_literal(32'h3420_0000, 16'h0002);
    check_literal(32'h3460_0000, 16'h0004);
    check_literal(32'h3880_0000, 16'h0400);
    check_literal(32'h387F_E000, 16'h0400);
    check_literal(32'h387F_DFFF, 16'h03FF);
    check_literal(32'h387F_C000, 16'h03FF);
    check_literal(32'h0000_0001, 16'h0000);
    check_literal(32'h807F_FFFF, 16'h8000);
    check_literal(32'h3F80_1000, 16'h3C00);
    check_literal(32'h3F80_3000, 16'h3C02);
    check_literal(32'h3F80_1001, 16'h3C01);
    check_literal(32'h42C8_0FDF, 16'h5640);
    check_literal(32'h7FA0_0000, 16'h7F00);
    check_literal(32'hFF80_2000, 16'hFE01);

    sweep_halves();
    sweep_midpoints();
    sweep_exponents();
    sweep_nans();
    sweep_random();

    foreach (class_count[i]) begin
      if (class_count[i] == 0) $fatal(1, "tb_ath_fp16: class %s never reached", CLASS_NAMES[i]);
      summary = {summary, $sformatf(" %s %0d", CLASS_NAMES[i], class_count[i])};
    end
    $display("tb_ath_fp16: %0d checks passed,%s", checked, summary);
    $finish;
  end
endmodule
