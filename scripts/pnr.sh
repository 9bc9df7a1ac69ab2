#!/usr/bin/env bash
# =============================================================================
# pnr.sh : OpenROAD flow on ASAP7, one layout unit at a time
# =============================================================================
# Usage: pnr.sh OUTDIR [UNIT...]
# Without units every row of syn/pnr/units.txt is run. PNR_JOBS units run at
# a time (default 1, because the detailed route of the timing unit alone
# takes about 16 GB) with PNR_CORES threads each (default the CPUs shared by
# the jobs). A unit that places hard blocks starts once their units have
# finished, and a hard block's unit also writes its abstract. PNR_RESUME=1
# continues each unit from the last stage its earlier run finished, for a
# run stopped by the machine's memory, and adds the earlier run time.
set -uo pipefail
out=$(realpath -m "${1:-build/pnr}")
shift || true
only=" $* "
root=$(pwd)
export TMPDIR=/tmp TERM=xterm
jobs=${PNR_JOBS:-1}
cores=${PNR_CORES:-$(( $(nproc) / jobs > 0 ? $(nproc) / jobs : 1 ))}

[[ -n ${FLOW_HOME:-} && -f $FLOW_HOME/Makefile ]] || { echo "pnr: FLOW_HOME not set"; exit 1; }

# ------------------------------------------------------------------------------
# Unit table
# ------------------------------------------------------------------------------
declare -A top_of blocks_of row_of sizes_of hard
order=()
while read -r unit top util macros blocks files params; do
  [[ -z $unit || $unit == \#* ]] && continue
  top_of[$unit]=$top
  blocks_of[$unit]=${blocks//,/ }
  [[ $blocks == - ]] && blocks_of[$unit]=""
  row_of[$unit]="$unit $top $util $macros $files $params"
  sizes_of[$unit]=$params
  order+=("$unit")
done < syn/pnr/units.txt
for unit in "${order[@]}"; do
  for block in ${blocks_of[$unit]}; do
    [[ -n ${top_of[$block]:-} ]] || { echo "pnr: $unit places unknown unit $block"; exit 1; }
    hard[$block]=1
  done
done

# A selected unit brings in the hard blocks it places.
if [[ $only != "  " ]]; then
  for unit in "${order[@]}"; do
    [[ $only == *" $unit "* ]] || continue
    for block in ${blocks_of[$unit]}; do
      [[ $only == *" $block "* ]] || only+="$block "
    done
  done
fi
selected=()
for unit in "${order[@]}"; do
  [[ $only == "  " || $only == *" $unit "* ]] && selected+=("$unit")
done

abstract() {
  local unit=$1
  echo "$out/$unit/results/asap7/$unit/base/${top_of[$unit]}$2"
}

# ------------------------------------------------------------------------------
# One flow run per unit
# ------------------------------------------------------------------------------
run_unit() {
  local unit=$1 top=$2 util=$3 macros=$4 files=$5 params=$6 dir=$out/$1
  local before=0 lefs="" wc_libs="" bc_libs="" gds="" cells="" block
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
  for block in ${blocks_of[$unit]}; do
    for view in .lef _WC.lib _BC.lib; do
      if [[ ! -f $(abstract "$block" $view) ]]; then
        echo "pnr: $unit needs $(abstract "$block" $view), which $block did not write" | tee -a "$dir/flow.log"
        echo 1 > "$dir/status.txt"
        echo 0 > "$dir/time.txt"
        return 1
      fi
    done
    lefs+="$(abstract "$block" .lef) "
    wc_libs+="$(abstract "$block" _WC.lib) "
    bc_libs+="$(abstract "$block" _BC.lib) "
    gds+="$out/$block/results/asap7/$block/base/6_final.gds "
    cells+="${top_of[$block]}:${sizes_of[$block]} "
  done
  local targets=finish
  [[ -n ${hard[$unit]:-} ]] && targets="finish generate_abstract"
  local start status
  start=$(date +%s)
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/pnr/config.mk" \
    WORK_HOME="$dir" PNR_ROOT="$root" PNR_UNIT="$unit" PNR_TOP="$top" \
    PNR_UTIL="$util" PNR_MACROS="${macros//,/ }" PNR_FILES="${files//,/ }" \
    PNR_PARAMS="$params" PNR_HARD="${hard[$unit]:-}" PNR_BLOCK_LEFS="$lefs" \
    PNR_BLOCK_WC_LIBS="$wc_libs" PNR_BLOCK_BC_LIBS="$bc_libs" PNR_BLOCK_GDS="$gds" \
    PNR_BLOCK_CELLS="$cells" \
    NUM_CORES="$cores" $targets >> "$dir/flow.log" 2>&1
  status=$?
  echo "$(( $(date +%s) - start + before ))" > "$dir/time.txt"
  echo "$status" > "$dir/status.txt"
  echo "pnr: $unit exit $status after $(cat "$dir/time.txt") s"
  return $status
}

# ------------------------------------------------------------------------------
# Schedule: in table order, a unit once its hard blocks have finished
# ------------------------------------------------------------------------------
declare -A started
for unit in "${selected[@]}"; do rm -f "$out/$unit/status.txt"; done
running=0
failed=0
pending=${#selected[@]}
while (( pending > 0 || running > 0 )); do
  next=""
  if (( running < jobs )); then
    for unit in "${selected[@]}"; do
      [[ -n ${started[$unit]:-} ]] && continue
      ready=1
      for block in ${blocks_of[$unit]}; do
        [[ -f $out/$block/status.txt ]] || ready=0
      done
      (( ready )) && { next=$unit; break; }
    done
  fi
  if [[ -n $next ]]; then
    started[$next]=1
    pending=$(( pending - 1 ))
    # shellcheck disable=SC2086
    run_unit ${row_of[$next]} < /dev/null &
    running=$(( running + 1 ))
  elif (( running > 0 )); then
    wait -n || failed=1
    running=$(( running - 1 ))
  else
    echo "pnr: no unit can start"
    exit 1
  fi
done
exit $failed
