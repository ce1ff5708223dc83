# Free list at 16 slots from the true reset, unbounded, and at its full size of 2,048 slots
# The full-size check starts from the state after 2,046 allocations with no free (seed
# counter at 2,046, two slots free), because from the true reset the seed phase lasts
# 2,048 cycles. It is bounded at depth 16.
[tasks]
prove small
offer small
bmc full
cover full

[options]
prove: mode prove
prove: depth 2
offer: mode prove
offer: depth 5
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
offer: smtbmc yices
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
prove: read_slang --top fv_freelist -G SLOTS=16 -G HELPERS=1 -G OFFER_RULE=0 ath_pkg.sv fv_spram.sv ath_freelist.sv fv_freelist.sv
offer: read_slang --top fv_freelist -G SLOTS=16 -G HELPERS=1 -G SLOT_RULES=0 -G OFFER_BOUND=3 ath_pkg.sv fv_spram.sv ath_freelist.sv fv_freelist.sv
full: read_slang --top fv_freelist -G HELD_START=2046 -G OFFER_BOUND=3 ath_pkg.sv ath_spram.sv ath_freelist.sv fakeram_models.v fv_freelist.sv
small: prep -top fv_freelist
full: prep -top fv_freelist
full: opt_dff -nodffe
full: select -assert-count 1 w:u_dut.seed_r %ci1 t:$sdff %i
full: select -assert-count 1 w:u_dut.count_r %ci1 t:$sdff %i
full: setparam -set SRST_VALUE 12'd2046 w:u_dut.seed_r %ci1 t:$sdff %i
full: setparam -set SRST_VALUE 12'd2 w:u_dut.count_r %ci1 t:$sdff %i

[files]
../../rtl/ath_pkg.sv
../../rtl/ath_spram.sv
../../rtl/ath_freelist.sv
../../syn/fakeram_models.v
fv_spram.sv
fv_freelist.sv
