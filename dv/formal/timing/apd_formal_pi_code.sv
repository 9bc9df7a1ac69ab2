// =============================================================================
// apd_formal_pi_code.sv : formal harness of the PI code step per frame
// =============================================================================

module apd_formal_pi_code
  import apd_pkg::*;
(
    input logic                                                      i_clk,
    input logic                                                      i_rst_n,
    input logic                                                      i_soft_rst,
    input logic                                                      i_flush_last,
    input logic                                                      i_en,
    input logic                                                      i_restore_busy,
    input train_state_e                                              i_state,
    input logic                                                      i_master,
    input logic                                                      i_freeze,
    input errq_t        [   NUM_PAIRS-1:0][LANES-1:0]                i_tent_err,
    input logic         [   NUM_PAIRS-1:0][LANES-1:0]                i_tent_valid,
    input logic         [   NUM_PAIRS-1:0][LANES-1:0][TIM_DEC_W-1:0] i_tent_level,
    input logic         [   NUM_PAIRS-1:0]                           i_tent_pam16,
    input logic         [   NUM_PAIRS-1:0]                           i_clip_active,
    input logic                                                      i_enable,
    input logic                                                      i_loop_freeze,
    input logic                                                      i_invert,
    input logic         [   NUM_PAIRS-1:0]                           i_pairs,
    input logic         [ TIM_SHIFT_W-1:0]                           i_kp,
    input logic         [ TIM_SHIFT_W-1:0]                           i_ki,
    input logic         [ TIM_DWELL_W-1:0]                           i_walk_train,
    input logic         [ TIM_DWELL_W-1:0]                           i_walk_data,
    input logic                                                      i_walk_hold,
    input logic                                                      i_manual_up,
    input logic                                                      i_manual_down,
    input logic                                                      i_code_load,
    input logic         [  TIM_CODE_W-1:0]                           i_code_value,
    input logic                                                      i_restore,
    input tim_state_t                                                i_restore_state
);

  // the loop steps at the end of enabled cycle 8F + 12, frame phase 4
  localparam logic [PHASE_W-1:0] STEP_PHASE = PHASE_W'(TIM_STEP_PHI);

  // ===========================================================================
  // Environment: resets, flush and cadence as the cadence unit makes them
  // ===========================================================================
  logic               started_r = 1'b0;
  logic               dp_rst_n_r;
  logic               dp_rst_n;
  logic               run_r;
  logic [PHASE_W-1:0] phi_r;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  assign dp_rst_n = i_rst_n && dp_rst_n_r;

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

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    assume (i_state <= ST_RETRAIN);
    assume (!(i_manual_up && i_manual_down));
  end

  // ===========================================================================
  // Device under test
  // ===========================================================================
  logic [TIM_CODE_W-1:0] code;

  apd_timing u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_dp_rst_n       (dp_rst_n),
      .i_en             (i_en),
      .i_phi            (phi_r),
      .i_run            (run_r),
      .i_restore_busy   (i_restore_busy),
      .i_state          (i_state),
      .i_master         (i_master),
      .i_freeze         (i_freeze),
      .i_tent_err       (i_tent_err),
      .i_tent_valid     (i_tent_valid),
      .i_tent_level     (i_tent_level),
      .i_tent_pam16     (i_tent_pam16),
      .i_clip_active    (i_clip_active),
      .i_enable         (i_enable),
      .i_loop_freeze    (i_loop_freeze),
      .i_invert         (i_invert),
      .i_pairs          (i_pairs),
      .i_kp             (i_kp),
      .i_ki             (i_ki),
      .i_walk_train     (i_walk_train),
      .i_walk_data      (i_walk_data),
      .i_walk_hold      (i_walk_hold),
      .i_manual_up      (i_manual_up),
      .i_manual_down    (i_manual_down),
      .o_manual_taken   (),
      .i_code_load      (i_code_load),
      .i_code_value     (i_code_value),
      .i_restore        (i_restore),
      .i_restore_state  (i_restore_state),
      .o_state          (),
      .o_pi_code        (code),
      .o_fraction       (),
      .o_coef           (),
      .o_lms_origin     (),
      .o_range_event    (),
      .o_phase_sat_event()
  );

  // ===========================================================================
  // Reference: the last clock's code, loads and step slot
  // ===========================================================================
  // A PI_CODE write and a restored timing state are loads, not steps. The code
  // after a load must equal the loaded value, and a load clock takes no step.
  // A restore loads the code on the master only and there wins over a write
  // in the same clock. On the slave a restore leaves the code as it is, and a
  // write in its clock loads it.
  logic                  live_prev_r = 1'b0;
  logic [TIM_CODE_W-1:0] code_prev_r;
  logic                  slot_prev_r;
  logic                  load_prev_r;
  logic [TIM_CODE_W-1:0] value_prev_r;
  logic                  restore_prev_r;
  logic                  master_prev_r;
  logic [TIM_CODE_W-1:0] restored_prev_r;

  always_ff @(posedge i_clk) begin
    live_prev_r     <= started_r && i_rst_n;
    code_prev_r     <= code;
    slot_prev_r     <= i_en && phi_r == STEP_PHASE;
    load_prev_r     <= i_code_load;
    value_prev_r    <= i_code_value;
    restore_prev_r  <= i_restore;
    master_prev_r   <= i_master;
    restored_prev_r <= i_restore_state.pi_code;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (live_prev_r) begin
      if (restore_prev_r && master_prev_r) begin
        assert (code == restored_prev_r);
      end else if (load_prev_r) begin
        assert (code == value_prev_r);
      end else if (restore_prev_r || !slot_prev_r) begin
        // outside the step slot, and in a restore clock on the slave, the
        // code holds
        assert (code == code_prev_r);
      end else begin
        // in the step slot it moves by one code at most, wrapping at 128
        assert (code == code_prev_r || code == code_prev_r + 1'b1 || code == code_prev_r - 1'b1);
      end
    end
  end

endmodule
