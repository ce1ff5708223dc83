#!/usr/bin/env bash
# Applies each mutant (a deliberate test bug) to a copy of the tree and runs its test.
# Usage: run.sh UNIT... ; only rows of the named units run.
# A kill is a failing test run (an assertion, a check or the cycle watchdog).
# A build error, a vanished line or a wall-clock time-out is no kill and fails this script.
# A survivor marked equivalent passes only when dv/mutants/equiv.sh proves it, with eqy or, for
# the rows of sby.txt, with sby.
set -u
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
work=${MUTANT_DIR:-build/mutants}
# A row's build spends most of its time verilating on one thread and then recompiles only a
# few files, so one row per core keeps the cores busy.
jobs=${MUTANT_JOBS:-2}
parallel=${PARALLEL:-$(nproc)}
limit=${MUTANT_TIMEOUT:-300}
export MUTANT_DIR=$work MUTANT_JOBS=$jobs MUTANT_TIMEOUT=$limit

# The builds below run their own make with their own jobs
if [[ ${1:-} == --base || ${1:-} == --row ]]; then
  unset MAKEFLAGS MFLAGS MAKELEVEL
fi

# Build folder and binary of a test target
# An FP16 build of a unit test (test-<unit>_fp16) keeps the testbench's own name
locate() {
  target=${1#test-}
  binary="build/$target/Vtb_$target"
  [[ -d dv/unit/$target ]] || binary="build/$target/Vtb_${target%_fp16}"
}

# Build the test in a tree with the reusing Verilator and run it there. status is "build" when
# the build failed, else the run's exit status (124 for a time-out). The run log is relative to
# the tree.
build_and_run() {
  local tree=$1 build_log=$2 run_log=$3 seconds=$4 start built
  start=$SECONDS
  if ! make -s -C "$tree" "$binary" JOBS="$jobs" VERILATOR=dv/mutants/verilate.sh \
    >"$build_log" 2>&1; then
    status=build
    return
  fi
  built=$SECONDS
  (cd "$tree" && timeout "$limit" "$binary" +verilator+rand+reset+2 +verilator+seed+1 >"$run_log" 2>&1)
  status=$?
  echo "build $((built - start)) s, run $((SECONDS - built)) s" >"$seconds"
}

# Unmutated build of one test, run once
# Its tree and object folder are the starting point of every row of that test, and the test
# must pass on it, or no failure of a row would mean anything.
if [[ ${1:-} == --base ]]; then
  locate "$2"
  dir="$work/base/$target"
  rm -rf "$dir"
  mkdir -p "$dir/tree"
  cp -r rtl dv syn Makefile "$dir/tree"/
  build_and_run "$dir/tree" "$dir/build.log" ../run.log "$dir/seconds"
  case $status in
    build) echo "BASE-BUILD-ERROR" >"$dir/result" ;;
    0) echo "PASSED" >"$dir/result" ;;
    124) echo "BASE-TIMEOUT" >"$dir/result" ;;
    *) echo "BASE-FAILS" >"$dir/result" ;;
  esac
  exit 0
fi

# One row, run by the schedule
if [[ ${1:-} == --row ]]; then
  id=$2
  IFS=$'\t' read -r _ unit file line _ old new test waiver \
    < <(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id' "$table")
  locate "$test"
  base="$work/base/$target"
  dir="$work/$id"
  rm -rf "$dir"
  mkdir -p "$dir"
  base_result=$(cat "$base/result" 2>/dev/null || echo "BASE-MISSING")
  if [[ $base_result != PASSED ]]; then
    echo "$base_result" >"$dir/result"
    exit 0
  fi

  # Copy with times kept, so that make sees the unmutated objects as up to date
  cp -a "$base/tree/." "$dir"/
  if ! python3 dv/mutants/apply.py "$dir/$file" "$line" "$old" "$new"; then
    echo "LINE-GONE" >"$dir/result"
    rm -rf "$dir/build"
    exit 0
  fi
  build_and_run "$dir" "$dir/build.log" run.log "$dir/seconds"
  case $status in
    build)
      echo "BUILD-ERROR" >"$dir/result"
      rm -rf "$dir/build"
      exit 0
      ;;
    0) echo "SURVIVED" >"$dir/result" ;;
    124) echo "TIMEOUT" >"$dir/result" ;;
    *) echo "KILLED" >"$dir/result" ;;
  esac
  rm -rf "$dir/build"

  # The proof runs in the row's slot, beside the other rows' builds. eqy's own make reads
  # MAKEFLAGS, so the partitions run as many at once as the builds' compile jobs.
  # Stdin comes from /dev/null so that eqy cannot read the table
  if [[ $status -eq 0 && (${waiver:-} == equivalent || ${waiver:-} == "equivalent "*) ]]; then
    if MAKEFLAGS=-j$jobs dv/mutants/equiv.sh "$id" </dev/null >"$dir/equiv.log" 2>&1; then
      echo "PROVED-EQUIVALENT" >"$dir/result"
    else
      echo "NOT-PROVED" >"$dir/result"
    fi
  fi
  exit 0
fi

units=" $* "
[[ -f $table ]] || { echo "mutants: $table missing"; exit 1; }
mkdir -p "$work"

# Schedule
# Make runs the rows, each after the unmutated build of its test. Tests with more rows come
# first, a row marked equivalent counting three times for its proof, and within a test the
# rows marked equivalent lead, so the longest chains start first and the tail is short.
declare -A weight
ids=() tests=() proofs=()
while IFS=$'\t' read -r id unit file line kind old new test waiver; do
  [[ $units == *" $unit "* ]] || continue
  proof=0
  [[ ${waiver:-} == equivalent || ${waiver:-} == "equivalent "* ]] && proof=1
  rm -rf "${work:?}/$id"
  ids+=("$id")
  tests+=("$test")
  proofs+=("$proof")
  weight[$test]=$((${weight[$test]:-0} + 1 + 2 * proof))
done < <(tail -n +2 "$table")
order=$(for test in "${!weight[@]}"; do echo "${weight[$test]} $test"; done | sort -k1,1nr -k2,2 | cut -d' ' -f2)

schedule="$work/schedule.mk"
{
  printf 'all:'
  for test in $order; do
    for proof in 1 0; do
      for i in "${!ids[@]}"; do
        if [[ ${tests[i]} == "$test" && ${proofs[i]} == "$proof" ]]; then
          printf ' row-%s' "${ids[i]}"
        fi
      done
    done
  done
  printf '\n.PHONY: all\n'
  for test in $order; do
    printf 'base-%s:\n\t@dv/mutants/run.sh --base %s\n' "$test" "$test"
  done
  for i in "${!ids[@]}"; do
    printf 'row-%s: base-%s\n\t@dv/mutants/run.sh --row %s\n' "${ids[i]}" "${tests[i]}" "${ids[i]}"
  done
} >"$schedule"
env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -s -k -j "$parallel" -f "$schedule" all
rm -rf "$work"/base/*/tree

bad=0
ran=0
while IFS=$'\t' read -r id unit file line kind old new test waiver; do
  [[ $units == *" $unit "* ]] || continue
  ran=$((ran + 1))
  result=$(cat "$work/$id/result" 2>/dev/null || echo NO-RESULT)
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
