# Structural checks on the synthesis view: no latch, loop, undriven or multiply driven net
read_slang -DSYNTHESIS -f rtl/ath_rsu.f syn/fakeram_models.v --top ath_rsu
blackbox fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 fakeram_512x8
hierarchy -check -top ath_rsu
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
stat
