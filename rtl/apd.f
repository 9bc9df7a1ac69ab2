rtl/pkg/apd_pkg.sv
rtl/common/apd_ram_sp.sv
rtl/hist/apd_hist_store.sv
rtl/canc/apd_ffir.sv
rtl/canc/apd_echo_bank.sv
rtl/canc/apd_next_bank.sv
rtl/timing/apd_interp_table.sv
rtl/timing/apd_interp.sv
rtl/timing/apd_mm_detect.sv
rtl/timing/apd_timing_loop.sv
rtl/timing/apd_phase_track.sv
rtl/timing/apd_lms_origin.sv
rtl/timing/apd_timing.sv
rtl/canc/apd_replica_pair.sv
rtl/canc/apd_replica.sv
rtl/fext/apd_fext_path.sv
rtl/fext/apd_fext_bank.sv
rtl/win/apd_shadow_err.sv
rtl/win/apd_window_pair.sv
rtl/win/apd_placer_energy.sv
rtl/win/apd_placer_mag.sv
rtl/win/apd_placer.sv
rtl/rx/apd_rx_front.sv
rtl/rx/apd_ffe.sv
rtl/rx/apd_rx_pair.sv
rtl/slicer/apd_train_ref.sv
rtl/slicer/apd_dfe_slicer.sv
rtl/slicer/apd_slicer_pair.sv
rtl/slicer/apd_slicer.sv
rtl/lms/apd_lfsr.sv
rtl/lms/apd_lms_scale.sv
rtl/lms/apd_lms_lane.sv
rtl/lms/apd_lms_win.sv
rtl/lms/apd_lms_fext.sv
rtl/lms/apd_lms_access.sv
rtl/lms/apd_back_filter.sv
rtl/lms/apd_lms_sched.sv
rtl/lms/apd_lms_restore.sv
rtl/lms/apd_lms_lanes.sv
rtl/lms/apd_lms_engine.sv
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
rtl/mon/apd_mon_log2.sv
rtl/mon/apd_mon_mse.sv
rtl/mon/apd_mon_corr.sv
rtl/mon/apd_mon_detect.sv
rtl/mon/apd_link_monitor.sv
rtl/save/apd_save_store.sv
rtl/top/apd_top.sv
