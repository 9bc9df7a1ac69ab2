rtl/pkg/apd_pkg.sv
rtl/win/apd_placer_energy.sv
rtl/win/apd_placer_mag.sv
rtl/win/apd_placer.sv
dv/unit/placer/placer_model_pkg.sv
dv/unit/placer/tb.sv
