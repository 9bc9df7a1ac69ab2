// =============================================================================
// apd_lms_win.sv : window LMS lanes of one pair
// =============================================================================

module apd_lms_win
  import apd_pkg::*;
(
    input  logic                                                                    i_clk,
    input  logic                                                                    i_rst_n,
    input  logic                                                                    i_en,
    input  logic                                                                    i_wr_gate,
    // read cycle E
    input  logic                                                                    i_win_on,
    input  logic                                                                    i_shadow_on,
    input  logic      [           LANES-1:0]                                        i_err_ok,
    input  errq_t     [           LANES-1:0]                                        i_shadow_err,
    input  regq_t     [REGR_BLOCKS_FULL-1:0]                                        i_regr,
    input  lms_coef_t [     WIN_ENGINES-1:0][WIN_BLOCKS-1:0][1:0]                   i_rd_coef,
    input  logic      [     WIN_ENGINES-1:0][WIN_BLOCKS-1:0][1:0]                   i_slot,
    input  logic      [     WIN_ENGINES-1:0][           1:0]                        i_err_par,
    input  logic      [     WIN_ENGINES-1:0][WIN_BLOCKS-1:0][1:0][PLACER_BIN_W-1:0] i_regr_block,
    input  logic      [     WIN_ENGINES-1:0]                                        i_upd_en,
    input  logic      [     WIN_ENGINES-1:0]                                        i_shadow,
    input  logic      [     WIN_ENGINES-1:0][WIN_BLOCKS-1:0][1:0]                   i_force,
    input  lms_coef_t [     WIN_ENGINES-1:0][WIN_BLOCKS-1:0][1:0]                   i_force_coef,
    input  errq_t     [           LANES-1:0]                                        i_canc_err,
    input  logic      [         SHIFT_W-1:0]                                        i_mu_active,
    input  logic      [         SHIFT_W-1:0]                                        i_mu_shadow,
    input  logic      [                 3:0]                                        i_gate_shift,
    // cycle E+1, held from E
    input  logic                                                                    i_gate,
    input  logic      [          LFSR_W-1:0]                                        i_lfsr_state,
    input  logic                                                                    i_leak,
    input  logic      [     WIN_ENGINES-1:0][WIN_BLOCKS-1:0][1:0]                   i_acc_wr,
    input  lms_coef_t [     WIN_ENGINES-1:0][WIN_BLOCKS-1:0][1:0]                   i_acc_wdata,
    // write cycle E+2
    output logic      [     WIN_ENGINES-1:0][WIN_BLOCKS-1:0][1:0]                   o_wr_en,
    output lms_coef_t [     WIN_ENGINES-1:0][WIN_BLOCKS-1:0][1:0]                   o_wr_coef,
    output logic                                                                    o_sat
);

  localparam int WIN_COEF_STORED_W = WIN_COEF_W + COEF_XFRAC;


  // ===========================================================================
  // Read cycle E: enables, regressors and error selects
  // ===========================================================================
  logic  [WIN_ENGINES-1:0][           1:0]      group_ok;
  logic  [WIN_ENGINES-1:0][WIN_BLOCKS-1:0][1:0] upd_r;
  regq_t [WIN_ENGINES-1:0][WIN_BLOCKS-1:0][1:0] regr_r;
  logic  [WIN_ENGINES-1:0][           1:0]      err_par_r;
  logic  [WIN_ENGINES-1:0]                      shadow_r;

  // state, role, settle and error of one engine and tap parity
  always_comb begin
    for (int engine = 0; engine < WIN_ENGINES; engine++) begin
      for (int tp = 0; tp < 2; tp++) begin
        group_ok[engine][tp] = i_win_on && i_upd_en[engine] &&
            (!i_shadow[engine] || i_shadow_on) && i_err_ok[i_err_par[engine][tp]];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) upd_r <= '0;
    else if (i_en) begin
      for (int engine = 0; engine < WIN_ENGINES; engine++) begin
        for (int block = 0; block < WIN_BLOCKS; block++) begin
          for (int tp = 0; tp < 2; tp++) begin
            upd_r[engine][block][tp] <= group_ok[engine][tp] && i_slot[engine][block][tp];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int engine = 0; engine < WIN_ENGINES; engine++) begin
        for (int block = 0; block < WIN_BLOCKS; block++) begin
          for (int tp = 0; tp < 2; tp++) begin
            regr_r[engine][block][tp] <= i_regr[i_regr_block[engine][block][tp]];
          end
        end
      end
      err_par_r <= i_err_par;
      shadow_r  <= i_shadow;
    end
  end

  // ===========================================================================
  // Scaled errors of the active engines and the shadow
  // ===========================================================================
  // the shadow learns the shadow error at the training step, and both take
  // the pair's canceller gate
  lms_step_t [LANES-1:0] active_step;
  lms_step_t [LANES-1:0] shadow_step;

  for (genvar par = 0; par < LANES; par++) begin : g_scale
    apd_lms_scale #(
        .GATED(1'b1)
    ) u_active (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_en        (i_en),
        .i_err       (i_canc_err[par]),
        .i_shift     (i_mu_active),
        .i_gate_shift(i_gate_shift),
        .i_gate      (i_gate),
        .o_step      (active_step[par])
    );

    apd_lms_scale #(
        .GATED(1'b1)
    ) u_shadow (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_en        (i_en),
        .i_err       (i_shadow_err[par]),
        .i_shift     (i_mu_shadow),
        .i_gate_shift(i_gate_shift),
        .i_gate      (i_gate),
        .o_step      (shadow_step[par])
    );
  end

  // ===========================================================================
  // Cycle E+1: step of each engine and tap parity
  // ===========================================================================
  lms_step_t [WIN_ENGINES-1:0][LANES-1:0] engine_step;
  lms_step_t [WIN_ENGINES-1:0][      1:0] lane_step;

  always_comb begin
    for (int engine = 0; engine < WIN_ENGINES; engine++) begin
      engine_step[engine] = shadow_r[engine] ? shadow_step : active_step;
      for (int tp = 0; tp < 2; tp++) begin
        lane_step[engine][tp] = engine_step[engine][err_par_r[engine][tp]];
      end
    end
  end

  // ===========================================================================
  // Lanes
  // ===========================================================================
  logic      [WIN_ENGINES-1:0][WIN_BLOCKS-1:0][1:0] lane_sat;
  // an access read of a window lane takes the stored value in cycle E
  /* verilator lint_off UNUSEDSIGNAL */
  lms_coef_t [WIN_ENGINES-1:0][WIN_BLOCKS-1:0][1:0] lane_coef;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar engine = 0; engine < WIN_ENGINES; engine++) begin : g_engine
    for (genvar block = 0; block < WIN_BLOCKS; block++) begin : g_block
      for (genvar tp = 0; tp < 2; tp++) begin : g_tp
        // block 1 has no tap in half of the slots, and a force there does nothing
        apd_lms_lane #(
            .COEF_W(WIN_COEF_STORED_W),
            .NEGATE(1'b0),
            .FORCE (1'b1)
        ) u_lane (
            .i_clk(i_clk),
            .i_rst_n(i_rst_n),
            .i_en(i_en),
            .i_wr_gate(i_wr_gate),
            .i_rd_coef(i_rd_coef[engine][block][tp]),
            .i_upd(upd_r[engine][block][tp]),
            .i_step(lane_step[engine][tp]),
            .i_regr(regr_r[engine][block][tp]),
            .i_dither(dither_field(
                i_lfsr_state, LANE_BASE_WIN + WIN_BLOCKS * 2 * engine + 2 * block + tp
            )),
            .i_leak(i_leak),
            .i_acc_wr(i_acc_wr[engine][block][tp]),
            .i_acc_wdata(i_acc_wdata[engine][block][tp]),
            .i_force(i_force[engine][block][tp] && i_slot[engine][block][tp]),
            .i_force_coef(i_force_coef[engine][block][tp]),
            .o_coef(lane_coef[engine][block][tp]),
            .o_wr_en(o_wr_en[engine][block][tp]),
            .o_wr_coef(o_wr_coef[engine][block][tp]),
            .o_sat(lane_sat[engine][block][tp])
        );
      end
    end
  end

  assign o_sat = |lane_sat;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // the two tap parities of an engine take the two error parities
  for (genvar engine = 0; engine < WIN_ENGINES; engine++) begin : g_check
    a_parities_differ :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en |->
        i_err_par[engine][0] != i_err_par[engine][1]);
  end

  a_one_shadow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en |-> $onehot0(i_shadow));

  a_write_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |o_wr_en |-> i_en);
endmodule
