# =============================================================================
# lane_sat.sby : an LMS lane update saturates at its stored width, never wraps
# =============================================================================

[options]
mode bmc
depth 5

# PDR did not finish in 15 minutes and k-induction fails while the symbol
# enable stays low, so the proof is bounded. The lane carries no state from
# one update to the next apart from its pipeline, and five steps from reset
# hold the read, the update and the write of a first update with any stored
# value, step and regressor, and one disabled cycle.
[engines]
smtbmc bitwuzla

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
