# =============================================================================
# fold.sby : final slicer fold, decision and soft symbol in data mode
# =============================================================================

[options]
mode prove

[engines]
abc pdr

# The design is read apart from the harness, with its concurrent assertions
# ignored, because the formal flow takes only immediate assertions.
[script]
read_slang --ignore-assertions apd_pkg.sv apd_train_ref.sv apd_dfe_slicer.sv apd_slicer_pair.sv --top apd_slicer_pair
read_slang apd_pkg.sv apd_formal_fold.sv --top apd_formal_fold
hierarchy -top apd_formal_fold
prep -flatten -top apd_formal_fold

[files]
../../../rtl/pkg/apd_pkg.sv
../../../rtl/slicer/apd_train_ref.sv
../../../rtl/slicer/apd_dfe_slicer.sv
../../../rtl/slicer/apd_slicer_pair.sv
apd_formal_fold.sv
