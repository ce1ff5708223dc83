# Ingest heads at 4 contexts and 2 data bits a ray, from the true reset. The proof is unbounded
# (abc pdr), and cover_slot shows that a head able to move once may wait longer than four cycles.
[tasks]
prove
cover
cover_slot

[options]
prove: mode prove
cover: mode cover
cover: depth 16
cover_slot: mode cover
cover_slot: depth 12

[engines]
prove: abc pdr
cover: smtbmc bitwuzla
cover_slot: smtbmc bitwuzla

[script]
prove: read_slang --top fv_ingest -G CONTEXTS=4 -G DATA_W=2 ath_pkg.sv ath_ingest_buffer.sv ath_ingest_arbiter.sv ath_ingest_restore.sv ingest_heads.sv fv_ingest.sv
cover: read_slang --top fv_ingest -G CONTEXTS=4 -G DATA_W=2 ath_pkg.sv ath_ingest_buffer.sv ath_ingest_arbiter.sv ath_ingest_restore.sv ingest_heads.sv fv_ingest.sv
cover_slot: read_slang --top fv_ingest -G CONTEXTS=4 -G DATA_W=2 -G SLOT_ONLY=1 ath_pkg.sv ath_ingest_buffer.sv ath_ingest_arbiter.sv ath_ingest_restore.sv ingest_heads.sv fv_ingest.sv
prep -top fv_ingest

[files]
../../rtl/ath_pkg.sv
../../rtl/ath_ingest_buffer.sv
../../rtl/ath_ingest_arbiter.sv
../../rtl/ath_ingest_restore.sv
ingest_heads.sv
fv_ingest.sv
