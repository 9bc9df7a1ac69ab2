rtl/pkg/apd_pkg.sv
rtl/lms/apd_lfsr.sv
rtl/lms/apd_lms_scale.sv
rtl/lms/apd_lms_lane.sv
rtl/lms/apd_lms_win.sv
rtl/lms/apd_lms_fext.sv
rtl/lms/apd_lms_access.sv
rtl/lms/apd_back_filter.sv
rtl/lms/apd_lms_sched.sv
rtl/lms/apd_lms_restore.sv
rtl/lms/apd_lms_lanes.sv
rtl/lms/apd_lms_engine.sv
dv/unit/lms/lms_model_pkg.sv
dv/unit/lms/lms_env.sv
dv/unit/lms/tb.sv
