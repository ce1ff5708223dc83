#!/usr/bin/env bash
# Runs make test targets in parallel and prints one summary line.
# KNOWN_FAIL lists targets whose failure is reported but does not fail the run.
set -u
log_dir=${LOG_DIR:-build/logs}
parallel=${PARALLEL:-4}
mkdir -p "$log_dir"

run_one() {
  local target=$1
  local log="$LOG_DIR_EXPORT/$target.log"
  local start=$SECONDS
  if make -s "$target" JOBS=2 ${SEED:+SEED=$SEED} >"$log" 2>&1; then
    echo "$target PASS $((SECONDS - start))s" >"$log.result"
  else
    echo "$target FAIL $((SECONDS - start))s" >"$log.result"
  fi
}
export -f run_one
export LOG_DIR_EXPORT=$log_dir

rm -f "$log_dir"/*.result
printf '%s\n' "$@" | xargs -P "$parallel" -I{} bash -c 'run_one {}'

passed=0
failed=0
known=0
for target in "$@"; do
  result_file="$log_dir/$target.log.result"
  if [[ ! -f $result_file ]]; then
    echo "$target FAIL (no result)"
    failed=$((failed + 1))
    continue
  fi
  read -r _ verdict took <"$result_file"
  grep -h '^MEASURE' "$log_dir/$target.log" || true
  if [[ $verdict == PASS ]]; then
    echo "PASS $target ($took)"
    passed=$((passed + 1))
  elif [[ " ${KNOWN_FAIL:-} " == *" $target "* ]]; then
    echo "KNOWN-FAIL $target ($took), listed in the README known issues"
    tail -5 "$log_dir/$target.log" | sed 's/^/    /'
    known=$((known + 1))
  else
    echo "FAIL $target ($took)"
    tail -30 "$log_dir/$target.log" | sed 's/^/    /'
    failed=$((failed + 1))
  fi
done

echo "known failures: $known"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
