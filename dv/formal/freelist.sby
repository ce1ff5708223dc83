# Free list at its full size of 2,048 slots
# The proof starts from the state after 2,046 allocations with no free (seed counter at
# 2,046, two slots free), because from the true reset the seed phase lasts 2,048 cycles.
# bmc is bounded at depth 16.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 24

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang --top fv_freelist -G HELD_START=2046 ath_pkg.sv ath_spram.sv ath_freelist.sv fakeram_models.v fv_freelist.sv
prep -top fv_freelist
opt_dff -nodffe
select -assert-count 1 w:u_dut.seed_r %ci1 t:$sdff %i
select -assert-count 1 w:u_dut.count_r %ci1 t:$sdff %i
setparam -set SRST_VALUE 12'd2046 w:u_dut.seed_r %ci1 t:$sdff %i
setparam -set SRST_VALUE 12'd2 w:u_dut.count_r %ci1 t:$sdff %i

[files]
../../rtl/ath_pkg.sv
../../rtl/ath_spram.sv
../../rtl/ath_freelist.sv
../../syn/fakeram_models.v
fv_freelist.sv
