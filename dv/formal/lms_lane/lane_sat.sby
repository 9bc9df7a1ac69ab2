# =============================================================================
# lane_sat.sby : an LMS lane update saturates at its stored width, never wraps
# =============================================================================

[options]
mode prove

[engines]
abc pdr

# The design is read apart from the harness, with its concurrent assertions
# ignored, because the formal flow takes only immediate assertions.
[script]
read_slang --ignore-assertions apd_pkg.sv apd_lms_lane.sv --top apd_lms_lane -G COEF_W=12
read_slang apd_pkg.sv apd_formal_lane.sv --top apd_formal_lane
hierarchy -top apd_formal_lane
prep -flatten -top apd_formal_lane

[files]
../../../rtl/pkg/apd_pkg.sv
../../../rtl/lms/apd_lms_lane.sv
apd_formal_lane.sv
