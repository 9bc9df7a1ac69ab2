# =============================================================================
# save_store.sby : valid bit after a full save only, transfers exclusive
# =============================================================================

[options]
mode prove

[engines]
abc pdr

# The design is read apart from the harness, with its concurrent assertions
# ignored, because the formal flow takes only immediate assertions.
[script]
read_slang --ignore-assertions apd_pkg.sv apd_save_store.sv apd_regs_save.sv apd_formal_ram.sv --top apd_save_store --top apd_regs_save -G ECHO_TAPS=16 -G NEXT_TAPS=16
read_slang -D PROP_SAVE_VALID -D PROP_SAVE_OWNER apd_pkg.sv apd_formal_save.sv --top apd_formal_save
hierarchy -top apd_formal_save
prep -flatten -top apd_formal_save
setundef -undriven -anyseq

[files]
../../../rtl/pkg/apd_pkg.sv
../../../rtl/save/apd_save_store.sv
../../../rtl/regs/apd_regs_save.sv
apd_formal_ram.sv
apd_formal_save.sv
