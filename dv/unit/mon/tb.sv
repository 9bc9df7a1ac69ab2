// =============================================================================
// tb.sv : link monitor unit testbench against the reference model
// =============================================================================

// the checks compare zero-extended values on purpose
/* verilator lint_off WIDTHEXPAND */
module tb;
  import apd_pkg::*;
  import mon_model_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int MAX_REPORTS = 20;
  localparam int PERMS = 24;

  // ===========================================================================
  // Clock and DUT
  // ===========================================================================
  logic clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  logic                                       rst_n;
  logic                                       en;
  logic         [  PHASE_W-1:0]               phi;
  logic                                       run;
  train_state_e                               state;
  logic         [NUM_PAIRS-1:0][   LANES-1:0] dec_bit;
  errq_t        [NUM_PAIRS-1:0][   LANES-1:0] err;
  logic         [NUM_PAIRS-1:0][   LANES-1:0] err_valid;
  logic         [          4:0]               mse_w;
  logic                                       auto_apply;
  logic                                       detect;
  logic                                       detect_restart;
  logic         [          3:0]               det_w;
  logic         [         15:0]               det_start;
  logic         [         19:0]               ref_mse;
  logic                                       master;
  logic         [NUM_PAIRS-1:0][        19:0] mse;
  logic         [NUM_PAIRS-1:0][        11:0] margin;
  logic                                       done;
  logic                                       skew_err;
  logic                                       lane_err;
  logic                                       applied;
  logic                                       busy;
  logic         [NUM_PAIRS-1:0][         1:0] lanes;
  logic         [NUM_PAIRS-1:0][DESKEW_W-1:0] skew;
  logic                                       apply;
  logic         [NUM_PAIRS-1:0][DESKEW_W-1:0] apply_deskew;
  logic         [NUM_PAIRS-1:0][         1:0] apply_lane_map;

  apd_link_monitor #(
      .PRBS_LANE_STEP(LANE_STEP)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_en            (en),
      .i_master        (master),
      .i_phi           (phi),
      .i_run           (run),
      .i_state         (state),
      .i_dec_bit       (dec_bit),
      .i_err           (err),
      .i_err_valid     (err_valid),
      .i_mse_w         (mse_w),
      .i_auto          (auto_apply),
      .i_detect        (detect),
      .i_detect_restart(detect_restart),
      .i_det_w         (det_w),
      .i_det_start     (det_start),
      .i_ref           (ref_mse),
      .o_mse           (mse),
      .o_margin        (margin),
      .o_done          (done),
      .o_skew_err      (skew_err),
      .o_lane_err      (lane_err),
      .o_applied       (applied),
      .o_busy          (busy),
      .o_lanes         (lanes),
      .o_skew          (skew),
      .o_apply         (apply),
      .o_apply_deskew  (apply_deskew),
      .o_apply_lane_map(apply_lane_map)
  );

  // logarithm unit alone, for the sweep of every MSE value
  logic [19:0] log_in;
  logic [10:0] log_out;

  apd_mon_log2 u_log2 (
      .i_value(log_in),
      .o_log  (log_out)
  );

  // ===========================================================================
  // Model, stepped on the clock edge with the inputs of the cycle
  // ===========================================================================
  mon_model model;
  int       errors;
  bit       check_en;

  function automatic mon_in_t sample ();
    mon_in_t in;
    in.rst_n     = rst_n;
    in.en        = en;
    in.phi       = int'(phi);
    in.state     = int'(state);
    in.dec       = dec_bit;
    in.err_valid = err_valid;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int l = 0; l < LANES; l++) in.err[p][l] = int'(err[p][l]);
    end
    in.mse_w      = int'(mse_w);
    in.auto_apply = auto_apply;
    in.detect     = detect;
    in.restart    = detect_restart;
    in.det_w      = int'(det_w);
    in.det_start  = int'(det_start);
    in.ref_mse    = int'(ref_mse);
    in.master     = master;
    return in;
  endfunction

  always @(posedge clk) model.step(sample ());

  function automatic void fail(input string what);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR t=%0t %s", $time, what);
    if (errors == MAX_REPORTS) $fatal(1, "FAIL: too many mismatches");
  endfunction

  // the sent arrangement against the result, counted apart from the model
  // comparison so that every scenario still runs
  int truth_errors;

  function automatic void miss(input string what);
    truth_errors++;
    if (truth_errors <= MAX_REPORTS) $display("MISS t=%0t %s", $time, what);
  endfunction

  function automatic void check_value(input string name, input longint got, input longint exp);
    if (got != exp) fail($sformatf("%s got %0d expected %0d", name, got, exp));
  endfunction

  always @(negedge clk) begin
    if (check_en) begin
      bit exp_apply;
      exp_apply = model.apply_now(sample ());
      for (int p = 0; p < NUM_PAIRS; p++) begin
        check_value($sformatf("o_mse[%0d]", p), mse[p], model.mse[p]);
        check_value($sformatf("o_margin[%0d]", p), $signed(margin[p]), model.margin[p]);
        check_value($sformatf("o_lanes[%0d]", p), lanes[p], model.lanes[p]);
        check_value($sformatf("o_skew[%0d]", p), skew[p], model.skew[p]);
      end
      check_value("o_done", done, model.done);
      check_value("o_skew_err", skew_err, model.skew_err);
      check_value("o_lane_err", lane_err, model.lane_err);
      check_value("o_applied", applied, model.applied);
      check_value("o_busy", busy, model.busy);
      check_value("o_apply", apply, exp_apply);
      if (apply) begin
        for (int p = 0; p < NUM_PAIRS; p++) begin
          check_value($sformatf("o_apply_deskew[%0d]", p), apply_deskew[p], model.skew[p]);
          check_value($sformatf("o_apply_lane_map[%0d]", p), apply_lane_map[p], model.lane_map[p]);
        end
      end
    end
  end

  // ===========================================================================
  // Training patterns: PRBS_M and PRBS_S as the partner sends them
  // ===========================================================================
  bit prbs_table[2][PRBS_PERIOD];

  function automatic void build_prbs();
    for (int poly = 0; poly < 2; poly++) begin
      for (int i = 0; i < PRBS_PERIOD; i++) begin
        if (i < PRBS_ORDER) prbs_table[poly][i] = 1;
        else if (poly == 1)
          prbs_table[poly][i] = prbs_table[poly][i-5] ^ prbs_table[poly][i-10]
                                ^ prbs_table[poly][i-14] ^ prbs_table[poly][i-15];
        else prbs_table[poly][i] = prbs_table[poly][i-14] ^ prbs_table[poly][i-15];
      end
    end
  endfunction

  // the partner sends PRBS_S when the block is the master, unless a case
  // sends the wrong one
  bit wrong_poly;

  function automatic bit prbs_at(longint index, int poly = -1);
    longint wrapped;
    wrapped = index % PRBS_PERIOD;
    if (wrapped < 0) wrapped += PRBS_PERIOD;
    if (poly < 0) poly = int'(master ^ wrong_poly);
    return prbs_table[poly][wrapped];
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  typedef enum int {
    SRC_PRBS,
    SRC_RANDOM
  } source_e;

  int      period;
  int      tick;
  longint  symbol;
  int      state_req;
  bit      frame_end;

  // far-end pattern per pair: partner lane, arrival skew, inversion, source
  int      lane_of                                                    [NUM_PAIRS];
  int      skew_of                                                    [NUM_PAIRS];
  bit      invert_of                                                  [NUM_PAIRS];
  source_e source_of                                                  [NUM_PAIRS];
  int      prbs_base;
  int      dec_err_rate;  // decision errors per million
  int      valid_drop;  // one in this many symbols is off, 0 for none
  int      err_kind;

  function automatic bit decision(int p, longint n);
    bit b;
    if (source_of[p] == SRC_RANDOM) return 1'($urandom);
    b = prbs_at(n - skew_of[p] + LANE_STEP * lane_of[p] + prbs_base) ^ invert_of[p];
    if (dec_err_rate > 0 && ($urandom % 1000000) < dec_err_rate) b = ~b;
    return b;
  endfunction

  function automatic errq_t error_value();
    case (err_kind)
      0: return errq_t'($urandom);
      1: return errq_t'(int'($urandom % 5) - 2);
      2: return '0;
      3: return -8'sd128;
      default: return errq_t'(int'($urandom % 41) - 20);
    endcase
  endfunction

  // inputs of the next cycle, driven just after the clock edge
  always @(posedge clk) begin
    #1;
    if (rst_n && en && phi == 3'd7) frame_end = 1;
    else frame_end = 0;
    if (!rst_n) begin
      tick   = 0;
      phi    = '0;
      symbol = 0;
    end else if (en) begin
      phi    = phi + 3'd1;
      symbol = symbol + 2;
    end
    if (frame_end) state = train_state_e'(state_req);
    en = rst_n && (tick % period == 0);
    tick++;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int l = 0; l < LANES; l++) begin
        dec_bit[p][l]   = en ? decision(p, symbol + l) : 1'($urandom);
        err[p][l]       = error_value();
        err_valid[p][l] = rst_n && run && !(valid_drop > 0 && ($urandom % valid_drop) == 0);
      end
    end
  end

  // ===========================================================================
  // Helpers
  // ===========================================================================
  task automatic cycles(input int count);
    repeat (count) @(posedge clk);
    #2;
  endtask

  task automatic boundaries(input int count);
    int seen;
    seen = 0;
    while (seen < count) begin
      @(negedge clk);
      if (en && phi == 3'd7) seen++;
    end
    @(posedge clk);
    #2;
  endtask

  task automatic go_state(input int target);
    state_req = target;
    boundaries(1);
  endtask

  task automatic pulse_restart();
    @(posedge clk);
    #2;
    detect_restart = 1;
    @(posedge clk);
    #2;
    detect_restart = 0;
  endtask

  // enabled cycles of one detection: start wait, seven dwells and the results
  function automatic int detection_cycles(int w, int start_frames);
    int dw;
    dw = (w < 8) ? 8 : w;
    return 8 * (start_frames + 2) + 7 * (1 << (dw - 1)) + 24;
  endfunction

  // a detection first clears DONE, so wait for it to start, then to finish
  task automatic wait_done(input int limit_cycles);
    int guard;
    guard = 0;
    while (!busy && guard < limit_cycles * period) begin
      @(posedge clk);
      guard++;
    end
    while (!done && guard < limit_cycles * period) begin
      @(posedge clk);
      guard++;
    end
    #2;
  endtask

  // ===========================================================================
  // Far-end patterns
  // ===========================================================================
  int perm_table[PERMS][NUM_PAIRS];

  function automatic void build_perms();
    int n;
    n = 0;
    for (int a = 0; a < 4; a++)
    for (int b = 0; b < 4; b++)
    for (int c = 0; c < 4; c++)
    for (int d = 0; d < 4; d++) begin
      if (a != b && a != c && a != d && b != c && b != d && c != d) begin
        perm_table[n] = '{a, b, c, d};
        n++;
      end
    end
  endfunction

  function automatic void set_clean(int perm, int spread);
    int base;
    base = $urandom % 17;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      lane_of[p]   = perm_table[perm][p];
      skew_of[p]   = (spread > 0) ? int'($urandom % (spread + 1)) : 0;
      invert_of[p] = 0;
      source_of[p] = SRC_PRBS;
    end
    prbs_base = $urandom % PRBS_PERIOD;
  endfunction

  // truth of a clean pattern: lanes, deskew relative to the latest pair
  function automatic void expect_truth(input string name);
    int late;
    late = -100;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (skew_of[p] - skew_of[0] > late) late = skew_of[p] - skew_of[0];
    end
    if (late < 0) late = 0;
    if (!done || lane_err || skew_err) begin
      miss($sformatf(
           "%s: clean pattern gave done %0d lane_err %0d skew_err %0d",
           name,
           done,
           lane_err,
           skew_err
           ));
      return;
    end
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (lanes[p] != 2'(lane_of[p]))
        miss($sformatf("%s: pair %0d lane %0d, sent on %0d", name, p, lanes[p], lane_of[p]));
      if (skew[p] != DESKEW_W'(late - (skew_of[p] - skew_of[0])))
        miss($sformatf(
             "%s: pair %0d deskew %0d, expected %0d",
             name,
             p,
             skew[p],
             late - (skew_of[p] - skew_of[0])
             ));
    end
  endfunction

  // ===========================================================================
  // Scenarios
  // ===========================================================================
  int cov_perm_ok      [PERMS];
  int cov_perm_master  [PERMS];
  int cov_wrong_poly;
  int cov_skew_err;
  int cov_lane_err;
  int cov_apply;
  int cov_auto_off;
  int cov_restart_mid;
  int cov_restart_wait;
  int cov_leave;
  int cov_detect_off;
  int cov_mse_extreme;

  // enter the equalizer state, run one detection and return to echo-only
  task automatic one_detection(input int w, input int start_frames, input bit auto_on,
                               input int rate_period);
    det_w      = 4'(w);
    det_start  = 16'(start_frames);
    auto_apply = auto_on;
    detect     = 1;
    period     = rate_period;
    go_state(ST_ECHO);
    boundaries(1 + $urandom % 3);
    go_state(ST_EQUALIZER);
    wait_done(detection_cycles(w, start_frames));
    boundaries(2);
  endtask

  task automatic test_permutations();
    int order[PERMS];
    for (int i = 0; i < PERMS; i++) order[i] = i;
    order.shuffle();
    dec_err_rate = 1000;
    for (int i = 0; i < PERMS; i++) begin
      bit auto_on;
      auto_on = (i % 3 != 2);
      set_clean(order[i], (i % 4 == 0) ? 0 : 16);
      one_detection(9 + $urandom % 2, $urandom % 3, auto_on, 1 << ($urandom % 3));
      expect_truth($sformatf("permutation %0d", order[i]));
      if (done && !lane_err && !skew_err && !master) cov_perm_ok[order[i]]++;
      if (done && !lane_err && !skew_err && master) cov_perm_master[order[i]]++;
      if (auto_on && !applied) miss("AUTO set and the clean result was not applied");
      if (!auto_on && applied) fail("AUTO clear and the result was applied");
      if (auto_on && applied) cov_apply++;
      if (!auto_on && done) cov_auto_off++;
    end
  endtask

  task automatic test_errors();
    int early;
    int late;
    // skew spread above 16
    dec_err_rate = 500;
    repeat (4) begin
      set_clean($urandom % PERMS, 0);
      skew_of[0] = 0;
      for (int p = 1; p < NUM_PAIRS; p++) skew_of[p] = int'($urandom % 33) - 16;
      early = 1 + $urandom % 3;
      late = 1 + (early + $urandom % 2) % 3;
      skew_of[early] = -16 + int'($urandom % 4);
      skew_of[late] = 16 - int'($urandom % 4);
      one_detection(8, 0, 1, 1);
      if (!skew_err) miss("spread above 16 did not give SKEW_ERR");
      if (applied) fail("a result with SKEW_ERR was applied");
      cov_skew_err += skew_err;
    end

    // inverted pair, duplicated lane, noise on a pair, skew out of range
    for (int k = 0; k < 8; k++) begin
      set_clean($urandom % PERMS, 12);
      case (k % 4)
        0: invert_of[1+$urandom%3] = 1;
        1: lane_of[2] = lane_of[1];
        2: source_of[$urandom%4] = SRC_RANDOM;
        default: skew_of[1+$urandom%3] = skew_of[0] + 17 + int'($urandom % 6);
      endcase
      one_detection(7 + k % 2, 1, 1, 1 << (k % 3));
      if (!lane_err) miss($sformatf("LANE_ERR case %0d did not give LANE_ERR", k % 4));
      if (applied) fail("a result with LANE_ERR was applied");
      cov_lane_err += lane_err;
    end

    // high decision error rate: the model decides the outcome
    dec_err_rate = 60000;
    repeat (3) begin
      set_clean($urandom % PERMS, 16);
      one_detection(6, 0, 1, 1);
    end
    dec_err_rate = 1000;
  endtask

  task automatic test_restarts();
    int total;
    // restart in the middle of the dwells
    set_clean($urandom % PERMS, 10);
    det_w      = 4'd8;
    det_start  = 16'd1;
    auto_apply = 1;
    detect     = 1;
    period     = 1;
    go_state(ST_ECHO);
    go_state(ST_EQUALIZER);
    cycles(8 * 3 + 500);
    if (!busy) fail("no detection running before the restart");
    pulse_restart();
    cov_restart_mid++;
    if (busy || done) fail("restart did not abandon the detection");
    wait_done(detection_cycles(8, 1));
    expect_truth("after restart");

    // restart while the apply waits for its frame boundary
    pulse_restart();
    wait_done(detection_cycles(8, 1));
    @(posedge clk);
    #2;
    pulse_restart();
    cov_restart_wait++;
    if (applied) fail("applied after a restart during the wait");
    wait_done(detection_cycles(8, 1));
    boundaries(2);
    if (!applied) miss("the detection after the restart was not applied");

    // restart outside the equalizer state does nothing
    go_state(ST_DFE_EXPORT);
    pulse_restart();
    cycles(400);
    if (busy) fail("a restart outside the equalizer state started a detection");

    // leaving the equalizer state abandons the detection
    go_state(ST_ECHO);
    go_state(ST_EQUALIZER);
    cycles(300);
    go_state(ST_DFE_EXPORT);
    cycles(2);
    cov_leave++;
    if (busy || done) fail("leaving the equalizer state did not abandon the detection");
    cycles(3000);

    // DETECT clear at the start, then a write with DETECT set
    detect = 0;
    go_state(ST_ECHO);
    go_state(ST_EQUALIZER);
    boundaries(6);
    if (busy || done) fail("detection ran with DETECT clear");
    detect = 1;
    pulse_restart();
    cov_detect_off++;
    wait_done(detection_cycles(8, 1));
    expect_truth("restart after DETECT clear");

    // the largest dwell and a DET_W below the range
    total = 0;
    set_clean($urandom % PERMS, 16);
    one_detection(15, 0, 1, 1);
    expect_truth("DET_W 15");
    set_clean($urandom % PERMS, 16);
    dec_err_rate = 0;
    one_detection(2, 2, 0, 2);
    dec_err_rate = 1000;
  endtask

  // random restarts, state changes and resets over every rate
  task automatic test_soak();
    for (int k = 0; k < 30; k++) begin
      set_clean($urandom % PERMS, 16);
      if ($urandom % 4 == 0) source_of[$urandom%4] = SRC_RANDOM;
      det_w      = 4'(8 + $urandom % 3);
      det_start  = 16'($urandom % 4);
      auto_apply = 1'($urandom);
      detect     = ($urandom % 8 != 0);
      period     = 1 << ($urandom % 3);
      mse_w      = 5'($urandom);
      ref_mse    = 20'($urandom);
      go_state(($urandom % 2) ? ST_ECHO : ST_XTALK);
      go_state(ST_EQUALIZER);
      repeat (6) begin
        int pick;
        pick = $urandom % 10;
        if (pick < 5) begin
          cycles($urandom % 800);
        end else if (pick < 7) begin
          pulse_restart();
        end else if (pick < 8) begin
          go_state(ST_EQUALIZER + 1);
          go_state(ST_EQUALIZER);
        end else if (pick < 9) begin
          auto_apply = 1'($urandom);
          det_w      = 4'($urandom);
          detect     = 1'($urandom);
        end else if ($urandom % 4 == 0) begin
          @(posedge clk);
          #2;
          rst_n = 0;
          cycles(3);
          rst_n = 1;
        end
      end
      wait_done(detection_cycles(8, 4));
    end
  endtask

  task automatic test_mse();
    // random errors, W and reference; outcomes come from the model
    valid_drop = 0;
    for (int k = 0; k < 60; k++) begin
      err_kind   = $urandom % 5;
      mse_w      = ($urandom % 4 == 0) ? 5'($urandom) : 5'(4 + $urandom % 8);
      ref_mse    = ($urandom % 4 == 0) ? 20'($urandom % 20) : 20'($urandom);
      valid_drop = ($urandom % 3 == 0) ? 1 + $urandom % 300 : 0;
      period     = 1 << ($urandom % 3);
      cycles(200 + $urandom % 3000);
    end

    // the largest sum: W = 20 and W = 4 with every error at -128
    valid_drop = 0;
    err_kind   = 3;
    period     = 1;
    cycles(2);
    mse_w = 5'd20;
    cycles((1 << 19) + 40);
    if (mse[0] != 20'd262144) fail($sformatf("MSE at W = 20, e = -128 is %0d", mse[0]));
    else cov_mse_extreme++;
    mse_w = 5'd4;
    cycles(40);
    if (mse[3] != 20'd262144) fail($sformatf("MSE at W = 4, e = -128 is %0d", mse[3]));
    else cov_mse_extreme++;
    err_kind = 0;
  endtask

  task automatic test_log2_sweep();
    int table_errors;
    table_errors = 0;
    for (int f = 0; f < 16; f++) begin
      if (frac_log(f) != SPEC_TABLE[f]) begin
        fail($sformatf("T[%0d] from the formula %0d, table %0d", f, frac_log(f), SPEC_TABLE[f]));
      end
    end
    for (int x = 0; x < (1 << 20); x++) begin
      log_in = 20'(x);
      #1;
      if (int'(log_out) != lg(x)) begin
        table_errors++;
        if (table_errors < 5) fail($sformatf("LG(%0d) = %0d expected %0d", x, log_out, lg(x)));
      end
    end
    if (table_errors > 0) fail($sformatf("LG mismatches on %0d values", table_errors));
  endtask

  // the masks of the model against the sequences themselves
  task automatic test_masks();
    for (int poly = 0; poly < 2; poly++) begin
      for (int k = 0; k < 7; k++) begin
        repeat (200) begin
          int m;
          bit expect_bit;
          bit formed;
          m          = $urandom % PRBS_PERIOD;
          expect_bit = prbs_at(m + LANE_STEP * (k - 3), poly);
          formed     = 0;
          for (int a = 0; a < 15; a++) if (model.masks[poly][k][a]) formed ^= prbs_at(m - a, poly);
          if (formed != expect_bit) begin
            fail($sformatf("model mask of polynomial %0d, r = %0d, does not form the shifted PRBS",
                           poly, k - 3));
            break;
          end
        end
      end
    end
  endtask

  // the other polynomial on clean lanes is found on no pair
  task automatic test_wrong_poly();
    dec_err_rate = 0;
    wrong_poly   = 1;
    repeat (2) begin
      set_clean($urandom % PERMS, 8);
      one_detection(8, 0, 1, 1);
      if (!lane_err) miss("the partner on the local role's polynomial did not give LANE_ERR");
      if (applied) fail("a result on the wrong polynomial was applied");
      cov_wrong_poly++;
    end
    wrong_poly = 0;
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    int seed;
    int perms_seen;
    int perms_master;
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 0;
    build_prbs();
    build_perms();
    model          = new();
    errors         = 0;
    truth_errors   = 0;
    check_en       = 0;
    rst_n          = 0;
    run            = 0;
    en             = 0;
    phi            = '0;
    period         = 1;
    tick           = 0;
    symbol         = 0;
    state          = ST_SILENT;
    state_req      = ST_SILENT;
    mse_w          = 5'd10;
    auto_apply     = 0;
    detect         = 1;
    detect_restart = 0;
    det_w          = 4'd10;
    det_start      = 16'd64;
    ref_mse        = 20'd11115;
    master         = 0;
    wrong_poly     = 0;
    dec_err_rate   = 1000;
    valid_drop     = 0;
    err_kind       = 0;
    log_in         = '0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      lane_of[p]   = p;
      skew_of[p]   = 0;
      invert_of[p] = 0;
      source_of[p] = SRC_PRBS;
    end
    prbs_base = 0;

    test_log2_sweep();
    test_masks();

    repeat (3) @(posedge clk);
    #2;
    check_en = 1;
    rst_n    = 1;
    run      = 1;
    cycles(200);

    test_mse();
    valid_drop = 200;
    test_permutations();
    test_errors();
    test_restarts();
    test_soak();
    test_wrong_poly();

    // master role, the partner on PRBS_S
    cycles(100);
    master = 1;
    valid_drop = 200;
    test_permutations();
    test_wrong_poly();
    cycles(100);

    perms_seen = 0;
    foreach (cov_perm_ok[i]) if (cov_perm_ok[i] > 0) perms_seen++;
    perms_master = 0;
    foreach (cov_perm_master[i]) if (cov_perm_master[i] > 0) perms_master++;
    $display("coverage: permutations applied or found %0d of %0d as slave, %0d as master, %s",
             perms_seen, PERMS, perms_master, $sformatf("applies %0d, AUTO off %0d", cov_apply, cov_auto_off));
    $display("coverage: detections on the wrong polynomial %0d", cov_wrong_poly);
    $display("coverage: SKEW_ERR %0d, LANE_ERR %0d, restarts %0d mid and %0d at apply, %s",
             cov_skew_err, cov_lane_err, cov_restart_mid, cov_restart_wait,
             $sformatf("leave %0d, DETECT clear %0d", cov_leave, cov_detect_off));
    $display("coverage: model detections %0d, starts %0d, kills %0d, MSE blocks %0d, extremes %0d",
             model.detections_done, model.starts, model.kills, model.blocks_done, cov_mse_extreme);
    if (perms_seen != PERMS || perms_master != PERMS || cov_wrong_poly < 4 || cov_skew_err < 4 ||
        cov_lane_err < 8 || cov_apply == 0 || cov_auto_off == 0 || model.kills < 3 ||
        cov_mse_extreme != 2)
      fail("a required case was never reached");
    if (truth_errors != 0)
      fail($sformatf("%0d results differ from the sent arrangement", truth_errors));
    if (errors != 0) $fatal(1, "FAIL: %0d mismatches", errors);
    $display("PASS unit mon: seed %0d, %0d cycles checked against the model", seed, model.clock);
    $finish;
  end

endmodule
