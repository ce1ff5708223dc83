#!/usr/bin/env bash
# Draws the mutant lines once with shuf and writes dv/mutants/mutants.tsv.
# The mutants are deliberate test bugs, applied to a copy of the RTL by run.sh.
# Later draws only add rows: existing ids are kept and new ones appended. With
# SINCE=REV only lines added or changed since that git revision are candidates, and
# FILES="..." limits the draw to those files.
set -euo pipefail
cd "$(dirname "$0")/../.."

count=${1:-30}
seed=${SEED:-atherstone}
table=dv/mutants/mutants.tsv

# Fixed operator list, tried in this order on the drawn line
operators=(
  '==#!='
  '!=#=='
  '&&#||'
  '||#&&'
  ' >= # > '
  ' < # <= '
  ' > # >= '
  "+ 1'b1#- 1'b1"
  ' + 1# - 1'
  ' - 1# + 1'
  "1'b1#1'b0"
  "1'b0#1'b1"
  ' & # | '
  ' | # & '
  '!#'
  '~#'
)

unit_of() {
  local base
  base=$(basename "$1" .sv)
  base=${base#ath_}
  base=${base%%_*}
  # The free list is part of ingest; the save and restore engines have their own tests
  [[ $base == freelist ]] && base=ingest
  case $(basename "$1" .sv) in
    ath_ctx_save | ath_ctx_restore | ath_hit_gather | ath_hit_store | ath_hit_drain)
      base=$(basename "$1" .sv) && base=${base#ath_} ;;
    ath_rfram) base=hit_store ;;
  esac
  echo "ath_$base"
}

# Candidate lines: RTL logic before the assertion section; no comments, loop
# headers, parameters or reset conditions
candidates=$(mktemp)
# FILES narrows the draw to some RTL files
for file in ${FILES:-rtl/ath_*.sv}; do
  case $file in
    rtl/ath_pkg.sv | rtl/ath_rsu.sv | rtl/ath_fifo.sv | rtl/ath_reg_slice.sv | rtl/ath_spram.sv) continue ;;
  esac
  # Lines changed since SINCE: "all" for a file that did not exist then
  changed=all
  if [[ -n ${SINCE:-} ]] && git cat-file -e "$SINCE:$file" 2>/dev/null; then
    changed=$(git diff -U0 "$SINCE" -- "$file" |
      sed -n 's/^@@ -[0-9,]* +\([0-9]*\)\(,\([0-9]*\)\)\{0,1\} @@.*/\1 \3/p' |
      awk '{ n = ($2 == "") ? 1 : $2; for (i = 0; i < n; i++) printf "%d ", $1 + i }')
    [[ -z $changed ]] && continue
  fi
  awk -v file="$file" -v changed=" $changed " '
    /`ifndef SYNTHESIS/ { stop = 1 }
    stop { next }
    changed != " all " && index(changed, " " NR " ") == 0 { next }
    /^[[:space:]]*\/\// { next }
    /^[[:space:]]*for \(|localparam|parameter|if \(!i_rst_n\)/ { next }
    /(assign|<=|=|if \(|case)/ && /(==|!=|&&|\|\|| >=? | < |\+ 1|- 1|1'\''b[01]| & | \| |!|~)/ {
      kind = ($0 ~ /(valid|ready|state|count|ptr|last|start|done|open|busy|full|empty|if \(|grant|wait|credit|head|sel)/) ? "control" : "data"
      printf "%s\t%d\t%s\n", file, NR, kind
    }' "$file" >>"$candidates"
done

next_id=1
if [[ -f $table ]]; then
  next_id=$(($(tail -n +2 "$table" | cut -f1 | sort -n | tail -n 1) + 1))
else
  printf 'id\tunit\tfile\tline\tkind\told\tnew\ttest\n' >"$table"
fi

half=$((count / 2))
for kind in control data; do
  while IFS=$'\t' read -r file line _; do
      text=$(sed -n "${line}p" "$file")
      for pair in "${operators[@]}"; do
        old=${pair%%#*}
        new=${pair#*#}
        if [[ $text == *"$old"* ]]; then
          unit=$(unit_of "$file")
          printf '%d\t%s\t%s\t%d\t%s\t%s\t%s\ttest-%s\n' \
            "$next_id" "$unit" "$file" "$line" "$kind" "$old" "$new" "$unit" >>"$table"
          next_id=$((next_id + 1))
          break
        fi
      done
  done < <(grep -P "\t$kind\$" "$candidates" | shuf -n "$half" --random-source=<(yes "$seed-$kind"))
done
rm -f "$candidates"
echo "rows in $table: $(($(wc -l <"$table") - 1))"
