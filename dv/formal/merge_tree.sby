# Merge tree of seven cells at 4-bit keys and 3-bit tags
# safety is bounded at depth 10 and progress at depth 16, because abc pdr does not
# converge on the tree within ten minutes.
[tasks]
safety
cover
progress live
cover_progress live

[options]
safety: mode bmc
safety: depth 10
progress: mode bmc
progress: depth 16
cover: mode cover
cover: depth 16
cover_progress: mode cover
cover_progress: depth 16

[engines]
safety: abc bmc3
progress: abc bmc3
cover: smtbmc bitwuzla
cover_progress: smtbmc bitwuzla

[script]
safety: read_slang --top fv_merge -G WAYS=8 -G GROUP_W=4 -G COUNT_W=5 ath_merge_cell.sv ath_merge.sv merge_monitor.sv fv_merge.sv
cover: read_slang --top fv_merge -G WAYS=8 -G GROUP_W=4 -G COUNT_W=5 ath_merge_cell.sv ath_merge.sv merge_monitor.sv fv_merge.sv
live: read_slang --top fv_merge -G WAYS=8 -G GROUP_W=4 -G COUNT_W=5 -G RUNS=0 -G COUNTS=0 -G TOKENS=0 -G PROGRESS=1 -G READY_GAP=2 -G WAIT_BOUND=7 ath_merge_cell.sv ath_merge.sv merge_monitor.sv fv_merge.sv
prep -top fv_merge

[files]
../../rtl/ath_merge_cell.sv
../../rtl/ath_merge.sv
merge_monitor.sv
fv_merge.sv
