// =============================================================================
// apd_placer_energy.sv : placer pass control and bin energies
// =============================================================================

module apd_placer_energy
  import apd_pkg::*;
(
    input  logic                                               i_clk,
    input  logic                                               i_rst_n,
    input  logic                                               i_en,
    input  logic                                               i_run,
    input  train_state_e                                       i_state,
    input  logic         [         PHASE_W-1:0]                i_lms_rd_phase,
    // configuration
    input  logic                                               i_enable,
    input  logic         [                 7:0]                i_dwell,
    input  logic         [                 7:0]                i_sweep_dwell,
    input  logic         [                 3:0]                i_shift,
    // error and regressors of cycle E
    input  errq_t        [           LANES-1:0]                i_err,
    input  logic         [           LANES-1:0]                i_err_ok,
    input  regq_t        [REGR_BLOCKS_FULL-1:0]                i_regr,
    // pass restart of cycle E
    output logic                                               o_restart,
    // energies of both bins of a bin pair, with the last frame's flags
    output logic                                               o_fin,
    output logic                                               o_fin_end,
    output logic         [$clog2(PLACER_BINS/2)-1:0]           o_fin_pair,
    output logic         [                 1:0][18:0]          o_energy
);

  // verilog_format: off
  // ===========================================================================
  // Geometry and widths
  // ===========================================================================
  localparam int BIN_PAIRS   = PLACER_BINS / 2;
  localparam int PAIR_W      = $clog2(BIN_PAIRS);
  localparam int LAG_PAIRS   = FRAME_CYCLES;
  localparam int DWELL_W     = 8;
  localparam int COUNT_W     = DWELL_W + 1;
  localparam int CFG_SHIFT_W = 4;

  // |e_q x_q| <= 896, so 255 frames stay below 2^18
  localparam int PROD_W      = ERRQ_W + REGQ_W;
  localparam int ACC_W       = 19;
  localparam int LEVEL_W     = 8;
  localparam int SQUARE_W    = 2 * LEVEL_W - 1;
  localparam int ENERGY_W    = 19;

  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(FRAME_CYCLES - 1);

  localparam logic signed [LEVEL_W-1:0] LEVEL_MAX = {1'b0, {(LEVEL_W - 1) {1'b1}}};
  localparam logic signed [LEVEL_W-1:0] LEVEL_MIN = {1'b1, {(LEVEL_W - 1) {1'b0}}};
  // verilog_format: on

  // ===========================================================================
  // Types and helpers
  // ===========================================================================
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef acc_t [LANES-1:0] acc_pair_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [LEVEL_W-1:0] level_t;

  function automatic logic placer_state(input train_state_e state);
    return state inside {ST_ECHO, ST_XTALK, ST_EQUALIZER, ST_DFE_EXPORT, ST_DATA};
  endfunction

  function automatic logic direct_state(input train_state_e state);
    return state inside {ST_ECHO, ST_XTALK};
  endfunction

  function automatic logic signed [LEVEL_W-1:0] sat_level(input acc_t value);
    if (value > ACC_W'(LEVEL_MAX)) return LEVEL_MAX;
    if (value < ACC_W'(LEVEL_MIN)) return LEVEL_MIN;
    return value[LEVEL_W-1:0];
  endfunction

  // ===========================================================================
  // Pass control, read cycle E
  // ===========================================================================
  train_state_e                   state_r;
  logic                           restart;
  logic                           boundary;
  logic         [    DWELL_W-1:0] dwell_len;
  logic                           running_r;
  logic         [     PAIR_W-1:0] pair_r;
  logic         [    DWELL_W-1:0] frames_r;
  logic                           first_r;
  logic                           last_r;
  logic         [CFG_SHIFT_W-1:0] dwell_shift_r;
  logic         [    COUNT_W-1:0] next_number;

  assign restart = i_en && (!i_run || !i_enable || !placer_state(i_state) || i_state != state_r);
  assign boundary = i_en && i_lms_rd_phase == LAST_PHASE && !restart;
  assign dwell_len = direct_state(i_state) ? i_sweep_dwell : i_dwell;
  assign next_number = (!running_r || last_r) ? COUNT_W'(1) : COUNT_W'(frames_r) + COUNT_W'(2);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_SILENT;
    end else if (i_en) begin
      state_r <= i_state;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r     <= 1'b0;
      pair_r        <= '0;
      frames_r      <= '0;
      first_r       <= 1'b0;
      last_r        <= 1'b0;
      dwell_shift_r <= '0;
    end else if (restart) begin
      running_r <= 1'b0;
    end else if (boundary) begin
      running_r <= 1'b1;
      if (!running_r || last_r) begin
        pair_r   <= running_r ? pair_r + 1'b1 : '0;
        frames_r <= '0;
        first_r  <= 1'b1;
      end else begin
        frames_r <= frames_r + 1'b1;
        first_r  <= 1'b0;
      end
      last_r <= next_number >= COUNT_W'(dwell_len);
      if (next_number >= COUNT_W'(dwell_len)) begin
        dwell_shift_r <= i_shift;
      end
    end
  end

  // ===========================================================================
  // Input register, end of cycle E
  // ===========================================================================
  logic                    in_valid_r;
  logic                    in_first_r;
  logic                    in_last_r;
  logic  [    PHASE_W-1:0] in_phase_r;
  logic  [     PAIR_W-1:0] in_pair_r;
  logic  [CFG_SHIFT_W-1:0] in_shift_r;
  errq_t [      LANES-1:0] err_r;
  logic  [      LANES-1:0] err_ok_r;
  regq_t [            1:0] regr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else if (i_en) begin
      in_valid_r <= running_r && !restart;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      in_first_r <= first_r;
      in_last_r  <= last_r;
      in_phase_r <= i_lms_rd_phase;
      in_pair_r  <= pair_r;
      in_shift_r <= dwell_shift_r;
      err_r      <= i_err;
      err_ok_r   <= i_err_ok;
      regr_r[0]  <= i_regr[{pair_r, 1'b0}];
      regr_r[1]  <= i_regr[{pair_r, 1'b1}];
    end
  end

  // ===========================================================================
  // Accumulators, cycle E+1
  // ===========================================================================
  // Lag pair p of both bins sits at the head in the cycle of phase p, and the
  // updated pair moves to the tail, so no lag pair needs a read multiplexer.
  acc_pair_t [            1:0][LAG_PAIRS-1:0] acc_r;
  acc_pair_t [            1:0]                acc_head;
  logic                                       fin_a_r;
  logic                                       fin_a_first_r;
  logic                                       fin_a_end_r;
  logic      [     PAIR_W-1:0]                fin_a_pair_r;
  logic      [CFG_SHIFT_W-1:0]                fin_a_shift_r;

  always_comb begin
    prod_t product;
    acc_t  base;
    acc_t  addend;
    for (int b = 0; b < 2; b++) begin
      for (int par = 0; par < LANES; par++) begin
        product = err_r[par] * regr_r[b];
        if (!err_ok_r[par]) addend = '0;
        else addend = ACC_W'(product);
        if (in_first_r) base = '0;
        else base = acc_r[b][0][par];
        acc_head[b][par] = base + addend;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en && in_valid_r) begin
      for (int b = 0; b < 2; b++) begin
        acc_r[b] <= {acc_head[b], acc_r[b][LAG_PAIRS-1:1]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fin_a_r <= 1'b0;
    end else if (i_en) begin
      fin_a_r <= in_valid_r && in_last_r && !restart;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      fin_a_first_r <= in_phase_r == '0;
      fin_a_end_r   <= in_phase_r == LAST_PHASE;
      fin_a_pair_r  <= in_pair_r;
      fin_a_shift_r <= in_shift_r;
    end
  end

  // ===========================================================================
  // Energy, cycles E+2 to E+4
  // ===========================================================================
  level_t [       1:0][   LANES-1:0]               level_r;
  logic   [       1:0][   LANES-1:0][SQUARE_W-1:0] square_r;
  logic   [       1:0][ENERGY_W-1:0]               energy_r;
  logic                                            fin_b_r;
  logic                                            fin_c_r;
  logic                                            fin_b_first_r;
  logic                                            fin_c_first_r;
  logic                                            fin_b_end_r;
  logic                                            fin_c_end_r;
  logic   [PAIR_W-1:0]                             fin_b_pair_r;
  logic   [PAIR_W-1:0]                             fin_c_pair_r;

  // the lag pair updated last cycle sits at the tail
  always_ff @(posedge i_clk) begin
    if (i_en && fin_a_r) begin
      for (int b = 0; b < 2; b++) begin
        for (int par = 0; par < LANES; par++) begin
          level_r[b][par] <= sat_level(acc_r[b][LAG_PAIRS-1][par] >>> fin_a_shift_r);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en && fin_b_r) begin
      for (int b = 0; b < 2; b++) begin
        for (int par = 0; par < LANES; par++) begin
          square_r[b][par] <= level_r[b][par] * level_r[b][par];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en && fin_c_r) begin
      for (int b = 0; b < 2; b++) begin
        energy_r[b] <= (fin_c_first_r ? '0 : energy_r[b]) + ENERGY_W'(square_r[b][0]) +
            ENERGY_W'(square_r[b][1]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fin_b_r <= 1'b0;
      fin_c_r <= 1'b0;
    end else if (i_en) begin
      fin_b_r <= fin_a_r && !restart;
      fin_c_r <= fin_b_r && !restart;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      fin_b_first_r <= fin_a_first_r;
      fin_c_first_r <= fin_b_first_r;
      fin_b_end_r   <= fin_a_end_r;
      fin_c_end_r   <= fin_b_end_r;
      fin_b_pair_r  <= fin_a_pair_r;
      fin_c_pair_r  <= fin_b_pair_r;
    end
  end

  assign o_restart  = restart;
  assign o_fin      = fin_c_r;
  assign o_fin_end  = fin_c_end_r;
  assign o_fin_pair = fin_c_pair_r;
  assign o_energy   = energy_r;

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================
  localparam int ACC_BOUND = 255 * 896;

  // accumulators stay inside the bound of the longest dwell
  for (genvar b = 0; b < 2; b++) begin : g_acc_bound
    for (genvar par = 0; par < LANES; par++) begin : g_par
      a_acc_bound :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        fin_a_r |-> acc_r[b][LAG_PAIRS-1][par] <= ACC_W'(ACC_BOUND) &&
            acc_r[b][LAG_PAIRS-1][par] >= -ACC_W'(ACC_BOUND));
    end
  end

  // the dwell count never passes the longest dwell
  a_frames_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frames_r < DWELL_W'(255));
`endif

endmodule
