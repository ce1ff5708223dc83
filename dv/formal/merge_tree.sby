# Merge tree of seven cells at 4-bit keys and 3-bit tags
# runs is proved by k-induction with the cell invariants of fv_merge.sv (HELPERS).
# counts, tokens (with the ties) and progress are bounded, because neither abc pdr nor
# k-induction converged on them.
[tasks]
runs safety
counts safety
tokens safety
cover safety
progress live
cover_progress live

[options]
runs: mode prove
runs: depth 3
counts: mode bmc
counts: depth 10
tokens: mode bmc
tokens: depth 10
progress: mode bmc
progress: depth 20
cover: mode cover
cover: depth 16
cover_progress: mode cover
cover_progress: depth 16

[engines]
runs: smtbmc yices
counts: abc bmc3
tokens: abc bmc3
progress: abc bmc3
cover: smtbmc bitwuzla
cover_progress: smtbmc bitwuzla

[script]
runs: read_slang --top fv_merge -G WAYS=8 -G GROUP_W=4 -G COUNT_W=5 -G COUNTS=0 -G TOKENS=0 -G HELPERS=1 ath_merge_cell.sv ath_merge.sv merge_monitor.sv fv_merge.sv
counts: read_slang --top fv_merge -G WAYS=8 -G GROUP_W=4 -G COUNT_W=5 -G RUNS=0 -G TOKENS=0 ath_merge_cell.sv ath_merge.sv merge_monitor.sv fv_merge.sv
tokens: read_slang --top fv_merge -G WAYS=8 -G GROUP_W=4 -G COUNT_W=5 -G RUNS=0 -G COUNTS=0 ath_merge_cell.sv ath_merge.sv merge_monitor.sv fv_merge.sv
cover: read_slang --top fv_merge -G WAYS=8 -G GROUP_W=4 -G COUNT_W=5 ath_merge_cell.sv ath_merge.sv merge_monitor.sv fv_merge.sv
live: read_slang --top fv_merge -G WAYS=8 -G GROUP_W=4 -G COUNT_W=5 -G RUNS=0 -G COUNTS=0 -G TOKENS=0 -G PROGRESS=1 -G READY_GAP=1 -G WAIT_BOUND=6 ath_merge_cell.sv ath_merge.sv merge_monitor.sv fv_merge.sv
prep -top fv_merge

[files]
../../rtl/ath_merge_cell.sv
../../rtl/ath_merge.sv
merge_monitor.sv
fv_merge.sv
