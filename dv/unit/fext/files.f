rtl/pkg/apd_pkg.sv
rtl/fext/apd_fext_path.sv
rtl/fext/apd_fext_bank.sv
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
dv/unit/fext/fext_model_pkg.sv
dv/unit/fext/tb.sv
