// =============================================================================
// apd_ffir_check.sv : stimulus and checks for one fast-FIR instance
// =============================================================================

module apd_ffir_check
  import apd_pkg::*;
  import apd_ffir_model_pkg::*;
#(
    parameter int KIND     = KIND_ECHO,
    parameter int NUM_TAPS = 32,
    parameter int SALT     = 1,
    parameter int RUN_LEN  = 1000,
    parameter bit SWEEP    = 0,
    // gate-level vectors: inputs before every edge and every checked output
    parameter string VECTOR_FILE = ""
) (
    input  logic i_clk,
    output logic o_done
);

  timeunit 1ns; timeprecision 1ps;

  localparam int NUM_BLOCKS = (NUM_TAPS + BLOCK_TAPS - 1) / BLOCK_TAPS;
  localparam int SUB_TAPS = NUM_TAPS / 2;
  localparam int FILL = SUB_TAPS + 6;

  typedef enum int {
    X_ZERO,
    X_MIN,
    X_MAX,
    X_ALTERNATE,
    X_RAIL,
    X_RANDOM
  } x_mode_e;

  typedef enum int {
    C_MIN,
    C_MAX,
    C_RAIL,
    C_RANDOM,
    C_MIXED
  } coef_mode_e;

  // ===========================================================================
  // Device under test
  // ===========================================================================
  logic                                                    rst_n;
  logic                                                    en;
  dac_t      [           1:0]                              x;
  logic      [           1:0][FFIR_OUT_W-1:0]              y;
  logic      [NUM_BLOCKS-1:0][           1:0][PHASE_W-1:0] rd_index;
  logic      [NUM_BLOCKS-1:0][           1:0][PHASE_W-1:0] wr_index;
  lms_coef_t [NUM_BLOCKS-1:0][           1:0]              rd_coef;
  logic      [NUM_BLOCKS-1:0][           1:0]              wr_en;
  lms_coef_t [NUM_BLOCKS-1:0][           1:0]              wr_coef;

  apd_ffir #(
      .KIND    (KIND),
      .NUM_TAPS(NUM_TAPS)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_en          (en),
      .i_x           (x),
      .o_y           (y),
      .i_lms_rd_index(rd_index),
      .i_lms_wr_index(wr_index),
      .o_lms_rd_coef (rd_coef),
      .i_lms_wr_en   (wr_en),
      .i_lms_wr_coef (wr_coef)
  );

  // ===========================================================================
  // Test state
  // ===========================================================================
  apd_rng        rng;
  apd_ffir_model model;
  x_mode_e       x_mode;
  coef_mode_e    coef_mode;
  int            en_percent;
  int            wr_percent;
  bit            wr_sweep;
  int            sweep_phase;
  bit            value_sweep;
  bit            value_both;
  longint        sweep_value;
  bit            checking;
  bit            prev_disabled;
  longint        y_prev        [2];
  longint        checked;
  longint        writes;
  longint        reads;
  longint        lane1_off;
  longint        settled;
  longint        last_write;
  longint        lane1_max_off;

  function automatic string name();
    return $sformatf(
        "ffir[%s %0d]",
        KIND == KIND_NEXT ? "next" : KIND == KIND_WINDOW ? "window" : "echo",
        NUM_TAPS
    );
  endfunction

  function automatic longint pick_x(input int lane);
    case (x_mode)
      X_ZERO:      return 0;
      X_MIN:       return -512;
      X_MAX:       return 511;
      X_ALTERNATE: return (lane == 0) ? -512 : 511;
      X_RAIL:      return rng.chance(50) ? -512 : 511;
      default:     return rng.range(-512, 511);
    endcase
  endfunction

  function automatic longint pick_coef(input int tap);
    case (coef_mode)
      C_MIN:    return model.stored_min(tap);
      C_MAX:    return model.stored_max(tap);
      C_RAIL:   return rng.chance(50) ? model.stored_min(tap) : model.stored_max(tap);
      C_RANDOM: return rng.range(model.stored_min(tap), model.stored_max(tap));
      default: begin
        if (rng.chance(20)) return rng.chance(50) ? model.stored_min(tap) : model.stored_max(tap);
        if (rng.chance(30)) return rng.range(-64, 63);
        return rng.range(model.stored_min(tap), model.stored_max(tap));
      end
    endcase
  endfunction

  // ===========================================================================
  // Gate-level vectors
  // ===========================================================================
  // Each line holds a time in ns, the packed inputs, the expected outputs and
  // the mask of the checked output bits. An I line gives the inputs 0.1 ns
  // before a rising edge, a C line the outputs checked at its time.
  localparam int IN_BITS = $bits({rst_n, en, x, rd_index, wr_index, wr_en, wr_coef});
  localparam int OUT_BITS = $bits({y, rd_coef});

  int vector_fd = 0;

  function automatic void vector_line(input string kind, input real at,
                                      input logic [OUT_BITS-1:0] want,
                                      input logic [OUT_BITS-1:0] mask);
    if (vector_fd == 0) return;
    $fdisplay(vector_fd, "%s %0.3f %h %h %h", kind, at,
              {rst_n, en, x, rd_index, wr_index, wr_en, wr_coef}, want, mask);
  endfunction

  always @(posedge i_clk) vector_line("I", $realtime - 0.1, '0, '0);

  // ===========================================================================
  // Checks
  // ===========================================================================
  // every lane reads at its own index
  task automatic check_reads();
    longint                  got;
    longint                  want;
    int                      phase;
    lms_coef_t [NUM_BLOCKS-1:0][1:0] want_all;
    want_all = '0;
    for (int block = 0; block < NUM_BLOCKS; block++) begin
      for (int par = 0; par < 2; par++) begin
        phase = int'(rd_index[block][par]);
        got   = longint'(rd_coef[block][par]);
        want  = model.read(block, par, phase);
        if (got !== want)
          $fatal(
              1,
              "%s: lane %0d/%0d phase %0d reads %0d, tap %0d holds %0d",
              name(),
              block,
              par,
              phase,
              got,
              16 * block + 2 * phase + par,
              want
          );
        want_all[block][par] = lms_coef_t'(want);
        reads++;
      end
    end
    vector_line("C", $realtime, {(2 * FFIR_OUT_W)'(0), want_all},
                {(2 * FFIR_OUT_W)'(0), {OUT_BITS - 2 * FFIR_OUT_W{1'b1}}});
  endtask

  // every phase of every lane, within the low half of one clock
  task automatic sweep_reads();
    for (int phase = 0; phase < 8; phase++) begin
      rd_index = {(2 * NUM_BLOCKS) {PHASE_W'(phase)}};
      #0.5;
      check_reads();
    end
  endtask

  task automatic check_y();
    longint want[2];
    longint direct;
    longint got;
    model.expected(want[0], want[1]);
    vector_line("C", $realtime, {FFIR_OUT_W'(want[1]), FFIR_OUT_W'(want[0]), (OUT_BITS - 2 * FFIR_OUT_W)'(0)},
                {{2 * FFIR_OUT_W{1'b1}}, (OUT_BITS - 2 * FFIR_OUT_W)'(0)});
    for (int lane = 0; lane < 2; lane++) begin
      got = longint'($signed(y[lane]));
      if (got !== want[lane])
        $fatal(
            1, "%s: cycle %0d lane %0d y=%0d, model %0d", name(), model.cycle, lane, got, want[lane]
        );
    end
    // rounding difference of C - A - B from the direct sum, with settled coefficients
    if (model.cycle - last_write > SUB_TAPS + 6) begin
      direct = model.direct_odd(model.cycle - 3);
      settled++;
      if (direct != want[1]) lane1_off++;
      if (direct - want[1] > lane1_max_off) lane1_max_off = direct - want[1];
      if (want[1] - direct > lane1_max_off) lane1_max_off = want[1] - direct;
    end
    checked++;
  endtask

  // ===========================================================================
  // One clock cycle of stimulus
  // ===========================================================================
  task automatic tick();
    longint x0;
    longint x1;
    longint value;
    int     tap;
    int     phase;

    @(negedge i_clk);
    en    = rng.chance(en_percent);
    wr_en = '0;

    // outputs are held from the last edge, which a disabled cycle leaves alone
    if (checking && en) check_y();
    if (checking && prev_disabled && (longint'($signed(
            y[0]
        )) != y_prev[0] || longint'($signed(
            y[1]
        )) != y_prev[1]))
      $fatal(1, "%s: o_y changed after a disabled cycle", name());
    y_prev[0] = longint'($signed(y[0]));
    y_prev[1] = longint'($signed(y[1]));
    prev_disabled = !en;

    // one shared index as the dense banks drive it, or one per lane
    phase = rng.below(8);
    for (int block = 0; block < NUM_BLOCKS; block++) begin
      for (int par = 0; par < 2; par++) begin
        rd_index[block][par] = PHASE_W'(rng.chance(50) ? phase : rng.below(8));
      end
    end
    #0.5;
    check_reads();

    if (!en) begin
      // ignored while disabled
      x[0] = dac_t'(rng.range(-512, 511));
      x[1] = dac_t'(rng.range(-512, 511));
      for (int block = 0; block < NUM_BLOCKS; block++)
      for (int par = 0; par < 2; par++) wr_index[block][par] = PHASE_W'(rng.below(8));
      return;
    end

    x0   = pick_x(0);
    x1   = pick_x(1);
    x[0] = dac_t'(x0);
    x[1] = dac_t'(x1);
    model.step(x0, x1);

    phase = rng.below(8);
    if (wr_sweep) begin
      phase = sweep_phase;
      sweep_phase = (sweep_phase + 1) % 8;
    end
    if (value_sweep) phase = 0;
    for (int block = 0; block < NUM_BLOCKS; block++) begin
      for (int par = 0; par < 2; par++) begin
        wr_index[block][par] = PHASE_W'((wr_sweep || rng.chance(50)) ? phase : rng.below(8));
        // taps 0 and 1 take the next filter value, with random bits below it
        if (value_sweep) begin
          wr_index[block][par] = '0;
          wr_coef[block][par] = lms_coef_t'(rng.range(-(1 << 19), (1 << 19) - 1));
          if (block == 0 && (par == 0 || value_both)) begin
            value = sweep_value * 16 + rng.range(0, 15);
            wr_en[block][par] = 1'b1;
            wr_coef[block][par] = lms_coef_t'(value);
            model.write(block, par, 0, value);
            last_write = model.cycle;
            writes++;
          end
          continue;
        end
        wr_coef[block][par] = lms_coef_t'(rng.range(-(1 << 19), (1 << 19) - 1));
        tap = 16 * block + 2 * int'(wr_index[block][par]) + par;
        // a lane of a short block has no tap past the last one
        if (tap < NUM_TAPS && (wr_sweep || rng.chance(wr_percent))) begin
          value = pick_coef(tap);
          wr_en[block][par] = 1'b1;
          wr_coef[block][par] = lms_coef_t'(value);
          model.write(block, par, int'(wr_index[block][par]), value);
          last_write = model.cycle;
          writes++;
        end
      end
    end
  endtask

  task automatic run(input int cycles);
    longint stop_cycle;
    stop_cycle = model.cycle + cycles;
    while (model.cycle < stop_cycle) tick();
  endtask

  // one disabled cycle that reads every phase
  task automatic idle_sweep();
    @(negedge i_clk);
    en    = 1'b0;
    wr_en = '0;
    prev_disabled = 1'b0;
    sweep_reads();
  endtask

  // reset, then zero input until every delay line holds zeros
  task automatic reset_and_flush();
    checking = 1'b0;
    @(negedge i_clk);
    rst_n = 1'b0;
    wr_en = '0;
    repeat (3) begin
      @(negedge i_clk);
      en = rng.chance(50);
    end
    @(negedge i_clk);
    rst_n = 1'b1;
    en    = 1'b0;
    prev_disabled = 1'b0;
    model.reset();
    last_write = 0;
    sweep_reads();
    x_mode     = X_ZERO;
    wr_percent = 0;
    wr_sweep   = 1'b0;
    run(FILL);
    checking = 1'b1;
  endtask

  // load every tap in eight enabled cycles, then play the input patterns
  task automatic extreme_set(input coef_mode_e mode);
    coef_mode   = mode;
    wr_sweep    = 1'b1;
    sweep_phase = 0;
    x_mode      = X_ZERO;
    run(8);
    wr_sweep = 1'b0;
    idle_sweep();
    for (int mode = X_MIN; mode <= X_RANDOM; mode++) begin
      x_mode = x_mode_e'(mode);
      run(FILL);
    end
  endtask

  // Every filter value of tap 0, one per enabled cycle, first alone and then
  // with tap 1 equal to it, so H0 + H1 takes every even value of its range.
  task automatic value_sweep_run();
    longint low;
    longint high;
    low         = -(longint'(1) <<< (model.filter_w(0) - 1));
    high        = (longint'(1) <<< (model.filter_w(0) - 1)) - 1;
    en_percent  = 100;
    wr_percent  = 0;
    value_sweep = 1'b1;
    for (int both = 0; both < 2; both++) begin
      value_both = both != 0;
      for (longint value = low; value <= high; value++) begin
        sweep_value = value;
        x_mode = rng.chance(25) ? X_RAIL : X_RANDOM;
        run(1);
      end
    end
    value_sweep = 1'b0;
    value_both  = 1'b0;
    x_mode      = X_RANDOM;
    run(FILL);
    $display("%s: tap 0 swept over %0d to %0d", name(), low, high);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    o_done        = 1'b0;
    rng           = new(64'($urandom()) ^ (64'(SALT) << 32) ^ 64'(NUM_TAPS));
    vector_fd     = (VECTOR_FILE == "") ? 0 : $fopen(VECTOR_FILE, "w");
    model         = new(KIND, NUM_TAPS);
    checked       = 0;
    writes        = 0;
    reads         = 0;
    lane1_off     = 0;
    settled       = 0;
    last_write    = 0;
    lane1_max_off = 0;
    rst_n         = 1'b0;
    en            = 1'b0;
    x             = '0;
    wr_en         = '0;
    wr_coef       = '0;
    rd_index      = '0;
    wr_index      = '0;
    en_percent    = 100;
    checking      = 1'b0;
    prev_disabled = 1'b0;
    value_sweep   = 1'b0;
    value_both    = 1'b0;
    sweep_value   = 0;

    for (int tap = 0; tap < NUM_TAPS; tap++) begin
      if (model.filter_w(tap) != canc_coef_w(KIND, tap))
        $fatal(1, "%s: package width of tap %0d differs from the datasheet table", name(), tap);
    end

    // extremes, every cycle enabled and then with gaps
    reset_and_flush();
    extreme_set(C_MAX);
    extreme_set(C_MIN);
    en_percent = 60;
    extreme_set(C_RAIL);
    extreme_set(C_MAX);

    // random coefficients written in mid-stream at random phases
    coef_mode  = C_MIXED;
    x_mode     = X_RANDOM;
    wr_percent = 30;
    en_percent = 75;
    run(RUN_LEN);
    x_mode = X_RAIL;
    coef_mode = C_RAIL;
    run(RUN_LEN / 4);

    if (SWEEP) begin
      reset_and_flush();
      value_sweep_run();
    end

    // reset in mid-stream clears the coefficients
    en_percent = 50;
    reset_and_flush();
    coef_mode = C_RANDOM;
    x_mode = X_RANDOM;
    wr_percent = 50;
    run(RUN_LEN / 2);
    idle_sweep();

    $display("%s: %0d outputs, %0d writes, %0d reads checked", name(), checked, writes, reads);
    $display("%s: lane 1 differs from the direct sum in %0d of %0d settled outputs, by at most %0d",
             name(), lane1_off, settled, lane1_max_off);
    if (vector_fd != 0) $fclose(vector_fd);
    o_done = 1'b1;
  end

endmodule
