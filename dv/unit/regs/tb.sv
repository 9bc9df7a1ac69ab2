// =============================================================================
// tb.sv : control units testbench with register and sequencer model
// =============================================================================

// the checks compare zero-extended values on purpose
/* verilator lint_off WIDTHEXPAND */
module tb;
  import apd_pkg::*;
  import apd_regs_model_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int STAND_TAPS = 200;
  localparam int SOAK_OPS = 12000;
  localparam int MAX_REPORTS = 20;

  // register offsets
  localparam bit [11:0] A_ID = 12'h000;
  localparam bit [11:0] A_CTRL = 12'h004;
  localparam bit [11:0] A_STATE = 12'h008;
  localparam bit [11:0] A_CMD = 12'h00C;
  localparam bit [11:0] A_SCHED_CTRL = 12'h010;
  localparam bit [11:0] A_SCHED_SYMBOL = 12'h014;
  localparam bit [11:0] A_SYMBOL_COUNT = 12'h018;
  localparam bit [11:0] A_DWELL = 12'h020;
  localparam bit [11:0] A_STEP = 12'h040;
  localparam bit [11:0] A_GAIN_INIT = 12'h060;
  localparam bit [11:0] A_AGC_CTRL = 12'h064;
  localparam bit [11:0] A_STATUS = 12'h080;
  localparam bit [11:0] A_STORE_STATUS = 12'h3C8;
  localparam bit [11:0] A_CLIP_COUNT = 12'h084;
  localparam bit [11:0] A_GAIN = 12'h0A0;
  localparam bit [11:0] A_OFFSET = 12'h0B0;
  localparam bit [11:0] A_COEF_ADDR = 12'h0C0;
  localparam bit [11:0] A_COEF_DATA = 12'h0C4;
  localparam bit [11:0] A_DFE_TAP = 12'h100;
  localparam bit [11:0] A_READY_CTRL = 12'h0D4;
  localparam bit [11:0] A_READY_MSE = 12'h0D8;
  localparam bit [11:0] A_READY_LIMIT = 12'h0DC;
  localparam bit [11:0] A_GATE_CTRL = 12'h0E0;
  localparam bit [11:0] A_GATE_MSE = 12'h0E4;
  localparam bit [11:0] A_PLACER_CTRL = 12'h200;
  localparam bit [11:0] A_PLACER_THRESH = 12'h204;
  localparam bit [11:0] A_PLACER_KEEP = 12'h208;
  localparam bit [11:0] A_PLACER_MISC = 12'h20C;
  localparam bit [11:0] A_WIN_CMD = 12'h210;
  localparam bit [11:0] A_FEXT_CTRL = 12'h214;
  localparam bit [11:0] A_WIN_BASE = 12'h240;
  localparam bit [11:0] A_WIN_END = 12'h340;
  localparam bit [11:0] A_MON_CTRL = 12'h220;
  localparam bit [11:0] A_MON_REF = 12'h224;
  localparam bit [11:0] A_MON_STATUS = 12'h228;
  localparam bit [11:0] A_MON_LANES = 12'h22C;
  localparam bit [11:0] A_MON_SKEW = 12'h230;
  localparam bit [11:0] A_MSE = 12'h340;
  localparam bit [11:0] A_MARGIN = 12'h344;
  localparam bit [11:0] A_DESKEW = 12'h078;
  localparam bit [11:0] A_LANE_MAP = 12'h07C;
  localparam bit [11:0] A_TIM_STEP = 12'h388;
  localparam bit [11:0] A_TIM_BASE = 12'h380;
  localparam bit [11:0] A_TIM_CTRL = 12'h380;
  localparam bit [11:0] A_TIM_WALK = 12'h384;
  localparam bit [11:0] A_TIM_PHASE = 12'h390;
  localparam bit [11:0] A_TIM_SPLIT = 12'h394;
  localparam bit [11:0] A_TIM_REF = 12'h3A0;
  localparam bit [11:0] A_TIM_END = 12'h3A4;

  localparam bit [31:0] GO = 32'h8000_0000;

  // ===========================================================================
  // Clock, reset and stimulus signals
  // ===========================================================================
  logic clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  logic                                               rst_n;
  logic                                               psel;
  logic                                               penable;
  logic                                               pwrite;
  logic         [           11:0]                     paddr;
  logic         [           31:0]                     pwdata;
  logic         [            3:0]                     pstrb;
  logic         [            2:0]                     pprot;
  logic         [           31:0]                     prdata;
  logic                                               pready;
  logic                                               pslverr;

  logic         [            3:0]                     clip_rand;
  logic         [            3:0]                     clip_dir;
  logic         [            5:0]                     sat_rand;
  logic         [            5:0]                     sat_dir;
  logic         [            3:0]                     clip_event;
  logic         [            5:0]                     sat_event;
  gain_t        [  NUM_PAIRS-1:0]                     gain;
  offset_t      [  NUM_PAIRS-1:0]                     offset;
  logic         [  NUM_PAIRS-1:0][        15:0][13:0] dfe_taps;
  logic                                              ref_enable;
  logic         [            3:0]                    ref_window;
  logic         [            7:0]                    ref_lock_level;
  logic         [            7:0]                    ref_loss_level;
  logic         [  NUM_PAIRS-1:0]                    ref_lock;
  logic         [  NUM_PAIRS-1:0]                    ref_loss;

  logic                                               acc_req;
  coef_addr_t                                         acc_addr;
  logic                                               acc_we;
  lms_coef_t                                          acc_wdata;
  logic                                               acc_done;
  logic                                               acc_err;
  lms_coef_t                                          acc_rdata;
  logic                                               run_force;
  logic                                               run_value;

  // interconnect
  logic                                               soft_rst;
  logic                                               freeze;
  logic         [            1:0]                     mode_req;
  logic                                               master;
  logic                                               cmd_go;
  logic         [            2:0]                     cmd_target;
  logic                                               sched_armed;
  logic         [            2:0]                     sched_target;
  logic         [           31:0]                     sched_symbol;
  logic         [      ST_DATA:0][        15:0]       dwell;
  step_cfg_t    [NUM_CLASSES-1:0]                     step_cfg;
  gain_t                                              gain_init;
  logic         [    SHIFT_W-1:0]                     agc_shift;
  logic         [           15:0]                     agc_dwell;
  logic         [AGC_RESTART_W-1:0]                   agc_restart;
  logic                                               tim_enable;
  logic         [            3:0]                     offset_shift;
  logic         [           15:0]                     clip_window;
  logic         [            7:0]                     soft_scale;
  logic         [       PI_W-1:0]                     pi_code;
  logic         [  NUM_PAIRS-1:0][DESKEW_W-1:0]       deskew;
  logic         [  NUM_PAIRS-1:0][         1:0]       lane_map;
  logic                                               cmd_taken;
  logic                                               sched_taken;
  logic                                               cmd_err;
  // save store, idle in this testbench
  logic                                               save_go;
  logic         [            1:0]                     retrain_mode;
  logic         [           15:0]                     retrain_dwell;
  logic         [            2:0]                     bank_valid;
  logic                                               restore_start;
  logic         [            1:0]                     restore_bank;
  logic                                               empty_err;
  logic                                               retrain_leave;
  train_state_e                                       state;
  logic                                               agc_active;
  logic                                               agc_fine;
  logic                                               en;
  logic         [    PHASE_W-1:0]                     phi;
  logic                                               frame_end;
  logic                                               dp_rst_n;
  logic                                               flush;
  logic                                               run;
  logic         [            1:0]                     mode_active;
  logic         [           31:0]                     symbol_count;
  logic                                               regfile_run;

  // window and placer registers
  logic                                               placer_enable;
  logic         [            7:0]                     placer_dwell;
  logic         [            7:0]                     placer_sweep_dwell;
  logic         [            7:0]                     placer_shadow_dwell;
  logic         [           23:0]                     placer_thresh;
  logic         [           15:0]                     placer_keep;
  logic         [            3:0]                     placer_shift;
  logic         [            3:0]                     placer_hold;
  logic         [           15:0]                     fext_dwell;
  logic         [            3:0][         4:0]       win_lock;
  logic         [            3:0][         4:0]       win_manual_req;
  logic         [            3:0][         4:0][ 9:0] win_manual_lag;
  logic         [            3:0][         4:0]       win_manual_taken;
  logic                                               win_cmd_req;
  logic         [            1:0]                     win_cmd_pair;
  win_op_e                                            win_cmd_op;
  logic         [            2:0]                     win_cmd_src;
  logic         [            2:0]                     win_cmd_dst;
  logic         [            3:0]                     win_cmd_taken;
  logic         [            3:0]                     win_cmd_err;
  logic         [            3:0][         4:0][ 9:0] win_lag;
  logic         [            3:0][         2:0]       win_shadow;
  logic         [            3:0][         2:0]       win_victim;
  logic         [            3:0][         4:0]       win_settling;
  logic         [            3:0]                     win_move_busy;
  logic         [            3:0]                     win_move_done;
  logic         [            3:0]                     win_move_cancelled;
  logic         [            3:0][         3:0][ 5:0] placer_bin;
  logic         [            3:0][         3:0][23:0] placer_energy;

  // link monitor registers and stand-in
  logic         [            4:0]                     mon_mse_w;
  logic                                               mon_auto;
  logic                                               mon_detect;
  logic                                               mon_detect_restart;
  logic         [            3:0]                     mon_det_w;
  logic         [           15:0]                     mon_det_start;
  logic         [           19:0]                     mon_ref;
  logic         [            3:0][        19:0]       mon_mse;
  logic         [            3:0]                     mon_mse_load;
  bit                                                 mse_load_all;
  logic         [            3:0][        11:0]       mon_margin;
  logic         [            4:0]                     mon_status;
  logic         [            3:0][         1:0]       mon_lanes;
  logic         [            3:0][         4:0]       mon_skew;
  logic                                               mon_apply;
  logic                                               mon_apply_rand;
  logic                                               mon_apply_dir;
  logic         [            3:0][         4:0]       mon_apply_deskew;
  logic         [            3:0][         1:0]       mon_apply_lane_map;
  // restored header of the save store
  logic                                               hdr_apply;
  logic         [            6:0]                     hdr_pi_code;
  logic         [            3:0][         4:0]       hdr_deskew;
  logic         [            3:0][         1:0]       hdr_lane_map;
  // readiness and canceller gate
  logic                                               ready_enable;
  logic         [           15:0]                     ready_frames;
  logic         [           19:0]                     ready_mse;
  logic         [           15:0]                     ready_limit;
  logic         [            3:0]                     gate_shift;
  logic         [           19:0]                     gate_mse;
  logic                                               ready;
  logic                                               ready_timeout;
  logic                                               tim_step_up;
  logic                                               tim_step_down;
  logic                                               tim_step_taken;
  logic                                               code_step;
  tim_state_t                                         tim_state;
  logic signed  [     TIM_FRAC_W-1:0]                 tim_fraction;

  // window pair stand-in: random pulses ORed with directed ones
  logic         [            3:0][         4:0]       manual_taken_rand;
  logic         [            3:0][         4:0]       manual_taken_dir;
  logic         [            3:0]                     cmd_taken_rand;
  logic         [            3:0]                     cmd_taken_dir;
  logic         [            3:0]                     cmd_err_rand;
  logic         [            3:0]                     cmd_err_dir;
  logic         [            3:0]                     move_done_rand;
  logic         [            3:0]                     move_done_dir;
  logic         [            3:0]                     move_cancel_rand;
  logic         [            3:0]                     move_cancel_dir;

  assign win_manual_taken   = manual_taken_rand | manual_taken_dir;
  assign win_cmd_taken      = cmd_taken_rand | cmd_taken_dir;
  assign win_cmd_err        = cmd_err_rand | cmd_err_dir;
  assign win_move_done      = move_done_rand | move_done_dir;
  assign win_move_cancelled = move_cancel_rand | move_cancel_dir;

  assign clip_event         = clip_rand | clip_dir;
  assign sat_event          = sat_rand | sat_dir;
  assign regfile_run        = run_force ? run_value : run;
  assign mon_apply          = mon_apply_rand | mon_apply_dir;

  // ===========================================================================
  // Units under test
  // ===========================================================================
  apd_cadence u_cadence (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_soft_rst    (soft_rst),
      .i_mode_req    (mode_req),
      .i_state       (state),
      .i_retrain_start(restore_start),
      .i_retrain_mode(retrain_mode),
      .o_en          (en),
      .o_phi         (phi),
      .o_frame_end   (frame_end),
      .o_dp_rst_n    (dp_rst_n),
      .o_flush       (flush),
      .o_run         (run),
      .o_mode_active (mode_active),
      .o_symbol_count(symbol_count)
  );

  apd_sequencer u_sequencer (
      .i_clk         (clk),
      .i_rst_n       (dp_rst_n),
      .i_en          (en),
      .i_run         (run),
      .i_frame_end   (frame_end),
      .i_symbol_count(symbol_count),
      .i_dwell       (dwell),
      .i_agc_dwell   (agc_dwell),
      .i_agc_restart (agc_restart),
      .i_master      (master),
      .i_tim_enable  (tim_enable),
      .i_code_step   (code_step),
      .i_cmd_go      (cmd_go),
      .i_cmd_target  (cmd_target),
      .i_sched_armed (sched_armed),
      .i_sched_target(sched_target),
      .i_sched_symbol(sched_symbol),
      .o_state       (state),
      .o_agc_active  (agc_active),
      .o_agc_fine    (agc_fine),
      .o_cmd_taken   (cmd_taken),
      .o_sched_taken (sched_taken),
      .o_cmd_err     (cmd_err),
      .i_retrain_mode (retrain_mode),
      .i_retrain_dwell(retrain_dwell),
      .i_bank_valid   (bank_valid),
      .i_save_busy    (1'b0),
      .i_restore_busy (1'b0),
      .o_restore_start(restore_start),
      .o_restore_bank (restore_bank),
      .o_empty_err    (empty_err),
      .o_retrain_leave(retrain_leave),
      .i_ready_enable (ready_enable),
      .i_ready_frames (ready_frames),
      .i_ready_mse    (ready_mse),
      .i_ready_limit  (ready_limit),
      .i_mse          (mon_mse),
      .i_mse_load     (mon_mse_load),
      .o_ready        (ready),
      .o_ready_timeout(ready_timeout)
  );

  apd_regfile u_regfile (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_psel               (psel),
      .i_penable            (penable),
      .i_pwrite             (pwrite),
      .i_paddr              (paddr),
      .i_pwdata             (pwdata),
      .i_pstrb              (pstrb),
      .i_pprot              (pprot),
      .o_prdata             (prdata),
      .o_pready             (pready),
      .o_pslverr            (pslverr),
      .o_soft_rst           (soft_rst),
      .o_freeze             (freeze),
      .o_mode_req           (mode_req),
      .o_master             (master),
      .o_cmd_go             (cmd_go),
      .o_cmd_target         (cmd_target),
      .o_sched_armed        (sched_armed),
      .o_sched_target       (sched_target),
      .o_sched_symbol       (sched_symbol),
      .o_dwell              (dwell),
      .o_step_cfg           (step_cfg),
      .o_gain_init          (gain_init),
      .o_agc_shift          (agc_shift),
      .o_agc_dwell          (agc_dwell),
      .o_agc_restart        (agc_restart),
      .o_offset_shift       (offset_shift),
      .o_clip_window        (clip_window),
      .o_soft_scale         (soft_scale),
      .o_pi_code            (pi_code),
      .o_deskew             (deskew),
      .o_lane_map           (lane_map),
      .i_cmd_taken          (cmd_taken),
      .i_sched_taken        (sched_taken),
      .i_state              (state),
      .i_mode_active        (mode_active),
      .i_flush              (flush),
      .i_run                (regfile_run),
      .i_symbol_count       (symbol_count),
      .i_clip_event         (clip_event),
      .i_sat_event          (sat_event),
      .i_cmd_err            (cmd_err),
      .i_gain               (gain),
      .i_offset             (offset),
      .i_dfe_taps           (dfe_taps),
      .o_ref_enable         (ref_enable),
      .o_ref_window         (ref_window),
      .o_ref_lock_level     (ref_lock_level),
      .o_ref_loss_level     (ref_loss_level),
      .i_ref_lock           (ref_lock),
      .i_ref_loss           (ref_loss),
      .o_acc_req            (acc_req),
      .o_acc_addr           (acc_addr),
      .o_acc_we             (acc_we),
      .o_acc_wdata          (acc_wdata),
      .i_acc_done           (acc_done),
      .i_acc_err            (acc_err),
      .i_acc_rdata          (acc_rdata),
      .o_placer_enable      (placer_enable),
      .o_placer_dwell       (placer_dwell),
      .o_placer_sweep_dwell (placer_sweep_dwell),
      .o_placer_shadow_dwell(placer_shadow_dwell),
      .o_placer_thresh      (placer_thresh),
      .o_placer_keep        (placer_keep),
      .o_placer_shift       (placer_shift),
      .o_placer_hold        (placer_hold),
      .o_fext_dwell         (fext_dwell),
      .o_win_lock           (win_lock),
      .o_win_manual_req     (win_manual_req),
      .o_win_manual_lag     (win_manual_lag),
      .i_win_manual_taken   (win_manual_taken),
      .o_win_cmd_req        (win_cmd_req),
      .o_win_cmd_pair       (win_cmd_pair),
      .o_win_cmd_op         (win_cmd_op),
      .o_win_cmd_src        (win_cmd_src),
      .o_win_cmd_dst        (win_cmd_dst),
      .i_win_cmd_taken      (win_cmd_taken),
      .i_win_cmd_err        (win_cmd_err),
      .i_win_lag            (win_lag),
      .i_win_shadow         (win_shadow),
      .i_win_victim         (win_victim),
      .i_win_settling       (win_settling),
      .i_win_move_busy      (win_move_busy),
      .i_win_move_done      (win_move_done),
      .i_win_move_cancelled (win_move_cancelled),
      .i_placer_bin         (placer_bin),
      .i_placer_energy      (placer_energy),
      .o_mon_mse_w          (mon_mse_w),
      .o_mon_auto           (mon_auto),
      .o_mon_detect         (mon_detect),
      .o_mon_detect_restart (mon_detect_restart),
      .o_mon_det_w          (mon_det_w),
      .o_mon_det_start      (mon_det_start),
      .o_mon_ref            (mon_ref),
      .i_mon_mse            (mon_mse),
      .i_mon_margin         (mon_margin),
      .i_mon_done           (mon_status[0]),
      .i_mon_skew_err       (mon_status[1]),
      .i_mon_lane_err       (mon_status[2]),
      .i_mon_applied        (mon_status[3]),
      .i_mon_busy           (mon_status[4]),
      .i_mon_lanes          (mon_lanes),
      .i_mon_skew           (mon_skew),
      .i_mon_apply          (mon_apply),
      .i_mon_apply_deskew   (mon_apply_deskew),
      .i_mon_apply_lane_map (mon_apply_lane_map),
      .o_ready_enable       (ready_enable),
      .o_ready_frames       (ready_frames),
      .o_ready_mse          (ready_mse),
      .o_ready_limit        (ready_limit),
      .o_gate_shift         (gate_shift),
      .o_gate_mse           (gate_mse),
      .i_ready              (ready),
      .i_ready_timeout      (ready_timeout),
      .o_save_go            (save_go),
      .o_retrain_mode       (retrain_mode),
      .o_retrain_dwell      (retrain_dwell),
      .o_bank_valid         (bank_valid),
      .i_save_start         (1'b0),
      .i_save_bank          (2'd0),
      .i_save_done          (1'b0),
      .i_save_abort         (1'b0),
      .i_save_busy          (1'b0),
      .i_restore_start      (1'b0),
      .i_restore_done       (1'b0),
      .i_restore_abort      (1'b0),
      .i_restore_busy       (1'b0),
      .i_empty_err          (empty_err),
      .i_store_cycles       ('0),
      .i_hdr_apply          (hdr_apply),
      .i_hdr_pi_code        (hdr_pi_code),
      .i_hdr_deskew         (hdr_deskew),
      .i_hdr_lane_map       (hdr_lane_map),
      .o_tim_enable         (tim_enable),
      .o_tim_step_up        (tim_step_up),
      .o_tim_step_down      (tim_step_down),
      .i_tim_step_taken     (tim_step_taken),
      .i_tim_state          (tim_state),
      .i_tim_fraction       (tim_fraction)
  );

  // ===========================================================================
  // Model, stepped on the clock edge with the stimulus of the cycle
  // ===========================================================================
  apd_regs_model model;
  int            errors;
  bit            check_en;

  function automatic model_in_t sample ();
    model_in_t in;
    in.rst_n              = rst_n;
    in.psel               = psel;
    in.penable            = penable;
    in.pwrite             = pwrite;
    in.paddr              = paddr;
    in.pwdata             = pwdata;
    in.pstrb              = pstrb;
    in.clip_event         = clip_event;
    in.sat_event          = sat_event;
    in.gain               = gain;
    in.offset             = offset;
    in.dfe                = dfe_taps;
    in.ref_lock           = ref_lock;
    in.ref_loss           = ref_loss;
    in.acc_done           = acc_done;
    in.acc_err            = acc_err;
    in.acc_rdata          = acc_rdata;
    in.run_force          = run_force;
    in.run_value          = run_value;
    in.win_manual_taken   = win_manual_taken;
    in.win_cmd_taken      = win_cmd_taken;
    in.win_cmd_err        = win_cmd_err;
    in.win_lag            = win_lag;
    in.win_shadow         = win_shadow;
    in.win_victim         = win_victim;
    in.win_settling       = win_settling;
    in.win_move_busy      = win_move_busy;
    in.win_move_done      = win_move_done;
    in.win_move_cancelled = win_move_cancelled;
    in.placer_bin         = placer_bin;
    in.placer_energy      = placer_energy;
    in.mon_mse            = mon_mse;
    in.mon_mse_load       = mon_mse_load;
    in.mon_margin         = mon_margin;
    in.mon_status         = mon_status;
    in.mon_lanes          = mon_lanes;
    in.mon_skew           = mon_skew;
    in.mon_apply          = mon_apply;
    in.mon_apply_deskew   = mon_apply_deskew;
    in.mon_apply_lane_map = mon_apply_lane_map;
    in.hdr_apply          = hdr_apply;
    in.hdr_pi_code        = hdr_pi_code;
    in.hdr_deskew         = hdr_deskew;
    in.hdr_lane_map       = hdr_lane_map;
    in.code_step          = code_step;
    return in;
  endfunction

  always @(posedge clk) model.step(sample ());

  function automatic void fail(input string what);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR t=%0t %s", $time, what);
    if (errors == MAX_REPORTS) $fatal(1, "FAIL: too many mismatches");
  endfunction

  function automatic void check_value(input string name, input longint got, input longint exp);
    if (got != exp) fail($sformatf("%s got 0x%0h expected 0x%0h", name, got, exp));
  endfunction

  // every output of the three units against the model, once per cycle
  function automatic void check_cycle();
    model_in_t  in;
    model_out_t mo;
    in = sample ();
    mo = model.outputs(in);

    check_value("o_en", en, model.en);
    check_value("o_phi", phi, model.phi);
    check_value("o_frame_end", frame_end, model.frame_end);
    check_value("o_dp_rst_n", dp_rst_n, model.dp_rst_n);
    check_value("o_flush", flush, model.flush);
    check_value("o_run", run, model.run);
    check_value("o_mode_active", mode_active, model.mode_active);
    check_value("o_symbol_count", symbol_count, model.symbol_count);
    check_value("o_state", state, model.state);
    check_value("o_agc_active", agc_active, mo.agc_active);
    check_value("o_agc_fine", agc_fine, mo.agc_fine);
    check_value("o_cmd_taken", cmd_taken, mo.cmd_taken);
    check_value("o_sched_taken", sched_taken, mo.sched_taken);
    check_value("o_cmd_err", cmd_err, mo.cmd_err);
    check_value("o_ready", ready, model.ready_shown());
    check_value("o_ready_timeout", ready_timeout, mo.ready_timeout);
    check_value("o_ready_enable", ready_enable, model.ready_enable);
    check_value("o_ready_frames", ready_frames, model.ready_frames);
    check_value("o_ready_mse", ready_mse, model.ready_mse);
    check_value("o_ready_limit", ready_limit, model.ready_limit);
    check_value("o_gate_shift", gate_shift, model.gate_shift);
    check_value("o_gate_mse", gate_mse, model.gate_mse);

    check_value("o_soft_rst", soft_rst, model.soft_rst);
    check_value("o_freeze", freeze, model.freeze);
    check_value("o_mode_req", mode_req, model.mode);
    check_value("o_master", master, model.master);
    check_value("o_cmd_go", cmd_go, model.cmd_go);
    check_value("o_cmd_target", cmd_target, model.cmd_target);
    check_value("o_sched_armed", sched_armed, model.sched_armed);
    check_value("o_sched_target", sched_target, model.sched_target);
    check_value("o_sched_symbol", sched_symbol, model.sched_symbol);
    for (int s = 0; s < 6; s++) begin
      check_value($sformatf("o_dwell[%0d]", s), dwell[s], model.dwell[s]);
      check_value($sformatf("mu_train[%0d]", s), step_cfg[s].mu_train, model.mu_train[s]);
      check_value($sformatf("mu_track[%0d]", s), step_cfg[s].mu_track, model.mu_track[s]);
      check_value($sformatf("leak[%0d]", s), step_cfg[s].leak, model.leak[s]);
    end
    check_value("o_gain_init", gain_init, model.gain_init);
    check_value("o_agc_shift", agc_shift, model.agc_shift);
    check_value("o_agc_dwell", agc_dwell, model.agc_dwell);
    check_value("o_agc_restart", agc_restart, model.agc_restart);
    check_value("o_tim_enable", tim_enable, model.tim_ctrl[0]);
    check_value("o_offset_shift", offset_shift, model.offset_shift);
    check_value("o_clip_window", clip_window, model.clip_window);
    check_value("o_ref_enable", ref_enable, model.ref_enable);
    check_value("o_ref_window", ref_window, model.ref_window);
    check_value("o_ref_lock_level", ref_lock_level, model.ref_lock_level);
    check_value("o_ref_loss_level", ref_loss_level, model.ref_loss_level);
    check_value("o_soft_scale", soft_scale, model.soft_scale);
    check_value("o_pi_code", pi_code, model.pi_code);
    for (int p = 0; p < 4; p++) begin
      check_value($sformatf("o_deskew[%0d]", p), deskew[p], model.deskew[p]);
      check_value($sformatf("o_lane_map[%0d]", p), lane_map[p], model.lane_map[p]);
    end

    check_value("o_placer_enable", placer_enable, model.placer_enable);
    check_value("o_placer_dwell", placer_dwell, model.placer_dwell);
    check_value("o_placer_sweep_dwell", placer_sweep_dwell, model.placer_sweep_dwell);
    check_value("o_placer_shadow_dwell", placer_shadow_dwell, model.placer_shadow_dwell);
    check_value("o_placer_thresh", placer_thresh, model.placer_thresh);
    check_value("o_placer_keep", placer_keep, model.placer_keep);
    check_value("o_placer_shift", placer_shift, model.placer_shift);
    check_value("o_placer_hold", placer_hold, model.placer_hold);
    check_value("o_mon_mse_w", mon_mse_w, model.mon_mse_w);
    check_value("o_mon_auto", mon_auto, model.mon_auto);
    check_value("o_mon_detect", mon_detect, model.mon_detect);
    check_value("o_mon_detect_restart", mon_detect_restart, model.mon_restart);
    check_value("o_mon_det_w", mon_det_w, model.mon_det_w);
    check_value("o_mon_det_start", mon_det_start, model.mon_det_start);
    check_value("o_mon_ref", mon_ref, model.mon_ref);
    check_value("o_fext_dwell", fext_dwell, model.fext_dwell);
    check_value("o_win_cmd_req", win_cmd_req, model.win_cmd_go);
    check_value("o_win_cmd_pair", win_cmd_pair, model.win_cmd_pair);
    check_value("o_win_cmd_op", win_cmd_op, model.win_cmd_op);
    check_value("o_win_cmd_src", win_cmd_src, model.win_cmd_src);
    check_value("o_win_cmd_dst", win_cmd_dst, model.win_cmd_dst);
    for (int p = 0; p < 4; p++) begin
      check_value($sformatf("o_win_lock[%0d]", p), win_lock[p], model.win_lock[p]);
      for (int w = 0; w < 5; w++) begin
        check_value($sformatf("o_win_manual_req[%0d][%0d]", p, w), win_manual_req[p][w],
                    model.manual_req[p][w]);
        check_value($sformatf("o_win_manual_lag[%0d][%0d]", p, w), win_manual_lag[p][w],
                    model.manual_lag[p][w]);
      end
    end

    if (psel && penable) begin
      check_value("o_pready", pready, mo.pready);
      if (pready) begin
        check_value("o_pslverr", pslverr, mo.pslverr);
        if (!pwrite && !pslverr) check_value("o_prdata", prdata, mo.prdata);
      end
    end
    check_value("o_acc_req", acc_req, mo.acc_req);
    if (acc_req) begin
      check_value("o_acc_addr.cls", acc_addr.cls, model.coef_class);
      check_value("o_acc_addr.pair", acc_addr.pair, model.coef_pair);
      check_value("o_acc_addr.path", acc_addr.path, model.coef_path);
      check_value("o_acc_addr.tap", acc_addr.tap, model.coef_tap);
      check_value("o_acc_we", acc_we, pwrite);
      check_value("o_acc_wdata", {12'd0, acc_wdata}, mo.acc_wdata);
    end
  endfunction

  always @(negedge clk) if (check_en) check_cycle();

  // ===========================================================================
  // Coverage of requests that meet, and direct cadence checks
  // ===========================================================================
  int       cov_cmd_write_take;
  int       cov_sched_write_take;
  int       cov_w1c_set;
  int       cov_all_due;
  int       cov_run_drop;
  int       cov_lag_write_take;
  int       cov_win_cmd_write_take;
  int       cov_win_w1c_set;
  int       cov_apply_write;
  int       mon_restarts_seen;
  bit       last_frame_end;
  int       last_state;
  bit       last_rst_n;
  bit [1:0] last_mode;

  always @(negedge clk) begin
    if (check_en && rst_n) begin
      if (psel && penable && pwrite && pready && paddr == A_CMD && pstrb[3] && cmd_taken)
        cov_cmd_write_take++;
      if (psel && penable && pwrite && pready && paddr == A_SCHED_CTRL && pstrb[3] && sched_taken)
        cov_sched_write_take++;
      if (psel && penable && pwrite && pready && paddr == A_STATUS &&
          (({15'd0, cmd_err, 2'd0, sat_event, 4'd0, clip_event} & pwdata) != 0))
        cov_w1c_set++;
      if (psel && penable && pwrite && pready && paddr >= A_WIN_BASE && paddr < A_WIN_END &&
          paddr[5:2] < 5 && pstrb[1:0] != 0 &&
          win_manual_taken[(paddr-A_WIN_BASE)/64][3'(paddr[5:2])])
        cov_lag_write_take++;
      if (psel && penable && pwrite && pready && paddr == A_WIN_CMD && pstrb[3] && pwdata[31] &&
          win_cmd_taken != 0)
        cov_win_cmd_write_take++;
      if (psel && penable && pwrite && pready && paddr >= A_WIN_BASE && paddr < A_WIN_END &&
          paddr[5:2] == 6 && pstrb[0] &&
          (({win_move_cancelled[(paddr-A_WIN_BASE)/64], win_cmd_err[(paddr-A_WIN_BASE)/64]} &
            pwdata[1:0]) != 0))
        cov_win_w1c_set++;
      if (psel && penable && pwrite && pready && (paddr == 12'h078 || paddr == 12'h07C) &&
          mon_apply)
        cov_apply_write++;
      if (mon_detect_restart) mon_restarts_seen++;
      if (frame_end && run && cmd_go && model.schedule_due() && dwell[state] != 0 &&
          model.frames + 1 >= int'(dwell[state]) && state != ST_DATA)
        cov_all_due++;
      // a mode change is only seen after a boundary in silent
      if (last_rst_n && mode_active != last_mode && !(last_frame_end && last_state == 0))
        fail("mode changed away from a silent frame boundary");
    end
    last_frame_end = frame_end;
    last_state     = state;
    last_rst_n     = rst_n;
    last_mode      = mode_active;
  end

  // ===========================================================================
  // Datapath stand-ins
  // ===========================================================================
  int event_rate;
  bit live_random;

  initial begin
    clip_rand = '0;
    sat_rand  = '0;
    gain      = '0;
    offset    = '0;
    dfe_taps  = '0;
    ref_lock  = '0;
    ref_loss  = '0;
    forever begin
      @(posedge clk);
      #1;
      for (int p = 0; p < 4; p++) clip_rand[p] = (event_rate > 0) && ($urandom % event_rate == 0);
      for (int c = 0; c < 6; c++) sat_rand[c] = (event_rate > 0) && ($urandom % event_rate == 0);
      // reference events reuse the draws above, so the stream of the other stimuli stays as it was
      for (int p = 0; p < 4; p++) ref_loss[p] = clip_rand[p] && sat_rand[p];
      if (live_random) begin
        gain[$urandom%4]                  = gain_t'($urandom);
        offset[$urandom%4]                = offset_t'($urandom);
        dfe_taps[$urandom%4][$urandom%16] = 14'($urandom);
        for (int p = 0; p < 4; p++) ref_lock[p] = gain[p][0];
      end
    end
  end

  // ===========================================================================
  // Window pair and placer stand-in
  // ===========================================================================
  bit win_auto;

  initial begin
    manual_taken_rand = '0;
    cmd_taken_rand    = '0;
    cmd_err_rand      = '0;
    move_done_rand    = '0;
    move_cancel_rand  = '0;
    win_lag           = '0;
    win_shadow        = '0;
    win_victim        = '0;
    win_settling      = '0;
    win_move_busy     = '0;
    placer_bin        = '0;
    placer_energy     = '0;
    for (int p = 0; p < 4; p++) begin
      win_shadow[p] = 3'd4;
      for (int w = 0; w < 5; w++) win_lag[p][w] = 10'(192 + 24 * w);
    end
    forever begin
      @(posedge clk);
      #1;
      // a pair takes only what the registers present to it
      for (int p = 0; p < 4; p++) begin
        for (int w = 0; w < 5; w++) begin
          manual_taken_rand[p][w] = win_auto && run && win_manual_req[p][w] && ($urandom % 6 == 0);
        end
        move_done_rand[p]   = (event_rate > 0) && ($urandom % event_rate == 0);
        move_cancel_rand[p] = (event_rate > 0) && ($urandom % event_rate == 0);
      end
      cmd_taken_rand = '0;
      cmd_err_rand   = '0;
      if (win_auto && run && win_cmd_req && (cmd_taken_dir == '0) && ($urandom % 6 == 0)) begin
        cmd_taken_rand[win_cmd_pair] = 1'b1;
        cmd_err_rand[win_cmd_pair]   = 1'($urandom);
      end
      if (live_random) begin
        win_lag[$urandom%4][$urandom%5]       = 10'($urandom);
        win_shadow[$urandom%4]                = 3'($urandom);
        win_victim[$urandom%4]                = 3'($urandom);
        win_settling[$urandom%4]              = 5'($urandom);
        win_move_busy[$urandom%4]             = 1'($urandom);
        placer_bin[$urandom%4][$urandom%4]    = 6'($urandom);
        placer_energy[$urandom%4][$urandom%4] = 24'($urandom);
      end
    end
  end

  // ===========================================================================
  // Link monitor stand-in
  // ===========================================================================
  initial begin
    mon_mse            = '0;
    mon_mse_load       = '0;
    mse_load_all       = 0;
    mon_margin         = '0;
    mon_status         = '0;
    mon_lanes          = '0;
    mon_skew           = '0;
    mon_apply_rand     = 0;
    mon_apply_deskew   = '0;
    mon_apply_lane_map = '0;
    hdr_apply          = 0;
    hdr_pi_code        = '0;
    hdr_deskew         = '0;
    hdr_lane_map       = '0;
    forever begin
      @(posedge clk);
      #1;
      mon_apply_rand = (event_rate > 0) && ($urandom % event_rate == 0);
      hdr_apply      = (event_rate > 0) && ($urandom % (4 * event_rate) == 0);
      for (int p = 0; p < 4; p++) begin
        mon_mse_load[p] = live_random ? ($urandom % 16 == 0) : mse_load_all;
      end
      if (live_random) begin
        mon_mse[$urandom%4]            = 20'($urandom);
        mon_margin[$urandom%4]         = 12'($urandom);
        mon_status                     = 5'($urandom);
        mon_lanes[$urandom%4]          = 2'($urandom);
        mon_skew[$urandom%4]           = 5'($urandom);
        mon_apply_deskew[$urandom%4]   = 5'($urandom % 17);
        mon_apply_lane_map[$urandom%4] = 2'($urandom);
        hdr_pi_code                    = 7'($urandom);
        hdr_deskew[$urandom%4]         = 5'($urandom % 17);
        hdr_lane_map[$urandom%4]       = 2'($urandom);
      end
    end
  end

  // read value of the registers that show the monitor's results
  function automatic bit [31:0] mon_live_word(input bit [11:0] offset);
    int p;
    if (offset == 12'h228) return 32'(mon_status);
    if (offset == 12'h22C) return {24'd0, mon_lanes[3], mon_lanes[2], mon_lanes[1], mon_lanes[0]};
    if (offset == 12'h230) begin
      return {3'd0, mon_skew[3], 3'd0, mon_skew[2], 3'd0, mon_skew[1], 3'd0, mon_skew[0]};
    end
    p = (offset - 12'h340) / 8;
    if (offset[2]) return 32'(signed'(mon_margin[p]));
    return 32'(mon_mse[p]);
  endfunction

  // ===========================================================================
  // Timing unit stand-in: code steps in enabled cycles
  // ===========================================================================
  // The steps draw from a generator of their own, so the stream of the other
  // stimuli stays as it was. A planned run steps at one phase of the frames
  // set in step_plan.
  int        step_rate;
  bit [31:0] step_draw;
  bit        step_planned;
  bit [15:0] step_plan;
  int        step_phase;
  int        plan_frame;
  int        cov_step_master;
  int        cov_step_slave;
  int        cov_window_kept;
  int        cov_fine_window;
  int        cov_fine_first;
  int        cov_fine_slave;
  int        cov_fine_saturated;
  int        cov_fine_dwell_zero;

  function automatic bit [31:0] step_next();
    step_draw ^= step_draw << 13;
    step_draw ^= step_draw >> 17;
    step_draw ^= step_draw << 5;
    return step_draw;
  endfunction

  initial begin
    code_step    = 0;
    step_rate    = 0;
    step_draw    = 32'h2545_F491;
    step_planned = 0;
    step_plan    = '0;
    step_phase   = 4;
    plan_frame   = -1;
    forever begin
      @(posedge clk);
      #1;
      // rates of 4 to 256 cycles a step, twice as often in the equalizer state
      if (step_rate > 0 && step_next() % 512 == 0) step_rate = 4 << (2 * (step_next() % 4));
      if (step_planned)
        code_step = en && int'(phi) == step_phase && plan_frame >= 0 && step_plan[plan_frame];
      else
        code_step = en && step_rate > 0 &&
                    step_next() % ((state == ST_EQUALIZER) ? step_rate / 2 : step_rate) == 0;
    end
  end

  always @(negedge clk) begin
    if (check_en && rst_n && run && state == ST_EQUALIZER) begin
      if (code_step && master) cov_step_master++;
      if (code_step && !master) cov_step_slave++;
      if (master && agc_active && model.frames >= int'(agc_dwell)) cov_window_kept++;
      if (master && agc_active && agc_fine) cov_fine_window++;
      if (master && agc_active && !agc_fine) cov_fine_first++;
      if (!master && model.frames >= int'(agc_dwell)) cov_fine_slave++;
      if (agc_fine && model.frames == 65535 && agc_dwell == 16'hFFFF) cov_fine_saturated++;
      if (agc_fine && agc_dwell == 16'd0) cov_fine_dwell_zero++;
    end
  end

  // ===========================================================================
  // Coefficient channel stand-in
  // ===========================================================================
  lms_coef_t coef_mem        [int];
  int        stand_wait;
  int        stand_requests;
  int        stand_aborts;
  int        stand_last_wait;

  initial begin
    bit         busy;
    int         left;
    coef_addr_t held_addr;
    bit         held_we;
    lms_coef_t  held_wdata;
    int         key;
    busy      = 0;
    acc_done  = 0;
    acc_err   = 0;
    acc_rdata = '0;
    forever begin
      @(posedge clk);
      #1;
      acc_done  = 0;
      acc_err   = 0;
      acc_rdata = lms_coef_t'($urandom);
      if (busy && !acc_req) begin
        busy = 0;
        stand_aborts++;
      end else if (!busy && acc_req) begin
        busy            = 1;
        left            = (stand_wait < 0) ? int'($urandom % 8) : stand_wait;
        stand_last_wait = left;
        held_addr       = acc_addr;
        held_we         = acc_we;
        held_wdata      = acc_wdata;
        stand_requests++;
      end else if (busy) begin
        if (acc_addr != held_addr || acc_we != held_we || acc_wdata != held_wdata)
          fail("access channel changed while waiting");
      end
      if (busy) begin
        if (left == 0) begin
          key      = int'(held_addr);
          acc_done = 1;
          acc_err  = (held_addr.tap >= STAND_TAPS);
          if (!acc_err) begin
            if (held_we) coef_mem[key] = held_wdata;
            acc_rdata = coef_mem.exists(key) ? coef_mem[key] : lms_coef_t'(key * 37);
          end
          busy = 0;
        end else begin
          left--;
        end
      end
    end
  end

  // ===========================================================================
  // APB driver
  // ===========================================================================
  bit [3:0]      hook_clip;
  bit            hook_mon_apply;
  bit [5:0]      hook_sat;
  bit [3:0][4:0] hook_manual_taken;
  bit [3:0]      hook_cmd_taken;
  bit [3:0]      hook_cmd_err;
  bit [3:0]      hook_move_cancel;
  int            last_waits;

  // start with now set to drive the setup phase in the current cycle
  task automatic apb(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                     input bit [3:0] strb, output bit [31:0] rdata, output bit err,
                     input bit now = 0);
    int waits;
    if (!now) begin
      @(posedge clk);
      #1;
    end
    psel    = 1;
    penable = 0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = write ? strb : 4'h0;
    pprot   = 3'($urandom);
    @(posedge clk);
    #1;
    penable          = 1;
    clip_dir         = hook_clip;
    sat_dir          = hook_sat;
    manual_taken_dir = hook_manual_taken;
    cmd_taken_dir    = hook_cmd_taken;
    cmd_err_dir      = hook_cmd_err;
    move_cancel_dir  = hook_move_cancel;
    mon_apply_dir    = hook_mon_apply;
    waits            = 0;
    forever begin
      @(negedge clk);
      if (pready) break;
      waits++;
      if (waits > 2000) $fatal(1, "FAIL: PREADY never rose at 0x%0h", addr);
    end
    rdata      = prdata;
    err        = pslverr;
    last_waits = waits;
    @(posedge clk);
    #1;
    psel              = 0;
    penable           = 0;
    pwrite            = 1'($urandom);
    paddr             = 12'($urandom);
    pwdata            = $urandom;
    pstrb             = 4'($urandom);
    clip_dir          = '0;
    sat_dir           = '0;
    hook_clip         = '0;
    hook_sat          = '0;
    mon_apply_dir     = '0;
    hook_mon_apply    = '0;
    manual_taken_dir  = '0;
    cmd_taken_dir     = '0;
    cmd_err_dir       = '0;
    move_cancel_dir   = '0;
    hook_manual_taken = '0;
    hook_cmd_taken    = '0;
    hook_cmd_err      = '0;
    hook_move_cancel  = '0;
  endtask

  task automatic wr(input bit [11:0] addr, input bit [31:0] data, input bit [3:0] strb = 4'hF,
                    input bit expect_err = 0);
    bit [31:0] rdata;
    bit        err;
    apb(1, addr, data, strb, rdata, err);
    if (err != expect_err)
      fail($sformatf("write 0x%03h PSLVERR %0d expected %0d", addr, err, expect_err));
  endtask

  task automatic rd(input bit [11:0] addr, output bit [31:0] data, output bit err);
    apb(0, addr, 32'd0, 4'h0, data, err);
  endtask

  task automatic rd_expect(input bit [11:0] addr, input bit [31:0] exp, input bit [31:0] mask = '1);
    bit [31:0] data;
    bit        err;
    rd(addr, data, err);
    if (err) fail($sformatf("read 0x%03h gave PSLVERR", addr));
    else if ((data & mask) != (exp & mask))
      fail($sformatf("read 0x%03h = 0x%08h expected 0x%08h", addr, data, exp));
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  task automatic hard_reset();
    @(posedge clk);
    #1;
    rst_n   = 0;
    psel    = 0;
    penable = 0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1;
  endtask

  task automatic wait_run();
    int guard;
    guard = 0;
    while (!run) begin
      @(negedge clk);
      if (++guard > 5000) $fatal(1, "FAIL: run never rose");
    end
    @(posedge clk);
    #1;
  endtask

  task automatic wait_state(input int target);
    int guard;
    guard = 0;
    while (state != target) begin
      @(negedge clk);
      if (++guard > 20000) $fatal(1, "FAIL: state %0d never reached", target);
    end
    @(posedge clk);
    #1;
  endtask

  task automatic wait_boundaries(input int count);
    int seen;
    seen = 0;
    while (seen < count) begin
      @(negedge clk);
      if (frame_end) seen++;
    end
    @(posedge clk);
    #1;
  endtask

  // soft reset with a given MODE, then wait for the end of the flush
  task automatic restart(input bit [1:0] mode);
    wr(A_CTRL, {28'd0, mode, 2'b01});
    wr(A_CTRL, {28'd0, mode, 2'b00});
    wait_run();
  endtask

  // ===========================================================================
  // Register table from the interface datasheet
  // ===========================================================================
  // LAG reads the lag in use and requests a placement on a write
  typedef enum int {
    RO,
    RW,
    W1C,
    LAG
  } access_e;

  typedef struct {
    bit [11:0]       offset;
    access_e access;
    bit [31:0]       reset;
    bit [31:0]       mask;
    bit              live;
  } reg_desc_t;

  reg_desc_t regs[$];

  function automatic void add(input bit [11:0] offset, input access_e access,
                              input bit [31:0] reset, input bit [31:0] mask, input bit live = 0);
    reg_desc_t d;
    d.offset = offset;
    d.access = access;
    d.reset  = reset;
    d.mask   = mask;
    d.live   = live;
    regs.push_back(d);
  endfunction

  function automatic void build_table();
    add(A_ID, RO, 32'h4150_0100, '1);
    add(A_CTRL, RW, 32'h0, 32'h0000_001F);
    add(A_STATE, RO, 32'h0, 32'h000F_1137, 1);
    add(A_CMD, RW, 32'h0, 32'h8000_0007);
    add(A_SCHED_CTRL, RW, 32'h0, 32'h8000_0007);
    add(A_SCHED_SYMBOL, RW, 32'h0, '1);
    add(A_SYMBOL_COUNT, RO, 32'h0, '1, 1);
    for (int s = 0; s < 6; s++) add(A_DWELL + 12'(4 * s), RW, 32'h0, 32'h0000_FFFF);
    for (int c = 0; c < 6; c++) add(A_STEP + 12'(4 * c), RW, 32'h0000_0C08, 32'h001F_1F1F);
    add(A_GAIN_INIT, RW, 32'h0000_0800, 32'h0000_3FFF);
    add(A_AGC_CTRL, RW, 32'h0100_6008, '1);
    add(12'h068, RW, 32'h0000_000A, 32'h0000_000F);
    add(12'h06C, RW, 32'h0000_0040, 32'h0000_FFFF);
    add(12'h070, RW, 32'h0000_0040, 32'h0000_00FF);
    add(12'h074, RW, 32'h0000_0000, 32'h0000_007F);
    add(12'h078, RW, 32'h0000_0000, 32'h1F1F_1F1F);
    add(12'h07C, RW, 32'h0000_00E4, 32'h0000_00FF);
    add(A_STATUS, W1C, 32'h0, 32'h00F3_3F0F);
    for (int p = 0; p < 4; p++) add(A_CLIP_COUNT + 12'(4 * p), RO, 32'h0, 32'h0000_FFFF);
    for (int p = 0; p < 4; p++) add(A_GAIN + 12'(4 * p), RO, 32'h0, 32'h0000_3FFF, 1);
    for (int p = 0; p < 4; p++) add(A_OFFSET + 12'(4 * p), RO, 32'h0, '1, 1);
    add(A_COEF_ADDR, RW, 32'h0, 32'h0007_3FFF);
    add(12'h0D0, RW, 32'h4008_0800, 32'hFFFF_0F01);
    for (int n = 0; n < 64; n++) add(A_DFE_TAP + 12'(4 * n), RO, 32'h0, '1, 1);
    add(A_READY_CTRL, RW, 32'h0040_0000, 32'hFFFF_0001);
    add(A_READY_MSE, RW, 32'h0000_4000, 32'h000F_FFFF);
    add(A_READY_LIMIT, RW, 32'h0, 32'h0000_FFFF);
    add(A_GATE_CTRL, RW, 32'h0, 32'h0000_000F);
    add(A_GATE_MSE, RW, 32'h000F_FFFF, 32'h000F_FFFF);
    add(A_PLACER_CTRL, RW, 32'h4008_2000, 32'hFFFF_FF01);
    add(A_PLACER_THRESH, RW, 32'h0000_1000, 32'h00FF_FFFF);
    add(A_PLACER_KEEP, RW, 32'h0000_0100, 32'h0000_FFFF);
    add(A_PLACER_MISC, RW, 32'h0000_0206, 32'h0000_0F0F);
    add(A_WIN_CMD, RW, 32'h0, 32'h8000_3377);
    add(A_MON_CTRL, RW, 32'h0040_A20A, 32'hFFFF_F31F);
    add(A_MON_REF, RW, 32'h0000_2B6B, 32'h000F_FFFF);
    add(A_MON_STATUS, RO, 32'h0, 32'h0000_001F, 1);
    add(A_MON_LANES, RO, 32'h0, 32'h0000_00FF, 1);
    add(A_MON_SKEW, RO, 32'h0, 32'h1F1F_1F1F, 1);
    for (int p = 0; p < 4; p++) begin
      add(A_MSE + 12'(8 * p), RO, 32'h0, 32'h000F_FFFF, 1);
      add(A_MARGIN + 12'(8 * p), RO, 32'h0, '1, 1);
    end
    add(A_FEXT_CTRL, RW, 32'h0000_0100, 32'h0000_FFFF);
    add(A_TIM_CTRL, RW, 32'h000A_02F0, 32'h001F_1FF7);
    for (int p = 0; p < 4; p++) begin
      for (int w = 0; w < 5; w++) add(a_win_lag(p, w), LAG, 32'h0, 32'h0000_03FF, 1);
      // the mask covers LOCK, the other fields follow the window pair
      add(a_win_ctrl(p), RW, 32'h0, 32'h0000_001F, 1);
      add(a_win_status(p), W1C, 32'h0, 32'hFFFF_0003);
      for (int i = 0; i < 4; i++) add(a_placer_bin(p, i), RO, 32'h0, '1, 1);
    end
  endfunction

  function automatic bit [11:0] a_win_lag(input int p, input int w);
    return A_WIN_BASE + 12'(64 * p + 4 * w);
  endfunction

  function automatic bit [11:0] a_win_ctrl(input int p);
    return A_WIN_BASE + 12'(64 * p + 20);
  endfunction

  function automatic bit [11:0] a_win_status(input int p);
    return A_WIN_BASE + 12'(64 * p + 24);
  endfunction

  function automatic bit [11:0] a_placer_bin(input int p, input int i);
    return A_WIN_BASE + 12'(64 * p + 32 + 4 * i);
  endfunction

  // read value of the fields a window register takes from the window pair
  function automatic bit [31:0] win_live_word(input bit [11:0] offset);
    int p;
    int r;
    p = (offset - A_WIN_BASE) / 64;
    r = ((offset - A_WIN_BASE) % 64) / 4;
    if (r < 5) return 32'(win_lag[p][r]);
    if (r == 5)
      return (32'(win_victim[p]) << 28) | (32'(win_move_busy[p]) << 24) |
          (32'(win_settling[p]) << 16) | (32'(win_shadow[p]) << 8);
    if (r >= 8 && r < 12) return (32'(placer_energy[p][r-8]) << 8) | 32'(placer_bin[p][r-8]);
    return 32'h0;
  endfunction

  function automatic bit [31:0] strobe_mask(input bit [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // ===========================================================================
  // Directed tests
  // ===========================================================================
  task automatic test_reset_values();
    bit [31:0] data;
    bit        err;
    // first cycle after the hard reset
    hard_reset();
    apb(0, A_ID, 0, 0, data, err, 1);
    if (err || data != 32'h4150_0100) fail($sformatf("ID in first cycle = 0x%08h", data));
    hard_reset();
    apb(1, A_DWELL + 12'd8, 32'h0000_1234, 4'hF, data, err, 1);
    if (err) fail("write in first cycle after reset failed");
    rd_expect(A_DWELL + 12'd8, 32'h0000_1234);
    hard_reset();
    apb(0, A_COEF_DATA, 0, 0, data, err, 1);
    if (!err) fail("COEF_DATA right after reset did not fail");

    hard_reset();
    live_random = 0;
    idle(2);
    foreach (regs[i]) begin
      bit [31:0] exp;
      int        n;
      exp = regs[i].reset;
      if (regs[i].offset >= A_GAIN && regs[i].offset < A_GAIN + 12'h10) begin
        exp = 32'(gain[(regs[i].offset-A_GAIN)/4]);
      end else if (regs[i].offset >= A_OFFSET && regs[i].offset < A_OFFSET + 12'h10) begin
        exp = 32'(signed'(offset[(regs[i].offset-A_OFFSET)/4]));
      end else if (regs[i].offset >= A_DFE_TAP && regs[i].offset < A_PLACER_CTRL) begin
        n   = (regs[i].offset - A_DFE_TAP) / 4;
        exp = 32'(signed'(dfe_taps[n/16][n%16]));
      end else if (regs[i].offset == A_TIM_CTRL) begin
        exp = regs[i].reset;
      end else if ((regs[i].offset >= A_MON_STATUS && regs[i].offset <= A_MON_SKEW) ||
                   regs[i].offset >= A_MSE) begin
        exp = mon_live_word(regs[i].offset);
      end else if (regs[i].offset >= A_WIN_BASE) begin
        exp = regs[i].reset | win_live_word(regs[i].offset);
      end
      if (regs[i].offset == A_STATE) exp[19:16] = ref_lock;
      // FLUSH is checked against the model only
      rd_expect(regs[i].offset, exp, (regs[i].offset == A_STATE) ? 32'hFFFF_FEFF : '1);
    end
    live_random = 1;
  endtask

  task automatic test_access_types();
    bit [31:0] shadow[int];
    bit [31:0] data;
    bit [31:0] value;
    bit [3:0] strb;
    bit err;
    bit [11:0] unmapped[27] = '{
        12'h01C,
        12'h038,
        12'h03C,
        12'h058,
        12'h05C,
        12'h094,
        12'h098,
        12'h09C,
        12'h0C8,
        12'h0FC,
        12'h218,
        12'h23C,
        12'h25C,
        12'h270,
        12'h27C,
        12'h29C,
        12'h2B0,
        12'h2F4,
        12'h33C,
        12'h360,
        12'h7F0,
        12'hFFC,
        12'h005,
        12'h102,
        12'h083,
        12'h202,
        12'h2A1
    };

    // keep the sequencer held so that GO and ARMED stay as written
    wr(A_CTRL, 32'h1);
    foreach (regs[i]) if (regs[i].access == RW) shadow[regs[i].offset] = 32'h0;
    shadow[A_CTRL] = 32'h1;
    foreach (regs[i]) begin
      if (regs[i].access != RW || regs[i].offset == A_CTRL) continue;
      shadow[regs[i].offset] = regs[i].reset;
    end

    repeat (6) begin
      foreach (regs[i]) begin
        if (regs[i].access != RW) continue;
        value = $urandom;
        strb  = ($urandom % 2) ? 4'hF : 4'($urandom);
        if (regs[i].offset == A_CTRL) value[0] = 1'b1;
        if (regs[i].offset == A_CTRL) strb[0] = 1'b1;
        wr(regs[i].offset, value, strb);
        shadow[regs[i].offset] = (shadow[regs[i].offset] & ~strobe_mask(strb)) |
            (value & strobe_mask(strb));
        rd_expect(regs[i].offset, shadow[regs[i].offset] & regs[i].mask,
                  regs[i].live ? regs[i].mask : '1);
      end
    end

    // read-only registers refuse writes
    foreach (regs[i]) begin
      if (regs[i].access != RO ||
          ($urandom % 4 != 0 && regs[i].offset >= A_DFE_TAP && regs[i].offset < A_PLACER_CTRL))
        continue;
      wr(regs[i].offset, $urandom, 4'hF, 1);
    end
    rd_expect(A_ID, 32'h4150_0100);

    // unmapped and misaligned offsets
    foreach (unmapped[i]) begin
      wr(unmapped[i], $urandom, 4'hF, 1);
      rd(unmapped[i], data, err);
      if (!err) fail($sformatf("read of unmapped 0x%03h did not fail", unmapped[i]));
    end
    repeat (40) begin
      bit [11:0] addr;
      addr = A_WIN_END + 12'($urandom % (13'h1000 - A_WIN_END));
      wr(addr, $urandom, 4'($urandom), 1);
    end

    // nothing moved
    foreach (regs[i]) begin
      if (regs[i].access == RW)
        rd_expect(regs[i].offset, shadow[regs[i].offset] & regs[i].mask,
                  regs[i].live ? regs[i].mask : '1);
    end
    if (win_manual_req != '0) fail("a placement was requested without a WIN_LAG write");
    wr(A_CTRL, 32'h0);
    foreach (regs[i]) begin
      if (regs[i].access == RW && regs[i].offset != A_CTRL) wr(regs[i].offset, regs[i].reset);
    end
  endtask

  task automatic test_status();
    bit [31:0] data;
    bit        err;
    event_rate = 0;
    wr(A_CTRL, 32'h0);
    wr(A_STATUS, '1);
    rd_expect(A_STATUS, 32'h0);

    // one pulse on pairs 1, 3 and classes 0, 5
    @(posedge clk);
    #1;
    clip_dir = 4'b1010;
    sat_dir  = 6'b100001;
    @(posedge clk);
    #1;
    clip_dir = '0;
    sat_dir  = '0;
    rd_expect(A_STATUS, 32'h0000_210A);
    wr(A_STATUS, 32'h0000_0002, 4'b0001);
    rd_expect(A_STATUS, 32'h0000_2108);
    wr(A_STATUS, '1, 4'b0010);
    rd_expect(A_STATUS, 32'h0000_0008);

    // hardware set and W1C clear in one cycle
    hook_clip = 4'b0101;
    hook_sat  = 6'b000010;
    wr(A_STATUS, '1);
    rd_expect(A_STATUS, 32'h0000_0205);
    for (int p = 0; p < 4; p++) rd_expect(A_CLIP_COUNT + 12'(4 * p), 32'd1);

    // pulses counted once each, then saturation at 16 bits
    repeat (5) begin
      @(posedge clk);
      #1;
      clip_dir = 4'b0001;
      @(posedge clk);
      #1;
      clip_dir = '0;
    end
    @(posedge clk);
    #1;
    clip_dir = 4'b0100;
    repeat (65540) @(posedge clk);
    #1;
    clip_dir = '0;
    rd_expect(A_CLIP_COUNT, 32'd6);
    rd_expect(A_CLIP_COUNT + 12'd4, 32'd1);
    rd_expect(A_CLIP_COUNT + 12'd8, 32'h0000_FFFF);

    // the soft reset clears counters and status, and keeps configuration
    wr(A_GAIN_INIT, 32'h0000_1357);
    wr(A_CTRL, 32'h1);
    rd_expect(A_STATUS, 32'h0);
    rd_expect(A_CLIP_COUNT + 12'd8, 32'h0);
    rd_expect(A_GAIN_INIT, 32'h0000_1357);
    wr(A_CTRL, 32'h0);

    // first cycle after the soft reset ends, then during the flush
    wr(A_CTRL, 32'h1);
    wr(A_CTRL, 32'h0);
    apb(0, A_COEF_DATA, 0, 0, data, err, 1);
    if (!err) fail("COEF_DATA in first cycle after soft reset did not fail");
    apb(0, A_STATUS, 0, 0, data, err, 1);
    if (err || data != 0) fail("STATUS read after soft reset");
    wr(A_GAIN_INIT, 32'h0000_0800);
  endtask

  task automatic coef_access(input bit write, input bit [31:0] value, input int wait_cycles,
                             input bit expect_err, output bit [31:0] rdata, input bit now = 0);
    bit err;
    int requests;
    requests   = stand_requests;
    stand_wait = wait_cycles;
    apb(write, A_COEF_DATA, value, 4'hF, rdata, err, now);
    if (err != expect_err) fail($sformatf("COEF_DATA PSLVERR %0d expected %0d", err, expect_err));
    if (wait_cycles >= 0 && stand_requests != requests + 1) fail("COEF_DATA made no request");
    if (wait_cycles >= 0 && last_waits != wait_cycles)
      fail($sformatf("COEF_DATA took %0d wait states, expected %0d", last_waits, wait_cycles));
    stand_wait = -1;
  endtask

  task automatic test_coef();
    bit [31:0] data;
    bit [31:0] values[8] = '{
        32'h0001_2345,
        32'hFFFF_FFFB,
        32'h7FFF_FFFF,
        32'h8000_0000,
        32'hFFF7_FFFF,
        32'h0008_0000,
        32'h0007_FFFF,
        32'hFFF8_0000
    };
    bit [31:0] expect_values[8] = '{
        32'h0001_2345,
        32'hFFFF_FFFB,
        32'h0007_FFFF,
        32'hFFF8_0000,
        32'hFFF8_0000,
        32'h0007_FFFF,
        32'h0007_FFFF,
        32'hFFF8_0000
    };
    int requests;

    restart(2'd0);
    wr(A_COEF_ADDR, {13'd0, 3'd0, 2'd0, 2'd1, 2'd0, 10'd5});
    foreach (values[i]) begin
      coef_access(1, values[i], i % 8, 0, data);
      coef_access(0, 0, (i + 3) % 8, 0, data);
      if (data != expect_values[i])
        fail($sformatf("COEF_DATA read 0x%08h expected 0x%08h", data, expect_values[i]));
    end

    // NEXT class goes through, taps outside the stand-in fail
    wr(A_COEF_ADDR, {13'd0, 3'd1, 2'd0, 2'd3, 2'd2, 10'd17});
    coef_access(1, 32'hFFFF_F000, 2, 0, data);
    coef_access(0, 0, 1, 0, data);
    if (data != 32'hFFFF_F000) fail("NEXT coefficient read back");
    wr(A_COEF_ADDR, {13'd0, 3'd0, 2'd0, 2'd0, 2'd0, 10'd300});
    coef_access(0, 0, 4, 1, data);
    coef_access(1, 5, 0, 1, data);

    // the window and FEXT classes go to the engine, undefined classes fail
    // at once without a request
    wr(A_COEF_ADDR, {13'd0, 3'd4, 2'd0, 2'd3, 2'd0, 10'd87});
    coef_access(1, 32'hFFFF_F9C0, 3, 0, data);
    coef_access(0, 0, 5, 0, data);
    if (data != 32'hFFFF_F9C0) fail("window coefficient read back");
    wr(A_COEF_ADDR, {13'd0, 3'd5, 2'd0, 2'd2, 2'd1, 10'd13});
    coef_access(1, 32'h0000_0A5C, 2, 0, data);
    coef_access(0, 0, 4, 0, data);
    if (data != 32'h0000_0A5C) fail("FEXT coefficient read back");
    for (int c = 6; c < 8; c++) begin
      wr(A_COEF_ADDR, {13'd0, 3'(c), 2'd0, 2'd0, 2'd0, 10'd1});
      requests = stand_requests;
      coef_access(0, 0, -1, 1, data);
      if (stand_requests != requests || last_waits != 0) fail("class 6 or 7 made a request");
    end

    // refused while SOFT_RST is set, also in the cycle right after it is
    // written, while the datapath still runs
    wr(A_COEF_ADDR, {13'd0, 3'd2, 2'd0, 2'd2, 2'd0, 10'd4});
    wr(A_CTRL, 32'h1);
    requests = stand_requests;
    coef_access(1, 32'h55, -1, 1, data, 1);
    coef_access(0, 0, -1, 1, data);
    if (stand_requests != requests || last_waits != 0) fail("access made a request in reset");
    wr(A_CTRL, 32'h0);
    wait_run();
    coef_access(1, 32'h333, 3, 0, data);

    // the datapath stops while an access waits
    requests = stand_aborts;
    fork
      begin
        bit err;
        stand_wait = 12;
        apb(1, A_COEF_DATA, 32'h777, 4'hF, data, err);
        if (!err || last_waits > 4) fail("access not ended when the datapath stopped");
      end
      begin
        repeat (5) @(posedge clk);
        #1;
        run_force = 1;
        run_value = 0;
        repeat (3) @(posedge clk);
        #1;
        run_force = 0;
        cov_run_drop++;
      end
    join
    idle(2);
    if (stand_aborts != requests + 1) fail("stand-in did not see the aborted access");
    coef_access(0, 0, 2, 0, data);
    if (data != 32'h333) fail($sformatf("aborted write took effect, read 0x%08h", data));
    stand_wait = -1;
  endtask

  // strobe spacing, flush length, phase and symbol count in one mode
  task automatic check_cadence(input bit [1:0] mode);
    int           period;
    int           gap;
    int           cycles;
    int           enabled;
    int           guard;
    longint       e_index;
    bit     [1:0] active;
    active = (mode == 2'd3) ? 2'd2 : mode;
    period = 1 << active;

    wr(A_CTRL, {28'd0, mode, 2'b00});
    guard = 0;
    while (mode_active != active) begin
      @(negedge clk);
      if (++guard > 200) fail("mode did not change in silent");
    end

    gap = 0;
    for (int n = 0; n < 40;) begin
      @(negedge clk);
      gap++;
      if (en) begin
        if (n > 0 && gap != period) fail($sformatf("mode %0d strobe gap %0d", mode, gap));
        gap = 0;
        n++;
      end
    end

    // flush after a soft reset
    @(posedge clk);
    #1;
    wr(A_CTRL, {28'd0, mode, 2'b01});
    wr(A_CTRL, {28'd0, mode, 2'b00});
    while (!dp_rst_n) @(negedge clk);
    if (!flush || phi != 0) fail("flush did not start at phase 0");
    cycles  = 0;
    enabled = 0;
    while (flush) begin
      cycles++;
      if (en) enabled++;
      if (en && phi != 3'(enabled - 1)) fail("phase in flush");
      @(negedge clk);
    end
    if (enabled != FLUSH_CYCLES) fail($sformatf("flush of %0d enabled cycles", enabled));
    if (cycles < 127 * period + 1 || cycles > 128 * period)
      fail($sformatf("flush of %0d cycles at mode %0d", cycles, mode));
    if (!run || phi != 0 || symbol_count != 0) fail("run start");

    e_index = 0;
    while (e_index < 100) begin
      if (en) begin
        if (phi != 3'(e_index % 8)) fail("phase");
        if (frame_end != (phi == 7)) fail("frame end");
        if (symbol_count != 32'(2 * e_index)) fail("symbol count");
        e_index++;
      end else if (frame_end) begin
        fail("frame end without enable");
      end
      @(negedge clk);
    end
    @(posedge clk);
    #1;
  endtask

  task automatic test_cadence();
    check_cadence(2'd1);
    check_cadence(2'd2);
    check_cadence(2'd3);
    check_cadence(2'd0);

    // a mode request outside silent waits for silent
    wr(A_CMD, GO | 32'd1);
    wait_state(1);
    wr(A_CTRL, {28'd0, 2'd1, 2'b00});
    wait_boundaries(6);
    if (mode_active != 2'd0) fail("mode changed outside silent");
    wr(A_CMD, GO | 32'd0);
    wait_state(0);
    wait_boundaries(1);
    if (mode_active != 2'd1) fail("mode not taken in silent");
    wr(A_CTRL, 32'h0);
    wait_boundaries(2);
  endtask

  // state at each frame boundary against the dwell table
  task automatic test_dwell();
    int dwell_frames[6] = '{2, 3, 1, 4, 2, 5};
    int expected[$];
    int agc_cycles;
    wr(A_CTRL, 32'h1);
    for (int s = 0; s < 6; s++) wr(A_DWELL + 12'(4 * s), 32'(dwell_frames[s]));
    wr(A_AGC_CTRL, {16'd2, 16'd8});
    wr(A_CTRL, 32'h0);
    wait_run();
    for (int s = 0; s < 5; s++) repeat (dwell_frames[s]) expected.push_back(s);
    repeat (12) expected.push_back(5);
    agc_cycles = 0;
    foreach (expected[i]) begin
      do begin
        @(negedge clk);
        if (agc_active) begin
          agc_cycles++;
          if (state != ST_EQUALIZER) fail("AGC outside the equalizer state");
        end
      end while (!frame_end);
      if (state != expected[i])
        fail($sformatf("boundary %0d in state %0d expected %0d", i, state, expected[i]));
    end
    if (agc_cycles != 2 * 8 * 1) fail($sformatf("AGC window of %0d cycles", agc_cycles));

    // AGC_DWELL past the dwell of the state, and zero
    wr(A_DWELL + 12'd12, 32'd3);
    wr(A_AGC_CTRL, {16'd5, 16'd8});
    wr(A_CMD, GO | 32'd3);
    wait_state(3);
    agc_cycles = 0;
    while (state == ST_EQUALIZER) begin
      if (agc_active) agc_cycles++;
      @(negedge clk);
    end
    if (agc_cycles < 3 * 8 - 2 || agc_cycles > 3 * 8) fail("AGC window longer than the state");
    wr(A_DWELL + 12'd12, 32'd0);
    wr(A_AGC_CTRL, {16'd0, 16'd8});
    wr(A_CMD, GO | 32'd3);
    wait_state(3);
    repeat (60) begin
      @(negedge clk);
      if (agc_active) fail("AGC active with AGC_DWELL zero");
    end
    wr(A_AGC_CTRL, {16'd256, 16'd8});
    for (int s = 0; s < 6; s++) wr(A_DWELL + 12'(4 * s), 32'd0);
  endtask

  // AGC frames of the equalizer state entered by a command, one bit a frame
  task automatic agc_frames(output bit [15:0] active);
    active = '0;
    wr(A_CMD, GO | 32'd3);
    do @(negedge clk); while (!cmd_taken);
    for (int f = 0; f < 16; f++) begin
      do begin
        @(negedge clk);
        if (agc_active) active[f] = 1'b1;
      end while (!frame_end);
    end
    @(posedge clk);
    #1;
  endtask

  task automatic expect_agc_frames(input bit [15:0] expected, input string what);
    bit [15:0] active;
    agc_frames(active);
    if (active != expected)
      fail($sformatf("AGC frames %016b expected %016b, %s", active, expected, what));
  endtask

  // second AGC window from frame RESTART, on a slave with its loop enabled
  task automatic test_agc_restart();
    wr(A_DWELL + 12'd12, 32'd0);
    wr(A_TIM_CTRL, 32'h000A_02F1);
    wr(A_AGC_CTRL, {16'd2, 11'd4, 5'd8});
    expect_agc_frames(16'h0033, "slave");
    wr(A_CTRL, 32'h10);
    expect_agc_frames(16'h0003, "master");
    wr(A_CTRL, 32'h0);
    wr(A_TIM_CTRL, 32'h000A_02F0);
    expect_agc_frames(16'h0003, "loop disabled");
    wr(A_TIM_CTRL, 32'h000A_02F1);
    wr(A_AGC_CTRL, {16'd2, 11'd0, 5'd8});
    expect_agc_frames(16'h0003, "RESTART zero");
    wr(A_AGC_CTRL, {16'd3, 11'd1, 5'd8});
    expect_agc_frames(16'h000F, "overlapping windows");
    wr(A_AGC_CTRL, {16'd3, 11'd9, 5'd8});
    expect_agc_frames(16'h0E07, "RESTART 9");
    wr(A_AGC_CTRL, {16'd0, 11'd5, 5'd8});
    expect_agc_frames(16'h0000, "AGC_DWELL zero");
    wr(A_TIM_CTRL, 32'h000A_02F0);
    wr(A_AGC_CTRL, 32'h0100_6008);
  endtask

  // AGC frames of the equalizer state with code steps at phase step_phase of
  // the frames set in steps, from an entry by command or from the next boundary
  task automatic agc_step_frames(input bit [15:0] steps, input bit enter, output bit [15:0] active);
    active       = '0;
    step_plan    = steps;
    step_planned = 1;
    if (enter) begin
      wr(A_CMD, GO | 32'd3);
      do @(negedge clk); while (!cmd_taken);
    end else begin
      do @(negedge clk); while (!frame_end);
    end
    for (int f = 0; f < 16; f++) begin
      plan_frame = f;
      do begin
        @(negedge clk);
        if (agc_active) active[f] = 1'b1;
      end while (!frame_end);
    end
    plan_frame   = -1;
    step_planned = 0;
    @(posedge clk);
    #1;
  endtask

  task automatic expect_step_frames(input bit [15:0] steps, input bit [15:0] expected,
                                    input string what, input bit enter = 1);
    bit [15:0] active;
    agc_step_frames(steps, enter, active);
    if (active != expected)
      fail($sformatf("AGC frames %016b expected %016b, %s", active, expected, what));
  endtask

  // The master's window counts from the last code step. A step in the
  // boundary cycle clears the count over the rise of that boundary.
  task automatic test_agc_master();
    wr(A_DWELL + 12'd12, 32'd0);
    wr(A_TIM_CTRL, 32'h000A_02F1);
    wr(A_AGC_CTRL, {16'd3, 11'd9, 5'd8});
    wr(A_CTRL, 32'h10);
    step_phase = 4;
    expect_step_frames(16'h0000, 16'h0007, "master without steps");
    expect_step_frames(16'h0042, 16'h01CF, "master, steps in frames 1 and 6");
    expect_step_frames(16'h0004, 16'h001F, "master, step in frame 2");
    wr(A_AGC_CTRL, {16'd0, 11'd9, 5'd8});
    expect_step_frames(16'h0042, 16'h0000, "master, AGC_DWELL zero");
    wr(A_AGC_CTRL, {16'd3, 11'd9, 5'd8});
    step_phase = 7;
    expect_step_frames(16'h0004, 16'h003F, "master, step in the boundary cycle of frame 2");
    wr(A_CTRL, 32'h0);
    step_phase = 4;
    expect_step_frames(16'h0042, 16'h0E07, "slave, steps in frames 1 and 6");

    // the step count past the saturation of the state's frame count
    wr(A_CTRL, 32'h10);
    wr(A_AGC_CTRL, {16'd2, 11'd0, 5'd8});
    wr(A_CMD, GO | 32'd3);
    wait_state(3);
    while (model.frames < 65535) @(negedge clk);
    expect_step_frames(16'h0102, 16'h0306, "master, steps in frames 1 and 8 of a saturated count", 0);
    wr(A_AGC_CTRL, {16'hFFFF, 11'd0, 5'd8});
    wait_boundaries(2);

    // fine updates against F, CTRL.MASTER and AGC_DWELL written in the state
    wr(A_CMD, GO | 32'd3);
    wait_state(3);
    for (int i = 0; i < 40; i++) begin
      if (i == 20) wr(A_CTRL, 32'h0);
      if (i == 30) wr(A_CTRL, 32'h10);
      wr(A_AGC_CTRL, {16'((i % 8 == 0) ? 0 : $urandom % 24), 11'd0, 5'd8});
      wait_boundaries(1);
    end
    wr(A_CTRL, 32'h0);
    wr(A_TIM_CTRL, 32'h000A_02F0);
    wr(A_AGC_CTRL, 32'h0100_6008);
  endtask

  // readiness count, the dwell wait and the timeout, against the model and
  // the rules of the state table
  task automatic test_readiness();
    live_random  = 0;
    mse_load_all = 0;
    mon_mse      = {4{20'd1000}};
    wr(A_DWELL + 12'd12, 32'd2);
    wr(A_READY_MSE, 32'd1000);
    wr(A_READY_CTRL, {16'd3, 16'd1});
    wr(A_CMD, GO | 32'd3);
    wait_state(3);

    // R waits for an MSEp load of every pair in the state
    wait_boundaries(8);
    if (state != ST_EQUALIZER) fail("equalizer state left before every MSEp was loaded");
    mse_load_all = 1;
    wait_state(4);
    mon_mse = {4{20'd1001}};
    wr(A_READY_LIMIT, 32'd6);
    wr(A_CMD, GO | 32'd3);
    wait_state(3);

    // above the level: the dwell waits and the limit sets the timeout
    wait_boundaries(8);
    if (state != ST_EQUALIZER) fail("equalizer state left by its dwell while not ready");
    rd_expect(A_STATE, 32'h0000_0003, 32'h0000_1007);
    rd_expect(A_STATUS, 32'h0002_0000, 32'h0002_0000);
    wr(A_STATUS, 32'h0002_0000);
    rd_expect(A_STATUS, 32'h0, 32'h0002_0000);

    // one pair at the level is not enough, all four make the link ready
    mon_mse[2] = 20'd1000;
    wait_boundaries(5);
    if (state != ST_EQUALIZER) fail("equalizer state left with one pair above the level");
    mon_mse = {4{20'd1000}};
    wait_state(4);
    rd_expect(A_STATE, 32'h0000_0004, 32'h0000_1007);
    wait_boundaries(3);
    rd_expect(A_STATE, 32'h0000_1004, 32'h0000_1007);
    mon_mse[1] = 20'd4000;
    wait_boundaries(1);
    rd_expect(A_STATE, 32'h0000_0004, 32'h0000_1007);
    rd_expect(A_STATUS, 32'h0, 32'h0002_0000);

    // a command leaves a state that is not ready
    wr(A_CMD, GO | 32'd3);
    wait_state(3);
    wr(A_CMD, GO | 32'd4);
    wait_state(4);

    // without ENABLE the dwell moves, and a limit at the same boundary still sets
    wr(A_READY_CTRL, {16'd3, 16'd0});
    wr(A_READY_LIMIT, 32'd2);
    wr(A_CMD, GO | 32'd3);
    wait_state(3);
    wait_state(4);
    rd_expect(A_STATUS, 32'h0002_0000, 32'h0002_0000);

    // the soft reset clears the timeout
    wr(A_CTRL, 32'h1);
    rd_expect(A_STATUS, 32'h0, 32'h0002_0000);
    wr(A_CTRL, 32'h0);
    wait_run();

    // FRAMES of 0 reads ready from the entry on
    wr(A_READY_CTRL, {16'd0, 16'd1});
    wr(A_CMD, GO | 32'd3);
    wait_state(3);
    rd_expect(A_STATE, 32'h0000_1003, 32'h0000_1007);
    wait_state(4);

    wr(A_DWELL + 12'd12, 32'd0);
    wr(A_READY_CTRL, 32'h0040_0000);
    wr(A_READY_MSE, 32'h0000_4000);
    wr(A_READY_LIMIT, 32'd0);
    wr(A_CMD, GO | 32'd0);
    wait_state(0);
    mse_load_all = 0;
    live_random  = 1;
  endtask

  task automatic test_commands();
    bit [31:0] data;
    bit        err;
    bit [31:0] target_symbol;
    bit [31:0] previous;
    int        guard;

    // command
    wr(A_CMD, GO | 32'd2);
    wait_boundaries(1);
    if (state != ST_XTALK) fail("command not taken at the next boundary");
    rd_expect(A_CMD, 32'd2);

    // schedule
    target_symbol = symbol_count + 32'd301;
    wr(A_SCHED_SYMBOL, target_symbol);
    wr(A_SCHED_CTRL, GO | 32'd4);
    previous = 0;
    guard    = 0;
    forever begin
      @(negedge clk);
      if (++guard > 5000) begin
        fail("schedule never taken");
        break;
      end
      if (frame_end) begin
        if (sched_taken) begin
          if (symbol_count < target_symbol || previous >= target_symbol)
            fail("schedule taken at the wrong boundary");
          break;
        end
        previous = symbol_count;
      end
    end
    @(negedge clk);
    if (state != ST_DFE_EXPORT) fail("schedule target not entered");
    rd_expect(A_SCHED_CTRL, 32'd4);

    // command, schedule and dwell due at one boundary
    wr(A_CTRL, 32'h1);
    wr(A_DWELL, 32'd1);
    wr(A_DWELL + 12'd12, 32'd1);
    wr(A_DWELL + 12'd16, 32'd1);
    wr(A_SCHED_SYMBOL, 32'd0);
    wr(A_SCHED_CTRL, GO | 32'd4);
    wr(A_CMD, GO | 32'd3);
    wr(A_CTRL, 32'h0);
    wait_run();
    wait_boundaries(1);
    if (state != ST_EQUALIZER) fail("command did not win");
    rd_expect(A_SCHED_CTRL, GO | 32'd4);
    wait_boundaries(1);
    if (state != ST_DFE_EXPORT) fail("schedule did not win over dwell");
    rd_expect(A_SCHED_CTRL, 32'd4);
    wait_boundaries(1);
    if (state != ST_DATA) fail("dwell expiry");
    for (int s = 0; s < 6; s++) wr(A_DWELL + 12'(4 * s), 32'd0);

    // target 7 is refused, target 6 with every bank empty returns to silent
    wr(A_STATUS, '1);
    wr(A_CMD, GO | 32'd7);
    wait_boundaries(2);
    if (state != ST_DATA) fail("target 7 changed the state");
    rd_expect(A_CMD, 32'd7);
    rd_expect(A_STATUS, 32'h0001_0000, 32'h0001_0000);
    wr(A_STATUS, 32'h0001_0000);
    rd_expect(A_STATUS, 32'h0, 32'h0001_0000);
    apb(0, A_STATE, 0, 0, data, err);
    if (err || data[2:0] != 3'd5) fail("STATE register");
    wr(A_SCHED_CTRL, GO | 32'd6);
    wait_boundaries(2);
    if (state != ST_SILENT) fail("target 6 with an empty bank did not return to silent");
    rd_expect(A_SCHED_CTRL, 32'd6);
    rd_expect(A_STATUS, 32'h0, 32'h0001_0000);
    rd_expect(A_STORE_STATUS, 32'h0000_0100, 32'h0000_0100);
    wr(A_STORE_STATUS, 32'h0000_0100);
    rd_expect(A_STORE_STATUS, 32'h0, 32'h0000_0100);
  endtask

  // ===========================================================================
  // Window and placer registers
  // ===========================================================================
  // one cycle of directed window pair pulses
  task automatic win_pulse(input bit [3:0][4:0] taken, input bit [3:0] cmd_taken,
                           input bit [3:0] cmd_err, input bit [3:0] done, input bit [3:0] cancel,
                           input int cycles = 1);
    @(posedge clk);
    #1;
    manual_taken_dir = taken;
    cmd_taken_dir    = cmd_taken;
    cmd_err_dir      = cmd_err;
    move_done_dir    = done;
    move_cancel_dir  = cancel;
    repeat (cycles) @(posedge clk);
    #1;
    manual_taken_dir = '0;
    cmd_taken_dir    = '0;
    cmd_err_dir      = '0;
    move_done_dir    = '0;
    move_cancel_dir  = '0;
  endtask

  function automatic bit [3:0][4:0] one_engine(input int p, input int w);
    bit [3:0][4:0] v;
    v       = '0;
    v[p][w] = 1'b1;
    return v;
  endfunction

  function automatic void expect_manual(input int p, input int w, input bit req,
                                        input int lag = -1);
    if (win_manual_req[p][w] != req)
      fail($sformatf("manual request of pair %0d engine %0d is %0d", p, w, win_manual_req[p][w]));
    if (req && lag >= 0 && win_manual_lag[p][w] != 10'(lag))
      fail($sformatf(
           "manual lag of pair %0d engine %0d is %0d, expected %0d", p, w, win_manual_lag[p][w], lag
           ));
  endfunction

  function automatic void expect_cmd(input bit go, input int pair, input int op, input int src,
                                     input int dst);
    if (win_cmd_req != go) fail($sformatf("window command request is %0d", win_cmd_req));
    if (go && (win_cmd_pair != 2'(pair) || int'(win_cmd_op) != op || win_cmd_src != 3'(src) ||
               win_cmd_dst != 3'(dst)))
      fail($sformatf(
           "window command presented as pair %0d op %0d src %0d dst %0d",
           win_cmd_pair,
           win_cmd_op,
           win_cmd_src,
           win_cmd_dst
           ));
  endfunction

  function automatic bit [31:0] win_cmd_word(input bit go, input int pair, input int op,
                                             input int src, input int dst);
    return {go, 17'd0, 2'(op), 2'd0, 2'(pair), 1'b0, 3'(src), 1'b0, 3'(dst)};
  endfunction

  // ===========================================================================
  // Link monitor registers
  // ===========================================================================
  // TIM_STEP reads the pending request until it is taken, and a write with
  // both or neither of UP and DOWN withdraws it
  task automatic expect_step(input bit up, input bit down);
    rd_expect(A_TIM_STEP, {30'd0, down, up}, 32'h3);
    if (tim_step_up !== up || tim_step_down !== down)
      fail($sformatf("TIM_STEP request up %b down %b, expected %b %b", tim_step_up, tim_step_down,
                     up, down));
  endtask

  // The register model holds no TIM register, so the per-cycle comparison is
  // off while this test checks TIM_STEP by itself.
  task automatic test_timing_step();
    idle(2);
    check_en = 0;
    expect_step(0, 0);
    wr(A_TIM_STEP, 32'h1);
    expect_step(1, 0);
    wr(A_TIM_STEP, 32'h0);
    expect_step(0, 0);
    wr(A_TIM_STEP, 32'h2);
    expect_step(0, 1);
    wr(A_TIM_STEP, 32'h3);
    expect_step(0, 0);
    wr(A_TIM_STEP, 32'h2);
    expect_step(0, 1);
    wr(A_TIM_STEP, 32'h0);
    expect_step(0, 0);
    wr(A_TIM_STEP, 32'h1);
    @(posedge clk);
    #1;
    tim_step_taken = 1;
    @(posedge clk);
    #1;
    tim_step_taken = 0;
    expect_step(0, 0);
    idle(4);
    check_en = 1;
  endtask

  task automatic test_monitor();
    int restarts;
    live_random = 0;
    event_rate  = 0;
    wr(A_CTRL, 32'h0);

    // results read as the monitor presents them, MARGIN sign-extended
    @(posedge clk);
    #1;
    for (int p = 0; p < 4; p++) begin
      mon_mse[p]    = 20'h8_1234 + 20'(p);
      mon_margin[p] = (p % 2) ? 12'h801 + 12'(p) : 12'h123 + 12'(p);
      mon_lanes[p]  = 2'(3 - p);
      mon_skew[p]   = 5'(16 + p);
    end
    mon_status = 5'b10110;
    for (int p = 0; p < 4; p++) begin
      rd_expect(A_MSE + 12'(8 * p), 32'h0008_1234 + 32'(p));
      rd_expect(A_MARGIN + 12'(8 * p), (p % 2) ? 32'hFFFF_F801 + 32'(p) : 32'h0000_0123 + 32'(p));
      wr(A_MSE + 12'(8 * p), '1, 4'hF, 1);
      wr(A_MARGIN + 12'(8 * p), '1, 4'hF, 1);
    end
    rd_expect(A_MON_STATUS, 32'h0000_0016);
    rd_expect(A_MON_LANES, 32'h0000_001B);
    rd_expect(A_MON_SKEW, 32'h1312_1110);
    wr(A_MON_STATUS, '1, 4'hF, 1);
    wr(A_MON_LANES, '1, 4'hF, 1);
    wr(A_MON_SKEW, '1, 4'hF, 1);

    // configuration fields
    wr(A_MON_CTRL, 32'h1234_5317);
    rd_expect(A_MON_CTRL, 32'h1234_5317 & 32'hFFFF_F31F);
    if (mon_mse_w != 5'h17 || !mon_auto || !mon_detect || mon_det_w != 4'h5 ||
        mon_det_start != 16'h1234)
      fail("MON_CTRL fields not presented as written");
    wr(A_MON_REF, 32'hFFFF_FFFF);
    rd_expect(A_MON_REF, 32'h000F_FFFF);
    if (mon_ref != 20'hF_FFFF) fail("MON_REF not presented as written");

    // a restart needs byte 1 strobed with DETECT written 1, one clock each
    restarts = mon_restarts_seen;
    wr(A_MON_CTRL, 32'h0040_A20A);
    idle(2);
    if (mon_restarts_seen != restarts + 1) fail("MON_CTRL write with DETECT made no restart");
    wr(A_MON_CTRL, 32'h0040_A20A, 4'b1101);
    wr(A_MON_CTRL, 32'h0040_A00A);
    wr(A_MON_CTRL, 32'h0040_A20A, 4'b0010);
    idle(2);
    if (mon_restarts_seen != restarts + 2) fail("restart count after writes without DETECT");
    rd_expect(A_MON_CTRL, 32'h0040_A20A);

    // an apply loads DESKEW and LANE_MAP and wins over a write in that cycle
    wr(A_DESKEW, 32'h0);
    @(posedge clk);
    #1;
    mon_apply_deskew   = '{5'd16, 5'd0, 5'd7, 5'd3};
    mon_apply_lane_map = '{2'd0, 2'd2, 2'd3, 2'd1};
    mon_apply_dir      = 1;
    @(posedge clk);
    #1;
    mon_apply_dir = 0;
    rd_expect(A_DESKEW, 32'h1000_0703);
    rd_expect(A_LANE_MAP, 32'h0000_002D);
    mon_apply_deskew   = '{5'd1, 5'd2, 5'd3, 5'd4};
    mon_apply_lane_map = '{2'd3, 2'd2, 2'd1, 2'd0};
    hook_mon_apply     = 1;
    wr(A_DESKEW, 32'h0505_0505);
    rd_expect(A_DESKEW, 32'h0102_0304);
    rd_expect(A_LANE_MAP, 32'h0000_00E4);
    hook_mon_apply = 1;
    wr(A_LANE_MAP, 32'h0000_0000);
    rd_expect(A_LANE_MAP, 32'h0000_00E4);
    wr(A_DESKEW, 32'h0);
    wr(A_LANE_MAP, 32'h0000_00E4);
    wr(A_MON_CTRL, 32'h0040_A20A);
    wr(A_MON_REF, 32'h0000_2B6B);
    live_random = 1;
  endtask

  task automatic test_windows();
    bit [31:0] data;
    bit        err;
    bit [15:0] count;
    win_auto    = 0;
    live_random = 0;
    event_rate  = 0;
    wr(A_CTRL, 32'h0);
    wait_run();

    // fields taken from the window pair and the placer
    @(posedge clk);
    #1;
    for (int p = 0; p < 4; p++) begin
      win_shadow[p]    = 3'(p + 1);
      win_victim[p]    = 3'(4 - p);
      win_settling[p]  = 5'(5'b10101 >> p);
      win_move_busy[p] = 1'(p);
      for (int w = 0; w < 5; w++) win_lag[p][w] = 10'(100 * p + 7 * w + 1);
      for (int i = 0; i < 4; i++) begin
        placer_bin[p][i]    = 6'(17 * p + 5 * i + 3);
        placer_energy[p][i] = 24'hF0_0000 | 24'(4096 * p + 77 * i);
      end
    end
    win_lag[1][2] = 10'h2F5;
    for (int p = 0; p < 4; p++) begin
      rd_expect(
          a_win_ctrl(p),
          (32'(4 - p) << 28) | (32'(p % 2) << 24) | (32'(5'b10101 >> p) << 16) | (32'(p + 1) << 8));
      for (int w = 0; w < 5; w++) begin
        rd_expect(a_win_lag(p, w), (p == 1 && w == 2) ? 32'h2F5 : 32'(100 * p + 7 * w + 1));
      end
      for (int i = 0; i < 4; i++) begin
        rd_expect(
            a_placer_bin(p, i),
            ((32'h00F0_0000 | 32'(4096 * p + 77 * i)) << 8) | (32'(17 * p + 5 * i + 3) & 32'h3F));
        wr(a_placer_bin(p, i), '1, 4'hF, 1);
      end
    end

    // LOCK is the only writable WIN_CTRL field and follows byte 0
    wr(a_win_ctrl(2), '1);
    rd_expect(a_win_ctrl(2), (32'd2 << 28) | (32'b00101 << 16) | (32'd3 << 8) | 32'h1F);
    if (win_lock[2] != 5'h1F || win_lock[0] != 5'h0) fail("LOCK not on its pair");
    wr(a_win_ctrl(2), 32'h0, 4'b1110);
    if (win_lock[2] != 5'h1F) fail("LOCK written without its byte strobe");
    wr(a_win_ctrl(2), 32'h0000_0012, 4'b0001);
    if (win_lock[2] != 5'h12) fail("LOCK write");
    wr(a_win_ctrl(2), 32'h0);

    // a write requests a placement and reads still return the lag in use
    wr(a_win_lag(1, 2), 32'd500);
    expect_manual(1, 2, 1, 500);
    rd_expect(a_win_lag(1, 2), 32'h2F5);
    wr(a_win_lag(1, 2), 32'd1023);
    expect_manual(1, 2, 1, 1000);
    wr(a_win_lag(1, 2), 32'd1001);
    expect_manual(1, 2, 1, 1000);
    wr(a_win_lag(1, 2), 32'd999);
    expect_manual(1, 2, 1, 999);
    wr(a_win_lag(1, 2), 32'd1000);
    expect_manual(1, 2, 1, 1000);
    wr(a_win_lag(1, 2), 32'hFFFF_FC00 | 32'd300);
    expect_manual(1, 2, 1, 300);
    for (int p = 0; p < 4; p++)
      for (int w = 0; w < 5; w++) if (!(p == 1 && w == 2)) expect_manual(p, w, 0);

    // bytes left out by PSTRB come from the lag in use (0x2F5)
    wr(a_win_lag(1, 2), 32'h0000_00AB, 4'b0001);
    expect_manual(1, 2, 1, 32'h2AB);
    wr(a_win_lag(1, 2), 32'h0000_0100, 4'b0010);
    expect_manual(1, 2, 1, 32'h1F5);
    wr(a_win_lag(1, 2), 32'h0000_0300, 4'b0010);
    expect_manual(1, 2, 1, 1000);
    wr(a_win_lag(1, 2), 32'h0000_0011, 4'b1100);
    expect_manual(1, 2, 1, 1000);

    // taken clears the request of that engine only
    wr(a_win_lag(3, 4), 32'd777);
    win_pulse(one_engine(1, 2), '0, '0, '0, '0);
    expect_manual(1, 2, 0);
    expect_manual(3, 4, 1, 777);
    win_pulse(one_engine(3, 4), '0, '0, '0, '0);
    expect_manual(3, 4, 0);
    wr(a_win_lag(0, 0), 32'd5, 4'b1100);
    expect_manual(0, 0, 0);

    // a write in the cycle the placement is taken stays pending
    wr(a_win_lag(2, 3), 32'd400);
    hook_manual_taken = one_engine(2, 3);
    wr(a_win_lag(2, 3), 32'd600);
    expect_manual(2, 3, 1, 600);
    hook_manual_taken = one_engine(2, 3);
    wr(a_win_lag(2, 1), 32'd20);
    expect_manual(2, 3, 0);
    expect_manual(2, 1, 1, 20);
    win_pulse(one_engine(2, 1), '0, '0, '0, '0);

    // WIN_CMD is presented as written, GO clears when the named pair takes it
    wr(A_WIN_CMD, win_cmd_word(1, 2, 1, 3, 4));
    expect_cmd(1, 2, 1, 3, 4);
    rd_expect(A_WIN_CMD, win_cmd_word(1, 2, 1, 3, 4));
    wr(A_WIN_CMD, win_cmd_word(1, 2, 3, 7, 6));
    expect_cmd(1, 2, 3, 7, 6);
    wr(A_WIN_CMD, win_cmd_word(1, 2, 0, 5, 0));
    expect_cmd(1, 2, 0, 5, 0);
    idle(20);
    expect_cmd(1, 2, 0, 5, 0);
    win_pulse('0, 4'b0100, 4'b0100, '0, '0);
    expect_cmd(0, 0, 0, 0, 0);
    rd_expect(A_WIN_CMD, win_cmd_word(0, 2, 0, 5, 0));
    for (int p = 0; p < 4; p++) rd_expect(a_win_status(p), (p == 2) ? 32'h1 : 32'h0);

    // write and take in one cycle: a new GO stands, a write without byte 3
    // does not bring the taken command back
    wr(A_WIN_CMD, win_cmd_word(1, 1, 1, 4, 2));
    hook_cmd_taken = 4'b0010;
    wr(A_WIN_CMD, win_cmd_word(1, 0, 2, 0, 3));
    expect_cmd(1, 0, 2, 0, 3);
    hook_cmd_taken = 4'b0001;
    wr(A_WIN_CMD, win_cmd_word(0, 3, 1, 1, 4), 4'b0011);
    expect_cmd(0, 0, 0, 0, 0);
    rd_expect(A_WIN_CMD, win_cmd_word(0, 3, 1, 1, 4));
    wr(A_WIN_CMD, win_cmd_word(1, 3, 1, 1, 4));
    wr(A_WIN_CMD, win_cmd_word(0, 3, 1, 1, 4), 4'b1000);
    expect_cmd(0, 0, 0, 0, 0);

    // CMD_ERR and MOVE_CANCEL are sticky, W1C with PSTRB on their own pair
    win_pulse('0, '0, '0, '0, 4'b1001);
    rd_expect(a_win_status(0), 32'h2);
    rd_expect(a_win_status(3), 32'h2);
    rd_expect(a_win_status(2), 32'h1);
    wr(a_win_status(2), '1, 4'b1110);
    rd_expect(a_win_status(2), 32'h1);
    wr(a_win_status(2), 32'h2);
    rd_expect(a_win_status(2), 32'h1);
    wr(a_win_status(2), 32'h1, 4'b0001);
    rd_expect(a_win_status(2), 32'h0);
    wr(a_win_status(3), 32'h3);
    rd_expect(a_win_status(3), 32'h0);
    rd_expect(a_win_status(0), 32'h2);

    // hardware set and W1C clear in one cycle
    hook_move_cancel = 4'b0001;
    wr(a_win_status(0), 32'h2);
    rd_expect(a_win_status(0), 32'h2);
    wr(A_WIN_CMD, win_cmd_word(1, 1, 1, 0, 4));
    hook_cmd_taken = 4'b0010;
    hook_cmd_err   = 4'b0010;
    wr(a_win_status(1), 32'h1);
    rd_expect(a_win_status(1), 32'h1);
    wr(a_win_status(0), 32'h3);
    wr(a_win_status(1), 32'h3);

    // MOVE_COUNT counts swaps per pair, ignores writes and wraps at 2^16
    win_pulse('0, '0, '0, 4'b0001, '0);
    win_pulse('0, '0, '0, 4'b1001, '0);
    win_pulse('0, '0, '0, 4'b0001, '0, 3);
    rd_expect(a_win_status(0), 32'h0005_0000);
    rd_expect(a_win_status(3), 32'h0001_0000);
    wr(a_win_status(0), '1);
    rd_expect(a_win_status(0), 32'h0005_0000);
    rd(a_win_status(2), data, err);
    count = data[31:16];
    win_pulse('0, '0, '0, 4'b0100, '0, 65536 + 3);
    rd_expect(a_win_status(2), {count + 16'd3, 16'd0});

    // the soft reset clears WIN_STATUS and keeps configuration and requests
    wr(A_PLACER_CTRL, 32'h1122_3301);
    wr(A_PLACER_THRESH, 32'h00AB_CDEF);
    wr(a_win_ctrl(1), 32'h0000_0015);
    wr(a_win_lag(2, 0), 32'd333);
    wr(A_WIN_CMD, win_cmd_word(1, 3, 2, 0, 1));
    win_pulse('0, '0, '0, 4'b0010, 4'b0100);
    wr(A_CTRL, 32'h1);
    for (int p = 0; p < 4; p++) rd_expect(a_win_status(p), 32'h0);
    win_pulse('0, '0, '0, 4'b1111, 4'b1111);
    for (int p = 0; p < 4; p++) rd_expect(a_win_status(p), 32'h0);
    rd_expect(A_PLACER_CTRL, 32'h1122_3301);
    rd_expect(A_PLACER_THRESH, 32'h00AB_CDEF);
    rd_expect(a_win_ctrl(1), 32'h0000_0015, 32'h0000_001F);
    expect_manual(2, 0, 1, 333);
    expect_cmd(1, 3, 2, 0, 1);
    wr(A_CTRL, 32'h0);
    for (int p = 0; p < 4; p++) rd_expect(a_win_status(p), 32'h0);
    expect_manual(2, 0, 1, 333);
    expect_cmd(1, 3, 2, 0, 1);

    // back to the reset configuration
    win_pulse(one_engine(2, 0), 4'b1000, '0, '0, '0);
    wr(A_PLACER_CTRL, 32'h4008_2000);
    wr(A_PLACER_THRESH, 32'h0000_1000);
    wr(a_win_ctrl(1), 32'h0);
    live_random = 1;
    win_auto    = 1;
  endtask

  // ===========================================================================
  // Random traffic against the model
  // ===========================================================================
  task automatic soak_window();
    bit [31:0] data;
    bit        err;
    int        p;
    int        pick;
    p    = $urandom % 4;
    pick = $urandom % 12;
    if (pick < 4) begin
      wr(a_win_lag(p, $urandom % 5), 1'($urandom) ? $urandom : $urandom % 1100, 4'($urandom));
    end else if (pick < 6) begin
      wr(A_WIN_CMD, $urandom, ($urandom % 4 != 0) ? 4'hF : 4'($urandom));
    end else if (pick < 8) begin
      wr(a_win_status(p), $urandom, 4'($urandom));
    end else if (pick < 9) begin
      wr(a_win_ctrl(p), $urandom, 4'($urandom));
    end else if (pick < 10) begin
      wr(A_PLACER_CTRL + 12'(4 * ($urandom % 4)), $urandom, 4'($urandom));
    end else begin
      apb(1'($urandom), 12'h200 + 12'($urandom % 12'h140), $urandom, 4'($urandom), data, err);
    end
  endtask

  task automatic soak();
    bit [31:0] data;
    bit        err;
    bit [11:0] addr;
    bit [31:0] value;
    int        pick;
    event_rate = 16;
    step_rate  = 16;
    for (int op = 0; op < SOAK_OPS; op++) begin
      pick = $urandom % 112;
      if (pick < 3 && run) begin
        // short soft reset
        wr(A_CTRL, {27'd0, 1'($urandom), 2'($urandom), 1'($urandom), 1'b1});
        wr(A_CTRL, {27'd0, 1'($urandom), 2'($urandom), 1'($urandom), 1'b0});
      end else if (pick < 4) begin
        wr(A_CTRL, {27'd0, 1'($urandom), 2'($urandom), 1'($urandom), 1'b0});
      end else if (pick < 14) begin
        wr(A_CMD, {1'($urandom), 28'($urandom), 3'($urandom)}, 4'($urandom) | 4'b1000);
      end else if (pick < 20) begin
        wr(A_SCHED_SYMBOL, symbol_count + ($urandom % 64));
        wr(A_SCHED_CTRL, {1'($urandom), 28'($urandom), 3'($urandom)}, 4'($urandom));
      end else if (pick < 22) begin
        // back-to-back writes of a due schedule, to meet a boundary
        wr(A_SCHED_SYMBOL, 32'd0);
        repeat (8) wr(A_SCHED_CTRL, {1'b1, 28'd0, 3'($urandom % 6)}, 4'b1000 | 4'($urandom));
      end else if (pick < 30) begin
        wr(A_DWELL + 12'(4 * ($urandom % 6)), $urandom % 4, 4'($urandom));
      end else if (pick < 36) begin
        // RESTART of a few frames, so that the second window opens in the soak
        if ($urandom % 2) wr(A_AGC_CTRL, {16'($urandom % 6), 16'($urandom)}, 4'($urandom));
        else if ($urandom % 2) wr(A_AGC_CTRL, {16'($urandom % 6), 11'($urandom % 8), 5'($urandom)});
        else wr(A_TIM_CTRL, $urandom, 4'($urandom));
      end else if (pick < 46) begin
        wr(A_STATUS, $urandom, 4'($urandom));
      end else if (pick < 56) begin
        wr(A_COEF_ADDR, {13'd0, 3'($urandom % 6), 2'd0, 14'($urandom % 256)}, 4'($urandom));
      end else if (pick < 68) begin
        stand_wait = -1;
        if ($urandom % 16 == 0) begin
          fork
            apb(1'($urandom), A_COEF_DATA, $urandom, 4'hF, data, err);
            begin
              repeat (1 + $urandom % 4) @(posedge clk);
              #1;
              run_force = 1;
              run_value = 0;
              @(posedge clk);
              #1;
              run_force = 0;
            end
          join
        end else begin
          apb(1'($urandom), A_COEF_DATA, $urandom, 4'hF, data, err);
        end
      end else if (pick < 80) begin
        addr = regs[$urandom%regs.size()].offset;
        if (addr == A_CTRL || addr == A_CMD || addr == A_SCHED_CTRL) addr = A_ID;
        if (addr >= A_DWELL && addr < A_DWELL + 12'h18) value = $urandom % 4;
        else value = $urandom;
        apb(1'($urandom), addr, value, 4'($urandom), data, err);
      end else if (pick < 84) begin
        addr = 12'($urandom) & 12'hFFC;
        if ($urandom % 4 == 0) addr[1:0] = 2'($urandom);
        if (addr == A_CTRL || addr == A_CMD || addr == A_SCHED_CTRL) addr = A_ID;
        if (addr >= A_DWELL && addr < A_DWELL + 12'h18) addr = A_ID;
        // the register model holds no TIM register but TIM_CTRL
        if (addr > A_TIM_CTRL && addr < A_TIM_END) addr = A_ID;
        apb(1'($urandom), addr, $urandom, 4'($urandom), data, err);
      end else if (pick < 99) begin
        idle($urandom % 24);
      end else if (pick >= 100) begin
        soak_window();
      end else if ($urandom % 8 == 0) begin
        hard_reset();
        if ($urandom % 2) rd(A_ID, data, err);
      end
    end
    event_rate = 0;
    step_rate  = 0;
  endtask

  // ===========================================================================
  // Sequence
  // TIM_WALK resets to one frame per sixteenth in training and 16 in data
  // mode. TIM_PHASE returns the whole codes of the reference, TIM_REF all of
  // it sign-extended, and TIM_SPLIT the row index fi = f >>> 4 and the weight
  // fw = f AND 15 of the fraction f in sixteenths.
  task automatic expect_timing_words(input int phase, input int ref_phase, input int origin,
                                     input int fraction);
    bit [31:0] phase_word;
    bit [31:0] split_word;
    bit [31:0] data;
    bit        err;
    tim_state             = '0;
    tim_state.phase_count = 16'(phase);
    tim_state.ref_phase   = 20'(ref_phase);
    tim_state.lag_origin  = 4'(origin);
    tim_fraction          = 11'(fraction);
    phase_word            = {16'(ref_phase >>> 4), 16'(phase)};
    split_word            = {12'd0, 4'(fraction & 15), 1'b0, 7'(fraction >>> 4), 4'd0, 4'(origin)};
    rd_expect(A_TIM_PHASE, phase_word);
    rd_expect(A_TIM_SPLIT, split_word);
    rd_expect(A_TIM_REF, 32'(ref_phase));
    apb(1, A_TIM_REF, $urandom, 4'hF, data, err);
    if (!err) fail("write of the read-only TIM_REF gave no PSLVERR");
    rd_expect(A_TIM_REF, 32'(ref_phase));
  endtask

  task automatic test_timing_fields();
    idle(2);
    check_en = 0;
    rd_expect(A_TIM_WALK, 32'h0010_0001);
    expect_timing_words(0, 0, 0, 0);
    expect_timing_words(5, 79, 0, 1);
    expect_timing_words(-3, -49, -1, -15);
    expect_timing_words(32767, 524287, 4, 1023);
    expect_timing_words(-32768, -524288, -4, -1024);
    for (int i = 0; i < 40; i++) begin
      expect_timing_words($urandom_range(65535) - 32768, $urandom_range(1048575) - 524288,
                          $urandom_range(8) - 4, $urandom_range(2047) - 1024);
    end
    tim_state    = '0;
    tim_fraction = '0;
    idle(4);
    check_en = 1;
  endtask

  // ===========================================================================
  initial begin
    int seed;
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 0;
    model             = new();
    errors            = 0;
    check_en          = 0;
    event_rate        = 0;
    live_random       = 1;
    stand_wait        = -1;
    run_force         = 0;
    run_value         = 0;
    mon_apply_dir     = 0;
    hook_mon_apply    = 0;
    hook_clip         = '0;
    hook_sat          = '0;
    clip_dir          = '0;
    sat_dir           = '0;
    win_auto          = 0;
    hook_manual_taken = '0;
    hook_cmd_taken    = '0;
    hook_cmd_err      = '0;
    hook_move_cancel  = '0;
    manual_taken_dir  = '0;
    cmd_taken_dir     = '0;
    cmd_err_dir       = '0;
    move_done_dir     = '0;
    move_cancel_dir   = '0;
    tim_step_taken    = 0;
    tim_state         = '0;
    tim_fraction      = '0;
    rst_n             = 0;
    psel              = 0;
    penable           = 0;
    pwrite            = 0;
    paddr             = '0;
    pwdata            = '0;
    pstrb             = '0;
    pprot             = '0;
    build_table();

    repeat (3) @(posedge clk);
    #1;
    check_en = 1;
    rst_n    = 1;

    test_reset_values();
    test_access_types();
    test_status();
    test_coef();
    test_cadence();
    test_dwell();
    test_agc_restart();
    test_agc_master();
    test_commands();
    test_windows();
    test_monitor();
    test_timing_step();
    test_timing_fields();
    test_readiness();
    soak();
    idle(50);

    $display("coverage: cmd write at take %0d, sched write at take %0d, W1C with set %0d, %s",
             cov_cmd_write_take, cov_sched_write_take, cov_w1c_set,
             $sformatf("all due %0d, run drop %0d, requests %0d, aborts %0d", cov_all_due,
                       cov_run_drop, stand_requests, stand_aborts));
    $display("coverage: DESKEW or LANE_MAP write at apply %0d, MON_CTRL restarts %0d",
             cov_apply_write, mon_restarts_seen);
    $display("coverage: WIN_LAG write at take %0d, WIN_CMD write at take %0d, WIN_STATUS %s",
             cov_lag_write_take, cov_win_cmd_write_take, $sformatf("W1C with set %0d",
                                                                   cov_win_w1c_set));
    $display("coverage: code steps in the equalizer state %0d master, %0d slave, master window kept %0d",
             cov_step_master, cov_step_slave, cov_window_kept);
    $display("coverage: fine master window %0d, first window %0d, slave past AGC_DWELL %0d, saturated %0d, AGC_DWELL zero %0d",
             cov_fine_window, cov_fine_first, cov_fine_slave, cov_fine_saturated, cov_fine_dwell_zero);
    if (cov_step_master == 0 || cov_step_slave == 0 || cov_window_kept == 0)
      fail("no code step in the equalizer state on one role, or no master window kept by a step");
    if (cov_fine_window == 0 || cov_fine_first == 0 || cov_fine_slave == 0 ||
        cov_fine_saturated == 0 || cov_fine_dwell_zero == 0)
      fail("a case of the fine AGC flag was never reached");
    if (cov_cmd_write_take == 0 || cov_sched_write_take == 0 || cov_w1c_set == 0 ||
        cov_all_due == 0 || stand_aborts < 2 || cov_lag_write_take == 0 ||
        cov_win_cmd_write_take == 0 || cov_win_w1c_set == 0 || cov_apply_write == 0)
      fail("a case of requests that meet was never reached");
    if (errors != 0) $fatal(1, "FAIL: %0d mismatches", errors);
    $display("PASS unit regs: seed %0d, %0d cycles checked against the model", seed, model.cycle);
    $finish;
  end

endmodule
