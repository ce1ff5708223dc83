#!/usr/bin/env bash
# Applies each mutant (a deliberate test bug) to a copy of the tree and runs its test.
# Usage: run.sh UNIT... ; only rows of the named units run.
# A kill is a failing test run (an assertion, a check or the cycle watchdog).
# A build error or a wall-clock time-out is no kill and fails this script.
set -u
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
work=${MUTANT_DIR:-build/mutants}
parallel=${PARALLEL:-4}
limit=${MUTANT_TIMEOUT:-300}
units=" $* "

[[ -f $table ]] || { echo "mutants: $table missing"; exit 1; }
mkdir -p "$work"

run_row() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local dir="$WORK/$id"
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl dv syn Makefile "$dir"/
  if ! MUT_OLD=$old MUT_NEW=$new python3 - "$dir/$file" "$line" <<'PY'; then
import os, sys
path, line = sys.argv[1], int(sys.argv[2])
old, new = os.environ["MUT_OLD"], os.environ["MUT_NEW"]
text = open(path).read().split("\n")
if old not in text[line - 1]:
    sys.exit(1)
text[line - 1] = text[line - 1].replace(old, new, 1)
open(path, "w").write("\n".join(text))
PY
    echo "$id LINE-GONE" >"$dir/result"
    return
  fi
  local target=${test#test-}
  if ! make -s -C "$dir" "build/$target/Vtb_$target" JOBS=2 >"$dir/build.log" 2>&1; then
    echo "$id BUILD-ERROR" >"$dir/result"
    return
  fi
  (cd "$dir" && timeout "$LIMIT" "build/$target/Vtb_$target" +verilator+rand+reset+2 +verilator+seed+1 >run.log 2>&1)
  local status=$?
  if [[ $status -eq 124 ]]; then
    echo "$id TIMEOUT" >"$dir/result"
  elif [[ $status -ne 0 ]]; then
    echo "$id KILLED" >"$dir/result"
  else
    echo "$id SURVIVED" >"$dir/result"
  fi
}
export -f run_row
export WORK=$work LIMIT=$limit

tail -n +2 "$table" | while IFS=$'\t' read -r id unit file line kind old new test waiver; do
  [[ $units == *" $unit "* ]] || continue
  printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -n 7 -P "$parallel" bash -c 'run_row "$@"' _

bad=0
ran=0
while IFS=$'\t' read -r id unit file line kind old new test waiver; do
  [[ $units == *" $unit "* ]] || continue
  ran=$((ran + 1))
  result=$(cut -d' ' -f2 "$work/$id/result" 2>/dev/null || echo NO-RESULT)
  printf 'mutant %-3s %-13s %-9s %s:%s  %s -> %s\n' "$id" "$unit" "$result" "$file" "$line" "$old" "$new"
  case $result in
    KILLED) ;;
    SURVIVED)
      if [[ -n ${waiver:-} ]]; then
        echo "    waived: $waiver"
      else
        bad=$((bad + 1))
      fi
      ;;
    *) bad=$((bad + 1)) ;;
  esac
done < <(tail -n +2 "$table")
echo "mutants: $ran run, $bad not killed"
[[ $bad -eq 0 ]]
