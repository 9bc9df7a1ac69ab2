#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run a list of top-level tests on one build
# =============================================================================
# Usage: run_tests.sh BINARY LIST LOGDIR [JOBS]
# Each LIST line is "name plusargs...", the plusargs selecting the test. Up to
# JOBS tests run at once, each from the random initial state drawn on its own
# +SEED (1 where the row has none). A test passes when it exits 0, prints a
# line starting with PASS and logs no failure message. With COVERAGE_DIR set,
# each test writes its coverage data to COVERAGE_DIR/<name>.dat.
#
# Each line of dv/tb/known_failures.txt is "name | pattern | reason". A listed
# test that fails is counted as known only if it exited with status 1, the
# status of $fatal, and its one failure message matches the pattern (grep -E);
# any other or further failure message fails the run.
set -u
binary=$1
list=$2
logdir=$3
jobs=${4:-1}
known_file=dv/tb/known_failures.txt
mkdir -p "$logdir"

# Every failure form of the testbench and of Verilator: $fatal, $error and
# assertion lines, $stop, warnings, the env's FAIL and watchdog lines, and
# crashes inside the runtime. The $stop and abort lines that Verilator prints
# after a $fatal belong to it and are not counted again.
failure='%(Fatal|Error|Warning)|\bFAIL\b|Aborting|[Ss]egmentation|[Cc]ore dumped|terminate called|[Tt]ime-?out|[Ww]atchdog'
trailer='^%Error: [^ ]+: Verilog \$stop$|^Aborting\.\.\.$'

run_one() {
  local name=$1
  shift
  local start status seed=1
  local extra=()
  if [[ -n "${COVERAGE_DIR:-}" ]]; then
    rm -f "$COVERAGE_DIR/$name.dat"
    extra=("+verilator+coverage+file+$COVERAGE_DIR/$name.dat")
  fi
  for arg in "$@"; do
    [[ $arg == +SEED=* ]] && seed=${arg#+SEED=}
  done
  echo "INIT +verilator+rand+reset+2 +verilator+seed+$seed" > "$logdir/$name.log"
  start=$(date +%s)
  "$binary" "$@" "${extra[@]}" +verilator+rand+reset+2 "+verilator+seed+$seed" >> "$logdir/$name.log" 2>&1
  status=$?
  echo "$status $(( $(date +%s) - start ))" > "$logdir/$name.status"
}

# known failures
declare -A known_pattern known_reason
if [[ -f $known_file ]]; then
  while IFS= read -r line; do
    [[ -z "$line" || "$line" == \#* ]] && continue
    rest=${line#* | }
    if [[ "$rest" == "$line" || "$rest" != *" | "* ]]; then
      echo "FAIL  $known_file: line not in the form name | pattern | reason: $line"
      exit 1
    fi
    known_pattern[${line%% | *}]=${rest% | *}
    known_reason[${line%% | *}]=${rest##* | }
  done < "$known_file"
fi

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
  messages=$(grep -E "$failure" "$log" | grep -Ev "$trailer")
  listed=""
  [[ -n "${known_pattern[$name]+set}" ]] && listed=", listed as a known failure"
  if [[ $status -eq 0 && -z "$messages" ]] && grep -q "^PASS" "$log"; then
    echo "pass  $name (${secs} s$listed)"
    passed=$((passed + 1))
  elif [[ -n "$listed" && $status -eq 1 && -n "$messages" && $(wc -l <<< "$messages") -eq 1 ]] &&
       grep -Eq -- "${known_pattern[$name]}" <<< "$messages"; then
    echo "known $name (${secs} s): ${known_reason[$name]}"
    echo "      $messages"
    known=$((known + 1))
  else
    echo "FAIL  $name (${secs} s, exit $status$listed), log $log"
    tail -15 "$log" | sed 's/^/      /'
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed, $known known failures"
[[ $passed -gt 0 && $failed -eq 0 ]]
