rtl/pkg/apd_pkg.sv
rtl/canc/apd_ffir.sv
rtl/canc/apd_echo_bank.sv
rtl/canc/apd_next_bank.sv
rtl/timing/apd_interp.sv
rtl/canc/apd_replica_pair.sv
rtl/canc/apd_replica.sv
dv/unit/ffir/apd_ffir_model.sv
dv/unit/canc/tb.sv
