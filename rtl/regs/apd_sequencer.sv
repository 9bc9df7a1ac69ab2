// =============================================================================
// apd_sequencer.sv : Apus-DSP training state sequencer
// =============================================================================

module apd_sequencer
  import apd_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_en,
    input  logic                               i_run,
    input  logic                               i_frame_end,
    input  logic         [         31:0]       i_symbol_count,
    input  logic         [    ST_DATA:0][15:0] i_dwell,
    input  logic         [         15:0]       i_agc_dwell,
    input  logic         [AGC_RESTART_W-1:0]   i_agc_restart,
    input  logic                               i_master,
    input  logic                               i_tim_enable,
    input  logic                               i_code_step,
    input  logic                               i_cmd_go,
    input  logic         [          2:0]       i_cmd_target,
    input  logic                               i_sched_armed,
    input  logic         [          2:0]       i_sched_target,
    input  logic         [         31:0]       i_sched_symbol,
    // retrain and save store
    input  logic         [          1:0]       i_retrain_mode,
    input  logic         [         15:0]       i_retrain_dwell,
    input  logic         [          2:0]       i_bank_valid,
    input  logic                               i_save_busy,
    input  logic                               i_restore_busy,
    output logic                               o_restore_start,
    output logic         [          1:0]       o_restore_bank,
    output logic                               o_empty_err,
    output logic                               o_retrain_leave,
    output train_state_e                       o_state,
    output logic                               o_agc_active,
    output logic                               o_agc_fine,
    output logic                               o_cmd_taken,
    output logic                               o_sched_taken,
    output logic                               o_cmd_err,
    // readiness
    input  logic                               i_ready_enable,
    input  logic         [         15:0]       i_ready_frames,
    input  logic         [         19:0]       i_ready_mse,
    input  logic         [         15:0]       i_ready_limit,
    input  logic         [NUM_PAIRS-1:0][19:0] i_mse,
    input  logic         [NUM_PAIRS-1:0]       i_mse_load,
    output logic                               o_ready,
    output logic                               o_ready_timeout
);

  localparam int FRAMES_W = 16;
  localparam logic [FRAMES_W-1:0] FRAMES_MAX = '1;

  train_state_e                state_r;
  train_state_e                state_nxt;
  logic         [FRAMES_W-1:0] frames_r;
  logic         [FRAMES_W-1:0] frames_nxt;
  logic         [FRAMES_W-1:0] agc_frames_r;
  logic         [FRAMES_W-1:0] agc_frames_nxt;
  logic                        boundary;
  logic                        sched_due;
  logic         [FRAMES_W-1:0] dwell_cur;
  logic                        dwell_expired;
  logic                        jump;
  logic         [         2:0] jump_target;
  logic                        jump_legal;
  logic                        advance;
  logic                        retrain_req;
  logic                        hold;
  logic                        retrain_jump;
  logic                        bank_ok;
  logic         [FRAMES_W-1:0] ready_count_r;
  logic         [FRAMES_W-1:0] ready_count_nxt;
  logic                        ready;
  logic                        ready_hold;

  // ===========================================================================
  // Requests at the frame boundary
  // ===========================================================================
  assign sched_due = i_sched_armed & (i_symbol_count >= i_sched_symbol);
  assign jump_target = i_cmd_go ? i_cmd_target : i_sched_target;

  // A request for the retrain state waits while a save runs, and the whole
  // boundary is left unused so that no lower request overtakes it.
  assign retrain_req = (i_cmd_go | sched_due) & (jump_target == 3'(ST_RETRAIN));
  assign hold = i_save_busy & retrain_req;
  assign boundary = i_frame_end & i_run & ~hold;

  // the retrain dwell counts from the end of the restore
  assign dwell_cur = (state_r == ST_RETRAIN) ? i_retrain_dwell : i_dwell[state_r];
  assign dwell_expired = (dwell_cur != '0) &&
                         ({1'b0, frames_r} + (FRAMES_W + 1)'(1) >= {1'b0, dwell_cur}) &&
                         (state_r != ST_DATA) &&
                         !((state_r == ST_RETRAIN) && i_restore_busy);

  // command over schedule over dwell
  assign o_cmd_taken = boundary & i_cmd_go;
  assign o_sched_taken = boundary & ~i_cmd_go & sched_due;
  assign jump = o_cmd_taken | o_sched_taken;
  assign jump_legal = (jump_target <= 3'(ST_RETRAIN));
  assign o_cmd_err = jump & ~jump_legal;
  assign advance = boundary & ~jump & dwell_expired & ~ready_hold;

  // a retrain restores the bank of its target mode, 3 acting as 2.5G
  assign o_restore_bank = (i_retrain_mode == 2'd3) ? 2'(MODE_2G5) : i_retrain_mode;
  assign bank_ok = i_bank_valid[o_restore_bank];
  assign retrain_jump = jump & (jump_target == 3'(ST_RETRAIN));
  assign o_restore_start = retrain_jump & bank_ok;
  assign o_empty_err = retrain_jump & ~bank_ok;
  assign o_retrain_leave = (state_r == ST_RETRAIN) && (state_nxt != ST_RETRAIN);

  // ===========================================================================
  // Readiness
  // ===========================================================================
  logic                 mse_above;
  logic                 in_training;
  logic [NUM_PAIRS-1:0] loaded_r;
  logic [NUM_PAIRS-1:0] loaded_nxt;

  always_comb begin
    mse_above = 1'b0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (i_mse[p] > i_ready_mse) mse_above = 1'b1;
    end
  end

  // An MSEp counts once the monitor has loaded it in the current state. The
  // flag is set with the MSEp register, so a load at the end of a boundary
  // counts from the next one, and a load at a state change is dropped with
  // the old state's symbols.
  assign loaded_nxt = (!i_run || (state_nxt != state_r)) ? '0 : (loaded_r | i_mse_load);

  // R counts at every frame boundary, including one that a held retrain
  // request leaves unused
  always_comb begin
    ready_count_nxt = ready_count_r;
    if (!i_run || (state_nxt != state_r)) begin
      ready_count_nxt = '0;
    end else if (i_frame_end) begin
      if (!(&loaded_r) || mse_above) ready_count_nxt = '0;
      else if (ready_count_r != FRAMES_MAX) ready_count_nxt = ready_count_r + FRAMES_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_count_r <= '0;
      loaded_r      <= '0;
    end else begin
      ready_count_r <= ready_count_nxt;
      loaded_r      <= loaded_nxt;
    end
  end

  assign ready = (ready_count_r >= i_ready_frames);
  assign ready_hold = i_ready_enable && (state_r == ST_EQUALIZER) && !ready;
  assign in_training = (state_r == ST_EQUALIZER) || (state_r == ST_DFE_EXPORT) ||
                       (state_r == ST_RETRAIN);

  // The timeout is also set when the same boundary takes a command or the
  // dwell move, because the limit counts frames from the entry.
  assign o_ready = ready && in_training;
  assign o_ready_timeout = boundary && (state_r == ST_EQUALIZER) && (i_ready_limit != '0) &&
                           ({1'b0, frames_r} + (FRAMES_W + 1)'(1) == {1'b0, i_ready_limit}) &&
                           !ready;

  // ===========================================================================
  // State and frame counters
  // ===========================================================================
  // A legal jump re-enters its state even when it is the current one, so the
  // dwell and AGC windows restart. The AGC count also restarts after every
  // code step of the timing unit, and it keeps counting once the frame count
  // has saturated.
  always_comb begin
    state_nxt      = state_r;
    frames_nxt     = frames_r;
    agc_frames_nxt = agc_frames_r;
    if (!i_run) begin
      state_nxt      = ST_SILENT;
      frames_nxt     = '0;
      agc_frames_nxt = '0;
    end else if (jump && jump_legal) begin
      state_nxt      = (retrain_jump && !bank_ok) ? ST_SILENT : train_state_e'(jump_target);
      frames_nxt     = '0;
      agc_frames_nxt = '0;
    end else if (advance) begin
      state_nxt      = (state_r == ST_RETRAIN) ? ST_DATA : train_state_e'(state_r + 3'd1);
      frames_nxt     = '0;
      agc_frames_nxt = '0;
    end else if (boundary && (state_r == ST_RETRAIN) && i_restore_busy) begin
      frames_nxt     = '0;
      agc_frames_nxt = '0;
    end else if (boundary) begin
      if (frames_r != FRAMES_MAX) frames_nxt = frames_r + FRAMES_W'(1);
      if (agc_frames_r != FRAMES_MAX) agc_frames_nxt = agc_frames_r + FRAMES_W'(1);
    end
    if (i_code_step) agc_frames_nxt = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ST_SILENT;
      frames_r     <= '0;
      agc_frames_r <= '0;
    end else begin
      state_r      <= state_nxt;
      frames_r     <= frames_nxt;
      agc_frames_r <= agc_frames_nxt;
    end
  end

  assign o_state = state_r;

  // ===========================================================================
  // AGC windows
  // ===========================================================================
  // A slave with its loop running measures the gain a second time from frame
  // RESTART, because its first window sees the far-end signal while the loop
  // still pulls in and the phase swings. The master's loop acquires the
  // partner's phase for much of the state, so its window restarts at every
  // code step and the last gain is measured on the phase the loop reached.
  logic              agc_first;
  logic              agc_second;
  logic              agc_still;
  logic [FRAMES_W:0] agc_restart_end;

  assign agc_restart_end = (FRAMES_W + 1)'(i_agc_restart) + {1'b0, i_agc_dwell};
  assign agc_first       = (frames_r < i_agc_dwell);
  assign agc_second      = i_tim_enable && (i_agc_restart != '0) &&
                           (frames_r >= FRAMES_W'(i_agc_restart)) &&
                           ({1'b0, frames_r} < agc_restart_end);
  assign agc_still       = (agc_frames_r < i_agc_dwell);
  assign o_agc_active    = (state_r == ST_EQUALIZER) &&
                           (i_master ? agc_still : (agc_first || agc_second));

  // A master window that a code step reopens after the first one tracks the
  // slow phase drift of the loop. The gain stage takes steps sixteen times
  // smaller in it to average out the noise of the level sum.
  assign o_agc_fine      = i_master && !agc_first;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // the reset comes from a register of the cadence, so the checks wait until it
  // has been seen once rather than trusting the power-up value
  logic checks_on;
  initial checks_on = 1'b0;
  always @(posedge i_clk) if (!i_rst_n) checks_on <= 1'b1;

  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) state_r <= ST_RETRAIN);

  a_boundary_en :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) i_frame_end |-> i_en);

  a_change_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_run && !i_frame_end |=> $stable(
      state_r
  ));

  a_silent_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) !i_run |=> state_r == ST_SILENT);

  a_restore_from_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_restore_start |-> i_bank_valid[o_restore_bank]);

  a_no_restore_in_save :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_restore_start |-> !i_save_busy);

  a_take_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) !(o_cmd_taken && o_sched_taken));

  // state 6 naming an empty bank restores nothing and leaves for silent
  a_empty_no_restore :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_empty_err |-> !o_restore_start && !i_bank_valid[(i_retrain_mode == 2'd3) ? 2'd2 : i_retrain_mode]);

  // readiness
  a_not_ready_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_run && state_r == ST_EQUALIZER && i_ready_enable && !ready && !o_cmd_taken &&
    !o_sched_taken |=> state_r == ST_EQUALIZER);

  a_timeout_at_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    boundary && state_r == ST_EQUALIZER && i_ready_limit != '0 &&
    32'(frames_r) + 32'd1 == 32'(i_ready_limit) && !ready |-> o_ready_timeout);

  a_timeout_not_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_ready_timeout |-> !o_ready && state_r == ST_EQUALIZER);

  a_ready_waits_for_loads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    !(&loaded_r) |=> ready_count_r == '0);

  a_ready_clears_on_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    state_nxt != state_r |=> ready_count_r == '0);

  a_agc_in_equalizer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_agc_active |-> state_r == ST_EQUALIZER);

  a_agc_master_still :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_agc_active && i_master |-> agc_frames_r < i_agc_dwell);

  a_agc_master_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    state_r == ST_EQUALIZER && i_master && agc_frames_r < i_agc_dwell |-> o_agc_active);

  a_agc_slave_windows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_agc_active && !i_master |-> frames_r < i_agc_dwell ||
    (i_tim_enable && i_agc_restart != '0 && 32'(frames_r) >= 32'(i_agc_restart) &&
     32'(frames_r) < 32'(i_agc_restart) + 32'(i_agc_dwell)));

  a_agc_fine_reopened :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_agc_active && o_agc_fine |-> i_master && agc_frames_r < frames_r);

  a_agc_fine_first_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    !i_master || 32'(frames_r) < 32'(i_agc_dwell) |-> !o_agc_fine);

  a_agc_count_step_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_code_step |=> agc_frames_r == '0);

  a_agc_count_within_frames :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) agc_frames_r <= frames_r);

  a_agc_count_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_run && !i_frame_end && !i_code_step |=> $stable(
      agc_frames_r
  ));

  a_empty_goes_silent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) o_empty_err |=> o_state == ST_SILENT);

  // Readiness rule against a reference count kept apart from the design's
  // (Section 10.1), the same properties as dv/formal/sequencer/ready_timeout.sby.
  // The record clears in the clock after a change of the state code, a legal
  // command or schedule (which enters its state again) or a clock without run.
  logic [FRAMES_W-1:0]  chk_count_r;
  logic [NUM_PAIRS-1:0] chk_loaded_r;
  logic                 chk_all_low;
  logic                 chk_ready;
  logic                 chk_entry;
  logic                 chk_clean_r;
  logic                 chk_limit_passed_r;
  logic [FRAMES_W-1:0]  chk_limit_r;
  logic                 chk_timeout_seen_r;

  always_comb begin
    chk_all_low = 1'b1;
    for (int p = 0; p < NUM_PAIRS; p++) if (i_mse[p] > i_ready_mse) chk_all_low = 1'b0;
  end

  assign chk_ready = chk_count_r >= i_ready_frames;
  assign chk_entry = !i_run || (jump && jump_legal) || (state_nxt != state_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run || (state_nxt != state_r)) begin
      chk_count_r  <= '0;
      chk_loaded_r <= '0;
    end else begin
      chk_loaded_r <= chk_loaded_r | i_mse_load;
      if (i_frame_end) begin
        if (!(&chk_loaded_r) || !chk_all_low) chk_count_r <= '0;
        else if (chk_count_r != FRAMES_MAX) chk_count_r <= chk_count_r + FRAMES_W'(1);
      end
    end
  end

  // since the entry of the state: no boundary at which the link was ready,
  // READY_LIMIT unchanged, the limit boundary passed, a timeout raised
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || chk_entry) begin
      chk_clean_r        <= 1'b1;
      chk_limit_passed_r <= 1'b0;
      chk_limit_r        <= i_ready_limit;
      chk_timeout_seen_r <= 1'b0;
    end else begin
      chk_clean_r        <= chk_clean_r && !(boundary && chk_ready) && (i_ready_limit == chk_limit_r);
      chk_limit_passed_r <= chk_limit_passed_r ||
                            (boundary && 32'(frames_r) + 32'd1 == 32'(i_ready_limit));
      chk_timeout_seen_r <= chk_timeout_seen_r || o_ready_timeout;
    end
  end

  a_ready_reference :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_ready == (chk_ready && in_training));

  a_timeout_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_ready_timeout == (boundary && state_r == ST_EQUALIZER && i_ready_limit != '0 &&
                        32'(frames_r) + 32'd1 == 32'(i_ready_limit) && !chk_ready));

  // a not-ready equalizer state with the rule enabled is left only by a
  // command or a schedule, never on its dwell
  a_not_ready_no_dwell_move :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_run && state_r == ST_EQUALIZER && i_ready_enable && !chk_ready && !o_cmd_taken &&
    !o_sched_taken |=> state_r == ST_EQUALIZER);

  // the timeout is raised by the boundary at which the dwell count reaches
  // READY_LIMIT, so within the limit, while the link was never ready at a
  // boundary of the state and READY_LIMIT held since its entry
  a_timeout_within_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    state_r == ST_EQUALIZER && chk_clean_r && chk_limit_passed_r && i_ready_limit != '0 &&
    i_ready_limit == chk_limit_r |-> chk_timeout_seen_r);
`endif

endmodule
