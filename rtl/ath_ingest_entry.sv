// Input entry: a ray's NaN flag above the ray, rounded to binary16 in the FP16 build
module ath_ingest_entry
  import ath_pkg::*;
#(
    parameter  bit          PAYLOAD_FP16 = 1'b0,
    localparam int unsigned ENTRY_W      = store_width(PAYLOAD_FP16) + 1
) (
    input  payload_t               i_payload,
    output logic     [ENTRY_W-1:0] o_entry
);

  localparam int unsigned FLOAT_EXP_LSB = 23;
  localparam int unsigned FLOAT_FRAC_W = 23;
  localparam int unsigned FLOAT_SIGN = FLOAT_W - 1;

  function automatic logic [FLOAT_W-1:0] lane(logic [TDATA_W-1:0] data, int unsigned index);
    return data[index*FLOAT_W+:FLOAT_W];
  endfunction

  // Sign bit left out, a NaN of either sign counts
  function automatic logic is_nan(logic [FLOAT_SIGN-1:0] magnitude);
    return (magnitude[FLOAT_EXP_LSB+:FLOAT_EXP_W] == '1) && (magnitude[FLOAT_FRAC_W-1:0] != '0);
  endfunction

  logic nan;

  // NaN flag
  // Rounding keeps every NaN a NaN and makes none, so the flag of the singles holds for the
  // halves too
  always_comb begin
    nan = 1'b0;
    for (int index = 0; index < N_LANES; index++) begin
      nan = nan || is_nan(lane(i_payload.data, index) [FLOAT_SIGN-1:0]);
    end
  end

  if (PAYLOAD_FP16) begin : g_half
    half_payload_t half;

    assign half.user = i_payload.user;
    for (genvar index = 0; index < N_LANES; index++) begin : g_round
      ath_fp16_round u_round (
          .i_value(float_t'(lane(i_payload.data, index))),
          .o_value(half.data[index*HALF_W+:HALF_W])
      );
    end

    assign o_entry = {nan, half};
  end else begin : g_single
    assign o_entry = {nan, i_payload};
  end

`ifndef SYNTHESIS

  if ($bits(o_entry) != (PAYLOAD_FP16 ? HALF_PAYLOAD_W : PAYLOAD_W) + 1) begin : g_width_error
    $error(
        "ingest entry of %0d bits in a build of %0d-bit rays",
        $bits(
            o_entry
        ),
        PAYLOAD_FP16 ? HALF_PAYLOAD_W : PAYLOAD_W
    );
  end

  if (PAYLOAD_FP16) begin : g_half_checks
    logic [N_LANES-1:0] single_sign;
    logic [N_LANES-1:0] half_sign;
    logic [N_LANES-1:0] half_nan;

    always_comb begin
      for (int index = 0; index < N_LANES; index++) begin
        half_t value;
        value = half_t'(g_half.half.data[index*HALF_W+:HALF_W]);
        single_sign[index] = i_payload.data[index*FLOAT_W+FLOAT_SIGN];
        half_sign[index] = value.sign;
        half_nan[index] = (value.exponent == '1) && (value.mantissa != '0);
      end
      if (!$isunknown(i_payload)) begin
        a_round_keeps_sign : assert final (half_sign == single_sign);
        a_round_keeps_nan : assert final (nan == (|half_nan));
      end
    end
  end

`endif

endmodule
