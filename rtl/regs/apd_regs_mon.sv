// =============================================================================
// apd_regs_mon.sv : Apus-DSP link monitor registers
// =============================================================================

module apd_regs_mon
  import apd_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    // bus side, decoded by the register file
    input  logic [  APB_ADDR_W-3:0]               i_index,
    input  logic                                  i_write,
    input  logic [  APB_DATA_W-1:0]               i_pwdata,
    input  logic [APB_DATA_W/8-1:0]               i_pstrb,
    output logic [  APB_DATA_W-1:0]               o_read_word,
    output logic                                  o_mapped,
    output logic                                  o_read_only,
    // configuration
    output logic [             4:0]               o_mse_w,
    output logic                                  o_auto,
    output logic                                  o_detect,
    output logic                                  o_detect_restart,
    output logic [             3:0]               o_det_w,
    output logic [            15:0]               o_det_start,
    output logic [            19:0]               o_ref,
    // results
    input  logic [   NUM_PAIRS-1:0][        19:0] i_mse,
    input  logic [   NUM_PAIRS-1:0][        11:0] i_margin,
    input  logic                                  i_done,
    input  logic                                  i_skew_err,
    input  logic                                  i_lane_err,
    input  logic                                  i_applied,
    input  logic                                  i_busy,
    input  logic [   NUM_PAIRS-1:0][         1:0] i_lanes,
    input  logic [   NUM_PAIRS-1:0][DESKEW_W-1:0] i_skew
);

  // ===========================================================================
  // Register map (word index = byte offset / 4)
  // ===========================================================================
  localparam int INDEX_W = APB_ADDR_W - 2;

  // verilog_format: off
  localparam logic [INDEX_W-1:0] IDX_MON_CTRL   = INDEX_W'('h220 >> 2);
  localparam logic [INDEX_W-1:0] IDX_MON_REF    = INDEX_W'('h224 >> 2);
  localparam logic [INDEX_W-1:0] IDX_MON_STATUS = INDEX_W'('h228 >> 2);
  localparam logic [INDEX_W-1:0] IDX_MON_LANES  = INDEX_W'('h22C >> 2);
  localparam logic [INDEX_W-1:0] IDX_MON_SKEW   = INDEX_W'('h230 >> 2);
  localparam logic [INDEX_W-1:0] IDX_PAIR_BASE  = INDEX_W'('h340 >> 2);
  // verilog_format: on

  // ===========================================================================
  // Reset values
  // ===========================================================================
  // verilog_format: off
  localparam logic [4:0]  MSE_W_RESET     = 5'd10;
  localparam logic        AUTO_RESET      = 1'b0;
  localparam logic        DETECT_RESET    = 1'b1;
  localparam logic [3:0]  DET_W_RESET     = 4'd10;
  localparam logic [15:0] DET_START_RESET = 16'd64;
  localparam logic [19:0] REF_RESET       = 20'd11115;
  // verilog_format: on

  localparam int DETECT_BIT = 9;

  // ===========================================================================
  // Registers
  // ===========================================================================
  logic [ 4:0] mse_w_r;
  logic        auto_r;
  logic        detect_r;
  logic [ 3:0] det_w_r;
  logic [15:0] det_start_r;
  logic [19:0] ref_r;
  logic        restart_r;

  logic [ 4:0] mse_w_nxt;
  logic        auto_nxt;
  logic        detect_nxt;
  logic [ 3:0] det_w_nxt;
  logic [15:0] det_start_nxt;
  logic [19:0] ref_nxt;
  logic        restart_nxt;

  // ===========================================================================
  // Register words as seen on the bus
  // ===========================================================================
  logic [31:0] ctrl_word;
  logic [31:0] status_word;
  logic [31:0] lanes_word;
  logic [31:0] skew_word;

  always_comb begin
    ctrl_word   = {det_start_r, det_w_r, 2'd0, detect_r, auto_r, 3'd0, mse_w_r};
    status_word = {27'd0, i_busy, i_applied, i_lane_err, i_skew_err, i_done};
    lanes_word  = {24'd0, i_lanes[3], i_lanes[2], i_lanes[1], i_lanes[0]};
    for (int p = 0; p < NUM_PAIRS; p++) begin
      skew_word[8*p+:8] = {3'd0, i_skew[p]};
    end
  end

  // ===========================================================================
  // Address decode
  // ===========================================================================
  logic [INDEX_W-1:0] pair_index;
  logic               in_pairs;
  logic [        1:0] pair;

  assign pair_index = i_index - IDX_PAIR_BASE;
  assign in_pairs   = pair_index < INDEX_W'(2 * NUM_PAIRS);
  assign pair       = pair_index[2:1];

  // MSEp at 0x340 + 8p, MARGINp at 0x344 + 8p
  always_comb begin
    o_read_word = '0;
    o_mapped    = 1'b1;
    o_read_only = 1'b1;
    if (in_pairs) begin
      if (pair_index[0]) begin
        o_read_word = 32'(signed'(i_margin[pair]));
      end else begin
        o_read_word = 32'(i_mse[pair]);
      end
    end else begin
      unique case (i_index)
        IDX_MON_CTRL: begin
          o_read_word = ctrl_word;
          o_read_only = 1'b0;
        end
        IDX_MON_REF: begin
          o_read_word = 32'(ref_r);
          o_read_only = 1'b0;
        end
        IDX_MON_STATUS: o_read_word = status_word;
        IDX_MON_LANES:  o_read_word = lanes_word;
        IDX_MON_SKEW:   o_read_word = skew_word;
        default: begin
          o_mapped    = 1'b0;
          o_read_only = 1'b0;
        end
      endcase
    end
  end

  // ===========================================================================
  // Register writes
  // ===========================================================================
  logic [31:0] byte_mask;
  logic [31:0] word;

  always_comb begin
    for (int b = 0; b < APB_DATA_W / 8; b++) begin
      byte_mask[8*b+:8] = {8{i_pstrb[b]}};
    end
  end

  function automatic logic [31:0] merge(input logic [31:0] old_word, input logic [31:0] new_word,
                                        input logic [31:0] mask);
    return (old_word & ~mask) | (new_word & mask);
  endfunction

  // a write that strobes byte 1 with DETECT set restarts the detection
  always_comb begin
    mse_w_nxt     = mse_w_r;
    auto_nxt      = auto_r;
    detect_nxt    = detect_r;
    det_w_nxt     = det_w_r;
    det_start_nxt = det_start_r;
    ref_nxt       = ref_r;
    restart_nxt   = 1'b0;
    word          = '0;

    if (i_write && !in_pairs) begin
      unique case (i_index)
        IDX_MON_CTRL: begin
          word          = merge(ctrl_word, i_pwdata, byte_mask);
          mse_w_nxt     = word[4:0];
          auto_nxt      = word[8];
          detect_nxt    = word[DETECT_BIT];
          det_w_nxt     = word[15:12];
          det_start_nxt = word[31:16];
          restart_nxt   = i_pstrb[1] && i_pwdata[DETECT_BIT];
        end
        IDX_MON_REF: begin
          word    = merge(32'(ref_r), i_pwdata, byte_mask);
          ref_nxt = word[19:0];
        end
        default: ;
      endcase
    end
  end

  // ===========================================================================
  // Register state
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mse_w_r     <= MSE_W_RESET;
      auto_r      <= AUTO_RESET;
      detect_r    <= DETECT_RESET;
      det_w_r     <= DET_W_RESET;
      det_start_r <= DET_START_RESET;
      ref_r       <= REF_RESET;
      restart_r   <= 1'b0;
    end else begin
      mse_w_r     <= mse_w_nxt;
      auto_r      <= auto_nxt;
      detect_r    <= detect_nxt;
      det_w_r     <= det_w_nxt;
      det_start_r <= det_start_nxt;
      ref_r       <= ref_nxt;
      restart_r   <= restart_nxt;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_mse_w          = mse_w_r;
  assign o_auto           = auto_r;
  assign o_detect         = detect_r;
  assign o_detect_restart = restart_r;
  assign o_det_w          = det_w_r;
  assign o_det_start      = det_start_r;
  assign o_ref            = ref_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_restart_one_clock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_detect_restart |=> !o_detect_restart);

  a_restart_with_detect :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_detect_restart |-> o_detect);
`endif

endmodule
