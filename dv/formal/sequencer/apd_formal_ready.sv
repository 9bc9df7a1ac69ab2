// =============================================================================
// apd_formal_ready.sv : formal harness of the readiness rule and READY_TIMEOUT
// =============================================================================

module apd_formal_ready
  import apd_pkg::*;
(
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic                                 i_soft_rst,
    input logic                                 i_flush_last,
    input logic                                 i_en,
    input logic        [                  31:0] i_symbol_count,
    input logic        [        ST_DATA:0][15:0] i_dwell,
    input logic        [                  15:0] i_agc_dwell,
    input logic        [     AGC_RESTART_W-1:0] i_agc_restart,
    input logic                                 i_master,
    input logic                                 i_tim_enable,
    input logic                                 i_code_step,
    input logic                                 i_cmd_go,
    input logic        [                   2:0] i_cmd_target,
    input logic                                 i_sched_armed,
    input logic        [                   2:0] i_sched_target,
    input logic        [                  31:0] i_sched_symbol,
    input logic        [                   1:0] i_retrain_mode,
    input logic        [                  15:0] i_retrain_dwell,
    input logic        [                   2:0] i_bank_valid,
    input logic                                 i_save_busy,
    input logic                                 i_restore_busy,
    input logic        [NUM_PAIRS-1:0][   19:0] i_mse,
    input logic        [NUM_PAIRS-1:0]          i_mse_load,
    // bus of the register block: READY_CTRL, READY_MSE, READY_LIMIT or another
    // register, and the W1C clear of STATUS.READY_TIMEOUT
    input logic        [                   1:0] i_reg_select,
    input logic                                 i_write,
    input logic        [        APB_DATA_W-1:0] i_pwdata,
    input logic        [      APB_DATA_W/8-1:0] i_pstrb,
    input logic                                 i_timeout_clear
);

  localparam int INDEX_W = APB_ADDR_W - 2;
  localparam logic [INDEX_W-1:0] IDX_READY_CTRL = INDEX_W'('h0D4 >> 2);
  localparam logic [INDEX_W-1:0] IDX_READY_MSE = INDEX_W'('h0D8 >> 2);
  localparam logic [INDEX_W-1:0] IDX_READY_LIMIT = INDEX_W'('h0DC >> 2);
  localparam logic [INDEX_W-1:0] IDX_GATE_CTRL = INDEX_W'('h0E0 >> 2);
  localparam logic [15:0] COUNT_MAX = '1;

  // ===========================================================================
  // Environment: resets, flush and cadence as the cadence unit makes them
  // ===========================================================================
  logic               started_r = 1'b0;
  logic               dp_rst_n_r;
  logic               run_r;
  logic [PHASE_W-1:0] phi_r;
  logic               frame_end;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dp_rst_n_r <= 1'b0;
      run_r      <= 1'b0;
      phi_r      <= '0;
    end else begin
      dp_rst_n_r <= !i_soft_rst;
      run_r      <= !i_soft_rst && dp_rst_n_r && (run_r || i_flush_last);
      if (!dp_rst_n_r) phi_r <= '0;
      else if (i_en) phi_r <= phi_r + PHASE_W'(1);
    end
  end

  assign frame_end = i_en && phi_r == PHASE_W'(FRAME_CYCLES - 1);

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    assume (!(i_save_busy && i_restore_busy));
  end

  // ===========================================================================
  // Devices under test
  // ===========================================================================
  logic [INDEX_W-1:0] index;
  logic               ready_enable;
  logic [     15:0]   ready_frames;
  logic [     19:0]   ready_mse;
  logic [     15:0]   ready_limit;
  logic [      2:0]   state;
  logic               cmd_taken;
  logic               sched_taken;
  logic               ready;
  logic               ready_timeout;
  logic               timeout_status;

  always_comb begin
    unique case (i_reg_select)
      2'd0:    index = IDX_READY_CTRL;
      2'd1:    index = IDX_READY_MSE;
      2'd2:    index = IDX_READY_LIMIT;
      default: index = IDX_GATE_CTRL;
    endcase
  end

  apd_sequencer u_sequencer (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_en           (i_en),
      .i_run          (run_r),
      .i_frame_end    (frame_end),
      .i_symbol_count (i_symbol_count),
      .i_dwell        (i_dwell),
      .i_agc_dwell    (i_agc_dwell),
      .i_agc_restart  (i_agc_restart),
      .i_master       (i_master),
      .i_tim_enable   (i_tim_enable),
      .i_code_step    (i_code_step),
      .i_cmd_go       (i_cmd_go),
      .i_cmd_target   (i_cmd_target),
      .i_sched_armed  (i_sched_armed),
      .i_sched_target (i_sched_target),
      .i_sched_symbol (i_sched_symbol),
      .i_retrain_mode (i_retrain_mode),
      .i_retrain_dwell(i_retrain_dwell),
      .i_bank_valid   (i_bank_valid),
      .i_save_busy    (i_save_busy),
      .i_restore_busy (i_restore_busy),
      .o_restore_start(),
      .o_restore_bank (),
      .o_empty_err    (),
      .o_retrain_leave(),
      .o_state        (state),
      .o_agc_active   (),
      .o_cmd_taken    (cmd_taken),
      .o_sched_taken  (sched_taken),
      .o_cmd_err      (),
      .i_ready_enable (ready_enable),
      .i_ready_frames (ready_frames),
      .i_ready_mse    (ready_mse),
      .i_ready_limit  (ready_limit),
      .i_mse          (i_mse),
      .i_mse_load     (i_mse_load),
      .o_ready        (ready),
      .o_ready_timeout(ready_timeout)
  );

  apd_regs_train u_regs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_soft_rst      (i_soft_rst),
      .i_index         (index),
      .i_write         (i_write),
      .i_pwdata        (i_pwdata),
      .i_pstrb         (i_pstrb),
      .o_read_word     (),
      .o_mapped        (),
      .o_read_only     (),
      .o_ready_enable  (ready_enable),
      .o_ready_frames  (ready_frames),
      .o_ready_mse     (ready_mse),
      .o_ready_limit   (ready_limit),
      .o_gate_shift    (),
      .o_gate_mse      (),
      .i_timeout_event (ready_timeout),
      .i_timeout_clear (i_timeout_clear),
      .o_timeout_status(timeout_status)
  );

  // ===========================================================================
  // Reference: requests at the frame boundary (Section 10 of the specification)
  // ===========================================================================
  // A request for state 6 waits while a save runs and leaves the boundary
  // unused. A command wins over a due schedule.
  logic       sched_due;
  logic [2:0] target;
  logic       held;
  logic       boundary;
  logic       cmd_ref;
  logic       sched_ref;
  logic       jump_legal;

  assign sched_due  = i_sched_armed && (i_symbol_count >= i_sched_symbol);
  assign target     = i_cmd_go ? i_cmd_target : i_sched_target;
  assign held       = i_save_busy && (i_cmd_go || sched_due) && target == 3'(ST_RETRAIN);
  assign boundary   = run_r && frame_end && !held;
  assign cmd_ref    = boundary && i_cmd_go;
  assign sched_ref  = boundary && !i_cmd_go && sched_due;
  assign jump_legal = (cmd_ref || sched_ref) && target != 3'd7;

  // ===========================================================================
  // Reference: readiness count R, the loads and the dwell count of the state
  // ===========================================================================
  // Each count is kept as its candidate for the next clock, and cleared there
  // when the state code changed in that clock or the block was not running,
  // so the reference sees only the state code, never the sequencer's next
  // state.
  logic        all_at_or_below;
  logic [15:0] count_cand_r;
  logic [NUM_PAIRS-1:0] loaded_cand_r;
  logic [15:0] frames_cand_r;
  logic [ 2:0] state_prev_r;
  logic        run_prev_r;
  logic        entry_r;
  logic        cleared;
  logic [15:0] count;
  logic [NUM_PAIRS-1:0] loaded;
  logic [15:0] frames;
  logic        ready_ref;
  logic        in_training;

  always_comb begin
    all_at_or_below = 1'b1;
    for (int p = 0; p < NUM_PAIRS; p++) if (i_mse[p] > ready_mse) all_at_or_below = 1'b0;
  end

  assign cleared     = !run_prev_r || (state != state_prev_r);
  assign count       = cleared ? '0 : count_cand_r;
  assign loaded      = cleared ? '0 : loaded_cand_r;
  assign frames      = (cleared || entry_r) ? '0 : frames_cand_r;
  assign ready_ref   = count >= ready_frames;
  assign in_training = state == 3'(ST_EQUALIZER) || state == 3'(ST_DFE_EXPORT) ||
                       state == 3'(ST_RETRAIN);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_cand_r  <= '0;
      loaded_cand_r <= '0;
      frames_cand_r <= '0;
      state_prev_r  <= 3'(ST_SILENT);
      run_prev_r    <= 1'b0;
      entry_r       <= 1'b0;
    end else begin
      state_prev_r  <= state;
      run_prev_r    <= run_r;
      // a legal command or schedule enters its state again
      entry_r       <= jump_legal;
      loaded_cand_r <= loaded | i_mse_load;
      count_cand_r  <= count;
      if (frame_end) begin
        if (&loaded && all_at_or_below) count_cand_r <= (count == COUNT_MAX) ? count : count + 16'd1;
        else count_cand_r <= '0;
      end
      // the retrain dwell counts from the end of the restore
      frames_cand_r <= frames;
      if (boundary && state == 3'(ST_RETRAIN) && i_restore_busy) frames_cand_r <= '0;
      else if (boundary && frames != COUNT_MAX) frames_cand_r <= frames + 16'd1;
    end
  end

  // ===========================================================================
  // Reference: READY_TIMEOUT and its sticky bit
  // ===========================================================================
  // The timeout is due at the boundary of the equalizer state at which the
  // dwell count reaches READY_LIMIT with the link not ready. The STATUS bit is
  // set in the next clock, a set wins over a W1C clear, and the soft reset
  // clears it.
  logic        timeout_ref;
  logic        bit_due_r;
  logic        stay_due_r;
  logic        eq_since_r;
  logic        limit_miss_r;

  assign timeout_ref = boundary && state == 3'(ST_EQUALIZER) && ready_limit != '0 &&
                       17'(frames) + 17'd1 == 17'(ready_limit) && !ready_ref;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bit_due_r  <= 1'b0;
      stay_due_r <= 1'b0;
    end else begin
      bit_due_r  <= !i_soft_rst && (timeout_ref || (bit_due_r && !i_timeout_clear));
      // not ready in the equalizer state with the rule enabled, and no
      // command or schedule taken
      stay_due_r <= run_r && state == 3'(ST_EQUALIZER) && ready_enable && !ready_ref &&
                    !cmd_ref && !sched_ref;
    end
  end

  // Within the limit: while the equalizer state runs with READY_LIMIT
  // unchanged since its entry, with no W1C clear of the bit, no soft reset and
  // no boundary at which the link was ready, the bit reads as set from the
  // clock after the boundary at which the dwell count reaches READY_LIMIT.
  // That boundary is recorded by the reference, which counts the boundaries
  // since the entry itself.
  logic [15:0] limit_entry_r;
  logic        clean_r;
  logic        limit_passed_r;
  logic        limit_boundary;

  assign limit_boundary = boundary && 17'(frames) + 17'd1 == 17'(ready_limit);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clean_r        <= 1'b0;
      limit_passed_r <= 1'b0;
      limit_entry_r  <= '0;
    end else if (cleared || entry_r) begin
      // the first clock of a state: start the record with this clock's events
      clean_r        <= !i_timeout_clear && !i_soft_rst && !(boundary && ready_ref);
      limit_passed_r <= limit_boundary;
      limit_entry_r  <= ready_limit;
    end else begin
      clean_r        <= clean_r && !i_timeout_clear && !i_soft_rst && !(boundary && ready_ref) &&
                        ready_limit == limit_entry_r;
      limit_passed_r <= limit_passed_r || limit_boundary;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (started_r && i_rst_n) begin
      // the boundary's requests are taken as the reference takes them
      assert (cmd_taken == cmd_ref);
      assert (sched_taken == sched_ref);
      // STATE.READY is the reference readiness in the training states
      assert (ready == (ready_ref && in_training));
      // READY_TIMEOUT is raised exactly at the limit boundary when not ready
      assert (ready_timeout == timeout_ref);
      // a not-ready equalizer state with the rule enabled never advances
      if (stay_due_r) assert (state == 3'(ST_EQUALIZER));
      // the sticky bit reads as set from the clock after the event until a
      // W1C clear or a soft reset
      assert (timeout_status == bit_due_r);
      // within the programmed limit
      if (state == 3'(ST_EQUALIZER) && !cleared && !entry_r && clean_r &&
          ready_limit != '0 && ready_limit == limit_entry_r && limit_passed_r)
        assert (timeout_status);
    end
  end

endmodule
