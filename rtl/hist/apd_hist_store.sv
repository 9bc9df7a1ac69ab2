// =============================================================================
// apd_hist_store.sv : transmit history store of one pair
// =============================================================================

module apd_hist_store #(
    parameter int REGR_BLOCKS = 64
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_en,
    input  logic           [apd_pkg::PHASE_W-1:0]      i_phi,
    input  apd_pkg::dac_t  [                 1:0]      i_x,
    input  logic           [                 5:0][9:0] i_stream_lag,
    output apd_pkg::dac_t  [                 5:0][1:0] o_stream,
    output apd_pkg::regq_t [     REGR_BLOCKS-1:0]      o_regr
);

  import apd_pkg::*;

  // verilog_format: off
  // ===========================================================================
  // Geometry
  // ===========================================================================
  localparam int STREAMS      = 6;
  localparam int LAG_W        = 10;
  localparam int WORDS        = 64;
  localparam int ADDR_W       = $clog2(WORDS);
  localparam int COUNT_W      = ADDR_W + 1;
  localparam int WORD_SAMPLES = FRAME_SYMBOLS;
  localparam int WORD_W       = WORD_SAMPLES * DAC_W;
  localparam int WINDOW       = 2 * WORD_SAMPLES;
  localparam int INDEX_W      = $clog2(WINDOW);
  localparam int STEP_W       = LAG_W + 2 - $clog2(WORD_SAMPLES);

  // Stream s forwards lags up to 2 * w + 14 for window phase w (at most 7),
  // so the oldest forwarded sample has age 29. The DAC input register holds
  // ages 0 and 1, and the staging register ages 2 to 29.
  localparam int STAGE_DEPTH  = 28;
  localparam int FORWARD_TOP      = STAGE_DEPTH;

  // ===========================================================================
  // Frame schedule
  // ===========================================================================
  // phase 0 write, phases 1 to 6 stream reads, phase 7 spare
  localparam logic [PHASE_W-1:0] WRITE_PHASE = 3'd0;
  localparam int                 READ_PHASE0 = 1;
  localparam int                 LAST_PHASE  = FRAME_CYCLES - 1;

  // regressor chain: the head loads symbol 16G+8 in phase 5, the body shifts
  // at the end of phase 3 so that o_regr changes only into LMS phase 0
  localparam logic [PHASE_W-1:0] REGR_LOAD_PHASE  = 3'd5;
  localparam logic [PHASE_W-1:0] REGR_SHIFT_PHASE = 3'd3;
  localparam int                 REGR_SHIFT       = 7;
  localparam int                 REGR_OFFSET      = 4;
  localparam int                 CHAIN_LEN        = REGR_BLOCKS + REGR_OFFSET;
  localparam regq_t              REGQ_ZERO        = regq_code(32'sd0, REGR_SHIFT);
  // verilog_format: on

  // ===========================================================================
  // Types
  // ===========================================================================
  typedef dac_t [WORD_SAMPLES-1:0] word_t;

  typedef struct packed {
    logic               forward;
    logic [ADDR_W-1:0]  back;
    logic [INDEX_W-1:0] start;
  } lag_cfg_t;

  // Lag decode for a stream whose window starts in compute phase w, the phase
  // before the output phase. lead = 2 * w - 2 - lag, and lead >>> 4 is the
  // word step from the read frame to the oldest word of the window, so the
  // word fetched lies back = -1 - step words behind the write pointer. A step
  // of -1 or more means that word is not written when it is read, and the
  // stream forwards from the staging register at fixed ages lag and lag + 1.
  function automatic lag_cfg_t decode_lag(input logic [LAG_W-1:0] lag, input int window_phase);
    logic signed [LAG_W+1:0] lead;
    logic signed [STEP_W-1:0] step;
    lag_cfg_t cfg;
    lead        = $signed((LAG_W + 2)'(2 * window_phase - 2)) - $signed({2'b00, lag});
    step        = lead[LAG_W+1:$clog2(WORD_SAMPLES)];
    cfg.forward = (step >= -$signed(STEP_W'(1)));
    cfg.back    = ~step[ADDR_W-1:0];
    cfg.start   = cfg.forward ? INDEX_W'(FORWARD_TOP) - lag[INDEX_W-1:0] : INDEX_W'(lead[3:0]);
    return cfg;
  endfunction

  // compute phase in which the window of stream s starts
  function automatic int window_phase(input int s);
    return (READ_PHASE0 + s + 2 > LAST_PHASE) ? READ_PHASE0 + s + 1 : READ_PHASE0 + s + 2;
  endfunction

  // ===========================================================================
  // Staging register
  // ===========================================================================
  // samples by age: 0 and 1 in the DAC input register, k + 2 in stage_r[k]
  dac_t  [STAGE_DEPTH-1:0] stage_r;
  dac_t  [STAGE_DEPTH+1:0] by_age;
  word_t                   wr_word;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      stage_r <= {stage_r[STAGE_DEPTH-3:0], i_x[0], i_x[1]};
    end
  end

  assign by_age = {stage_r, i_x[0], i_x[1]};

  // the 16 newest samples, complete in phase 0
  always_comb begin
    for (int q = 0; q < WORD_SAMPLES; q++) begin
      wr_word[q] = by_age[WORD_SAMPLES-1-q];
    end
  end

  // ===========================================================================
  // Lag sampling
  // ===========================================================================
  lag_cfg_t [STREAMS-1:0] cfg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < STREAMS; s++) begin
        cfg_r[s] <= decode_lag('0, window_phase(s));
      end
    end else if (i_en && i_phi == PHASE_W'(LAST_PHASE)) begin
      for (int s = 0; s < STREAMS; s++) begin
        cfg_r[s] <= decode_lag(i_stream_lag[s], window_phase(s));
      end
    end
  end

  // ===========================================================================
  // SRAM access
  // ===========================================================================
  logic                wr_req;
  logic  [STREAMS-1:0] rd_slot;
  logic  [STREAMS-1:0] rd_req;
  logic                rd_any;
  logic  [ ADDR_W-1:0] rd_back;
  logic                rd_valid;
  logic                rd_valid_r;
  logic  [ ADDR_W-1:0] wr_ptr_r;
  logic  [COUNT_W-1:0] wr_count_r;
  logic                ram_ce;
  logic  [ ADDR_W-1:0] ram_addr;
  logic  [ WORD_W-1:0] ram_rdata;
  word_t               rd_word;

  assign wr_req = i_en && (i_phi == WRITE_PHASE);

  // a forwarding stream skips its read
  always_comb begin
    rd_back = '0;
    for (int s = 0; s < STREAMS; s++) begin
      rd_slot[s] = (i_phi == PHASE_W'(READ_PHASE0 + s));
      rd_req[s]  = i_en && rd_slot[s] && !cfg_r[s].forward;
      rd_back    = rd_back | (rd_slot[s] ? cfg_r[s].back : '0);
    end
  end

  assign rd_any   = |rd_req;
  assign ram_ce   = wr_req || rd_any;
  assign ram_addr = wr_req ? wr_ptr_r : wr_ptr_r - rd_back;

  // The first word written after a reset may hold samples from before it, and
  // older words are left from before the reset. A word back words behind the
  // pointer is valid only when back is below the number of writes since the
  // reset, and an invalid word reads as zero history.
  assign rd_valid = (COUNT_W'(rd_back) < wr_count_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r   <= '0;
      wr_count_r <= '0;
      rd_valid_r <= 1'b0;
    end else if (i_en) begin
      rd_valid_r <= rd_valid;
      if (wr_req) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
        if (wr_count_r != COUNT_W'(WORDS)) begin
          wr_count_r <= wr_count_r + 1'b1;
        end
      end
    end
  end

  apd_ram_sp #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_ce   (ram_ce),
      .i_we   (wr_req),
      .i_addr (ram_addr),
      .i_wdata(wr_word),
      .o_rdata(ram_rdata)
  );

  assign rd_word = rd_valid_r ? word_t'(ram_rdata) : '0;

  // ===========================================================================
  // Streams
  // ===========================================================================
  // Every stream reads in phase READ_PHASE0 + s and shifts the word in at the
  // end of the next phase. Its window starts one phase after that, except for
  // the last stream: its word arrives in phase 7 and is taken from the SRAM
  // output in that phase, so that a lag change settles by the second boundary.
  for (genvar s = 0; s < STREAMS; s++) begin : g_stream
    // verilog_format: off
    localparam int                 WINDOW_PHASE  = window_phase(s);
    localparam bit                 BYPASS        = (WINDOW_PHASE == READ_PHASE0 + s + 1);
    localparam logic [PHASE_W-1:0] CAPTURE_PHASE = PHASE_W'(READ_PHASE0 + s + 1);
    // verilog_format: on

    // window_r: previous word in [15:0], newest word in [31:16]
    dac_t [  WINDOW-1:0] window_r;
    dac_t [  WINDOW-1:0] view;
    dac_t [  WINDOW-1:0] select;
    logic [ PHASE_W-1:0] elapsed;
    logic [ INDEX_W-1:0] index;
    dac_t [WINDOW/2-1:0] select_even;
    dac_t [WINDOW/2-1:0] select_odd;
    logic [ INDEX_W-2:0] pair;
    logic [ INDEX_W-2:0] pair_next;
    dac_t [         1:0] out_nxt;
    dac_t [         1:0] out_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_phi == CAPTURE_PHASE) begin
        window_r <= {rd_word, window_r[WINDOW-1:WORD_SAMPLES]};
      end
    end

    // window view, with the arriving word in the bypass phase
    always_comb begin
      view = window_r;
      if (BYPASS && i_phi == PHASE_W'(WINDOW_PHASE)) begin
        view[WORD_SAMPLES-1:0] = window_r[WINDOW-1:WORD_SAMPLES];
        view[WORD_SAMPLES]     = rd_word[0];
      end
    end

    // output pair of the next cycle, from the view or from the samples by age
    always_comb begin
      elapsed = i_phi - PHASE_W'(WINDOW_PHASE);
      index   = cfg_r[s].start + (cfg_r[s].forward ? '0 : {1'b0, elapsed, 1'b0});
      for (int n = 0; n < WINDOW; n++) begin
        if (cfg_r[s].forward && n < STAGE_DEPTH + 2) begin
          select[n] = by_age[STAGE_DEPTH+1-n];
        end else begin
          select[n] = view[n];
        end
      end
      for (int n = 0; n < WINDOW / 2; n++) begin
        select_even[n] = select[2*n];
        select_odd[n]  = select[2*n+1];
      end
      pair       = index[INDEX_W-1:1];
      pair_next  = pair + 1'b1;
      out_nxt[0] = index[0] ? select_odd[pair] : select_even[pair];
      out_nxt[1] = index[0] ? select_even[pair_next] : select_odd[pair];
    end

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        out_r <= out_nxt;
      end
    end

    assign o_stream[s] = out_r;
  end

  // ===========================================================================
  // Regressor chain
  // ===========================================================================
  // reset to the code of a zero sample, because the flush is shorter than the chain
  regq_t [CHAIN_LEN-1:0] chain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_r <= {CHAIN_LEN{REGQ_ZERO}};
    end else if (i_en) begin
      if (i_phi == REGR_LOAD_PHASE) begin
        chain_r[0] <= regq_code(32'(i_x[0]), REGR_SHIFT);
      end
      if (i_phi == REGR_SHIFT_PHASE) begin
        chain_r[CHAIN_LEN-1:1] <= chain_r[CHAIN_LEN-2:0];
      end
    end
  end

  assign o_regr = chain_r[CHAIN_LEN-1:REGR_OFFSET];

`ifndef SYNTHESIS
  // ===========================================================================
  // Assertions
  // ===========================================================================
  // shadow of the SRAM: write sequence number held at every address
  int unsigned             shadow_seq;
  int                      shadow_tag     [  WORDS];
  int unsigned             en_since_write;
  logic        [LAG_W-1:0] shadow_lag     [STREAMS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_seq     <= 0;
      en_since_write <= 0;
      for (int w = 0; w < WORDS; w++) begin
        shadow_tag[w] <= -1;
      end
      for (int s = 0; s < STREAMS; s++) begin
        shadow_lag[s] <= '0;
      end
    end else if (i_en) begin
      en_since_write <= wr_req ? 0 : en_since_write + 1;
      if (wr_req) begin
        shadow_tag[wr_ptr_r] <= int'(shadow_seq);
        shadow_seq           <= shadow_seq + 1;
      end
      if (i_phi == PHASE_W'(LAST_PHASE)) begin
        for (int s = 0; s < STREAMS; s++) begin
          shadow_lag[s] <= i_stream_lag[s];
        end
      end
    end
  end

  if (REGR_OFFSET != REGR_LEAD_BLOCKS) begin : g_bad_lead
    $error("apd_hist_store: the chain head does not lead output 0 by the error latency");
  end

  // one access per slot, only in enabled cycles
  a_one_access :
  assert property (@(posedge i_clk) $onehot0({wr_req, rd_req}));
  a_access_enabled :
  assert property (@(posedge i_clk) ram_ce |-> i_en);

  // exactly one write per frame
  a_write_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_en && i_phi == WRITE_PHASE) |-> wr_req);
  a_write_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wr_req && shadow_seq != 0) |-> (en_since_write == FRAME_CYCLES - 1));

  // a read never meets the write, nor the address of the word being staged
  a_read_not_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_any |-> (!wr_req && rd_back != '0));

  // o_regr moves only into LMS phase 0
  a_regr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_en && i_phi == REGR_SHIFT_PHASE) |=> $stable(
      o_regr
  ));

  // Forwarding against the shadow. At the read of stream s the newest sample
  // of the word fetched has age lag + base - 30 - 2 * (w - slot), with
  // base = (2 * w - 2 - lag) mod 16, and the newest written word ends at age
  // 2 * slot. The stream must forward exactly when that word is not written
  // yet, and otherwise read the address holding it, which is marked invalid
  // only when it predates the reset.
  for (genvar s = 0; s < STREAMS; s++) begin : g_stream_check
    localparam int SLOT = READ_PHASE0 + s;
    localparam int PHASE = window_phase(s);
    int base;
    int newest_age;
    int words_back;
    int want_seq;

    always_comb begin
      base       = (2 * PHASE - 2 - int'(shadow_lag[s])) & (WORD_SAMPLES - 1);
      newest_age = int'(shadow_lag[s]) + base - 30 - 2 * (PHASE - SLOT);
      words_back = (newest_age - 2 * SLOT) >>> $clog2(WORD_SAMPLES);
      want_seq   = int'(shadow_seq) - 1 - words_back;
    end

    a_forward_exact :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_en && rd_slot[s]) |-> (cfg_r[s].forward == (newest_age < 2 * SLOT)));
    a_word_aligned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_en && rd_slot[s]) |-> (((newest_age - 2 * SLOT) & (WORD_SAMPLES - 1)) == 0));
    a_read_word :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_req[s] |-> (shadow_tag[ram_addr] == want_seq || (want_seq < 1 && !rd_valid)));
    a_read_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_req[s] |-> (rd_valid == (want_seq >= 1)));
  end
`endif

endmodule
