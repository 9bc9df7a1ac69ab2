+incdir+dv/model
rtl/pkg/apd_pkg.sv
dv/model/apd_model_pkg.sv
dv/unit/model/tb.sv
