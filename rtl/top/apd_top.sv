// =============================================================================
// apd_top.sv : Apus-DSP receive signal processor top level
// =============================================================================

module apd_top
  import apd_pkg::*;
#(
    parameter int ECHO_TAPS = ECHO_TAPS_FULL,
    parameter int NEXT_TAPS = NEXT_TAPS_FULL
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic [NUM_PAIRS-1:0][LANES-1:0][ADC_W-1:0] i_adc,
    input  logic [NUM_PAIRS-1:0][LANES-1:0][DAC_W-1:0] i_dac,
    output logic                                    o_sym_strobe,
    output logic [NUM_PAIRS-1:0][LANES-1:0][SOFT_W-1:0] o_soft,
    output logic [NUM_PAIRS-1:0][LANES-1:0][HARD_W-1:0] o_hard,
    output logic                                    o_soft_valid,
    output logic [PI_W-1:0]                         o_pi_code,
    input  logic                                    i_psel,
    input  logic                                    i_penable,
    input  logic                                    i_pwrite,
    input  logic [APB_ADDR_W-1:0]                   i_paddr,
    input  logic [APB_DATA_W-1:0]                   i_pwdata,
    input  logic [3:0]                              i_pstrb,
    input  logic [2:0]                              i_pprot,
    output logic [APB_DATA_W-1:0]                   o_prdata,
    output logic                                    o_pready,
    output logic                                    o_pslverr
);

  localparam int ECHO_BLOCKS = ECHO_TAPS / BLOCK_TAPS;
  localparam int NEXT_BLOCKS = NEXT_TAPS / BLOCK_TAPS;
  localparam int REGR_BLOCKS = REGR_BLOCKS_FULL;
  localparam int STREAMS = 6;
  localparam int LAG_W = 10;

  // ===========================================================================
  // Control: registers, cadence and sequencer
  // ===========================================================================
  logic                                     soft_rst;
  logic                                     freeze;
  logic          [                     1:0] mode_req;
  logic                                     master;
  logic                                     cmd_go;
  logic          [                     2:0] cmd_target;
  logic                                     sched_armed;
  logic          [                     2:0] sched_target;
  logic          [                    31:0] sched_symbol;
  logic          [                5:0][15:0] dwell;
  step_cfg_t     [         NUM_CLASSES-1:0] step_cfg;
  gain_t                                    gain_init;
  logic          [                     4:0] agc_shift;
  logic          [                    15:0] agc_dwell;
  logic          [       AGC_RESTART_W-1:0] agc_restart;
  logic          [                     3:0] offset_shift;
  logic          [                    15:0] clip_window;
  logic          [                     7:0] soft_scale;
  logic          [            NUM_PAIRS-1:0][DESKEW_W-1:0] deskew;
  logic          [            NUM_PAIRS-1:0][1:0] lane_map;

  // PI_CODE reads back through the register file; the port carries the loop code.
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [                PI_W-1:0] pi_code_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     pi_code_load;
  logic          [                PI_W-1:0] pi_code_next;
  logic                                     tim_enable;
  logic                                     tim_freeze;
  logic                                     tim_invert;
  logic          [           NUM_PAIRS-1:0] tim_pairs;
  logic          [         TIM_SHIFT_W-1:0] tim_kp;
  logic          [         TIM_SHIFT_W-1:0] tim_ki;
  logic          [         TIM_DWELL_W-1:0] tim_walk_train;
  logic          [         TIM_DWELL_W-1:0] tim_walk_data;
  logic                                     tim_step_up;
  logic                                     tim_step_down;
  logic                                     tim_step_taken;
  logic                                     tim_code_step;
  tim_state_t                               tim_state;
  logic signed   [          TIM_FRAC_W-1:0] tim_fraction;
  logic                                     tim_range_event;
  logic                                     tim_phase_sat_event;

  logic                                     sym_en;
  logic          [             PHASE_W-1:0] phi;
  logic                                     frame_end;
  logic                                     dp_rst_n;
  logic                                     dp_rst_run_n;
  logic                                     flush;
  logic                                     run;
  logic          [                     1:0] mode_active;
  logic          [                    31:0] symbol_count;

  train_state_e                             state;
  train_state_e                             state_dp;
  logic                                     agc_active;
  logic                                     agc_fine;
  logic                                     offset_on;
  logic                                     cmd_taken;
  logic                                     sched_taken;
  logic                                     cmd_err;

  logic          [           NUM_PAIRS-1:0] clip_event;
  logic          [           NUM_PAIRS-1:0] clip_active;
  logic          [         NUM_CLASSES-1:0] sat_event;
  gain_t         [           NUM_PAIRS-1:0] gain;
  offset_t       [           NUM_PAIRS-1:0] offset;
  logic          [NUM_PAIRS-1:0][DFE_TAPS-1:0][DFE_COEF_W-1:0] dfe_taps;

  logic                                     ref_enable;
  logic          [                     3:0] ref_window;
  logic          [                     7:0] ref_lock_level;
  logic          [                     7:0] ref_loss_level;
  logic          [           NUM_PAIRS-1:0] ref_lock;
  logic          [           NUM_PAIRS-1:0] ref_loss;

  logic                                     placer_enable;
  logic          [                     7:0] placer_dwell;
  logic          [                     7:0] placer_sweep_dwell;
  logic          [                     7:0] placer_shadow_dwell;
  logic          [       PLACER_ENERGY_W-1:0] placer_thresh;
  logic          [          PLACER_MAG_W-1:0] placer_keep;
  logic          [                     3:0] placer_shift;
  logic          [                     3:0] placer_hold;
  logic          [NUM_PAIRS-1:0][WIN_ENGINES-1:0] win_lock;
  logic          [NUM_PAIRS-1:0][WIN_ENGINES-1:0] win_manual_req;
  logic          [NUM_PAIRS-1:0][WIN_ENGINES-1:0][WIN_LAG_W-1:0] win_manual_lag;
  logic          [NUM_PAIRS-1:0][WIN_ENGINES-1:0] win_manual_taken;
  logic                                     win_cmd_req;
  logic          [                     1:0] win_cmd_pair;
  win_op_e                                  win_cmd_op;
  logic          [             WIN_IDX_W-1:0] win_cmd_src;
  logic          [             WIN_IDX_W-1:0] win_cmd_dst;
  logic          [           NUM_PAIRS-1:0] win_cmd_taken;
  logic          [           NUM_PAIRS-1:0] win_cmd_err;
  logic          [NUM_PAIRS-1:0][WIN_ENGINES-1:0][WIN_LAG_W-1:0] win_lag;
  logic          [NUM_PAIRS-1:0][WIN_ENGINES-1:0][WIN_LAG_W-1:0] win_lag_held;
  logic          [NUM_PAIRS-1:0][WIN_IDX_W-1:0] win_shadow;
  logic          [NUM_PAIRS-1:0][WIN_IDX_W-1:0] win_victim;
  logic          [NUM_PAIRS-1:0][WIN_ENGINES-1:0] win_settling;
  logic          [           NUM_PAIRS-1:0] win_move_busy;
  logic          [           NUM_PAIRS-1:0] win_move_done;
  logic          [           NUM_PAIRS-1:0] win_move_cancelled;
  logic          [NUM_PAIRS-1:0][PLACER_KEPT-1:0][PLACER_BIN_W-1:0] placer_bin;
  logic          [NUM_PAIRS-1:0][PLACER_KEPT-1:0][PLACER_ENERGY_W-1:0] placer_energy;

  logic          [                    15:0] fext_dwell;

  logic                                     acc_req;
  coef_addr_t                               acc_addr;
  logic                                     acc_we;
  lms_coef_t                                acc_wdata;
  logic                                     acc_done;
  logic                                     acc_err;
  lms_coef_t                                acc_rdata;

  // ===========================================================================
  // Save store and retrain
  // ===========================================================================
  logic                                     save_go;
  logic          [                     1:0] retrain_mode;
  logic          [                    15:0] retrain_dwell;
  logic          [           STORE_BANKS-1:0] bank_valid;
  logic                                     restore_start;
  logic          [                     1:0] restore_bank;
  logic                                     empty_err;
  logic                                     retrain_leave;
  logic                                     save_start;
  logic          [                     1:0] save_bank;
  logic                                     save_done;
  logic                                     save_abort;
  logic                                     save_busy;
  logic                                     restore_done;
  logic                                     restore_abort;
  logic                                     restore_busy;
  logic          [        STORE_CYCLES_W-1:0] store_cycles;
  logic                                     store_freeze;
  logic                                     save_capture;
  logic          [         STORE_GROUP_W-1:0] save_group;
  logic                                     save_valid;
  lms_coef_t     [          STORE_FIELDS-1:0] save_word;
  logic                                     restore_wr;
  logic          [         STORE_GROUP_W-1:0] restore_group;
  lms_coef_t     [          STORE_FIELDS-1:0] restore_word;
  logic                                     hdr_apply;
  logic          [NUM_PAIRS-1:0][WIN_ENGINES-1:0][WIN_LAG_W-1:0] hdr_role_lag;
  gain_t         [           NUM_PAIRS-1:0] hdr_gain;
  offset_t       [           NUM_PAIRS-1:0] hdr_offset;
  logic          [NUM_PAIRS-1:0][DESKEW_W-1:0] hdr_deskew;
  logic          [NUM_PAIRS-1:0][1:0] hdr_lane_map;
  tim_state_t                               hdr_tim_state;
  logic          [NUM_PAIRS-1:0][WIN_ENGINES-1:0] regs_manual_req;
  logic          [NUM_PAIRS-1:0][WIN_ENGINES-1:0][WIN_LAG_W-1:0] regs_manual_lag;

  // every unit outside the sequencer, registers and LMS engine takes the
  // retrain state as the DFE-export state
  assign state_dp = (state == ST_RETRAIN) ? ST_DFE_EXPORT : state;


  // ===========================================================================
  // Link monitor
  // ===========================================================================
  logic [4:0] mon_mse_w;
  logic mon_auto;
  logic mon_detect;
  logic mon_detect_restart;
  logic [3:0] mon_det_w;
  logic [15:0] mon_det_start;
  logic [19:0] mon_ref;
  logic [NUM_PAIRS-1:0][19:0] mon_mse;
  logic [NUM_PAIRS-1:0][11:0] mon_margin;
  logic mon_done;
  logic mon_skew_err;
  logic mon_lane_err;
  logic mon_applied;
  logic mon_busy;
  logic [NUM_PAIRS-1:0][1:0] mon_lanes;
  logic [NUM_PAIRS-1:0][DESKEW_W-1:0] mon_skew;
  logic mon_apply;
  logic [NUM_PAIRS-1:0][DESKEW_W-1:0] mon_apply_deskew;
  logic [NUM_PAIRS-1:0][1:0] mon_apply_lane_map;
  logic [NUM_PAIRS-1:0][LANES-1:0] mon_dec_bit;
  logic ready_enable;
  logic [15:0] ready_frames;
  logic [19:0] ready_mse;
  logic [15:0] ready_limit;
  logic [3:0] gate_shift;
  logic [19:0] gate_mse;
  logic ready;
  logic ready_timeout;
  logic [NUM_PAIRS-1:0] mon_mse_load;

  apd_regfile u_regfile (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_psel         (i_psel),
      .i_penable      (i_penable),
      .i_pwrite       (i_pwrite),
      .i_paddr        (i_paddr),
      .i_pwdata       (i_pwdata),
      .i_pstrb        (i_pstrb),
      .i_pprot        (i_pprot),
      .o_prdata       (o_prdata),
      .o_pready       (o_pready),
      .o_pslverr      (o_pslverr),
      .o_soft_rst     (soft_rst),
      .o_freeze       (freeze),
      .o_mode_req     (mode_req),
      .o_master       (master),
      .o_cmd_go       (cmd_go),
      .o_cmd_target   (cmd_target),
      .o_sched_armed  (sched_armed),
      .o_sched_target (sched_target),
      .o_sched_symbol (sched_symbol),
      .o_dwell        (dwell),
      .o_step_cfg     (step_cfg),
      .o_gain_init    (gain_init),
      .o_agc_shift    (agc_shift),
      .o_agc_dwell    (agc_dwell),
      .o_agc_restart  (agc_restart),
      .o_offset_shift (offset_shift),
      .o_clip_window  (clip_window),
      .o_soft_scale   (soft_scale),
      .o_pi_code      (pi_code_reg),
      .o_pi_code_load (pi_code_load),
      .o_pi_code_next (pi_code_next),
      .o_deskew       (deskew),
      .o_lane_map     (lane_map),
      .i_cmd_taken    (cmd_taken),
      .i_sched_taken  (sched_taken),
      .i_state        (state),
      .i_mode_active  (mode_active),
      .i_flush        (flush),
      .i_run          (run),
      .i_symbol_count (symbol_count),
      .i_clip_event   (clip_event),
      .i_sat_event    (sat_event),
      .i_cmd_err      (cmd_err),
      .i_gain         (gain),
      .i_offset       (offset),
      .i_dfe_taps     (dfe_taps),
      .o_ref_enable     (ref_enable),
      .o_ref_window     (ref_window),
      .o_ref_lock_level (ref_lock_level),
      .o_ref_loss_level (ref_loss_level),
      .i_ref_lock       (ref_lock),
      .i_ref_loss       (ref_loss),
      .o_placer_enable       (placer_enable),
      .o_placer_dwell        (placer_dwell),
      .o_placer_sweep_dwell  (placer_sweep_dwell),
      .o_placer_shadow_dwell (placer_shadow_dwell),
      .o_placer_thresh       (placer_thresh),
      .o_placer_keep         (placer_keep),
      .o_placer_shift        (placer_shift),
      .o_placer_hold         (placer_hold),
      .o_win_lock            (win_lock),
      .o_win_manual_req      (regs_manual_req),
      .o_win_manual_lag      (regs_manual_lag),
      .i_win_manual_taken    (win_manual_taken & regs_manual_req),
      .o_win_cmd_req         (win_cmd_req),
      .o_win_cmd_pair        (win_cmd_pair),
      .o_win_cmd_op          (win_cmd_op),
      .o_win_cmd_src         (win_cmd_src),
      .o_win_cmd_dst         (win_cmd_dst),
      .i_win_cmd_taken       (win_cmd_taken),
      .i_win_cmd_err         (win_cmd_err),
      .i_win_lag             (win_lag_held),
      .i_win_shadow          (win_shadow),
      .i_win_victim          (win_victim),
      .i_win_settling        (win_settling),
      .i_win_move_busy       (win_move_busy),
      .i_win_move_done       (win_move_done),
      .i_win_move_cancelled  (win_move_cancelled),
      .i_placer_bin          (placer_bin),
      .i_placer_energy       (placer_energy),
      .o_mon_mse_w           (mon_mse_w),
      .o_mon_auto            (mon_auto),
      .o_mon_detect          (mon_detect),
      .o_mon_detect_restart  (mon_detect_restart),
      .o_mon_det_w           (mon_det_w),
      .o_mon_det_start       (mon_det_start),
      .o_mon_ref             (mon_ref),
      .i_mon_mse             (mon_mse),
      .i_mon_margin          (mon_margin),
      .i_mon_done            (mon_done),
      .i_mon_skew_err        (mon_skew_err),
      .i_mon_lane_err        (mon_lane_err),
      .i_mon_applied         (mon_applied),
      .i_mon_busy            (mon_busy),
      .i_mon_lanes           (mon_lanes),
      .i_mon_skew            (mon_skew),
      .i_mon_apply           (mon_apply),
      .i_mon_apply_deskew    (mon_apply_deskew),
      .i_mon_apply_lane_map  (mon_apply_lane_map),
      .o_ready_enable        (ready_enable),
      .o_ready_frames        (ready_frames),
      .o_ready_mse           (ready_mse),
      .o_ready_limit         (ready_limit),
      .o_gate_shift          (gate_shift),
      .o_gate_mse            (gate_mse),
      .i_ready               (ready),
      .i_ready_timeout       (ready_timeout),
      .o_fext_dwell          (fext_dwell),
      .o_acc_req      (acc_req),
      .o_acc_addr     (acc_addr),
      .o_acc_we       (acc_we),
      .o_acc_wdata    (acc_wdata),
      .i_acc_done     (acc_done),
      .i_acc_err      (acc_err),
      .i_acc_rdata    (acc_rdata),
      .o_tim_enable          (tim_enable),
      .o_tim_freeze          (tim_freeze),
      .o_tim_invert          (tim_invert),
      .o_tim_pairs           (tim_pairs),
      .o_tim_kp              (tim_kp),
      .o_tim_ki              (tim_ki),
      .o_tim_walk_train      (tim_walk_train),
      .o_tim_walk_data       (tim_walk_data),
      .o_tim_step_up         (tim_step_up),
      .o_tim_step_down       (tim_step_down),
      .i_tim_step_taken      (tim_step_taken),
      .i_tim_state           (tim_state),
      .i_tim_fraction        (tim_fraction),
      .i_tim_range_event     (tim_range_event),
      .i_tim_phase_sat_event (tim_phase_sat_event),
      .o_save_go      (save_go),
      .o_retrain_mode (retrain_mode),
      .o_retrain_dwell(retrain_dwell),
      .o_bank_valid   (bank_valid),
      .i_save_start   (save_start),
      .i_save_bank    (save_bank),
      .i_save_done    (save_done),
      .i_save_abort   (save_abort),
      .i_save_busy    (save_busy),
      .i_restore_start(restore_start),
      .i_restore_done (restore_done),
      .i_restore_abort(restore_abort),
      .i_restore_busy (restore_busy),
      .i_empty_err    (empty_err),
      .i_store_cycles (store_cycles),
      .i_hdr_apply    (hdr_apply),
      .i_hdr_pi_code  (hdr_tim_state.pi_code),
      .i_hdr_deskew   (hdr_deskew),
      .i_hdr_lane_map (hdr_lane_map)
  );

  apd_cadence u_cadence (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_soft_rst     (soft_rst),
      .i_mode_req     (mode_req),
      .i_state        (state_dp),
      .i_retrain_start(restore_start),
      .i_retrain_mode (retrain_mode),
      .o_en           (sym_en),
      .o_phi          (phi),
      .o_frame_end    (frame_end),
      .o_dp_rst_n     (dp_rst_run_n),
      .o_flush        (flush),
      .o_run          (run),
      .o_mode_active  (mode_active),
      .o_symbol_count (symbol_count)
  );

  apd_sequencer u_sequencer (
      .i_clk          (i_clk),
      .i_rst_n        (dp_rst_n),
      .i_en           (sym_en),
      .i_run          (run),
      .i_frame_end    (frame_end),
      .i_symbol_count (symbol_count),
      .i_dwell        (dwell),
      .i_agc_dwell    (agc_dwell),
      .i_agc_restart  (agc_restart),
      .i_master       (master),
      .i_tim_enable   (tim_enable),
      .i_code_step    (tim_code_step),
      .i_cmd_go       (cmd_go),
      .i_cmd_target   (cmd_target),
      .i_sched_armed  (sched_armed),
      .i_sched_target (sched_target),
      .i_sched_symbol (sched_symbol),
      .i_retrain_mode (retrain_mode),
      .i_retrain_dwell(retrain_dwell),
      .i_bank_valid   (bank_valid),
      .i_save_busy    (save_busy),
      .i_restore_busy (restore_busy),
      .o_restore_start(restore_start),
      .o_restore_bank (restore_bank),
      .o_empty_err    (empty_err),
      .o_retrain_leave(retrain_leave),
      .o_state        (state),
      .o_agc_active   (agc_active),
      .o_agc_fine     (agc_fine),
      .o_cmd_taken    (cmd_taken),
      .o_sched_taken  (sched_taken),
      .o_cmd_err      (cmd_err),
      .i_ready_enable (ready_enable),
      .i_ready_frames (ready_frames),
      .i_ready_mse    (ready_mse),
      .i_ready_limit  (ready_limit),
      .i_mse          (mon_mse),
      .i_mse_load     (mon_mse_load),
      .o_ready        (ready),
      .o_ready_timeout(ready_timeout)
  );

  assign o_sym_strobe = sym_en;

  // The hard reset reaches the datapath directly as well, so no unit sees the
  // power-up value of the cadence's reset register.
  assign dp_rst_n = i_rst_n & dp_rst_run_n;

  // ===========================================================================
  // Port words
  // ===========================================================================
  // Both port words read as zero outside the running state, so the flush feeds
  // zeros through every delay line that has no reset.
  adc_t [NUM_PAIRS-1:0][LANES-1:0] adc_gated;
  dac_t [NUM_PAIRS-1:0][LANES-1:0] dac_r;
  dac_t [NUM_PAIRS-1:0][LANES-1:0] dac_far_r;

  assign adc_gated = run ? i_adc : '0;

  always_ff @(posedge i_clk) begin
    if (sym_en) begin
      dac_r     <= run ? i_dac : '0;
      dac_far_r <= dac_r;
    end
  end

  // ===========================================================================
  // Cancellers
  // ===========================================================================
  logic      [PHASE_W-1:0] canc_rd_phase;
  logic      [PHASE_W-1:0] canc_wr_phase;
  logic      [PHASE_W-1:0] tent_rd_phase;
  logic      [PHASE_W-1:0] tent_wr_phase;

  logic      [NUM_PAIRS-1:0][LANES-1:0][FFIR_OUT_W-1:0] echo_y;
  lms_coef_t [NUM_PAIRS-1:0][ECHO_BLOCKS-1:0][LANES-1:0] echo_rd_coef;
  logic      [NUM_PAIRS-1:0][ECHO_BLOCKS-1:0][LANES-1:0] echo_wr_en;
  lms_coef_t [NUM_PAIRS-1:0][ECHO_BLOCKS-1:0][LANES-1:0] echo_wr_coef;

  logic      [NEXT_PATHS-1:0][LANES-1:0][FFIR_OUT_W-1:0] next_y;
  lms_coef_t [NEXT_PATHS-1:0][NEXT_BLOCKS-1:0][LANES-1:0] next_rd_coef;
  logic      [NEXT_PATHS-1:0][NEXT_BLOCKS-1:0][LANES-1:0] next_wr_en;
  lms_coef_t [NEXT_PATHS-1:0][NEXT_BLOCKS-1:0][LANES-1:0] next_wr_coef;

  logic      [NUM_PAIRS-1:0][LANES-1:0][FFIR_OUT_W-1:0] win_y;

  res_t      [NUM_PAIRS-1:0][LANES-1:0] replica;

  logic signed [TIM_ORIGIN_W-1:0] replica_origin;
  interp_coef_t [INTERP_TAPS-1:0] interp_coef;

  apd_echo_bank #(
      .ECHO_TAPS(ECHO_TAPS)
  ) u_echo_bank (
      .i_clk          (i_clk),
      .i_rst_n        (dp_rst_n),
      .i_en           (sym_en),
      .i_x            (dac_far_r),
      .o_y            (echo_y),
      .i_lms_rd_phase (canc_rd_phase),
      .i_lms_wr_phase (canc_wr_phase),
      .o_lms_rd_coef  (echo_rd_coef),
      .i_lms_wr_en    (echo_wr_en),
      .i_lms_wr_coef  (echo_wr_coef)
  );

  apd_next_bank #(
      .NEXT_TAPS(NEXT_TAPS)
  ) u_next_bank (
      .i_clk          (i_clk),
      .i_rst_n        (dp_rst_n),
      .i_en           (sym_en),
      .i_x            (dac_far_r),
      .o_y            (next_y),
      .i_lms_rd_phase (canc_rd_phase),
      .i_lms_wr_phase (canc_wr_phase),
      .o_lms_rd_coef  (next_rd_coef),
      .i_lms_wr_en    (next_wr_en),
      .i_lms_wr_coef  (next_wr_coef)
  );

  apd_replica u_replica (
      .i_clk     (i_clk),
      .i_en      (sym_en),
      .i_echo    (echo_y),
      .i_next    (next_y),
      .i_win     (win_y),
      .i_origin  (replica_origin),
      .i_coef    (interp_coef),
      .o_replica (replica)
  );

  // ===========================================================================
  // Transmit history
  // ===========================================================================
  // Stream 5 has no consumer; the placer searches the decimated chain.
  regq_t [NUM_PAIRS-1:0][REGR_OUTPUTS-1:0] hist_regr;
  regq_t [NUM_PAIRS-1:0][REGR_OUTPUTS-1:0] origin_regr;
  regq_t [NUM_PAIRS-1:0][ REGR_BLOCKS-1:0] lms_regr;
  regq_t [NUM_PAIRS-1:0][ REGR_BLOCKS-1:0] canc_regr;
  /* verilator lint_off UNUSEDSIGNAL */
  dac_t  [NUM_PAIRS-1:0][STREAMS-1:0][LANES-1:0] hist_stream;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [NUM_PAIRS-1:0][STREAMS-1:0][LAG_W-1:0] hist_lag;

  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_hist
    apd_hist_store #(
        .REGR_BLOCKS(REGR_OUTPUTS)
    ) u_hist_store (
        .i_clk        (i_clk),
        .i_rst_n      (dp_rst_n),
        .i_en         (sym_en),
        .i_phi        (phi),
        .i_x          (dac_r[pair]),
        .i_stream_lag (hist_lag[pair]),
        .o_stream     (hist_stream[pair]),
        .o_regr       (hist_regr[pair])
    );
  end

  // ===========================================================================
  // Floating echo windows and placer
  // ===========================================================================
  logic                                       win_acc_pending;
  errq_t     [NUM_PAIRS-1:0][LANES-1:0] tent_err;
  logic      [NUM_PAIRS-1:0][LANES-1:0] tent_err_valid;
  errq_t     [NUM_PAIRS-1:0][LANES-1:0] canc_err;
  errq_t     [NUM_PAIRS-1:0][LANES-1:0] lms_canc_err;
  logic      [NUM_PAIRS-1:0][LANES-1:0] lms_canc_err_valid;
  errq_t     [NUM_PAIRS-1:0][LANES-1:0] lms_res_err;
  logic      [NUM_PAIRS-1:0][LANES-1:0] canc_err_valid;
  logic      [NUM_PAIRS-1:0][FFE_TAPS-1:0][FFE_COEF_W-1:0] ffe_coef;
  errq_t     [NUM_PAIRS-1:0][LANES-1:0] shadow_err;
  errq_t     [NUM_PAIRS-1:0][LANES-1:0] win_err;
  logic      [NUM_PAIRS-1:0][LANES-1:0] win_err_ok;
  logic signed [TIM_ORIGIN_W-1:0] win_lms_origin;

  lms_coef_t [NUM_PAIRS-1:0][WIN_ENGINES-1:0][WIN_BLOCKS-1:0][LANES-1:0] win_rd_coef;
  logic      [NUM_PAIRS-1:0][WIN_ENGINES-1:0][WIN_BLOCKS-1:0][LANES-1:0] win_slot;
  logic      [NUM_PAIRS-1:0][WIN_ENGINES-1:0][WIN_BLOCKS-1:0][LANES-1:0][PHASE_W-1:0]
      win_rd_index;
  logic      [NUM_PAIRS-1:0][WIN_ENGINES-1:0][LANES-1:0] win_err_par;
  logic      [NUM_PAIRS-1:0][WIN_ENGINES-1:0][WIN_BLOCKS-1:0][LANES-1:0][PLACER_BIN_W-1:0]
      win_regr_block;
  logic      [NUM_PAIRS-1:0][WIN_ENGINES-1:0] win_upd_en;
  logic      [NUM_PAIRS-1:0][WIN_ENGINES-1:0] win_is_shadow;
  logic      [NUM_PAIRS-1:0][WIN_ENGINES-1:0][WIN_BLOCKS-1:0][LANES-1:0] win_force;
  lms_coef_t [NUM_PAIRS-1:0][WIN_ENGINES-1:0][WIN_BLOCKS-1:0][LANES-1:0] win_force_data;
  logic      [NUM_PAIRS-1:0][WIN_ENGINES-1:0][WIN_BLOCKS-1:0][LANES-1:0] win_wr_en;
  lms_coef_t [NUM_PAIRS-1:0][WIN_ENGINES-1:0][WIN_BLOCKS-1:0][LANES-1:0] win_wr_coef;

  logic      [NUM_PAIRS-1:0][WIN_ENGINES-1:0] place_req;
  logic      [NUM_PAIRS-1:0][WIN_ENGINES-1:0][WIN_LAG_W-1:0] place_lag;
  logic      [NUM_PAIRS-1:0] place_taken;
  logic      [NUM_PAIRS-1:0] move_req;
  logic      [NUM_PAIRS-1:0][WIN_LAG_W-1:0] move_lag;
  logic      [NUM_PAIRS-1:0][WIN_IDX_W-1:0] move_victim;
  logic      [NUM_PAIRS-1:0] move_taken;
  logic      [NUM_PAIRS-1:0] move_cancel;

  // A window change also waits while a save is pending or a transfer runs,
  // except for the placements of a restore at the end of its first frame.
  assign win_acc_pending = (acc_req && (acc_addr.cls == 3'(CLASS_WINDOW))) ||
      (!hdr_apply && (save_go || save_busy || restore_busy));

  // a restore places every engine at the lag saved for its role
  always_comb begin
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int w = 0; w < WIN_ENGINES; w++) begin
        win_manual_req[p][w] = hdr_apply || regs_manual_req[p][w];
        win_manual_lag[p][w] = hdr_apply ? hdr_role_lag[p][engine_role(win_shadow[p], w)] :
            regs_manual_lag[p][w];
      end
    end
  end

  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_win
    assign hist_lag[pair] = {LAG_W'(0), win_lag[pair]};

    apd_window_pair #(
        .ECHO_TAPS(ECHO_TAPS)
    ) u_window_pair (
        .i_clk            (i_clk),
        .i_rst_n          (dp_rst_n),
        .i_en             (sym_en),
        .i_phi            (phi),
        .i_run            (run),
        .i_state          (state_dp),
        .i_stream         (hist_stream[pair][WIN_ENGINES-1:0]),
        .o_lag            (win_lag[pair]),
        .o_lag_held       (win_lag_held[pair]),
        .o_y              (win_y[pair]),
        .i_ffe_coef       (ffe_coef[pair][SHADOW_FFE_TAPS-1:0]),
        .i_gain           (gain[pair]),
        .i_origin         (replica_origin),
        .i_coef           (interp_coef),
        .i_lms_origin     (win_lms_origin),
        .i_canc_err       (lms_canc_err[pair]),
        .o_shadow_err     (shadow_err[pair]),
        .i_lms_rd_phase   (canc_rd_phase),
        .o_lms_rd_coef    (win_rd_coef[pair]),
        .o_lms_slot       (win_slot[pair]),
        .o_lms_rd_index   (win_rd_index[pair]),
        .o_lms_err_par    (win_err_par[pair]),
        .o_lms_regr_block (win_regr_block[pair]),
        .o_lms_upd_en     (win_upd_en[pair]),
        .o_lms_shadow     (win_is_shadow[pair]),
        .o_lms_force      (win_force[pair]),
        .o_lms_force_data (win_force_data[pair]),
        .i_lms_wr_en      (win_wr_en[pair]),
        .i_lms_wr_coef    (win_wr_coef[pair]),
        .i_manual_req     (win_manual_req[pair]),
        .i_manual_lag     (win_manual_lag[pair]),
        .o_manual_taken   (win_manual_taken[pair]),
        .i_cmd_req        (win_cmd_req && (win_cmd_pair == 2'(pair))),
        .i_cmd_op         (win_cmd_op),
        .i_cmd_src        (win_cmd_src),
        .i_cmd_dst        (win_cmd_dst),
        .o_cmd_taken      (win_cmd_taken[pair]),
        .o_cmd_err        (win_cmd_err[pair]),
        .i_acc_pending    (win_acc_pending),
        .i_shadow_dwell   (placer_shadow_dwell),
        .i_place_req      (place_req[pair]),
        .i_place_lag      (place_lag[pair]),
        .o_place_taken    (place_taken[pair]),
        .i_move_req       (move_req[pair]),
        .i_move_lag       (move_lag[pair]),
        .i_move_victim    (move_victim[pair]),
        .o_move_taken     (move_taken[pair]),
        .i_move_cancel    (move_cancel[pair]),
        .o_shadow         (win_shadow[pair]),
        .o_victim         (win_victim[pair]),
        .o_settling       (win_settling[pair]),
        .o_move_busy      (win_move_busy[pair]),
        .o_move_done      (win_move_done[pair]),
        .o_move_cancelled (win_move_cancelled[pair])
    );

    apd_placer #(
        .ECHO_TAPS(ECHO_TAPS)
    ) u_placer (
        .i_clk          (i_clk),
        .i_rst_n        (dp_rst_n),
        .i_en           (sym_en),
        .i_run          (run),
        .i_state        (state_dp),
        .i_lms_rd_phase (canc_rd_phase),
        .i_enable       (placer_enable),
        .i_dwell        (placer_dwell),
        .i_sweep_dwell  (placer_sweep_dwell),
        .i_thresh       (placer_thresh),
        .i_keep         (placer_keep),
        .i_shift        (placer_shift),
        .i_hold         (placer_hold),
        .i_lock         (win_lock[pair]),
        .i_err          (win_err[pair]),
        .i_err_ok       (win_err_ok[pair]),
        .i_regr         (canc_regr[pair]),
        .i_lane_coef    (win_rd_coef[pair]),
        .i_lane_slot    (win_slot[pair]),
        .i_lag          (win_lag[pair]),
        .i_shadow       (win_shadow[pair]),
        .i_settling     (win_settling[pair]),
        .i_move_busy    (win_move_busy[pair]),
        .i_move_done    (win_move_done[pair]),
        .o_place_req    (place_req[pair]),
        .o_place_lag    (place_lag[pair]),
        .i_place_taken  (place_taken[pair]),
        .o_move_req     (move_req[pair]),
        .o_move_lag     (move_lag[pair]),
        .o_move_victim  (move_victim[pair]),
        .i_move_taken   (move_taken[pair]),
        .o_move_cancel  (move_cancel[pair]),
        .o_bin          (placer_bin[pair]),
        .o_energy       (placer_energy[pair])
    );
  end

  // ===========================================================================
  // Receive front end and FFE
  // ===========================================================================
  eq_t       [NUM_PAIRS-1:0][LANES-1:0] ffe_y;
  errq_t     [NUM_PAIRS-1:0][LANES-1:0] res_err;
  regq_t     [NUM_PAIRS-1:0][FFE_BLOCKS-1:0] ffe_regr;
  lms_coef_t [NUM_PAIRS-1:0][FFE_BLOCKS-1:0][LANES-1:0] ffe_rd_coef;
  logic      [NUM_PAIRS-1:0][FFE_BLOCKS-1:0][LANES-1:0] ffe_wr_en;
  lms_coef_t [NUM_PAIRS-1:0][FFE_BLOCKS-1:0][LANES-1:0] ffe_wr_coef;

  // The far-end signal reaches the residual from the equalizer state on, so
  // the offset loop runs only while the partner is silent and holds after.
  assign offset_on = (state_dp == ST_SILENT) || (state_dp == ST_ECHO) || (state_dp == ST_XTALK);

  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_rx
    apd_rx_pair u_rx_pair (
        .i_clk          (i_clk),
        .i_rst_n        (dp_rst_n),
        .i_en           (sym_en),
        .i_phi          (phi),
        .i_flush        (flush),
        .i_run          (run),
        .i_freeze       (freeze),
        .i_offset_on    (offset_on),
        .i_agc_active   (agc_active),
        .i_agc_fine     (agc_fine),
        .i_adc          (adc_gated[pair]),
        .i_replica      (replica[pair]),
        .i_offset_shift (offset_shift),
        .i_clip_window  (clip_window),
        .i_gain_init    (gain_init),
        .i_agc_shift    (agc_shift),
        .i_load         (hdr_apply),
        .i_load_gain    (hdr_gain[pair]),
        .i_load_offset  (hdr_offset[pair]),
        .o_y            (ffe_y[pair]),
        .o_clip_event   (clip_event[pair]),
        .o_clip_active  (clip_active[pair]),
        .o_gain         (gain[pair]),
        .o_offset       (offset[pair]),
        .o_res_err      (res_err[pair]),
        .o_ffe_regr     (ffe_regr[pair]),
        .o_ffe_coef     (ffe_coef[pair]),
        .i_lms_rd_phase (tent_rd_phase),
        .i_lms_wr_phase (tent_wr_phase),
        .o_lms_rd_coef  (ffe_rd_coef[pair]),
        .i_lms_wr_en    (ffe_wr_en[pair]),
        .i_lms_wr_coef  (ffe_wr_coef[pair])
    );
  end

  // ===========================================================================
  // Slicer
  // ===========================================================================
  regq_t     [NUM_PAIRS-1:0][LANES-1:0] dfe_regr;
  lms_coef_t [NUM_PAIRS-1:0][LANES-1:0] dfe_rd_coef;
  logic      [NUM_PAIRS-1:0][LANES-1:0] dfe_wr_en;
  lms_coef_t [NUM_PAIRS-1:0][LANES-1:0] dfe_wr_coef;

  logic slicer_soft_valid;

  logic      [NUM_PAIRS-1:0][LANES-1:0][FEXT_DEC_W-1:0] fext_dec;
  logic      [NUM_PAIRS-1:0] fext_pam16;
  logic      [NUM_PAIRS-1:0] fext_clip_r;
  logic      [NUM_PAIRS-1:0][LANES-1:0] train_dec;
  logic      [NUM_PAIRS-1:0][LANES-1:0][TIM_DEC_W-1:0] tim_level;
  logic      [NUM_PAIRS-1:0][DESKEW_W-1:0] deskew_held;
  logic      [NUM_PAIRS-1:0][DESKEW_W-1:0] deskew_next;
  logic      [NUM_PAIRS-1:0][LANES-1:0][FEXT_COEF_W+FEXT_DEC_W+1:0] fext_y;
  errq_t     [NUM_PAIRS-1:0][LANES-1:0] fext_err;
  logic      [NUM_PAIRS-1:0][LANES-1:0] fext_err_valid;
  lms_coef_t [NUM_PAIRS-1:0][OTHER_PAIRS-1:0][LANES-1:0] fext_rd_coef;
  logic      [NUM_PAIRS-1:0][OTHER_PAIRS-1:0][LANES-1:0] fext_wr_en;
  lms_coef_t [NUM_PAIRS-1:0][OTHER_PAIRS-1:0][LANES-1:0] fext_wr_coef;
  regq_t     [NUM_PAIRS-1:0][OTHER_PAIRS-1:0] fext_regr;

  // Symbols stop at the port in the clock after SOFT_RST is written, one clock
  // before the datapath reset reaches the slicer.
  assign o_soft_valid = slicer_soft_valid && !soft_rst;

  apd_slicer u_slicer (
      .i_clk            (i_clk),
      .i_rst_n          (dp_rst_n),
      .i_en             (sym_en),
      .i_phi            (phi),
      .i_run            (run),
      .i_state          (state_dp),
      .i_retrain        (state == ST_RETRAIN),
      .i_y              (ffe_y),
      .i_deskew         (deskew),
      .i_lane_map       (lane_map),
      .i_soft_scale     (soft_scale),
      .i_ref_enable     (ref_enable),
      .i_master         (master),
      .i_ref_window     (ref_window),
      .i_lock_level     (ref_lock_level),
      .i_loss_level     (ref_loss_level),
      .i_clip           (fext_clip_r),
      .o_train_dec      (train_dec),
      .o_ref_lock       (ref_lock),
      .o_ref_loss       (ref_loss),
      .o_soft           (o_soft),
      .o_hard           (o_hard),
      .o_soft_valid     (slicer_soft_valid),
      .o_tent_err       (tent_err),
      .o_tent_err_valid (tent_err_valid),
      .o_canc_err       (canc_err),
      .o_canc_err_valid (canc_err_valid),
      .o_dfe_regr       (dfe_regr),
      .i_lms_rd_phase   (tent_rd_phase),
      .i_lms_wr_phase   (tent_wr_phase),
      .o_lms_rd_coef    (dfe_rd_coef),
      .i_lms_wr_en      (dfe_wr_en),
      .i_lms_wr_coef    (dfe_wr_coef),
      .o_dfe_taps       (dfe_taps),
      .o_fext_dec       (fext_dec),
      .o_fext_pam16     (fext_pam16),
      .o_deskew         (deskew_held),
      .o_deskew_nxt     (deskew_next),
      .i_fext           (fext_y),
      .o_fext_err       (fext_err),
      .o_fext_err_valid (fext_err_valid)
  );

  // ===========================================================================
  // FEXT canceller
  // ===========================================================================
  // The zero rule of a decision line takes the clip window of the cycle in
  // which the tentative slicer decides, so the flag is registered with the
  // tentative register that it qualifies.
  always_ff @(posedge i_clk) begin
    if (!dp_rst_n) fext_clip_r <= '0;
    else if (sym_en) fext_clip_r <= clip_active;
  end

  apd_fext_bank u_fext_bank (
      .i_clk          (i_clk),
      .i_rst_n        (dp_rst_n),
      .i_en           (sym_en),
      .i_dec          (fext_dec),
      .i_pam16        (fext_pam16),
      .i_clip_active  (fext_clip_r),
      .i_deskew       (deskew_held),
      .i_deskew_nxt   (deskew_next),
      .o_fext         (fext_y),
      .i_lms_rd_phase (canc_rd_phase),
      .i_lms_wr_phase (canc_wr_phase),
      .o_lms_rd_coef  (fext_rd_coef),
      .i_lms_wr_en    (fext_wr_en),
      .i_lms_wr_coef  (fext_wr_coef),
      .o_lms_regr     (fext_regr)
  );

  // ===========================================================================
  // Link monitor
  // ===========================================================================
  // the decision is the sign of the unfolded tentative value
  always_comb begin
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int l = 0; l < LANES; l++) begin
        mon_dec_bit[p][l] = ~fext_dec[p][l][FEXT_DEC_W-1];
      end
    end
  end

  apd_link_monitor u_link_monitor (
      .i_clk           (i_clk),
      .i_rst_n         (dp_rst_n),
      .i_en            (sym_en),
      .i_master        (master),
      .i_phi           (phi),
      .i_run           (run),
      .i_state         (state_dp),
      .i_dec_bit       (mon_dec_bit),
      .i_err           (fext_err),
      .i_err_valid     (fext_err_valid),
      .i_mse_w         (mon_mse_w),
      .i_auto          (mon_auto),
      .i_detect        (mon_detect),
      .i_detect_restart(mon_detect_restart),
      .i_det_w         (mon_det_w),
      .i_det_start     (mon_det_start),
      .i_ref           (mon_ref),
      .o_mse           (mon_mse),
      .o_mse_load      (mon_mse_load),
      .o_margin        (mon_margin),
      .o_done          (mon_done),
      .o_skew_err      (mon_skew_err),
      .o_lane_err      (mon_lane_err),
      .o_applied       (mon_applied),
      .o_busy          (mon_busy),
      .o_lanes         (mon_lanes),
      .o_skew          (mon_skew),
      .o_apply         (mon_apply),
      .o_apply_deskew  (mon_apply_deskew),
      .o_apply_lane_map(mon_apply_lane_map)
  );

  // ===========================================================================
  // Timing recovery
  // ===========================================================================
  // A training symbol reaches the detector as the level +-1 of its training
  // decision, which has the sign of the decision until the reference locks.
  always_comb begin
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int l = 0; l < LANES; l++) begin
        if (fext_pam16[p]) tim_level[p][l] = TIM_DEC_W'(fext_dec[p][l]);
        else tim_level[p][l] = train_dec[p][l] ? TIM_DEC_W'(1) : '1;
      end
    end
  end

  logic signed [TIM_ORIGIN_W-1:0] lms_origin;
  logic                           tim_walk_hold;

  assign tim_walk_hold = save_go || save_busy || restore_busy;

  apd_timing u_timing (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_dp_rst_n       (dp_rst_n),
      .i_en             (sym_en),
      .i_phi            (phi),
      .i_run            (run),
      .i_restore_busy   (restore_busy),
      .i_state          (state_dp),
      .i_master         (master),
      .i_freeze         (freeze),
      .i_tent_err       (tent_err),
      .i_tent_valid     (tent_err_valid),
      .i_tent_level     (tim_level),
      .i_tent_pam16     (fext_pam16),
      .i_clip_active    (clip_active),
      .i_enable         (tim_enable),
      .i_loop_freeze    (tim_freeze),
      .i_invert         (tim_invert),
      .i_pairs          (tim_pairs),
      .i_kp             (tim_kp),
      .i_ki             (tim_ki),
      .i_walk_train     (tim_walk_train),
      .i_walk_data      (tim_walk_data),
      .i_walk_hold      (tim_walk_hold),
      .i_manual_up      (tim_step_up),
      .i_manual_down    (tim_step_down),
      .o_manual_taken   (tim_step_taken),
      .i_code_load      (pi_code_load),
      .i_code_value     (pi_code_next),
      .i_restore        (hdr_apply),
      .i_restore_state  (hdr_tim_state),
      .o_state          (tim_state),
      .o_pi_code        (o_pi_code),
      .o_code_step      (tim_code_step),
      .o_fraction       (tim_fraction),
      .o_coef           (interp_coef),
      .o_lms_origin     (lms_origin),
      .o_range_event    (tim_range_event),
      .o_phase_sat_event(tim_phase_sat_event)
  );

  assign replica_origin = tim_state.lag_origin;

  // canceller errors and regressors follow the lag origin of their replica
  apd_lms_origin #(
      .REGR_BLOCKS(REGR_OUTPUTS)
  ) u_lms_origin (
      .i_clk            (i_clk),
      .i_rst_n          (dp_rst_n),
      .i_en             (sym_en),
      .i_origin         (lms_origin),
      .i_canc_err       (canc_err),
      .i_canc_err_valid (canc_err_valid),
      .i_res_err        (res_err),
      .i_regr           (hist_regr),
      .o_canc_err       (lms_canc_err),
      .o_canc_err_valid (lms_canc_err_valid),
      .o_res_err        (lms_res_err),
      .o_regr           (origin_regr)
  );

  always_comb begin
    for (int p = 0; p < NUM_PAIRS; p++) lms_regr[p] = origin_regr[p][REGR_BLOCKS-1:0];
  end

  // the shadow error takes its difference from the symbol on the error port
  assign win_lms_origin = lms_origin;

  // ===========================================================================
  // Shared LMS engine
  // ===========================================================================
  apd_lms_engine #(
      .ECHO_TAPS  (ECHO_TAPS),
      .NEXT_TAPS  (NEXT_TAPS),
      .REGR_BLOCKS(REGR_BLOCKS)
  ) u_lms_engine (
      .i_clk            (i_clk),
      .i_rst_n          (dp_rst_n),
      .i_en             (sym_en),
      .i_phi            (phi),
      .i_run            (run),
      .i_state          (state_dp),
      .i_freeze         (freeze),
      .i_clip_active    (clip_active),
      .i_slave_loop     (tim_enable && !tim_freeze && !master),
      .i_step_cfg       (step_cfg),
      .i_mse            (mon_mse),
      .i_gate_mse       (gate_mse),
      .i_gate_shift     (gate_shift),
      .i_res_err        (lms_res_err),
      .i_canc_err       (lms_canc_err),
      .i_canc_err_valid (lms_canc_err_valid),
      .i_tent_err       (tent_err),
      .i_tent_err_valid (tent_err_valid),
      .i_ffe_coef       (ffe_coef),
      .i_hist_regr      (lms_regr),
      .i_chain_regr     (hist_regr),
      .i_origin_neg     (lms_origin < 0),
      .o_regr           (canc_regr),
      .i_ffe_regr       (ffe_regr),
      .i_dfe_regr       (dfe_regr),
      .o_canc_rd_phase  (canc_rd_phase),
      .o_canc_wr_phase  (canc_wr_phase),
      .o_tent_rd_phase  (tent_rd_phase),
      .o_tent_wr_phase  (tent_wr_phase),
      .i_echo_rd_coef   (echo_rd_coef),
      .o_echo_wr_en     (echo_wr_en),
      .o_echo_wr_coef   (echo_wr_coef),
      .i_next_rd_coef   (next_rd_coef),
      .o_next_wr_en     (next_wr_en),
      .o_next_wr_coef   (next_wr_coef),
      .i_ffe_rd_coef    (ffe_rd_coef),
      .o_ffe_wr_en      (ffe_wr_en),
      .o_ffe_wr_coef    (ffe_wr_coef),
      .i_dfe_rd_coef    (dfe_rd_coef),
      .o_dfe_wr_en      (dfe_wr_en),
      .o_dfe_wr_coef    (dfe_wr_coef),
      .i_win_rd_coef    (win_rd_coef),
      .i_win_slot       (win_slot),
      .i_win_rd_index   (win_rd_index),
      .i_win_err_par    (win_err_par),
      .i_win_regr_block (win_regr_block),
      .i_win_upd_en     (win_upd_en),
      .i_win_shadow     (win_is_shadow),
      .i_win_force      (win_force),
      .i_win_force_data (win_force_data),
      .i_shadow_err     (shadow_err),
      .o_win_wr_en      (win_wr_en),
      .o_win_wr_coef    (win_wr_coef),
      .o_win_err        (win_err),
      .o_win_err_ok     (win_err_ok),
      .i_fext_err       (fext_err),
      .i_fext_err_valid (fext_err_valid),
      .i_fext_regr      (fext_regr),
      .i_fext_dwell     (fext_dwell),
      .i_state_entry    (((cmd_taken | sched_taken) & ~cmd_err) | retrain_leave),
      .i_fext_rd_coef   (fext_rd_coef),
      .o_fext_wr_en     (fext_wr_en),
      .o_fext_wr_coef   (fext_wr_coef),
      .i_acc_req        (acc_req),
      .i_acc_addr       (acc_addr),
      .i_acc_we         (acc_we),
      .i_acc_wdata      (acc_wdata),
      .o_acc_done       (acc_done),
      .o_acc_err        (acc_err),
      .o_acc_rdata      (acc_rdata),
      .i_retrain        (state == ST_RETRAIN),
      .i_store_busy     (save_busy | restore_busy),
      .i_store_freeze   (store_freeze),
      .i_win_shadow_index(win_shadow),
      .i_save_capture   (save_capture),
      .i_save_group     (save_group),
      .o_save_valid     (save_valid),
      .o_save_word      (save_word),
      .i_restore_wr     (restore_wr),
      .i_restore_group  (restore_group),
      .i_restore_word   (restore_word),
      .o_sat_event      (sat_event)
  );

  // ===========================================================================
  // Save store
  // ===========================================================================
  apd_save_store #(
      .ECHO_TAPS(ECHO_TAPS),
      .NEXT_TAPS(NEXT_TAPS)
  ) u_save_store (
      .i_clk          (i_clk),
      .i_rst_n        (dp_rst_n),
      .i_en           (sym_en),
      .i_phi          (phi),
      .i_run          (run),
      .i_save_go      (save_go),
      .i_mode_active  (mode_active),
      .i_acc_pending  (acc_req),
      .i_restore_start(restore_start),
      .i_restore_bank (restore_bank),
      .i_retrain_leave(retrain_leave),
      .i_win_lag      (win_lag),
      .i_win_shadow   (win_shadow),
      .i_gain         (gain),
      .i_offset       (offset),
      .i_deskew       (deskew),
      .i_lane_map     (lane_map),
      .i_tim_state    (tim_state),
      .o_save_capture (save_capture),
      .o_save_group   (save_group),
      .i_save_valid   (save_valid),
      .i_save_word    (save_word),
      .o_restore_wr   (restore_wr),
      .o_restore_group(restore_group),
      .o_restore_word (restore_word),
      .o_freeze       (store_freeze),
      .o_hdr_apply    (hdr_apply),
      .o_hdr_role_lag (hdr_role_lag),
      .o_hdr_gain     (hdr_gain),
      .o_hdr_offset   (hdr_offset),
      .o_hdr_deskew   (hdr_deskew),
      .o_hdr_lane_map (hdr_lane_map),
      .o_hdr_tim_state(hdr_tim_state),
      .o_save_start   (save_start),
      .o_save_bank    (save_bank),
      .o_save_done    (save_done),
      .o_save_abort   (save_abort),
      .o_save_busy    (save_busy),
      .o_restore_done (restore_done),
      .o_restore_abort(restore_abort),
      .o_restore_busy (restore_busy),
      .o_cycles       (store_cycles)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
  initial begin
    assert (ECHO_TAPS % BLOCK_TAPS == 0 && ECHO_TAPS >= BLOCK_TAPS && ECHO_TAPS <= ECHO_TAPS_FULL)
    else $fatal(1, "ECHO_TAPS must be a multiple of 16 from 16 to 192");
    assert (NEXT_TAPS % BLOCK_TAPS == 0 && NEXT_TAPS >= BLOCK_TAPS && NEXT_TAPS <= NEXT_TAPS_FULL)
    else $fatal(1, "NEXT_TAPS must be a multiple of 16 from 16 to 96");
  end

  a_strobe_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({sym_en, o_soft_valid}));

  a_valid_needs_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_soft_valid |-> $past(run));

  a_no_valid_in_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush |-> !o_soft_valid);

  // The interpolators have no reset, so their select range is checked here,
  // where the first clock edges of a reset from an arbitrary state are left out.
  a_replica_origin_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sym_en |->
      int'(replica_origin) <= TIM_ORIGIN_MAX && int'(replica_origin) >= -TIM_ORIGIN_MAX)
  else $error("lag origin outside the select range");

endmodule
