# =============================================================================
# pi_code_step.sby : the PI code moves by one code at most per frame
# =============================================================================

[options]
mode prove

[engines]
abc pdr

# The design is read apart from the harness, with its concurrent assertions
# ignored, because the formal flow takes only immediate assertions. The
# detector and the interpolator table only feed the loop's frame sum and the
# interpolator, so they stay black boxes and their outputs are free.
[script]
read_slang --ignore-assertions apd_pkg.sv apd_interp_table.sv apd_mm_detect.sv apd_timing_loop.sv apd_phase_track.sv apd_timing.sv --top apd_timing --blackboxed-module apd_mm_detect --blackboxed-module apd_interp_table
read_slang apd_pkg.sv apd_formal_pi_code.sv --top apd_formal_pi_code
hierarchy -top apd_formal_pi_code
prep -flatten -top apd_formal_pi_code
cutpoint -blackbox
setundef -undriven -anyseq

[files]
../../../rtl/pkg/apd_pkg.sv
../../../rtl/timing/apd_interp_table.sv
../../../rtl/timing/apd_mm_detect.sv
../../../rtl/timing/apd_timing_loop.sv
../../../rtl/timing/apd_phase_track.sv
../../../rtl/timing/apd_timing.sv
apd_formal_pi_code.sv
