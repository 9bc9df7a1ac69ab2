# =============================================================================
# window_hold.sby : no window change at a boundary with an access pending
# =============================================================================

[options]
mode prove

[engines]
abc pdr

# The design is read apart from the harness, with its concurrent assertions
# ignored, because the formal flow takes only immediate assertions. The
# filters and the shadow error carry no control and stay black boxes.
[script]
read_slang --ignore-assertions apd_pkg.sv apd_ffir.sv apd_shadow_err.sv apd_window_pair.sv --top apd_window_pair -G ECHO_TAPS=32 --blackboxed-module apd_ffir --blackboxed-module apd_shadow_err
read_slang apd_pkg.sv apd_formal_window.sv --top apd_formal_window
hierarchy -top apd_formal_window
prep -flatten -top apd_formal_window
cutpoint -blackbox
setundef -undriven -anyseq

[files]
../../../rtl/pkg/apd_pkg.sv
../../../rtl/canc/apd_ffir.sv
../../../rtl/win/apd_shadow_err.sv
../../../rtl/win/apd_window_pair.sv
apd_formal_window.sv
