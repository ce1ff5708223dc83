# Binary16 converters: every binary16 value widened and rounded back, the sign and NaN rules
# of rounding over every single, and both converters against reference models. Both are
# combinational, so depth 1 covers every input.
[tasks]
round_trip
sign
reference

[options]
mode bmc
depth 1

[engines]
smtbmc yices

[script]
round_trip: read_slang --top fv_fp16 -G SINGLE_RULES=0 -G REFERENCE=0 ath_pkg.sv ath_fp16_round.sv ath_fp16_widen.sv fv_fp16.sv
sign: read_slang --top fv_fp16 -G ROUND_TRIP=0 -G REFERENCE=0 ath_pkg.sv ath_fp16_round.sv ath_fp16_widen.sv fv_fp16.sv
reference: read_slang --top fv_fp16 -G ROUND_TRIP=0 -G SINGLE_RULES=0 ath_pkg.sv ath_fp16_round.sv ath_fp16_widen.sv fv_fp16.sv
prep -top fv_fp16

[files]
../../rtl/ath_pkg.sv
../../rtl/ath_fp16_round.sv
../../rtl/ath_fp16_widen.sv
fv_fp16.sv
