rtl/pkg/apd_pkg.sv
rtl/canc/apd_ffir.sv
rtl/win/apd_shadow_err.sv
rtl/win/apd_window_pair.sv
dv/unit/win/win_model_pkg.sv
dv/unit/win/tb.sv
