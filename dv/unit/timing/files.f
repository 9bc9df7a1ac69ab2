rtl/pkg/apd_pkg.sv
rtl/timing/apd_interp_table.sv
rtl/timing/apd_interp.sv
rtl/timing/apd_mm_detect.sv
rtl/timing/apd_timing_loop.sv
rtl/timing/apd_phase_track.sv
rtl/timing/apd_lms_origin.sv
rtl/timing/apd_timing.sv
dv/unit/timing/tb.sv
