// =============================================================================
// apd_formal_window.sv : formal harness of window changes against pending access
// =============================================================================

module apd_formal_window
  import apd_pkg::*;
(
    input logic                                         i_clk,
    input logic                                         i_rst_n,
    input logic                                         i_soft_rst,
    input logic                                         i_flush_last,
    input logic                                         i_en,
    input train_state_e                                 i_state,
    input logic         [WIN_ENGINES-1:0]               i_manual_req,
    input logic         [WIN_ENGINES-1:0][WIN_LAG_W-1:0] i_manual_lag,
    input logic                                         i_cmd_req,
    input win_op_e                                      i_cmd_op,
    input logic         [  WIN_IDX_W-1:0]               i_cmd_src,
    input logic         [  WIN_IDX_W-1:0]               i_cmd_dst,
    input logic                                         i_acc_pending,
    input logic         [            7:0]               i_shadow_dwell,
    input logic         [WIN_ENGINES-1:0]               i_place_req,
    input logic         [WIN_ENGINES-1:0][WIN_LAG_W-1:0] i_place_lag,
    input logic                                         i_move_req,
    input logic         [  WIN_LAG_W-1:0]               i_move_lag,
    input logic         [  WIN_IDX_W-1:0]               i_move_victim,
    input logic                                         i_move_cancel
);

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
  end

  // ===========================================================================
  // Device under test, with the filters and the shadow error as black boxes
  // ===========================================================================
  logic [WIN_ENGINES-1:0] manual_taken;
  logic                   cmd_taken;
  logic                   place_taken;
  logic                   move_taken;
  logic [  WIN_IDX_W-1:0] shadow;
  logic [WIN_ENGINES-1:0] settling;
  logic                   move_done;

  apd_window_pair u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (dp_rst_n),
      .i_en            (i_en),
      .i_phi           (phi_r),
      .i_run           (run_r),
      .i_state         (i_state),
      .i_stream        ('0),
      .o_lag           (),
      .o_y             (),
      .i_ffe_coef      ('0),
      .i_gain          ('0),
      .i_canc_err      ('0),
      .o_shadow_err    (),
      .i_lms_rd_phase  (phi_r),
      .o_lms_rd_coef   (),
      .o_lms_slot      (),
      .o_lms_rd_index  (),
      .o_lms_err_par   (),
      .o_lms_regr_block(),
      .o_lms_upd_en    (),
      .o_lms_shadow    (),
      .o_lms_force     (),
      .o_lms_force_data(),
      .i_lms_wr_en     ('0),
      .i_lms_wr_coef   ('0),
      .i_manual_req    (i_manual_req),
      .i_manual_lag    (i_manual_lag),
      .o_manual_taken  (manual_taken),
      .i_cmd_req       (i_cmd_req),
      .i_cmd_op        (i_cmd_op),
      .i_cmd_src       (i_cmd_src),
      .i_cmd_dst       (i_cmd_dst),
      .o_cmd_taken     (cmd_taken),
      .o_cmd_err       (),
      .i_acc_pending   (i_acc_pending),
      .i_shadow_dwell  (i_shadow_dwell),
      .i_place_req     (i_place_req),
      .i_place_lag     (i_place_lag),
      .o_place_taken   (place_taken),
      .i_move_req      (i_move_req),
      .i_move_lag      (i_move_lag),
      .i_move_victim   (i_move_victim),
      .o_move_taken    (move_taken),
      .i_move_cancel   (i_move_cancel),
      .o_shadow        (shadow),
      .o_victim        (),
      .o_settling      (settling),
      .o_move_busy     (),
      .o_move_done     (move_done),
      .o_move_cancelled()
  );

  // ===========================================================================
  // Reference: the boundary of the last clock, held while pending
  // ===========================================================================
  logic                   held_prev_r;
  logic [  WIN_IDX_W-1:0] shadow_prev_r;
  logic [WIN_ENGINES-1:0] settling_prev_r;

  always_ff @(posedge i_clk) begin
    held_prev_r     <= dp_rst_n && i_en && phi_r == PHASE_W'(FRAME_CYCLES - 1) && i_acc_pending;
    shadow_prev_r   <= shadow;
    settling_prev_r <= settling;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (started_r && dp_rst_n) begin
      // nothing is taken at a boundary held by a pending access
      if (i_en && phi_r == PHASE_W'(FRAME_CYCLES - 1) && i_acc_pending) begin
        assert (!cmd_taken && manual_taken == '0 && !place_taken && !move_taken);
      end
      // and nothing starts from it: no swap, no engine begins to settle
      if (held_prev_r) begin
        assert (shadow == shadow_prev_r);
        assert (!move_done);
        assert ((settling & ~settling_prev_r) == '0);
      end
    end
  end

endmodule
