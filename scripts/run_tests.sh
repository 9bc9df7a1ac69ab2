#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run a list of top-level tests on one build
# =============================================================================
# Usage: run_tests.sh BINARY LIST LOGDIR [JOBS]
# Each LIST line is "name plusargs...", the plusargs selecting the test. Up to
# JOBS tests run at once. A test named in dv/tb/known_failures.txt is reported
# but does not fail the run; every other test must exit cleanly and print a
# line starting with PASS. With COVERAGE_DIR set, each test writes its coverage
# data to COVERAGE_DIR/<name>.dat.
set -u
binary=$1
list=$2
logdir=$3
jobs=${4:-1}
known_file=dv/tb/known_failures.txt
mkdir -p "$logdir"

run_one() {
  local name=$1
  shift
  local start status
  local extra=()
  if [[ -n "${COVERAGE_DIR:-}" ]]; then
    rm -f "$COVERAGE_DIR/$name.dat"
    extra=("+verilator+coverage+file+$COVERAGE_DIR/$name.dat")
  fi
  start=$(date +%s)
  "$binary" "$@" "${extra[@]}" +verilator+rand+reset+2 > "$logdir/$name.log" 2>&1
  status=$?
  echo "$status $(( $(date +%s) - start ))" > "$logdir/$name.status"
}

# launch
names=()
while read -r name args; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  names+=("$name")
  rm -f "$logdir/$name.status"
  while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do
    wait -n
  done
  # shellcheck disable=SC2086
  run_one "$name" $args &
done < "$list"
wait

# report in list order
passed=0
failed=0
known=0
for name in "${names[@]}"; do
  log="$logdir/$name.log"
  if [[ -f "$logdir/$name.status" ]]; then
    read -r status secs < "$logdir/$name.status"
  else
    status=255
    secs=0
  fi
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
done

echo "$passed passed, $failed failed, $known known failures"
[[ $passed -gt 0 && $failed -eq 0 ]]
