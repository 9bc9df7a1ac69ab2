// =============================================================================
// tb.sv : unit testbench of the FEXT bank and its LMS lanes
// =============================================================================

// The reference works in int and compares ports after sign or zero extension.
/* verilator lint_off WIDTHEXPAND */
module tb;

  import apd_pkg::*;
  import fext_model_pkg::*;

  // ===========================================================================
  // Test length
  // ===========================================================================
  localparam int FLUSH = FLUSH_CYCLES;
  localparam int SEGMENT_CYCLES = 12000;
  localparam int MAX_Q = FLUSH + SEGMENT_CYCLES + 64;
  localparam int OUT_W = FEXT_COEF_W + FEXT_DEC_W + 2;
  localparam int LINE_FILLED = FEXT_LINE / LANES + 1;
  localparam int CANC_LAG = 20;
  localparam int ZERO_SETTLE = FRAME_CYCLES + LMS_WR_LAT + 1;
  localparam int ECHO_SMALL = 16;
  localparam int NEXT_SMALL = 16;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                                                              clk;
  logic                                                              rst_n;
  logic                                                              en;
  logic                                                              run;
  logic                                                              freeze;
  logic         [    PHASE_W-1:0]                                    phi;
  train_state_e                                                      state;
  logic         [            3:0]                                    clip;
  logic         [            3:0][         1:0][FEXT_DEC_W-1:0]      dec;
  logic         [            3:0]                                    pam16;
  logic         [            3:0][DESKEW_W-1:0]                      deskew;
  logic         [            3:0][DESKEW_W-1:0]                      deskew_next;
  logic         [            3:0][         1:0][     OUT_W-1:0]      fext;
  logic         [    PHASE_W-1:0]                                    canc_rd_phase;
  logic         [    PHASE_W-1:0]                                    canc_wr_phase;
  logic         [    PHASE_W-1:0]                                    tent_rd_phase;
  logic         [    PHASE_W-1:0]                                    tent_wr_phase;
  lms_coef_t    [            3:0][         2:0][           1:0]      rd_coef;
  logic         [            3:0][         2:0][           1:0]      wr_en;
  lms_coef_t    [            3:0][         2:0][           1:0]      wr_coef;
  regq_t        [            3:0][         2:0]                      regr;
  errq_t        [            3:0][         1:0]                      err;
  logic         [            3:0][         1:0]                      err_valid;
  step_cfg_t    [NUM_CLASSES-1:0]                                    step_cfg;
  logic         [           15:0]                                    dwell;
  logic                                                              state_entry;
  logic                                                              acc_req;
  coef_addr_t                                                        acc_addr;
  logic                                                              acc_we;
  lms_coef_t                                                         acc_wdata;
  logic                                                              acc_done;
  logic                                                              acc_err;
  lms_coef_t                                                         acc_rdata;
  logic         [NUM_CLASSES-1:0]                                    sat_event;

  // classes outside this test see zero inputs
  logic         [            3:0][         0:0][           1:0]      echo_wr_en;
  lms_coef_t    [            3:0][         0:0][           1:0]      echo_wr;
  logic         [           11:0][         0:0][           1:0]      next_wr_en;
  lms_coef_t    [           11:0][         0:0][           1:0]      next_wr;
  logic         [            3:0][         1:0][           1:0]      ffe_wr_en;
  lms_coef_t    [            3:0][         1:0][           1:0]      ffe_wr;
  logic         [            3:0][         1:0]                      dfe_wr_en;
  lms_coef_t    [            3:0][         1:0]                      dfe_wr;
  logic         [            3:0][         4:0][           1:0][1:0] win_wr_en;
  lms_coef_t    [            3:0][         4:0][           1:0][1:0] win_wr;
  errq_t        [            3:0][         1:0]                      win_err;
  logic         [            3:0][         1:0]                      win_err_ok;

  apd_fext_bank u_bank (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_en          (en),
      .i_dec         (dec),
      .i_pam16       (pam16),
      .i_clip_active (clip),
      .i_deskew      (deskew),
      .i_deskew_nxt  (deskew_next),
      .o_fext        (fext),
      .i_lms_rd_phase(canc_rd_phase),
      .i_lms_wr_phase(canc_wr_phase),
      .o_lms_rd_coef (rd_coef),
      .i_lms_wr_en   (wr_en),
      .i_lms_wr_coef (wr_coef),
      .o_lms_regr    (regr)
  );

  // the other lanes see the legal code +1, because a lane accepts no code 0
  localparam logic [NUM_PAIRS-1:0][REGR_BLOCKS_FULL-1:0][REGQ_W-1:0] HIST_REGR =
      {(NUM_PAIRS * REGR_BLOCKS_FULL) {REGQ_W'(1)}};
  localparam logic [NUM_PAIRS-1:0][REGR_OUTPUTS-1:0][REGQ_W-1:0] CHAIN_REGR =
      {(NUM_PAIRS * REGR_OUTPUTS) {REGQ_W'(1)}};
  localparam logic [NUM_PAIRS-1:0][LANES-1:0][REGQ_W-1:0] SIGN_REGR =
      {(NUM_PAIRS * LANES) {REGQ_W'(1)}};

  apd_lms_engine #(
      .ECHO_TAPS  (ECHO_SMALL),
      .NEXT_TAPS  (NEXT_SMALL),
      .REGR_BLOCKS(REGR_BLOCKS_FULL)
  ) u_engine (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_en            (en),
      .i_phi           (phi),
      .i_run           (run),
      .i_state         (state),
      .i_freeze        (freeze),
      .i_clip_active   (clip),
      .i_step_cfg      (step_cfg),
      .i_mse           ('0),
      .i_gate_mse      ('1),
      .i_gate_shift    ('0),
      .i_res_err       ('0),
      .i_canc_err      ('0),
      .i_canc_err_valid('0),
      .i_tent_err      ('0),
      .i_tent_err_valid('0),
      .i_ffe_coef      ('0),
      .i_hist_regr     (HIST_REGR),
      .i_chain_regr    (CHAIN_REGR),
      .i_origin_neg    (1'b0),
      .o_regr          (),
      .i_ffe_regr      (SIGN_REGR),
      .i_dfe_regr      (SIGN_REGR),
      .o_canc_rd_phase (canc_rd_phase),
      .o_canc_wr_phase (canc_wr_phase),
      .o_tent_rd_phase (tent_rd_phase),
      .o_tent_wr_phase (tent_wr_phase),
      .i_echo_rd_coef  ('0),
      .o_echo_wr_en    (echo_wr_en),
      .o_echo_wr_coef  (echo_wr),
      .i_next_rd_coef  ('0),
      .o_next_wr_en    (next_wr_en),
      .o_next_wr_coef  (next_wr),
      .i_ffe_rd_coef   ('0),
      .o_ffe_wr_en     (ffe_wr_en),
      .o_ffe_wr_coef   (ffe_wr),
      .i_dfe_rd_coef   ('0),
      .o_dfe_wr_en     (dfe_wr_en),
      .o_dfe_wr_coef   (dfe_wr),
      .i_win_rd_coef   ('0),
      .i_win_slot      ('0),
      .i_win_rd_index  ('0),
      .i_win_err_par   ({20{2'b10}}),
      .i_win_regr_block('0),
      .i_win_upd_en    ('0),
      .i_win_shadow    ('0),
      .i_win_force     ('0),
      .i_win_force_data('0),
      .i_shadow_err    ('0),
      .o_win_wr_en     (win_wr_en),
      .o_win_wr_coef   (win_wr),
      .o_win_err       (win_err),
      .o_win_err_ok    (win_err_ok),
      .i_fext_err      (err),
      .i_fext_err_valid(err_valid),
      .i_fext_regr     (regr),
      .i_fext_dwell    (dwell),
      .i_state_entry   (state_entry),
      .i_fext_rd_coef  (rd_coef),
      .o_fext_wr_en    (wr_en),
      .o_fext_wr_coef  (wr_coef),
      .i_acc_req       (acc_req),
      .i_acc_addr      (acc_addr),
      .i_acc_we        (acc_we),
      .i_acc_wdata     (acc_wdata),
      .o_acc_done      (acc_done),
      .o_acc_err       (acc_err),
      .o_acc_rdata     (acc_rdata),
      .i_retrain       (1'b0),
      .i_store_busy    (1'b0),
      .i_store_freeze  (1'b0),
      .i_win_shadow_index('0),
      .i_save_capture  (1'b0),
      .i_save_group    ('0),
      .o_save_valid    (),
      .o_save_word     (),
      .i_restore_wr    (1'b0),
      .i_restore_group ('0),
      .i_restore_word  ('0),
      .o_sat_event     (sat_event)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Reference state
  // ===========================================================================
  // q counts enabled cycles from the first one after the reset, so the
  // enabled cycle number of the specification is E = q - FLUSH.
  int            line      [PAIRS] [2*MAX_Q];
  int            coef      [PAIRS] [  PATHS] [TAPS];
  bit     [31:0] lfsr      [PAIRS];
  int            frames;
  int            q;
  longint        clocks;
  bit            in_reset;
  bit            seen_edge;
  int            exp_fext  [PAIRS] [  LANES];
  bit            exp_sat;

  typedef struct {
    int due;
    int pair;
    int path;
    int tap;
    int value;
    bit sat;
  } write_t;
  write_t pending[$];

  // access channel
  typedef enum int {
    ACC_IDLE,
    ACC_WAIT,
    ACC_SERVED,
    ACC_DONE
  } acc_phase_e;
  acc_phase_e acc_phase;
  longint     acc_start;
  int         acc_served_q;
  int         acc_read;
  bit         acc_refused;
  bit         done_expect;
  bit         err_expect;
  int         rdata_expect;
  bit         rdata_check;

  int         errors;
  int         checks;

  // coverage
  int         cov_fext_nonzero;
  int         cov_unequal;
  int         cov_deskew_step;
  int         cov_clip_zero;
  int         cov_train;
  int         cov_track;
  int         cov_zero_write;
  int         cov_sat;
  int         cov_acc_read;
  int         cov_acc_write;
  int         cov_acc_refused;
  int         cov_regr          [15];
  int         cov_left_data;
  int         cov_frozen_skip;
  int         cov_entry;

  bit         drop_req;
  int         quiet_cycles;
  bit         acc_wrote_outside;

  function automatic int pmod(input int value, input int divisor);
    return ((value % divisor) + divisor) % divisor;
  endfunction

  function automatic int level_of(input logic [FEXT_DEC_W-1:0] word);
    return $signed(word);
  endfunction

  // entry of pair p's line with age A in enabled cycle q
  function automatic int age_value(input int p, input int age);
    if (2 * q + 1 - age < 0) return 0;
    return line[p][2*q+1-age];
  endfunction

  function automatic int offset(input int victim, input int other);
    return (deskew[victim] < deskew[other]) ? int'(deskew[victim]) : int'(deskew[other]);
  endfunction

  function automatic void show_mismatch(input string what, input int index_a, input int index_b,
                                        input longint got, input longint want, input int cycle);
    /*verilator no_inline_task*/
    $display("FAIL %s [%0d][%0d]: got %0d, expected %0d (q %0d, time %0t)", what, index_a, index_b,
             got, want, cycle, $time);
  endfunction

  task automatic expect_eq(input string what, input int index_a, input int index_b,
                           input longint got, input longint want);
    checks++;
    if (got != want) begin
      errors++;
      show_mismatch(what, index_a, index_b, got, want, q);
      if (errors > 20) $fatal(1, "too many mismatches");
    end
  endtask

  // the entries of this cycle, from the inputs
  task automatic enter_line(input bit count);
    for (int p = 0; p < PAIRS; p++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        line[p][2*q+lane] = (pam16[p] && !clip[p]) ? level_of(dec[p][lane]) : 0;
        if (count && pam16[p] && clip[p]) cov_clip_zero++;
      end
    end
  endtask

  // ===========================================================================
  // Reference update at a clock edge
  // ===========================================================================
  task automatic model_edge();
    bit sat_now;
    bit done_now;
    if (!rst_n) begin
      for (int p = 0; p < PAIRS; p++) begin
        lfsr[p] = SEEDS[p];
        for (int j = 0; j < PATHS; j++) for (int k = 0; k < TAPS; k++) coef[p][j][k] = 0;
      end
      pending.delete();
      frames      = 0;
      q           = 0;
      seen_edge   = 1'b0;
      exp_sat     = 1'b0;
      acc_phase   = ACC_IDLE;
      done_expect = 1'b0;
      return;
    end
    clocks++;

    // An access is taken in the clock its request is first seen. The clock
    // that shows done still sees the old request and takes nothing.
    done_now    = done_expect;
    done_expect = 1'b0;
    if (acc_phase == ACC_DONE && done_now) acc_phase = ACC_IDLE;
    if (acc_phase == ACC_IDLE && acc_req && run && !done_now) begin
      acc_start = clocks;
      if (int'(acc_addr.tap) >= TAPS || acc_addr.path == 2'd3) begin
        acc_refused = 1'b1;
        done_expect = 1'b1;
        err_expect  = 1'b1;
        rdata_check = 1'b0;
        acc_phase   = ACC_DONE;
        cov_acc_refused++;
      end else begin
        acc_refused = 1'b0;
        acc_phase   = ACC_WAIT;
      end
    end

    exp_sat = 1'b0;
    if (!en) return;

    enter_line(1'b1);

    // F of the product cycle, registered for the next one
    for (int p = 0; p < PAIRS; p++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        longint sum;
        sum = 0;
        for (int j = 0; j < PATHS; j++) begin
          int other;
          other = disturber(p, j);
          for (int k = 0; k < TAPS; k++) begin
            sum += longint'(filter_value(coef[p][j][k])) *
                age_value(other, 1 - lane + k + offset(p, other));
          end
        end
        exp_fext[p][lane] = int'(floor_shift(sum + 8, 4));
      end
    end
    seen_edge = (q >= LINE_FILLED);

    if (run) begin
      int E;
      int phase;
      bit served;
      E      = q - FLUSH;
      phase  = pmod(E - CANC_LAG, FRAME_CYCLES);
      served = acc_phase == ACC_WAIT && clocks >= acc_start + 2 && int'(acc_addr.tap) / 2 == phase;

      for (int p = 0; p < PAIRS; p++) begin
        for (int j = 0; j < PATHS; j++) begin
          for (int par = 0; par < LANES; par++) begin
            int     k;
            int     other;
            write_t w;
            bit     has_write;
            k         = 2 * phase + par;
            other     = disturber(p, j);
            w.due     = q + LMS_WR_LAT;
            w.pair    = p;
            w.path    = j;
            w.tap     = k;
            w.sat     = 1'b0;
            has_write = 1'b0;
            if (state != ST_DATA) begin
              w.value   = 0;
              has_write = 1'b1;
              if (coef[p][j][k] != 0) cov_zero_write++;
            end else if (!freeze && !clip[p] && err_valid[p][par]) begin
              update_t result;
              int      x;
              int      mu;
              x = regr_code(age_value(other, 7 - par + k + offset(p, other)));
              mu = (frames < int'(dwell)) ? int'(step_cfg[CLASS_FEXT].mu_train) :
                  int'(step_cfg[CLASS_FEXT].mu_track);
              if (frames < int'(dwell)) cov_train++;
              else cov_track++;
              result = lms_update(
                  coef[p][j][k],
                  $signed(
                      err[p][par]
                  ),
                  x,
                  mu,
                  leak_flag(E, int'(step_cfg[CLASS_FEXT].leak)),
                  dither(
                      lfsr[p], LANE_BASE + LANES * j + par)
              );
              w.value = result.value;
              w.sat = result.sat;
              has_write = 1'b1;
            end else if (freeze) cov_frozen_skip++;

            // the access replaces this slot's write
            if (served && int'(acc_addr.pair) == p && int'(acc_addr.path) == j &&
                int'(acc_addr.tap) == k) begin
              acc_read = coef[p][j][k];
              if (acc_we) begin
                w.value   = clamp_stored($signed(acc_wdata));
                w.sat     = 1'b0;
                has_write = 1'b1;
                if (state != ST_DATA) acc_wrote_outside = 1'b1;
              end
            end
            if (has_write) pending.push_back(w);
          end
        end
      end

      if (served) begin
        acc_phase    = ACC_SERVED;
        acc_served_q = q;
      end
    end

    // writes at the end of this cycle
    sat_now = 1'b0;
    for (int i = pending.size() - 1; i >= 0; i--) begin
      if (pending[i].due == q) begin
        if (run) begin
          coef[pending[i].pair][pending[i].path][pending[i].tap] = pending[i].value;
          sat_now |= pending[i].sat;
          if (pending[i].sat) cov_sat++;
        end
        pending.delete(i);
      end
    end
    exp_sat = sat_now;

    if (acc_phase == ACC_SERVED && q == acc_served_q + LMS_WR_LAT) begin
      done_expect  = 1'b1;
      err_expect   = 1'b0;
      rdata_check  = !acc_we;
      rdata_expect = acc_read;
      acc_phase    = ACC_DONE;
      if (acc_we) cov_acc_write++;
      else cov_acc_read++;
    end

    // frame count of the data state, dither state
    if (state != ST_DATA || state_entry) frames = 0;
    else if (phi == PHASE_W'(FRAME_CYCLES - 1) && frames < 65535) frames++;
    for (int p = 0; p < PAIRS; p++) lfsr[p] = run ? lfsr_step(lfsr[p]) : SEEDS[p];

    // with no access write, a frame outside the data state clears every tap
    if (state != ST_DATA && run) quiet_cycles++;
    else begin
      quiet_cycles      = 0;
      acc_wrote_outside = 1'b0;
    end
    if (quiet_cycles == ZERO_SETTLE && !acc_wrote_outside) begin
      cov_left_data++;
      for (int p = 0; p < PAIRS; p++) begin
        for (int j = 0; j < PATHS; j++) begin
          for (int k = 0; k < TAPS; k++) begin
            if (coef[p][j][k] != 0) $fatal(1, "reference keeps a FEXT tap outside the data state");
          end
        end
      end
    end

    q++;
  endtask

  // ===========================================================================
  // Output checks, after the inputs of the clock settle
  // ===========================================================================
  task automatic check_clock();
    if (in_reset) return;

    if (seen_edge) begin
      for (int p = 0; p < PAIRS; p++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          expect_eq("fext", p, lane, $signed(fext[p][lane]), exp_fext[p][lane]);
          if (exp_fext[p][lane] != 0) cov_fext_nonzero++;
        end
      end
      if (deskew[0] != deskew[1] || deskew[1] != deskew[2] || deskew[2] != deskew[3]) begin
        cov_unequal++;
      end
    end

    expect_eq("sat_event FEXT", 0, 0, sat_event[CLASS_FEXT], exp_sat);
    expect_eq("acc_done", 0, 0, acc_done, done_expect);
    if (acc_done) drop_req = 1'b1;
    if (acc_done && done_expect) begin
      expect_eq("acc_err", 0, 0, acc_err, err_expect);
      if (rdata_check) expect_eq("acc_rdata", 0, 0, $signed(acc_rdata), rdata_expect);
    end

    if (!en || !run || q < LINE_FILLED) return;
    enter_line(1'b0);
    begin
      int phase;
      phase = pmod(q - FLUSH - CANC_LAG, FRAME_CYCLES);
      for (int p = 0; p < PAIRS; p++) begin
        for (int j = 0; j < PATHS; j++) begin
          int other;
          other = disturber(p, j);
          for (int par = 0; par < LANES; par++) begin
            int k;
            int want;
            k    = 2 * phase + par;
            want = regr_code(age_value(other, 7 - par + k + offset(p, other)));
            expect_eq("lms_regr", p, j, $signed(regr[p][j]), want);
            cov_regr[want+7]++;
            expect_eq("lms_rd_coef", p, 2 * j + par, $signed(rd_coef[p][j][par]), coef[p][j][k]);
          end
        end
      end
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  int enable_mode;
  int clock_count;

  function automatic bit enable_now();
    clock_count++;
    case (enable_mode)
      0: return 1'b1;
      1: return (clock_count % 2) == 0;
      default: return $urandom_range(0, 99) < 60;
    endcase
  endfunction

  function automatic logic [FEXT_DEC_W-1:0] level_word();
    if ($urandom_range(0, 9) < 7) return FEXT_DEC_W'(2 * $urandom_range(0, 15) - 15);
    return FEXT_DEC_W'(2 * $urandom_range(0, 127) - 127);
  endfunction

  function automatic errq_t err_word();
    if ($urandom_range(0, 3) == 0) return errq_t'($urandom());
    return errq_t'($urandom_range(0, 40) - 20);
  endfunction

  function automatic lms_coef_t acc_word();
    case ($urandom_range(
        0, 4
    ))
      0: return lms_coef_t'($urandom());
      1:
      return lms_coef_t'(($urandom_range(
          0, 1
      ) != 0) ? 32767 - $urandom_range(
          0, 200
      ) : -32768 + $urandom_range(
          0, 200
      ));
      2: return lms_coef_t'($urandom_range(0, 1) != 0 ? 40000 : -40000);
      default: return lms_coef_t'($urandom_range(0, 8191) - 4096);
    endcase
  endfunction

  task automatic randomize_steps();
    step_cfg[CLASS_FEXT].mu_train = SHIFT_W'($urandom_range(0, 10));
    step_cfg[CLASS_FEXT].mu_track = SHIFT_W'($urandom_range(4, 16));
    step_cfg[CLASS_FEXT].leak = ($urandom_range(0, 2) == 0) ? SHIFT_W'($urandom_range(6, 31)) : '0;
  endtask

  int clip_left[PAIRS];
  int acc_idle_clocks;

  task automatic drive_clock(input bit reset_now);
    bit enabled;
    bit boundary;
    enabled = enable_now();
    in_reset = reset_now;
    rst_n = !reset_now;
    en = enabled;
    run = !reset_now && q >= FLUSH;
    phi = PHASE_W'(q % FRAME_CYCLES);
    boundary = enabled && run && phi == '0;

    // a command into the held data state, taken at the frame boundary
    state_entry = enabled && run && phi == PHASE_W'(FRAME_CYCLES - 1) && state == ST_DATA &&
        $urandom_range(0, 15) == 0;
    if (state_entry) cov_entry++;

    if (!run) begin
      state = ST_SILENT;
    end else if (boundary) begin
      if (state == ST_DATA) begin
        if ($urandom_range(0, 11) == 0) begin
          state = train_state_e'($urandom_range(0, 4));
        end
      end else if ($urandom_range(0, 1) == 0) begin
        state = ST_DATA;
      end
      if ($urandom_range(0, 49) == 0) randomize_steps();
      if ($urandom_range(0, 79) == 0) dwell = 16'($urandom_range(0, 6));
    end

    // A new deskew is chosen in the enabled cycle before the frame boundary and
    // held from the boundary on, as the slicer announces it one cycle ahead.
    if (enabled) begin
      deskew = deskew_next;
      if (run && phi == PHASE_W'(FRAME_CYCLES - 1) && $urandom_range(0, 2) == 0)
        deskew_next[$urandom_range(0, 3)] = DESKEW_W'($urandom_range(0, 16));
      if (deskew_next != deskew) cov_deskew_step++;
    end

    // the tentative flag follows the state, with a pair sometimes out of step
    for (int p = 0; p < PAIRS; p++) begin
      if (enabled) begin
        pam16[p] = run && state == ST_DATA;
        if ($urandom_range(0, 19) == 0) pam16[p] = 1'($urandom_range(0, 1));
        for (int lane = 0; lane < LANES; lane++) dec[p][lane] = level_word();
        for (int lane = 0; lane < LANES; lane++) err[p][lane] = err_word();
        for (int lane = 0; lane < LANES; lane++) err_valid[p][lane] = $urandom_range(0, 99) < 85;
        if (clip_left[p] > 0) clip_left[p]--;
        else if ($urandom_range(0, 199) == 0) clip_left[p] = $urandom_range(1, 20);
        clip[p] = clip_left[p] > 0;
      end
    end
    if ($urandom_range(0, 299) == 0) freeze = !freeze;

    // one access at a time, held until done
    if (drop_req) begin
      acc_req         = 1'b0;
      drop_req        = 1'b0;
      acc_idle_clocks = 0;
    end else if (!acc_req) begin
      acc_idle_clocks++;
      if (run && q > FLUSH + 2 && acc_idle_clocks > 1 && $urandom_range(0, 39) == 0) begin
        acc_req = 1'b1;
        acc_addr.cls = 3'(CLASS_FEXT);
        acc_addr.pair = 2'($urandom_range(0, 3));
        acc_addr.path = ($urandom_range(0, 9) == 0) ? 2'd3 : 2'($urandom_range(0, 2));
        acc_addr.tap = ($urandom_range(0, 9) == 0) ? 10'($urandom_range(16, 1023)) :
            10'($urandom_range(0, 15));
        acc_we = 1'($urandom_range(0, 1));
        acc_wdata = acc_word();
      end
    end

    #2;
    check_clock();
    @(posedge clk);
    model_edge();
    #1;
  endtask

  task automatic run_segment(input int mode, input int cycles);
    int reset_clocks;
    enable_mode  = mode;
    reset_clocks = 4 + $urandom_range(0, 6);
    acc_req      = 1'b0;
    freeze       = 1'b0;
    state        = ST_SILENT;
    dwell        = 16'($urandom_range(0, 4));
    randomize_steps();
    while (reset_clocks > 0 || q < FLUSH + cycles) begin
      drive_clock(reset_clocks > 0);
      if (reset_clocks > 0) reset_clocks--;
    end
    $display("segment done: enable mode %0d, %0d enabled cycles", mode, cycles);
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================
  initial begin
    int seed;
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    void'($urandom(seed));

    errors      = 0;
    checks      = 0;
    q           = 0;
    clocks      = 0;
    deskew      = '0;
    deskew_next = '0;
    dec         = '0;
    pam16       = '0;
    clip        = '0;
    err         = '0;
    err_valid   = '0;
    acc_req     = 1'b0;
    acc_addr    = '0;
    acc_we      = 1'b0;
    acc_wdata   = '0;
    state_entry = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) step_cfg[c] = '{5'd8, 5'd12, 5'd0};
    #1;

    // reference self-checks of the codes and the disturber order
    if (regr_code(
            0
        ) != 0 || regr_code(
            1
        ) != 1 || regr_code(
            -1
        ) != -1 || regr_code(
            13
        ) != 7 || regr_code(
            -15
        ) != -7 || regr_code(
            5
        ) != 3) begin
      $fatal(1, "reference regressor code");
    end
    if (disturber(0, 0) != 1 || disturber(2, 1) != 1 || disturber(2, 2) != 3) begin
      $fatal(1, "reference disturber order");
    end

    run_segment(0, SEGMENT_CYCLES);
    run_segment(2, SEGMENT_CYCLES / 2);
    run_segment(1, SEGMENT_CYCLES / 4);

    $display("coverage: F nonzero %0d, unequal deskew %0d, deskew steps %0d, clip zeros %0d",
             cov_fext_nonzero, cov_unequal, cov_deskew_step, cov_clip_zero);
    $display("coverage: updates train %0d track %0d, zero writes %0d, saturations %0d", cov_train,
             cov_track, cov_zero_write, cov_sat);
    $display("coverage: accesses read %0d write %0d refused %0d, cleared frames %0d, frozen %0d",
             cov_acc_read, cov_acc_write, cov_acc_refused, cov_left_data, cov_frozen_skip);
    for (int c = 0; c < 15; c++) begin
      if (cov_regr[c] == 0) begin
        errors++;
        $display("FAIL coverage: regressor code %0d never seen", c - 7);
      end
    end
    if (cov_fext_nonzero == 0 || cov_unequal == 0 || cov_deskew_step == 0 || cov_clip_zero == 0 ||
        cov_train == 0 ||
        cov_track == 0 || cov_zero_write == 0 || cov_sat == 0 || cov_acc_read == 0 ||
        cov_acc_write == 0 || cov_acc_refused == 0 || cov_left_data == 0 || cov_frozen_skip == 0 ||
        cov_entry == 0)
    begin
      errors++;
      $display("FAIL coverage: a listed case was never reached");
    end

    if (errors != 0) $fatal(1, "FAIL: %0d mismatches in %0d checks", errors, checks);
    $display("PASS fext: %0d checks, seed %0d", checks, seed);
    $finish;
  end

endmodule
/* verilator lint_on WIDTHEXPAND */
