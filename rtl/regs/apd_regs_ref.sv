// =============================================================================
// apd_regs_ref.sv : Apus-DSP training reference registers
// =============================================================================

module apd_regs_ref
  import apd_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_soft_rst,
    // bus side, decoded by the register file
    input  logic                    i_write,
    input  logic [  APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_pstrb,
    output logic [            31:0] o_ctrl_word,
    // REF_CTRL
    output logic                    o_ref_enable,
    output logic [             3:0] o_ref_window,
    output logic [             7:0] o_ref_lock_level,
    output logic [             7:0] o_ref_loss_level,
    // STATUS.REF_LOSS
    input  logic [   NUM_PAIRS-1:0] i_ref_loss,
    input  logic [   NUM_PAIRS-1:0] i_loss_clear,
    output logic [   NUM_PAIRS-1:0] o_loss_status
);

  // ===========================================================================
  // Registers
  // ===========================================================================
  logic                 ref_enable_r;
  logic [          3:0] ref_window_r;
  logic [          7:0] ref_lock_level_r;
  logic [          7:0] ref_loss_level_r;
  logic [NUM_PAIRS-1:0] ref_loss_status_r;
  logic                 ref_enable_nxt;
  logic [          3:0] ref_window_nxt;
  logic [          7:0] ref_lock_level_nxt;
  logic [          7:0] ref_loss_level_nxt;
  logic [NUM_PAIRS-1:0] ref_loss_status_nxt;
  logic [         31:0] ref_ctrl_word;

  // ===========================================================================
  // Write data
  // ===========================================================================
  logic [31:0] byte_mask;

  always_comb begin
    for (int b = 0; b < APB_DATA_W / 8; b++) begin
      byte_mask[8*b+:8] = {8{i_pstrb[b]}};
    end
  end

  function automatic logic [31:0] merge(input logic [31:0] old_word, input logic [31:0] new_word,
                                        input logic [31:0] mask);
    return (old_word & ~mask) | (new_word & mask);
  endfunction

  // ===========================================================================
  // Training reference registers
  // ===========================================================================
  // The soft reset keeps REF_CTRL and clears REF_LOSS with the rest of STATUS.
  // A loss set in the cycle of a W1C clear stays set.
  // verilog_format: off
  localparam logic       REF_ENABLE_RESET = 1'b0;
  localparam logic [3:0] REF_WINDOW_RESET = 4'd8;
  localparam logic [7:0] REF_LOCK_RESET   = 8'd8;
  localparam logic [7:0] REF_LOSS_RESET   = 8'd64;
  // verilog_format: on

  assign ref_ctrl_word = {
    ref_loss_level_r, ref_lock_level_r, 4'd0, ref_window_r, 7'd0, ref_enable_r
  };

  always_comb begin
    // reserved REF_CTRL bits are dropped
    /* verilator lint_off UNUSEDSIGNAL */
    logic [31:0] word;
    /* verilator lint_on UNUSEDSIGNAL */
    word               = merge(ref_ctrl_word, i_pwdata, byte_mask);
    ref_enable_nxt     = ref_enable_r;
    ref_window_nxt     = ref_window_r;
    ref_lock_level_nxt = ref_lock_level_r;
    ref_loss_level_nxt = ref_loss_level_r;
    if (i_write) begin
      ref_enable_nxt     = word[0];
      ref_window_nxt     = word[11:8];
      ref_lock_level_nxt = word[23:16];
      ref_loss_level_nxt = word[31:24];
    end
    if (i_soft_rst) begin
      ref_loss_status_nxt = '0;
    end else begin
      ref_loss_status_nxt = (ref_loss_status_r & ~i_loss_clear) | i_ref_loss;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_enable_r      <= REF_ENABLE_RESET;
      ref_window_r      <= REF_WINDOW_RESET;
      ref_lock_level_r  <= REF_LOCK_RESET;
      ref_loss_level_r  <= REF_LOSS_RESET;
      ref_loss_status_r <= '0;
    end else begin
      ref_enable_r      <= ref_enable_nxt;
      ref_window_r      <= ref_window_nxt;
      ref_lock_level_r  <= ref_lock_level_nxt;
      ref_loss_level_r  <= ref_loss_level_nxt;
      ref_loss_status_r <= ref_loss_status_nxt;
    end
  end

  assign o_ref_enable     = ref_enable_r;
  assign o_ref_window     = ref_window_r;
  assign o_ref_lock_level = ref_lock_level_r;
  assign o_ref_loss_level = ref_loss_level_r;
  assign o_ctrl_word      = ref_ctrl_word;
  assign o_loss_status    = ref_loss_status_r;

endmodule
