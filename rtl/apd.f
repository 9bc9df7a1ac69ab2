rtl/pkg/apd_pkg.sv
rtl/common/apd_ram_sp.sv
rtl/hist/apd_hist_store.sv
rtl/canc/apd_ffir.sv
rtl/canc/apd_echo_bank.sv
rtl/canc/apd_next_bank.sv
rtl/canc/apd_replica.sv
rtl/rx/apd_rx_front.sv
rtl/rx/apd_ffe.sv
rtl/rx/apd_rx_pair.sv
rtl/slicer/apd_dfe_slicer.sv
rtl/slicer/apd_slicer_pair.sv
rtl/slicer/apd_slicer.sv
rtl/lms/apd_lfsr.sv
rtl/lms/apd_lms_lane.sv
rtl/lms/apd_lms_access.sv
rtl/lms/apd_lms_engine.sv
rtl/regs/apd_cadence.sv
rtl/regs/apd_sequencer.sv
rtl/regs/apd_regfile.sv
rtl/top/apd_top.sv
