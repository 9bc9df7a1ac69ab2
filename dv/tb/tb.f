-f rtl/apd_sim.f
+incdir+dv/model
dv/model/apd_model_pkg.sv
+incdir+dv/env
dv/env/apd_if.sv
dv/env/apd_env_pkg.sv
dv/tb/apd_tb.sv
