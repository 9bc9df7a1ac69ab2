// =============================================================================
// apd_mon_mse.sv : MSE and SNR margin of one pair
// =============================================================================

module apd_mon_mse
  import apd_pkg::*;
#(
    parameter int MSE_W    = 20,
    parameter int MARGIN_W = 12,
    parameter int LOG_W    = 11
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_en,
    input  errq_t [   LANES-1:0] i_err,
    input  logic  [   LANES-1:0] i_err_valid,
    input  logic  [         4:0] i_mse_w,
    input  logic  [   LOG_W-1:0] i_ref_log,
    output logic  [   MSE_W-1:0] o_mse,
    output logic                 o_mse_load,
    output logic  [MARGIN_W-1:0] o_margin
);

  // ===========================================================================
  // Widths
  // ===========================================================================
  // (-128)^2 = 2^14 needs 15 bits, and 2^20 of them 35 bits
  localparam int SQ_W = 2 * ERRQ_W - 1;
  localparam int BLOCK_W_MIN = 4;
  localparam int BLOCK_W_MAX = 20;
  localparam int COUNT_W = BLOCK_W_MAX + 1;
  localparam int SUM_W = BLOCK_W_MAX + SQ_W;
  localparam int SEL_W = 5;

  // 385 / 1024 = 8 x 10 log10(2) / 64, in 1/8 dB per log step
  localparam int DB_FACTOR = 385;
  localparam int DB_SHIFT = 10;
  localparam int DIFF_W = LOG_W + 1;
  localparam int PROD_W = DIFF_W + 9;

  typedef logic [SQ_W-1:0] square_t;
  typedef logic signed [SQ_W:0] wide_t;
  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [SEL_W-1:0] width_t;

  localparam logic [MSE_W-1:0] MSE_MAX = '1;

  // ===========================================================================
  // Squares
  // ===========================================================================
  square_t [LANES-1:0] sq_r;
  logic    [LANES-1:0] sq_valid_r;
  width_t              sq_w_r;
  logic                sq_load_r;
  width_t              w_limited;

  always_comb begin
    if (i_mse_w < width_t'(BLOCK_W_MIN)) begin
      w_limited = width_t'(BLOCK_W_MIN);
    end else if (i_mse_w > width_t'(BLOCK_W_MAX)) begin
      w_limited = width_t'(BLOCK_W_MAX);
    end else begin
      w_limited = i_mse_w;
    end
  end

  wide_t   [LANES-1:0] err_wide;
  square_t [LANES-1:0] square;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      err_wide[lane] = (SQ_W + 1)'(i_err[lane]);
      square[lane]   = SQ_W'(err_wide[lane] * err_wide[lane]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      sq_r <= square;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sq_valid_r <= '0;
      sq_w_r     <= width_t'(BLOCK_W_MIN);
      sq_load_r  <= 1'b0;
    end else begin
      sq_load_r <= i_en;
      if (i_en) begin
        sq_valid_r <= i_err_valid;
        sq_w_r     <= w_limited;
      end
    end
  end

  // ===========================================================================
  // Block sum, lane 0 first
  // ===========================================================================
  count_t count_r;
  sum_t   acc_r;
  width_t block_w_r;
  logic   done_r;
  sum_t   done_sum_r;
  width_t done_w_r;

  logic   restart;
  count_t count_in;
  sum_t   acc_in;
  count_t block_last;
  logic   done_lane0;
  logic   done_lane1;
  sum_t   sum_lane0;
  sum_t   sum_both;
  count_t count_nxt;
  sum_t   acc_nxt;

  assign restart    = sq_w_r != block_w_r;
  assign count_in   = restart ? '0 : count_r;
  assign acc_in     = restart ? '0 : acc_r;
  assign block_last = (count_t'(1) << sq_w_r) - count_t'(1);
  assign sum_lane0  = acc_in + sum_t'(sq_r[0]);
  assign sum_both   = sum_lane0 + sum_t'(sq_r[1]);
  assign done_lane0 = sq_valid_r[0] && (count_in == block_last);
  assign done_lane1 = (&sq_valid_r) && (count_in == block_last - count_t'(1));

  // a symbol outside the slicer's on time restarts the block
  always_comb begin
    if (done_lane0) begin
      count_nxt = count_t'(sq_valid_r[1]);
      acc_nxt   = sq_valid_r[1] ? sum_t'(sq_r[1]) : '0;
    end else if (done_lane1 || !sq_valid_r[1]) begin
      count_nxt = '0;
      acc_nxt   = '0;
    end else if (!sq_valid_r[0]) begin
      count_nxt = count_t'(1);
      acc_nxt   = sum_t'(sq_r[1]);
    end else begin
      count_nxt = count_in + count_t'(2);
      acc_nxt   = sum_both;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r    <= '0;
      acc_r      <= '0;
      block_w_r  <= width_t'(BLOCK_W_MIN);
      done_r     <= 1'b0;
      done_sum_r <= '0;
      done_w_r   <= width_t'(BLOCK_W_MIN);
    end else begin
      done_r <= sq_load_r && (done_lane0 || done_lane1);
      if (sq_load_r) begin
        count_r   <= count_nxt;
        acc_r     <= acc_nxt;
        block_w_r <= sq_w_r;
        if (done_lane0 || done_lane1) begin
          done_sum_r <= done_lane0 ? sum_lane0 : sum_both;
          done_w_r   <= sq_w_r;
        end
      end
    end
  end

  // ===========================================================================
  // MSE register
  // ===========================================================================
  sum_t             mean;
  logic [MSE_W-1:0] mse_r;
  logic             mse_load_r;

  assign mean = done_sum_r >> (done_w_r - width_t'(BLOCK_W_MIN));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mse_r      <= '0;
      mse_load_r <= 1'b0;
    end else begin
      mse_load_r <= done_r;
      if (done_r) begin
        mse_r <= (mean > sum_t'(MSE_MAX)) ? MSE_MAX : mean[MSE_W-1:0];
      end
    end
  end

  // ===========================================================================
  // Margin: logarithm, scaling to 1/8 dB, rounding
  // ===========================================================================
  logic        [   LOG_W-1:0] mse_log;
  logic        [   LOG_W-1:0] mse_log_r;
  logic                       log_load_r;
  logic signed [  DIFF_W-1:0] log_diff;
  logic signed [  PROD_W-1:0] prod_r;
  logic                       prod_load_r;
  logic signed [  PROD_W-1:0] prod_round;
  logic        [MARGIN_W-1:0] margin_r;

  apd_mon_log2 #(
      .IN_W (MSE_W),
      .OUT_W(LOG_W)
  ) u_log2 (
      .i_value(mse_r),
      .o_log  (mse_log)
  );

  assign log_diff   = $signed({1'b0, i_ref_log}) - $signed({1'b0, mse_log_r});
  assign prod_round = prod_r + PROD_W'(1 << (DB_SHIFT - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mse_log_r   <= '0;
      log_load_r  <= 1'b0;
      prod_r      <= '0;
      prod_load_r <= 1'b0;
      margin_r    <= '0;
    end else begin
      log_load_r  <= mse_load_r;
      prod_load_r <= log_load_r;
      if (mse_load_r) begin
        mse_log_r <= mse_log;
      end
      if (log_load_r) begin
        prod_r <= PROD_W'(log_diff) * PROD_W'(DB_FACTOR);
      end
      if (prod_load_r) begin
        margin_r <= MARGIN_W'(prod_round >>> DB_SHIFT);
      end
    end
  end

  assign o_mse    = mse_r;
  assign o_mse_load = done_r;
  assign o_margin = margin_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_count_in_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r < (count_t'(1) << block_w_r));

  a_width_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      block_w_r >= width_t'(BLOCK_W_MIN) && block_w_r <= width_t'(BLOCK_W_MAX));

  a_one_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(done_lane0 && done_lane1));

  a_margin_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      prod_round >>> DB_SHIFT <= PROD_W'(2 ** (MARGIN_W - 1) - 1) &&
      prod_round >>> DB_SHIFT >= -PROD_W'(2 ** (MARGIN_W - 1)));
`endif

endmodule
