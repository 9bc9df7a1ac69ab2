// =============================================================================
// tb.sv : unit testbench of the transmit history store
// =============================================================================

module tb;

  import apd_pkg::*;
  import hist_model_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int REGR_BLOCKS = 64;
  localparam int HALF_PERIOD = 5;
  localparam int MAX_LAG = LAG_RANGE - 1;
  localparam int SPEC_LAG = 1000;

  // ===========================================================================
  // Device under test
  // ===========================================================================
  logic                         clk;
  logic                         rst_n;
  logic                         en;
  logic  [    PHASE_W-1:0]      phi;
  dac_t  [            1:0]      x;
  logic  [            5:0][9:0] stream_lag;
  dac_t  [            5:0][1:0] stream;
  regq_t [REGR_BLOCKS-1:0]      regr;

  apd_hist_store #(
      .REGR_BLOCKS(REGR_BLOCKS)
  ) dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_en        (en),
      .i_phi       (phi),
      .i_x         (x),
      .i_stream_lag(stream_lag),
      .o_stream    (stream),
      .o_regr      (regr)
  );

  initial clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  // ===========================================================================
  // State
  // ===========================================================================
  hist_model   model;
  longint      e;
  int          lag_queue     [STREAMS] [        $];
  int          lag_drive     [STREAMS];
  int          lag_pending   [STREAMS];
  int          apply_phase   [STREAMS];
  int          hold          [STREAMS];
  bit          covered       [STREAMS] [LAG_RANGE];
  int          en_mode;
  int          en_left;
  int          en_count;
  longint      stream_checks;
  longint      regr_checks;
  longint      frames;
  int unsigned seed;

  function automatic int rand_range(int low, int high);
    return low + int'($urandom % unsigned'(high - low + 1));
  endfunction

  function automatic void shuffle_push(int s, int values[$]);
    int pick;
    while (values.size() > 0) begin
      pick = rand_range(0, values.size() - 1);
      lag_queue[s].push_back(values[pick]);
      values.delete(pick);
    end
  endfunction

  // DAC samples: uniform, with the extremes and zero weighted up
  function automatic int new_sample();
    int r;
    r = rand_range(0, 99);
    if (r < 5) return -512;
    if (r < 10) return 511;
    if (r < 14) return 0;
    return rand_range(-512, 511);
  endfunction

  // symbol enable: whole cadences and random patterns in segments
  function automatic bit next_enable();
    if (en_left == 0) begin
      en_mode  = rand_range(0, 4);
      en_left  = rand_range(40, 400);
      en_count = 0;
    end
    en_left--;
    en_count++;
    case (en_mode)
      0:       return 1'b1;
      1:       return (en_count % 2) == 0;
      2:       return (en_count % 4) == 0;
      3:       return rand_range(0, 1) == 1;
      default: return rand_range(0, 99) < 85;
    endcase
  endfunction

  // ===========================================================================
  // Lag programs
  // ===========================================================================
  function automatic void program_near(int s);
    int values[$];
    for (int l = 0; l <= 40; l++) values.push_back(l);
    shuffle_push(s, values);
  endfunction

  function automatic void program_edges(int s);
    int values[$];
    for (int k = 0; k <= LAG_RANGE / 16; k++) begin
      for (int d = -2; d <= 2; d++) begin
        if (16 * k + d >= 0 && 16 * k + d <= MAX_LAG) values.push_back(16 * k + d);
      end
    end
    values.push_back(999);
    values.push_back(SPEC_LAG);
    values.push_back(1001);
    values.push_back(MAX_LAG);
    shuffle_push(s, values);
  endfunction

  function automatic void program_sweep(int s);
    int values[$];
    for (int l = 0; l <= MAX_LAG; l++) values.push_back(l);
    shuffle_push(s, values);
  endfunction

  function automatic void program_after_reset(int s);
    int values[$];
    for (int k = 0; k < 6; k++) values.push_back(rand_range(900, MAX_LAG));
    values.push_back(SPEC_LAG);
    values.push_back(MAX_LAG);
    values.push_back(0);
    for (int k = 0; k < 300; k++) values.push_back(rand_range(0, MAX_LAG));
    shuffle_push(s, values);
  endfunction

  // at the first cycle of a frame, start the next lag of every stream due
  function automatic void plan_frame();
    for (int s = 0; s < STREAMS; s++) begin
      if (hold[s] > 0) hold[s]--;
      if (hold[s] == 0) begin
        apply_phase[s] = rand_range(0, FRAME_CYCLES - 1);
        if (rand_range(0, 99) < 6) begin
          // a short random lag now and then changes the lag at consecutive boundaries
          lag_pending[s] = rand_range(0, MAX_LAG);
          hold[s]        = rand_range(1, 2);
        end else begin
          if (lag_queue[s].size() > 0) lag_pending[s] = lag_queue[s].pop_front();
          else lag_pending[s] = rand_range(0, MAX_LAG);
          hold[s] = rand_range(3, 5);
        end
      end
    end
  endfunction

  // ===========================================================================
  // Checks of one enabled cycle
  // ===========================================================================
  task automatic check_cycle();
    int want;
    for (int s = 0; s < STREAMS; s++) begin
      if (e >= 0 && model.stream_valid(s, e)) begin
        for (int lane = 0; lane < LANES; lane++) begin
          want = model.stream_expect(s, e, lane);
          if (int'(stream[s][lane]) != want) begin
            $fatal(1, "FAIL stream %0d lane %0d cycle %0d lag %0d: got %0d want %0d", s, lane, e,
                   model.lag[s], int'(stream[s][lane]), want);
          end
        end
        covered[s][model.lag[s]] = 1'b1;
        stream_checks++;
      end
    end
    for (int b = 0; b < REGR_BLOCKS; b++) begin
      want = model.regr_expect(e, b);
      if (int'(regr[b]) != want) begin
        $fatal(1, "FAIL regr block %0d cycle %0d: got %0d want %0d", b, e, int'(regr[b]), want);
      end
      regr_checks++;
    end
  endtask

  // ===========================================================================
  // One clock
  // ===========================================================================
  task automatic clock_cycle(input bit in_reset);
    bit enabled;
    @(negedge clk);
    enabled = next_enable();
    en      = enabled;
    rst_n   = !in_reset;
    if (enabled && !in_reset) begin
      phi = PHASE_W'(e & longint'(FRAME_CYCLES) - 1);
      if (e >= 1) begin
        model.push(new_sample());
        model.push(new_sample());
        x[0] = dac_t'(model.sample(2 * (e - 1)));
        x[1] = dac_t'(model.sample(2 * (e - 1) + 1));
      end else begin
        x = '0;
      end
      if (phi == 0) begin
        plan_frame();
        frames++;
      end
      for (int s = 0; s < STREAMS; s++) begin
        if (int'(phi) == apply_phase[s]) lag_drive[s] = lag_pending[s];
        stream_lag[s] = 10'(lag_drive[s]);
      end
    end else begin
      // inputs outside enabled cycles are junk
      phi = PHASE_W'($urandom);
      x   = 2 * DAC_W'($urandom);
      for (int s = 0; s < STREAMS; s++) begin
        stream_lag[s] = rand_range(0, 1) == 1 ? 10'($urandom) : 10'(lag_drive[s]);
      end
    end
    #1;
    if (enabled && !in_reset) check_cycle();
    @(posedge clk);
    if (enabled && !in_reset) begin
      if (phi == PHASE_W'(FRAME_CYCLES - 1)) begin
        for (int s = 0; s < STREAMS; s++) model.sample_lag(s, lag_drive[s], e);
      end
      e++;
    end
  endtask

  // reset, then the flush runs from E = -FLUSH_CYCLES with zero DAC words
  task automatic reset_and_flush();
    int clocks;
    clocks = rand_range(2, 12);
    for (int c = 0; c < clocks; c++) clock_cycle(1'b1);
    model.restart();
    e = -longint'(FLUSH_CYCLES);
    for (int s = 0; s < STREAMS; s++) hold[s] = 0;
  endtask

  task automatic run_until_empty(int extra_frames);
    bit busy;
    longint stop;
    busy = 1'b1;
    while (busy) begin
      clock_cycle(1'b0);
      busy = 1'b0;
      for (int s = 0; s < STREAMS; s++) busy |= lag_queue[s].size() > 0;
    end
    stop = frames + longint'(extra_frames);
    while (frames < stop) clock_cycle(1'b0);
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================
  initial begin
    int missing;
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    void'($urandom(seed));
    model         = new();
    stream_checks = 0;
    regr_checks   = 0;
    frames        = 0;
    en_left       = 0;
    rst_n         = 1'b0;
    en            = 1'b0;
    phi           = '0;
    x             = '0;
    stream_lag    = '0;
    for (int s = 0; s < STREAMS; s++) begin
      lag_drive[s]   = 0;
      lag_pending[s] = 0;
      apply_phase[s] = 0;
      hold[s]        = 0;
      for (int l = 0; l < LAG_RANGE; l++) covered[s][l] = 1'b0;
      program_near(s);
      program_edges(s);
      program_sweep(s);
    end

    // first episode: newest lags, word edges, then every lag on every stream
    reset_and_flush();
    run_until_empty(6);

    // second episode: a reset leaves old words in the SRAM, deep lags must
    // read zero history until the new samples reach them
    for (int s = 0; s < STREAMS; s++) program_after_reset(s);
    reset_and_flush();
    run_until_empty(8);

    missing = 0;
    for (int s = 0; s < STREAMS; s++) begin
      for (int l = 0; l <= MAX_LAG; l++) begin
        if (!covered[s][l]) begin
          if (missing < 10) $display("lag %0d of stream %0d never checked", l, s);
          missing++;
        end
      end
    end
    if (missing != 0) $fatal(1, "FAIL %0d stream lags not covered", missing);

    $display("PASS hist seed %0d: %0d frames, %0d stream checks, %0d regressor checks", seed,
             frames, stream_checks, regr_checks);
    $finish;
  end

endmodule
