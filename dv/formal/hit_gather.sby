# Hit gather at 8 entries and 2 bins from the true reset, unbounded by k-induction with the
# helpers of fv_hit_gather.sv
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc yices
cover: smtbmc bitwuzla

[script]
prove: read_slang --top fv_hit_gather -G ENTRIES=8 -G BINS=2 -G HELPERS=1 ath_pkg.sv ath_hit_gather.sv fv_hit_gather.sv
cover: read_slang --top fv_hit_gather -G ENTRIES=8 -G BINS=2 ath_pkg.sv ath_hit_gather.sv fv_hit_gather.sv
prep -top fv_hit_gather

[files]
../../rtl/ath_pkg.sv
../../rtl/ath_hit_gather.sv
fv_hit_gather.sv
