// =============================================================================
// apd_phase_track.sv : master phase count, reference walk and split
// =============================================================================

module apd_phase_track
  import apd_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_en,
    input  logic         [     PHASE_W-1:0] i_phi,
    input  train_state_e                    i_state,
    input  logic                            i_master,
    input  logic signed  [             1:0] i_step,
    input  logic         [ TIM_DWELL_W-1:0] i_walk_train,
    input  logic         [ TIM_DWELL_W-1:0] i_walk_data,
    input  logic                            i_walk_hold,
    input  logic                            i_restore,
    input  logic signed  [ TIM_PHASE_W-1:0] i_restore_phase,
    input  logic signed  [   TIM_REF_W-1:0] i_restore_ref,
    input  logic signed  [TIM_ORIGIN_W-1:0] i_restore_origin,
    output logic signed  [ TIM_PHASE_W-1:0] o_phase,
    output logic signed  [   TIM_REF_W-1:0] o_ref_phase,
    output logic signed  [TIM_ORIGIN_W-1:0] o_origin,
    output logic signed  [  TIM_FRAC_W-1:0] o_fraction,
    output logic signed  [  TIM_FRAC_W-1:0] o_fraction_nxt,
    output logic                            o_range_event,
    output logic                            o_phase_sat_event
);

  localparam int DIFF_W = TIM_REF_W + 2;
  localparam int WHOLE_W = DIFF_W - TIM_FRAC_W;
  localparam int SYMBOL_SHIFT = TIM_FRAC_W;

  typedef logic signed [TIM_PHASE_W-1:0] phase_t;
  typedef logic signed [TIM_REF_W-1:0] ref_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [WHOLE_W-1:0] whole_t;
  typedef logic signed [TIM_FRAC_W-1:0] frac_t;

  localparam phase_t PHASE_HI = phase_t'(2 ** (TIM_PHASE_W - 1) - 1);
  localparam phase_t PHASE_LO = -phase_t'(2 ** (TIM_PHASE_W - 1));
  localparam diff_t HALF_UI = diff_t'(2 ** (TIM_FRAC_W - 1));
  localparam whole_t ORIGIN_HI = whole_t'(TIM_ORIGIN_MAX);
  localparam whole_t ORIGIN_LO = -whole_t'(TIM_ORIGIN_MAX);
  localparam frac_t FRAC_HI = frac_t'(2 ** (TIM_FRAC_W - 1) - 1);
  localparam frac_t FRAC_LO = -frac_t'(2 ** (TIM_FRAC_W - 1));

  phase_t                   phase_r;
  ref_t                     ref_r;
  logic   [TIM_DWELL_W-1:0] walk_count_r;

  // ===========================================================================
  // Clearing rule
  // ===========================================================================
  logic                     cleared;

  always_comb begin
    case (i_state)
      ST_SILENT, ST_ECHO, ST_XTALK: cleared = 1'b1;
      default:                      cleared = !i_master;
    endcase
  end

  // ===========================================================================
  // Phase count
  // ===========================================================================
  logic   phase_at_limit;
  phase_t phase_nxt;

  always_comb begin
    phase_at_limit = (i_step > 0 && phase_r == PHASE_HI) || (i_step < 0 && phase_r == PHASE_LO);
    phase_nxt = phase_r;
    if (i_step != 2'sd0 && !phase_at_limit) phase_nxt = phase_r + phase_t'(i_step);
  end

  assign o_phase_sat_event = i_en && !cleared && !i_restore && phase_at_limit;

  // ===========================================================================
  // Reference walk in sixteenths of a code
  // ===========================================================================
  ref_t                   walk_target;
  logic                   walk_slot;
  logic                   walk_run;
  logic [TIM_DWELL_W-1:0] walk_dwell;
  logic [  TIM_DWELL_W:0] walk_next_count;
  logic                   walk_move;
  ref_t                   ref_nxt;

  assign walk_target = {phase_r, TIM_SUB_W'(0)};
  assign walk_slot = i_en && !cleared && (i_phi == PHASE_W'(TIM_STEP_PHI));
  assign walk_run = walk_slot && !i_walk_hold;
  assign walk_dwell      = (i_state == ST_EQUALIZER || i_state == ST_DFE_EXPORT) ?
      i_walk_train : i_walk_data;
  assign walk_next_count = {1'b0, walk_count_r} + 1'b1;
  assign walk_move = walk_run && (walk_dwell != '0) && (walk_next_count >= {1'b0, walk_dwell});

  always_comb begin
    ref_nxt = ref_r;
    if (walk_move && walk_target > ref_r) ref_nxt = ref_r + ref_t'(1);
    if (walk_move && walk_target < ref_r) ref_nxt = ref_r - ref_t'(1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r      <= '0;
      ref_r        <= '0;
      walk_count_r <= '0;
    end else if (i_restore) begin
      phase_r      <= i_restore_phase;
      ref_r        <= i_restore_ref;
      walk_count_r <= '0;
    end else if (i_en) begin
      if (cleared) begin
        phase_r      <= '0;
        ref_r        <= '0;
        walk_count_r <= '0;
      end else begin
        phase_r <= phase_nxt;
        ref_r   <= ref_nxt;
        if (walk_run) begin
          if (walk_dwell == '0 || walk_move) walk_count_r <= '0;
          else walk_count_r <= walk_next_count[TIM_DWELL_W-1:0];
        end
      end
    end
  end

  // ===========================================================================
  // Split into origin and fraction
  // ===========================================================================
  diff_t                          phase_diff;
  diff_t                          rounded;
  whole_t                         whole;
  frac_t                          fraction_raw;
  logic                           above_range;
  logic                           below_range;
  logic signed [TIM_ORIGIN_W-1:0] origin_nxt;
  frac_t                          fraction_nxt;
  logic signed [TIM_ORIGIN_W-1:0] origin_r;
  frac_t                          fraction_r;

  always_comb begin
    phase_diff   = diff_t'(walk_target) - diff_t'(ref_r);
    rounded      = phase_diff + HALF_UI;
    whole        = whole_t'(rounded >>> SYMBOL_SHIFT);
    // D - 2048 k is the low bits of D + 1024, less 1024
    fraction_raw = {~rounded[SYMBOL_SHIFT-1], rounded[SYMBOL_SHIFT-2:0]};
    above_range  = whole > ORIGIN_HI;
    below_range  = whole < ORIGIN_LO;
  end

  always_comb begin
    if (above_range) begin
      origin_nxt   = TIM_ORIGIN_W'(TIM_ORIGIN_MAX);
      fraction_nxt = FRAC_HI;
    end else if (below_range) begin
      origin_nxt   = -TIM_ORIGIN_W'(TIM_ORIGIN_MAX);
      fraction_nxt = FRAC_LO;
    end else begin
      origin_nxt   = TIM_ORIGIN_W'(whole);
      fraction_nxt = fraction_raw;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      origin_r   <= '0;
      fraction_r <= '0;
    end else if (i_restore) begin
      origin_r   <= i_restore_origin;
      fraction_r <= '0;
    end else if (i_en) begin
      origin_r   <= origin_nxt;
      fraction_r <= fraction_nxt;
    end
  end

  assign o_range_event  = i_en && !i_restore && (above_range || below_range);
  assign o_phase        = phase_r;
  assign o_ref_phase    = ref_r;
  assign o_origin       = origin_r;
  assign o_fraction     = fraction_r;
  assign o_fraction_nxt = fraction_nxt;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_origin_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(origin_r) <= TIM_ORIGIN_MAX && int'(origin_r) >= -TIM_ORIGIN_MAX)
  else $error("lag origin out of range");

  a_ref_walk_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      walk_slot && !i_restore |=> (ref_r - $past(
      ref_r
  )) inside {20'sd0, 20'sd1, -20'sd1})
  else $error("reference moved by more than one sixteenth of a code");

  a_ref_walk_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_en && !cleared && !walk_slot && !i_restore |=> $stable(
      ref_r
  ))
  else $error("reference moved outside a walk cycle");

  a_walk_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      walk_slot && i_walk_hold && !i_restore |=> $stable(
      ref_r
  ) && $stable(
      walk_count_r
  ))
  else $error("reference walked while a save or restore was pending");

  a_phase_step_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_en && !cleared && !i_restore |=> (phase_r - $past(
      phase_r
  )) inside {16'sd0, 16'sd1, -16'sd1})
  else $error("phase count moved by more than one code");

endmodule
