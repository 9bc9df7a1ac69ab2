rtl/pkg/apd_pkg.sv
rtl/mon/apd_mon_log2.sv
rtl/mon/apd_mon_mse.sv
rtl/mon/apd_mon_corr.sv
rtl/mon/apd_mon_detect.sv
rtl/mon/apd_link_monitor.sv
dv/unit/mon/mon_model_pkg.sv
dv/unit/mon/tb.sv
