// =============================================================================
// apd_regs_train.sv : Apus-DSP readiness and canceller gate registers
// =============================================================================

module apd_regs_train
  import apd_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_soft_rst,
    // bus side, decoded by the register file
    input  logic [  APB_ADDR_W-3:0] i_index,
    input  logic                    i_write,
    input  logic [  APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_DATA_W/8-1:0] i_pstrb,
    output logic [  APB_DATA_W-1:0] o_read_word,
    output logic                    o_mapped,
    output logic                    o_read_only,
    // readiness
    output logic                    o_ready_enable,
    output logic [            15:0] o_ready_frames,
    output logic [            19:0] o_ready_mse,
    output logic [            15:0] o_ready_limit,
    // canceller gate
    output logic [             3:0] o_gate_shift,
    output logic [            19:0] o_gate_mse,
    // STATUS.READY_TIMEOUT
    input  logic                    i_timeout_event,
    input  logic                    i_timeout_clear,
    output logic                    o_timeout_status
);

  // ===========================================================================
  // Register map (word index = byte offset / 4)
  // ===========================================================================
  localparam int INDEX_W = APB_ADDR_W - 2;

  // verilog_format: off
  localparam logic [INDEX_W-1:0] IDX_READY_CTRL  = INDEX_W'('h0D4 >> 2);
  localparam logic [INDEX_W-1:0] IDX_READY_MSE   = INDEX_W'('h0D8 >> 2);
  localparam logic [INDEX_W-1:0] IDX_READY_LIMIT = INDEX_W'('h0DC >> 2);
  localparam logic [INDEX_W-1:0] IDX_GATE_CTRL   = INDEX_W'('h0E0 >> 2);
  localparam logic [INDEX_W-1:0] IDX_GATE_MSE    = INDEX_W'('h0E4 >> 2);
  // verilog_format: on

  // ===========================================================================
  // Reset values
  // ===========================================================================
  // verilog_format: off
  localparam logic        READY_ENABLE_RESET = 1'b0;
  localparam logic [15:0] READY_FRAMES_RESET = 16'd64;
  localparam logic [19:0] READY_MSE_RESET    = 20'd16384;
  localparam logic [15:0] READY_LIMIT_RESET  = 16'd0;
  localparam logic [3:0]  GATE_SHIFT_RESET   = 4'd0;
  localparam logic [19:0] GATE_MSE_RESET     = 20'hFFFFF;
  // verilog_format: on

  // ===========================================================================
  // Registers
  // ===========================================================================
  logic        ready_enable_r;
  logic [15:0] ready_frames_r;
  logic [19:0] ready_mse_r;
  logic [15:0] ready_limit_r;
  logic [ 3:0] gate_shift_r;
  logic [19:0] gate_mse_r;
  logic        timeout_status_r;

  logic        ready_enable_nxt;
  logic [15:0] ready_frames_nxt;
  logic [19:0] ready_mse_nxt;
  logic [15:0] ready_limit_nxt;
  logic [ 3:0] gate_shift_nxt;
  logic [19:0] gate_mse_nxt;
  logic        timeout_status_nxt;

  logic [31:0] ready_ctrl_word;

  assign ready_ctrl_word = {ready_frames_r, 15'd0, ready_enable_r};

  // ===========================================================================
  // Address decode
  // ===========================================================================
  always_comb begin
    o_read_word = '0;
    o_mapped    = 1'b1;
    o_read_only = 1'b0;
    unique case (i_index)
      IDX_READY_CTRL:  o_read_word = ready_ctrl_word;
      IDX_READY_MSE:   o_read_word = 32'(ready_mse_r);
      IDX_READY_LIMIT: o_read_word = 32'(ready_limit_r);
      IDX_GATE_CTRL:   o_read_word = 32'(gate_shift_r);
      IDX_GATE_MSE:    o_read_word = 32'(gate_mse_r);
      default:         o_mapped = 1'b0;
    endcase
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

  always_comb begin
    ready_enable_nxt = ready_enable_r;
    ready_frames_nxt = ready_frames_r;
    ready_mse_nxt    = ready_mse_r;
    ready_limit_nxt  = ready_limit_r;
    gate_shift_nxt   = gate_shift_r;
    gate_mse_nxt     = gate_mse_r;
    word             = '0;

    if (i_write) begin
      unique case (i_index)
        IDX_READY_CTRL: begin
          word             = merge(ready_ctrl_word, i_pwdata, byte_mask);
          ready_enable_nxt = word[0];
          ready_frames_nxt = word[31:16];
        end
        IDX_READY_MSE: begin
          word          = merge(32'(ready_mse_r), i_pwdata, byte_mask);
          ready_mse_nxt = word[19:0];
        end
        IDX_READY_LIMIT: begin
          word            = merge(32'(ready_limit_r), i_pwdata, byte_mask);
          ready_limit_nxt = word[15:0];
        end
        IDX_GATE_CTRL: begin
          word           = merge(32'(gate_shift_r), i_pwdata, byte_mask);
          gate_shift_nxt = word[3:0];
        end
        IDX_GATE_MSE: begin
          word         = merge(32'(gate_mse_r), i_pwdata, byte_mask);
          gate_mse_nxt = word[19:0];
        end
        default: ;
      endcase
    end
  end

  // a set wins over a W1C clear in the same cycle, and the soft reset clears
  // the bit and holds it at zero
  assign timeout_status_nxt = !i_soft_rst && ((timeout_status_r && !i_timeout_clear) ||
                                              i_timeout_event);

  // ===========================================================================
  // Register state
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_enable_r   <= READY_ENABLE_RESET;
      ready_frames_r   <= READY_FRAMES_RESET;
      ready_mse_r      <= READY_MSE_RESET;
      ready_limit_r    <= READY_LIMIT_RESET;
      gate_shift_r     <= GATE_SHIFT_RESET;
      gate_mse_r       <= GATE_MSE_RESET;
      timeout_status_r <= 1'b0;
    end else begin
      ready_enable_r   <= ready_enable_nxt;
      ready_frames_r   <= ready_frames_nxt;
      ready_mse_r      <= ready_mse_nxt;
      ready_limit_r    <= ready_limit_nxt;
      gate_shift_r     <= gate_shift_nxt;
      gate_mse_r       <= gate_mse_nxt;
      timeout_status_r <= timeout_status_nxt;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_ready_enable   = ready_enable_r;
  assign o_ready_frames   = ready_frames_r;
  assign o_ready_mse      = ready_mse_r;
  assign o_ready_limit    = ready_limit_r;
  assign o_gate_shift     = gate_shift_r;
  assign o_gate_mse       = gate_mse_r;
  assign o_timeout_status = timeout_status_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_timeout_set_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_timeout_event && !i_soft_rst |=> o_timeout_status);

  a_timeout_soft_rst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_soft_rst |=> !o_timeout_status);

  // the bit is sticky: it stays set until a W1C clear or the soft reset, and
  // only the timeout event sets it
  a_timeout_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_timeout_status && !i_timeout_clear && !i_soft_rst |=> o_timeout_status);

  a_timeout_set_by_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_timeout_status && !i_timeout_event |=> !o_timeout_status);
`endif

endmodule
