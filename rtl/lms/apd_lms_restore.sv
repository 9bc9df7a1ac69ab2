// =============================================================================
// apd_lms_restore.sv : restore and access writes of every LMS lane
// =============================================================================

module apd_lms_restore
  import apd_pkg::*;
#(
    parameter int ECHO_TAPS = 192,
    parameter int NEXT_TAPS = 96
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_en,
    // tentative read phase of cycle E, registered
    input  logic [PHASE_W-1:0] i_tent_phase,
    // access channel writes
    input  logic [3:0][ECHO_TAPS/16-1:0][1:0] i_echo_acc_wr,
    input  logic [11:0][NEXT_TAPS/16-1:0][1:0] i_next_acc_wr,
    input  logic [3:0][1:0][1:0] i_ffe_acc_wr,
    input  logic [3:0][1:0] i_dfe_acc_wr,
    input  logic [3:0][4:0][1:0][1:0] i_win_acc_wr,
    input  logic [3:0][2:0][1:0] i_fext_acc_wr,
    input  lms_coef_t i_acc_wdata,
    // window slots and shadow engines of cycle E
    input  logic [3:0][4:0][1:0][1:0] i_win_slot,
    input  logic [3:0][WIN_IDX_W-1:0] i_win_shadow_index,
    // restore words of the save store
    input  logic i_restore_wr,
    input  logic [STORE_GROUP_W-1:0] i_restore_group,
    input  lms_coef_t [STORE_FIELDS-1:0] i_restore_word,
    // lane write ports
    output logic [3:0][ECHO_TAPS/16-1:0][1:0] o_echo_wr,
    output logic [11:0][NEXT_TAPS/16-1:0][1:0] o_next_wr,
    output logic [3:0][1:0][1:0] o_ffe_wr,
    output logic [3:0][1:0] o_dfe_wr,
    output logic [3:0][4:0][1:0][1:0] o_win_wr,
    output logic [3:0][2:0][1:0] o_fext_wr,
    output lms_coef_t [3:0][ECHO_TAPS/16-1:0][1:0] o_echo_wdata,
    output lms_coef_t [11:0][NEXT_TAPS/16-1:0][1:0] o_next_wdata,
    output lms_coef_t [3:0][1:0][1:0] o_ffe_wdata,
    output lms_coef_t [3:0][1:0] o_dfe_wdata,
    output lms_coef_t [3:0][4:0][1:0][1:0] o_win_wdata,
    output lms_coef_t [3:0][2:0][1:0] o_fext_wdata
);

  localparam int ECHO_BLOCKS = ECHO_TAPS / BLOCK_TAPS;
  localparam int NEXT_BLOCKS = NEXT_TAPS / BLOCK_TAPS;
  localparam int FFE_LAST_PHASE = (FFE_TAPS - BLOCK_TAPS) / LANES - 1;

  // ===========================================================================
  // Restore writes
  // ===========================================================================
  // Lane l of the store list takes field l mod 12 of the word of group l / 12,
  // through its access write port.
  localparam int STORE_BASE_NEXT = 8 * ECHO_BLOCKS;
  localparam int STORE_BASE_FFE = STORE_BASE_NEXT + 24 * NEXT_BLOCKS;
  localparam int STORE_BASE_DFE = STORE_BASE_FFE + 4 * FFE_BLOCKS * LANES;
  localparam int STORE_BASE_WIN = STORE_BASE_DFE + NUM_PAIRS * LANES;
  localparam int STORE_BASE_FEXT = STORE_BASE_WIN + NUM_PAIRS * WIN_ENGINES * 4;

  function automatic logic restore_hit(input logic wr, input logic [STORE_GROUP_W-1:0] group,
                                       input int lane);
    return wr && (int'(group) == lane / STORE_FIELDS);
  endfunction

  // a window lane writes only where it read a tap, into the engine of its role
  logic      [ 3:0][            4:0][1:0][1:0] win_slot_r;
  logic      [ 3:0][  WIN_IDX_W-1:0]           win_shadow_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      win_slot_r   <= i_win_slot;
      win_shadow_r <= i_win_shadow_index;
    end
  end

  always_comb begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int par = 0; par < LANES; par++) begin
        for (int block = 0; block < ECHO_BLOCKS; block++) begin
          int lane;
          lane = LANES * (ECHO_BLOCKS * pair + block) + par;
          o_echo_wr[pair][block][par] = i_echo_acc_wr[pair][block][par] ||
              restore_hit(i_restore_wr, i_restore_group, lane);
          o_echo_wdata[pair][block][par] = i_restore_wr ? i_restore_word[lane%STORE_FIELDS] :
              i_acc_wdata;
        end
        for (int other = 0; other < OTHER_PAIRS; other++) begin
          int path;
          int lane;
          path = OTHER_PAIRS * pair + other;
          for (int block = 0; block < NEXT_BLOCKS; block++) begin
            lane = STORE_BASE_NEXT + LANES * (NEXT_BLOCKS * path + block) + par;
            o_next_wr[path][block][par] = i_next_acc_wr[path][block][par] ||
                restore_hit(i_restore_wr, i_restore_group, lane);
            o_next_wdata[path][block][par] = i_restore_wr ?
                i_restore_word[lane%STORE_FIELDS] : i_acc_wdata;
          end
          lane = STORE_BASE_FEXT + LANES * path + par;
          o_fext_wr[pair][other][par] = i_fext_acc_wr[pair][other][par] ||
              restore_hit(i_restore_wr, i_restore_group, lane);
          o_fext_wdata[pair][other][par] = i_restore_wr ? i_restore_word[lane%STORE_FIELDS] :
              i_acc_wdata;
        end
        for (int block = 0; block < FFE_BLOCKS; block++) begin
          int lane;
          lane = STORE_BASE_FFE + LANES * (FFE_BLOCKS * pair + block) + par;
          // block 1 has no tap past FFE_LAST_PHASE
          o_ffe_wr[pair][block][par] = i_ffe_acc_wr[pair][block][par] ||
              (restore_hit(i_restore_wr, i_restore_group, lane) &&
               (block == 0 || int'(i_tent_phase) <= FFE_LAST_PHASE));
          o_ffe_wdata[pair][block][par] = i_restore_wr ? i_restore_word[lane%STORE_FIELDS] :
              i_acc_wdata;
        end
        begin
          int lane;
          lane = STORE_BASE_DFE + LANES * pair + par;
          o_dfe_wr[pair][par] = i_dfe_acc_wr[pair][par] ||
              restore_hit(i_restore_wr, i_restore_group, lane);
          o_dfe_wdata[pair][par] = i_restore_wr ? i_restore_word[lane%STORE_FIELDS] : i_acc_wdata;
        end
        for (int engine = 0; engine < WIN_ENGINES; engine++) begin
          for (int block = 0; block < WIN_BLOCKS; block++) begin
            o_win_wr[pair][engine][block][par] = i_win_acc_wr[pair][engine][block][par];
            o_win_wdata[pair][engine][block][par] = i_acc_wdata;
            for (int role = 0; role < WIN_ENGINES; role++) begin
              int lane;
              lane = STORE_BASE_WIN + 4 * (WIN_ENGINES * pair + role) + LANES * block + par;
              if (engine_role(win_shadow_r[pair], engine) == 3'(role) && i_restore_wr) begin
                o_win_wr[pair][engine][block][par] = restore_hit(1'b1, i_restore_group, lane) &&
                    win_slot_r[pair][engine][block][par];
                o_win_wdata[pair][engine][block][par] = i_restore_word[lane%STORE_FIELDS];
              end
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  a_no_access_in_restore :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_restore_wr |-> !(|{i_echo_acc_wr, i_next_acc_wr, i_ffe_acc_wr, i_dfe_acc_wr, i_win_acc_wr,
                           i_fext_acc_wr}));
endmodule
