#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run a list of top-level tests on one build
# =============================================================================
# Usage: run_tests.sh BINARY LIST LOGDIR
# Each LIST line is "name plusargs...", the plusargs selecting the test. A test
# named in dv/tb/known_failures.txt is reported but does not fail the run; every
# other test must exit cleanly and print a line starting with PASS.
set -u
binary=$1
list=$2
logdir=$3
known_file=dv/tb/known_failures.txt
mkdir -p "$logdir"

passed=0
failed=0
known=0
while read -r name args; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  log="$logdir/$name.log"
  start=$(date +%s)
  # shellcheck disable=SC2086
  "$binary" $args +verilator+rand+reset+2 > "$log" 2>&1
  status=$?
  secs=$(( $(date +%s) - start ))
  grep '^FIGURE' "$log" || true
  if [[ $status -eq 0 ]] && grep -q "^PASS" "$log"; then
    echo "pass  $name (${secs} s)"
    passed=$((passed + 1))
  elif [[ -f $known_file ]] && grep -q "^$name " "$known_file"; then
    echo "known $name (${secs} s): $(grep "^$name " "$known_file" | cut -d' ' -f2-)"
    tail -3 "$log" | sed 's/^/      /'
    known=$((known + 1))
  else
    echo "FAIL  $name (${secs} s), log $log"
    tail -15 "$log" | sed 's/^/      /'
    failed=$((failed + 1))
  fi
done < "$list"

echo "$passed passed, $failed failed, $known known failures"
[[ $passed -gt 0 && $failed -eq 0 ]]
