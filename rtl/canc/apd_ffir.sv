// =============================================================================
// apd_ffir.sv : two-parallel fast FIR canceller filter
// =============================================================================

module apd_ffir
  import apd_pkg::*;
#(
    parameter int KIND     = KIND_ECHO,
    parameter int NUM_TAPS = 192
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_en,
    input dac_t [1:0] i_x,
    output logic [1:0][FFIR_OUT_W-1:0] o_y,
    input logic [(NUM_TAPS+BLOCK_TAPS-1)/BLOCK_TAPS-1:0][1:0][PHASE_W-1:0] i_lms_rd_index,
    input logic [(NUM_TAPS+BLOCK_TAPS-1)/BLOCK_TAPS-1:0][1:0][PHASE_W-1:0] i_lms_wr_index,
    output lms_coef_t [(NUM_TAPS+BLOCK_TAPS-1)/BLOCK_TAPS-1:0][1:0] o_lms_rd_coef,
    input logic [(NUM_TAPS+BLOCK_TAPS-1)/BLOCK_TAPS-1:0][1:0] i_lms_wr_en,
    input lms_coef_t [(NUM_TAPS+BLOCK_TAPS-1)/BLOCK_TAPS-1:0][1:0] i_lms_wr_coef
);

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int SUB_TAPS = NUM_TAPS / 2;
  // a short last block (24 window taps) has lanes without a tap for the high indexes
  localparam int NUM_BLOCKS = (NUM_TAPS + BLOCK_TAPS - 1) / BLOCK_TAPS;
  localparam int NUM_SUBS = 3;
  localparam int SUB_A = 0;
  localparam int SUB_B = 1;
  localparam int SUB_C = 2;

  // widest filter coefficient, and H0+H1 one bit more
  localparam int COEF_MAX_W = canc_coef_w(KIND, 0);
  localparam int HSUM_MAX_W = COEF_MAX_W + 1;

  // broadcast input: x, or x0+x1 for C
  localparam int IN_MAX_W = DAC_W + 1;

  // multiples up to 4x
  localparam int MULT_W = IN_MAX_W + 2;

  localparam int PSUM_MAX_W = canc_psum_w(KIND, NUM_TAPS, SUB_C, 0);

  // Y1 = C - A - B is bounded by the sum of all three sub-filter bounds
  function automatic int out_bound_w();
    longint total;
    total = 0;
    for (int tap = 0; tap < NUM_TAPS; tap++) begin
      total += canc_prod_bound(canc_coef_w(KIND, tap), tap % 2);
      if (tap % 2 == 0) total += canc_prod_bound(canc_coef_w(KIND, tap), SUB_C);
    end
    return clog2_int(total + 1) + 1;
  endfunction

  // ===========================================================================
  // Radix-8 recode
  // ===========================================================================
  // multiples 1x to 4x of the broadcast input
  localparam int NUM_MULTS = 4;

  // rows below the rounding column, each rounded to even
  localparam int ROUND_ROWS = (CANC_TRUNC + 2) / 3;

  typedef struct packed {
    logic neg;
    logic one;
    logic two;
    logic three;
    logic four;
  } digit_t;

  // bits = {c[3j+2], c[3j+1], c[3j], c[3j-1]}, digit -4c[3j+2] + 2c[3j+1] + c[3j] + c[3j-1]
  function automatic digit_t radix8_recode(input logic [3:0] bits);
    digit_t       digit;
    logic   [2:0] mag;
    mag         = bits[2:0] ^ {3{bits[3]}};
    digit.neg   = bits[3];
    digit.one   = ~mag[2] & (mag[1] ^ mag[0]);
    digit.two   = (~mag[2] & mag[1] & mag[0]) | (mag[2] & ~mag[1] & ~mag[0]);
    digit.three = mag[2] & (mag[1] ^ mag[0]);
    digit.four  = mag[2] & mag[1] & mag[0];
    return digit;
  endfunction

  // Sign extension of every compressor operand is replaced by an inverted MSB
  // and one constant per tap, which keeps the sign bits out of the compressor.
  function automatic longint sign_bias(input int row_w, input int digits, input int psum_in_w);
    longint bias;
    int     drop;
    int     shift;
    bias = 0;
    for (int j = 0; j < digits; j++) begin
      drop  = (3 * j >= CANC_TRUNC) ? 0 : CANC_TRUNC - 3 * j;
      shift = (3 * j >= CANC_TRUNC) ? 3 * j - CANC_TRUNC : 0;
      bias += 64'sd1 <<< (shift + row_w - drop - 1);
    end
    if (psum_in_w > 0) bias += 64'sd1 <<< (psum_in_w - 1);
    return -bias;
  endfunction

  // ===========================================================================
  // Coefficient store and lane access
  // ===========================================================================
  lms_coef_t                    stored[NUM_TAPS];
  logic signed [COEF_MAX_W-1:0] coef  [NUM_TAPS];

  for (genvar tap = 0; tap < NUM_TAPS; tap++) begin : g_coef
    localparam int STORED_W = canc_coef_w(KIND, tap) + COEF_XFRAC;
    localparam int BLOCK = tap / BLOCK_TAPS;
    localparam logic [PHASE_W-1:0] PHASE = PHASE_W'((tap % BLOCK_TAPS) / 2);
    localparam int PAR = tap % 2;

    logic signed [STORED_W-1:0] coef_r;
    logic                       write;

    assign write = i_lms_wr_en[BLOCK][PAR] && (i_lms_wr_index[BLOCK][PAR] == PHASE);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        coef_r <= '0;
      end else if (write) begin
        coef_r <= i_lms_wr_coef[BLOCK][PAR][STORED_W-1:0];
      end
    end

    assign stored[tap] = LMS_COEF_W'(coef_r);
    assign coef[tap]   = COEF_MAX_W'(coef_r >>> COEF_XFRAC);
  end

  // lane read select; an index past the last tap reads zero
  always_comb begin
    for (int block = 0; block < NUM_BLOCKS; block++) begin
      for (int par = 0; par < 2; par++) begin
        o_lms_rd_coef[block][par] = '0;
        for (int index = 0; index < FRAME_CYCLES; index++) begin
          if (BLOCK_TAPS * block + 2 * index + par < NUM_TAPS &&
              i_lms_rd_index[block][par] == PHASE_W'(index)) begin
            o_lms_rd_coef[block][par] = stored[BLOCK_TAPS*block+2*index+par];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Sub-filter coefficients, H0+H1 one enabled cycle late
  // ===========================================================================
  logic signed [HSUM_MAX_W-1:0] sub_coef[NUM_SUBS][SUB_TAPS];

  for (genvar idx = 0; idx < SUB_TAPS; idx++) begin : g_hsum
    localparam int COEF_W = canc_coef_w(KIND, 2 * idx);

    logic signed [COEF_W:0] hsum_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        hsum_r <= (COEF_W + 1)'(coef[2*idx]) + (COEF_W + 1)'(coef[2*idx+1]);
      end
    end

    assign sub_coef[SUB_A][idx] = HSUM_MAX_W'(coef[2*idx]);
    assign sub_coef[SUB_B][idx] = HSUM_MAX_W'(coef[2*idx+1]);
    assign sub_coef[SUB_C][idx] = HSUM_MAX_W'(hsum_r);
  end

  // ===========================================================================
  // Input multiples register
  // ===========================================================================
  // x, 3x and the round-up flags of each multiple per rounded row
  logic signed [ IN_MAX_W-1:0] mult_x1   [NUM_SUBS];
  logic signed [   MULT_W-1:0] mult_x3   [NUM_SUBS];
  logic        [NUM_MULTS-1:0] mult_round[NUM_SUBS] [ROUND_ROWS];

  for (genvar sub = 0; sub < NUM_SUBS; sub++) begin : g_mult
    localparam int IN_W = (sub == SUB_C) ? DAC_W + 1 : DAC_W;
    localparam int ROW_W = IN_W + 2;

    logic signed [     IN_W-1:0] in_pos;
    logic signed [    ROW_W-1:0] in_mult  [ NUM_MULTS];
    logic        [NUM_MULTS-1:0] round_nxt[ROUND_ROWS];
    logic signed [     IN_W-1:0] x1_r;
    logic signed [    ROW_W-1:0] x3_r;
    logic        [NUM_MULTS-1:0] round_r  [ROUND_ROWS];

    if (sub == SUB_C) begin : g_sum
      assign in_pos = IN_W'(i_x[0]) + IN_W'(i_x[1]);
    end else begin : g_lane
      assign in_pos = i_x[sub];
    end

    assign in_mult[0] = ROW_W'(in_pos);
    assign in_mult[1] = ROW_W'(in_pos) <<< 1;
    assign in_mult[2] = ROW_W'(in_pos) + (ROW_W'(in_pos) <<< 1);
    assign in_mult[3] = ROW_W'(in_pos) <<< 2;

    // round half to even at the kept LSB of row j, for each multiple
    for (genvar j = 0; j < ROUND_ROWS; j++) begin : g_round
      localparam int DROP = CANC_TRUNC - 3 * j;

      for (genvar mult = 0; mult < NUM_MULTS; mult++) begin : g_flag
        if (DROP > 1) begin : g_sticky
          assign round_nxt[j][mult] = in_mult[mult][DROP-1] &
              (in_mult[mult][DROP] | (|in_mult[mult][DROP-2:0]));
        end else begin : g_half
          assign round_nxt[j][mult] = in_mult[mult][0] & in_mult[mult][1];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        x1_r    <= in_pos;
        x3_r    <= in_mult[2];
        round_r <= round_nxt;
      end
    end

    assign mult_x1[sub]    = IN_MAX_W'(x1_r);
    assign mult_x3[sub]    = MULT_W'(x3_r);
    assign mult_round[sub] = round_r;
  end

  // ===========================================================================
  // Transposed multiply-accumulate chains
  // ===========================================================================
  // psum[sub][idx] leaves sub-filter tap idx; psum[sub][SUB_TAPS] is the empty tail
  logic signed [PSUM_MAX_W-1:0] psum[NUM_SUBS][SUB_TAPS+1];

  for (genvar sub = 0; sub < NUM_SUBS; sub++) begin : g_sub
    localparam int IN_W = (sub == SUB_C) ? DAC_W + 1 : DAC_W;
    localparam int ROW_W = IN_W + 2;

    logic signed [ROW_W-1:0] mult[NUM_MULTS];

    assign mult[0] = ROW_W'(mult_x1[sub]);
    assign mult[1] = ROW_W'(mult_x1[sub]) <<< 1;
    assign mult[2] = mult_x3[sub][ROW_W-1:0];
    assign mult[3] = ROW_W'(mult_x1[sub]) <<< 2;

    assign psum[sub][SUB_TAPS] = '0;

    for (genvar idx = 0; idx < SUB_TAPS; idx++) begin : g_tap
      localparam int COEF_W = canc_coef_w(KIND, 2 * idx) + ((sub == SUB_C) ? 1 : 0);
      localparam int DIGITS = (COEF_W + 2) / 3;
      localparam int PSUM_W = canc_psum_w(KIND, NUM_TAPS, sub, idx);
      localparam int PSUM_IN_W = (idx == SUB_TAPS - 1) ? 0 : canc_psum_w(
          KIND, NUM_TAPS, sub, idx + 1
      );
      localparam logic [PSUM_W-1:0] BIAS = PSUM_W'(sign_bias(ROW_W, DIGITS, PSUM_IN_W));

      // coefficient sign-extended to whole digits, with c[-1] = 0
      logic        [3*DIGITS:0] coef_bits;
      logic        [PSUM_W-1:0] row_term     [DIGITS];
      logic        [PSUM_W-1:0] inc_term     [DIGITS];
      logic        [PSUM_W-1:0] psum_in_term;
      logic        [PSUM_W-1:0] psum_nxt;
      logic signed [PSUM_W-1:0] psum_r;

      assign coef_bits = {(3 * DIGITS)'($signed(sub_coef[sub][idx][COEF_W-1:0])), 1'b0};

      for (genvar j = 0; j < DIGITS; j++) begin : g_row
        localparam int DROP = (3 * j >= CANC_TRUNC) ? 0 : CANC_TRUNC - 3 * j;
        localparam int SHIFT = (3 * j >= CANC_TRUNC) ? 3 * j - CANC_TRUNC : 0;
        localparam int KEEP_W = ROW_W - DROP;

        digit_t              digit;
        logic   [KEEP_W-1:0] kept;
        logic   [KEEP_W-1:0] row;

        assign digit = radix8_recode(coef_bits[3*j+3-:4]);
        assign kept = ({KEEP_W{digit.one}} & mult[0][ROW_W-1:DROP]) |
            ({KEEP_W{digit.two}} & mult[1][ROW_W-1:DROP]) |
            ({KEEP_W{digit.three}} & mult[2][ROW_W-1:DROP]) |
            ({KEEP_W{digit.four}} & mult[3][ROW_W-1:DROP]);

        // A negative digit adds the inverted kept row and one at its LSB. The
        // rounding to even is symmetric, so a rounded row takes the inverted
        // round-up flag of its magnitude as that one.
        assign row = kept ^ {KEEP_W{digit.neg}};
        assign row_term[j] = PSUM_W'({~row[KEEP_W-1], row[KEEP_W-2:0]}) << SHIFT;

        if (DROP > 0) begin : g_rounded
          logic [NUM_MULTS-1:0] select;

          assign select = {digit.four, digit.three, digit.two, digit.one};
          assign inc_term[j] = PSUM_W'(digit.neg ^ (|(select & mult_round[sub][j])));
        end else begin : g_exact
          assign inc_term[j] = PSUM_W'(digit.neg) << SHIFT;
        end
      end

      if (PSUM_IN_W > 0) begin : g_chain
        assign psum_in_term = PSUM_W'({
          ~psum[sub][idx+1][PSUM_IN_W-1], psum[sub][idx+1][PSUM_IN_W-2:0]
        });
      end else begin : g_tail
        assign psum_in_term = '0;
      end

      // one compressor and one carry-propagate add per tap
      always_comb begin
        psum_nxt = BIAS + psum_in_term;
        for (int j = 0; j < DIGITS; j++) begin
          psum_nxt = psum_nxt + row_term[j] + inc_term[j];
        end
      end

      always_ff @(posedge i_clk) begin
        if (i_en) begin
          psum_r <= psum_nxt;
        end
      end

      assign psum[sub][idx] = PSUM_MAX_W'(psum_r);
    end
  end

  // ===========================================================================
  // Post-add: Y0 = A + z^-1 B, Y1 = C - A - B
  // ===========================================================================
  localparam int HEAD_B_W = canc_psum_w(KIND, NUM_TAPS, SUB_B, 0);

  logic signed [  HEAD_B_W-1:0]                 head_b_dly_r;
  logic signed [FFIR_OUT_W-1:0]                 y0_nxt;
  logic signed [FFIR_OUT_W-1:0]                 y1_nxt;
  logic        [           1:0][FFIR_OUT_W-1:0] y_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      head_b_dly_r <= HEAD_B_W'(psum[SUB_B][0]);
    end
  end

  assign y0_nxt = FFIR_OUT_W'(psum[SUB_A][0]) + FFIR_OUT_W'(head_b_dly_r);
  assign y1_nxt = FFIR_OUT_W'(psum[SUB_C][0]) - FFIR_OUT_W'(psum[SUB_A][0])
      - FFIR_OUT_W'(psum[SUB_B][0]);

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      y_r[0] <= y0_nxt;
      y_r[1] <= y1_nxt;
    end
  end

  assign o_y = y_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  initial begin
    assert (NUM_TAPS % 2 == 0 && NUM_TAPS > 0 && (KIND == KIND_WINDOW || NUM_TAPS % BLOCK_TAPS == 0))
    else $fatal(1, "NUM_TAPS must be even, and a multiple of BLOCK_TAPS for echo and NEXT");
    assert (out_bound_w() <= FFIR_OUT_W)
    else $fatal(1, "fast-FIR output width too narrow for Y1");
    assert (CANC_TRUNC > 0)
    else $fatal(1, "row rounding needs a nonzero CANC_TRUNC");
  end

  // lane writes land in enabled cycles only
  property p_write_enabled;
    @(posedge i_clk) disable iff (!i_rst_n) |i_lms_wr_en |-> i_en;
  endproperty
  a_write_enabled :
  assert property (p_write_enabled)
  else $error("coefficient write outside an enabled cycle");

  // a lane of the short block has no tap past the last one
  logic [NUM_BLOCKS-1:0][1:0] missing_write;

  always_comb begin
    for (int block = 0; block < NUM_BLOCKS; block++) begin
      for (int par = 0; par < 2; par++) begin
        missing_write[block][par] = i_lms_wr_en[block][par] &&
            BLOCK_TAPS * block + 2 * int'(i_lms_wr_index[block][par]) + par >= NUM_TAPS;
      end
    end
  end

  a_write_tap_exists :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) missing_write == '0)
  else $error("lane write to a tap past the last one");

  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_en, i_lms_wr_en, i_lms_rd_index}
  ))
  else $error("unknown control input");

  a_write_index_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |i_lms_wr_en |-> !$isunknown(
      i_lms_wr_index
  ))
  else $error("unknown write index");

endmodule
