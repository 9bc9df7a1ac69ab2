// =============================================================================
// tb.sv : echo bank, NEXT bank and replica unit testbench
// =============================================================================

module tb;

  timeunit 1ns; timeprecision 1ps;

  import apd_pkg::*;
  import apd_ffir_model_pkg::*;

  localparam int ECHO_TAPS = 32;
  localparam int NEXT_TAPS = 16;
  localparam int ECHO_BLOCKS = ECHO_TAPS / BLOCK_TAPS;
  localparam int NEXT_BLOCKS = NEXT_TAPS / BLOCK_TAPS;
  localparam int RUN_LEN = 3000;
  localparam int REPLICA_LAT = 8;
  // interpolator row 0, the unit centre tap, with the lag origin at zero
  localparam logic [INTERP_TAPS-1:0][INTERP_COEF_W-1:0] UNIT_ROW =
      (INTERP_TAPS * INTERP_COEF_W)'(2 ** INTERP_SHIFT) << (INTERP_PRE * INTERP_COEF_W);
  localparam longint RES_HI = 2 ** (RES_W - 1) - 1;
  localparam longint RES_LO = -(2 ** (RES_W - 1));

  // NEXT disturbers of each victim pair, in ascending order
  localparam int DISTURBER[NUM_PAIRS][OTHER_PAIRS] = '{
      '{1, 2, 3},
      '{0, 2, 3},
      '{0, 1, 3},
      '{0, 1, 2}
  };

  // ===========================================================================
  // Devices under test
  // ===========================================================================
  logic                                                        clk;
  logic                                                        rst_n;
  logic                                                        en;
  dac_t      [ NUM_PAIRS-1:0][      LANES-1:0]                 x;
  logic      [   PHASE_W-1:0]                                  rd_phase;
  logic      [   PHASE_W-1:0]                                  wr_phase;

  logic      [ NUM_PAIRS-1:0][      LANES-1:0][FFIR_OUT_W-1:0] echo_y;
  lms_coef_t [ NUM_PAIRS-1:0][ECHO_BLOCKS-1:0][     LANES-1:0] echo_rd_coef;
  logic      [ NUM_PAIRS-1:0][ECHO_BLOCKS-1:0][     LANES-1:0] echo_wr_en;
  lms_coef_t [ NUM_PAIRS-1:0][ECHO_BLOCKS-1:0][     LANES-1:0] echo_wr_coef;

  logic      [NEXT_PATHS-1:0][      LANES-1:0][FFIR_OUT_W-1:0] next_y;
  lms_coef_t [NEXT_PATHS-1:0][NEXT_BLOCKS-1:0][     LANES-1:0] next_rd_coef;
  logic      [NEXT_PATHS-1:0][NEXT_BLOCKS-1:0][     LANES-1:0] next_wr_en;
  lms_coef_t [NEXT_PATHS-1:0][NEXT_BLOCKS-1:0][     LANES-1:0] next_wr_coef;

  res_t      [ NUM_PAIRS-1:0][      LANES-1:0]                 replica;
  logic      [ NUM_PAIRS-1:0][      LANES-1:0][FFIR_OUT_W-1:0] win_y;

  // replica driven directly, for the saturation corners
  logic      [ NUM_PAIRS-1:0][      LANES-1:0][FFIR_OUT_W-1:0] sat_echo;
  logic      [NEXT_PATHS-1:0][      LANES-1:0][FFIR_OUT_W-1:0] sat_next;
  logic      [ NUM_PAIRS-1:0][      LANES-1:0][FFIR_OUT_W-1:0] sat_win;
  res_t      [ NUM_PAIRS-1:0][      LANES-1:0]                 sat_replica;

  apd_echo_bank #(
      .ECHO_TAPS(ECHO_TAPS)
  ) u_echo_bank (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_en          (en),
      .i_x           (x),
      .o_y           (echo_y),
      .i_lms_rd_phase(rd_phase),
      .i_lms_wr_phase(wr_phase),
      .o_lms_rd_coef (echo_rd_coef),
      .i_lms_wr_en   (echo_wr_en),
      .i_lms_wr_coef (echo_wr_coef)
  );

  apd_next_bank #(
      .NEXT_TAPS(NEXT_TAPS)
  ) u_next_bank (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_en          (en),
      .i_x           (x),
      .o_y           (next_y),
      .i_lms_rd_phase(rd_phase),
      .i_lms_wr_phase(wr_phase),
      .o_lms_rd_coef (next_rd_coef),
      .i_lms_wr_en   (next_wr_en),
      .i_lms_wr_coef (next_wr_coef)
  );

  apd_replica u_replica (
      .i_clk    (clk),
      .i_en     (en),
      .i_echo   (echo_y),
      .i_next   (next_y),
      .i_win    (win_y),
      .i_origin ('0),
      .i_coef   (UNIT_ROW),
      .o_replica(replica)
  );

  apd_replica u_replica_sat (
      .i_clk    (clk),
      .i_en     (en),
      .i_echo   (sat_echo),
      .i_next   (sat_next),
      .i_win    (sat_win),
      .i_origin ('0),
      .i_coef   (UNIT_ROW),
      .o_replica(sat_replica)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Models and state
  // ===========================================================================
  apd_rng        rng;
  apd_ffir_model echo_model[ NUM_PAIRS];
  apd_ffir_model next_model[NEXT_PATHS];
  longint        want_echo [ NUM_PAIRS] [LANES];
  longint        want_next [NEXT_PATHS] [LANES];
  longint        bank_sum  [         $];
  longint        direct_sum[         $];
  bit            checking;
  longint        enabled;
  longint        outputs;
  longint        replicas;
  longint        sat_high;
  longint        sat_low;
  longint        writes;

  function automatic longint sat_res(input longint value);
    if (value > RES_HI) return RES_HI;
    if (value < RES_LO) return RES_LO;
    return value;
  endfunction

  // replica sum rounded to the residual LSB, ties to even, then saturated
  function automatic longint replica_of(input longint total);
    return sat_res((total + 1 + ((total >>> 2) & 1)) >>> 2);
  endfunction

  function automatic longint out_value(input logic [FFIR_OUT_W-1:0] word);
    return longint'($signed(word));
  endfunction

  function automatic longint pick_out();
    case (rng.below(
        6
    ))
      0: return (longint'(1) <<< (FFIR_OUT_W - 1)) - 1;
      1: return -(longint'(1) <<< (FFIR_OUT_W - 1));
      2:
      return rng.range(-(longint'(1) <<< (FFIR_OUT_W - 1)), (longint'(1) <<< (FFIR_OUT_W - 1)) - 1);
      3: return rng.range(RES_HI * 4 / 5 - 256, RES_HI * 4 / 5 + 256);
      4: return rng.range(RES_LO * 4 / 5 - 256, RES_LO * 4 / 5 + 256);
      default: return rng.range(-2000, 2000);
    endcase
  endfunction

  function automatic longint pick_coef(apd_ffir_model model, input int tap);
    if (rng.chance(15)) return rng.chance(50) ? model.stored_min(tap) : model.stored_max(tap);
    return rng.range(model.stored_min(tap), model.stored_max(tap));
  endfunction

  // The bank keeps only the stored width of a tap, so random bits are placed
  // above it in some lane words and must not reach the read port or the filter.
  function automatic lms_coef_t lane_word(apd_ffir_model model, input int tap, input longint value);
    lms_coef_t word;
    word = lms_coef_t'(value);
    if (rng.chance(25))
      for (int index = model.stored_w(tap); index < LMS_COEF_W; index++)
      word[index] = rng.chance(50);
    return word;
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================
  task automatic check_filters();
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      echo_model[pair].expected(want_echo[pair][0], want_echo[pair][1]);
      for (int lane = 0; lane < LANES; lane++) begin
        if (out_value(echo_y[pair][lane]) != want_echo[pair][lane])
          $fatal(
              1,
              "echo pair %0d lane %0d: y=%0d, model %0d",
              pair,
              lane,
              out_value(
                  echo_y[pair][lane]
              ),
              want_echo[pair][lane]
          );
      end
    end
    for (int path = 0; path < NEXT_PATHS; path++) begin
      next_model[path].expected(want_next[path][0], want_next[path][1]);
      for (int lane = 0; lane < LANES; lane++) begin
        if (out_value(next_y[path][lane]) != want_next[path][lane])
          $fatal(
              1,
              "NEXT path %0d (pair %0d into %0d) lane %0d: y=%0d, model %0d",
              path,
              DISTURBER[path/OTHER_PAIRS][path%OTHER_PAIRS],
              path / OTHER_PAIRS,
              lane,
              out_value(
                  next_y[path][lane]
              ),
              want_next[path][lane]
          );
      end
    end
    outputs++;
  endtask

  task automatic check_reads(input int phase);
    for (int pair = 0; pair < NUM_PAIRS; pair++)
      for (int block = 0; block < ECHO_BLOCKS; block++)
        for (int par = 0; par < LANES; par++)
          if (longint'(echo_rd_coef[pair][block][par]) != echo_model[pair].read(block, par, phase))
            $fatal(
                1, "echo pair %0d lane %0d/%0d phase %0d read mismatch", pair, block, par, phase
            );
    for (int path = 0; path < NEXT_PATHS; path++)
      for (int block = 0; block < NEXT_BLOCKS; block++)
        for (int par = 0; par < LANES; par++)
          if (longint'(next_rd_coef[path][block][par]) != next_model[path].read(block, par, phase))
            $fatal(
                1, "NEXT path %0d lane %0d/%0d phase %0d read mismatch", path, block, par, phase
            );
  endtask

  // replica sums of the inputs sampled at the end of this enabled cycle
  task automatic push_replica_inputs();
    longint total;
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        total = out_value(echo_y[pair][lane]) + out_value(win_y[pair][lane]);
        for (int j = 0; j < OTHER_PAIRS; j++) total += out_value(next_y[OTHER_PAIRS*pair+j][lane]);
        bank_sum.push_back(replica_of(total));
        total = out_value(sat_echo[pair][lane]) + out_value(sat_win[pair][lane]);
        for (int j = 0; j < OTHER_PAIRS; j++)
        total += out_value(sat_next[OTHER_PAIRS*pair+j][lane]);
        if (replica_of(total) == RES_HI) sat_high++;
        if (replica_of(total) == RES_LO) sat_low++;
        direct_sum.push_back(replica_of(total));
      end
    end
  endtask

  // o_replica held in enabled cycle E carries the sums of cycle E - 8
  task automatic check_replica();
    longint want;
    if (enabled < REPLICA_LAT) return;
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        want = direct_sum.pop_front();
        if (longint'(sat_replica[pair][lane]) != want)
          $fatal(
              1,
              "replica (direct) pair %0d lane %0d: %0d, model %0d",
              pair,
              lane,
              longint'(sat_replica[pair][lane]),
              want
          );
        want = bank_sum.pop_front();
        if (checking && longint'(replica[pair][lane]) != want)
          $fatal(
              1,
              "replica pair %0d lane %0d: %0d, model %0d",
              pair,
              lane,
              longint'(replica[pair][lane]),
              want
          );
      end
    end
    if (checking) replicas++;
  endtask

  // ===========================================================================
  // One clock cycle
  // ===========================================================================
  task automatic tick(input int en_percent, input int wr_percent, input bit zero_x);
    int     phase;
    longint x_now [NUM_PAIRS][LANES];
    longint value;

    @(negedge clk);
    en = rng.chance(en_percent);
    echo_wr_en = '0;
    next_wr_en = '0;

    phase = rng.below(8);
    rd_phase = PHASE_W'(phase);
    #0.5;
    check_reads(phase);

    if (!en) begin
      x = '0;
      return;
    end

    if (checking) check_filters();
    check_replica();

    // inputs of this enabled cycle
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (zero_x) x_now[pair][lane] = 0;
        else if (rng.chance(10)) x_now[pair][lane] = rng.chance(50) ? -512 : 511;
        else x_now[pair][lane] = rng.range(-512, 511);
        x[pair][lane] = dac_t'(x_now[pair][lane]);
      end
    end
    for (int pair = 0; pair < NUM_PAIRS; pair++)
      echo_model[pair].step(x_now[pair][0], x_now[pair][1]);
    for (int victim = 0; victim < NUM_PAIRS; victim++) begin
      for (int j = 0; j < OTHER_PAIRS; j++) begin
        next_model[OTHER_PAIRS*victim+j].step(x_now[DISTURBER[victim][j]][0],
                                              x_now[DISTURBER[victim][j]][1]);
      end
    end

    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        sat_echo[pair][lane] = FFIR_OUT_W'(pick_out());
      end
    end
    for (int path = 0; path < NEXT_PATHS; path++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        sat_next[path][lane] = FFIR_OUT_W'(pick_out());
      end
    end
    // window sums: any word for the saturation corners, the engine bound otherwise
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        sat_win[pair][lane] = FFIR_OUT_W'(pick_out());
        win_y[pair][lane]   = FFIR_OUT_W'(zero_x ? 0 : rng.range(-590976, 590976));
      end
    end
    push_replica_inputs();

    // lane writes at one shared phase
    phase = rng.below(8);
    wr_phase = PHASE_W'(phase);
    for (int pair = 0; pair < NUM_PAIRS; pair++)
      for (int block = 0; block < ECHO_BLOCKS; block++)
        for (int par = 0; par < LANES; par++)
          if (rng.chance(wr_percent)) begin
            value = pick_coef(echo_model[pair], 16 * block + 2 * phase + par);
            echo_wr_en[pair][block][par] = 1'b1;
            echo_wr_coef[pair][block][par] =
                lane_word(echo_model[pair], 16 * block + 2 * phase + par, value);
            echo_model[pair].write(block, par, phase, value);
            writes++;
          end
    for (int path = 0; path < NEXT_PATHS; path++)
      for (int block = 0; block < NEXT_BLOCKS; block++)
        for (int par = 0; par < LANES; par++)
          if (rng.chance(wr_percent)) begin
            value = pick_coef(next_model[path], 16 * block + 2 * phase + par);
            next_wr_en[path][block][par] = 1'b1;
            next_wr_coef[path][block][par] =
                lane_word(next_model[path], 16 * block + 2 * phase + par, value);
            next_model[path].write(block, par, phase, value);
            writes++;
          end
    enabled++;
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    rng = new(64'($urandom()) ^ 64'h0C0F_FEE5);
    foreach (echo_model[pair]) echo_model[pair] = new(KIND_ECHO, ECHO_TAPS);
    foreach (next_model[path]) next_model[path] = new(KIND_NEXT, NEXT_TAPS);
    checking     = 1'b0;
    enabled      = 0;
    outputs      = 0;
    replicas     = 0;
    sat_high     = 0;
    sat_low      = 0;
    writes       = 0;
    rst_n        = 1'b0;
    en           = 1'b0;
    x            = '0;
    rd_phase     = '0;
    wr_phase     = '0;
    echo_wr_en   = '0;
    next_wr_en   = '0;
    echo_wr_coef = '0;
    next_wr_coef = '0;
    sat_echo     = '0;
    sat_next     = '0;
    sat_win      = '0;
    win_y        = '0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // flush: zero input until every chain holds zeros and the replica is filled
    repeat (ECHO_TAPS / 2 + REPLICA_LAT + 6) tick(100, 0, 1'b1);
    checking = 1'b1;

    // coefficients written in mid-stream, random enable
    repeat (RUN_LEN / 4) tick(100, 40, 1'b0);
    repeat (RUN_LEN) tick(70, 20, 1'b0);
    repeat (RUN_LEN / 4) tick(30, 50, 1'b0);

    if (sat_high == 0 || sat_low == 0) $fatal(1, "FAIL unit_canc: saturation corners not reached");
    $display(
        "canc: %0d cycles of 16 filters, %0d replica cycles, %0d writes, saturation %0d high %0d low",
        outputs, replicas, writes, sat_high, sat_low);
    $display("PASS unit_canc: echo bank, NEXT bank and replica match the model");
    $finish;
  end

endmodule
