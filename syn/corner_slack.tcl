# Worst slack and total negative slack of each corner, for syn/pnr_report.py
foreach corner $::env(CORNERS) {
  utl::metric_float "timing__setup__ws__corner:$corner" [worst_slack -max -scene $corner]
  utl::metric_float "timing__setup__tns__corner:$corner" [total_negative_slack -max -scene $corner]
  utl::metric_float "timing__hold__ws__corner:$corner" [worst_slack -min -scene $corner]
}
