// =============================================================================
// apd_mm_detect.sv : Mueller-Muller timing detector and frame sum
// =============================================================================

module apd_mm_detect
  import apd_pkg::*;
(
    input  logic                                                  i_clk,
    input  logic                                                  i_rst_n,
    input  logic                                                  i_en,
    input  logic        [  PHASE_W-1:0]                           i_phi,
    input  errq_t       [NUM_PAIRS-1:0][LANES-1:0]                i_err,
    input  logic        [NUM_PAIRS-1:0][LANES-1:0]                i_valid,
    input  logic        [NUM_PAIRS-1:0][LANES-1:0][TIM_DEC_W-1:0] i_level,
    input  logic        [NUM_PAIRS-1:0]                           i_pam16,
    input  logic        [NUM_PAIRS-1:0]                           i_clip_active,
    input  logic        [NUM_PAIRS-1:0]                           i_pairs,
    output logic signed [TIM_FRAME_W:0]                           o_frame_sum,
    output logic signed [TIM_FRAME_W:0]                           o_frame_sum_neg,
    output logic                                                  o_frame_lost
);

  typedef logic signed [TIM_DEC_W-1:0] dec_t;
  typedef logic signed [TIM_TERM_W-1:0] term_t;
  typedef logic signed [TIM_CYCLE_W-1:0] cycle_sum_t;
  typedef logic signed [TIM_FRAME_W-1:0] frame_sum_t;

  localparam dec_t PAM2_POS = dec_t'(PAM2_LEVEL);
  localparam dec_t PAM2_NEG = -dec_t'(PAM2_LEVEL);

  // ===========================================================================
  // Decisions in level units
  // ===========================================================================
  dec_t [NUM_PAIRS-1:0][LANES-1:0] dec;

  // a training decision is the sign of u, which is the sign of the level
  always_comb begin
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int l = 0; l < LANES; l++) begin
        if (i_pam16[p]) dec[p][l] = dec_t'(i_level[p][l]);
        else dec[p][l] = i_level[p][l][TIM_DEC_W-1] ? PAM2_NEG : PAM2_POS;
      end
    end
  end

  // ===========================================================================
  // Previous symbol and products
  // ===========================================================================
  errq_t [NUM_PAIRS-1:0]            prev_err_r;
  dec_t  [NUM_PAIRS-1:0]            prev_dec_r;
  logic  [NUM_PAIRS-1:0]            prev_valid_r;
  term_t [NUM_PAIRS-1:0][LANES-1:0] late_nxt;
  term_t [NUM_PAIRS-1:0][LANES-1:0] early_nxt;
  term_t [NUM_PAIRS-1:0][LANES-1:0] late_r;
  term_t [NUM_PAIRS-1:0][LANES-1:0] early_r;
  logic                             counted_nxt;
  logic                             small_nxt;
  logic                             counted_r;
  logic                             small_r;

  // late = e[n] D[n-1], early = e[n-1] D[n]
  // An error is small inside -64 to 63, below one unit.
  always_comb begin
    errq_t err_before;
    dec_t  dec_before;
    logic  valid_before;
    logic  counts;
    counted_nxt = 1'b0;
    small_nxt   = 1'b0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int l = 0; l < LANES; l++) begin
        err_before      = (l == 0) ? prev_err_r[p] : i_err[p][0];
        dec_before      = (l == 0) ? prev_dec_r[p] : dec[p][0];
        valid_before    = (l == 0) ? prev_valid_r[p] : i_valid[p][0];
        counts          = i_valid[p][l] && valid_before && i_pairs[p] && !i_clip_active[p];
        late_nxt[p][l]  = counts ? term_t'(i_err[p][l]) * term_t'(dec_before) : '0;
        early_nxt[p][l] = counts ? term_t'(err_before) * term_t'(dec[p][l]) : '0;
        counted_nxt     = counted_nxt || counts;
        small_nxt       = small_nxt || (counts && (i_err[p][l][ERRQ_W-1] == i_err[p][l][ERRQ_W-2]));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_err_r   <= '0;
      prev_dec_r   <= '0;
      prev_valid_r <= '0;
      late_r       <= '0;
      early_r      <= '0;
      counted_r    <= 1'b0;
      small_r      <= 1'b0;
    end else if (i_en) begin
      for (int p = 0; p < NUM_PAIRS; p++) begin
        prev_err_r[p]   <= i_err[p][1];
        prev_dec_r[p]   <= dec[p][1];
        prev_valid_r[p] <= i_valid[p][1];
      end
      late_r    <= late_nxt;
      early_r   <= early_nxt;
      counted_r <= counted_nxt;
      small_r   <= small_nxt;
    end
  end

  // ===========================================================================
  // Cycle sum
  // ===========================================================================
  cycle_sum_t cycle_sum_nxt;
  cycle_sum_t cycle_sum_r;
  logic       cycle_counted_r;
  logic       cycle_small_r;

  always_comb begin
    cycle_sum_nxt = '0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int l = 0; l < LANES; l++) begin
        cycle_sum_nxt += cycle_sum_t'(late_r[p][l]) - cycle_sum_t'(early_r[p][l]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_sum_r     <= '0;
      cycle_counted_r <= 1'b0;
      cycle_small_r   <= 1'b0;
    end else if (i_en) begin
      cycle_sum_r     <= cycle_sum_nxt;
      cycle_counted_r <= counted_r;
      cycle_small_r   <= small_r;
    end
  end

  // ===========================================================================
  // Frame sum
  // ===========================================================================
  // cycle_sum_r trails the tentative register by two cycles, so tentative
  // phase 0 arrives with phi = 2 and phase 7 with phi = 1
  // The negated sum is accumulated alongside, so the loop's sign select is a
  // multiplexer and not a second carry chain behind the frame sum.
  typedef logic signed [TIM_FRAME_W:0] frame_neg_t;

  frame_sum_t frame_acc_r;
  frame_sum_t frame_total;
  frame_sum_t frame_sum_r;
  frame_neg_t frame_neg_acc_r;
  frame_neg_t frame_neg_total;
  frame_neg_t frame_neg_r;

  assign frame_total     = frame_acc_r + frame_sum_t'(cycle_sum_r);
  assign frame_neg_total = frame_neg_acc_r - frame_neg_t'(cycle_sum_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_acc_r     <= '0;
      frame_sum_r     <= '0;
      frame_neg_acc_r <= '0;
      frame_neg_r     <= '0;
    end else if (i_en) begin
      if (i_phi == PHASE_W'(TIM_SUM_PHI)) begin
        frame_acc_r     <= frame_sum_t'(cycle_sum_r);
        frame_neg_acc_r <= -frame_neg_t'(cycle_sum_r);
      end else begin
        frame_acc_r     <= frame_total;
        frame_neg_acc_r <= frame_neg_total;
      end
      if (i_phi == PHASE_W'(TIM_SUM_PHI - 1)) begin
        frame_sum_r <= frame_total;
        frame_neg_r <= frame_neg_total;
      end
    end
  end

  // ===========================================================================
  // Lost frame: symbols counted, none with a small error
  // ===========================================================================
  logic frame_counted_acc_r;
  logic frame_small_acc_r;
  logic frame_counted;
  logic frame_small;
  logic frame_lost_r;

  assign frame_counted = frame_counted_acc_r || cycle_counted_r;
  assign frame_small   = frame_small_acc_r || cycle_small_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_counted_acc_r <= 1'b0;
      frame_small_acc_r   <= 1'b0;
      frame_lost_r        <= 1'b0;
    end else if (i_en) begin
      if (i_phi == PHASE_W'(TIM_SUM_PHI)) begin
        frame_counted_acc_r <= cycle_counted_r;
        frame_small_acc_r   <= cycle_small_r;
      end else begin
        frame_counted_acc_r <= frame_counted;
        frame_small_acc_r   <= frame_small;
      end
      if (i_phi == PHASE_W'(TIM_SUM_PHI - 1)) frame_lost_r <= frame_counted && !frame_small;
    end
  end

  assign o_frame_sum     = frame_neg_t'(frame_sum_r);
  assign o_frame_sum_neg = frame_neg_r;
  assign o_frame_lost    = frame_lost_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_negated_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_neg_r == -frame_neg_t'(frame_sum_r))
  else $error("negated frame sum differs");

  a_frame_sum_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_en && i_phi == PHASE_W'(TIM_SUM_PHI - 1)) |=> $stable(
      frame_sum_r
  ) && $stable(
      frame_lost_r
  ))
  else $error("frame sum or lost flag moved outside its load cycle");

  logic [NUM_PAIRS-1:0][LANES-1:0] level_odd;

  always_comb begin
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int l = 0; l < LANES; l++) level_odd[p][l] = i_level[p][l][0];
    end
  end

  a_level_odd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en |-> &level_odd)
  else $error("unfolded level is not odd");

endmodule
