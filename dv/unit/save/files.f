rtl/pkg/apd_pkg.sv
rtl/mem/fakeram7_64x256.sv
rtl/mem/fakeram7_256x256.sv
rtl/common/apd_ram_sp.sv
rtl/save/apd_save_store.sv
dv/unit/save/tb.sv
