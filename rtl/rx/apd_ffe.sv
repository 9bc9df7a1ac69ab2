// =============================================================================
// apd_ffe.sv : two-parallel FFE with LMS lanes
// =============================================================================

module apd_ffe #(
    parameter int NUM_TAPS = apd_pkg::FFE_TAPS
) (
    input  logic                                                               i_clk,
    input  logic                                                               i_rst_n,
    input  logic                                                               i_en,
    input  logic               [apd_pkg::PHASE_W-1:0]                          i_phi,
    input  apd_pkg::eq_t       [                 1:0]                          i_z,
    output apd_pkg::eq_t       [                 1:0]                          o_y,
    output apd_pkg::regq_t     [                 1:0]                          o_ffe_regr,
    output logic               [        NUM_TAPS-1:0][apd_pkg::FFE_COEF_W-1:0] o_ffe_coef,
    input  logic               [apd_pkg::PHASE_W-1:0]                          i_lms_rd_phase,
    input  logic               [apd_pkg::PHASE_W-1:0]                          i_lms_wr_phase,
    output apd_pkg::lms_coef_t [                 1:0][                    1:0] o_lms_rd_coef,
    input  logic               [                 1:0][                    1:0] i_lms_wr_en,
    input  apd_pkg::lms_coef_t [                 1:0][                    1:0] i_lms_wr_coef
);

  import apd_pkg::*;

  // ===========================================================================
  // Widths and constants
  // ===========================================================================
  // transposed chain length in cycles, one fewer for lane 1 output
  localparam int EVEN_TAIL = NUM_TAPS / LANES;
  localparam int ODD_TAIL = NUM_TAPS / LANES - 1;

  // blocks holding a tap, and the lane phases of each block that hold one
  localparam int NUM_BLOCKS = (NUM_TAPS + BLOCK_TAPS - 1) / BLOCK_TAPS;
  localparam int BLOCK_PHASES = BLOCK_TAPS / LANES;

  localparam int FULL_PROD_W = EQ_W + FFE_COEF_W;
  localparam int PROD_W = FULL_PROD_W - FFE_PROD_DROP;
  localparam longint PROD_MAG = 64'sd1 <<< (FULL_PROD_W - 2 - FFE_PROD_DROP);
  localparam longint OUT_ROUND = 64'sd1 <<< (FFE_OUT_DROP - 1);

  localparam lms_coef_t MAIN_TAP_INIT = lms_coef_t'(1) <<< (FFE_COEF_FRAC + COEF_XFRAC);

  // gained-sample register cycle and the cycle in it that holds z[16F + P]
  localparam int Z_CYCLE = 3;
  localparam int REGR_CAPTURE_PHI = (FFE_PRE / LANES + Z_CYCLE) % FRAME_CYCLES;
  localparam int REGR_SHIFT = 10;

  localparam logic signed [EQ_W-1:0] EQ_MAX = {1'b0, {(EQ_W - 1) {1'b1}}};
  localparam logic signed [EQ_W-1:0] EQ_MIN = {1'b1, {(EQ_W - 1) {1'b0}}};

  typedef logic signed [FFE_COEF_W-1:0] ffe_coef_t;
  typedef logic signed [PROD_W-1:0] prod_t;

  // signed width of a sum of products plus the rounding constant
  function automatic int sum_w(input int products);
    return clog2_int(products * PROD_MAG + OUT_ROUND + 1) + 1;
  endfunction

  localparam int HEAD_W = sum_w(NUM_TAPS);
  localparam int OUT_W = HEAD_W - FFE_OUT_DROP;

  // ===========================================================================
  // Coefficients
  // ===========================================================================
  lms_coef_t [NUM_TAPS-1:0] coef_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < NUM_TAPS; k++) begin
        coef_r[k] <= (k == FFE_PRE) ? MAIN_TAP_INIT : '0;
      end
    end else if (i_en) begin
      for (int k = 0; k < NUM_TAPS; k++) begin
        if (i_lms_wr_en[k/BLOCK_TAPS][k%2] && i_lms_wr_phase == PHASE_W'((k % BLOCK_TAPS) / 2)) begin
          coef_r[k] <= i_lms_wr_coef[k/BLOCK_TAPS][k%2];
        end
      end
    end
  end

  // lane read; absent taps read zero
  always_comb begin
    o_lms_rd_coef = '0;
    for (int k = 0; k < NUM_TAPS; k++) begin
      if (i_lms_rd_phase == PHASE_W'((k % BLOCK_TAPS) / 2)) begin
        o_lms_rd_coef[k/BLOCK_TAPS][k%2] = coef_r[k];
      end
    end
  end

  // ===========================================================================
  // Products of the broadcast input
  // ===========================================================================
  // Every product is registered before the chain add, so no stage holds a
  // multiply and a wide carry-propagate add.
  ffe_coef_t [NUM_TAPS-1:0] coef_filter;
  prod_t                    prod_nxt    [NUM_TAPS][LANES];
  prod_t                    prod_r      [NUM_TAPS][LANES];

  always_comb begin
    for (int k = 0; k < NUM_TAPS; k++) begin
      coef_filter[k] = coef_r[k][LMS_COEF_W-1:COEF_XFRAC];
      for (int lane = 0; lane < LANES; lane++) begin
        prod_nxt[k][lane] = prod_t'((FULL_PROD_W'(coef_filter[k]) * FULL_PROD_W'(i_z[lane]))
                                    >>> FFE_PROD_DROP);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) prod_r <= prod_nxt;
  end

  // filter values for the shadow error and the back-filters
  assign o_ffe_coef = coef_filter;

  // ===========================================================================
  // Transposed chains
  // ===========================================================================
  // Lane 0 output takes f(2d) z0 and f(2d-1) z1 at cycle lag d, lane 1 output
  // takes f(2d) z1 and f(2d+1) z0. The output rounding constant enters at the
  // tail of each chain.
  logic signed [HEAD_W-1:0] even_sum[1:EVEN_TAIL];
  logic signed [HEAD_W-1:0] odd_sum [ 1:ODD_TAIL];

  for (genvar d = 1; d <= EVEN_TAIL; d++) begin : g_even
    localparam int W = sum_w(2 * (EVEN_TAIL - d) + 1);
    logic signed [W-1:0] sum_r;
    logic signed [W-1:0] sum_nxt;

    if (d == EVEN_TAIL) begin : g_tail
      assign sum_nxt = W'(OUT_ROUND) + W'(prod_r[2*d-1][1]);
    end else begin : g_tap
      assign sum_nxt = W'(even_sum[d+1]) + W'(prod_r[2*d][0]) + W'(prod_r[2*d-1][1]);
    end

    always_ff @(posedge i_clk) begin
      if (i_en) sum_r <= sum_nxt;
    end

    assign even_sum[d] = HEAD_W'(sum_r);
  end

  for (genvar d = 1; d <= ODD_TAIL; d++) begin : g_odd
    localparam int W = sum_w(2 * (ODD_TAIL + 1 - d));
    logic signed [W-1:0] sum_r;
    logic signed [W-1:0] sum_nxt;

    if (d == ODD_TAIL) begin : g_tail
      assign sum_nxt = W'(OUT_ROUND) + W'(prod_r[2*d][1]) + W'(prod_r[2*d+1][0]);
    end else begin : g_tap
      assign sum_nxt = W'(odd_sum[d+1]) + W'(prod_r[2*d][1]) + W'(prod_r[2*d+1][0]);
    end

    always_ff @(posedge i_clk) begin
      if (i_en) sum_r <= sum_nxt;
    end

    assign odd_sum[d] = HEAD_W'(sum_r);
  end

  // ===========================================================================
  // Head taps and output
  // ===========================================================================
  logic signed [HEAD_W-1:0] head_sum[LANES];
  logic signed [ OUT_W-1:0] head_out[LANES];
  eq_t         [ LANES-1:0] y_nxt;
  eq_t         [ LANES-1:0] y_r;

  always_comb begin
    head_sum[0] = even_sum[1] + HEAD_W'(prod_r[0][0]);
    head_sum[1] = odd_sum[1] + HEAD_W'(prod_r[0][1]) + HEAD_W'(prod_r[1][0]);
    for (int lane = 0; lane < LANES; lane++) begin
      head_out[lane] = OUT_W'(head_sum[lane] >>> FFE_OUT_DROP);
      if (head_out[lane] > OUT_W'(EQ_MAX)) y_nxt[lane] = EQ_MAX;
      else if (head_out[lane] < OUT_W'(EQ_MIN)) y_nxt[lane] = EQ_MIN;
      else y_nxt[lane] = head_out[lane][EQ_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) y_r <= y_nxt;
  end

  assign o_y = y_r;

  // ===========================================================================
  // Regressor chain
  // ===========================================================================
  // The sample is captured mid-frame and shifted out at the frame boundary so
  // the outputs only change into a cycle with phi = 0.
  logic                   regr_capture;
  logic                   frame_end;
  regq_t                  regr_capture_r;
  regq_t [FFE_BLOCKS-1:0] regr_r;

  assign regr_capture = i_en && (i_phi == PHASE_W'(REGR_CAPTURE_PHI));
  assign frame_end    = i_en && (i_phi == PHASE_W'(FRAME_CYCLES - 1));

  always_ff @(posedge i_clk) begin
    if (regr_capture) regr_capture_r <= regq_code(32'(i_z[0]), REGR_SHIFT);
    if (frame_end) regr_r <= {regr_r[FFE_BLOCKS-2:0], regr_capture_r};
  end

  assign o_ffe_regr = regr_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  // even, past the main tap and within the lane blocks
  if (NUM_TAPS % LANES != 0 || NUM_TAPS <= FFE_PRE || NUM_BLOCKS > FFE_BLOCKS) begin : g_bad_taps
    $error("apd_ffe: NUM_TAPS %0d out of range", NUM_TAPS);
  end

  a_write_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |i_lms_wr_en |-> i_en)
  else $error("FFE coefficient write outside an enabled cycle");

  for (genvar block = 0; block < FFE_BLOCKS; block++) begin : g_absent
    localparam int PRESENT_TAPS = NUM_TAPS - BLOCK_TAPS * block;
    localparam int PRESENT_PHASES = (PRESENT_TAPS <= 0) ? 0 : PRESENT_TAPS / LANES;

    if (PRESENT_PHASES < BLOCK_PHASES) begin : g_short
      a_absent_taps_read_zero :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          int'(i_lms_rd_phase) >= PRESENT_PHASES |-> o_lms_rd_coef[block] == '0)
      else $error("absent block %0d tap read nonzero", block);
    end
  end

  a_regr_frame_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !frame_end |=> $stable(regr_r))
  else $error("FFE regressor changed inside a frame");

  a_coef_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_en |=> $stable(coef_r))
  else $error("FFE coefficient moved in a disabled cycle");

  a_data_hold :
  assert property (@(posedge i_clk) !i_en |=> $stable({y_r, regr_capture_r}))
  else $error("FFE register moved in a disabled cycle");

endmodule
