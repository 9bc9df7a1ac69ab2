// =============================================================================
// apd_regfile.sv : Apus-DSP APB4 register file and coefficient access
// =============================================================================

module apd_regfile
  import apd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // APB
    input logic i_psel,
    input logic i_penable,
    input logic i_pwrite,
    input logic [APB_ADDR_W-1:0] i_paddr,
    input logic [APB_DATA_W-1:0] i_pwdata,
    input logic [APB_DATA_W/8-1:0] i_pstrb,
    // PPROT is not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [2:0] i_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic o_pready,
    output logic o_pslverr,
    // configuration
    output logic o_soft_rst,
    output logic o_freeze,
    output logic [1:0] o_mode_req,
    output logic o_master,
    output logic o_cmd_go,
    output logic [2:0] o_cmd_target,
    output logic o_sched_armed,
    output logic [2:0] o_sched_target,
    output logic [31:0] o_sched_symbol,
    output logic [ST_DATA:0][15:0] o_dwell,
    output step_cfg_t [NUM_CLASSES-1:0] o_step_cfg,
    output gain_t o_gain_init,
    output logic [SHIFT_W-1:0] o_agc_shift,
    output logic [15:0] o_agc_dwell,
    output logic [AGC_RESTART_W-1:0] o_agc_restart,
    output logic [3:0] o_offset_shift,
    output logic [15:0] o_clip_window,
    output logic [7:0] o_soft_scale,
    output logic [PI_W-1:0] o_pi_code,
    output logic o_pi_code_load,
    output logic [PI_W-1:0] o_pi_code_next,
    output logic [NUM_PAIRS-1:0][DESKEW_W-1:0] o_deskew,
    output logic [NUM_PAIRS-1:0][1:0] o_lane_map,
    // sequencer handshake
    input logic i_cmd_taken,
    input logic i_sched_taken,
    // status
    input train_state_e i_state,
    input logic [1:0] i_mode_active,
    input logic i_flush,
    input logic i_run,
    input logic [31:0] i_symbol_count,
    input logic [NUM_PAIRS-1:0] i_clip_event,
    input logic [NUM_CLASSES-1:0] i_sat_event,
    input logic i_cmd_err,
    input gain_t [NUM_PAIRS-1:0] i_gain,
    input offset_t [NUM_PAIRS-1:0] i_offset,
    input logic [NUM_PAIRS-1:0][DFE_TAPS-1:0][DFE_COEF_W-1:0] i_dfe_taps,
    // training reference
    output logic o_ref_enable,
    output logic [3:0] o_ref_window,
    output logic [7:0] o_ref_lock_level,
    output logic [7:0] o_ref_loss_level,
    input logic [NUM_PAIRS-1:0] i_ref_lock,
    input logic [NUM_PAIRS-1:0] i_ref_loss,
    // coefficient access channel
    output logic o_acc_req,
    output coef_addr_t o_acc_addr,
    output logic o_acc_we,
    output lms_coef_t o_acc_wdata,
    input logic i_acc_done,
    input logic i_acc_err,
    input lms_coef_t i_acc_rdata,
    // floating windows and placer
    output logic o_placer_enable,
    output logic [7:0] o_placer_dwell,
    output logic [7:0] o_placer_sweep_dwell,
    output logic [7:0] o_placer_shadow_dwell,
    output logic [PLACER_ENERGY_W-1:0] o_placer_thresh,
    output logic [PLACER_MAG_W-1:0] o_placer_keep,
    output logic [3:0] o_placer_shift,
    output logic [3:0] o_placer_hold,
    output logic [15:0] o_fext_dwell,
    output logic [NUM_PAIRS-1:0][WIN_ENGINES-1:0] o_win_lock,
    output logic [NUM_PAIRS-1:0][WIN_ENGINES-1:0] o_win_manual_req,
    output logic [NUM_PAIRS-1:0][WIN_ENGINES-1:0][WIN_LAG_W-1:0] o_win_manual_lag,
    input logic [NUM_PAIRS-1:0][WIN_ENGINES-1:0] i_win_manual_taken,
    output logic o_win_cmd_req,
    output logic [1:0] o_win_cmd_pair,
    output win_op_e o_win_cmd_op,
    output logic [WIN_IDX_W-1:0] o_win_cmd_src,
    output logic [WIN_IDX_W-1:0] o_win_cmd_dst,
    input logic [NUM_PAIRS-1:0] i_win_cmd_taken,
    input logic [NUM_PAIRS-1:0] i_win_cmd_err,
    input logic [NUM_PAIRS-1:0][WIN_ENGINES-1:0][WIN_LAG_W-1:0] i_win_lag,
    input logic [NUM_PAIRS-1:0][WIN_IDX_W-1:0] i_win_shadow,
    input logic [NUM_PAIRS-1:0][WIN_IDX_W-1:0] i_win_victim,
    input logic [NUM_PAIRS-1:0][WIN_ENGINES-1:0] i_win_settling,
    input logic [NUM_PAIRS-1:0] i_win_move_busy,
    input logic [NUM_PAIRS-1:0] i_win_move_done,
    input logic [NUM_PAIRS-1:0] i_win_move_cancelled,
    input logic [NUM_PAIRS-1:0][PLACER_KEPT-1:0][PLACER_BIN_W-1:0] i_placer_bin,
    input logic [NUM_PAIRS-1:0][PLACER_KEPT-1:0][PLACER_ENERGY_W-1:0] i_placer_energy,
    // link monitor
    output logic [4:0] o_mon_mse_w,
    output logic o_mon_auto,
    output logic o_mon_detect,
    output logic o_mon_detect_restart,
    output logic [3:0] o_mon_det_w,
    output logic [15:0] o_mon_det_start,
    output logic [19:0] o_mon_ref,
    input logic [NUM_PAIRS-1:0][19:0] i_mon_mse,
    input logic [NUM_PAIRS-1:0][11:0] i_mon_margin,
    input logic i_mon_done,
    input logic i_mon_skew_err,
    input logic i_mon_lane_err,
    input logic i_mon_applied,
    input logic i_mon_busy,
    input logic [NUM_PAIRS-1:0][1:0] i_mon_lanes,
    input logic [NUM_PAIRS-1:0][DESKEW_W-1:0] i_mon_skew,
    input logic i_mon_apply,
    input logic [NUM_PAIRS-1:0][DESKEW_W-1:0] i_mon_apply_deskew,
    input logic [NUM_PAIRS-1:0][1:0] i_mon_apply_lane_map,
    // readiness and canceller gate
    output logic o_ready_enable,
    output logic [15:0] o_ready_frames,
    output logic [19:0] o_ready_mse,
    output logic [15:0] o_ready_limit,
    output logic [3:0] o_gate_shift,
    output logic [19:0] o_gate_mse,
    input logic i_ready,
    input logic i_ready_timeout,
    // timing recovery
    output logic o_tim_enable,
    output logic o_tim_freeze,
    output logic o_tim_invert,
    output logic [NUM_PAIRS-1:0] o_tim_pairs,
    output logic [TIM_SHIFT_W-1:0] o_tim_kp,
    output logic [TIM_SHIFT_W-1:0] o_tim_ki,
    output logic [TIM_DWELL_W-1:0] o_tim_walk_train,
    output logic [TIM_DWELL_W-1:0] o_tim_walk_data,
    output logic o_tim_step_up,
    output logic o_tim_step_down,
    input logic i_tim_step_taken,
    input tim_state_t i_tim_state,
    input logic signed [TIM_FRAC_W-1:0] i_tim_fraction,
    input logic i_tim_range_event,
    input logic i_tim_phase_sat_event,
    // save store and retrain
    output logic o_save_go,
    output logic [1:0] o_retrain_mode,
    output logic [15:0] o_retrain_dwell,
    output logic [STORE_BANKS-1:0] o_bank_valid,
    input logic i_save_start,
    input logic [1:0] i_save_bank,
    input logic i_save_done,
    input logic i_save_abort,
    input logic i_save_busy,
    input logic i_restore_start,
    input logic i_restore_done,
    input logic i_restore_abort,
    input logic i_restore_busy,
    input logic i_empty_err,
    input logic [STORE_CYCLES_W-1:0] i_store_cycles,
    input logic i_hdr_apply,
    input logic [PI_W-1:0] i_hdr_pi_code,
    input logic [NUM_PAIRS-1:0][DESKEW_W-1:0] i_hdr_deskew,
    input logic [NUM_PAIRS-1:0][1:0] i_hdr_lane_map
);

  // ===========================================================================
  // Constants
  // ===========================================================================
  localparam int INDEX_W = APB_ADDR_W - 2;

  // verilog_format: off
  localparam lms_coef_t COEF_MAX = {1'b0, {(LMS_COEF_W - 1) {1'b1}}};
  localparam lms_coef_t COEF_MIN = {1'b1, {(LMS_COEF_W - 1) {1'b0}}};
  // verilog_format: on

  // APB response
  logic       [APB_DATA_W-1:0] prdata_r;
  logic                        pslverr_r;
  logic                        acc_req_r;
  logic                        acc_req_nxt;

  // ===========================================================================
  // Address decode
  // ===========================================================================
  logic       [   INDEX_W-1:0] index;
  logic                        aligned;
  logic       [          31:0] read_word;
  logic                        mapped;
  logic                        read_only;
  logic                        is_coef_data;
  logic       [          31:0] sub_read_word;
  logic                        sub_mapped;
  logic                        sub_read_only;
  logic       [          31:0] win_read_word;
  logic                        win_mapped;
  logic                        win_read_only;
  logic       [          31:0] mon_read_word;
  logic                        mon_mapped;
  logic                        mon_read_only;
  logic       [          31:0] tim_read_word;
  logic                        tim_mapped;
  logic                        tim_read_only;
  logic       [          31:0] save_read_word;
  logic                        save_mapped;
  logic                        save_read_only;
  logic       [          31:0] train_read_word;
  logic                        train_mapped;
  logic                        train_read_only;
  coef_addr_t                  coef_addr;

  assign index   = i_paddr[APB_ADDR_W-1:2];
  assign aligned = (i_paddr[1:0] == 2'd0);

  // the other register files read as zero where they are not mapped
  assign sub_read_word = win_read_word | mon_read_word | tim_read_word | save_read_word |
      train_read_word;
  assign sub_mapped = win_mapped | mon_mapped | tim_mapped | save_mapped | train_mapped;
  assign sub_read_only = win_read_only | mon_read_only | tim_read_only | save_read_only |
      train_read_only;

  // ===========================================================================
  // APB transfer
  // ===========================================================================
  logic                   setup;
  logic                   access;
  logic                   xfer_busy;
  logic                   coef_reject;
  logic                   acc_abort;
  logic                   write_fire;

  assign setup = i_psel & ~i_penable;
  assign access = i_psel & i_penable;

  // Classes 6 and 7 are not defined, so they are refused here without a
  // request to the engine. A save or restore is judged in the first cycle of
  // the access phase, so an access set up as a transfer ends is served.
  assign xfer_busy = i_save_busy | i_restore_busy;
  assign coef_reject = o_soft_rst | ~i_run | (coef_addr.cls > CLASS_FEXT);
  assign acc_abort = o_soft_rst | ~i_run | xfer_busy;

  // read data and the error response are decoded in the setup phase
  always_comb begin
    acc_req_nxt = acc_req_r;
    if (setup) begin
      acc_req_nxt = mapped & is_coef_data & ~coef_reject;
    end else if (acc_req_r && (o_pready || !i_psel)) begin
      acc_req_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prdata_r  <= '0;
      pslverr_r <= 1'b0;
      acc_req_r <= 1'b0;
    end else begin
      if (setup) begin
        prdata_r  <= read_word;
        pslverr_r <= ~mapped | (i_pwrite & read_only) | (is_coef_data & coef_reject);
      end
      acc_req_r <= acc_req_nxt;
    end
  end

  assign o_pready   = ~acc_req_r | i_acc_done | acc_abort;
  assign o_pslverr  = acc_req_r ? (acc_abort | i_acc_err) : pslverr_r;
  assign o_prdata   = o_acc_req ? APB_DATA_W'(i_acc_rdata) : prdata_r;

  // the write data is held by the APB protocol for the whole access phase
  assign o_acc_req  = acc_req_r & ~xfer_busy;
  assign o_acc_addr = coef_addr;
  assign o_acc_we   = i_pwrite;

  always_comb begin
    if ($signed(i_pwdata) > $signed(32'(COEF_MAX))) begin
      o_acc_wdata = COEF_MAX;
    end else if ($signed(i_pwdata) < $signed(32'(COEF_MIN))) begin
      o_acc_wdata = COEF_MIN;
    end else begin
      o_acc_wdata = i_pwdata[LMS_COEF_W-1:0];
    end
  end

  // register writes land in the access phase, without wait states
  assign write_fire = access & i_pwrite & ~pslverr_r & ~acc_req_r & mapped & ~read_only &
                      ~is_coef_data;

  // ===========================================================================
  // Control and status registers
  // ===========================================================================
  logic       [ NUM_PAIRS-1:0] ref_loss_clear;
  logic                        ready_timeout_clear;
  logic                        ready_timeout_status;
  logic       [          31:0] ref_ctrl_word;
  logic       [ NUM_PAIRS-1:0] ref_loss_status;
  logic                        ref_ctrl_write;

  apd_regs_core u_regs_core (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_index               (index),
      .i_aligned             (aligned),
      .i_write               (write_fire),
      .i_pwdata              (i_pwdata),
      .i_pstrb               (i_pstrb),
      .o_read_word           (read_word),
      .o_mapped              (mapped),
      .o_read_only           (read_only),
      .o_is_coef_data        (is_coef_data),
      .i_sub_read_word       (sub_read_word),
      .i_sub_mapped          (sub_mapped),
      .i_sub_read_only       (sub_read_only),
      .o_ref_loss_clear      (ref_loss_clear),
      .o_ready_timeout_clear (ready_timeout_clear),
      .o_soft_rst            (o_soft_rst),
      .o_freeze              (o_freeze),
      .o_mode_req            (o_mode_req),
      .o_master              (o_master),
      .o_cmd_go              (o_cmd_go),
      .o_cmd_target          (o_cmd_target),
      .o_sched_armed         (o_sched_armed),
      .o_sched_target        (o_sched_target),
      .o_sched_symbol        (o_sched_symbol),
      .o_dwell               (o_dwell),
      .o_step_cfg            (o_step_cfg),
      .o_gain_init           (o_gain_init),
      .o_agc_shift           (o_agc_shift),
      .o_agc_dwell           (o_agc_dwell),
      .o_agc_restart         (o_agc_restart),
      .o_offset_shift        (o_offset_shift),
      .o_clip_window         (o_clip_window),
      .o_soft_scale          (o_soft_scale),
      .o_pi_code             (o_pi_code),
      .o_pi_code_load        (o_pi_code_load),
      .o_pi_code_next        (o_pi_code_next),
      .o_deskew              (o_deskew),
      .o_lane_map            (o_lane_map),
      .o_coef_addr           (coef_addr),
      .i_cmd_taken           (i_cmd_taken),
      .i_sched_taken         (i_sched_taken),
      .i_state               (i_state),
      .i_mode_active         (i_mode_active),
      .i_flush               (i_flush),
      .i_symbol_count        (i_symbol_count),
      .i_clip_event          (i_clip_event),
      .i_sat_event           (i_sat_event),
      .i_cmd_err             (i_cmd_err),
      .i_gain                (i_gain),
      .i_offset              (i_offset),
      .i_dfe_taps            (i_dfe_taps),
      .i_ref_lock            (i_ref_lock),
      .i_ready               (i_ready),
      .i_ready_timeout_status(ready_timeout_status),
      .i_ref_ctrl_word       (ref_ctrl_word),
      .i_ref_loss_status     (ref_loss_status),
      .o_ref_ctrl_write      (ref_ctrl_write),
      .i_mon_apply           (i_mon_apply),
      .i_mon_apply_deskew    (i_mon_apply_deskew),
      .i_mon_apply_lane_map  (i_mon_apply_lane_map),
      .i_hdr_apply           (i_hdr_apply),
      .i_hdr_pi_code         (i_hdr_pi_code),
      .i_hdr_deskew          (i_hdr_deskew),
      .i_hdr_lane_map        (i_hdr_lane_map)
  );

  // ===========================================================================
  // Window and placer registers
  // ===========================================================================
  apd_regs_win u_regs_win (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_soft_rst           (o_soft_rst),
      .i_index              (index),
      .i_write              (write_fire),
      .i_pwdata             (i_pwdata),
      .i_pstrb              (i_pstrb),
      .o_read_word          (win_read_word),
      .o_mapped             (win_mapped),
      .o_read_only          (win_read_only),
      .o_placer_enable      (o_placer_enable),
      .o_placer_dwell       (o_placer_dwell),
      .o_placer_sweep_dwell (o_placer_sweep_dwell),
      .o_placer_shadow_dwell(o_placer_shadow_dwell),
      .o_placer_thresh      (o_placer_thresh),
      .o_placer_keep        (o_placer_keep),
      .o_placer_shift       (o_placer_shift),
      .o_placer_hold        (o_placer_hold),
      .o_fext_dwell         (o_fext_dwell),
      .o_win_lock           (o_win_lock),
      .o_win_manual_req     (o_win_manual_req),
      .o_win_manual_lag     (o_win_manual_lag),
      .i_win_manual_taken   (i_win_manual_taken),
      .o_win_cmd_req        (o_win_cmd_req),
      .o_win_cmd_pair       (o_win_cmd_pair),
      .o_win_cmd_op         (o_win_cmd_op),
      .o_win_cmd_src        (o_win_cmd_src),
      .o_win_cmd_dst        (o_win_cmd_dst),
      .i_win_cmd_taken      (i_win_cmd_taken),
      .i_win_cmd_err        (i_win_cmd_err),
      .i_win_lag            (i_win_lag),
      .i_win_shadow         (i_win_shadow),
      .i_win_victim         (i_win_victim),
      .i_win_settling       (i_win_settling),
      .i_win_move_busy      (i_win_move_busy),
      .i_win_move_done      (i_win_move_done),
      .i_win_move_cancelled (i_win_move_cancelled),
      .i_placer_bin         (i_placer_bin),
      .i_placer_energy      (i_placer_energy)
  );

  // ===========================================================================
  // Link monitor registers
  // ===========================================================================
  apd_regs_mon u_regs_mon (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_index         (index),
      .i_write         (write_fire),
      .i_pwdata        (i_pwdata),
      .i_pstrb         (i_pstrb),
      .o_read_word     (mon_read_word),
      .o_mapped        (mon_mapped),
      .o_read_only     (mon_read_only),
      .o_mse_w         (o_mon_mse_w),
      .o_auto          (o_mon_auto),
      .o_detect        (o_mon_detect),
      .o_detect_restart(o_mon_detect_restart),
      .o_det_w         (o_mon_det_w),
      .o_det_start     (o_mon_det_start),
      .o_ref           (o_mon_ref),
      .i_mse           (i_mon_mse),
      .i_margin        (i_mon_margin),
      .i_done          (i_mon_done),
      .i_skew_err      (i_mon_skew_err),
      .i_lane_err      (i_mon_lane_err),
      .i_applied       (i_mon_applied),
      .i_busy          (i_mon_busy),
      .i_lanes         (i_mon_lanes),
      .i_skew          (i_mon_skew)
  );

  // ===========================================================================
  // Timing recovery registers
  // ===========================================================================
  apd_regs_timing u_regs_timing (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_soft_rst       (o_soft_rst),
      .i_index          (index),
      .i_write          (write_fire),
      .i_pwdata         (i_pwdata),
      .i_pstrb          (i_pstrb),
      .o_read_word      (tim_read_word),
      .o_mapped         (tim_mapped),
      .o_read_only      (tim_read_only),
      .o_enable         (o_tim_enable),
      .o_freeze         (o_tim_freeze),
      .o_invert         (o_tim_invert),
      .o_pairs          (o_tim_pairs),
      .o_kp             (o_tim_kp),
      .o_ki             (o_tim_ki),
      .o_walk_train     (o_tim_walk_train),
      .o_walk_data      (o_tim_walk_data),
      .o_step_up        (o_tim_step_up),
      .o_step_down      (o_tim_step_down),
      .i_step_taken     (i_tim_step_taken),
      .i_state          (i_tim_state),
      .i_fraction       (i_tim_fraction),
      .i_range_event    (i_tim_range_event),
      .i_phase_sat_event(i_tim_phase_sat_event)
  );

  // ===========================================================================
  // Save store registers
  // ===========================================================================
  apd_regs_save u_regs_save (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_index        (index),
      .i_write        (write_fire),
      .i_pwdata       (i_pwdata),
      .i_pstrb        (i_pstrb),
      .o_read_word    (save_read_word),
      .o_mapped       (save_mapped),
      .o_read_only    (save_read_only),
      .o_save_go      (o_save_go),
      .o_retrain_mode (o_retrain_mode),
      .o_retrain_dwell(o_retrain_dwell),
      .o_bank_valid   (o_bank_valid),
      .i_save_start   (i_save_start),
      .i_save_bank    (i_save_bank),
      .i_save_done    (i_save_done),
      .i_save_abort   (i_save_abort),
      .i_save_busy    (i_save_busy),
      .i_restore_start(i_restore_start),
      .i_restore_done (i_restore_done),
      .i_restore_abort(i_restore_abort),
      .i_restore_busy (i_restore_busy),
      .i_empty_err    (i_empty_err),
      .i_cycles       (i_store_cycles)
  );

  // ===========================================================================
  // Training reference registers
  // ===========================================================================
  apd_regs_ref u_regs_ref (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_soft_rst      (o_soft_rst),
      .i_write         (ref_ctrl_write),
      .i_pwdata        (i_pwdata),
      .i_pstrb         (i_pstrb),
      .o_ctrl_word     (ref_ctrl_word),
      .o_ref_enable    (o_ref_enable),
      .o_ref_window    (o_ref_window),
      .o_ref_lock_level(o_ref_lock_level),
      .o_ref_loss_level(o_ref_loss_level),
      .i_ref_loss      (i_ref_loss),
      .i_loss_clear    (ref_loss_clear),
      .o_loss_status   (ref_loss_status)
  );

  // ===========================================================================
  // Readiness and canceller gate registers
  // ===========================================================================
  apd_regs_train u_regs_train (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_soft_rst      (o_soft_rst),
      .i_index         (index),
      .i_write         (write_fire),
      .i_pwdata        (i_pwdata),
      .i_pstrb         (i_pstrb),
      .o_read_word     (train_read_word),
      .o_mapped        (train_mapped),
      .o_read_only     (train_read_only),
      .o_ready_enable  (o_ready_enable),
      .o_ready_frames  (o_ready_frames),
      .o_ready_mse     (o_ready_mse),
      .o_ready_limit   (o_ready_limit),
      .o_gate_shift    (o_gate_shift),
      .o_gate_mse      (o_gate_mse),
      .i_timeout_event (i_ready_timeout),
      .i_timeout_clear (ready_timeout_clear),
      .o_timeout_status(ready_timeout_status)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // APB protocol
  a_apb_enable_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      i_penable
  ) |-> i_psel && $past(
      i_psel && !i_penable
  ));

  a_apb_enable_needs_sel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_penable |-> i_psel);

  a_apb_stable_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    access && !o_pready |=> access && $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ) && $stable(
      i_pwdata
  ) && $stable(
      i_pstrb
  ));

  // coefficient access channel
  a_acc_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_acc_req && !i_acc_done && !acc_abort |=> o_acc_req || acc_abort);

  a_acc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_acc_req && !i_acc_done && !acc_abort |=> $stable(
      o_acc_addr
  ) && $stable(
      o_acc_we
  ) && $stable(
      o_acc_wdata
  ));

  // The engine registers its done while the request is high. A save or restore
  // that starts in the next clock masks the request as the done arrives, and
  // the access then ends with PSLVERR.
  a_acc_done_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_acc_done |-> o_acc_req || (acc_req_r && $rose(
      xfer_busy
  )));

  a_acc_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_acc_req |-> access);

  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_state <= ST_RETRAIN);

  // response of an access
  a_no_wait_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access && !is_coef_data |-> o_pready);

  a_error_cases :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    access && !is_coef_data |-> o_pslverr == (!mapped || (i_pwrite && read_only)));

  a_coef_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    setup && is_coef_data && coef_reject |=> !o_acc_req);

  a_error_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    access && o_pready && o_pslverr |-> !write_fire);
`endif

endmodule
