// =============================================================================
// tb.sv : unit testbench of the pair front end and FFE
// =============================================================================

module tb;

  import apd_pkg::*;
  import rx_model_pkg::*;

  // ===========================================================================
  // Test length
  // ===========================================================================
  localparam int RUNS = 8;
  localparam int RUN_CYCLES = 12000;
  localparam int RESET_CLOCKS = 12;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                         clk;
  logic                         rst_n;
  logic                         en;
  logic      [PHASE_W-1:0]      phi;
  logic                         flush;
  logic                         run;
  logic                         freeze;
  logic                         offset_on;
  logic                         agc_active;
  logic                         agc_fine;
  adc_t      [        1:0]      adc;
  res_t      [        1:0]      replica;
  logic      [        3:0]      offset_shift;
  logic      [       15:0]      clip_window;
  gain_t                        gain_init;
  logic      [        4:0]      agc_shift;
  eq_t       [        1:0]      y;
  logic                         clip_event;
  logic                         clip_active;
  gain_t                        gain;
  offset_t                      offset;
  errq_t     [        1:0]      res_err;
  regq_t     [        1:0]      ffe_regr;
  logic      [PHASE_W-1:0]      lms_rd_phase;
  logic      [PHASE_W-1:0]      lms_wr_phase;
  lms_coef_t [        1:0][1:0] lms_rd_coef;
  logic      [        1:0][1:0] lms_wr_en;
  lms_coef_t [        1:0][1:0] lms_wr_coef;

  apd_rx_pair u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_en          (en),
      .i_phi         (phi),
      .i_flush       (flush),
      .i_run         (run),
      .i_freeze      (freeze),
      .i_offset_on   (offset_on),
      .i_agc_active  (agc_active),
      .i_agc_fine    (agc_fine),
      .i_adc         (adc),
      .i_replica     (replica),
      .i_offset_shift(offset_shift),
      .i_clip_window (clip_window),
      .i_gain_init   (gain_init),
      .i_agc_shift   (agc_shift),
      .i_load        (1'b0),
      .i_load_gain   ('0),
      .i_load_offset ('0),
      .o_y           (y),
      .o_clip_event  (clip_event),
      .o_clip_active (clip_active),
      .o_gain        (gain),
      .o_offset      (offset),
      .o_res_err     (res_err),
      .o_ffe_regr    (ffe_regr),
      .i_lms_rd_phase(lms_rd_phase),
      .i_lms_wr_phase(lms_wr_phase),
      .o_lms_rd_coef (lms_rd_coef),
      .i_lms_wr_en   (lms_wr_en),
      .i_lms_wr_coef (lms_wr_coef)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Stimulus settings, redrawn per segment
  // ===========================================================================
  class settings;
    int enable_mode;
    int clock_count;
    int adc_class;
    int rail_percent;
    int replica_class;
    int write_percent;
    int coef_class;
    int freeze_percent;
    int offset_off_percent;
    int fine_percent;
    bit fine_wander;
    bit frame_fine;
    bit run_off;
    int burst_left;
    int burst_lane;
    int burst_code;

    function void start_run(input int mode);
      enable_mode = mode;
      clock_count = 0;
      burst_left  = 0;
      draw_segment();
    endfunction

    function void draw_segment();
      adc_class = $urandom_range(0, 3);
      rail_percent = ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(1, 8);
      replica_class = $urandom_range(0, 4);
      write_percent = ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(5, 60);
      coef_class = $urandom_range(0, 3);
      freeze_percent = ($urandom_range(0, 2) == 0) ? $urandom_range(5, 50) : 0;
      offset_off_percent = ($urandom_range(0, 2) == 0) ? $urandom_range(0, 1) * 100 :
          $urandom_range(5, 50);
      run_off = ($urandom_range(0, 11) == 0);
      case ($urandom_range(0, 3))
        0: fine_percent = 0;
        1: fine_percent = 100;
        default: fine_percent = $urandom_range(20, 80);
      endcase
      fine_wander = $urandom_range(0, 1);
    endfunction

    // i_agc_fine counts only in the update cycle, so it may wander before it
    function bit fine_word(input int phase);
      if (phase == 0) frame_fine = $urandom_range(0, 99) < fine_percent;
      if (fine_wander && phase != FRAME_CYCLES - 1) return 1'($urandom());
      return frame_fine;
    endfunction

    // near-silent input, so the AGC raises the gain
    function void draw_quiet();
      adc_class = 4;
      rail_percent = 0;
      replica_class = 0;
      freeze_percent = 0;
      offset_off_percent = 0;
      run_off = 0;
    endfunction

    function bit enable_now();
      clock_count++;
      case (enable_mode)
        0: return 1'b1;
        1: return (clock_count % 2) == 0;
        2: return (clock_count % 4) == 0;
        default: return $urandom_range(0, 99) < 45;
      endcase
    endfunction

    function int adc_word(input int lane);
      if (burst_left > 0 && lane == burst_lane) return burst_code;
      case (adc_class)
        0: return int'($signed(10'($urandom())));
        1: return $urandom_range(0, 60) - 30;
        2: return ($urandom_range(0, 1) != 0) ? rail_code() : int'($signed(10'($urandom())));
        3: return $urandom_range(0, 800) - 400;
        default: return $urandom_range(0, 4) - 2;
      endcase
    endfunction

    function int rail_code();
      return ($urandom_range(0, 1) != 0) ? 511 : -512;
    endfunction

    function void next_burst();
      if (burst_left > 0) burst_left--;
      else if ($urandom_range(0, 99) < rail_percent) begin
        burst_left = $urandom_range(1, 6);
        burst_lane = $urandom_range(0, 1);
        burst_code = rail_code();
      end
    endfunction

    function int replica_word();
      case (replica_class)
        0: return 0;
        1: return $urandom_range(0, 4096) - 2048;
        2: return $urandom_range(0, 65536) - 32768;
        3: return int'($signed(18'($urandom())));
        default: return ($urandom_range(0, 1) != 0) ? 131071 : -131072;
      endcase
    endfunction

    function int coef_word();
      case (coef_class)
        0: return $urandom_range(0, 32768) - 16384;
        1: return $urandom_range(0, 262144) - 131072;
        2: return int'($signed(20'($urandom())));
        default: return ($urandom_range(0, 1) != 0) ? 524287 : -524288;
      endcase
    endfunction
  endclass

  // ===========================================================================
  // Checks
  // ===========================================================================
  rx_model model;
  settings cfg;
  int errors;
  int checks;

  task automatic expect_eq(input string what, input int got, input int want);
    checks++;
    if (got !== want) begin
      errors++;
      $display("FAIL %s: got %0d, expected %0d (cycle %0d, time %0t)", what, got, want,
               model.cycle, $time);
      if (errors > 20) $fatal(1, "too many mismatches");
    end
  endtask

  // lane reads that returned a nonzero stored value, per tap
  int tap_reads[TAPS];

  task automatic check_lane_reads();
    for (int block = 0; block < 2; block++) begin
      for (int par = 0; par < 2; par++) begin
        int tap;
        tap = 16 * block + 2 * int'(lms_rd_phase) + par;
        if (tap < TAPS && model.rd_coef(block, int'(lms_rd_phase), par) != 0) tap_reads[tap]++;
        expect_eq($sformatf("lms_rd_coef[%0d][%0d] phase %0d", block, par, lms_rd_phase),
                  int'(lms_rd_coef[block][par]), model.rd_coef(block, int'(lms_rd_phase), par));
      end
    end
  endtask

  task automatic check_outputs(input bit enabled);
    for (int lane = 0; lane < 2; lane++) begin
      expect_eq($sformatf("y[%0d]", lane), int'(y[lane]), model.y_out(lane));
      expect_eq($sformatf("res_err[%0d]", lane), int'(res_err[lane]), model.res_err(lane));
      expect_eq($sformatf("ffe_regr[%0d]", lane), int'(ffe_regr[lane]), model.ffe_regr(lane));
    end
    expect_eq("offset", int'(offset), model.offset);
    expect_eq("gain", int'(gain), model.gain);
    expect_eq("clip_active", int'(clip_active), model.clip_active());
    expect_eq("clip_event", int'(clip_event), int'(enabled && run && model.rail_in_adc_reg() != 0));
    check_lane_reads();
  endtask

  // ===========================================================================
  // Clock loops
  // ===========================================================================
  task automatic drive_idle();
    offset_on    = 1'($urandom());
    agc_fine     = 1'($urandom());
    adc          = '0;
    replica      = '0;
    lms_wr_en    = '0;
    lms_wr_phase = PHASE_W'($urandom());
    lms_wr_coef  = {LMS_COEF_W{4'($urandom())}};
    lms_rd_phase = PHASE_W'($urandom());
  endtask

  // reset, then the flush with zero words
  task automatic reset_and_flush(input int flush_gain);
    int flush_cycles;
    model.reset(flush_gain);
    rst_n = 1'b0;
    flush = 1'b0;
    run   = 1'b0;
    for (int clock = 0; clock < RESET_CLOCKS; clock++) begin
      @(negedge clk);
      drive_idle();
      en = 1'($urandom_range(0, 1));
      phi = PHASE_W'($urandom());
      gain_init = gain_t'($urandom());
    end

    // the flush loads the gain again, from its own value
    flush_cycles = 0;
    for (int clock = 0; flush_cycles < FLUSH_CYCLES; clock++) begin
      @(negedge clk);
      rst_n = 1'b1;
      flush = 1'b1;
      gain_init = gain_t'(flush_gain);
      drive_idle();
      en  = cfg.enable_now();
      phi = en ? PHASE_W'(flush_cycles) : PHASE_W'($urandom());
      #1;
      if (clock > 0) expect_eq("gain during flush", int'(gain), flush_gain);
      expect_eq("offset during flush", int'(offset), 0);
      expect_eq("clip_active during flush", int'(clip_active), 0);
      expect_eq("clip_event during flush", int'(clip_event), 0);
      check_lane_reads();
      if (en) flush_cycles++;
    end
  endtask

  task automatic run_cycles(input int cycles, input bit quiet_start);
    int segment_left;
    cycle_in_t in;
    segment_left = 0;
    while (model.cycle < cycles) begin
      @(negedge clk);
      flush = 1'b0;
      if (segment_left == 0) begin
        cfg.draw_segment();
        segment_left = $urandom_range(150, 700);
        offset_shift = 4'($urandom());
        clip_window = ($urandom_range(0, 4) == 0) ? 16'($urandom_range(0, 2)) :
            16'($urandom_range(3, 60));
        agc_shift = ($urandom_range(0, 4) == 0) ? 5'($urandom()) : 5'($urandom_range(0, 10));
        agc_active = $urandom_range(0, 2) != 0;
        gain_init = gain_t'($urandom());
        if (model.cycle == 0 && quiet_start) begin
          cfg.draw_quiet();
          agc_shift  = 5'($urandom_range(0, 4));
          agc_active = 1'b1;
        end
      end

      en = cfg.enable_now();
      run = !cfg.run_off;
      freeze = $urandom_range(0, 99) < cfg.freeze_percent;
      offset_on = $urandom_range(0, 99) >= cfg.offset_off_percent;
      lms_rd_phase = PHASE_W'($urandom());
      if (en) begin
        segment_left--;
        phi = PHASE_W'(model.cycle % FRAME_CYCLES);
        agc_fine = cfg.fine_word(model.cycle % FRAME_CYCLES);
        for (int lane = 0; lane < 2; lane++) begin
          in.adc[lane] = cfg.adc_word(lane);
          // the replica of cycle 0 belongs to the flushed symbols
          in.replica[lane] = (model.cycle == 0) ? 0 : cfg.replica_word();
          adc[lane] = adc_t'(in.adc[lane]);
          replica[lane] = res_t'(in.replica[lane]);
        end
        cfg.next_burst();
        lms_wr_phase = PHASE_W'($urandom());
        for (int block = 0; block < 2; block++) begin
          for (int par = 0; par < 2; par++) begin
            in.wr_en[block][par] = $urandom_range(0, 99) < cfg.write_percent;
            in.wr_coef[block][par] = cfg.coef_word();
            lms_wr_en[block][par] = in.wr_en[block][par];
            lms_wr_coef[block][par] = lms_coef_t'(in.wr_coef[block][par]);
          end
        end
        in.wr_phase = int'(lms_wr_phase);
      end else begin
        // words outside enabled cycles must be ignored
        phi = PHASE_W'($urandom());
        agc_fine = 1'($urandom());
        adc = {2{adc_t'($urandom())}};
        replica = {res_t'($urandom()), res_t'($urandom())};
        lms_wr_en = '0;
        lms_wr_phase = PHASE_W'($urandom());
        lms_wr_coef = {
          lms_coef_t'($urandom()),
          lms_coef_t'($urandom()),
          lms_coef_t'($urandom()),
          lms_coef_t'($urandom())
        };
      end
      in.run = run;
      in.freeze = freeze;
      in.offset_on = offset_on;
      in.agc_active = agc_active;
      in.agc_fine = agc_fine;
      in.offset_shift = int'(offset_shift);
      in.clip_window = int'(clip_window);
      in.agc_shift = int'(agc_shift);

      #1;
      check_outputs(en);
      if (en) model.step(in);
    end
  endtask

  // constant words with the offset loop at rest, so the AGC lands on a chosen
  // value one step past either clamp
  task automatic run_constant(input int cycles, input int adc_code, input int replica_value,
                              input int agc_start, input int shift = 0, input int fine_start = -1);
    cycle_in_t in;
    in = '{default: 0};
    while (model.cycle < cycles) begin
      @(negedge clk);
      flush = 1'b0;
      en = 1'b1;
      run = 1'b1;
      freeze = 1'b0;
      offset_on = 1'b1;
      offset_shift = 4'd15;
      clip_window = 16'd5;
      agc_shift = 5'(shift);
      agc_active = model.cycle >= agc_start;
      agc_fine = fine_start >= 0 && model.cycle >= fine_start;
      phi = PHASE_W'(model.cycle % FRAME_CYCLES);
      lms_rd_phase = PHASE_W'($urandom());
      lms_wr_en = '0;
      for (int lane = 0; lane < 2; lane++) begin
        in.adc[lane] = adc_code;
        in.replica[lane] = (model.cycle == 0) ? 0 : replica_value;
        adc[lane] = adc_t'(in.adc[lane]);
        replica[lane] = res_t'(in.replica[lane]);
      end
      in.run = run;
      in.freeze = freeze;
      in.offset_on = offset_on;
      in.agc_active = agc_active;
      in.agc_fine = agc_fine;
      in.offset_shift = int'(offset_shift);
      in.clip_window = int'(clip_window);
      in.agc_shift = int'(agc_shift);
      #1;
      check_outputs(1'b1);
      model.step(in);
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    model = new(RUN_CYCLES + 8);
    cfg = new();
    errors = 0;
    checks = 0;
    rst_n = 1'b0;
    en = 1'b0;
    phi = '0;
    flush = 1'b0;
    run = 1'b0;
    freeze = 1'b0;
    offset_on = 1'b0;
    agc_active = 1'b0;
    agc_fine = 1'b0;
    offset_shift = 4'd10;
    clip_window = 16'd64;
    agc_shift = 5'd8;
    drive_idle();

    for (int run_index = 0; run_index < RUNS; run_index++) begin
      cfg.start_run(run_index % 4);
      reset_and_flush((run_index == 1) ? 16383 : (run_index == 2) ? 0 : $urandom_range(256, 8192));
      run_cycles(RUN_CYCLES, run_index % 2 == 1);
      $display("run %0d: enable mode %0d, %0d enabled cycles, %0d checks, %0d errors", run_index,
               cfg.enable_mode, model.cycle, checks, errors);
    end

    // s = 2305 at G = 4095 gives z = 2304, so the frame of cycles 16 to 23
    // sums 36864 and takes G to 4095 - 4096 = -1
    cfg.start_run(0);
    reset_and_flush(4095);
    run_constant(25, 0, -2305, 16);
    // s = 1280 at G = 4096 gives z = 1280, a frame sum of 20480 and
    // G = 4096 + 12288 = 16384
    reset_and_flush(4096);
    run_constant(25, 0, -1280, 16);
    // one step past either rail of s, then of z at unit gain (G = 4096)
    reset_and_flush(2048);
    run_constant(8, 0, -131072, 64);
    reset_and_flush(2048);
    run_constant(8, -1, 131009, 64);
    reset_and_flush(4096);
    run_constant(8, 0, -32768, 64);
    reset_and_flush(4096);
    run_constant(8, 0, 32769, 64);
    // s = 1281 at G = 4096 gives a frame sum of 20496, so the fine update of
    // frame 2 at AGC_SHIFT 3 takes Gx from 65536 to 67070 (G = 4191, f = 14),
    // and the normal updates after it keep f
    reset_and_flush(4096);
    run_constant(24, 0, -1281, 16, 3, 16);
    run_constant(80, 0, -1281, 16, 3, 1 << 30);
    if (model.gain_frac != 14) begin
      errors++;
      $display("FAIL directed fine update: f is %0d, expected 14", model.gain_frac);
    end
    $display("directed edges: %0d checks, %0d errors", checks, errors);

    // coverage goals
    $display("coverage: s %0d/%0d z %0d/%0d y %0d/%0d gain %0d/%0d edges %0d/%0d offset %0d/%0d",
             model.cov_s_hi, model.cov_s_lo, model.cov_z_hi, model.cov_z_lo, model.cov_y_hi,
             model.cov_y_lo, model.cov_gain_hi, model.cov_gain_lo, model.cov_gain_edge_hi,
             model.cov_gain_edge_lo, model.cov_offset_hi, model.cov_offset_lo);
    $display("coverage: offset steps %0d holds %0d agc steps %0d clip events %0d closes %0d reloads %0d",
             model.cov_offset_steps, model.cov_offset_holds, model.cov_agc_steps, model.cov_clip_events,
             model.cov_clip_close, model.cov_clip_reload);
    $display("coverage: writes %0d dropped writes %0d unsaturated y %0d", model.cov_writes,
             model.cov_writes_dropped, model.cov_y_inside);
    $display("coverage: fine steps %0d clamped %0d/%0d carried by f %0d, normal steps keeping f %0d",
             model.cov_fine_steps, model.cov_fine_hi, model.cov_fine_lo, model.cov_frac_carry,
             model.cov_frac_kept);
    if (model.cov_s_hi == 0 || model.cov_s_lo == 0 || model.cov_z_hi == 0 ||
        model.cov_z_lo == 0 || model.cov_y_hi == 0 || model.cov_y_lo == 0 ||
        model.cov_gain_hi == 0 || model.cov_gain_lo == 0 ||
        model.cov_gain_edge_hi == 0 || model.cov_gain_edge_lo == 0 ||
        model.cov_s_edge_hi == 0 || model.cov_s_edge_lo == 0 ||
        model.cov_z_edge_hi == 0 || model.cov_z_edge_lo == 0 || model.cov_offset_hi == 0 ||
        model.cov_offset_lo == 0 || model.cov_offset_holds == 0 || model.cov_clip_close == 0 || model.cov_clip_reload == 0 ||
        model.cov_writes_dropped == 0 || model.cov_y_inside == 0 ||
        model.cov_fine_steps == 0 || model.cov_fine_hi == 0 || model.cov_fine_lo == 0 ||
        model.cov_frac_carry == 0 || model.cov_frac_kept == 0) begin
      $display("FAIL coverage goal missed");
      $fatal(1, "coverage");
    end
    for (int tap = 0; tap < TAPS; tap++) begin
      if (tap_reads[tap] == 0) $fatal(1, "FAIL coverage: tap %0d never read with a value", tap);
    end
    if (errors != 0) $fatal(1, "FAIL %0d mismatches", errors);
    $display("PASS unit_rx: %0d checks over %0d runs", checks, RUNS);
    $finish;
  end

endmodule
