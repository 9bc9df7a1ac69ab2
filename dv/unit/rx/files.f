rtl/pkg/apd_pkg.sv
rtl/rx/apd_rx_front.sv
rtl/rx/apd_ffe.sv
rtl/rx/apd_rx_pair.sv
dv/unit/rx/rx_model.sv
dv/unit/rx/tb.sv
