// =============================================================================
// apd_timing_loop.sv : second-order timing loop and PI code
// =============================================================================

module apd_timing_loop
  import apd_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_dp_rst_n,
    input  logic                           i_en,
    input  logic         [    PHASE_W-1:0] i_phi,
    input  logic                           i_run,
    input  logic                           i_restore_busy,
    input  train_state_e                   i_state,
    input  logic signed  [  TIM_FRAME_W:0] i_frame_sum,
    input  logic signed  [  TIM_FRAME_W:0] i_frame_sum_neg,
    input  logic                           i_frame_lost,
    input  logic                           i_enable,
    input  logic                           i_freeze,
    input  logic                           i_invert,
    input  logic                           i_master,
    input  logic         [TIM_SHIFT_W-1:0] i_kp,
    input  logic         [TIM_SHIFT_W-1:0] i_ki,
    input  logic                           i_manual_up,
    input  logic                           i_manual_down,
    output logic                           o_manual_taken,
    input  logic                           i_code_load,
    input  logic         [ TIM_CODE_W-1:0] i_code_value,
    input  logic                           i_restore,
    input  logic         [ TIM_CODE_W-1:0] i_restore_code,
    input  logic signed  [ TIM_WRAP_W-1:0] i_restore_wrap,
    input  logic signed  [TIM_INTEG_W-1:0] i_restore_integ,
    output logic         [ TIM_CODE_W-1:0] o_code,
    output logic signed  [ TIM_WRAP_W-1:0] o_wrap_count,
    output logic signed  [TIM_INTEG_W-1:0] o_integrator,
    output logic signed  [            1:0] o_step
);

  // The integral path runs 2^TRAIN_GEAR times faster in the equalizer and
  // DFE-export states, because the FFE adapts at its training step there and
  // takes up any phase drift that the loop leaves behind. The top maps the
  // fast retrain state to the DFE-export state, so the loop never sees it.
  localparam int TRAIN_GEAR = 3;
  localparam int SCALED_W = TIM_FRAME_W + 1;
  localparam int GEARED_W = SCALED_W + TRAIN_GEAR;
  localparam int PROP_W = SCALED_W + 2 * TRAIN_GEAR;
  localparam int INTEG_SUM_W = GEARED_W + 1;
  localparam int TOTAL_W = PROP_W + 1;

  typedef logic signed [SCALED_W-1:0] scaled_t;
  typedef logic signed [GEARED_W-1:0] geared_t;
  typedef logic signed [PROP_W-1:0] prop_t;
  typedef logic signed [INTEG_SUM_W-1:0] integ_sum_t;
  typedef logic signed [TOTAL_W-1:0] total_t;
  typedef logic signed [TIM_ACC_W-1:0] acc_t;
  typedef logic signed [TIM_INTEG_W-1:0] integ_t;

  localparam scaled_t PROP_KNEE = scaled_t'(TIM_PROP_KNEE);
  localparam integ_sum_t INTEG_HI = integ_sum_t'(2 ** (TIM_INTEG_W - 1) - 1);
  localparam integ_sum_t INTEG_LO = -integ_sum_t'(2 ** (TIM_INTEG_W - 1));
  localparam total_t ONE_CODE = total_t'(2 ** TIM_ACC_FRAC);
  localparam total_t ACC_HI = total_t'(2 ** TIM_ACC_FRAC - 1);
  localparam total_t ACC_LO = -total_t'(2 ** TIM_ACC_FRAC);
  localparam logic [TIM_CODE_W-1:0] CODE_TOP = '1;

  logic stage_filter;
  logic stage_sum;
  logic stage_step;

  assign stage_filter = i_en && (i_phi == PHASE_W'(TIM_SUM_PHI));
  assign stage_sum    = i_en && (i_phi == PHASE_W'(TIM_SUM_PHI + 1));
  assign stage_step   = i_en && (i_phi == PHASE_W'(TIM_STEP_PHI));

  // ===========================================================================
  // Integrator and proportional term
  // ===========================================================================
  logic       training_or_data;
  logic       training;
  logic       whole_gear;
  logic       loop_enabled;
  logic       run_nxt;
  logic       coast_nxt;
  scaled_t    scaled;
  scaled_t    limited;
  scaled_t    excess;
  geared_t    boosted;
  prop_t      lost_sum;
  prop_t      prop_source;
  geared_t    geared;
  integ_sum_t integ_sum;
  integ_t     integ_nxt;
  logic       run_r;
  logic       coast_r;
  logic       master_r;
  prop_t      prop_r;
  integ_t     integ_r;

  always_comb begin
    case (i_state)
      ST_EQUALIZER, ST_DFE_EXPORT, ST_DATA: training_or_data = 1'b1;
      default:                              training_or_data = 1'b0;
    endcase
  end

  assign training     = (i_state == ST_EQUALIZER) || (i_state == ST_DFE_EXPORT);
  assign loop_enabled = i_run && i_enable && !i_freeze && training_or_data;
  assign run_nxt      = loop_enabled && !i_restore_busy;
  assign scaled       = i_invert ? i_frame_sum_neg : i_frame_sum;

  // A slave coasts on its integrator while a restore runs. Its partner keeps
  // drifting through the restore, and the detector is not used while the
  // equalizer is reloaded. The master holds.
  assign coast_nxt    = loop_enabled && i_restore_busy && !i_master;

  // training gear
  assign geared       = training ? geared_t'(scaled) <<< TRAIN_GEAR : geared_t'(scaled);

  // The master holds its integrator, so in training its proportional term
  // takes the gear on the part of the sum beyond the knee. Near lock the sum
  // stays inside the knee and the gain is the plain one, because at long reach
  // the FFE precursors and a faster loop drift together.
  always_comb begin
    if (scaled > PROP_KNEE) limited = PROP_KNEE;
    else if (scaled < -PROP_KNEE) limited = -PROP_KNEE;
    else limited = scaled;
  end

  assign excess = scaled - limited;
  assign boosted = geared_t'(limited) + (geared_t'(excess) <<< TRAIN_GEAR);

  // A lost frame takes the square of the gear on the whole sum. Half a UI
  // from the partner the PAM2 eye is closed and the sum has an unstable null,
  // which the plain gain leaves only after about 1,500 frames.
  assign whole_gear = i_master && training && i_frame_lost;
  assign lost_sum = prop_t'(scaled) <<< (2 * TRAIN_GEAR);

  always_comb begin
    if (whole_gear) prop_source = lost_sum;
    else if (i_master && training) prop_source = prop_t'(boosted);
    else prop_source = prop_t'(scaled);
  end

  always_comb begin
    integ_sum = integ_sum_t'(integ_r) + (integ_sum_t'(geared) >>> i_ki);
    if (integ_sum > INTEG_HI) integ_nxt = integ_t'(INTEG_HI);
    else if (integ_sum < INTEG_LO) integ_nxt = integ_t'(INTEG_LO);
    else integ_nxt = integ_t'(integ_sum);
  end

  always_ff @(posedge i_clk) begin
    if (!i_dp_rst_n) begin
      run_r    <= 1'b0;
      coast_r  <= 1'b0;
      master_r <= 1'b0;
      prop_r   <= '0;
    end else if (stage_filter) begin
      run_r    <= run_nxt;
      coast_r  <= coast_nxt;
      master_r <= i_master;
      prop_r   <= coast_nxt ? prop_t'(0) : prop_source >>> i_kp;
    end
  end

  // ===========================================================================
  // Phase accumulator sum
  // ===========================================================================
  acc_t   acc_r;
  total_t total_r;

  always_ff @(posedge i_clk) begin
    if (!i_dp_rst_n) total_r <= '0;
    else if (stage_sum) begin
      total_r <= total_t'(acc_r) + total_t'(prop_r) + (master_r ? total_t'(0) : total_t'(integ_r));
    end
  end

  // ===========================================================================
  // Loop step, manual step and code
  // ===========================================================================
  logic signed [1:0] loop_step;
  logic signed [1:0] manual_step;
  logic signed [1:0] step;
  logic              advance;
  logic              manual_pending;
  total_t            residue;
  acc_t              acc_clamped;
  acc_t              acc_stepped;

  always_comb begin
    loop_step = 2'sd0;
    residue   = total_r;
    if (total_r >= ONE_CODE) begin
      loop_step = 2'sd1;
      residue   = total_r - ONE_CODE;
    end else if (total_r < -ONE_CODE) begin
      loop_step = -2'sd1;
      residue   = total_r + ONE_CODE;
    end
  end

  always_comb begin
    if (total_r > ACC_HI) acc_clamped = acc_t'(ACC_HI);
    else if (total_r < ACC_LO) acc_clamped = acc_t'(ACC_LO);
    else acc_clamped = acc_t'(total_r);
    if (residue > ACC_HI) acc_stepped = acc_t'(ACC_HI);
    else if (residue < ACC_LO) acc_stepped = acc_t'(ACC_LO);
    else acc_stepped = acc_t'(residue);
  end

  assign advance        = stage_step && (run_r || coast_r);
  assign manual_pending = i_manual_up ^ i_manual_down;
  assign manual_step    = i_manual_up ? 2'sd1 : -2'sd1;
  assign o_manual_taken = stage_step && i_run && manual_pending;

  always_comb begin
    step = 2'sd0;
    if (o_manual_taken) step = manual_step;
    else if (advance) step = loop_step;
  end

  // The slave's recovered clock follows the partner, so its saved code and
  // wrap count are stale by the partner's drift since the save and only the
  // master loads them. Both roles load the saved integrator, which still
  // holds the partner's offset after a soft reset has cleared the tracked one.
  logic restore_load;

  assign restore_load = i_restore && i_master;

  // Accumulator and integrator sit on the datapath reset.
  always_ff @(posedge i_clk) begin
    if (!i_dp_rst_n) begin
      acc_r   <= '0;
      integ_r <= '0;
    end else if (i_restore) begin
      if (i_master) acc_r <= '0;
      integ_r <= i_restore_integ;
    end else begin
      if (advance) acc_r <= o_manual_taken ? acc_clamped : acc_stepped;
      if (stage_filter && run_nxt && !i_master) integ_r <= integ_nxt;
    end
  end

  // The code drives the AFE, so only the hard reset returns it to zero.
  logic        [TIM_CODE_W-1:0] code_r;
  logic signed [TIM_WRAP_W-1:0] wrap_r;
  logic        [TIM_CODE_W-1:0] code_stepped;
  logic                         step_applied;

  assign code_stepped = code_r + TIM_CODE_W'(step);
  assign step_applied = (step != 2'sd0) && !i_code_load && !i_restore;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_r <= '0;
      wrap_r <= '0;
    end else if (restore_load) begin
      code_r <= i_restore_code;
      wrap_r <= i_restore_wrap;
    end else if (i_code_load) begin
      code_r <= i_code_value;
    end else if (step_applied) begin
      code_r <= code_stepped;
      if (step > 0 && code_r == CODE_TOP) wrap_r <= wrap_r + TIM_WRAP_W'(1);
      if (step < 0 && code_r == '0) wrap_r <= wrap_r - TIM_WRAP_W'(1);
    end
  end

  assign o_code       = code_r;
  assign o_wrap_count = wrap_r;
  assign o_integrator = integ_r;
  assign o_step       = step_applied ? step : 2'sd0;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_step_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_step != 2'sd0) |-> stage_step)
  else $error("code step outside the update cycle");

  a_code_step_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_code_load && !i_restore |=> (code_r - $past(
      code_r
  )) inside {7'd0, 7'd1, 7'h7F})
  else $error("code moved by more than one");

  a_integrator_master_hold :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n)
      stage_filter && i_master && !i_restore |=> $stable(
      integ_r
  ))
  else $error("integrator moved on the master");

  a_master_restore_busy_hold :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n)
      stage_filter && i_restore_busy && i_master |=> !run_r && !coast_r)
  else $error("master loop moves while a restore runs");

  a_coast_holds_integrator :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n) stage_filter && coast_nxt |=> $stable(
      integ_r
  ) && prop_r == '0)
  else $error("coasting frame moved the integrator or kept a proportional term");

  a_coast_slave_restore :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n)
      stage_filter && (i_master || !i_restore_busy) |=> !coast_r)
  else $error("loop coasts on the master or without a restore");

  a_run_or_coast :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n) !(run_r && coast_r))
  else $error("loop both runs and coasts");

  a_slave_restore_keeps :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n) i_restore && !i_master |=> $stable(
      acc_r
  ) && $stable(
      wrap_r
  ) && integ_r == $past(
      i_restore_integ
  ))
  else $error("slave restore changed the accumulator or wrap count, or missed the integrator");

  a_prop_plain_near_lock :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n)
      stage_filter && !coast_nxt && !whole_gear && (!(i_master && training) || excess == '0) |=>
      prop_r == (prop_t'($past(
      scaled
  )) >>> $past(
      i_kp
  )))
  else $error("proportional term differs from the plain gain near lock or off training");

  a_prop_whole_when_lost :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n)
      stage_filter && !coast_nxt && whole_gear |=> prop_r == ((prop_t'($past(
      scaled
  )) <<< (2 * TRAIN_GEAR)) >>> $past(
      i_kp
  )))
  else $error("lost training frame on the master without the squared gear");

  a_master_restore_loads :
  assert property (@(posedge i_clk) disable iff (!i_dp_rst_n)
      i_restore && i_master |=> acc_r == '0 && integ_r == $past(
      i_restore_integ
  ) && code_r == $past(
      i_restore_code
  ) && wrap_r == $past(
      i_restore_wrap
  ))
  else $error("restore did not load the saved timing on the master");

endmodule
