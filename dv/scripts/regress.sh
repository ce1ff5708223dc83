#!/usr/bin/env bash
# Runs the given make test targets once per seed in SEEDS through run_tests.sh, with one
# summary line per seed and a total. Fails if any test fails that KNOWN_FAIL does not list.
set -u
log_root=${LOG_ROOT:-build/regress}
mkdir -p "$log_root"
status=0
passed=0
failed=0
known=0

for seed in ${SEEDS:-1}; do
  summary_file=$log_root/seed$seed.txt
  SEED=$seed LOG_DIR=$log_root/seed$seed dv/scripts/run_tests.sh "$@" >"$summary_file" 2>&1 || status=1
  read -r seed_passed _ seed_failed _ < <(tail -1 "$summary_file")
  seed_known=$(sed -n 's/^known failures: //p' "$summary_file")
  names=$(awk '$1 == "FAIL" {print $2} $2 == "FAIL" {print $1} $1 == "KNOWN-FAIL" {print $2 " (known)"}' \
    "$summary_file" | paste -sd ' ' -)
  echo "seed $seed: ${seed_passed:-0} passed, ${seed_failed:-?} failed, ${seed_known:-0} known failures${names:+: $names}"
  passed=$((passed + ${seed_passed:-0}))
  failed=$((failed + ${seed_failed:-1}))
  known=$((known + ${seed_known:-0}))
done

echo "total: $passed passed, $failed failed, $known known failures over seeds ${SEEDS:-1}"
exit $status
