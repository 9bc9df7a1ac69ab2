# =============================================================================
# access_progress.sby : access answered once, on time, within its bound
# =============================================================================

[options]
mode prove

[engines]
abc pdr

# The design is read apart from the harness, with its concurrent assertions
# ignored, because the formal flow takes only immediate assertions.
[script]
read_slang --ignore-assertions apd_pkg.sv apd_lms_access.sv --top apd_lms_access -G ECHO_TAPS=32 -G NEXT_TAPS=16
read_slang -D PROP_PROGRESS apd_pkg.sv apd_formal_pkg.sv apd_formal_access.sv --top apd_formal_access
hierarchy -top apd_formal_access
prep -flatten -top apd_formal_access

[files]
../../../rtl/pkg/apd_pkg.sv
../../../rtl/lms/apd_lms_access.sv
../common/apd_formal_pkg.sv
apd_formal_access.sv
