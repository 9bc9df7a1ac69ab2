rtl/pkg/apd_pkg.sv
rtl/regs/apd_cadence.sv
rtl/regs/apd_sequencer.sv
rtl/regs/apd_regs_win.sv
rtl/regs/apd_regs_mon.sv
rtl/regs/apd_regs_timing.sv
rtl/regs/apd_regs_save.sv
rtl/regs/apd_regs_train.sv
rtl/regs/apd_regs_ref.sv
rtl/regs/apd_regs_core.sv
rtl/regs/apd_regfile.sv
dv/unit/regs/apd_regs_model.sv
dv/unit/regs/tb.sv
