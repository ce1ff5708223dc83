#!/usr/bin/env bash
# make test once per seed of SEEDS, one summary line per seed and a total
set -u
log_root=${LOG_ROOT:-build/regress}
mkdir -p "$log_root"
status=0
passed=0
failed=0
known=0

for seed in ${SEEDS:-1}; do
  summary=$log_root/seed$seed.txt
  make --no-print-directory test SEED="$seed" >"$summary" 2>&1 || status=1
  # A failing make test ends with make's own error line, so the totals are found by their form
  read -r seed_passed _ seed_failed _ < <(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$summary" | tail -1)
  seed_known=$(sed -n 's/^known failures: //p' "$summary")
  names=$(awk '$1 == "FAIL" {print $2} $1 == "KNOWN-FAIL" {print $2 " (known)"}' "$summary" | paste -sd ' ' -)
  echo "seed $seed: ${seed_passed:-0} passed, ${seed_failed:-?} failed, ${seed_known:-0} known failures${names:+: $names}"
  passed=$((passed + ${seed_passed:-0}))
  failed=$((failed + ${seed_failed:-1}))
  known=$((known + ${seed_known:-0}))
done

echo "total: $passed passed, $failed failed, $known known failures over seeds ${SEEDS:-1}"
exit $status
