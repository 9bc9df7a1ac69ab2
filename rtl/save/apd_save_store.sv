// =============================================================================
// apd_save_store.sv : saved coefficient sets and their transfers
// =============================================================================

module apd_save_store
  import apd_pkg::*;
#(
    parameter int ECHO_TAPS = ECHO_TAPS_FULL,
    parameter int NEXT_TAPS = NEXT_TAPS_FULL
) (
    input  logic                                                            i_clk,
    input  logic                                                            i_rst_n,
    input  logic                                                            i_en,
    input  logic       [       PHASE_W-1:0]                                 i_phi,
    input  logic                                                            i_run,
    // requests
    input  logic                                                            i_save_go,
    input  logic       [               1:0]                                 i_mode_active,
    input  logic                                                            i_acc_pending,
    input  logic                                                            i_restore_start,
    input  logic       [               1:0]                                 i_restore_bank,
    input  logic                                                            i_retrain_leave,
    // header sources, taken in the start boundary of a save
    input  logic       [     NUM_PAIRS-1:0][WIN_ENGINES-1:0][WIN_LAG_W-1:0] i_win_lag,
    input  logic       [     NUM_PAIRS-1:0][  WIN_IDX_W-1:0]                i_win_shadow,
    input  gain_t      [     NUM_PAIRS-1:0]                                 i_gain,
    input  offset_t    [     NUM_PAIRS-1:0]                                 i_offset,
    input  logic       [     NUM_PAIRS-1:0][   DESKEW_W-1:0]                i_deskew,
    input  logic       [     NUM_PAIRS-1:0][            1:0]                i_lane_map,
    input  tim_state_t                                                      i_tim_state,
    // lane side
    output logic                                                            o_save_capture,
    output logic       [ STORE_GROUP_W-1:0]                                 o_save_group,
    input  logic                                                            i_save_valid,
    input  lms_coef_t  [  STORE_FIELDS-1:0]                                 i_save_word,
    output logic                                                            o_restore_wr,
    output logic       [ STORE_GROUP_W-1:0]                                 o_restore_group,
    output lms_coef_t  [  STORE_FIELDS-1:0]                                 o_restore_word,
    output logic                                                            o_freeze,
    // restored header, applied at the end of restore frame 0
    output logic                                                            o_hdr_apply,
    output logic       [     NUM_PAIRS-1:0][WIN_ENGINES-1:0][WIN_LAG_W-1:0] o_hdr_role_lag,
    output gain_t      [     NUM_PAIRS-1:0]                                 o_hdr_gain,
    output offset_t    [     NUM_PAIRS-1:0]                                 o_hdr_offset,
    output logic       [     NUM_PAIRS-1:0][   DESKEW_W-1:0]                o_hdr_deskew,
    output logic       [     NUM_PAIRS-1:0][            1:0]                o_hdr_lane_map,
    output tim_state_t                                                      o_hdr_tim_state,
    // status
    output logic                                                            o_save_start,
    output logic       [               1:0]                                 o_save_bank,
    output logic                                                            o_save_done,
    output logic                                                            o_save_abort,
    output logic                                                            o_save_busy,
    output logic                                                            o_restore_done,
    output logic                                                            o_restore_abort,
    output logic                                                            o_restore_busy,
    output logic       [STORE_CYCLES_W-1:0]                                 o_cycles
);

  localparam int GROUPS = store_groups(ECHO_TAPS, NEXT_TAPS);
  localparam int FRAME_W = STORE_GROUP_W + 1;
  localparam logic [FRAME_W-1:0] LAST_FRAME = FRAME_W'(GROUPS);
  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(FRAME_CYCLES - 1);
  localparam int HDR_IDX_W = 2;
  localparam int GAIN_LSB = 0;
  localparam int OFFSET_LSB = GAIN_W * NUM_PAIRS;
  localparam int DESKEW_LSB = OFFSET_LSB + OFFSET_W * NUM_PAIRS;
  localparam int LANE_MAP_LSB = DESKEW_LSB + DESKEW_W * NUM_PAIRS;
  localparam int TIM_W = $bits(tim_state_t);

  typedef logic [STORE_WORD_W-1:0] word_t;

  // ===========================================================================
  // Transfer control
  // ===========================================================================
  logic               boundary;
  logic               save_start;
  logic               save_busy_r;
  logic               restore_busy_r;
  logic [FRAME_W-1:0] frame_r;
  logic [        1:0] bank_r;
  logic               save_done;
  logic               restore_last;
  logic               restore_stop;
  logic               restore_abort;
  logic               save_abort;

  assign boundary = i_en && i_run && (i_phi == LAST_PHASE);
  assign save_start = boundary && i_save_go && !save_busy_r && !restore_busy_r &&
      !i_restore_start && !i_acc_pending;

  assign restore_last = restore_busy_r && boundary && (frame_r == LAST_FRAME);
  assign restore_stop = restore_busy_r && boundary && i_retrain_leave && (frame_r != LAST_FRAME);
  assign restore_abort = restore_busy_r && (!i_run || restore_stop);
  assign save_abort = save_busy_r && !i_run;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      save_busy_r    <= 1'b0;
      restore_busy_r <= 1'b0;
      frame_r        <= '0;
      bank_r         <= '0;
    end else begin
      if (save_start) begin
        save_busy_r <= 1'b1;
        frame_r     <= '0;
        bank_r      <= i_mode_active;
      end else if (i_restore_start) begin
        restore_busy_r <= 1'b1;
        frame_r        <= '0;
        bank_r         <= i_restore_bank;
      end else begin
        if (save_done) save_busy_r <= 1'b0;
        if (restore_last || restore_stop) restore_busy_r <= 1'b0;
        if ((save_busy_r || restore_busy_r) && boundary && frame_r != '1) begin
          frame_r <= frame_r + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Header of a save
  // ===========================================================================
  word_t [STORE_HEADER_WORDS-1:0] hdr_nxt;
  word_t [STORE_HEADER_WORDS-1:0] save_hdr_r;

  always_comb begin
    hdr_nxt = '0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int r = 0; r < WIN_ENGINES; r++) begin
        hdr_nxt[HDR_LAGS][WIN_LAG_W*(WIN_ENGINES*p+r)+:WIN_LAG_W] =
            i_win_lag[p][role_engine(i_win_shadow[p], r)];
      end
      hdr_nxt[HDR_FRONT][GAIN_LSB+GAIN_W*p+:GAIN_W] = i_gain[p];
      hdr_nxt[HDR_FRONT][OFFSET_LSB+OFFSET_W*p+:OFFSET_W] = i_offset[p];
      hdr_nxt[HDR_FRONT][DESKEW_LSB+DESKEW_W*p+:DESKEW_W] = i_deskew[p];
      hdr_nxt[HDR_FRONT][LANE_MAP_LSB+2*p+:2] = i_lane_map[p];
    end
    hdr_nxt[HDR_TIMING][TIM_W-1:0] = i_tim_state;
  end

  always_ff @(posedge i_clk) begin
    if (save_start) save_hdr_r <= hdr_nxt;
  end

  // ===========================================================================
  // Save pipeline: capture in E, word in E+2, SRAM write in E+2
  // ===========================================================================
  logic                     save_slot;
  logic                     save_hdr_slot;
  logic  [STORE_ADDR_W-1:0] save_addr;
  logic  [             1:0] wr_valid_r;
  logic  [             1:0] wr_hdr_r;
  logic  [             1:0] wr_last_r;
  logic  [STORE_ADDR_W-1:0] wr_addr_r     [2];
  word_t                    wr_data;

  assign save_hdr_slot = save_busy_r && i_en && i_run && frame_r == '0 &&
      int'(i_phi) < STORE_HEADER_WORDS;
  assign o_save_capture = save_busy_r && i_en && i_run && frame_r != '0 && frame_r <= LAST_FRAME;
  assign o_save_group = STORE_GROUP_W'(frame_r - 1'b1);
  assign save_slot = save_hdr_slot || o_save_capture;
  assign save_addr = save_hdr_slot ? STORE_HEADER_ADDR + STORE_ADDR_W'(i_phi) :
      {o_save_group, i_phi};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= '0;
      wr_hdr_r   <= '0;
      wr_last_r  <= '0;
    end else begin
      wr_valid_r <= {wr_valid_r[0], save_slot};
      wr_hdr_r   <= {wr_hdr_r[0], save_hdr_slot};
      wr_last_r  <= {wr_last_r[0], o_save_capture && boundary && frame_r == LAST_FRAME};
    end
  end

  always_ff @(posedge i_clk) begin
    wr_addr_r[0] <= save_addr;
    wr_addr_r[1] <= wr_addr_r[0];
  end

  always_comb begin
    wr_data = '0;
    if (wr_hdr_r[1]) begin
      wr_data = save_hdr_r[wr_addr_r[1][HDR_IDX_W-1:0]];
    end else begin
      for (int f = 0; f < STORE_FIELDS; f++) begin
        wr_data[STORE_FIELD_W*f+:STORE_FIELD_W] = i_save_word[f];
      end
    end
  end

  assign save_done = save_busy_r && i_run && wr_valid_r[1] && wr_last_r[1];

  // ===========================================================================
  // Restore reads: each word is read one enabled cycle ahead of its slot
  // ===========================================================================
  logic                      rd_hdr;
  logic                      rd_coef;
  logic  [STORE_GROUP_W-1:0] rd_group;
  logic  [ STORE_ADDR_W-1:0] rd_addr;
  logic                      rd_hdr_r;
  logic  [    HDR_IDX_W-1:0] rd_hdr_idx_r;
  logic                      rd_coef_r;
  logic  [STORE_GROUP_W-1:0] rd_group_r;
  word_t                     rdata;

  assign rd_hdr = restore_busy_r && i_en && i_run && frame_r == '0 &&
      int'(i_phi) < STORE_HEADER_WORDS;

  always_comb begin
    rd_coef  = 1'b0;
    rd_group = STORE_GROUP_W'(frame_r - 1'b1);
    rd_addr  = STORE_HEADER_ADDR + STORE_ADDR_W'(i_phi);
    if (!rd_hdr && i_phi == LAST_PHASE) begin
      rd_coef  = frame_r < LAST_FRAME;
      rd_group = STORE_GROUP_W'(frame_r);
      rd_addr  = {rd_group, 3'd0};
    end else if (!rd_hdr) begin
      rd_coef = frame_r != '0;
      rd_addr = {rd_group, i_phi + 1'b1};
    end
    rd_coef = rd_coef && restore_busy_r && i_en && i_run;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_hdr_r  <= 1'b0;
      rd_coef_r <= 1'b0;
    end else if (i_en) begin
      rd_hdr_r  <= rd_hdr;
      // A restart boundary drops the read it issued for the next frame of the
      // replaced restore, because the new restore writes nothing in frame 0.
      rd_coef_r <= rd_coef && !i_restore_start;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      rd_hdr_idx_r <= HDR_IDX_W'(i_phi);
      rd_group_r   <= rd_group;
    end
  end

  // ===========================================================================
  // SRAM banks
  // ===========================================================================
  logic                     ram_access;
  logic                     ram_we;
  logic  [STORE_ADDR_W-1:0] ram_addr;
  word_t [ STORE_BANKS-1:0] bank_rdata;

  assign ram_we = wr_valid_r[1] && save_busy_r && i_run;
  assign ram_access = ram_we || rd_hdr || rd_coef;
  assign ram_addr = ram_we ? wr_addr_r[1] : rd_addr;

  for (genvar bank = 0; bank < STORE_BANKS; bank++) begin : g_bank
    apd_ram_sp #(
        .DEPTH(STORE_DEPTH),
        .WIDTH(STORE_WORD_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_ce   (ram_access && bank_r == 2'(bank)),
        .i_we   (ram_we),
        .i_addr (ram_addr),
        .i_wdata(wr_data),
        .o_rdata(bank_rdata[bank])
    );
  end

  assign rdata = bank_rdata[bank_r];

  // ===========================================================================
  // Restore words and header
  // ===========================================================================
  logic                               restore_wr_r;
  logic      [     STORE_GROUP_W-1:0] restore_group_r;
  lms_coef_t [      STORE_FIELDS-1:0] restore_word_r;
  word_t     [STORE_HEADER_WORDS-1:0] restore_hdr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) restore_wr_r <= 1'b0;
    else if (i_en) restore_wr_r <= rd_coef_r && restore_busy_r && i_run;
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      restore_group_r <= rd_group_r;
      for (int f = 0; f < STORE_FIELDS; f++) begin
        restore_word_r[f] <= rdata[STORE_FIELD_W*f+:STORE_FIELD_W];
      end
      if (rd_hdr_r) restore_hdr_r[rd_hdr_idx_r] <= rdata;
    end
  end

  assign o_restore_wr = restore_wr_r;
  assign o_restore_group = restore_group_r;
  assign o_restore_word = restore_word_r;
  assign o_freeze = restore_busy_r;

  assign o_hdr_apply = restore_busy_r && boundary && frame_r == '0;

  always_comb begin
    for (int p = 0; p < NUM_PAIRS; p++) begin
      for (int r = 0; r < WIN_ENGINES; r++) begin
        o_hdr_role_lag[p][r] = restore_hdr_r[HDR_LAGS][WIN_LAG_W*(WIN_ENGINES*p+r)+:WIN_LAG_W];
      end
      o_hdr_gain[p]     = restore_hdr_r[HDR_FRONT][GAIN_LSB+GAIN_W*p+:GAIN_W];
      o_hdr_offset[p]   = restore_hdr_r[HDR_FRONT][OFFSET_LSB+OFFSET_W*p+:OFFSET_W];
      o_hdr_deskew[p]   = restore_hdr_r[HDR_FRONT][DESKEW_LSB+DESKEW_W*p+:DESKEW_W];
      o_hdr_lane_map[p] = restore_hdr_r[HDR_FRONT][LANE_MAP_LSB+2*p+:2];
    end
    o_hdr_tim_state = restore_hdr_r[HDR_TIMING][TIM_W-1:0];
  end

  // ===========================================================================
  // Cycle count of the running transfer
  // ===========================================================================
  logic [STORE_CYCLES_W-1:0] cycles_r;
  logic [STORE_CYCLES_W-1:0] cycles_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cycles_r <= '0;
    else if (save_start || i_restore_start) cycles_r <= '0;
    else if ((save_busy_r || restore_busy_r) && cycles_r != '1) cycles_r <= cycles_r + 1'b1;
  end

  assign cycles_done     = (cycles_r == '1) ? cycles_r : cycles_r + 1'b1;

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_save_start    = save_start;
  assign o_save_bank     = i_mode_active;
  assign o_save_done     = save_done;
  assign o_save_abort    = save_abort;
  assign o_save_busy     = save_busy_r;
  assign o_restore_done  = restore_last;
  assign o_restore_abort = restore_abort;
  assign o_restore_busy  = restore_busy_r;
  assign o_cycles        = cycles_done;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  if (GROUPS * FRAME_CYCLES > int'(STORE_HEADER_ADDR)) begin : g_bad_size
    $error("apd_save_store: the coefficient words reach the header");
  end
  if (STORE_FIELD_W != LMS_COEF_W) begin : g_bad_field
    $error("apd_save_store: a field must hold a stored coefficient");
  end
  if (TIM_W != STORE_TIMING_BITS || TIM_W > STORE_WORD_W) begin : g_bad_timing
    $error("apd_save_store: the timing state does not match its header bits");
  end

  a_one_transfer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(save_busy_r && restore_busy_r));

  a_save_word_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_run && save_busy_r |-> i_save_valid == (wr_valid_r[1] && !wr_hdr_r[1]));

  a_restore_start_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_restore_start |-> boundary);

  a_restore_not_during_save :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_restore_start |-> !save_busy_r);

  a_no_write_in_restore :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_we |-> !restore_busy_r);

  a_save_bank_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) save_busy_r |-> int'(bank_r) < STORE_BANKS);

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Word order of a save and ownership of the SRAM
  // ---------------------------------------------------------------------------
  localparam int SAVE_WORDS = GROUPS * FRAME_CYCLES;

  logic [STORE_GROUP_W+PHASE_W-1:0] save_words_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || save_start) save_words_r <= '0;
    else if (o_save_capture) save_words_r <= save_words_r + 1'b1;
  end

  a_save_word_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_save_capture |-> {o_save_group, i_phi} == save_words_r);

  a_save_done_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      save_done |-> int'(save_words_r) == SAVE_WORDS);

  a_save_start_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      save_start |-> !i_acc_pending && !i_restore_start && !restore_busy_r && !save_busy_r);

  // ---------------------------------------------------------------------------
  // Restore writes only in the word slots of a running restore
  // ---------------------------------------------------------------------------
  logic restore_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restore_slot_r <= 1'b0;
    end else if (i_en) begin
      restore_slot_r <= restore_busy_r && i_run && frame_r != '0 && frame_r <= LAST_FRAME;
    end
  end

  a_restore_write_of_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_en && o_restore_wr |-> restore_slot_r);

  // Frame 0 carries only the word of the boundary slot of a replaced restore.
  a_no_restore_write_in_frame0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_en && restore_busy_r && frame_r == '0 && o_restore_wr |-> i_phi == '0 && restore_slot_r);

  a_ram_idle_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_run |-> !ram_access && !save_start && !o_save_capture);
`endif
endmodule
