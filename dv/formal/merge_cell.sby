# Merge cell at 4-bit keys and 3-bit tags, every task unbounded
# perm is proved by k-induction with the cell invariants of fv_merge.sv (HELPERS).
[tasks]
runs safety
perm safety
cover safety
progress live
cover_progress live

[options]
runs: mode prove
perm: mode prove
perm: depth 3
progress: mode prove
cover: mode cover
cover: depth 24
cover_progress: mode cover
cover_progress: depth 24

[engines]
runs: abc pdr
perm: smtbmc yices
progress: abc pdr
cover: smtbmc bitwuzla
cover_progress: smtbmc bitwuzla

[script]
runs: read_slang --top fv_merge -G WAYS=2 -G COUNTS=0 -G TOKENS=0 ath_merge_cell.sv merge_monitor.sv fv_merge.sv
perm: read_slang --top fv_merge -G WAYS=2 -G RUNS=0 -G HELPERS=1 ath_merge_cell.sv merge_monitor.sv fv_merge.sv
cover: read_slang --top fv_merge -G WAYS=2 ath_merge_cell.sv merge_monitor.sv fv_merge.sv
live: read_slang --top fv_merge -G WAYS=2 -G RUNS=0 -G COUNTS=0 -G TOKENS=0 -G PROGRESS=1 -G READY_GAP=2 -G WAIT_BOUND=3 ath_merge_cell.sv merge_monitor.sv fv_merge.sv
prep -top fv_merge

[files]
../../rtl/ath_merge_cell.sv
merge_monitor.sv
fv_merge.sv
