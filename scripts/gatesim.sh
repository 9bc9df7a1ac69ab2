#!/usr/bin/env bash
# =============================================================================
# gatesim.sh : gate-level runs of the fast FIR and the LMS engine on ASAP7
# =============================================================================
# Usage: gatesim.sh OUTDIR [synth|vectors|sim]...
# The netlists start from unknown flop values. The vectors come from the unit
# testbenches, which check the RTL against their models while they write them.
# The fast FIR replays the whole 32-tap echo check. The LMS engine, at the
# smallest size that elaborates, replays the first 2,100 clocks of its
# environment with every cycle enabled (reset, flush, 251 frames of updates
# and accesses, the second reset, flush and 6 frames). The rest of the soak
# and the directed scenarios are not replayed, and the FEXT, save and restore
# inputs stay at zero as in the unit test. The save registers are loaded by
# one save capture after the vectors, and nothing is compared there.
# The last run took 17 minutes with 2 jobs. The fast FIR gave 0 mismatches in
# 14,409 checks with every flop known from 220.5 ns. The LMS engine gave 0
# mismatches in 2,100 checks with every flop known from 301.0 ns except the
# 2,325 save registers, which were known after the capture.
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

# ports each replay drives and checks in vector order, and the tail's inputs
ffir_stimulus=i_rst_n,i_en,i_x,i_lms_rd_index,i_lms_wr_index,i_lms_wr_en,i_lms_wr_coef
ffir_checked=o_y,o_lms_rd_coef
lms_stimulus=i_rst_n,i_en,i_phi,i_run,i_state,i_freeze,i_clip_active,i_slave_loop,i_step_cfg
lms_stimulus+=,i_res_err,i_canc_err,i_canc_err_valid,i_tent_err,i_tent_err_valid,i_ffe_coef
lms_stimulus+=,i_hist_regr,i_chain_regr,i_origin_neg,i_ffe_regr
lms_stimulus+=,i_dfe_regr,i_echo_rd_coef,i_next_rd_coef,i_ffe_rd_coef,i_dfe_rd_coef,i_win_rd_coef
lms_stimulus+=,i_win_slot,i_win_rd_index,i_win_err_par,i_win_regr_block,i_win_upd_en,i_win_shadow
lms_stimulus+=,i_win_force,i_win_force_data,i_shadow_err,i_acc_req,i_acc_addr,i_acc_we,i_acc_wdata
lms_checked=o_echo_wr_en,o_echo_wr_coef,o_next_wr_en,o_next_wr_coef,o_ffe_wr_en,o_ffe_wr_coef
lms_checked+=,o_dfe_wr_en,o_dfe_wr_coef,o_win_wr_en,o_win_wr_coef,o_canc_wr_phase
lms_checked+=,o_tent_wr_phase,o_acc_done,o_acc_err,o_acc_rdata,o_sat_event
ffir_tail=
lms_tail=i_save_capture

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

# ------------------------------------------------------------------------------
# Vectors from the unit testbenches, checked against their models on the RTL
# ------------------------------------------------------------------------------
if [[ $steps == *" vectors "* ]]; then
  for entry in "${units[@]}"; do
    read -r unit _ <<< "$entry"
    dir=$out/$unit/vec
    mkdir -p "$dir"
    # the unit test's sources with dv/gate/<unit>_vectors.sv as the top module
    # shellcheck disable=SC2046
    verilator --binary --timing --assert -j "$JOBS" -Wno-fatal -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL \
      -Wno-UNUSEDPARAM -O1 -CFLAGS -O0 --top-module tb -Mdir "$dir" \
      $(grep -v '/tb.sv$' "dv/unit/$unit/files.f") "dv/gate/${unit}_vectors.sv" -o Vtb \
      > "$dir/build.log" 2>&1 || { tail -20 "$dir/build.log"; exit 1; }
    (cd "$out/$unit" && vec/Vtb +verilator+rand+reset+2 +verilator+seed+1 > vec/run.log 2>&1)
    grep -q '^PASS' "$dir/run.log" || { tail -20 "$dir/run.log"; exit 1; }
    echo "vectors $unit $(wc -l < "$out/$unit/${unit}_vectors.txt") lines"
  done
fi

# ------------------------------------------------------------------------------
# Icarus replay on the netlists with the ASAP7 cell models
# ------------------------------------------------------------------------------
if [[ $steps == *" sim "* ]]; then
  for entry in "${units[@]}"; do
    read -r unit module _ <<< "$entry"
    stimulus=${unit}_stimulus
    checked=${unit}_checked
    tail=${unit}_tail
    (
      cd "$out/$unit"
      python3 "$OLDPWD/scripts/gate_flops.py" netlist.v flops.svh
      python3 "$OLDPWD/scripts/gate_tb.py" netlist.v "$module" "$unit" "${unit}_vectors.txt" gate_tb.v \
        --stimulus "${!stimulus}" --checked "${!checked}" --tail "${!tail}"
      start=$(date +%s)
      iverilog -g2012 -I . -o gate.vvp -s "apd_gate_$unit" gate_tb.v netlist.v "$cells"/*RVT*.v \
        "$cells/empty.v" 2>&1 | grep -v 'ifnone with an edge-sensitive path' || true
      vvp -n gate.vvp > gate.log 2>&1 || true
      echo "sim $unit $(( $(date +%s) - start )) s: $(grep -v '^  unknown flop\|: line ' gate.log | tr '\n' ' ')"
    ) &
  done
  wait
  failed=0
  for entry in "${units[@]}"; do
    read -r unit _ <<< "$entry"
    grep -q "^PASS gate $unit" "$out/$unit/gate.log" || { echo "gatesim: $unit did not pass"; failed=1; }
  done
  exit $failed
fi
