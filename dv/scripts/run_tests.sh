#!/usr/bin/env bash
# Summary of make test runs: run_tests.sh RUN_DIR TARGET...
# KNOWN_FAIL lists targets whose failure is reported but does not fail the run.
set -u
run_dir=$1
shift
passed=0
failed=0
known=0

for target in "$@"; do
  log=$run_dir/$target.log
  if ! read -r verdict seconds 2>/dev/null <"$run_dir/$target.result"; then
    echo "FAIL $target (no result)"
    failed=$((failed + 1))
    continue
  fi
  grep -h '^MEASURE' "$log" 2>/dev/null
  if [[ $verdict == PASS ]]; then
    echo "PASS $target (${seconds}s)"
    passed=$((passed + 1))
  elif [[ " ${KNOWN_FAIL:-} " == *" $target "* ]]; then
    echo "KNOWN-FAIL $target (${seconds}s), listed in the README known issues"
    tail -5 "$log" | sed 's/^/    /'
    known=$((known + 1))
  else
    echo "FAIL $target (${seconds}s)"
    tail -30 "$log" | sed 's/^/    /'
    failed=$((failed + 1))
  fi
done

echo "known failures: $known"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
