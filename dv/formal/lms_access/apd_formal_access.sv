// =============================================================================
// apd_formal_access.sv : formal harness of the coefficient access channel
// =============================================================================

module apd_formal_access
  import apd_pkg::*;
  import apd_formal_pkg::*;
#(
    parameter int ECHO_TAPS = 32,
    parameter int NEXT_TAPS = 16
) (
    input logic                                               i_clk,
    input logic                                               i_rst_n,
    input logic                                               i_en,
    input logic                                               i_run,
    input logic                                               i_acc_req,
    input coef_addr_t                                         i_acc_addr,
    input logic                                               i_acc_we,
    input lms_coef_t                                          i_acc_wdata,
    input lms_coef_t  [ 3:0][ECHO_TAPS/16-1:0][1:0]           i_echo_coef,
    input lms_coef_t  [11:0][NEXT_TAPS/16-1:0][1:0]           i_next_coef,
    input lms_coef_t  [ 3:0][             1:0][1:0]           i_ffe_coef,
    input lms_coef_t  [ 3:0][             1:0]                i_dfe_coef,
    input lms_coef_t  [ 3:0][             4:0][1:0][1:0]      i_win_coef,
    input logic       [ 3:0][             4:0][1:0][1:0]      i_win_slot,
    input logic       [ 3:0][             4:0][1:0][1:0][2:0] i_win_rd_index,
    input lms_coef_t  [ 3:0][             2:0][1:0]           i_fext_coef
);

  localparam int ECHO_BLOCKS = ECHO_TAPS / BLOCK_TAPS;
  localparam int NEXT_BLOCKS = NEXT_TAPS / BLOCK_TAPS;
  localparam int STROBES = 4 * ECHO_BLOCKS * 2 + 12 * NEXT_BLOCKS * 2 + 16 + 8 + 80 + 24;

  // bound of an access in enabled cycles after the accepting clock: the settle
  // clock, up to eight cycles to reach the slot, and the two cycles after it
  localparam int PROGRESS_BOUND = 11;

  // ===========================================================================
  // Device under test
  // ===========================================================================
  logic                                               acc_done;
  logic                                               acc_err;
  lms_coef_t                                          acc_rdata;
  logic      [        3:0][ECHO_BLOCKS-1:0][1:0]      echo_wr;
  logic      [       11:0][NEXT_BLOCKS-1:0][1:0]      next_wr;
  logic      [        3:0][            1:0][1:0]      ffe_wr;
  logic      [        3:0][            1:0]           dfe_wr;
  logic      [        3:0][            4:0][1:0][1:0] win_wr;
  logic      [        3:0][            2:0][1:0]      fext_wr;
  lms_coef_t                                          wdata;
  logic      [PHASE_W-1:0]                            canc_phase;
  logic      [PHASE_W-1:0]                            phi_r;

  // the engine's phases: canceller errors lag the frame phase by CANC_ERR_LAT
  assign canc_phase = phi_r - PHASE_W'(CANC_ERR_LAT);

  apd_lms_access u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_en           (i_en),
      .i_run          (i_run),
      .i_canc_rd_phase(canc_phase),
      .i_tent_rd_phase(phi_r),
      .i_acc_req      (i_acc_req),
      .i_acc_addr     (i_acc_addr),
      .i_acc_we       (i_acc_we),
      .i_acc_wdata    (i_acc_wdata),
      .o_acc_done     (acc_done),
      .o_acc_err      (acc_err),
      .o_acc_rdata    (acc_rdata),
      .i_echo_coef    (i_echo_coef),
      .i_next_coef    (i_next_coef),
      .i_ffe_coef     (i_ffe_coef),
      .i_dfe_coef     (i_dfe_coef),
      .i_win_coef     (i_win_coef),
      .i_win_slot     (i_win_slot),
      .i_win_rd_index (i_win_rd_index),
      .i_fext_coef    (i_fext_coef),
      .o_echo_wr      (echo_wr),
      .o_next_wr      (next_wr),
      .o_ffe_wr       (ffe_wr),
      .o_dfe_wr       (dfe_wr),
      .o_win_wr       (win_wr),
      .o_fext_wr      (fext_wr),
      .o_wdata        (wdata),
      .i_save_capture (1'b0),
      .i_save_group   ('0),
      .i_win_shadow   ('0),
      .o_save_valid   (),
      .o_save_word    ()
  );

  // ===========================================================================
  // Environment: reset, frame phase and the register file's request
  // ===========================================================================
  logic started_r = 1'b0;
  logic req_r;
  logic done_seen_r;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) phi_r <= '0;
    else if (i_en) phi_r <= phi_r + PHASE_W'(1);
  end

  always_ff @(posedge i_clk) begin
    req_r       <= i_acc_req && i_rst_n;
    done_seen_r <= i_acc_req && (acc_done || !i_run);
  end

  // The request is held with a stable address until it is answered or the
  // block stops, and it falls for one clock after, as the APB access ends.
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (!i_rst_n) assume (!i_run && !i_acc_req);
  end

  coef_addr_t addr_r;
  logic       we_r;
  lms_coef_t  wdata_in_r;

  always_ff @(posedge i_clk) begin
    addr_r     <= i_acc_addr;
    we_r       <= i_acc_we;
    wdata_in_r <= i_acc_wdata;
  end

  always_ff @(posedge i_clk) begin
    if (started_r && req_r && !done_seen_r) begin
      assume (i_acc_req);
      assume (i_acc_addr == addr_r && i_acc_we == we_r && i_acc_wdata == wdata_in_r);
    end
    if (started_r && done_seen_r) assume (!i_acc_req);
  end

  // ===========================================================================
  // Reference: address decode, slot and expected results
  // ===========================================================================
  localparam int EB_W = (ECHO_BLOCKS > 1) ? $clog2(ECHO_BLOCKS) : 1;
  localparam int NB_W = (NEXT_BLOCKS > 1) ? $clog2(NEXT_BLOCKS) : 1;

  // stored width of the addressed tap, from the graded width tables
  function automatic logic [4:0] stored_width(input coef_addr_t addr);
    unique case (addr.cls)
      CLASS_ECHO:   return 5'(echo_coef_w(int'(addr.tap[9:4])) + COEF_XFRAC);
      CLASS_NEXT:   return 5'(next_coef_w(int'(addr.tap[9:4])) + COEF_XFRAC);
      CLASS_FFE:    return 5'(FFE_COEF_W + COEF_XFRAC);
      CLASS_DFE:    return 5'(DFE_COEF_W + COEF_XFRAC);
      CLASS_WINDOW: return 5'(WIN_COEF_W + COEF_XFRAC);
      default:      return 5'(FEXT_COEF_W + COEF_XFRAC);
    endcase
  endfunction

  // a value fits width w when the bits from w - 1 up all equal the sign
  function automatic lms_coef_t saturate(input lms_coef_t value, input logic [4:0] width);
    lms_coef_t high;
    high = '0;
    for (int w = 14; w <= LMS_COEF_W; w++) begin
      if (int'(width) == w) begin
        high = '0;
        for (int b = w - 1; b < LMS_COEF_W; b++) high[b] = 1'b1;
      end
    end
    if ((value & high) == '0 || (value & high) == high) return value;
    if (value[LMS_COEF_W-1]) return high;
    return ~high;
  endfunction

  coef_addr_t               ref_addr_r;
  logic                     ref_we_r;
  lms_coef_t                ref_wdata_r;
  logic                     ref_busy_r;
  logic                     ref_err_r;
  logic       [        1:0] ref_age_r;
  logic                     ref_served_r;
  logic       [        1:0] ref_after_r;
  logic       [        3:0] ref_en_count_r;
  lms_coef_t                ref_rdata_r;
  logic                     ref_done;
  logic                     accept;
  logic                     slot_match;
  logic                     slot;
  logic       [PHASE_W-1:0] tap_phase;
  logic       [        1:0] pair;
  logic                     par;
  logic       [   EB_W-1:0] echo_block;
  logic       [   NB_W-1:0] next_block;
  logic                     short_block;
  logic       [        2:0] engine;
  logic       [        3:0] next_path;
  logic       [        1:0] path;

  assign accept = i_acc_req && !req_r && i_run && i_rst_n;

  always_comb begin
    pair        = ref_addr_r.pair;
    path        = ref_addr_r.path;
    par         = ref_addr_r.tap[0];
    tap_phase   = ref_addr_r.tap[3:1];
    echo_block  = ref_addr_r.tap[4+:EB_W];
    next_block  = ref_addr_r.tap[4+:NB_W];
    short_block = ref_addr_r.tap[4];
    engine      = ref_addr_r.tap[7:5];
    next_path   = {pair, 1'b0} + {2'b00, pair} + {2'b00, path};
    unique case (ref_addr_r.cls)
      CLASS_ECHO, CLASS_NEXT, CLASS_FEXT: slot_match = tap_phase == canc_phase;
      CLASS_FFE, CLASS_DFE:               slot_match = tap_phase == phi_r;
      default: begin
        slot_match = i_win_slot[pair][engine][short_block][par] &&
            i_win_rd_index[pair][engine][short_block][par] == tap_phase;
      end
    endcase
  end

  // E is the first enabled cycle at least two clocks after the request rose
  assign slot = ref_busy_r && !ref_served_r && ref_age_r == 2'd2 && i_en && slot_match;

  lms_coef_t read_now;
  logic      late_read;

  // window and FEXT lanes give their value in E, the others in E + 1
  assign late_read = !(ref_addr_r.cls inside {CLASS_WINDOW, CLASS_FEXT});

  always_comb begin
    unique case (ref_addr_r.cls)
      CLASS_ECHO:   read_now = i_echo_coef[pair][echo_block][par];
      CLASS_NEXT:   read_now = i_next_coef[next_path][next_block][par];
      CLASS_FFE:    read_now = i_ffe_coef[pair][short_block][par];
      CLASS_DFE:    read_now = i_dfe_coef[pair][par];
      CLASS_WINDOW: read_now = i_win_coef[pair][engine][short_block][par];
      default:      read_now = i_fext_coef[pair][path][par];
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_busy_r     <= 1'b0;
      ref_err_r      <= 1'b0;
      ref_served_r   <= 1'b0;
      ref_age_r      <= '0;
      ref_after_r    <= '0;
      ref_en_count_r <= '0;
    end else if (accept) begin
      ref_addr_r     <= i_acc_addr;
      ref_we_r       <= i_acc_we;
      ref_wdata_r    <= saturate(i_acc_wdata, stored_width(i_acc_addr));
      ref_busy_r     <= coef_addr_legal(i_acc_addr, ECHO_TAPS, NEXT_TAPS);
      ref_err_r      <= !coef_addr_legal(i_acc_addr, ECHO_TAPS, NEXT_TAPS);
      ref_served_r   <= 1'b0;
      ref_age_r      <= 2'd1;
      ref_after_r    <= '0;
      ref_en_count_r <= '0;
    end else begin
      ref_err_r <= 1'b0;
      if (!i_run || ref_done) ref_busy_r <= 1'b0;
      if (ref_age_r == 2'd1) ref_age_r <= 2'd2;
      if (i_en && ref_en_count_r != '1) ref_en_count_r <= ref_en_count_r + 4'd1;
      if (slot) begin
        ref_served_r <= 1'b1;
        if (!late_read) ref_rdata_r <= read_now;
      end
      if (ref_served_r && i_en && ref_after_r != 2'd3) begin
        ref_after_r <= ref_after_r + 2'd1;
        if (ref_after_r == 2'd0 && late_read) ref_rdata_r <= read_now;
      end
    end
  end

  // done follows the second enabled cycle after E
  assign ref_done = ref_busy_r && ref_after_r == 2'd2;

  logic [          STROBES-1:0] strobes;
  logic [$clog2(STROBES+1)-1:0] strobe_count;
  logic                         strobe_addressed;

  always_comb begin
    strobes      = {echo_wr, next_wr, ffe_wr, dfe_wr, win_wr, fext_wr};
    strobe_count = '0;
    for (int i = 0; i < STROBES; i++) strobe_count += $bits(strobe_count)'(strobes[i]);
    unique case (ref_addr_r.cls)
      CLASS_ECHO:   strobe_addressed = echo_wr[pair][echo_block][par];
      CLASS_NEXT:   strobe_addressed = next_wr[next_path][next_block][par];
      CLASS_FFE:    strobe_addressed = ffe_wr[pair][short_block][par];
      CLASS_DFE:    strobe_addressed = dfe_wr[pair][par];
      CLASS_WINDOW: strobe_addressed = win_wr[pair][engine][short_block][par];
      default:      strobe_addressed = fext_wr[pair][path][par];
    endcase
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (started_r && i_rst_n) begin
`ifdef PROP_PROGRESS
      // answered exactly once, in the clock after the second cycle after E
      assert (acc_done == (ref_done || ref_err_r));
      assert (acc_err == ref_err_r);
      // progress within the bound, window lanes excepted
      assert (!(ref_busy_r && ref_addr_r.cls != CLASS_WINDOW &&
                ref_en_count_r > 4'(PROGRESS_BOUND)));
`endif
`ifdef PROP_WRITE
      // one strobe, on the addressed lane, in E + 1 of a write only
      if (i_en && i_run) begin
        assert (strobe_count == ((ref_busy_r && ref_we_r && ref_served_r &&
                                  ref_after_r == 2'd0) ? 1 : 0));
        if (strobe_count != 0) begin
          assert (strobe_addressed);
          assert (wdata == ref_wdata_r);
        end
      end
`endif
`ifdef PROP_READ
      // a read returns the addressed lane's value read in E
      if (acc_done && !acc_err && !ref_we_r) assert (acc_rdata == ref_rdata_r);
`endif
    end
  end
endmodule
