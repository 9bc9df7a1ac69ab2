// =============================================================================
// tb.sv : unit testbench of the save store
// =============================================================================

module tb;

  import apd_pkg::*;

  // ===========================================================================
  // Settings
  // ===========================================================================
  localparam int ECHO_TAPS = ECHO_TAPS_FULL;
  localparam int NEXT_TAPS = NEXT_TAPS_FULL;
  localparam int HALF_PERIOD = 5;
  // groups at full size: 368 lanes of 12 fields
  localparam int GROUPS = 31;
  // every transfer must end within this many clock cycles at every cadence
  localparam longint TRANSFER_LIMIT = 2000;

  // ===========================================================================
  // Device under test
  // ===========================================================================
  logic                                                            clk;
  logic                                                            rst_n;
  logic                                                            en;
  logic       [       PHASE_W-1:0]                                 phi;
  logic                                                            run;
  logic                                                            save_go;
  logic       [               1:0]                                 mode_active;
  logic                                                            acc_pending;
  logic                                                            restore_start;
  logic       [               1:0]                                 restore_bank;
  logic                                                            retrain_leave;
  logic       [     NUM_PAIRS-1:0][WIN_ENGINES-1:0][WIN_LAG_W-1:0] win_lag;
  logic       [     NUM_PAIRS-1:0][  WIN_IDX_W-1:0]                win_shadow;
  gain_t      [     NUM_PAIRS-1:0]                                 gain;
  offset_t    [     NUM_PAIRS-1:0]                                 offset;
  logic       [     NUM_PAIRS-1:0][   DESKEW_W-1:0]                deskew;
  logic       [     NUM_PAIRS-1:0][            1:0]                lane_map;
  tim_state_t                                                      tim_state;
  logic                                                            save_capture;
  logic       [ STORE_GROUP_W-1:0]                                 save_group;
  logic                                                            save_valid;
  lms_coef_t  [  STORE_FIELDS-1:0]                                 save_word;
  logic                                                            restore_wr;
  logic       [ STORE_GROUP_W-1:0]                                 restore_group;
  lms_coef_t  [  STORE_FIELDS-1:0]                                 restore_word;
  logic                                                            freeze;
  logic                                                            hdr_apply;
  logic       [     NUM_PAIRS-1:0][WIN_ENGINES-1:0][WIN_LAG_W-1:0] hdr_role_lag;
  gain_t      [     NUM_PAIRS-1:0]                                 hdr_gain;
  offset_t    [     NUM_PAIRS-1:0]                                 hdr_offset;
  logic       [     NUM_PAIRS-1:0][   DESKEW_W-1:0]                hdr_deskew;
  logic       [     NUM_PAIRS-1:0][            1:0]                hdr_lane_map;
  tim_state_t                                                      hdr_tim_state;
  logic                                                            save_start;
  logic       [               1:0]                                 save_bank;
  logic                                                            save_done;
  logic                                                            save_abort;
  logic                                                            save_busy;
  logic                                                            restore_done;
  logic                                                            restore_abort;
  logic                                                            restore_busy;
  logic       [STORE_CYCLES_W-1:0]                                 cycles;

  apd_save_store #(
      .ECHO_TAPS(ECHO_TAPS),
      .NEXT_TAPS(NEXT_TAPS)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_en           (en),
      .i_phi          (phi),
      .i_run          (run),
      .i_save_go      (save_go),
      .i_mode_active  (mode_active),
      .i_acc_pending  (acc_pending),
      .i_restore_start(restore_start),
      .i_restore_bank (restore_bank),
      .i_retrain_leave(retrain_leave),
      .i_win_lag      (win_lag),
      .i_win_shadow   (win_shadow),
      .i_gain         (gain),
      .i_offset       (offset),
      .i_deskew       (deskew),
      .i_lane_map     (lane_map),
      .i_tim_state    (tim_state),
      .o_save_capture (save_capture),
      .o_save_group   (save_group),
      .i_save_valid   (save_valid),
      .i_save_word    (save_word),
      .o_restore_wr   (restore_wr),
      .o_restore_group(restore_group),
      .o_restore_word (restore_word),
      .o_freeze       (freeze),
      .o_hdr_apply    (hdr_apply),
      .o_hdr_role_lag (hdr_role_lag),
      .o_hdr_gain     (hdr_gain),
      .o_hdr_offset   (hdr_offset),
      .o_hdr_deskew   (hdr_deskew),
      .o_hdr_lane_map (hdr_lane_map),
      .o_hdr_tim_state(hdr_tim_state),
      .o_save_start   (save_start),
      .o_save_bank    (save_bank),
      .o_save_done    (save_done),
      .o_save_abort   (save_abort),
      .o_save_busy    (save_busy),
      .o_restore_done (restore_done),
      .o_restore_abort(restore_abort),
      .o_restore_busy (restore_busy),
      .o_cycles       (cycles)
  );

  initial clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  // ===========================================================================
  // Cadence
  // ===========================================================================
  int     spacing;
  int     tick;
  longint clock_count;

  always_ff @(posedge clk) begin
    clock_count <= clock_count + 1;
    if (!rst_n) begin
      tick <= 0;
      phi  <= '0;
    end else begin
      tick <= (tick + 1) % spacing;
      if (en) phi <= phi + 1'b1;
    end
  end

  assign en = rst_n && (tick == 0);

  // ===========================================================================
  // Reference: lane values, the banks and the expected schedule
  // ===========================================================================
  int errors;
  int salt;
  lms_coef_t bank_model[STORE_BANKS][GROUPS*FRAME_CYCLES][STORE_FIELDS];
  logic [NUM_PAIRS-1:0][WIN_ENGINES-1:0][WIN_LAG_W-1:0] saved_role_lag[STORE_BANKS];
  gain_t [NUM_PAIRS-1:0] saved_gain[STORE_BANKS];
  offset_t [NUM_PAIRS-1:0] saved_offset[STORE_BANKS];
  logic [NUM_PAIRS-1:0][DESKEW_W-1:0] saved_deskew[STORE_BANKS];
  logic [NUM_PAIRS-1:0][1:0] saved_lane_map[STORE_BANKS];
  tim_state_t saved_tim[STORE_BANKS];

  // a value that a lane of group g reads at phase p, distinct per save
  function automatic lms_coef_t lane_value(int group, int phase, int field, int which);
    int v;
    v = (group * 7919 + phase * 104729 + field * 1299709 + which * 15485863) & 32'hF_FFFF;
    return lms_coef_t'(v);
  endfunction

  task automatic fail(string what, longint expected, longint seen);
    errors++;
    if (errors <= 20) begin
      $display("clock %0d: %s: expected %0d, seen %0d", clock_count, what, expected, seen);
    end
  endtask

  // expected transfer state, kept apart from the design's own registers
  bit     exp_save_busy;
  bit     exp_restore_busy;
  int     exp_frame;
  int     exp_bank;
  longint exp_done_clock;
  longint start_clock;
  bit     last_capture_seen;
  int     capture_count;
  int     restore_count;
  bit     hdr_applied;
  bit     pending_check;
  int     pending_group;
  int     pending_addr;
  int     pending_bank;
  int     save_done_count;
  int     restore_done_count;
  int     save_abort_count;
  int     restore_abort_count;
  bit     cap_d1;
  bit     cap_d2;
  int     cap_group_d1;
  int     cap_group_d2;
  int     cap_phase_d1;
  int     cap_phase_d2;

  // the lane side answers a capture two clocks later, as the access channel does
  always_ff @(posedge clk) begin
    cap_d1       <= en && save_capture;
    cap_group_d1 <= int'(save_group);
    cap_phase_d1 <= int'(phi);
    cap_d2       <= cap_d1;
    cap_group_d2 <= cap_group_d1;
    cap_phase_d2 <= cap_phase_d1;
  end

  always_comb begin
    save_valid = cap_d2;
    for (int f = 0; f < STORE_FIELDS; f++) begin
      save_word[f] = lane_value(cap_group_d2, cap_phase_d2, f, salt);
    end
  end

  // ===========================================================================
  // Checks in every clock
  // ===========================================================================
  bit boundary;

  assign boundary = en && run && (phi == 3'd7);

  always @(posedge clk) begin
    if (save_done) save_done_count++;
    if (restore_done) restore_done_count++;
    if (save_abort) save_abort_count++;
    if (restore_abort) restore_abort_count++;
    if (!rst_n) begin
      exp_save_busy    = 1'b0;
      exp_restore_busy = 1'b0;
      pending_check    = 1'b0;
    end else begin
      bit exp_start;

      // save start
      exp_start = boundary && save_go && !exp_save_busy && !exp_restore_busy && !restore_start &&
          !acc_pending;
      if (save_start != exp_start) fail("save start", exp_start, save_start);
      if (save_busy != exp_save_busy) fail("save busy", exp_save_busy, save_busy);
      if (restore_busy != exp_restore_busy) fail("restore busy", exp_restore_busy, restore_busy);
      if (freeze != exp_restore_busy) fail("freeze", exp_restore_busy, freeze);

      // save captures and the bank contents
      if (exp_save_busy && en && run) begin
        bit want;
        want = exp_frame >= 1 && exp_frame <= GROUPS;
        if (save_capture != want) fail("save capture", want, save_capture);
        if (want && int'(save_group) != exp_frame - 1) begin
          fail("save group", exp_frame - 1, save_group);
        end
        if (want) begin
          for (int f = 0; f < STORE_FIELDS; f++) begin
            bank_model[exp_bank][FRAME_CYCLES*(exp_frame-1)+int'(phi)][f] =
                lane_value(exp_frame - 1, int'(phi), f, salt);
          end
          capture_count++;
        end
      end else if (save_capture && en) begin
        fail("save capture outside a save", 0, 1);
      end

      if (exp_save_busy && clock_count == exp_done_clock) begin
        $display("FIGURE save bank %0d, %0d clocks per enabled cycle: %0d clock cycles", exp_bank,
                 spacing, clock_count - start_clock);
        if (clock_count - start_clock >= TRANSFER_LIMIT) begin
          fail("save length over the limit", TRANSFER_LIMIT - 1, clock_count - start_clock);
        end
        if (!save_done) fail("save done", 1, 0);
        if (longint'(cycles) != clock_count - start_clock) begin
          fail("save cycles", clock_count - start_clock, cycles);
        end
      end else if (save_done) begin
        fail("save done early or late", 0, 1);
      end

      // restore writes: the word of slot E is offered in the next enabled cycle
      if (en) begin
        if (pending_check) begin
          if (!restore_wr) fail("restore write", 1, 0);
          else begin
            if (int'(restore_group) != pending_group) begin
              fail("restore group", pending_group, restore_group);
            end
            for (int f = 0; f < STORE_FIELDS; f++) begin
              if (restore_word[f] != bank_model[pending_bank][pending_addr][f]) begin
                fail($sformatf("restore field %0d of word %0d", f, pending_addr),
                     bank_model[pending_bank][pending_addr][f], restore_word[f]);
              end
            end
            restore_count++;
          end
        end else if (restore_wr) begin
          fail("restore write outside a slot", 0, 1);
        end
      end

      // header applied at the end of restore frame 0
      if (hdr_apply != (exp_restore_busy && boundary && exp_frame == 0)) begin
        fail("header apply", exp_restore_busy && boundary && exp_frame == 0, hdr_apply);
      end
      if (hdr_apply) begin
        hdr_applied = 1'b1;
        if (hdr_role_lag != saved_role_lag[exp_bank]) fail("restored lags", 1, 0);
        if (hdr_gain != saved_gain[exp_bank]) fail("restored gain", 1, 0);
        if (hdr_offset != saved_offset[exp_bank]) fail("restored offset", 1, 0);
        if (hdr_deskew != saved_deskew[exp_bank]) fail("restored deskew", 1, 0);
        if (hdr_lane_map != saved_lane_map[exp_bank]) fail("restored lane map", 1, 0);
        if (hdr_tim_state != saved_tim[exp_bank]) fail("restored timing state", 1, 0);
      end

      // reference state for the next clock
      if (en) begin
        pending_check = exp_restore_busy && run && exp_frame >= 1 && exp_frame <= GROUPS;
        pending_group = exp_frame - 1;
        pending_addr  = FRAME_CYCLES * (exp_frame - 1) + int'(phi);
        pending_bank  = exp_bank;
      end

      if (!run) begin
        exp_save_busy    = 1'b0;
        exp_restore_busy = 1'b0;
        pending_check    = 1'b0;
      end else if (exp_start) begin
        exp_save_busy  = 1'b1;
        exp_frame      = 0;
        exp_bank       = int'(mode_active);
        start_clock    = clock_count;
        exp_done_clock = -1;
        for (int p = 0; p < NUM_PAIRS; p++) begin
          for (int r = 0; r < WIN_ENGINES; r++) begin
            saved_role_lag[exp_bank][p][r] = win_lag[p][role_engine(win_shadow[p], r)];
          end
        end
        saved_gain[exp_bank]     = gain;
        saved_offset[exp_bank]   = offset;
        saved_deskew[exp_bank]   = deskew;
        saved_lane_map[exp_bank] = lane_map;
        saved_tim[exp_bank]      = tim_state;
      end else if (restore_start) begin
        // a restore replaced at its last boundary still completes there
        if (exp_restore_busy && exp_frame == GROUPS && !restore_done) fail("restore done", 1, 0);
        exp_restore_busy = 1'b1;
        exp_frame        = 0;
        exp_bank         = int'(restore_bank);
        start_clock      = clock_count;
        hdr_applied      = 1'b0;
      end else begin
        if (exp_save_busy && boundary && exp_frame == GROUPS) begin
          exp_done_clock = clock_count + 2;
        end
        if (exp_save_busy && clock_count == exp_done_clock) exp_save_busy = 1'b0;
        if (exp_restore_busy && boundary) begin
          if (exp_frame == GROUPS) begin
            $display("FIGURE restore bank %0d, %0d clocks per enabled cycle: %0d clock cycles",
                     exp_bank, spacing, clock_count - start_clock);
            if (clock_count - start_clock >= TRANSFER_LIMIT) begin
              fail("restore length over the limit", TRANSFER_LIMIT - 1, clock_count - start_clock);
            end
            if (!restore_done) fail("restore done", 1, 0);
            if (longint'(cycles) != clock_count - start_clock) begin
              fail("restore cycles", clock_count - start_clock, cycles);
            end
            exp_restore_busy = 1'b0;
          end else if (retrain_leave) begin
            if (!restore_abort) fail("restore abort", 1, 0);
            exp_restore_busy = 1'b0;
          end
        end
        if ((exp_save_busy || exp_restore_busy) && boundary) exp_frame++;
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  task automatic wait_clocks(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_boundary();
    do @(negedge clk); while (!(en && phi == 3'd6));
    do @(negedge clk); while (!en);
  endtask

  task automatic randomize_header();
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int w = 0; w < WIN_ENGINES; w++) win_lag[p][w] = WIN_LAG_W'($urandom_range(0, 1000));
      win_shadow[p] = WIN_IDX_W'($urandom_range(0, WIN_ENGINES - 1));
      gain[p]       = gain_t'($urandom);
      offset[p]     = offset_t'($urandom);
      deskew[p]     = DESKEW_W'($urandom_range(0, 16));
      lane_map[p]   = 2'($urandom);
    end
    tim_state = tim_state_t'({$urandom, $urandom, $urandom});
  endtask

  task automatic save(int bank, int acc_hold_frames);
    salt++;
    mode_active = 2'(bank);
    randomize_header();
    acc_pending = acc_hold_frames != 0;
    save_go = 1'b1;
    for (int f = 0; f < acc_hold_frames; f++) wait_boundary();
    @(negedge clk);
    acc_pending = 1'b0;
    @(posedge clk iff save_start);
    @(negedge clk);
    save_go = 1'b0;
    // the sources may change during the save without reaching the bank
    randomize_header();
    wait (!exp_save_busy);
    wait_clocks(3);
  endtask

  task automatic restore(int bank, int leave_frame);
    wait_boundary();
    // drive the start in the boundary cycle
    do @(negedge clk); while (!(en && phi == 3'd7));
    restore_start = 1'b1;
    restore_bank  = 2'(bank);
    @(negedge clk);
    restore_start = 1'b0;
    if (leave_frame >= 0) begin
      for (int f = 0; f < leave_frame; f++) begin
        do @(negedge clk); while (!(en && phi == 3'd7));
        if (f == leave_frame - 1) retrain_leave = 1'b1;
        @(negedge clk);
        retrain_leave = 1'b0;
      end
    end
    wait (!exp_restore_busy);
    wait_clocks(2 * spacing + 2);
  endtask

  // a second restore taken at the boundary that ends frame restart_frame of the first
  task automatic restart(int first_bank, int restart_frame, int second_bank);
    wait_boundary();
    do @(negedge clk); while (!(en && phi == 3'd7));
    restore_start = 1'b1;
    restore_bank  = 2'(first_bank);
    @(negedge clk);
    restore_start = 1'b0;
    for (int f = 0; f <= restart_frame; f++) begin
      do @(negedge clk); while (!(en && phi == 3'd7));
      if (f == restart_frame) begin
        restore_start = 1'b1;
        restore_bank  = 2'(second_bank);
      end
      @(negedge clk);
      restore_start = 1'b0;
    end
    wait (!exp_restore_busy);
    wait_clocks(2 * spacing + 2);
  endtask

  task automatic check_counts(string what, int want_captures, int want_restores);
    if (capture_count != want_captures)
      fail({what, ": captured words"}, want_captures, capture_count);
    if (restore_count != want_restores)
      fail({what, ": restored words"}, want_restores, restore_count);
    capture_count = 0;
    restore_count = 0;
  endtask

  int seed;

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    salt = 0;
    spacing = 1;
    clock_count = 0;
    rst_n = 1'b0;
    run = 1'b0;
    save_go = 1'b0;
    mode_active = '0;
    acc_pending = 1'b0;
    restore_start = 1'b0;
    restore_bank = '0;
    retrain_leave = 1'b0;
    exp_save_busy = 1'b0;
    exp_restore_busy = 1'b0;
    pending_check = 1'b0;
    exp_done_clock = -1;
    randomize_header();
    wait_clocks(4);
    rst_n = 1'b1;
    run   = 1'b1;

    // a save and a restore in each bank at its own cadence
    for (int bank = 0; bank < STORE_BANKS; bank++) begin
      spacing = 1 << bank;
      save(bank, bank);
      check_counts("save", GROUPS * FRAME_CYCLES, 0);
    end
    for (int bank = STORE_BANKS - 1; bank >= 0; bank--) begin
      spacing = 1 << bank;
      restore(bank, -1);
      if (!hdr_applied) fail("header applied", 1, 0);
      check_counts("restore", 0, GROUPS * FRAME_CYCLES);
    end

    // a restore left in its fifth frame writes the groups of frames 1 to 4
    spacing = 1;
    restore(1, 5);
    check_counts("stopped restore", 0, 4 * FRAME_CYCLES);

    // a restore replaced in frame 0, in a later frame and at its last
    // boundary, by one of the same or another bank: the first writes the
    // groups of its frames 1 to k and the second writes nothing in its frame 0
    spacing = 1;
    restart(0, 0, 0);
    check_counts("restore replaced in frame 0, same bank", 0, GROUPS * FRAME_CYCLES);
    spacing = 2;
    restart(1, 0, 2);
    check_counts("restore replaced in frame 0, other bank", 0, GROUPS * FRAME_CYCLES);
    spacing = 1;
    restart(2, 5, 2);
    check_counts("restore replaced in frame 5, same bank", 0, (5 + GROUPS) * FRAME_CYCLES);
    spacing = 2;
    restart(0, 5, 1);
    check_counts("restore replaced in frame 5, other bank", 0, (5 + GROUPS) * FRAME_CYCLES);
    spacing = 4;
    restart(1, 12, 0);
    check_counts("restore replaced in frame 12, other bank", 0, (12 + GROUPS) * FRAME_CYCLES);
    spacing = 1;
    restart(2, GROUPS, 1);
    check_counts("restore replaced at its last boundary", 0, 2 * GROUPS * FRAME_CYCLES);

    // a reset during a save stops it
    spacing = 2;
    salt++;
    mode_active = 2'd2;
    save_go = 1'b1;
    @(posedge clk iff save_start);
    @(negedge clk);
    save_go = 1'b0;
    wait_clocks(300);
    run   = 1'b0;
    rst_n = 1'b0;
    wait_clocks(1);
    rst_n = 1'b1;
    wait_clocks(8);
    run = 1'b1;
    capture_count = 0;

    // the other banks still hold their sets
    spacing = 1;
    restore(0, -1);
    check_counts("restore after reset", 0, GROUPS * FRAME_CYCLES);

    if (save_done_count != STORE_BANKS) fail("completed saves", STORE_BANKS, save_done_count);
    if (restore_done_count != STORE_BANKS + 8) begin
      fail("completed restores", STORE_BANKS + 8, restore_done_count);
    end
    if (save_abort_count != 1) fail("aborted saves", 1, save_abort_count);
    if (restore_abort_count != 1) fail("aborted restores", 1, restore_abort_count);

    if (errors != 0) $fatal(1, "FAIL save store seed %0d: %0d errors", seed, errors);
    $display("PASS save store seed %0d: %0d saves, %0d restores, cadences 1, 2 and 4", seed,
             save_done_count, restore_done_count);
    $finish;
  end

  initial begin
    #50_000_000;
    $fatal(1, "FAIL save store: time-out");
  end

endmodule
