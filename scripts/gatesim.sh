#!/usr/bin/env bash
# =============================================================================
# gatesim.sh : gate-level runs of the fast FIR and the LMS engine on ASAP7
# =============================================================================
# Usage: gatesim.sh OUTDIR [synth|vectors|sim]...
set -euo pipefail
out=${1:-build/gatesim}
shift || true
steps=" ${*:-synth vectors sim} "
platform=$FLOW_HOME/platforms/asap7
cells=$platform/verilog/stdcell
export TMPDIR=/tmp TERM=xterm
JOBS=${JOBS:-2}

# unit, module, parameters
units=(
  "ffir apd_ffir -G KIND=0 -G NUM_TAPS=32"
  "lms  apd_lms_engine -G ECHO_TAPS=16 -G NEXT_TAPS=16 -G REGR_BLOCKS=64"
)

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

# ------------------------------------------------------------------------------
# Synthesis with the hierarchy kept, both units at once
# ------------------------------------------------------------------------------
if [[ $steps == *" synth "* ]]; then
  for entry in "${units[@]}"; do
    read -r unit module params <<< "$entry"
    (
      start=$(date +%s)
      mkdir -p "$out/$unit"
      SYN_TOP=$module SYN_PARAMS=$params SYN_OUT=$out/$unit SYN_OPTIONS=-noshare \
        yosys -q -l "$out/$unit/yosys.log" -c syn/synth_module.tcl > /dev/null
      echo "synth $unit $(( $(date +%s) - start )) s"
    ) &
  done
  wait
fi
