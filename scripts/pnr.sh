#!/usr/bin/env bash
# =============================================================================
# pnr.sh : OpenROAD flow on ASAP7, one layout unit at a time
# =============================================================================
# Usage: pnr.sh OUTDIR [UNIT...]
# Without units every row of syn/pnr/units.txt is run. PNR_JOBS units run at
# a time (default 2) with PNR_CORES threads each (default 2). PNR_RESUME=1
# continues each unit from the last stage its earlier run finished, for a
# run stopped by the machine's memory, and adds the earlier run time.
set -uo pipefail
out=$(realpath -m "${1:-build/pnr}")
shift || true
only=" $* "
root=$(pwd)
export TMPDIR=/tmp TERM=xterm
jobs=${PNR_JOBS:-2}
cores=${PNR_CORES:-2}

[[ -n ${FLOW_HOME:-} && -f $FLOW_HOME/Makefile ]] || { echo "pnr: FLOW_HOME not set"; exit 1; }

# ------------------------------------------------------------------------------
# One flow run per unit
# ------------------------------------------------------------------------------
run_unit() {
  local unit=$1 top=$2 util=$3 macros=$4 files=$5 params=$6 dir=$out/$1
  local before=0
  # A run stopped by a signal leaves no time.txt, and its stages are kept too.
  if [[ ${PNR_RESUME:-0} == 1 && -d $dir ]]; then
    [[ -f $dir/time.txt ]] && before=$(cat "$dir/time.txt")
  else
    rm -rf "$dir"
  fi
  mkdir -p "$dir"
  [[ $macros == - ]] && macros=""
  [[ $files == - ]] && files=""
  [[ $params == - ]] && params=""
  params=${params//,/ }
  params=${params//=/ }
  local start status
  start=$(date +%s)
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/pnr/config.mk" \
    WORK_HOME="$dir" PNR_ROOT="$root" PNR_UNIT="$unit" PNR_TOP="$top" \
    PNR_UTIL="$util" PNR_MACROS="${macros//,/ }" PNR_FILES="${files//,/ }" \
    PNR_PARAMS="$params" NUM_CORES="$cores" finish >> "$dir/flow.log" 2>&1
  status=$?
  echo "$(( $(date +%s) - start + before ))" > "$dir/time.txt"
  echo "$status" > "$dir/status.txt"
  echo "pnr: $unit exit $status after $(cat "$dir/time.txt") s"
  return $status
}

running=0
failed=0
while read -r unit top util macros files params; do
  [[ -z $unit || $unit == \#* ]] && continue
  [[ $only != "  " && $only != *" $unit "* ]] && continue
  if (( running >= jobs )); then
    wait -n || failed=1
    running=$(( running - 1 ))
  fi
  run_unit "$unit" "$top" "$util" "$macros" "$files" "$params" < /dev/null &
  running=$(( running + 1 ))
done < syn/pnr/units.txt
while (( running > 0 )); do
  wait -n || failed=1
  running=$(( running - 1 ))
done
exit $failed
