// =============================================================================
// apd_formal_walk.sv : formal harness of the reference walk
// =============================================================================

module apd_formal_walk
  import apd_pkg::*;
(
    input logic                            i_clk,
    input logic                            i_rst_n,
    input logic                            i_en,
    input logic         [     PHASE_W-1:0] i_phi,
    input train_state_e                    i_state,
    input logic                            i_master,
    input logic signed  [             1:0] i_step,
    input logic         [ TIM_DWELL_W-1:0] i_walk_train,
    input logic         [ TIM_DWELL_W-1:0] i_walk_data,
    input logic                            i_walk_hold,
    input logic                            i_restore,
    input logic signed  [ TIM_PHASE_W-1:0] i_restore_phase,
    input logic signed  [   TIM_REF_W-1:0] i_restore_ref,
    input logic signed  [TIM_ORIGIN_W-1:0] i_restore_origin
);

  typedef logic signed [TIM_REF_W-1:0] ref_t;

  // ===========================================================================
  // Design
  // ===========================================================================
  logic signed [TIM_PHASE_W-1:0] phase;
  ref_t                          ref_phase;

  apd_phase_track u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_en             (i_en),
      .i_phi            (i_phi),
      .i_state          (i_state),
      .i_master         (i_master),
      .i_step           (i_step),
      .i_walk_train     (i_walk_train),
      .i_walk_data      (i_walk_data),
      .i_walk_hold      (i_walk_hold),
      .i_restore        (i_restore),
      .i_restore_phase  (i_restore_phase),
      .i_restore_ref    (i_restore_ref),
      .i_restore_origin (i_restore_origin),
      .o_phase          (phase),
      .o_ref_phase      (ref_phase),
      .o_origin         (),
      .o_fraction       (),
      .o_fraction_nxt   (),
      .o_range_event    (),
      .o_phase_sat_event()
  );

  // ===========================================================================
  // Reference: the last clock's walk cycle, hold and target
  // ===========================================================================
  logic started_r = 1'b0;
  logic live_prev_r;
  logic cleared;
  logic walk_prev_r;
  logic quiet_prev_r;
  logic hold_prev_r;
  ref_t ref_prev_r;
  ref_t target_prev_r;

  always_comb begin
    case (i_state)
      ST_SILENT, ST_ECHO, ST_XTALK: cleared = 1'b1;
      default:                      cleared = !i_master;
    endcase
  end

  always_ff @(posedge i_clk) begin
    started_r     <= 1'b1;
    live_prev_r   <= started_r && i_rst_n && !i_restore;
    walk_prev_r   <= i_en && !cleared && i_phi == PHASE_W'(TIM_STEP_PHI);
    quiet_prev_r  <= !i_en || (!cleared && i_phi != PHASE_W'(TIM_STEP_PHI));
    hold_prev_r   <= i_walk_hold;
    ref_prev_r    <= ref_phase;
    target_prev_r <= {phase, TIM_SUB_W'(0)};
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (started_r && i_rst_n && live_prev_r) begin
      if (quiet_prev_r || (walk_prev_r && hold_prev_r)) begin
        // outside a walk cycle and while held the reference stays
        assert (ref_phase == ref_prev_r);
      end else if (walk_prev_r) begin
        // in a walk cycle it moves by one sixteenth towards 16 P at most
        assert (ref_phase == ref_prev_r ||
                (ref_phase == ref_prev_r + ref_t'(1) && target_prev_r > ref_prev_r) ||
                (ref_phase == ref_prev_r - ref_t'(1) && target_prev_r < ref_prev_r));
      end
    end
  end

endmodule
