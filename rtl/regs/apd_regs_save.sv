// =============================================================================
// apd_regs_save.sv : Apus-DSP save store and retrain registers
// =============================================================================

module apd_regs_save
  import apd_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // bus side, decoded by the register file
    input  logic [    APB_ADDR_W-3:0] i_index,
    input  logic                      i_write,
    input  logic [    APB_DATA_W-1:0] i_pwdata,
    input  logic [  APB_DATA_W/8-1:0] i_pstrb,
    output logic [    APB_DATA_W-1:0] o_read_word,
    output logic                      o_mapped,
    output logic                      o_read_only,
    // configuration
    output logic                      o_save_go,
    output logic [               1:0] o_retrain_mode,
    output logic [              15:0] o_retrain_dwell,
    output logic [   STORE_BANKS-1:0] o_bank_valid,
    // store events
    input  logic                      i_save_start,
    input  logic [               1:0] i_save_bank,
    input  logic                      i_save_done,
    input  logic                      i_save_abort,
    input  logic                      i_save_busy,
    input  logic                      i_restore_start,
    input  logic                      i_restore_done,
    input  logic                      i_restore_abort,
    input  logic                      i_restore_busy,
    input  logic                      i_empty_err,
    input  logic [STORE_CYCLES_W-1:0] i_cycles
);

  // ===========================================================================
  // Register map (word index = byte offset / 4)
  // ===========================================================================
  localparam int INDEX_W = APB_ADDR_W - 2;

  // verilog_format: off
  localparam logic [INDEX_W-1:0] IDX_STORE_CMD    = INDEX_W'('h3C0 >> 2);
  localparam logic [INDEX_W-1:0] IDX_RETRAIN_CTRL = INDEX_W'('h3C4 >> 2);
  localparam logic [INDEX_W-1:0] IDX_STORE_STATUS = INDEX_W'('h3C8 >> 2);
  localparam logic [INDEX_W-1:0] IDX_STORE_COUNT  = INDEX_W'('h3CC >> 2);
  localparam logic [INDEX_W-1:0] IDX_STORE_CYCLES = INDEX_W'('h3D0 >> 2);
  // verilog_format: on

  localparam logic [15:0] RETRAIN_DWELL_RESET = 16'd64;
  localparam int EMPTY_ERR_BIT = 8;
  localparam int SAVE_ABORT_BIT = 9;
  localparam int RESTORE_ABORT_BIT = 10;

  // ===========================================================================
  // Registers
  // ===========================================================================
  logic                      save_go_r;
  logic [               1:0] retrain_mode_r;
  logic [              15:0] retrain_dwell_r;
  logic [   STORE_BANKS-1:0] valid_r;
  logic [               1:0] save_bank_r;
  logic                      empty_err_r;
  logic                      save_abort_r;
  logic                      restore_abort_r;
  logic [ STORE_COUNT_W-1:0] retrain_count_r;
  logic [ STORE_COUNT_W-1:0] save_count_r;
  logic [STORE_CYCLES_W-1:0] save_cycles_r;
  logic [STORE_CYCLES_W-1:0] restore_cycles_r;

  logic                      save_go_nxt;
  logic [               1:0] retrain_mode_nxt;
  logic [              15:0] retrain_dwell_nxt;
  logic [   STORE_BANKS-1:0] valid_nxt;

  // ===========================================================================
  // Register words as seen on the bus
  // ===========================================================================
  logic [              31:0] cmd_word;
  logic [              31:0] retrain_word;
  logic [              31:0] status_word;

  always_comb begin
    cmd_word = {save_go_r, 31'd0};
    retrain_word = {retrain_dwell_r, 14'd0, retrain_mode_r};
    status_word = {
      21'd0,
      restore_abort_r,
      save_abort_r,
      empty_err_r,
      2'd0,
      i_restore_busy,
      i_save_busy,
      1'b0,
      valid_r
    };
  end

  always_comb begin
    o_read_word = '0;
    o_mapped    = 1'b1;
    o_read_only = 1'b1;
    unique case (i_index)
      IDX_STORE_CMD: begin
        o_read_word = cmd_word;
        o_read_only = 1'b0;
      end
      IDX_RETRAIN_CTRL: begin
        o_read_word = retrain_word;
        o_read_only = 1'b0;
      end
      IDX_STORE_STATUS: begin
        o_read_word = status_word;
        o_read_only = 1'b0;
      end
      IDX_STORE_COUNT:  o_read_word = {save_count_r, retrain_count_r};
      IDX_STORE_CYCLES: o_read_word = {restore_cycles_r, save_cycles_r};
      default: begin
        o_mapped    = 1'b0;
        o_read_only = 1'b0;
      end
    endcase
  end

  // ===========================================================================
  // Writes
  // ===========================================================================
  logic [31:0] byte_mask;
  logic [31:0] clear_word;

  always_comb begin
    for (int b = 0; b < APB_DATA_W / 8; b++) begin
      byte_mask[8*b+:8] = {8{i_pstrb[b]}};
    end
  end

  assign clear_word = (i_write && i_index == IDX_STORE_STATUS) ? (i_pwdata & byte_mask) : '0;

  // SAVE_GO follows its own byte, so a write that leaves byte 3 alone does not
  // bring back a request taken in the same cycle
  always_comb begin
    save_go_nxt       = save_go_r & ~i_save_start;
    retrain_mode_nxt  = retrain_mode_r;
    retrain_dwell_nxt = retrain_dwell_r;
    if (i_write && i_index == IDX_STORE_CMD && i_pstrb[3]) save_go_nxt = i_pwdata[31];
    if (i_write && i_index == IDX_RETRAIN_CTRL) begin
      if (i_pstrb[0]) retrain_mode_nxt = i_pwdata[1:0];
      if (i_pstrb[2]) retrain_dwell_nxt[7:0] = i_pwdata[23:16];
      if (i_pstrb[3]) retrain_dwell_nxt[15:8] = i_pwdata[31:24];
    end
  end

  // a bank is invalid from the start of a save into it until that save completes
  always_comb begin
    valid_nxt = valid_r;
    if (i_save_start) valid_nxt[i_save_bank] = 1'b0;
    if (i_save_done) valid_nxt[save_bank_r] = 1'b1;
  end

  // ===========================================================================
  // Register state
  // ===========================================================================
  // The soft reset keeps every register here, so the banks and the record of
  // an aborted transfer survive it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      save_go_r        <= 1'b0;
      retrain_mode_r   <= 2'd0;
      retrain_dwell_r  <= RETRAIN_DWELL_RESET;
      valid_r          <= '0;
      save_bank_r      <= '0;
      empty_err_r      <= 1'b0;
      save_abort_r     <= 1'b0;
      restore_abort_r  <= 1'b0;
      retrain_count_r  <= '0;
      save_count_r     <= '0;
      save_cycles_r    <= '0;
      restore_cycles_r <= '0;
    end else begin
      save_go_r       <= save_go_nxt;
      retrain_mode_r  <= retrain_mode_nxt;
      retrain_dwell_r <= retrain_dwell_nxt;
      valid_r         <= valid_nxt;
      if (i_save_start) save_bank_r <= i_save_bank;
      empty_err_r     <= (empty_err_r & ~clear_word[EMPTY_ERR_BIT]) | i_empty_err;
      save_abort_r    <= (save_abort_r & ~clear_word[SAVE_ABORT_BIT]) | i_save_abort;
      restore_abort_r <= (restore_abort_r & ~clear_word[RESTORE_ABORT_BIT]) | i_restore_abort;
      if (i_restore_start) retrain_count_r <= retrain_count_r + 1'b1;
      if (i_save_done) begin
        save_count_r  <= save_count_r + 1'b1;
        save_cycles_r <= i_cycles;
      end
      if (i_restore_done) restore_cycles_r <= i_cycles;
    end
  end

  assign o_save_go       = save_go_r;
  assign o_retrain_mode  = retrain_mode_r;
  assign o_retrain_dwell = retrain_dwell_r;
  assign o_bank_valid    = valid_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_valid_not_in_save :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_save_busy |-> !valid_r[save_bank_r]);

  a_start_and_done_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_save_start && i_save_done));

  a_bank_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_save_start |-> int'(i_save_bank) < STORE_BANKS);

  a_one_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_save_busy && i_restore_busy));

  // a bank turns valid only as its own save completes, and turns invalid as a
  // save into it starts
  a_valid_set_by_save :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    |(valid_nxt & ~valid_r) |->
    i_save_done && (valid_nxt & ~valid_r) == STORE_BANKS'(1) << save_bank_r);

  a_valid_clear_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_save_start |=> !valid_r[$past(
      i_save_bank
  )]);

  a_save_abort_recorded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_save_abort |=> save_abort_r);

  // EMPTY_ERR reads as set from the clock after the sequencer reports it
  localparam logic [APB_ADDR_W-3:0] CHECK_STORE_STATUS = (APB_ADDR_W - 2)'('h3C8 >> 2);

  a_empty_err_recorded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_empty_err && !(i_write && i_index == CHECK_STORE_STATUS) |=>
    i_index != CHECK_STORE_STATUS || o_read_word[8]);
`endif

endmodule
