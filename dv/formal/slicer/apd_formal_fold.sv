// =============================================================================
// apd_formal_fold.sv : formal harness of the final slicer's modulo fold
// =============================================================================

module apd_formal_fold
  import apd_pkg::*;
#(
    parameter int LATENCY = 4
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_en,
    input eq_t         [1:0] i_y,
    input logic        [7:0] i_soft_scale
);

  localparam int LEVEL_SHIFT = 9;
  localparam int SOFT_SHIFT = 12;
  localparam int IN_RANGE = 1 << (FOLD_W - 1);
  localparam logic [7:0] SOFT_SCALE = 8'd64;

  // ===========================================================================
  // Environment: data mode, no deskew, no FEXT term, no DFE writes
  // ===========================================================================
  logic               started_r = 1'b0;
  logic [PHASE_W-1:0] phi_r;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) phi_r <= '0;
    else if (i_en) phi_r <= phi_r + PHASE_W'(1);
  end

  // SOFT_SCALE at its reset value, because a free product kept the solvers
  // from finishing
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    assume (i_soft_scale == SOFT_SCALE);
  end

  soft_t [1:0] soft_out;
  hard_t [1:0] hard_out;

  apd_slicer_pair u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_en            (i_en),
      .i_phi           (phi_r),
      .i_on            (1'b1),
      .i_pam16         (1'b1),
      .i_y             (i_y),
      .i_deskew        ('0),
      .i_soft_scale    (i_soft_scale),
      .i_ref_enable    (1'b0),
      .i_master        (1'b0),
      .i_ref_state     (ST_DATA),
      .i_ref_window    ('0),
      .i_lock_level    ('0),
      .i_loss_level    ('0),
      .i_clip          (1'b0),
      .o_train_dec     (),
      .o_ref_lock      (),
      .o_ref_loss      (),
      .o_soft          (soft_out),
      .o_hard          (hard_out),
      .o_on            (),
      .o_tent_err      (),
      .o_tent_err_valid(),
      .o_canc_err      (),
      .o_canc_err_valid(),
      .o_fext_dec      (),
      .o_fext_pam16    (),
      .o_deskew        (),
      .o_deskew_nxt    (),
      .i_fext          ('0),
      .o_fext_err      (),
      .o_fext_err_valid(),
      .o_dfe_regr      (),
      .i_lms_rd_phase  (phi_r),
      .i_lms_wr_phase  (phi_r),
      .o_lms_rd_coef   (),
      .i_lms_wr_en     ('0),
      .i_lms_wr_coef   ('0),
      .o_dfe_taps      ()
  );

  // ===========================================================================
  // Reference: the symbols of the last LATENCY enabled cycles
  // ===========================================================================
  eq_t  [LATENCY-1:0][1:0] y_r;
  logic [LATENCY-1:0]      valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (i_en) begin
      y_r     <= {y_r[LATENCY-2:0], i_y};
      valid_r <= {valid_r[LATENCY-2:0], 1'b1};
    end
  end

  function automatic logic signed [FOLD_W-1:0] fold(input eq_t value);
    return value[FOLD_W-1:0];
  endfunction

  function automatic hard_t hard_index(input eq_t value);
    logic signed [FOLD_W-1:0] folded;
    folded = fold(value);
    return hard_t'((folded >>> LEVEL_SHIFT) + 8);
  endfunction

  function automatic soft_t soft_symbol(input eq_t value, input logic [7:0] scale);
    logic signed [31:0] scaled;
    scaled = (32'(fold(value)) * $signed({24'd0, scale}) + (32'sd1 <<< (SOFT_SHIFT - 1))) >>> SOFT_SHIFT;
    if (scaled > 127) return soft_t'(127);
    if (scaled < -128) return soft_t'(-128);
    return soft_t'(scaled);
  endfunction

  function automatic logic in_range(input eq_t value);
    return $signed(value) > -IN_RANGE && $signed(value) < IN_RANGE;
  endfunction

  // ===========================================================================
  // Properties
  // ===========================================================================
  eq_t [1:0] y_out;
  assign y_out = y_r[LATENCY-1];

  always_comb begin
    if (started_r && i_rst_n && valid_r[LATENCY-1]) begin
      for (int lane = 0; lane < LANES; lane++) begin
        // decision and soft symbol of the folded value, every input value
        assert (hard_out[lane] == hard_index(y_out[lane]));
        assert (soft_out[lane] == soft_symbol(y_out[lane], SOFT_SCALE));
        // an in-range symbol is not changed by the fold
        if (in_range(y_out[lane])) begin
          assert (fold(y_out[lane]) == $signed(y_out[lane]));
          assert ({1'b0, hard_out[lane]} == 5'(($signed(y_out[lane]) >>> LEVEL_SHIFT) + 8));
        end
      end
      // mirrored symbols off the decision thresholds give mirrored decisions
      if (y_out[1] == -y_out[0] && in_range(y_out[0]) &&
          y_out[0][LEVEL_SHIFT-1:0] != '0) begin
        assert (hard_out[1] == 4'd15 - hard_out[0]);
      end
    end
  end

endmodule
