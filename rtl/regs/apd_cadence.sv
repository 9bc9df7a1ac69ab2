// =============================================================================
// apd_cadence.sv : Apus-DSP symbol enable, frame phase and flush
// =============================================================================

module apd_cadence
  import apd_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_soft_rst,
    input  logic         [        1:0] i_mode_req,
    input  train_state_e               i_state,
    input  logic                       i_retrain_start,
    input  logic         [        1:0] i_retrain_mode,
    output logic                       o_en,
    output logic         [PHASE_W-1:0] o_phi,
    output logic                       o_frame_end,
    output logic                       o_dp_rst_n,
    output logic                       o_flush,
    output logic                       o_run,
    output logic         [        1:0] o_mode_active,
    output logic         [       31:0] o_symbol_count
);

  localparam int TICK_W = 2;
  localparam int FLUSH_CNT_W = $clog2(FLUSH_CYCLES);
  localparam logic [FLUSH_CNT_W-1:0] FLUSH_LAST = FLUSH_CNT_W'(FLUSH_CYCLES - 1);

  logic [            1:0] mode_r;
  logic [            1:0] mode_nxt;
  logic [     TICK_W-1:0] tick_r;
  logic [     TICK_W-1:0] tick_nxt;
  logic [     TICK_W-1:0] tick_mask;
  logic                   en_r;
  logic                   en_nxt;
  logic [    PHASE_W-1:0] phi_r;
  logic [    PHASE_W-1:0] phi_nxt;
  logic                   frame_end_r;
  logic                   frame_end_nxt;
  logic                   dp_rst_n_r;
  logic                   dp_rst_n_nxt;
  logic [FLUSH_CNT_W-1:0] flush_cnt_r;
  logic [FLUSH_CNT_W-1:0] flush_cnt_nxt;
  logic                   flush_last;
  logic                   flush_r;
  logic                   flush_nxt;
  logic                   run_r;
  logic                   run_nxt;
  logic [           31:0] symbol_count_r;
  logic [           31:0] symbol_count_nxt;

  // ===========================================================================
  // Mode and strobe divider
  // ===========================================================================
  // MODE 3 is taken as 2.5G, and a retrain switches to its own mode from any state
  always_comb begin
    mode_nxt = mode_r;
    if (frame_end_r && i_retrain_start) begin
      mode_nxt = (i_retrain_mode == 2'd3) ? MODE_2G5 : i_retrain_mode;
    end else if (frame_end_r && (i_state == ST_SILENT)) begin
      mode_nxt = (i_mode_req == 2'd3) ? MODE_2G5 : i_mode_req;
    end
  end

  always_comb begin
    unique case (mode_nxt)
      MODE_10G: tick_mask = 2'b00;
      MODE_5G:  tick_mask = 2'b01;
      default:  tick_mask = 2'b11;
    endcase
  end

  // a mode change lands on an enabled cycle (tick 0), so the new spacing
  // starts from the frame boundary
  assign tick_nxt = (tick_r + TICK_W'(1)) & tick_mask;
  assign en_nxt = (tick_nxt == '0);

  // ===========================================================================
  // Datapath reset and flush
  // ===========================================================================
  assign dp_rst_n_nxt = i_rst_n & ~i_soft_rst;

  always_comb begin
    flush_cnt_nxt = flush_cnt_r;
    if (!dp_rst_n_r) begin
      flush_cnt_nxt = '0;
    end else if (en_r && flush_r) begin
      flush_cnt_nxt = flush_cnt_r + FLUSH_CNT_W'(1);
    end
  end

  assign flush_last = en_r & flush_r & (flush_cnt_r == FLUSH_LAST);
  assign flush_nxt  = dp_rst_n_nxt & (~dp_rst_n_r | (flush_r & ~flush_last));
  assign run_nxt    = dp_rst_n_nxt & dp_rst_n_r & (run_r | flush_last);

  // ===========================================================================
  // Frame phase and symbol counter
  // ===========================================================================
  always_comb begin
    phi_nxt = phi_r;
    if (!dp_rst_n_r) begin
      phi_nxt = '0;
    end else if (en_r) begin
      phi_nxt = phi_r + PHASE_W'(1);
    end
  end

  assign frame_end_nxt = en_nxt & (phi_nxt == '1);

  always_comb begin
    symbol_count_nxt = symbol_count_r;
    if (!dp_rst_n_nxt) begin
      symbol_count_nxt = '0;
    end else if (en_r && run_r) begin
      symbol_count_nxt = symbol_count_r + 32'(LANES);
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r         <= MODE_10G;
      tick_r         <= '0;
      en_r           <= 1'b0;
      phi_r          <= '0;
      frame_end_r    <= 1'b0;
      dp_rst_n_r     <= 1'b0;
      flush_cnt_r    <= '0;
      flush_r        <= 1'b0;
      run_r          <= 1'b0;
      symbol_count_r <= '0;
    end else begin
      mode_r         <= mode_nxt;
      tick_r         <= tick_nxt;
      en_r           <= en_nxt;
      phi_r          <= phi_nxt;
      frame_end_r    <= frame_end_nxt;
      dp_rst_n_r     <= dp_rst_n_nxt;
      flush_cnt_r    <= flush_cnt_nxt;
      flush_r        <= flush_nxt;
      run_r          <= run_nxt;
      symbol_count_r <= symbol_count_nxt;
    end
  end

  assign o_en           = en_r;
  assign o_phi          = phi_r;
  assign o_frame_end    = frame_end_r;
  assign o_dp_rst_n     = dp_rst_n_r;
  assign o_flush        = flush_r;
  assign o_run          = run_r;
  assign o_mode_active  = mode_r;
  assign o_symbol_count = symbol_count_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_frame_end_en :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_frame_end |-> o_en && (o_phi == '1));

  a_flush_run_excl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_flush && o_run));

  a_run_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_flush || o_run) |-> o_dp_rst_n);

  a_mode_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mode_active != 2'd3);

  a_phi_steps_on_en :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dp_rst_n && !o_en |=> !o_dp_rst_n || $stable(
      o_phi
  ));

  a_count_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_run |-> o_symbol_count == '0);

  a_run_phase_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(o_run) |-> o_phi == '0);

  a_mode_change_silent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_frame_end && (i_state == ST_SILENT || i_retrain_start)) |=> $stable(
      o_mode_active
  ));
`endif

endmodule
