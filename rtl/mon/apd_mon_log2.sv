// =============================================================================
// apd_mon_log2.sv : base-2 logarithm in 1/64 steps
// =============================================================================

module apd_mon_log2 #(
    parameter int IN_W  = 20,
    parameter int OUT_W = 11
) (
    input  logic [ IN_W-1:0] i_value,
    output logic [OUT_W-1:0] o_log
);

  localparam int FRAC_W = 4;
  localparam int STEP_W = 6;
  localparam int LEAD_W = OUT_W - STEP_W;

  // round(64 log2(1 + (2f + 1)/32)), the centre of each sixteenth of an octave
  // verilog_format: off
  localparam logic [STEP_W-1:0] FRAC_LOG[2**FRAC_W] = '{
      6'd3,  6'd8,  6'd13, 6'd18, 6'd23, 6'd27, 6'd31, 6'd35,
      6'd39, 6'd43, 6'd47, 6'd50, 6'd53, 6'd56, 6'd60, 6'd63
  };
  // verilog_format: on

  logic [     LEAD_W-1:0] lead;
  logic [IN_W+FRAC_W-1:0] widened;
  logic [     FRAC_W-1:0] frac;

  // leading one
  always_comb begin
    lead = '0;
    for (int b = 0; b < IN_W; b++) begin
      if (i_value[b]) lead = LEAD_W'(b);
    end
  end

  // four bits below the leading one, zeros below bit 0
  assign widened = {i_value, FRAC_W'(0)};
  assign frac    = widened[lead+:FRAC_W];

  assign o_log   = (i_value == '0) ? '0 : {lead, FRAC_LOG[frac]};

  // ===========================================================================
  // Assertions
  // ===========================================================================
  if (IN_W > 2 ** LEAD_W) begin : g_bad_width
    $error("OUT_W too small for IN_W");
  end

`ifndef SYNTHESIS
  always_comb begin
    if (i_value != '0) begin
      a_lead_is_one : assert (i_value[lead] && (i_value >> lead) == 1);
    end
  end
`endif

endmodule
