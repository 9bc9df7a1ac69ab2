#!/usr/bin/env bash
# =============================================================================
# synth.sh : ASAP7 synthesis and timing of every distinct module
# =============================================================================
# Usage: synth.sh OUTDIR [UNIT...]
# Without units every row of syn/units.txt is run, SYN_JOBS at a time
# (default 2). The report always covers every unit and fails while one has no
# results.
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
export STA_MACRO_LIBS="$platform/lib/NLDM/fakeram7_64x256.lib $platform/lib/NLDM/fakeram7_256x256.lib"

# ------------------------------------------------------------------------------
# One synthesis and one timing run per unit, SYN_JOBS at a time
# ------------------------------------------------------------------------------
run_unit() {
  local unit=$1 module=$2 options=$3 boxes=$4 params=$5 dir=$out/$1
  mkdir -p "$dir"
  [[ $options == - ]] && options=""
  local abc=""
  if [[ $options == *abc=* ]]; then
    abc="-script ${options##*abc=}"
    options=${options%abc=*}
  fi
  options=${options//,/ }
  [[ $boxes == - ]] && boxes=""
  [[ $params == - ]] && params=""
  local start
  start=$(date +%s)
  SYN_TOP=$module SYN_OPTIONS=$options SYN_ABC=$abc SYN_PARAMS=$params SYN_BLACKBOX=${boxes//,/ } SYN_OUT=$dir \
    yosys -q -l "$dir/yosys.log" -c syn/synth_module.tcl > /dev/null
  echo "synth $(( $(date +%s) - start ))" > "$dir/time.txt"
  start=$(date +%s)
  SYN_TOP=$module SYN_OUT=$dir sta -no_init -exit syn/sta_module.tcl > "$dir/sta.txt" 2>&1
  echo "sta $(( $(date +%s) - start ))" >> "$dir/time.txt"
  echo "done  $unit ($(tr '\n' ' ' < "$dir/time.txt")s)"
}
jobs=${SYN_JOBS:-2}
running=0
failed=0
while read -r unit module _ options boxes params; do
  [[ -z $unit || $unit == \#* ]] && continue
  [[ $only != "  " && $only != *" $unit "* ]] && continue
  if (( running >= jobs )); then
    wait -n || failed=1
    running=$(( running - 1 ))
  fi
  run_unit "$unit" "$module" "$options" "$boxes" "$params" < /dev/null &
  running=$(( running + 1 ))
done < syn/units.txt
while (( running > 0 )); do
  wait -n || failed=1
  running=$(( running - 1 ))
done

# ------------------------------------------------------------------------------
# Window replica sum, timed across the window pair and the replica
# ------------------------------------------------------------------------------
if [[ $only == "  " || $only == *" win_sum "* ]]; then
  dir=$out/win_sum
  mkdir -p "$dir"
  SYN_TOP=apd_win_sum_timing SYN_BLACKBOX="apd_window_pair apd_replica" \
    SYN_FILES=syn/apd_win_sum_timing.sv SYN_OUT=$dir \
    yosys -q -l "$dir/yosys.log" -c syn/synth_module.tcl > /dev/null || failed=1
  SYN_OUT=$out sta -no_init -exit syn/sta_win_sum.tcl > "$dir/sta.txt" 2>&1 || failed=1
  echo "done  win_sum"
fi

# ------------------------------------------------------------------------------
# Area and timing report
# ------------------------------------------------------------------------------
scripts/synth_report.py "$out" "$platform/lef" | tee "$out/area.txt"
exit $failed
