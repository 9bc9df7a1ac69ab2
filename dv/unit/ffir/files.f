rtl/pkg/apd_pkg.sv
rtl/canc/apd_ffir.sv
dv/unit/ffir/apd_ffir_model.sv
dv/unit/ffir/apd_ffir_check.sv
dv/unit/ffir/tb.sv
