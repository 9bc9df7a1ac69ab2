// =============================================================================
// apd_lms_sched.sv : LMS phases, class enables, steps, gate and leaks
// =============================================================================

module apd_lms_sched
  import apd_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_en,
    input  logic [PHASE_W-1:0] i_phi,
    input  logic i_run,
    input  train_state_e i_state,
    input  logic i_retrain,
    // timing loop enabled and not frozen on the slave
    input  logic i_slave_loop,
    input  step_cfg_t [NUM_CLASSES-1:0] i_step_cfg,
    // canceller gate: MSE of each pair and level
    input  logic [3:0][19:0] i_mse,
    input  logic [19:0] i_gate_mse,
    // phases
    output logic [PHASE_W-1:0] o_canc_rd_phase,
    output logic [PHASE_W-1:0] o_canc_wr_phase,
    output logic [PHASE_W-1:0] o_tent_rd_phase,
    output logic [PHASE_W-1:0] o_tent_wr_phase,
    // tentative read phase of cycle E, registered
    output logic [PHASE_W-1:0] o_tent_phase,
    // class enables of the training state
    output logic o_echo_on,
    output logic o_next_on,
    output logic o_ffe_on,
    output logic o_dfe_on,
    output logic o_canc_track,
    output logic o_canc_residual,
    output logic o_canc_filtered,
    // FFE precursor hold, registered
    output logic o_ffe_pre_hold,
    // step shifts
    output logic [SHIFT_W-1:0] o_mu_echo,
    output logic [SHIFT_W-1:0] o_mu_next,
    output logic [SHIFT_W-1:0] o_mu_ffe,
    output logic [SHIFT_W-1:0] o_mu_window,
    // canceller gate of each pair, registered
    output logic [3:0] o_gate,
    // leak flags of each class, registered
    output logic [NUM_CLASSES-1:0] o_leak
);

  localparam int FFE_PRE_PHASES = FFE_PRE / LANES;

  // ===========================================================================
  // Phases
  // ===========================================================================
  // canceller errors arrive CANC_ERR_LAT = 20 cycles after their symbols
  logic [PHASE_W-1:0] canc_phase_r;
  logic [PHASE_W-1:0] canc_wr_phase_r;
  logic [PHASE_W-1:0] tent_phase_r;
  logic [PHASE_W-1:0] tent_wr_phase_r;

  assign o_canc_rd_phase = i_phi - PHASE_W'(CANC_ERR_LAT);
  assign o_tent_rd_phase = i_phi;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      canc_phase_r    <= o_canc_rd_phase;
      canc_wr_phase_r <= canc_phase_r;
      tent_phase_r    <= o_tent_rd_phase;
      tent_wr_phase_r <= tent_phase_r;
    end
  end

  assign o_canc_wr_phase = canc_wr_phase_r;
  assign o_tent_wr_phase = tent_wr_phase_r;
  assign o_tent_phase    = tent_phase_r;

  // ===========================================================================
  // Class enables and steps of the training state
  // ===========================================================================
  logic echo_on;
  logic next_on;
  logic ffe_on;
  logic dfe_on;
  logic canc_track;
  logic ffe_track;
  logic canc_residual;
  logic canc_filtered;

  always_comb begin
    echo_on       = 1'b0;
    next_on       = 1'b0;
    ffe_on        = 1'b0;
    dfe_on        = 1'b0;
    canc_track    = 1'b0;
    ffe_track     = 1'b0;
    canc_residual = 1'b0;
    case (i_state)
      ST_ECHO: begin
        echo_on       = 1'b1;
        canc_residual = 1'b1;
      end
      ST_XTALK: begin
        echo_on       = 1'b1;
        next_on       = 1'b1;
        canc_residual = 1'b1;
      end
      ST_EQUALIZER: begin
        echo_on    = 1'b1;
        next_on    = 1'b1;
        ffe_on     = 1'b1;
        dfe_on     = 1'b1;
        canc_track = 1'b1;
      end
      ST_DFE_EXPORT: begin
        echo_on    = 1'b1;
        next_on    = 1'b1;
        ffe_on     = 1'b1;
        canc_track = 1'b1;
      end
      ST_DATA: begin
        echo_on    = 1'b1;
        next_on    = 1'b1;
        ffe_on     = 1'b1;
        canc_track = 1'b1;
        ffe_track  = 1'b1;
      end
      default: ;
    endcase
  end

  assign canc_filtered = (i_state == ST_EQUALIZER) || (i_state == ST_DFE_EXPORT) ||
      (i_state == ST_DATA) || (i_state == ST_RETRAIN);

  // Hold the FFE precursor taps while the slave's loop runs. An adapting
  // precursor tap nulls the same precursor as the detector, and the loop and
  // the FFE then drift together.
  logic ffe_pre_hold;
  logic loop_state;

  assign loop_state = (i_state == ST_EQUALIZER) || (i_state == ST_DFE_EXPORT) ||
      (i_state == ST_DATA);
  assign ffe_pre_hold = i_slave_loop && loop_state && (int'(o_tent_rd_phase) < FFE_PRE_PHASES);

  logic ffe_pre_hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ffe_pre_hold_r <= 1'b0;
    else if (i_en) ffe_pre_hold_r <= ffe_pre_hold;
  end

  assign o_echo_on       = echo_on;
  assign o_next_on       = next_on;
  assign o_ffe_on        = ffe_on;
  assign o_dfe_on        = dfe_on;
  assign o_canc_track    = canc_track;
  assign o_canc_residual = canc_residual;
  assign o_canc_filtered = canc_filtered;
  assign o_ffe_pre_hold  = ffe_pre_hold_r;

  // ===========================================================================
  // Step shifts
  // ===========================================================================
  // Each error is scaled by the step of its class in cycle E and registered,
  // so the lanes take e_m and its multiples in E+1.
  logic [SHIFT_W-1:0] mu_echo;
  logic [SHIFT_W-1:0] mu_next;
  logic [SHIFT_W-1:0] mu_ffe;
  logic [SHIFT_W-1:0] mu_window;

  assign mu_echo = canc_track ? i_step_cfg[CLASS_ECHO].mu_track : i_step_cfg[CLASS_ECHO].mu_train;
  assign mu_next = canc_track ? i_step_cfg[CLASS_NEXT].mu_track : i_step_cfg[CLASS_NEXT].mu_train;
  assign mu_ffe = ffe_track ? i_step_cfg[CLASS_FFE].mu_track : i_step_cfg[CLASS_FFE].mu_train;
  assign mu_window = canc_track ? i_step_cfg[CLASS_WINDOW].mu_track :
                                  i_step_cfg[CLASS_WINDOW].mu_train;

  // Canceller gate. The MSE compare of cycle E is registered and picks the
  // gated scaled error in E+1, to keep the 20-bit compare off the shift path.
  logic       gate_state;
  logic [3:0] gate_nxt;
  logic [3:0] gate_r;

  // the engine takes the retrain state as the DFE-export state
  assign gate_state = ((i_state == ST_EQUALIZER) || (i_state == ST_DFE_EXPORT)) && !i_retrain;

  always_comb begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      gate_nxt[pair] = gate_state && (i_mse[pair] > i_gate_mse);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) gate_r <= '0;
    else if (i_en) gate_r <= gate_nxt;
  end

  assign o_mu_echo   = mu_echo;
  assign o_mu_next   = mu_next;
  assign o_mu_ffe    = mu_ffe;
  assign o_mu_window = mu_window;
  assign o_gate      = gate_r;

  // ===========================================================================
  // Leak schedule
  // ===========================================================================
  // A tap leaks in read cycle E when the low n bits of its frame count E >> 3
  // are zero, n = max(L - 12, 0), so one visit in 2^n leaks.
  logic [ LMS_CYCLE_W-1:0] cycle_r;
  logic [LMS_SPREAD_W-1:0] frame;
  logic [ NUM_CLASSES-1:0] leak_nxt;
  logic [ NUM_CLASSES-1:0] leak_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cycle_r <= '0;
    else if (!i_run) cycle_r <= '0;
    else if (i_en) cycle_r <= cycle_r + LMS_CYCLE_W'(1);
  end

  assign frame = cycle_r[LMS_CYCLE_W-1:PHASE_W];

  always_comb begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      logic [     SHIFT_W-1:0] field;
      logic [     SHIFT_W-1:0] spread;
      logic [LMS_SPREAD_W-1:0] mask;
      field = i_step_cfg[cls].leak;
      spread = (field > SHIFT_W'(LMS_LEAK_SHIFT)) ? field - SHIFT_W'(LMS_LEAK_SHIFT) : '0;
      mask = ~({LMS_SPREAD_W{1'b1}} << spread);
      leak_nxt[cls] = field != '0 && (frame & mask) == '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) leak_r <= '0;
    else if (i_en) leak_r <= leak_nxt;
  end

  assign o_leak = leak_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // leak flags against the rule, with a count of enabled cycles that never wraps
  longint                   enabled_cycles;
  logic   [NUM_CLASSES-1:0] leak_expect_nxt;
  logic   [NUM_CLASSES-1:0] leak_expect_r;

  function automatic logic leak_rule(input int field, input longint cycle);
    int spread;
    if (field == 0) return 1'b0;
    spread = (field > LMS_LEAK_SHIFT) ? field - LMS_LEAK_SHIFT : 0;
    return (cycle >>> PHASE_W) % (64'sd1 <<< spread) == 0;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_run) enabled_cycles <= 0;
    else if (i_en) enabled_cycles <= enabled_cycles + 1;
  end

  always_comb begin
    for (int cls = 0; cls < NUM_CLASSES; cls++) begin
      leak_expect_nxt[cls] = leak_rule(int'(i_step_cfg[cls].leak), enabled_cycles);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) leak_expect_r <= '0;
    else if (i_en) leak_expect_r <= leak_expect_nxt;
  end

  a_leak_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leak_r == leak_expect_r);

  a_ffe_pre_hold_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ffe_pre_hold_r |-> int'(tent_phase_r) < FFE_PRE_PHASES)
  else $error("FFE precursor hold outside the precursor slots");

  // canceller gate
  a_gate_states :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en && !gate_state |=> gate_r == '0)
  else $error("canceller gate outside the equalizer and DFE-export states");
endmodule
