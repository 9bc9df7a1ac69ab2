// =============================================================================
// apd_regs_timing.sv : Apus-DSP timing recovery registers
// =============================================================================

module apd_regs_timing
  import apd_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_soft_rst,
    // bus side, decoded by the register file
    input  logic        [  APB_ADDR_W-3:0] i_index,
    input  logic                           i_write,
    input  logic        [  APB_DATA_W-1:0] i_pwdata,
    input  logic        [APB_DATA_W/8-1:0] i_pstrb,
    output logic        [  APB_DATA_W-1:0] o_read_word,
    output logic                           o_mapped,
    output logic                           o_read_only,
    // configuration
    output logic                           o_enable,
    output logic                           o_freeze,
    output logic                           o_invert,
    output logic        [   NUM_PAIRS-1:0] o_pairs,
    output logic        [ TIM_SHIFT_W-1:0] o_kp,
    output logic        [ TIM_SHIFT_W-1:0] o_ki,
    output logic        [ TIM_DWELL_W-1:0] o_walk_train,
    output logic        [ TIM_DWELL_W-1:0] o_walk_data,
    output logic                           o_step_up,
    output logic                           o_step_down,
    input  logic                           i_step_taken,
    // state and status
    input  tim_state_t                     i_state,
    input  logic signed [  TIM_FRAC_W-1:0] i_fraction,
    input  logic                           i_range_event,
    input  logic                           i_phase_sat_event
);

  // ===========================================================================
  // Register map (word index = byte offset / 4)
  // ===========================================================================
  localparam int INDEX_W = APB_ADDR_W - 2;

  // verilog_format: off
  localparam logic [INDEX_W-1:0] IDX_TIM_CTRL   = INDEX_W'('h380 >> 2);
  localparam logic [INDEX_W-1:0] IDX_TIM_WALK   = INDEX_W'('h384 >> 2);
  localparam logic [INDEX_W-1:0] IDX_TIM_STEP   = INDEX_W'('h388 >> 2);
  localparam logic [INDEX_W-1:0] IDX_TIM_CODE   = INDEX_W'('h38C >> 2);
  localparam logic [INDEX_W-1:0] IDX_TIM_PHASE  = INDEX_W'('h390 >> 2);
  localparam logic [INDEX_W-1:0] IDX_TIM_SPLIT  = INDEX_W'('h394 >> 2);
  localparam logic [INDEX_W-1:0] IDX_TIM_INTEG  = INDEX_W'('h398 >> 2);
  localparam logic [INDEX_W-1:0] IDX_TIM_STATUS = INDEX_W'('h39C >> 2);
  localparam logic [INDEX_W-1:0] IDX_TIM_REF    = INDEX_W'('h3A0 >> 2);
  // verilog_format: on

  // ===========================================================================
  // Reset values
  // ===========================================================================
  // verilog_format: off
  localparam logic [NUM_PAIRS-1:0]   PAIRS_RESET      = '1;
  localparam logic [TIM_SHIFT_W-1:0] KP_RESET         = 5'd2;
  localparam logic [TIM_SHIFT_W-1:0] KI_RESET         = 5'd10;
  localparam logic [TIM_DWELL_W-1:0] WALK_TRAIN_RESET = 16'd1;
  localparam logic [TIM_DWELL_W-1:0] WALK_DATA_RESET  = 16'd16;
  // verilog_format: on

  // ===========================================================================
  // Registers
  // ===========================================================================
  logic                   enable_r;
  logic                   freeze_r;
  logic                   invert_r;
  logic [  NUM_PAIRS-1:0] pairs_r;
  logic [TIM_SHIFT_W-1:0] kp_r;
  logic [TIM_SHIFT_W-1:0] ki_r;
  logic [TIM_DWELL_W-1:0] walk_train_r;
  logic [TIM_DWELL_W-1:0] walk_data_r;
  logic                   step_up_r;
  logic                   step_down_r;
  logic                   range_r;
  logic                   phase_sat_r;

  logic                   enable_nxt;
  logic                   freeze_nxt;
  logic                   invert_nxt;
  logic [  NUM_PAIRS-1:0] pairs_nxt;
  logic [TIM_SHIFT_W-1:0] kp_nxt;
  logic [TIM_SHIFT_W-1:0] ki_nxt;
  logic [TIM_DWELL_W-1:0] walk_train_nxt;
  logic [TIM_DWELL_W-1:0] walk_data_nxt;
  logic                   step_up_nxt;
  logic                   step_down_nxt;
  logic                   range_nxt;
  logic                   phase_sat_nxt;

  // ===========================================================================
  // Register words as seen on the bus
  // ===========================================================================
  logic [           31:0] ctrl_word;
  logic [           31:0] walk_word;
  logic [           31:0] code_word;
  logic [           31:0] phase_word;
  logic [           31:0] split_word;
  logic [           31:0] ref_word;
  logic [  TIM_ROW_W-1:0] row_index;
  logic [  TIM_SUB_W-1:0] row_weight;

  assign row_index  = i_fraction[TIM_FRAC_W-1:TIM_SUB_W];
  assign row_weight = i_fraction[TIM_SUB_W-1:0];

  always_comb begin
    ctrl_word  = {11'd0, ki_r, 3'd0, kp_r, pairs_r, 1'b0, invert_r, freeze_r, enable_r};
    walk_word  = {walk_data_r, walk_train_r};
    code_word  = {16'd0, i_state.wrap_count, 1'b0, i_state.pi_code};
    phase_word = {i_state.ref_phase[TIM_REF_W-1:TIM_SUB_W], i_state.phase_count};
    split_word = {12'd0, row_weight, 1'b0, row_index, 4'd0, i_state.lag_origin};
    ref_word   = 32'(i_state.ref_phase);
  end

  // ===========================================================================
  // Address decode
  // ===========================================================================
  always_comb begin
    o_read_word = '0;
    o_mapped    = 1'b1;
    o_read_only = 1'b0;
    unique case (i_index)
      IDX_TIM_CTRL: o_read_word = ctrl_word;
      IDX_TIM_WALK: o_read_word = walk_word;
      IDX_TIM_STEP: o_read_word = {30'd0, step_down_r, step_up_r};
      IDX_TIM_STATUS: o_read_word = {30'd0, phase_sat_r, range_r};
      IDX_TIM_CODE: begin
        o_read_word = code_word;
        o_read_only = 1'b1;
      end
      IDX_TIM_PHASE: begin
        o_read_word = phase_word;
        o_read_only = 1'b1;
      end
      IDX_TIM_SPLIT: begin
        o_read_word = split_word;
        o_read_only = 1'b1;
      end
      IDX_TIM_INTEG: begin
        o_read_word = 32'(i_state.integrator);
        o_read_only = 1'b1;
      end
      IDX_TIM_REF: begin
        o_read_word = ref_word;
        o_read_only = 1'b1;
      end
      default: o_mapped = 1'b0;
    endcase
  end

  // ===========================================================================
  // Register writes
  // ===========================================================================
  logic [31:0] byte_mask;
  logic [31:0] word;
  logic [ 1:0] status_clear;

  always_comb begin
    for (int b = 0; b < APB_DATA_W / 8; b++) begin
      byte_mask[8*b+:8] = {8{i_pstrb[b]}};
    end
  end

  function automatic logic [31:0] merge(input logic [31:0] old_word, input logic [31:0] new_word,
                                        input logic [31:0] mask);
    return (old_word & ~mask) | (new_word & mask);
  endfunction

  assign status_clear = (i_write && i_index == IDX_TIM_STATUS) ? (i_pwdata[1:0] & byte_mask[1:0]) :
      2'b00;

  // a step request written in the clock that takes the old one stands
  always_comb begin
    enable_nxt     = enable_r;
    freeze_nxt     = freeze_r;
    invert_nxt     = invert_r;
    pairs_nxt      = pairs_r;
    kp_nxt         = kp_r;
    ki_nxt         = ki_r;
    walk_train_nxt = walk_train_r;
    walk_data_nxt  = walk_data_r;
    step_up_nxt    = step_up_r && !i_step_taken;
    step_down_nxt  = step_down_r && !i_step_taken;
    word           = '0;

    if (i_write) begin
      unique case (i_index)
        IDX_TIM_CTRL: begin
          word       = merge(ctrl_word, i_pwdata, byte_mask);
          enable_nxt = word[0];
          freeze_nxt = word[1];
          invert_nxt = word[2];
          pairs_nxt  = word[7:4];
          kp_nxt     = word[12:8];
          ki_nxt     = word[20:16];
        end
        IDX_TIM_WALK: begin
          word           = merge(walk_word, i_pwdata, byte_mask);
          walk_train_nxt = word[15:0];
          walk_data_nxt  = word[31:16];
        end
        IDX_TIM_STEP: begin
          if (i_pstrb[0]) begin
            step_up_nxt   = i_pwdata[0] && !i_pwdata[1];
            step_down_nxt = i_pwdata[1] && !i_pwdata[0];
          end
        end
        default: ;
      endcase
    end
  end

  // a hardware set wins over a W1C clear, and the soft reset holds both at zero
  always_comb begin
    if (i_soft_rst) begin
      range_nxt     = 1'b0;
      phase_sat_nxt = 1'b0;
    end else begin
      range_nxt     = (range_r && !status_clear[0]) || i_range_event;
      phase_sat_nxt = (phase_sat_r && !status_clear[1]) || i_phase_sat_event;
    end
  end

  // ===========================================================================
  // Register state
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r     <= 1'b0;
      freeze_r     <= 1'b0;
      invert_r     <= 1'b0;
      pairs_r      <= PAIRS_RESET;
      kp_r         <= KP_RESET;
      ki_r         <= KI_RESET;
      walk_train_r <= WALK_TRAIN_RESET;
      walk_data_r  <= WALK_DATA_RESET;
      step_up_r    <= 1'b0;
      step_down_r  <= 1'b0;
      range_r      <= 1'b0;
      phase_sat_r  <= 1'b0;
    end else begin
      enable_r     <= enable_nxt;
      freeze_r     <= freeze_nxt;
      invert_r     <= invert_nxt;
      pairs_r      <= pairs_nxt;
      kp_r         <= kp_nxt;
      ki_r         <= ki_nxt;
      walk_train_r <= walk_train_nxt;
      walk_data_r  <= walk_data_nxt;
      step_up_r    <= step_up_nxt;
      step_down_r  <= step_down_nxt;
      range_r      <= range_nxt;
      phase_sat_r  <= phase_sat_nxt;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_enable     = enable_r;
  assign o_freeze     = freeze_r;
  assign o_invert     = invert_r;
  assign o_pairs      = pairs_r;
  assign o_kp         = kp_r;
  assign o_ki         = ki_r;
  assign o_walk_train = walk_train_r;
  assign o_walk_data  = walk_data_r;
  assign o_step_up    = step_up_r;
  assign o_step_down  = step_down_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_step_one_direction :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(step_up_r && step_down_r));

  a_step_taken_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_step_taken |-> step_up_r || step_down_r);
`endif

endmodule
