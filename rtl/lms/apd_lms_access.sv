// =============================================================================
// apd_lms_access.sv : coefficient access channel through the LMS lanes
// =============================================================================

module apd_lms_access #(
    parameter int ECHO_TAPS = 192,
    parameter int NEXT_TAPS = 96
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_en,
    input logic i_run,
    input logic [apd_pkg::PHASE_W-1:0] i_canc_rd_phase,
    input logic [apd_pkg::PHASE_W-1:0] i_tent_rd_phase,
    // request
    input logic i_acc_req,
    input apd_pkg::coef_addr_t i_acc_addr,
    input logic i_acc_we,
    input apd_pkg::lms_coef_t i_acc_wdata,
    output logic o_acc_done,
    output logic o_acc_err,
    output apd_pkg::lms_coef_t o_acc_rdata,
    // lanes
    input apd_pkg::lms_coef_t [3:0][ECHO_TAPS/16-1:0][1:0] i_echo_coef,
    input apd_pkg::lms_coef_t [11:0][NEXT_TAPS/16-1:0][1:0] i_next_coef,
    input apd_pkg::lms_coef_t [3:0][1:0][1:0] i_ffe_coef,
    input apd_pkg::lms_coef_t [3:0][1:0] i_dfe_coef,
    // window lanes in cycle E
    input apd_pkg::lms_coef_t [3:0][4:0][1:0][1:0] i_win_coef,
    input logic [3:0][4:0][1:0][1:0] i_win_slot,
    input logic [3:0][4:0][1:0][1:0][2:0] i_win_rd_index,
    // FEXT lanes in cycle E
    input apd_pkg::lms_coef_t [3:0][2:0][1:0] i_fext_coef,
    output logic [3:0][ECHO_TAPS/16-1:0][1:0] o_echo_wr,
    output logic [11:0][NEXT_TAPS/16-1:0][1:0] o_next_wr,
    output logic [3:0][1:0][1:0] o_ffe_wr,
    output logic [3:0][1:0] o_dfe_wr,
    output logic [3:0][4:0][1:0][1:0] o_win_wr,
    output logic [3:0][2:0][1:0] o_fext_wr,
    output apd_pkg::lms_coef_t o_wdata,
    // save path: lanes of one group per enabled cycle, word two clocks later
    input logic i_save_capture,
    input logic [apd_pkg::STORE_GROUP_W-1:0] i_save_group,
    input logic [3:0][apd_pkg::WIN_IDX_W-1:0] i_win_shadow,
    output logic o_save_valid,
    output apd_pkg::lms_coef_t [apd_pkg::STORE_FIELDS-1:0] o_save_word
);
  import apd_pkg::*;

  localparam int ECHO_BLOCKS = ECHO_TAPS / BLOCK_TAPS;
  localparam int NEXT_BLOCKS = NEXT_TAPS / BLOCK_TAPS;
  localparam int BLOCK_W = COEF_TAP_W - 4;
  localparam int ECHO_BLOCK_W = (ECHO_BLOCKS > 1) ? $clog2(ECHO_BLOCKS) : 1;
  localparam int NEXT_BLOCK_W = (NEXT_BLOCKS > 1) ? $clog2(NEXT_BLOCKS) : 1;
  localparam int DFE_COEF_STORED_W = DFE_COEF_W + COEF_XFRAC;
  localparam int FFE_COEF_STORED_W = FFE_COEF_W + COEF_XFRAC;
  localparam int WIN_COEF_STORED_W = WIN_COEF_W + COEF_XFRAC;
  localparam int FEXT_COEF_STORED_W = FEXT_COEF_W + COEF_XFRAC;
  // window taps: TAP = 32 w + k
  localparam int WIN_TAP_W = 5;

  // ===========================================================================
  // Request decode
  // ===========================================================================
  logic                                 addr_ok;
  logic      [             BLOCK_W-1:0] tap_block;
  logic      [             BLOCK_W-1:0] req_block;
  logic      [COEF_TAP_W-WIN_TAP_W-1:0] tap_engine;
  logic      [           WIN_TAP_W-1:0] tap_window;
  int                                   stored_w;
  lms_coef_t                            limit_max;
  lms_coef_t                            limit_min;
  lms_coef_t                            wdata_sat;

  assign tap_block  = i_acc_addr.tap[COEF_TAP_W-1:4];
  assign tap_engine = i_acc_addr.tap[COEF_TAP_W-1:WIN_TAP_W];
  assign tap_window = i_acc_addr.tap[WIN_TAP_W-1:0];

  always_comb begin
    addr_ok  = 1'b0;
    stored_w = LMS_COEF_W;
    unique case (i_acc_addr.cls)
      CLASS_ECHO: begin
        addr_ok  = int'(i_acc_addr.tap) < ECHO_TAPS;
        stored_w = echo_coef_w(int'(tap_block)) + COEF_XFRAC;
      end
      CLASS_NEXT: begin
        addr_ok  = int'(i_acc_addr.tap) < NEXT_TAPS && i_acc_addr.path != 2'd3;
        stored_w = next_coef_w(int'(tap_block)) + COEF_XFRAC;
      end
      CLASS_FFE: begin
        addr_ok  = int'(i_acc_addr.tap) < FFE_TAPS;
        stored_w = FFE_COEF_STORED_W;
      end
      CLASS_DFE: begin
        addr_ok  = i_acc_addr.tap != '0 && int'(i_acc_addr.tap) <= DFE_TAPS;
        stored_w = DFE_COEF_STORED_W;
      end
      CLASS_WINDOW: begin
        addr_ok  = int'(tap_engine) < WIN_ENGINES && int'(tap_window) < WIN_TAPS;
        stored_w = WIN_COEF_STORED_W;
      end
      CLASS_FEXT: begin
        addr_ok  = int'(i_acc_addr.tap) < FEXT_TAPS && i_acc_addr.path != 2'd3;
        stored_w = FEXT_COEF_STORED_W;
      end
      default: ;
    endcase
  end

  // DFE tap 16 sits at phase 0 of block 0, and window tap k in block k / 16
  always_comb begin
    unique case (i_acc_addr.cls)
      CLASS_DFE:    req_block = '0;
      CLASS_WINDOW: req_block = BLOCK_W'(tap_window[WIN_TAP_W-1]);
      default:      req_block = tap_block;
    endcase
  end

  // written value saturated to the stored width of the tap
  assign limit_max = (LMS_COEF_W'(1) <<< (stored_w - 1)) - LMS_COEF_W'(1);
  assign limit_min = ~limit_max;
  assign wdata_sat = (i_acc_wdata > limit_max) ? limit_max :
                     (i_acc_wdata < limit_min) ? limit_min : i_acc_wdata;

  // ===========================================================================
  // Request sequence
  // ===========================================================================
  typedef enum logic [2:0] {
    ACC_IDLE,
    ACC_SETTLE,
    ACC_SEEK,
    ACC_SLOT1,
    ACC_SLOT2
  } acc_state_e;

  acc_state_e                 state_r;
  acc_state_e                 state_nxt;
  logic                       done_r;
  logic                       done_nxt;
  logic                       err_r;
  logic                       err_nxt;
  logic                       accept;
  logic                       slot_hit;

  logic       [          2:0] cls_r;
  logic       [WIN_IDX_W-1:0] engine_r;
  logic       [          1:0] pair_r;
  logic       [          1:0] path_r;
  logic       [  BLOCK_W-1:0] block_r;
  logic       [  PHASE_W-1:0] phase_r;
  logic                       par_r;
  logic                       we_r;
  lms_coef_t                  wdata_r;
  lms_coef_t                  rdata_r;
  lms_coef_t                  rdata_nxt;
  lms_coef_t  [          3:0] class_rdata_r;
  lms_coef_t                  win_rdata_r;
  lms_coef_t                  fext_rdata_r;
  logic                       win_hit;
  logic       [          3:0] next_path;

  assign next_path = 4'(OTHER_PAIRS) * 4'(pair_r) + 4'(path_r);

  // the done cycle still sees the old request high
  assign accept = state_r == ACC_IDLE && i_acc_req && !done_r && i_run;
  // a window lane names the tap it reads in each slot
  assign win_hit = i_win_slot[pair_r][engine_r][block_r[0]][par_r] &&
      i_win_rd_index[pair_r][engine_r][block_r[0]][par_r] == phase_r;

  always_comb begin
    unique case (cls_r)
      3'(CLASS_ECHO), 3'(CLASS_NEXT), 3'(CLASS_FEXT): slot_hit = phase_r == i_canc_rd_phase;
      3'(CLASS_FFE), 3'(CLASS_DFE):                   slot_hit = phase_r == i_tent_rd_phase;
      default:                                        slot_hit = win_hit;
    endcase
  end

  always_comb begin
    state_nxt = state_r;
    done_nxt  = 1'b0;
    err_nxt   = 1'b0;
    unique case (state_r)
      ACC_IDLE: begin
        if (accept && addr_ok) state_nxt = ACC_SETTLE;
        else if (accept) begin
          done_nxt = 1'b1;
          err_nxt  = 1'b1;
        end
      end
      ACC_SETTLE: state_nxt = ACC_SEEK;
      ACC_SEEK:   if (i_en && slot_hit) state_nxt = ACC_SLOT1;
      ACC_SLOT1:  if (i_en) state_nxt = ACC_SLOT2;
      ACC_SLOT2: begin
        if (i_en) begin
          state_nxt = ACC_IDLE;
          done_nxt  = 1'b1;
        end
      end
      default:    state_nxt = ACC_IDLE;
    endcase
    if (!i_run) begin
      state_nxt = ACC_IDLE;
      done_nxt  = 1'b0;
      err_nxt   = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ACC_IDLE;
      done_r  <= 1'b0;
      err_r   <= 1'b0;
    end else begin
      state_r <= state_nxt;
      done_r  <= done_nxt;
      err_r   <= err_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      cls_r   <= i_acc_addr.cls;
      engine_r <= i_acc_addr.tap[WIN_TAP_W+WIN_IDX_W-1:WIN_TAP_W];
      pair_r  <= i_acc_addr.pair;
      path_r  <= i_acc_addr.path;
      block_r <= req_block;
      phase_r <= i_acc_addr.tap[3:1];
      par_r   <= i_acc_addr.tap[0];
      we_r    <= i_acc_we;
      wdata_r <= wdata_sat;
    end
  end

  // ===========================================================================
  // Lane select, read capture and write strobes
  // ===========================================================================
  logic [ 3:0][ECHO_BLOCKS-1:0][1:0]      echo_sel;
  logic [11:0][NEXT_BLOCKS-1:0][1:0]      next_sel;
  logic [ 3:0][            1:0][1:0]      ffe_sel;
  logic [ 3:0][            1:0]           dfe_sel;
  logic [ 3:0][            4:0][1:0][1:0] win_sel;
  logic [ 3:0][            2:0][1:0]      fext_sel;
  logic                                   wr_hit;

  always_comb begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int par = 0; par < LANES; par++) begin
        for (int block = 0; block < ECHO_BLOCKS; block++) begin
          echo_sel[pair][block][par] = cls_r == 3'(CLASS_ECHO) && int'(pair_r) == pair &&
              int'(block_r) == block && int'(par_r) == par;
        end
        for (int other = 0; other < OTHER_PAIRS; other++) begin
          for (int block = 0; block < NEXT_BLOCKS; block++) begin
            next_sel[OTHER_PAIRS*pair+other][block][par] = cls_r == 3'(CLASS_NEXT) &&
                int'(pair_r) == pair && int'(path_r) == other && int'(block_r) == block &&
                int'(par_r) == par;
          end
        end
        for (int block = 0; block < FFE_BLOCKS; block++) begin
          ffe_sel[pair][block][par] = cls_r == 3'(CLASS_FFE) && int'(pair_r) == pair &&
              int'(block_r) == block && int'(par_r) == par;
        end
        dfe_sel[pair][par] = cls_r == 3'(CLASS_DFE) && int'(pair_r) == pair && int'(par_r) == par;
        for (int other = 0; other < OTHER_PAIRS; other++) begin
          fext_sel[pair][other][par] = cls_r == 3'(CLASS_FEXT) && int'(pair_r) == pair &&
              int'(path_r) == other && int'(par_r) == par;
        end
        for (int engine = 0; engine < WIN_ENGINES; engine++) begin
          for (int block = 0; block < WIN_BLOCKS; block++) begin
            win_sel[pair][engine][block][par] = cls_r == 3'(CLASS_WINDOW) &&
                int'(pair_r) == pair && int'(engine_r) == engine && int'(block_r) == block &&
                int'(par_r) == par;
          end
        end
      end
    end
  end

  // Read in two registered steps, one select per class in E+1 and the class
  // select in E+2, because one select over every lane does not fit a cycle.
  // The lanes hold the value read in E until the end of E+1. A window lane
  // holds a forced value there instead, so the window read is taken in E.
  always_ff @(posedge i_clk) begin
    if (state_r == ACC_SEEK && i_en && slot_hit && cls_r == 3'(CLASS_WINDOW)) begin
      win_rdata_r <= i_win_coef[pair_r][engine_r][block_r[0]][par_r];
    end
  end

  // a FEXT lane writes zero outside the data state, so its read is taken in E too
  always_ff @(posedge i_clk) begin
    if (state_r == ACC_SEEK && i_en && slot_hit && path_r != 2'd3) begin
      fext_rdata_r <= i_fext_coef[pair_r][path_r][par_r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ACC_SLOT1 && i_en) begin
      class_rdata_r[CLASS_ECHO] <= (int'(block_r) < ECHO_BLOCKS) ?
          i_echo_coef[pair_r][ECHO_BLOCK_W'(block_r)][par_r] : '0;
      class_rdata_r[CLASS_NEXT] <= (int'(block_r) < NEXT_BLOCKS) ?
          i_next_coef[next_path][NEXT_BLOCK_W'(block_r)][par_r] : '0;
      class_rdata_r[CLASS_FFE]  <= (int'(block_r) < FFE_BLOCKS) ?
          i_ffe_coef[pair_r][block_r[0]][par_r] : '0;
      class_rdata_r[CLASS_DFE] <= i_dfe_coef[pair_r][par_r];
    end
  end

  always_comb begin
    unique case (cls_r)
      3'(CLASS_WINDOW): rdata_nxt = win_rdata_r;
      3'(CLASS_FEXT):   rdata_nxt = fext_rdata_r;
      default:          rdata_nxt = class_rdata_r[cls_r[1:0]];
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rdata_r <= '0;
    else if (state_r == ACC_SLOT2 && i_en && !we_r) rdata_r <= rdata_nxt;
  end

  assign wr_hit = state_r == ACC_SLOT1 && we_r && i_run;

  assign o_echo_wr = wr_hit ? echo_sel : '0;
  assign o_next_wr = wr_hit ? next_sel : '0;
  assign o_ffe_wr = wr_hit ? ffe_sel : '0;
  assign o_dfe_wr = wr_hit ? dfe_sel : '0;
  assign o_win_wr = wr_hit ? win_sel : '0;
  assign o_fext_wr = wr_hit ? fext_sel : '0;
  assign o_wdata = wdata_r;

  assign o_acc_done = done_r;
  assign o_acc_err = err_r;
  assign o_acc_rdata = rdata_r;

  // ===========================================================================
  // Save path
  // ===========================================================================
  localparam int LANE_BASE_NEXT_STORE = 8 * ECHO_BLOCKS;
  localparam int LANE_BASE_FFE_STORE = LANE_BASE_NEXT_STORE + 24 * NEXT_BLOCKS;
  localparam int LANE_BASE_DFE_STORE = LANE_BASE_FFE_STORE + 4 * FFE_BLOCKS * LANES;
  localparam int LANE_BASE_WIN_STORE = LANE_BASE_DFE_STORE + NUM_PAIRS * LANES;
  localparam int LANE_BASE_FEXT_STORE = LANE_BASE_WIN_STORE + NUM_PAIRS * WIN_ENGINES * 4;
  localparam int STORE_LANES = store_lanes(ECHO_TAPS, NEXT_TAPS);
  localparam int STORE_GROUPS = store_groups(ECHO_TAPS, NEXT_TAPS);

  // Window and FEXT lanes are taken in E, the others from their read
  // registers in E+1, as for an access read. Window lanes are taken by role,
  // and window and FFE lanes give zero in a slot without a tap.
  lms_coef_t [              3:0][WIN_ENGINES-1:0][WIN_BLOCKS-1:0][1:0] win_save_r;
  lms_coef_t [              3:0][OTHER_PAIRS-1:0][           1:0]      fext_save_r;
  logic      [STORE_GROUP_W-1:0]                                       save_group_r;
  logic      [      PHASE_W-1:0]                                       save_phase_r;
  logic                                                                save_cap_r;
  logic                                                                save_valid_r;
  lms_coef_t [ STORE_FIELDS-1:0]                                       save_word_r;

  always_ff @(posedge i_clk) begin
    if (i_en && i_save_capture) begin
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        for (int role = 0; role < WIN_ENGINES; role++) begin
          for (int block = 0; block < WIN_BLOCKS; block++) begin
            for (int tp = 0; tp < LANES; tp++) begin
              logic [WIN_IDX_W-1:0] engine;
              engine = role_engine(i_win_shadow[pair], role);
              win_save_r[pair][role][block][tp] <= i_win_slot[pair][engine][block][tp] ?
                  i_win_coef[pair][engine][block][tp] : '0;
            end
          end
        end
      end
      fext_save_r  <= i_fext_coef;
      save_group_r <= i_save_group;
      save_phase_r <= i_tent_rd_phase;
    end
  end

  lms_coef_t [STORE_GROUPS-1:0][STORE_FIELDS-1:0] lane_table;

  always_comb begin
    lane_table = '0;
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      for (int par = 0; par < LANES; par++) begin
        for (int block = 0; block < ECHO_BLOCKS; block++) begin
          int lane;
          lane = LANES * (ECHO_BLOCKS * pair + block) + par;
          lane_table[lane/STORE_FIELDS][lane%STORE_FIELDS] = i_echo_coef[pair][block][par];
        end
        for (int other = 0; other < OTHER_PAIRS; other++) begin
          for (int block = 0; block < NEXT_BLOCKS; block++) begin
            int lane;
            lane = LANE_BASE_NEXT_STORE +
                LANES * (NEXT_BLOCKS * (OTHER_PAIRS * pair + other) + block) + par;
            lane_table[lane/STORE_FIELDS][lane%STORE_FIELDS] =
                i_next_coef[OTHER_PAIRS*pair+other][block][par];
          end
          begin
            int lane;
            lane = LANE_BASE_FEXT_STORE + LANES * (OTHER_PAIRS * pair + other) + par;
            lane_table[lane/STORE_FIELDS][lane%STORE_FIELDS] = fext_save_r[pair][other][par];
          end
        end
        for (int block = 0; block < FFE_BLOCKS; block++) begin
          int lane;
          lane = LANE_BASE_FFE_STORE + LANES * (FFE_BLOCKS * pair + block) + par;
          // FFE block 1 has no tap in the second half of the frame
          if (block == 0 || int'(save_phase_r) < (FFE_TAPS - BLOCK_TAPS) / LANES) begin
            lane_table[lane/STORE_FIELDS][lane%STORE_FIELDS] = i_ffe_coef[pair][block][par];
          end
        end
        begin
          int lane;
          lane = LANE_BASE_DFE_STORE + LANES * pair + par;
          lane_table[lane/STORE_FIELDS][lane%STORE_FIELDS] = i_dfe_coef[pair][par];
        end
        for (int role = 0; role < WIN_ENGINES; role++) begin
          for (int block = 0; block < WIN_BLOCKS; block++) begin
            int lane;
            lane = LANE_BASE_WIN_STORE + 4 * (WIN_ENGINES * pair + role) + LANES * block + par;
            lane_table[lane/STORE_FIELDS][lane%STORE_FIELDS] = win_save_r[pair][role][block][par];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      save_cap_r   <= 1'b0;
      save_valid_r <= 1'b0;
    end else begin
      save_cap_r   <= i_en && i_save_capture;
      save_valid_r <= save_cap_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (save_cap_r) save_word_r <= lane_table[save_group_r];
  end

  assign o_save_valid = save_valid_r;
  assign o_save_word  = save_word_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  if (LANE_BASE_FEXT_STORE + NUM_PAIRS * OTHER_PAIRS * LANES != STORE_LANES) begin : g_bad_store
    $error("apd_lms_access: the store lane list does not match the package");
  end

  a_save_group_built :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_en && i_save_capture |-> int'(i_save_group) < STORE_GROUPS);

  a_save_not_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_en && i_save_capture |-> state_r == ACC_IDLE);

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_acc_done |=> !o_acc_done);

  a_err_with_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_acc_err |-> o_acc_done);

  a_one_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {echo_sel, next_sel, ffe_sel, dfe_sel, win_sel, fext_sel}
  ));

  a_lane_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r inside {ACC_SEEK, ACC_SLOT1, ACC_SLOT2} |->
      $onehot(
      {echo_sel, next_sel, ffe_sel, dfe_sel, win_sel, fext_sel}
  ));

  a_idle_without_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_run |=> state_r == ACC_IDLE);

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------
  // Access progress, single write and read data
  // ---------------------------------------------------------------------------
  // An access is answered in the clock after the eleventh enabled cycle after
  // its accepting clock at the latest. Window taps are left out, because their
  // slot follows the window schedule.
  localparam int ACC_BOUND = 11;

  logic      [3:0] acc_wait_r;
  logic            acc_wrote_r;
  logic            acc_late_read;
  lms_coef_t       acc_lane_coef;
  lms_coef_t       acc_read_ref_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || accept) begin
      acc_wait_r  <= '0;
      acc_wrote_r <= 1'b0;
    end else begin
      if (i_en && acc_wait_r != '1) acc_wait_r <= acc_wait_r + 4'd1;
      if (i_en && wr_hit) acc_wrote_r <= 1'b1;
    end
  end

  // window and FEXT lanes are read in E, the others from their read registers in E + 1
  assign acc_late_read = !(cls_r inside {3'(CLASS_WINDOW), 3'(CLASS_FEXT)});

  always_comb begin
    unique case (cls_r)
      3'(CLASS_ECHO):   acc_lane_coef = i_echo_coef[pair_r][ECHO_BLOCK_W'(block_r)][par_r];
      3'(CLASS_NEXT):   acc_lane_coef = i_next_coef[next_path][NEXT_BLOCK_W'(block_r)][par_r];
      3'(CLASS_FFE):    acc_lane_coef = i_ffe_coef[pair_r][block_r[0]][par_r];
      3'(CLASS_DFE):    acc_lane_coef = i_dfe_coef[pair_r][par_r];
      3'(CLASS_WINDOW): acc_lane_coef = i_win_coef[pair_r][engine_r][block_r[0]][par_r];
      default:          acc_lane_coef = i_fext_coef[pair_r][path_r][par_r];
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ACC_SEEK && i_en && slot_hit && !acc_late_read) acc_read_ref_r <= acc_lane_coef;
    if (state_r == ACC_SLOT1 && i_en && acc_late_read) acc_read_ref_r <= acc_lane_coef;
  end

  a_acc_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r != ACC_IDLE && cls_r != 3'(CLASS_WINDOW) |-> acc_wait_r < 4'(ACC_BOUND));

  a_acc_write_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en && wr_hit |-> !acc_wrote_r);

  a_acc_write_made :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ACC_SLOT2 && i_en && we_r && i_run |-> acc_wrote_r);

  a_acc_read_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_acc_done && !o_acc_err && !we_r |-> o_acc_rdata == acc_read_ref_r);
`endif
endmodule
