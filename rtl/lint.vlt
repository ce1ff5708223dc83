`verilator_config
// Package constants are shared; each unit uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/ath_pkg.sv"
// One file holds the four macro models
lint_off -rule DECLFILENAME -file "*syn/fakeram_models.v"
