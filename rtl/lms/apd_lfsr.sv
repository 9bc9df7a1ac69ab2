// =============================================================================
// apd_lfsr.sv : 32-bit Galois LFSR for the LMS dither
// =============================================================================

module apd_lfsr #(
    parameter logic [apd_pkg::LFSR_W-1:0] SEED = 32'h0000_ACE1
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_en,
    input  logic                       i_run,
    output logic [apd_pkg::LFSR_W-1:0] o_state
);
  import apd_pkg::*;

  logic [LFSR_W-1:0] state_nxt;
  logic [LFSR_W-1:0] state_r;

  // held at the seed through reset and flush
  always_comb begin
    state_nxt = state_r;
    if (!i_run) state_nxt = SEED;
    else if (i_en) state_nxt = lfsr_advance(state_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) state_r <= SEED;
    else state_r <= state_nxt;
  end

  assign o_state = state_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  if (SEED == '0) begin : g_bad_seed
    $error("apd_lfsr: the all-zero seed locks the register");
  end

  a_never_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != '0);

  a_hold_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_run && !i_en |=> $stable(state_r));
endmodule
