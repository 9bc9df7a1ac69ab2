// =============================================================================
// apd_regs_win.sv : Apus-DSP window and placer registers
// =============================================================================

module apd_regs_win
  import apd_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_rst,
    // bus side, decoded by the register file
    input logic [APB_ADDR_W-3:0] i_index,
    input logic i_write,
    input logic [APB_DATA_W-1:0] i_pwdata,
    input logic [APB_DATA_W/8-1:0] i_pstrb,
    output logic [APB_DATA_W-1:0] o_read_word,
    output logic o_mapped,
    output logic o_read_only,
    // placer configuration
    output logic o_placer_enable,
    output logic [7:0] o_placer_dwell,
    output logic [7:0] o_placer_sweep_dwell,
    output logic [7:0] o_placer_shadow_dwell,
    output logic [PLACER_ENERGY_W-1:0] o_placer_thresh,
    output logic [PLACER_MAG_W-1:0] o_placer_keep,
    output logic [3:0] o_placer_shift,
    output logic [3:0] o_placer_hold,
    output logic [15:0] o_fext_dwell,
    // window control
    output logic [NUM_PAIRS-1:0][WIN_ENGINES-1:0] o_win_lock,
    output logic [NUM_PAIRS-1:0][WIN_ENGINES-1:0] o_win_manual_req,
    output logic [NUM_PAIRS-1:0][WIN_ENGINES-1:0][WIN_LAG_W-1:0] o_win_manual_lag,
    input logic [NUM_PAIRS-1:0][WIN_ENGINES-1:0] i_win_manual_taken,
    output logic o_win_cmd_req,
    output logic [1:0] o_win_cmd_pair,
    output win_op_e o_win_cmd_op,
    output logic [WIN_IDX_W-1:0] o_win_cmd_src,
    output logic [WIN_IDX_W-1:0] o_win_cmd_dst,
    input logic [NUM_PAIRS-1:0] i_win_cmd_taken,
    input logic [NUM_PAIRS-1:0] i_win_cmd_err,
    // window and placer status
    input logic [NUM_PAIRS-1:0][WIN_ENGINES-1:0][WIN_LAG_W-1:0] i_win_lag,
    input logic [NUM_PAIRS-1:0][WIN_IDX_W-1:0] i_win_shadow,
    input logic [NUM_PAIRS-1:0][WIN_IDX_W-1:0] i_win_victim,
    input logic [NUM_PAIRS-1:0][WIN_ENGINES-1:0] i_win_settling,
    input logic [NUM_PAIRS-1:0] i_win_move_busy,
    input logic [NUM_PAIRS-1:0] i_win_move_done,
    input logic [NUM_PAIRS-1:0] i_win_move_cancelled,
    input logic [NUM_PAIRS-1:0][PLACER_KEPT-1:0][PLACER_BIN_W-1:0] i_placer_bin,
    input logic [NUM_PAIRS-1:0][PLACER_KEPT-1:0][PLACER_ENERGY_W-1:0] i_placer_energy
);

  // ===========================================================================
  // Register map (word index = byte offset / 4)
  // ===========================================================================
  localparam int INDEX_W = APB_ADDR_W - 2;
  localparam int PAIR_BLOCK_W = 4;

  // verilog_format: off
  localparam logic [INDEX_W-1:0] IDX_PLACER_CTRL   = INDEX_W'('h200 >> 2);
  localparam logic [INDEX_W-1:0] IDX_PLACER_THRESH = INDEX_W'('h204 >> 2);
  localparam logic [INDEX_W-1:0] IDX_PLACER_KEEP   = INDEX_W'('h208 >> 2);
  localparam logic [INDEX_W-1:0] IDX_PLACER_MISC   = INDEX_W'('h20C >> 2);
  localparam logic [INDEX_W-1:0] IDX_WIN_CMD       = INDEX_W'('h210 >> 2);
  localparam logic [INDEX_W-1:0] IDX_FEXT_CTRL     = INDEX_W'('h214 >> 2);
  localparam logic [INDEX_W-1:0] IDX_PAIR_BASE     = INDEX_W'('h240 >> 2);
  // verilog_format: on

  // word slots inside the block of one pair
  // verilog_format: off
  localparam logic [PAIR_BLOCK_W-1:0] SLOT_LAG    = 4'd0;
  localparam logic [PAIR_BLOCK_W-1:0] SLOT_CTRL   = 4'd5;
  localparam logic [PAIR_BLOCK_W-1:0] SLOT_STATUS = 4'd6;
  localparam logic [PAIR_BLOCK_W-1:0] SLOT_BIN    = 4'd8;
  // verilog_format: on

  // ===========================================================================
  // Reset values
  // ===========================================================================
  // verilog_format: off
  localparam logic [7:0]                 DWELL_RESET        = 8'd32;
  localparam logic [7:0]                 SWEEP_DWELL_RESET  = 8'd8;
  localparam logic [7:0]                 SHADOW_DWELL_RESET = 8'd64;
  localparam logic [PLACER_ENERGY_W-1:0] THRESH_RESET       = 24'd4096;
  localparam logic [PLACER_MAG_W-1:0]    KEEP_RESET         = 16'd256;
  localparam logic [3:0]                 SHIFT_RESET        = 4'd6;
  localparam logic [3:0]                 HOLD_RESET         = 4'd2;
  localparam logic [15:0]                FEXT_DWELL_RESET   = 16'd256;
  // verilog_format: on

  localparam logic [WIN_LAG_W-1:0] LAG_MAX = WIN_LAG_W'(WIN_LAG_MAX);
  localparam int MOVE_COUNT_W = 16;

  // ===========================================================================
  // Registers
  // ===========================================================================
  logic                                                        enable_r;
  logic [                7:0]                                  dwell_r;
  logic [                7:0]                                  sweep_dwell_r;
  logic [                7:0]                                  shadow_dwell_r;
  logic [PLACER_ENERGY_W-1:0]                                  thresh_r;
  logic [   PLACER_MAG_W-1:0]                                  keep_r;
  logic [                3:0]                                  shift_r;
  logic [                3:0]                                  hold_r;
  logic [               15:0]                                  fext_dwell_r;
  logic                                                        cmd_go_r;
  logic [                1:0]                                  cmd_pair_r;
  logic [                1:0]                                  cmd_op_r;
  logic [      WIN_IDX_W-1:0]                                  cmd_src_r;
  logic [      WIN_IDX_W-1:0]                                  cmd_dst_r;
  logic [      NUM_PAIRS-1:0][ WIN_ENGINES-1:0]                lock_r;
  logic [      NUM_PAIRS-1:0][ WIN_ENGINES-1:0]                manual_req_r;
  logic [      NUM_PAIRS-1:0][ WIN_ENGINES-1:0][WIN_LAG_W-1:0] manual_lag_r;
  logic [      NUM_PAIRS-1:0]                                  cmd_err_r;
  logic [      NUM_PAIRS-1:0]                                  move_cancel_r;
  logic [      NUM_PAIRS-1:0][MOVE_COUNT_W-1:0]                move_count_r;

  logic                                                        enable_nxt;
  logic [                7:0]                                  dwell_nxt;
  logic [                7:0]                                  sweep_dwell_nxt;
  logic [                7:0]                                  shadow_dwell_nxt;
  logic [PLACER_ENERGY_W-1:0]                                  thresh_nxt;
  logic [   PLACER_MAG_W-1:0]                                  keep_nxt;
  logic [                3:0]                                  shift_nxt;
  logic [                3:0]                                  hold_nxt;
  logic [               15:0]                                  fext_dwell_nxt;
  logic                                                        cmd_go_nxt;
  logic [                1:0]                                  cmd_pair_nxt;
  logic [                1:0]                                  cmd_op_nxt;
  logic [      WIN_IDX_W-1:0]                                  cmd_src_nxt;
  logic [      WIN_IDX_W-1:0]                                  cmd_dst_nxt;
  logic [      NUM_PAIRS-1:0][ WIN_ENGINES-1:0]                lock_nxt;
  logic [      NUM_PAIRS-1:0][ WIN_ENGINES-1:0]                manual_req_nxt;
  logic [      NUM_PAIRS-1:0][ WIN_ENGINES-1:0][WIN_LAG_W-1:0] manual_lag_nxt;
  logic [      NUM_PAIRS-1:0]                                  cmd_err_nxt;
  logic [      NUM_PAIRS-1:0]                                  move_cancel_nxt;
  logic [      NUM_PAIRS-1:0][MOVE_COUNT_W-1:0]                move_count_nxt;

  // ===========================================================================
  // Register words as seen on the bus
  // ===========================================================================
  logic [               31:0]                                  placer_ctrl_word;
  logic [               31:0]                                  placer_misc_word;
  logic [               31:0]                                  cmd_word;
  logic [      NUM_PAIRS-1:0][            31:0]                win_ctrl_word;
  logic [      NUM_PAIRS-1:0][            31:0]                win_status_word;

  always_comb begin
    placer_ctrl_word = {shadow_dwell_r, sweep_dwell_r, dwell_r, 7'd0, enable_r};
    placer_misc_word = {20'd0, hold_r, 4'd0, shift_r};
    cmd_word = {cmd_go_r, 17'd0, cmd_op_r, 2'd0, cmd_pair_r, 1'b0, cmd_src_r, 1'b0, cmd_dst_r};
    for (int p = 0; p < NUM_PAIRS; p++) begin
      win_ctrl_word[p] = {
        1'b0,
        i_win_victim[p],
        3'd0,
        i_win_move_busy[p],
        3'd0,
        i_win_settling[p],
        5'd0,
        i_win_shadow[p],
        3'd0,
        lock_r[p]
      };
      win_status_word[p] = {move_count_r[p], 14'd0, move_cancel_r[p], cmd_err_r[p]};
    end
  end

  // ===========================================================================
  // Address decode
  // ===========================================================================
  logic [     INDEX_W-1:0] block_index;
  logic                    in_block;
  logic [             1:0] pair;
  logic [PAIR_BLOCK_W-1:0] slot;
  logic [             2:0] engine;
  logic [             1:0] kept;

  assign block_index = i_index - IDX_PAIR_BASE;
  assign in_block    = block_index < INDEX_W'(NUM_PAIRS << PAIR_BLOCK_W);
  assign pair        = block_index[PAIR_BLOCK_W+:2];
  assign slot        = block_index[PAIR_BLOCK_W-1:0];
  assign engine      = slot[2:0];
  assign kept        = slot[1:0];

  always_comb begin
    o_read_word = '0;
    o_mapped    = 1'b1;
    o_read_only = 1'b0;
    if (in_block) begin
      unique case (slot) inside
        [SLOT_LAG : SLOT_LAG + PAIR_BLOCK_W'(WIN_ENGINES - 1)]: begin
          o_read_word = 32'(i_win_lag[pair][engine]);
        end
        SLOT_CTRL:   o_read_word = win_ctrl_word[pair];
        SLOT_STATUS: o_read_word = win_status_word[pair];
        [SLOT_BIN : SLOT_BIN + PAIR_BLOCK_W'(PLACER_KEPT - 1)]: begin
          o_read_word = {i_placer_energy[pair][kept], 2'd0, i_placer_bin[pair][kept]};
          o_read_only = 1'b1;
        end
        default:     o_mapped = 1'b0;
      endcase
    end else begin
      unique case (i_index)
        IDX_PLACER_CTRL:   o_read_word = placer_ctrl_word;
        IDX_PLACER_THRESH: o_read_word = 32'(thresh_r);
        IDX_PLACER_KEEP:   o_read_word = 32'(keep_r);
        IDX_PLACER_MISC:   o_read_word = placer_misc_word;
        IDX_WIN_CMD:       o_read_word = cmd_word;
        IDX_FEXT_CTRL:     o_read_word = 32'(fext_dwell_r);
        default:           o_mapped = 1'b0;
      endcase
    end
  end

  // ===========================================================================
  // Register writes
  // ===========================================================================
  logic [         31:0] byte_mask;
  logic                 write_block;
  logic                 write_lag;
  logic                 write_lag_bytes;
  logic                 write_ctrl;
  logic                 write_status;
  logic [          1:0] clear_bits;
  logic [WIN_LAG_W-1:0] lag_merged;
  logic [WIN_LAG_W-1:0] lag_new;
  logic [         31:0] word;

  always_comb begin
    for (int b = 0; b < APB_DATA_W / 8; b++) begin
      byte_mask[8*b+:8] = {8{i_pstrb[b]}};
    end
  end

  // a WIN_LAG write that strobes neither lag byte requests nothing
  assign write_block     = i_write & in_block;
  assign write_lag       = write_block & (slot < PAIR_BLOCK_W'(WIN_ENGINES));
  assign write_lag_bytes = write_lag & (|i_pstrb[1:0]);
  assign write_ctrl      = write_block & (slot == SLOT_CTRL);
  assign write_status    = write_block & (slot == SLOT_STATUS);
  assign clear_bits      = write_status ? (i_pwdata[1:0] & byte_mask[1:0]) : '0;

  function automatic logic [31:0] merge(input logic [31:0] old_word, input logic [31:0] new_word,
                                        input logic [31:0] mask);
    return (old_word & ~mask) | (new_word & mask);
  endfunction

  // bytes the write leaves out come from the lag in use, and a lag past the
  // end of the stream is taken as WIN_LAG_MAX
  assign lag_merged = (i_win_lag[pair][engine] & ~byte_mask[WIN_LAG_W-1:0]) |
      (i_pwdata[WIN_LAG_W-1:0] & byte_mask[WIN_LAG_W-1:0]);
  assign lag_new = (lag_merged > LAG_MAX) ? LAG_MAX : lag_merged;

  always_comb begin
    enable_nxt       = enable_r;
    dwell_nxt        = dwell_r;
    sweep_dwell_nxt  = sweep_dwell_r;
    shadow_dwell_nxt = shadow_dwell_r;
    thresh_nxt       = thresh_r;
    keep_nxt         = keep_r;
    shift_nxt        = shift_r;
    hold_nxt         = hold_r;
    fext_dwell_nxt   = fext_dwell_r;
    cmd_go_nxt       = cmd_go_r & ~i_win_cmd_taken[cmd_pair_r];
    cmd_pair_nxt     = cmd_pair_r;
    cmd_op_nxt       = cmd_op_r;
    cmd_src_nxt      = cmd_src_r;
    cmd_dst_nxt      = cmd_dst_r;
    lock_nxt         = lock_r;
    word             = '0;

    if (i_write && !in_block) begin
      unique case (i_index)
        IDX_PLACER_CTRL: begin
          word             = merge(placer_ctrl_word, i_pwdata, byte_mask);
          enable_nxt       = word[0];
          dwell_nxt        = word[15:8];
          sweep_dwell_nxt  = word[23:16];
          shadow_dwell_nxt = word[31:24];
        end
        IDX_PLACER_THRESH: begin
          word       = merge(32'(thresh_r), i_pwdata, byte_mask);
          thresh_nxt = word[PLACER_ENERGY_W-1:0];
        end
        IDX_PLACER_KEEP: begin
          word     = merge(32'(keep_r), i_pwdata, byte_mask);
          keep_nxt = word[PLACER_MAG_W-1:0];
        end
        IDX_PLACER_MISC: begin
          word      = merge(placer_misc_word, i_pwdata, byte_mask);
          shift_nxt = word[3:0];
          hold_nxt  = word[11:8];
        end
        IDX_FEXT_CTRL: begin
          word           = merge(32'(fext_dwell_r), i_pwdata, byte_mask);
          fext_dwell_nxt = word[15:0];
        end
        // GO follows its own byte, so a write that leaves byte 3 alone does
        // not bring back a command taken in the same cycle
        IDX_WIN_CMD: begin
          word         = merge(cmd_word, i_pwdata, byte_mask);
          cmd_dst_nxt  = word[2:0];
          cmd_src_nxt  = word[6:4];
          cmd_pair_nxt = word[9:8];
          cmd_op_nxt   = word[13:12];
          if (i_pstrb[3]) cmd_go_nxt = i_pwdata[31];
        end
        default: ;
      endcase
    end

    if (write_ctrl) begin
      word = merge(win_ctrl_word[pair], i_pwdata, byte_mask);
      lock_nxt[pair] = word[WIN_ENGINES-1:0];
    end
  end

  // a write in the cycle the placement is taken stays pending
  always_comb begin
    manual_req_nxt = manual_req_r & ~i_win_manual_taken;
    manual_lag_nxt = manual_lag_r;
    if (write_lag_bytes) begin
      manual_req_nxt[pair][engine] = 1'b1;
      manual_lag_nxt[pair][engine] = lag_new;
    end
  end

  // ===========================================================================
  // Window status
  // ===========================================================================
  // a hardware set wins over a W1C clear in the same cycle, and the soft reset
  // clears both
  always_comb begin
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (i_soft_rst) begin
        cmd_err_nxt[p]     = 1'b0;
        move_cancel_nxt[p] = 1'b0;
        move_count_nxt[p]  = '0;
      end else begin
        cmd_err_nxt[p] = (cmd_err_r[p] & ~(clear_bits[0] && (pair == 2'(p)))) | i_win_cmd_err[p];
        move_cancel_nxt[p] = (move_cancel_r[p] & ~(clear_bits[1] && (pair == 2'(p)))) |
            i_win_move_cancelled[p];
        move_count_nxt[p] = move_count_r[p] + MOVE_COUNT_W'(i_win_move_done[p]);
      end
    end
  end

  // ===========================================================================
  // Register state
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r       <= 1'b0;
      dwell_r        <= DWELL_RESET;
      sweep_dwell_r  <= SWEEP_DWELL_RESET;
      shadow_dwell_r <= SHADOW_DWELL_RESET;
      thresh_r       <= THRESH_RESET;
      keep_r         <= KEEP_RESET;
      shift_r        <= SHIFT_RESET;
      hold_r         <= HOLD_RESET;
      fext_dwell_r   <= FEXT_DWELL_RESET;
      cmd_go_r       <= 1'b0;
      cmd_pair_r     <= '0;
      cmd_op_r       <= '0;
      cmd_src_r      <= '0;
      cmd_dst_r      <= '0;
      lock_r         <= '0;
      manual_req_r   <= '0;
      manual_lag_r   <= '0;
      cmd_err_r      <= '0;
      move_cancel_r  <= '0;
      move_count_r   <= '0;
    end else begin
      enable_r       <= enable_nxt;
      dwell_r        <= dwell_nxt;
      sweep_dwell_r  <= sweep_dwell_nxt;
      shadow_dwell_r <= shadow_dwell_nxt;
      thresh_r       <= thresh_nxt;
      keep_r         <= keep_nxt;
      shift_r        <= shift_nxt;
      hold_r         <= hold_nxt;
      fext_dwell_r   <= fext_dwell_nxt;
      cmd_go_r       <= cmd_go_nxt;
      cmd_pair_r     <= cmd_pair_nxt;
      cmd_op_r       <= cmd_op_nxt;
      cmd_src_r      <= cmd_src_nxt;
      cmd_dst_r      <= cmd_dst_nxt;
      lock_r         <= lock_nxt;
      manual_req_r   <= manual_req_nxt;
      manual_lag_r   <= manual_lag_nxt;
      cmd_err_r      <= cmd_err_nxt;
      move_cancel_r  <= move_cancel_nxt;
      move_count_r   <= move_count_nxt;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_placer_enable       = enable_r;
  assign o_placer_dwell        = dwell_r;
  assign o_placer_sweep_dwell  = sweep_dwell_r;
  assign o_placer_shadow_dwell = shadow_dwell_r;
  assign o_placer_thresh       = thresh_r;
  assign o_placer_keep         = keep_r;
  assign o_placer_shift        = shift_r;
  assign o_placer_hold         = hold_r;
  assign o_fext_dwell          = fext_dwell_r;
  assign o_win_lock            = lock_r;
  assign o_win_manual_req      = manual_req_r;
  assign o_win_manual_lag      = manual_lag_r;
  assign o_win_cmd_req         = cmd_go_r;
  assign o_win_cmd_pair        = cmd_pair_r;
  assign o_win_cmd_op          = win_op_e'(cmd_op_r);
  assign o_win_cmd_src         = cmd_src_r;
  assign o_win_cmd_dst         = cmd_dst_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // command handshake: only the named pair takes, an error comes with the take
  a_cmd_taken_named :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_win_cmd_taken != '0 |->
    o_win_cmd_req && (i_win_cmd_taken == (NUM_PAIRS'(1) << o_win_cmd_pair)));

  a_cmd_err_with_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_win_cmd_err & ~i_win_cmd_taken) == '0);

  a_cmd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_win_cmd_req && (i_win_cmd_taken == '0) && !(i_write && !in_block && i_index == IDX_WIN_CMD)
    |=> o_win_cmd_req && $stable(
      o_win_cmd_pair
  ) && $stable(
      o_win_cmd_op
  ) && $stable(
      o_win_cmd_src
  ) && $stable(
      o_win_cmd_dst
  ));

  // manual placement handshake, per engine
  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_pair_assert
    for (genvar w = 0; w < WIN_ENGINES; w++) begin : g_engine_assert
      a_manual_taken_pending :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_win_manual_taken[p][w] |-> o_win_manual_req[p][w]);

      a_manual_held :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_win_manual_req[p][w] && !i_win_manual_taken[p][w] &&
        !(write_lag_bytes && pair == 2'(p) && engine == 3'(w))
        |=> o_win_manual_req[p][w] && $stable(
          o_win_manual_lag[p][w]
      ));

      a_manual_lag_range :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_win_manual_req[p][w] |-> o_win_manual_lag[p][w] <= LAG_MAX);
    end
  end
`endif

endmodule
