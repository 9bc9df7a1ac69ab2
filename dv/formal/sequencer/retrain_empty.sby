# =============================================================================
# retrain_empty.sby : state 6 with an empty bank sets EMPTY_ERR and goes silent
# =============================================================================

[options]
mode prove

[engines]
abc pdr

# The design is read apart from the harness, with its concurrent assertions
# ignored, because the formal flow takes only immediate assertions.
[script]
read_slang --ignore-assertions apd_pkg.sv apd_sequencer.sv apd_regs_save.sv --top apd_sequencer --top apd_regs_save
read_slang apd_pkg.sv apd_formal_retrain.sv --top apd_formal_retrain
hierarchy -top apd_formal_retrain
prep -flatten -top apd_formal_retrain

[files]
../../../rtl/pkg/apd_pkg.sv
../../../rtl/regs/apd_sequencer.sv
../../../rtl/regs/apd_regs_save.sv
apd_formal_retrain.sv
