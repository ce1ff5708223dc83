# Structural checks on the synthesis view: no latch, loop, undriven or multiply driven net
read_slang -DSYNTHESIS -f rtl/ath_rsu.f syn/fakeram_models.v --top ath_rsu
hierarchy -check -top ath_rsu
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
stat
