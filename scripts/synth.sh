#!/usr/bin/env bash
# =============================================================================
# synth.sh : ASAP7 synthesis and timing of every distinct module
# =============================================================================
# Usage: synth.sh OUTDIR [UNIT...]
# Without units every row of syn/units.txt is run. The report always covers
# every unit and fails while one has no results.
set -euo pipefail
out=${1:-build/synth}
shift || true
only=" $* "
platform=$FLOW_HOME/platforms/asap7
export TMPDIR=/tmp TERM=xterm

# ------------------------------------------------------------------------------
# Slow-corner liberty, unpacked once
# ------------------------------------------------------------------------------
mkdir -p "$out/lib"
for src in "$platform"/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*; do
  dst=$out/lib/$(basename "${src%.gz}")
  [[ -f $dst ]] && continue
  if [[ $src == *.gz ]]; then zcat "$src" > "$dst"; else cp "$src" "$dst"; fi
done
SYN_LIBS=$(ls "$out"/lib/*.lib | tr '\n' ' ')
export SYN_LIBS
export STA_MACRO_LIB=$platform/lib/NLDM/fakeram7_64x256.lib

# ------------------------------------------------------------------------------
# One synthesis and one timing run per unit, all in parallel
# ------------------------------------------------------------------------------
run_unit() {
  local unit=$1 module=$2 options=$3 boxes=$4 params=$5 dir=$out/$1
  mkdir -p "$dir"
  [[ $options == - ]] && options=""
  [[ $boxes == - ]] && boxes=""
  [[ $params == - ]] && params=""
  local start
  start=$(date +%s)
  SYN_TOP=$module SYN_OPTIONS=$options SYN_PARAMS=$params SYN_BLACKBOX=${boxes//,/ } SYN_OUT=$dir \
    yosys -q -l "$dir/yosys.log" -c syn/synth_module.tcl > /dev/null
  echo "synth $(( $(date +%s) - start ))" > "$dir/time.txt"
  start=$(date +%s)
  SYN_TOP=$module SYN_OUT=$dir sta -no_init -exit syn/sta_module.tcl > "$dir/sta.txt" 2>&1
  echo "sta $(( $(date +%s) - start ))" >> "$dir/time.txt"
  echo "done  $unit ($(tr '\n' ' ' < "$dir/time.txt")s)"
}
pids=()
while read -r unit module _ options boxes params; do
  [[ -z $unit || $unit == \#* ]] && continue
  [[ $only != "  " && $only != *" $unit "* ]] && continue
  run_unit "$unit" "$module" "$options" "$boxes" "$params" &
  pids+=($!)
done < syn/units.txt
failed=0
for pid in "${pids[@]}"; do wait "$pid" || failed=1; done

# ------------------------------------------------------------------------------
# Area and timing report
# ------------------------------------------------------------------------------
scripts/synth_report.py "$out" "$platform/lef/fakeram7_64x256.lef" | tee "$out/area.txt"
exit $failed
