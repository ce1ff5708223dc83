#!/usr/bin/env bash
# Applies each mutant row of the named units to a copy of the tree and runs its test there.
# A kill is a failing run (an assertion, a check or the cycle watchdog). A build error, a
# vanished line or a time-out is no kill and fails this script. A survivor marked equivalent
# passes only when equiv.sh proves it.
set -u
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
build=${BUILD:-build}
run_dir=${RUN_DIR:-$build/runs/seed1}
run_flags=${RUN_FLAGS:-+verilator+rand+reset+2 +verilator+seed+1 +seed=1}
work=${MUTANT_DIR:-$build/mutants}
limit=${MUTANT_TIMEOUT:-300}
export BUILD=$build RUN_DIR=$run_dir RUN_FLAGS=$run_flags MUTANT_DIR=$work MUTANT_TIMEOUT=$limit
[[ $build != /* ]] || { echo "mutants: BUILD must be relative, it is rebuilt inside each copy"; exit 1; }

# Build folder and binary of a test target. An FP16 unit build keeps the testbench's name.
locate() {
  target=${1#test-}
  binary="$build/$target/Vtb_$target"
  [[ -d dv/unit/$target ]] || binary="$build/$target/Vtb_${target%_fp16}"
}

# Base of one test: a copy of the tree with the build and the passed run of make test
# Its build is where every row of that test starts, and the test must have passed on it, or no
# failure of a row would mean anything.
if [[ ${1:-} == --base ]]; then
  locate "$2"
  dir="$work/base/$target"
  rm -rf "$dir"
  mkdir -p "$dir/tree/$build"
  cp -r rtl dv syn Makefile "$dir/tree"/
  cp -a "$build/$target" "$dir/tree/$build"/
  case $(cut -d' ' -f1 "$run_dir/$2.result" 2>/dev/null) in
    PASS) echo "PASSED" >"$dir/result" ;;
    FAIL) echo "BASE-FAILS" >"$dir/result" ;;
    *) echo "BASE-MISSING" >"$dir/result" ;;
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
    rm -rf "${dir:?}/$build"
    exit 0
  fi

  # The build takes its compile jobs from the schedule's job server
  start=$SECONDS
  if make -s -C "$dir" "$binary" VERILATOR=dv/mutants/verilate.sh >"$dir/build.log" 2>&1; then
    built=$SECONDS
    # shellcheck disable=SC2086
    (cd "$dir" && timeout "$limit" "$binary" $run_flags +verilator+coverage+file+$build/row.dat >run.log 2>&1)
    case $? in
      0) echo "SURVIVED" >"$dir/result" ;;
      124) echo "TIMEOUT" >"$dir/result" ;;
      *) echo "KILLED" >"$dir/result" ;;
    esac
    echo "build $((built - start)) s, run $((SECONDS - built)) s" >"$dir/seconds"
  else
    echo "BUILD-ERROR" >"$dir/result"
  fi
  rm -rf "${dir:?}/$build"

  # The proof runs in the row's slot, and eqy's own make shares the job server. Stdin comes
  # from /dev/null so that eqy cannot read the table.
  if [[ $(cat "$dir/result") == SURVIVED && (${waiver:-} == equivalent || ${waiver:-} == "equivalent "*) ]]; then
    if dv/mutants/equiv.sh "$id" </dev/null >"$dir/equiv.log" 2>&1; then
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
# Make runs the rows, each after the base of its test. Tests with more rows come first, a row
# marked equivalent counting three times for its proof, and within a test the rows marked
# equivalent lead, so the longest chains start first and the tail is short.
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

# Inside make -j the rows share its job server, and on their own they get one of PARALLEL jobs
if [[ ${MAKEFLAGS:-} == *jobserver* ]]; then
  make -s -k -f "$schedule" all
else
  make -s -k -j "${PARALLEL:-$(nproc)}" -f "$schedule" all
fi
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
