// =============================================================================
// tb.sv : unit testbench of the window placer
// =============================================================================

module tb;

  import apd_pkg::*;
  import placer_model_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int HALF_PERIOD = 5;
  localparam int DUTS = 2;
  localparam int ECHO_TAPS_A = ECHO_TAPS_FULL;
  localparam int ECHO_TAPS_B = 32;
  localparam int PLANTS = 3;

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  logic                                                                      clk;
  logic                                                                      rst_n;
  logic                                                                      en;
  logic                                                                      run;
  train_state_e                                                              state;
  logic         [         PHASE_W-1:0]                                       phase;
  logic                                                                      enable;
  logic         [                 7:0]                                       dwell;
  logic         [                 7:0]                                       sweep_dwell;
  logic         [ PLACER_ENERGY_W-1:0]                                       thresh;
  logic         [    PLACER_MAG_W-1:0]                                       keep;
  logic         [                 3:0]                                       shift;
  logic         [                 3:0]                                       hold;
  logic         [     WIN_ENGINES-1:0]                                       lock;
  errq_t        [           LANES-1:0]                                       err;
  logic         [           LANES-1:0]                                       err_ok;
  regq_t        [REGR_BLOCKS_FULL-1:0]                                       regr;
  lms_coef_t    [     WIN_ENGINES-1:0][ WIN_BLOCKS-1:0][          LANES-1:0] lane_coef;
  logic         [     WIN_ENGINES-1:0][ WIN_BLOCKS-1:0][          LANES-1:0] lane_slot;
  logic         [     WIN_ENGINES-1:0][  WIN_LAG_W-1:0]                      lag;
  logic         [       WIN_IDX_W-1:0]                                       shadow;
  logic         [     WIN_ENGINES-1:0]                                       settling;

  // window engines of each device, emulated per device
  logic         [            DUTS-1:0]                                       move_busy;
  logic         [            DUTS-1:0]                                       move_done;
  logic         [            DUTS-1:0]                                       place_taken;
  logic         [            DUTS-1:0]                                       move_taken;
  logic         [            DUTS-1:0][WIN_ENGINES-1:0]                      place_req;
  logic         [            DUTS-1:0][WIN_ENGINES-1:0][      WIN_LAG_W-1:0] place_lag;
  logic         [            DUTS-1:0]                                       move_req;
  logic         [            DUTS-1:0][  WIN_LAG_W-1:0]                      move_lag;
  logic         [            DUTS-1:0][  WIN_IDX_W-1:0]                      move_victim;
  logic         [            DUTS-1:0]                                       move_cancel;
  logic         [            DUTS-1:0][PLACER_KEPT-1:0][   PLACER_BIN_W-1:0] bin;
  logic         [            DUTS-1:0][PLACER_KEPT-1:0][PLACER_ENERGY_W-1:0] energy;

  // every device has its own engine lags and shadow
  logic         [            DUTS-1:0][WIN_ENGINES-1:0][      WIN_LAG_W-1:0] dut_lag;
  logic         [            DUTS-1:0][  WIN_IDX_W-1:0]                      dut_shadow;

  for (genvar d = 0; d < DUTS; d++) begin : g_dut
    apd_placer #(
        .ECHO_TAPS(d == 0 ? ECHO_TAPS_A : ECHO_TAPS_B)
    ) dut (
        .i_clk         (clk),
        .i_rst_n       (rst_n),
        .i_en          (en),
        .i_run         (run),
        .i_state       (state),
        .i_lms_rd_phase(phase),
        .i_enable      (enable),
        .i_dwell       (dwell),
        .i_sweep_dwell (sweep_dwell),
        .i_thresh      (thresh),
        .i_keep        (keep),
        .i_shift       (shift),
        .i_hold        (hold),
        .i_lock        (lock),
        .i_err         (err),
        .i_err_ok      (err_ok),
        .i_regr        (regr),
        .i_lane_coef   (lane_coef),
        .i_lane_slot   (lane_slot),
        .i_lag         (dut_lag[d]),
        .i_shadow      (dut_shadow[d]),
        .i_settling    (settling),
        .i_move_busy   (move_busy[d]),
        .i_move_done   (move_done[d]),
        .o_place_req   (place_req[d]),
        .o_place_lag   (place_lag[d]),
        .i_place_taken (place_taken[d]),
        .o_move_req    (move_req[d]),
        .o_move_lag    (move_lag[d]),
        .o_move_victim (move_victim[d]),
        .i_move_taken  (move_taken[d]),
        .o_move_cancel (move_cancel[d]),
        .o_bin         (bin[d]),
        .o_energy      (energy[d])
    );
  end

  initial clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  // ===========================================================================
  // Environment state
  // ===========================================================================
  placer_model model           [       DUTS];
  placer_in_t  model_in;
  int          en_period;
  longint      cycle;
  longint      checks;
  int          errors;
  int          plant_bin       [     PLANTS];
  int          plant_lag       [     PLANTS];
  int          plant_gain      [     PLANTS];
  int          noise;
  int          err_mode;
  int          coef_mode       [WIN_ENGINES];
  int          coef_level      [WIN_ENGINES];
  int          env_lag         [       DUTS] [WIN_ENGINES];
  int          env_shadow      [       DUTS];
  bit          env_busy        [       DUTS];
  int          env_victim      [       DUTS];
  int          env_settle      [       DUTS];
  bit          env_cancel_seen [       DUTS];
  int          block_rate;
  bit          stall;
  int          state_rate;
  int          enable_rate;
  int          config_rate;
  int          manual_rate;
  int unsigned n_taken_place;
  int unsigned n_taken_move;
  int unsigned n_swap;
  int unsigned n_manual_cancel;

  function automatic int rand_range(int low, int high);
    return low + int'($urandom % unsigned'(high - low + 1));
  endfunction

  function automatic bit chance(int one_in);
    return one_in > 0 && ($urandom % unsigned'(one_in)) == 0;
  endfunction

  // ===========================================================================
  // Stimulus of one clock cycle
  // ===========================================================================
  function automatic void new_plants();
    for (int j = 0; j < PLANTS; j++) begin
      plant_bin[j]  = rand_range(0, PLACER_BINS - 1);
      plant_lag[j]  = rand_range(0, BLOCK_TAPS - 1);
      plant_gain[j] = rand_range(-24, 24);
    end
  endfunction

  function automatic void new_coef_modes();
    for (int w = 0; w < WIN_ENGINES; w++) begin
      coef_mode[w]  = rand_range(0, 3);
      coef_level[w] = rand_range(0, 160);
    end
    // equal magnitudes on two engines
    if (chance(2)) begin
      int a;
      int b;
      a = rand_range(0, WIN_ENGINES - 1);
      b = rand_range(0, WIN_ENGINES - 1);
      coef_mode[b] = coef_mode[a] == 0 ? 1 : coef_mode[a];
      coef_mode[a] = coef_mode[b];
      coef_level[b] = coef_level[a];
    end
  endfunction

  function automatic void new_config();
    dwell       = chance(8) ? 8'd0 : 8'(rand_range(1, 3));
    sweep_dwell = chance(8) ? 8'd0 : 8'(rand_range(1, 3));
    thresh      = chance(6) ? '0 : PLACER_ENERGY_W'(rand_range(0, 40000));
    keep        = chance(6) ? '1 : PLACER_MAG_W'(rand_range(0, 4000));
    shift       = 4'(rand_range(0, 9));
    hold        = 4'(rand_range(0, 3));
    lock        = chance(2) ? '0 : WIN_ENGINES'($urandom);
  endfunction

  function automatic void drive_errors();
    for (int par = 0; par < LANES; par++) begin
      int value;
      if (err_mode == 1) begin
        value = -128;
      end else begin
        value = rand_range(-noise, noise);
        for (int j = 0; j < PLANTS; j++) begin
          if (2 * int'(phase) + par == plant_lag[j]) begin
            value += plant_gain[j] * int'(regr[plant_bin[j]]);
          end
        end
        if (value > 127) value = 127;
        if (value < -128) value = -128;
      end
      err[par]    = errq_t'(value);
      err_ok[par] = err_mode == 1 || !chance(12);
    end
  endfunction

  // the chain shifts into every canceller LMS frame
  function automatic void shift_chain();
    for (int b = REGR_BLOCKS_FULL - 1; b > 0; b--) regr[b] = regr[b-1];
    regr[0] = err_mode == 1 ? -4'sd7 : regq_t'(2 * rand_range(-4, 3) + 1);
  endfunction

  function automatic void drive_lanes();
    for (int w = 0; w < WIN_ENGINES; w++) begin
      for (int b = 0; b < WIN_BLOCKS; b++) begin
        for (int t = 0; t < LANES; t++) begin
          int value;
          // a block-1 lane has a tap in four slots of eight
          lane_slot[w][b][t] = b == 0 || ((int'(phase) + w + t) % FRAME_CYCLES) < 4;
          case (coef_mode[w])
            0: value = rand_range(-coef_level[w], coef_level[w]) * 16 + rand_range(0, 15);
            1: value = coef_level[w] * 16 + 7;
            2: value = -coef_level[w] * 16 - rand_range(1, 16);
            default: value = rand_range(-2048 * 16, 2047 * 16);
          endcase
          if (!lane_slot[w][b][t]) value = rand_range(-32768, 32767);
          lane_coef[w][b][t] = lms_coef_t'(value);
        end
      end
    end
  endfunction

  // ===========================================================================
  // Window engines of one device, at a frame boundary (LMS phase 3)
  // ===========================================================================
  function automatic void engines_boundary(int d);
    if (stall || chance(block_rate)) return;

    // a manual placement: one engine moves, and a move in flight is cancelled
    if (chance(manual_rate)) begin
      env_lag[d][rand_range(0, WIN_ENGINES-1)] = rand_range(0, WIN_LAG_MAX);
      if (env_busy[d]) begin
        env_busy[d] = 0;
        n_manual_cancel++;
      end
      return;
    end

    if (env_cancel_seen[d]) begin
      env_busy[d]        = 0;
      env_cancel_seen[d] = 0;
    end

    if (env_busy[d] && env_settle[d] == 0) begin
      move_done[d] = 1'b1;
      n_swap++;
      return;
    end
    if (env_busy[d]) env_settle[d]--;

    if (place_req[d] != '0) begin
      place_taken[d] = 1'b1;
      n_taken_place++;
    end else if (move_req[d] && !env_busy[d]) begin
      move_taken[d] = 1'b1;
      n_taken_move++;
    end
  endfunction

  // effects of the pulses, seen from the next cycle
  function automatic void engines_after(int d);
    if (place_taken[d]) begin
      for (int w = 0; w < WIN_ENGINES; w++) begin
        if (place_req[d][w]) env_lag[d][w] = int'(place_lag[d][w]);
      end
    end
    if (move_taken[d]) begin
      env_busy[d]               = 1;
      env_victim[d]             = int'(move_victim[d]);
      env_settle[d]             = chance(2) ? rand_range(0, 6) : rand_range(20, 100);
      env_lag[d][env_shadow[d]] = int'(move_lag[d]);
    end
    if (move_done[d]) begin
      env_busy[d]   = 0;
      env_shadow[d] = env_victim[d];
    end
    if (move_cancel[d]) env_cancel_seen[d] = 1;
  endfunction

  function automatic void drive_engines();
    for (int d = 0; d < DUTS; d++) begin
      for (int w = 0; w < WIN_ENGINES; w++) dut_lag[d][w] = WIN_LAG_W'(env_lag[d][w]);
      dut_shadow[d] = WIN_IDX_W'(env_shadow[d]);
      move_busy[d]  = env_busy[d];
    end
  endfunction

  // ===========================================================================
  // Model inputs and checks
  // ===========================================================================
  function automatic void fill_model_in(int d);
    model_in.en          = en;
    model_in.run         = run;
    model_in.state       = int'(state);
    model_in.phase       = int'(phase);
    model_in.enable      = enable;
    model_in.dwell       = int'(dwell);
    model_in.sweep_dwell = int'(sweep_dwell);
    model_in.thresh      = longint'(thresh);
    model_in.keep        = longint'(keep);
    model_in.shift       = int'(shift);
    model_in.hold        = int'(hold);
    for (int w = 0; w < WIN_ENGINES; w++) begin
      model_in.lock[w] = lock[w];
      model_in.lag[w]  = int'(dut_lag[d][w]);
      for (int b = 0; b < WIN_BLOCKS; b++) begin
        for (int t = 0; t < LANES; t++) begin
          model_in.coef[w][b][t] = longint'(lane_coef[w][b][t]);
          model_in.slot[w][b][t] = lane_slot[w][b][t];
        end
      end
    end
    for (int par = 0; par < LANES; par++) begin
      model_in.err[par]    = int'(err[par]);
      model_in.err_ok[par] = err_ok[par];
    end
    for (int b = 0; b < REGR_BLOCKS_FULL; b++) model_in.regr[b] = int'(regr[b]);
    model_in.shadow      = int'(dut_shadow[d]);
    model_in.move_busy   = move_busy[d];
    model_in.move_done   = move_done[d];
    model_in.place_taken = place_taken[d];
    model_in.move_taken  = move_taken[d];
  endfunction

  function automatic void fail(int d, string what, longint got, longint want);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d device %0d: %s is %0d, model %0d", cycle, d, what, got, want);
    end
    if ($test$plusargs("stop_first")) $fatal(1, "FAIL placer: stopped at the first mismatch");
  endfunction

  function automatic void check(int d);
    placer_model m;
    m = model[d];
    for (int w = 0; w < WIN_ENGINES; w++) begin
      if (place_req[d][w] != m.place_req[w])
        fail(d, $sformatf("place_req[%0d]", w), longint'(place_req[d][w]),
             longint'(m.place_req[w]));
      if (m.place_req[w] && int'(place_lag[d][w]) != m.place_lag[w]) begin
        fail(d, $sformatf("place_lag[%0d]", w), longint'(place_lag[d][w]),
             longint'(m.place_lag[w]));
      end
    end
    if (move_req[d] != m.move_req) fail(d, "move_req", longint'(move_req[d]), longint'(m.move_req));
    if (m.move_req && int'(move_lag[d]) != m.move_lag)
      fail(d, "move_lag", longint'(move_lag[d]), longint'(m.move_lag));
    if (m.move_req && int'(move_victim[d]) != m.move_victim) begin
      fail(d, "move_victim", longint'(move_victim[d]), longint'(m.move_victim));
    end
    if (move_cancel[d] != m.move_cancel)
      fail(d, "move_cancel", longint'(move_cancel[d]), longint'(m.move_cancel));
    for (int k = 0; k < PLACER_KEPT; k++) begin
      if (int'(bin[d][k]) != m.last_bin[k])
        fail(d, $sformatf("bin[%0d]", k), longint'(bin[d][k]), longint'(m.last_bin[k]));
      if (longint'(energy[d][k]) != m.last_energy[k]) begin
        fail(d, $sformatf("energy[%0d]", k), longint'(energy[d][k]), longint'(m.last_energy[k]));
      end
    end
    checks++;
  endfunction

  // ===========================================================================
  // Clock loop
  // ===========================================================================
  task automatic run_cycles(longint count);
    for (longint i = 0; i < count; i++) begin
      @(negedge clk);
      cycle++;
      en          = (cycle % longint'(en_period)) == 0;
      move_done   = '0;
      place_taken = '0;
      move_taken  = '0;

      // rare changes of the enable and the configuration, in any clock
      if (chance(enable_rate)) enable = !enable;
      if (chance(config_rate)) new_config();
      if (chance(config_rate)) new_coef_modes();
      if (chance(config_rate / 4)) lock = WIN_ENGINES'($urandom);

      // levels equal to a kept energy or a magnitude at the end of a pass
      if (en && phase == 3'd6 && model[0].tail && model[0].tail_pair == PAIRS - 1) begin
        if (chance(3))
          thresh = PLACER_ENERGY_W'(model[0].kept_energy[rand_range(0, PLACER_KEPT-1)]);
        if (chance(3)) keep = PLACER_MAG_W'(model[0].mag_pass[rand_range(0, WIN_ENGINES-1)]);
      end

      if (en) begin
        if (phase == '0) shift_chain();
        drive_errors();
        drive_lanes();
        if (phase == 3'd3) begin
          for (int d = 0; d < DUTS; d++) engines_boundary(d);
        end
      end
      drive_engines();

      @(posedge clk);
      for (int d = 0; d < DUTS; d++) begin
        fill_model_in(d);
        model[d].step(model_in);
      end
      #1;
      for (int d = 0; d < DUTS; d++) check(d);
      for (int d = 0; d < DUTS; d++) engines_after(d);

      if (en) begin
        // the state changes at a frame boundary
        if (phase == 3'd3 && chance(state_rate)) begin
          state = train_state_e'(rand_range(0, 5));
        end
        if (phase == 3'd7 && chance(64)) new_plants();
        phase = phase + 1'b1;
      end
    end
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    for (int d = 0; d < DUTS; d++) begin
      model[d].reset();
      for (int w = 0; w < WIN_ENGINES; w++) env_lag[d][w] = int'(WIN_LAG_RESET[w]);
      env_shadow[d]      = WIN_SHADOW_RESET;
      env_busy[d]        = 0;
      env_cancel_seen[d] = 0;
    end
    drive_engines();
    rst_n = 1'b1;
  endtask

  // ===========================================================================
  // Test
  // ===========================================================================
  initial begin
    int unsigned seed;
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    void'($urandom(seed));
    model[0]    = new(ECHO_TAPS_A);
    model[1]    = new(ECHO_TAPS_B);

    rst_n       = 1'b0;
    en          = 1'b0;
    run         = 1'b1;
    state       = ST_ECHO;
    phase       = '0;
    enable      = 1'b1;
    err_mode    = 0;
    noise       = 40;
    en_period   = 1;
    cycle       = 0;
    checks      = 0;
    errors      = 0;
    settling    = '0;
    move_done   = '0;
    place_taken = '0;
    move_taken  = '0;
    regr        = '0;
    block_rate  = 4;
    stall       = 1'b0;
    state_rate  = 400;
    enable_rate = 6000;
    config_rate = 3000;
    manual_rate = 60;
    new_config();
    new_plants();
    new_coef_modes();
    do_reset();

    // echo-only and crosstalk sweeps, then the equalizer states, at each rate
    for (int segment = 0; segment < 12; segment++) begin
      en_period = (segment % 3 == 0) ? 1 : (segment % 3 == 1) ? 2 : 4;
      state     = segment < 4 ? train_state_e'(rand_range(1, 2)) : train_state_e'(rand_range(3, 5));
      noise     = rand_range(4, 60);
      stall     = segment % 4 == 3;
      run_cycles(60000);
    end

    // mid-run reset
    stall = 1'b0;
    do_reset();
    state = ST_XTALK;
    run_cycles(20000);

    // longest dwell with the largest products: the accumulator bound
    err_mode    = 1;
    en_period   = 1;
    state_rate  = 0;
    enable_rate = 0;
    config_rate = 0;
    manual_rate = 0;
    enable      = 1'b1;
    state       = ST_DATA;
    dwell       = 8'd255;
    shift       = 4'd0;
    run_cycles(8 * (255 * 32 + 2) + 64);
    err_mode = 0;

    $display("placer: %0d cycles, %0d checks, %0d errors", cycle, checks, errors);
    for (int d = 0; d < DUTS; d++) begin
      placer_model m;
      m = model[d];
      $display(
          "device %0d: passes %0d abandoned %0d placements %0d (multiple %0d) moves %0d pending %0d busy %0d",
          d, m.n_pass, m.n_abandon, m.n_place, m.n_place_multi, m.n_move, m.n_pending, m.n_busy);
      $display(
          "device %0d: held out %0d locked out %0d magnitude ties %0d energy ties %0d covered %0d saturated %0d cancels %0d no candidate %0d max |acc| %0d",
          d, m.n_hold_out, m.n_lock_out, m.n_tie, m.n_energy_tie, m.n_covered, m.n_level_sat,
          m.n_cancel, m.n_no_cand, m.max_acc);
      $display("device %0d: energy equal to PLACER_THRESH %0d, magnitude equal to PLACER_KEEP %0d",
               d, m.n_thresh_equal, m.n_keep_equal);
    end
    $display("engines: placements taken %0d, moves taken %0d, swaps %0d, manual cancels %0d",
             n_taken_place, n_taken_move, n_swap, n_manual_cancel);

    // every case of the section must have occurred
    for (int d = 0; d < DUTS; d++) begin
      placer_model m;
      m = model[d];
      if (m.n_pass < 50 || m.n_abandon == 0 || m.n_place == 0 || m.n_place_multi == 0 ||
          m.n_move == 0 || m.n_pending == 0 || m.n_busy == 0 || m.n_hold_out == 0 ||
          m.n_lock_out == 0 || m.n_tie == 0 || m.n_covered == 0 || m.n_level_sat == 0 ||
          m.n_cancel == 0 || m.n_thresh_equal == 0 || m.n_keep_equal == 0 ||
          m.max_acc != 255 * 896) begin
        $display("ERROR device %0d: a case was not reached", d);
        errors++;
      end
    end
    if (n_swap == 0 || n_manual_cancel == 0) begin
      $display("ERROR: no swap or no manual cancel");
      errors++;
    end

    if (errors == 0) $display("PASS placer");
    else $display("FAIL placer (%0d errors)", errors);
    $finish;
  end

endmodule
