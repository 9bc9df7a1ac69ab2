rtl/pkg/apd_pkg.sv
+incdir+dv/model
dv/model/apd_model_pkg.sv
+incdir+dv/env
dv/env/apd_if.sv
dv/env/apd_env_pkg.sv
dv/widths/tb.sv
