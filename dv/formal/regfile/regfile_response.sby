# =============================================================================
# regfile_response.sby : PREADY in time and PSLVERR in exactly the listed cases
# =============================================================================

[options]
mode prove

[engines]
abc pdr

# The access channel is read apart from the harness, with its concurrent
# assertions ignored, because the formal flow takes only immediate assertions.
# Those of the register files sit behind SYNTHESIS, which read_slang defines.
[script]
read_slang --ignore-assertions apd_pkg.sv apd_lms_access.sv --top apd_lms_access -G ECHO_TAPS=32 -G NEXT_TAPS=16
read_slang -D PROP_APB apd_pkg.sv apd_regs_win.sv apd_regs_mon.sv apd_regs_timing.sv apd_regs_save.sv apd_regs_train.sv apd_regs_ref.sv apd_regs_core.sv apd_regfile.sv apd_formal_pkg.sv apd_formal_regfile.sv --top apd_formal_regfile
hierarchy -top apd_formal_regfile
prep -flatten -top apd_formal_regfile

[files]
../../../rtl/pkg/apd_pkg.sv
../../../rtl/lms/apd_lms_access.sv
../../../rtl/regs/apd_regs_win.sv
../../../rtl/regs/apd_regs_mon.sv
../../../rtl/regs/apd_regs_timing.sv
../../../rtl/regs/apd_regs_save.sv
../../../rtl/regs/apd_regs_train.sv
../../../rtl/regs/apd_regs_ref.sv
../../../rtl/regs/apd_regs_core.sv
../../../rtl/regs/apd_regfile.sv
../common/apd_formal_pkg.sv
apd_formal_regfile.sv
