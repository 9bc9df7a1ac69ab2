// =============================================================================
// apd_sequencer.sv : Apus-DSP training state sequencer
// =============================================================================

module apd_sequencer
  import apd_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_en,
    input  logic                           i_run,
    input  logic                           i_frame_end,
    input  logic         [     31:0]       i_symbol_count,
    input  logic         [ST_DATA:0][15:0] i_dwell,
    input  logic         [     15:0]       i_agc_dwell,
    input  logic                           i_cmd_go,
    input  logic         [      2:0]       i_cmd_target,
    input  logic                           i_sched_armed,
    input  logic         [      2:0]       i_sched_target,
    input  logic         [     31:0]       i_sched_symbol,
    output train_state_e                   o_state,
    output logic                           o_agc_active,
    output logic                           o_cmd_taken,
    output logic                           o_sched_taken,
    output logic                           o_cmd_err
);

  localparam int FRAMES_W = 16;
  localparam logic [FRAMES_W-1:0] FRAMES_MAX = '1;

  train_state_e                state_r;
  train_state_e                state_nxt;
  logic         [FRAMES_W-1:0] frames_r;
  logic         [FRAMES_W-1:0] frames_nxt;
  logic                        boundary;
  logic                        sched_due;
  logic         [FRAMES_W-1:0] dwell_cur;
  logic                        dwell_expired;
  logic                        jump;
  logic         [         2:0] jump_target;
  logic                        jump_legal;
  logic                        advance;

  // ===========================================================================
  // Requests at the frame boundary
  // ===========================================================================
  assign boundary = i_frame_end & i_run;
  assign sched_due = i_sched_armed & (i_symbol_count >= i_sched_symbol);

  // the dwell table has one entry per state 0 to 5
  assign dwell_cur = i_dwell[state_r];
  assign dwell_expired = (dwell_cur != '0) &&
                         ({1'b0, frames_r} + (FRAMES_W + 1)'(1) >= {1'b0, dwell_cur}) &&
                         (state_r != ST_DATA);

  // command over schedule over dwell
  assign o_cmd_taken = boundary & i_cmd_go;
  assign o_sched_taken = boundary & ~i_cmd_go & sched_due;
  assign jump = o_cmd_taken | o_sched_taken;
  assign jump_target = i_cmd_go ? i_cmd_target : i_sched_target;
  assign jump_legal = (jump_target <= 3'(ST_DATA));
  assign o_cmd_err = jump & ~jump_legal;
  assign advance = boundary & ~jump & dwell_expired;

  // ===========================================================================
  // State and frame counter
  // ===========================================================================
  // a legal jump re-enters its state even when it is the current one, so the
  // dwell and AGC windows restart
  always_comb begin
    state_nxt  = state_r;
    frames_nxt = frames_r;
    if (!i_run) begin
      state_nxt  = ST_SILENT;
      frames_nxt = '0;
    end else if (jump && jump_legal) begin
      state_nxt  = train_state_e'(jump_target);
      frames_nxt = '0;
    end else if (advance) begin
      state_nxt  = train_state_e'(state_r + 3'd1);
      frames_nxt = '0;
    end else if (boundary && (frames_r != FRAMES_MAX)) begin
      frames_nxt = frames_r + FRAMES_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= ST_SILENT;
      frames_r <= '0;
    end else begin
      state_r  <= state_nxt;
      frames_r <= frames_nxt;
    end
  end

  assign o_state      = state_r;
  assign o_agc_active = (state_r == ST_EQUALIZER) && (frames_r < i_agc_dwell);

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // the reset comes from a register of the cadence, so the checks wait until it
  // has been seen once rather than trusting the power-up value
  logic checks_on;
  initial checks_on = 1'b0;
  always @(posedge i_clk) if (!i_rst_n) checks_on <= 1'b1;

  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) state_r <= ST_DATA);

  a_boundary_en :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) i_frame_end |-> i_en);

  a_change_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_run && !i_frame_end |=> $stable(
      state_r
  ));

  a_silent_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) !i_run |=> state_r == ST_SILENT);

  a_take_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) !(o_cmd_taken && o_sched_taken));
`endif

endmodule
