rtl/pkg/apd_pkg.sv
rtl/mem/fakeram7_64x256.sv
rtl/common/apd_ram_sp.sv
rtl/hist/apd_hist_store.sv
dv/unit/hist/hist_model_pkg.sv
dv/unit/hist/tb.sv
