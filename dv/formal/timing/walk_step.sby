# =============================================================================
# walk_step.sby : the reference walks one sixteenth of a code at most
# =============================================================================

[options]
mode prove
depth 3

# The property relates each clock to the one before, so it is 1-inductive
# over the harness registers. PDR did not finish it in 10 minutes on the
# 20-bit comparisons, and k-induction proves it.
[engines]
smtbmc yices

# The design is read apart from the harness, with its concurrent assertions
# ignored, because the formal flow takes only immediate assertions.
[script]
read_slang --ignore-assertions apd_pkg.sv apd_phase_track.sv --top apd_phase_track
read_slang apd_pkg.sv apd_formal_walk.sv --top apd_formal_walk
hierarchy -top apd_formal_walk
prep -flatten -top apd_formal_walk
setundef -undriven -anyseq

[files]
../../../rtl/pkg/apd_pkg.sv
../../../rtl/timing/apd_phase_track.sv
apd_formal_walk.sv
