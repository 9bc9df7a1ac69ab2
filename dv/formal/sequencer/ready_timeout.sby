# =============================================================================
# ready_timeout.sby : a not-ready equalizer state stays and raises READY_TIMEOUT
# =============================================================================

[options]
mode prove

[engines]
abc pdr

# The design is read apart from the harness, with its concurrent assertions
# ignored, because the formal flow takes only immediate assertions. The
# sequencer has no size parameter: its counts are the full 16 bits, and the
# four MSEp values, the bus, the dwell and schedule settings and the store
# events are free.
[script]
read_slang --ignore-assertions apd_pkg.sv apd_sequencer.sv apd_regs_train.sv --top apd_sequencer --top apd_regs_train
read_slang apd_pkg.sv apd_formal_ready.sv --top apd_formal_ready
hierarchy -top apd_formal_ready
prep -flatten -top apd_formal_ready

[files]
../../../rtl/pkg/apd_pkg.sv
../../../rtl/regs/apd_sequencer.sv
../../../rtl/regs/apd_regs_train.sv
apd_formal_ready.sv
