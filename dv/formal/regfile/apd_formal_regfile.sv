// =============================================================================
// apd_formal_regfile.sv : formal harness of the APB register file
// =============================================================================

module apd_formal_regfile
  import apd_pkg::*;
  import apd_formal_pkg::*;
#(
    parameter int ECHO_TAPS = 32,
    parameter int NEXT_TAPS = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush_last,
    input logic i_en,
    // APB
    input logic i_psel,
    input logic i_penable,
    input logic i_pwrite,
    input logic [APB_ADDR_W-1:0] i_paddr,
    input logic [APB_DATA_W-1:0] i_pwdata,
    input logic [APB_DATA_W/8-1:0] i_pstrb,
    // lanes of the access channel
    input lms_coef_t [3:0][ECHO_TAPS/16-1:0][1:0] i_echo_coef,
    input lms_coef_t [11:0][NEXT_TAPS/16-1:0][1:0] i_next_coef,
    input lms_coef_t [3:0][1:0][1:0] i_ffe_coef,
    input lms_coef_t [3:0][1:0] i_dfe_coef,
    input lms_coef_t [3:0][4:0][1:0][1:0] i_win_coef,
    input logic [3:0][4:0][1:0][1:0] i_win_slot,
    input logic [3:0][4:0][1:0][1:0][2:0] i_win_rd_index,
    input lms_coef_t [3:0][2:0][1:0] i_fext_coef,
    // register file status and events
    input logic [2:0] i_pprot,
    input logic i_cmd_taken,
    input logic i_sched_taken,
    input train_state_e i_state,
    input logic [1:0] i_mode_active,
    input logic i_flush,
    input logic [31:0] i_symbol_count,
    input logic [NUM_PAIRS-1:0] i_clip_event,
    input logic [NUM_CLASSES-1:0] i_sat_event,
    input logic i_cmd_err,
    input gain_t [NUM_PAIRS-1:0] i_gain,
    input offset_t [NUM_PAIRS-1:0] i_offset,
    input logic [NUM_PAIRS-1:0][DFE_TAPS-1:0][DFE_COEF_W-1:0] i_dfe_taps,
    input logic [NUM_PAIRS-1:0] i_ref_lock,
    input logic [NUM_PAIRS-1:0] i_ref_loss,
    input logic [NUM_PAIRS-1:0][WIN_ENGINES-1:0] i_win_manual_taken,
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
    input logic i_ready,
    input logic i_ready_timeout,
    input logic i_tim_step_taken,
    input tim_state_t i_tim_state,
    input logic signed [TIM_FRAC_W-1:0] i_tim_fraction,
    input logic i_tim_range_event,
    input logic i_tim_phase_sat_event,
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
  // Register file outputs
  // ===========================================================================
  logic       [     APB_DATA_W-1:0]                                 prdata;
  logic                                                             pready;
  logic                                                             pslverr;
  logic                                                             soft_rst;
  logic                                                             freeze;
  logic       [                1:0]                                 mode_req;
  logic                                                             master;
  logic                                                             cmd_go;
  logic       [                2:0]                                 cmd_target;
  logic                                                             sched_armed;
  logic       [                2:0]                                 sched_target;
  logic       [               31:0]                                 sched_symbol;
  logic       [          ST_DATA:0][           15:0]                dwell;
  step_cfg_t  [    NUM_CLASSES-1:0]                                 step_cfg;
  gain_t                                                            gain_init;
  logic       [        SHIFT_W-1:0]                                 agc_shift;
  logic       [               15:0]                                 agc_dwell;
  logic       [  AGC_RESTART_W-1:0]                                 agc_restart;
  logic       [                3:0]                                 offset_shift;
  logic       [               15:0]                                 clip_window;
  logic       [                7:0]                                 soft_scale;
  logic       [           PI_W-1:0]                                 pi_code;
  logic                                                             pi_code_load;
  logic       [           PI_W-1:0]                                 pi_code_next;
  logic       [      NUM_PAIRS-1:0][   DESKEW_W-1:0]                deskew;
  logic       [      NUM_PAIRS-1:0][            1:0]                lane_map;
  logic                                                             acc_req;
  coef_addr_t                                                       acc_addr;
  logic                                                             acc_we;
  lms_coef_t                                                        acc_wdata;
  logic                                                             placer_enable;
  logic       [                7:0]                                 placer_dwell;
  logic       [                7:0]                                 placer_sweep_dwell;
  logic       [                7:0]                                 placer_shadow_dwell;
  logic       [PLACER_ENERGY_W-1:0]                                 placer_thresh;
  logic       [   PLACER_MAG_W-1:0]                                 placer_keep;
  logic       [                3:0]                                 placer_shift;
  logic       [                3:0]                                 placer_hold;
  logic       [               15:0]                                 fext_dwell;
  logic       [      NUM_PAIRS-1:0][WIN_ENGINES-1:0]                win_lock;
  logic       [      NUM_PAIRS-1:0][WIN_ENGINES-1:0]                win_manual_req;
  logic       [      NUM_PAIRS-1:0][WIN_ENGINES-1:0][WIN_LAG_W-1:0] win_manual_lag;
  logic                                                             win_cmd_req;
  logic       [                1:0]                                 win_cmd_pair;
  win_op_e                                                          win_cmd_op;
  logic       [      WIN_IDX_W-1:0]                                 win_cmd_src;
  logic       [      WIN_IDX_W-1:0]                                 win_cmd_dst;
  logic       [                4:0]                                 mon_mse_w;
  logic                                                             mon_auto;
  logic                                                             mon_detect;
  logic                                                             mon_detect_restart;
  logic       [                3:0]                                 mon_det_w;
  logic       [               15:0]                                 mon_det_start;
  logic       [               19:0]                                 mon_ref;
  logic                                                             tim_enable;
  logic                                                             tim_freeze;
  logic                                                             tim_invert;
  logic       [      NUM_PAIRS-1:0]                                 tim_pairs;
  logic       [    TIM_SHIFT_W-1:0]                                 tim_kp;
  logic       [    TIM_SHIFT_W-1:0]                                 tim_ki;
  logic       [    TIM_DWELL_W-1:0]                                 tim_walk_train;
  logic       [    TIM_DWELL_W-1:0]                                 tim_walk_data;
  logic                                                             tim_step_up;
  logic                                                             tim_step_down;
  logic                                                             save_go;
  logic       [                1:0]                                 retrain_mode;
  logic       [               15:0]                                 retrain_dwell;
  logic       [    STORE_BANKS-1:0]                                 bank_valid;
  logic                                                             ready_enable;
  logic       [               15:0]                                 ready_frames;
  logic       [               19:0]                                 ready_mse;
  logic       [               15:0]                                 ready_limit;
  logic       [                3:0]                                 gate_shift;
  logic       [               19:0]                                 gate_mse;
  logic                                                             ref_enable;
  logic       [                3:0]                                 ref_window;
  logic       [                7:0]                                 ref_lock_level;
  logic       [                7:0]                                 ref_loss_level;

  // ===========================================================================
  // Environment: resets, flush and cadence
  // ===========================================================================
  logic                                                             started_r = 1'b0;
  logic                                                             dp_rst_n_r;
  logic                                                             dp_rst_n;
  logic                                                             run_r;
  logic       [        PHASE_W-1:0]                                 phi_r;
  logic       [        PHASE_W-1:0]                                 canc_phase;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  assign dp_rst_n   = i_rst_n && dp_rst_n_r;
  assign canc_phase = phi_r - PHASE_W'(CANC_ERR_LAT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dp_rst_n_r <= 1'b0;
      run_r      <= 1'b0;
      phi_r      <= '0;
    end else begin
      dp_rst_n_r <= !soft_rst;
      run_r      <= !soft_rst && dp_rst_n_r && (run_r || i_flush_last);
      if (!dp_rst_n_r) phi_r <= '0;
      else if (i_en) phi_r <= phi_r + PHASE_W'(1);
    end
  end

  // ===========================================================================
  // Devices under test
  // ===========================================================================
  logic      acc_done;
  logic      acc_err;
  lms_coef_t acc_rdata;

  apd_regfile u_regfile (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_psel(i_psel),
      .i_penable(i_penable),
      .i_pwrite(i_pwrite),
      .i_paddr(i_paddr),
      .i_pwdata(i_pwdata),
      .i_pstrb(i_pstrb),
      .i_pprot(i_pprot),
      .o_prdata(prdata),
      .o_pready(pready),
      .o_pslverr(pslverr),
      .o_soft_rst(soft_rst),
      .o_freeze(freeze),
      .o_mode_req(mode_req),
      .o_master(master),
      .o_cmd_go(cmd_go),
      .o_cmd_target(cmd_target),
      .o_sched_armed(sched_armed),
      .o_sched_target(sched_target),
      .o_sched_symbol(sched_symbol),
      .o_dwell(dwell),
      .o_step_cfg(step_cfg),
      .o_gain_init(gain_init),
      .o_agc_shift(agc_shift),
      .o_agc_dwell(agc_dwell),
      .o_agc_restart(agc_restart),
      .o_offset_shift(offset_shift),
      .o_clip_window(clip_window),
      .o_soft_scale(soft_scale),
      .o_pi_code(pi_code),
      .o_pi_code_load(pi_code_load),
      .o_pi_code_next(pi_code_next),
      .o_deskew(deskew),
      .o_lane_map(lane_map),
      .i_cmd_taken(i_cmd_taken),
      .i_sched_taken(i_sched_taken),
      .i_state(i_state),
      .i_mode_active(i_mode_active),
      .i_flush(i_flush),
      .i_run(run_r),
      .i_symbol_count(i_symbol_count),
      .i_clip_event(i_clip_event),
      .i_sat_event(i_sat_event),
      .i_cmd_err(i_cmd_err),
      .i_gain(i_gain),
      .i_offset(i_offset),
      .i_dfe_taps(i_dfe_taps),
      .o_ref_enable(ref_enable),
      .o_ref_window(ref_window),
      .o_ref_lock_level(ref_lock_level),
      .o_ref_loss_level(ref_loss_level),
      .i_ref_lock(i_ref_lock),
      .i_ref_loss(i_ref_loss),
      .o_acc_req(acc_req),
      .o_acc_addr(acc_addr),
      .o_acc_we(acc_we),
      .o_acc_wdata(acc_wdata),
      .i_acc_done(acc_done),
      .i_acc_err(acc_err),
      .i_acc_rdata(acc_rdata),
      .o_placer_enable(placer_enable),
      .o_placer_dwell(placer_dwell),
      .o_placer_sweep_dwell(placer_sweep_dwell),
      .o_placer_shadow_dwell(placer_shadow_dwell),
      .o_placer_thresh(placer_thresh),
      .o_placer_keep(placer_keep),
      .o_placer_shift(placer_shift),
      .o_placer_hold(placer_hold),
      .o_fext_dwell(fext_dwell),
      .o_win_lock(win_lock),
      .o_win_manual_req(win_manual_req),
      .o_win_manual_lag(win_manual_lag),
      .i_win_manual_taken(i_win_manual_taken),
      .o_win_cmd_req(win_cmd_req),
      .o_win_cmd_pair(win_cmd_pair),
      .o_win_cmd_op(win_cmd_op),
      .o_win_cmd_src(win_cmd_src),
      .o_win_cmd_dst(win_cmd_dst),
      .i_win_cmd_taken(i_win_cmd_taken),
      .i_win_cmd_err(i_win_cmd_err),
      .i_win_lag(i_win_lag),
      .i_win_shadow(i_win_shadow),
      .i_win_victim(i_win_victim),
      .i_win_settling(i_win_settling),
      .i_win_move_busy(i_win_move_busy),
      .i_win_move_done(i_win_move_done),
      .i_win_move_cancelled(i_win_move_cancelled),
      .i_placer_bin(i_placer_bin),
      .i_placer_energy(i_placer_energy),
      .o_mon_mse_w(mon_mse_w),
      .o_mon_auto(mon_auto),
      .o_mon_detect(mon_detect),
      .o_mon_detect_restart(mon_detect_restart),
      .o_mon_det_w(mon_det_w),
      .o_mon_det_start(mon_det_start),
      .o_mon_ref(mon_ref),
      .i_mon_mse(i_mon_mse),
      .i_mon_margin(i_mon_margin),
      .i_mon_done(i_mon_done),
      .i_mon_skew_err(i_mon_skew_err),
      .i_mon_lane_err(i_mon_lane_err),
      .i_mon_applied(i_mon_applied),
      .i_mon_busy(i_mon_busy),
      .i_mon_lanes(i_mon_lanes),
      .i_mon_skew(i_mon_skew),
      .i_mon_apply(i_mon_apply),
      .i_mon_apply_deskew(i_mon_apply_deskew),
      .i_mon_apply_lane_map(i_mon_apply_lane_map),
      .o_ready_enable(ready_enable),
      .o_ready_frames(ready_frames),
      .o_ready_mse(ready_mse),
      .o_ready_limit(ready_limit),
      .o_gate_shift(gate_shift),
      .o_gate_mse(gate_mse),
      .i_ready(i_ready),
      .i_ready_timeout(i_ready_timeout),
      .o_tim_enable(tim_enable),
      .o_tim_freeze(tim_freeze),
      .o_tim_invert(tim_invert),
      .o_tim_pairs(tim_pairs),
      .o_tim_kp(tim_kp),
      .o_tim_ki(tim_ki),
      .o_tim_walk_train(tim_walk_train),
      .o_tim_walk_data(tim_walk_data),
      .o_tim_step_up(tim_step_up),
      .o_tim_step_down(tim_step_down),
      .i_tim_step_taken(i_tim_step_taken),
      .i_tim_state(i_tim_state),
      .i_tim_fraction(i_tim_fraction),
      .i_tim_range_event(i_tim_range_event),
      .i_tim_phase_sat_event(i_tim_phase_sat_event),
      .o_save_go(save_go),
      .o_retrain_mode(retrain_mode),
      .o_retrain_dwell(retrain_dwell),
      .o_bank_valid(bank_valid),
      .i_save_start(i_save_start),
      .i_save_bank(i_save_bank),
      .i_save_done(i_save_done),
      .i_save_abort(i_save_abort),
      .i_save_busy(i_save_busy),
      .i_restore_start(i_restore_start),
      .i_restore_done(i_restore_done),
      .i_restore_abort(i_restore_abort),
      .i_restore_busy(i_restore_busy),
      .i_empty_err(i_empty_err),
      .i_store_cycles(i_store_cycles),
      .i_hdr_apply(i_hdr_apply),
      .i_hdr_pi_code(i_hdr_pi_code),
      .i_hdr_deskew(i_hdr_deskew),
      .i_hdr_lane_map(i_hdr_lane_map)
  );

  apd_lms_access u_access (
      .i_clk          (i_clk),
      .i_rst_n        (dp_rst_n),
      .i_en           (i_en),
      .i_run          (run_r && !i_save_busy && !i_restore_busy),
      .i_canc_rd_phase(canc_phase),
      .i_tent_rd_phase(phi_r),
      .i_acc_req      (acc_req),
      .i_acc_addr     (acc_addr),
      .i_acc_we       (acc_we),
      .i_acc_wdata    (acc_wdata),
      .o_acc_done     (acc_done),
      .o_acc_err      (acc_err),
      .o_acc_rdata    (acc_rdata),
      .i_echo_coef    (i_echo_coef),
      .i_next_coef    (i_next_coef),
      .i_ffe_coef     (i_ffe_coef),
      .i_dfe_coef     (i_dfe_coef),
      .i_win_coef     (i_win_coef),
      .i_win_slot     (i_win_slot),
      .i_win_rd_index (i_win_rd_index),
      .i_fext_coef    (i_fext_coef),
      .o_echo_wr      (),
      .o_next_wr      (),
      .o_ffe_wr       (),
      .o_dfe_wr       (),
      .o_win_wr       (),
      .o_fext_wr      (),
      .o_wdata        (),
      .i_save_capture (1'b0),
      .i_save_group   ('0),
      .i_win_shadow   ('0),
      .o_save_valid   (),
      .o_save_word    ()
  );

  // ===========================================================================
  // Environment: an APB4 master and the rest of the block
  // ===========================================================================
  logic                    setup;
  logic                    access;
  logic                    held_r;
  logic [  APB_ADDR_W-1:0] paddr_r;
  logic                    pwrite_r;
  logic [  APB_DATA_W-1:0] pwdata_r;
  logic [APB_DATA_W/8-1:0] pstrb_r;

  assign setup  = i_psel && !i_penable;
  assign access = i_psel && i_penable;

  always_ff @(posedge i_clk) begin
    held_r   <= i_rst_n && (setup || (access && !pready));
    paddr_r  <= i_paddr;
    pwrite_r <= i_pwrite;
    pwdata_r <= i_pwdata;
    pstrb_r  <= i_pstrb;
  end

  // an access phase follows its setup and holds until PREADY
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (!i_rst_n) assume (!i_psel);
    if (started_r && held_r) begin
      assume (access);
      assume (i_paddr == paddr_r && i_pwrite == pwrite_r);
      assume (i_pwdata == pwdata_r && i_pstrb == pstrb_r);
    end else begin
      assume (!i_penable);
    end
    assume (i_state <= ST_RETRAIN);
    assume (!(i_save_busy && i_restore_busy));
  end

  // ===========================================================================
  // Reference: outcome of each access
  // ===========================================================================
  // PREADY of a COEF_DATA access comes at the latest in the clock after the
  // twelfth enabled cycle counted from its first access clock, window taps
  // excepted: the accepting and settling clocks, eight cycles to reach the
  // slot and the two cycles after it
  localparam int PROGRESS_BOUND = 12;

  logic            coef_ok_r;
  logic      [3:0] en_count_r;
  logic            coef_data;
  reg_kind_t       kind;
  logic            store_busy;
  logic            abort;
  logic            err_expected;

  assign kind       = reg_kind(i_paddr);
  assign coef_data  = i_paddr == OFFSET_COEF_DATA;
  assign store_busy = i_save_busy || i_restore_busy;
  assign abort      = soft_rst || !run_r || store_busy;

  // A COEF_DATA access is refused at setup, stopped while it waits, or ends
  // with the engine's answer to the address. A save or restore refuses it
  // from the first clock of the access phase on.
  always_ff @(posedge i_clk) begin
    if (setup) begin
      coef_ok_r  <= !(soft_rst || !run_r || acc_addr.cls > CLASS_FEXT);
      en_count_r <= '0;
    end else begin
      if (i_en && en_count_r != '1) en_count_r <= en_count_r + 4'd1;
    end
  end

  always_comb begin
    err_expected = !kind.mapped || (i_pwrite && kind.read_only);
    if (coef_data) begin
      err_expected = !coef_ok_r || abort || !coef_addr_legal(acc_addr, ECHO_TAPS, NEXT_TAPS);
    end
  end

  // a transfer that starts as the engine's done arrives has masked the request
  logic store_busy_r;

  always_ff @(posedge i_clk) store_busy_r <= store_busy;

  // configuration that only a bus write changes
  localparam int CONFIG_W = $bits(
      {
        soft_rst,
        freeze,
        mode_req,
        master,
        cmd_target,
        sched_target,
        sched_symbol,
        dwell,
        step_cfg,
        gain_init,
        agc_shift,
        agc_dwell,
        agc_restart,
        offset_shift,
        clip_window,
        soft_scale,
        acc_addr,
        placer_enable,
        placer_dwell,
        placer_sweep_dwell,
        placer_shadow_dwell,
        placer_thresh,
        placer_keep,
        placer_shift,
        placer_hold,
        fext_dwell,
        win_lock,
        mon_mse_w,
        mon_auto,
        mon_detect,
        mon_det_w,
        mon_det_start,
        mon_ref,
        tim_enable,
        tim_freeze,
        tim_invert,
        tim_pairs,
        tim_kp,
        tim_ki,
        tim_walk_train,
        tim_walk_data,
        retrain_mode,
        retrain_dwell,
        ready_enable,
        ready_frames,
        ready_mse,
        ready_limit,
        gate_shift,
        gate_mse
      }
  );

  logic [CONFIG_W-1:0] config_word;
  logic [CONFIG_W-1:0] config_r;
  localparam int REQUEST_W = 6 + NUM_PAIRS * WIN_ENGINES;

  logic [REQUEST_W-1:0]               request_word;
  logic [REQUEST_W-1:0]               request_r;
  logic [     PI_W-1:0]               pi_code_r;
  logic [NUM_PAIRS-1:0][DESKEW_W-1:0] deskew_r;
  logic [NUM_PAIRS-1:0][         1:0] lane_map_r;
  logic                               err_write_r;
  logic                               applied_r;

  assign config_word = {
    soft_rst,
    freeze,
    mode_req,
    master,
    cmd_target,
    sched_target,
    sched_symbol,
    dwell,
    step_cfg,
    gain_init,
    agc_shift,
    agc_dwell,
    agc_restart,
    offset_shift,
    clip_window,
    soft_scale,
    acc_addr,
    placer_enable,
    placer_dwell,
    placer_sweep_dwell,
    placer_shadow_dwell,
    placer_thresh,
    placer_keep,
    placer_shift,
    placer_hold,
    fext_dwell,
    win_lock,
    mon_mse_w,
    mon_auto,
    mon_detect,
    mon_det_w,
    mon_det_start,
    mon_ref,
    tim_enable,
    tim_freeze,
    tim_invert,
    tim_pairs,
    tim_kp,
    tim_ki,
    tim_walk_train,
    tim_walk_data,
    retrain_mode,
    retrain_dwell,
    ready_enable,
    ready_frames,
    ready_mse,
    ready_limit,
    gate_shift,
    gate_mse
  };
  assign request_word = {
    cmd_go, sched_armed, save_go, tim_step_up, tim_step_down, win_cmd_req, win_manual_req
  };

  always_ff @(posedge i_clk) begin
    config_r    <= config_word;
    request_r   <= request_word;
    pi_code_r   <= pi_code;
    deskew_r    <= deskew;
    lane_map_r  <= lane_map;
    err_write_r <= i_rst_n && access && pready && pslverr && i_pwrite;
    applied_r   <= i_mon_apply || i_hdr_apply;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (started_r && i_rst_n) begin
`ifdef PROP_APB
      // no wait state outside COEF_DATA, and a COEF_DATA access ends in time
      if (access && !coef_data) assert (pready);
      if (access && coef_data && acc_addr.cls != CLASS_WINDOW) begin
        assert (pready || en_count_r < 4'(PROGRESS_BOUND));
      end
      // PSLVERR exactly in the cases of the datasheet
      if (access && pready) assert (pslverr == err_expected);
      // the engine answers the request of the waiting access
      if (acc_done) assert (acc_req || (access && coef_data && store_busy && !store_busy_r));
`endif
`ifdef PROP_NO_EFFECT
      // a write that ends with PSLVERR changes no register and raises no request
      if (err_write_r) begin
        assert (config_word == config_r);
        assert ((request_word & ~request_r) == '0);
        if (!applied_r) begin
          assert (pi_code == pi_code_r && deskew == deskew_r && lane_map == lane_map_r);
        end
      end
`endif
    end
  end
endmodule
