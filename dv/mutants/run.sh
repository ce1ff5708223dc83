#!/usr/bin/env bash
# Applies each mutant (a deliberate test bug) to a copy of the tree and runs its test.
# Usage: run.sh UNIT... ; only rows of the named units run.
# A kill is a failing test run (an assertion, a check or the cycle watchdog).
# A build error, a vanished line or a wall-clock time-out is no kill and fails this script.
# A survivor marked equivalent passes only when dv/mutants/equiv.sh proves it with eqy.
set -u
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
work=${MUTANT_DIR:-build/mutants}
parallel=${PARALLEL:-4}
limit=${MUTANT_TIMEOUT:-300}

# One row, run by xargs
if [[ ${1:-} == --row ]]; then
  shift
  id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  dir="$work/$id"
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl dv syn Makefile "$dir"/
  if ! python3 dv/mutants/apply.py "$dir/$file" "$line" "$old" "$new"; then
    echo "LINE-GONE" >"$dir/result"
    exit 0
  fi
  target=${test#test-}
  # An FP16 build of a unit test (test-<unit>_fp16) keeps the testbench's own name
  binary="build/$target/Vtb_$target"
  [[ -d dv/unit/$target ]] || binary="build/$target/Vtb_${target%_fp16}"
  if ! make -s -C "$dir" "$binary" JOBS=2 >"$dir/build.log" 2>&1; then
    echo "BUILD-ERROR" >"$dir/result"
    exit 0
  fi
  (cd "$dir" && timeout "$limit" "$binary" +verilator+rand+reset+2 +verilator+seed+1 >run.log 2>&1)
  status=$?
  if [[ $status -eq 124 ]]; then
    echo "TIMEOUT" >"$dir/result"
  elif [[ $status -ne 0 ]]; then
    echo "KILLED" >"$dir/result"
  else
    echo "SURVIVED" >"$dir/result"
  fi
  rm -rf "$dir/build/$target"
  exit 0
fi

units=" $* "
[[ -f $table ]] || { echo "mutants: $table missing"; exit 1; }
mkdir -p "$work"

tail -n +2 "$table" | while IFS=$'\t' read -r id unit file line kind old new test waiver; do
  [[ $units == *" $unit "* ]] || continue
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -n 6 -P "$parallel" "$0" --row

bad=0
ran=0
while IFS=$'\t' read -r id unit file line kind old new test waiver; do
  [[ $units == *" $unit "* ]] || continue
  ran=$((ran + 1))
  result=$(cat "$work/$id/result" 2>/dev/null || echo NO-RESULT)
  # Stdin comes from /dev/null so that eqy cannot read the table
  if [[ $result == SURVIVED && (${waiver:-} == equivalent || ${waiver:-} == "equivalent "*) ]]; then
    if dv/mutants/equiv.sh "$id" </dev/null >"$work/$id/equiv.log" 2>&1; then
      result=PROVED-EQUIVALENT
    else
      result=NOT-PROVED
    fi
  fi
  printf 'mutant %-3s %-13s %-17s %s:%s  %s -> %s\n' "$id" "$unit" "$result" "$file" "$line" "$old" "$new"
  case $result in
    KILLED | PROVED-EQUIVALENT) ;;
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
