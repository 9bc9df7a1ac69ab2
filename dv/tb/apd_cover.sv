// =============================================================================
// apd_cover.sv : cover points of the top-level test plan
// =============================================================================

module apd_cover
  import apd_pkg::*;
(
    input logic i_clk
);

  // ===========================================================================
  // Register offsets
  // ===========================================================================
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_SCHED_CTRL = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h080;
  localparam logic [APB_ADDR_W-1:0] ADDR_COEF_DATA = 12'h0C4;
  localparam logic [APB_ADDR_W-1:0] ADDR_TIM_STATUS = 12'h39C;
  localparam logic [APB_ADDR_W-1:0] ADDR_STORE_STATUS = 12'h3C8;
  localparam logic [APB_ADDR_W-1:0] ADDR_WIN_STATUS = 12'h258;
  localparam logic [APB_ADDR_W-1:0] WIN_PAIR_STRIDE = 12'h040;

  localparam int CLIP_COUNT_W = 16;
  localparam logic [CLIP_COUNT_W-1:0] CLIP_COUNT_MAX = '1;

  // ===========================================================================
  // Probes
  // ===========================================================================
  logic                                    rst_n;
  logic                                    psel;
  logic                                    penable;
  logic                                    pwrite;
  logic         [          APB_ADDR_W-1:0] paddr;
  logic         [          APB_DATA_W-1:0] pwdata;
  logic         [                     3:0] pstrb;
  logic                                    pready;
  logic                                    pslverr;
  train_state_e                            state;
  train_state_e                            state_next;
  logic                                    run;
  logic                                    flush;
  logic                                    soft_rst;
  logic                                    frame_end;
  logic                                    boundary;
  logic                                    cmd_go;
  logic                                    sched_due;
  logic                                    dwell_expired;
  logic                                    advance;
  logic                                    cmd_taken;
  logic                                    sched_taken;
  logic         [                     2:0] cmd_target;
  logic         [                     2:0] sched_target;
  logic                                    cmd_err;
  logic                                    empty_err;
  logic                                    save_busy;
  logic                                    restore_busy;
  logic         [           NUM_PAIRS-1:0] clip_event;
  logic         [           NUM_PAIRS-1:0] clip_active;
  logic         [         NUM_CLASSES-1:0] sat_event;
  logic         [NUM_PAIRS-1:0][CLIP_COUNT_W-1:0] clip_count;
  logic         [                     1:0] mode_req;
  logic         [                     1:0] mode_active;
  logic         [NUM_PAIRS-1:0][DESKEW_W-1:0] deskew;
  logic         [NUM_PAIRS-1:0][1:0] lane_map;
  coef_addr_t                              coef_addr;
  logic                                    access_accept;
  logic                                    access_addr_ok;
  logic                                    access_we;
  lms_coef_t                               access_wdata;
  lms_coef_t                               access_limit_max;
  lms_coef_t                               access_limit_min;

  assign rst_n            = tb.dut.i_rst_n;
  assign psel             = tb.dut.i_psel;
  assign penable          = tb.dut.i_penable;
  assign pwrite           = tb.dut.i_pwrite;
  assign paddr            = tb.dut.i_paddr;
  assign pwdata           = tb.dut.i_pwdata;
  assign pstrb            = tb.dut.i_pstrb;
  assign pready           = tb.dut.o_pready;
  assign pslverr          = tb.dut.o_pslverr;
  assign state            = tb.dut.state;
  assign state_next       = tb.dut.u_sequencer.state_nxt;
  assign run              = tb.dut.run;
  assign flush            = tb.dut.flush;
  assign soft_rst         = tb.dut.soft_rst;
  assign frame_end        = tb.dut.frame_end;
  assign boundary         = tb.dut.u_sequencer.boundary;
  assign cmd_go           = tb.dut.cmd_go;
  assign sched_due        = tb.dut.u_sequencer.sched_due;
  assign dwell_expired    = tb.dut.u_sequencer.dwell_expired;
  assign advance          = tb.dut.u_sequencer.advance;
  assign cmd_taken        = tb.dut.cmd_taken;
  assign sched_taken      = tb.dut.sched_taken;
  assign cmd_target       = tb.dut.cmd_target;
  assign sched_target     = tb.dut.sched_target;
  assign cmd_err          = tb.dut.cmd_err;
  assign empty_err        = tb.dut.empty_err;
  assign save_busy        = tb.dut.save_busy;
  assign restore_busy     = tb.dut.restore_busy;
  assign clip_event       = tb.dut.clip_event;
  assign clip_active      = tb.dut.clip_active;
  assign sat_event        = tb.dut.sat_event;
  assign clip_count       = tb.dut.u_regfile.u_regs_core.clip_count_r;
  assign mode_req         = tb.dut.mode_req;
  assign mode_active      = tb.dut.mode_active;
  assign deskew           = tb.dut.deskew;
  assign lane_map         = tb.dut.lane_map;
  assign coef_addr        = tb.dut.acc_addr;
  assign access_accept    = tb.dut.u_lms_engine.u_access.accept;
  assign access_addr_ok   = tb.dut.u_lms_engine.u_access.addr_ok;
  assign access_we        = tb.dut.u_lms_engine.u_access.i_acc_we;
  assign access_wdata     = tb.dut.u_lms_engine.u_access.wdata_sat;
  assign access_limit_max = tb.dut.u_lms_engine.u_access.limit_max;
  assign access_limit_min = tb.dut.u_lms_engine.u_access.limit_min;

  // ===========================================================================
  // APB events
  // ===========================================================================
  logic setup;
  logic done;
  logic write_ok;
  logic coef_done;
  logic w1c_address;
  logic status_clear_on_set;

  assign setup = psel && !penable;
  assign done = psel && penable && pready;
  assign write_ok = done && pwrite && !pslverr;
  assign coef_done = done && paddr == ADDR_COEF_DATA;

  always_comb begin
    w1c_address = paddr == ADDR_STATUS || paddr == ADDR_TIM_STATUS ||
                  paddr == ADDR_STORE_STATUS;
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      if (paddr == ADDR_WIN_STATUS + APB_ADDR_W'(pair) * WIN_PAIR_STRIDE) w1c_address = 1'b1;
    end
  end

  assign status_clear_on_set = write_ok && paddr == ADDR_STATUS &&
      ((pstrb[0] && |(clip_event & pwdata[NUM_PAIRS-1:0])) ||
       (pstrb[1] && |(sat_event & pwdata[8+:NUM_CLASSES])) ||
       (pstrb[2] && cmd_err && pwdata[16]));

  // ===========================================================================
  // Testbench history
  // ===========================================================================
  // The power-up state is random, so nothing is sampled before the first
  // hard reset has been seen.
  bit                 armed;
  bit                 rst_n_prev;
  bit                 soft_rst_prev;
  bit [NUM_PAIRS-1:0] clip_active_prev;
  bit                 coef_soft_rst;
  bit                 coef_flush;
  bit                 coef_reset;
  bit                 coef_range;

  initial begin
    armed            = 1'b0;
    rst_n_prev       = 1'b0;
    soft_rst_prev    = 1'b0;
    clip_active_prev = '0;
    coef_soft_rst    = 1'b0;
    coef_flush       = 1'b0;
    coef_reset       = 1'b0;
    coef_range       = 1'b0;
  end

  always @(posedge i_clk) begin
    if (!rst_n) armed <= 1'b1;
    rst_n_prev       <= rst_n;
    soft_rst_prev    <= soft_rst;
    clip_active_prev <= clip_active;
    if (setup && paddr == ADDR_COEF_DATA) begin
      coef_soft_rst <= soft_rst;
      coef_flush    <= !soft_rst && flush;
      coef_reset    <= !soft_rst && !flush && !run;
      coef_range    <= !soft_rst && run && !save_busy && !restore_busy;
    end
  end

  // ===========================================================================
  // LMS clamps of any lane
  // ===========================================================================
  // The lanes count in the same edge, so a change of a count is seen in that
  // edge or the next.
  int unsigned lms_upper_seen;
  int unsigned lms_lower_seen;
  logic        lms_upper;
  logic        lms_lower;

  initial begin
    lms_upper_seen = 0;
    lms_lower_seen = 0;
  end

  always @(posedge i_clk) begin
    lms_upper_seen <= apd_cover_pkg::lms_upper_count;
    lms_lower_seen <= apd_cover_pkg::lms_lower_count;
  end

  assign lms_upper = apd_cover_pkg::lms_upper_count != lms_upper_seen;
  assign lms_lower = apd_cover_pkg::lms_lower_count != lms_lower_seen;

  // ===========================================================================
  // Sequencer events
  // ===========================================================================
  logic live;
  logic entry_cmd;
  logic entry_sched;
  logic entry_dwell;
  logic any_clip_at_max;
  logic clip_window_end;
  logic mode_write_outside_silent;
  logic frame_sample;

  assign live = armed && rst_n;
  assign entry_cmd = cmd_taken && !cmd_err && !empty_err;
  assign entry_sched = sched_taken && !cmd_err && !empty_err;
  assign entry_dwell = advance;
  always_comb begin
    any_clip_at_max = 1'b0;
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      if (clip_event[pair] && clip_count[pair] == CLIP_COUNT_MAX) any_clip_at_max = 1'b1;
    end
  end
  assign clip_window_end = run && !soft_rst && |(clip_active_prev & ~clip_active);
  assign mode_write_outside_silent = write_ok && paddr == ADDR_CTRL && pstrb[0] &&
      pwdata[3:2] != mode_req && state != ST_SILENT;
  assign frame_sample = run && frame_end;

  // ===========================================================================
  // Data-mode fold, per slicer pair
  // ===========================================================================
  logic [NUM_PAIRS-1:0] fold_high;
  logic [NUM_PAIRS-1:0] fold_low;

  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_fold
    logic       enable;
    logic [1:0] pam16;
    eq_t  [1:0] level_in;
    eq_t  [1:0] level_out;

    assign enable    = tb.dut.u_slicer.g_pair[pair].u_pair.i_en;
    assign pam16     = tb.dut.u_slicer.g_pair[pair].u_pair.fin_pam16;
    assign level_in  = tb.dut.u_slicer.g_pair[pair].u_pair.fin_u;
    assign level_out = tb.dut.u_slicer.g_pair[pair].u_pair.fold_v;

    always_comb begin
      fold_high[pair] = 1'b0;
      fold_low[pair]  = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (enable && pam16[lane] && level_out[lane] != level_in[lane]) begin
          if (level_in[lane][EQ_W-1]) fold_low[pair] = 1'b1;
          else fold_high[pair] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Cover points C1 to C18
  // ===========================================================================
  covergroup cg_c1 @(posedge i_clk);
    cmd: coverpoint state_next iff (live && entry_cmd) {bins state[] = {[ST_SILENT : ST_RETRAIN]};}
    schedule: coverpoint state_next iff (live && entry_sched) {
      bins state[] = {[ST_SILENT : ST_RETRAIN]};
    }
    dwell: coverpoint state_next iff (live && entry_dwell) {bins state[] = {[ST_ECHO : ST_DATA]};}
  endgroup

  covergroup cg_c2 @(posedge i_clk);
    all_due: coverpoint (boundary && cmd_go && sched_due && dwell_expired) iff (live) {
      bins hit = {1'b1};
    }
  endgroup

  covergroup cg_c3 @(posedge i_clk);
    cmd_err: coverpoint cmd_err iff (live) {bins hit = {1'b1};}
    empty_err: coverpoint empty_err iff (live) {bins hit = {1'b1};}
  endgroup

  // Sampled at the falling edge before the first rising edge of the reset,
  // because the rising edge resets the state register that it would sample.
  covergroup cg_c4 with function sample (train_state_e reset_state);
    hard_reset: coverpoint reset_state {bins state[] = {[ST_SILENT : ST_RETRAIN]};}
  endgroup

  covergroup cg_c5 @(posedge i_clk);
    soft_reset: coverpoint state iff (live && soft_rst && !soft_rst_prev) {
      bins state[] = {[ST_SILENT : ST_RETRAIN]};
    }
  endgroup

  covergroup cg_c6 @(posedge i_clk);
    after_hard: coverpoint (setup && !rst_n_prev) iff (live) {bins hit = {1'b1};}
    after_soft: coverpoint (setup && soft_rst_prev && !soft_rst) iff (live) {bins hit = {1'b1};}
  endgroup

  covergroup cg_c7 @(posedge i_clk);
    in_reset: coverpoint (coef_done && pslverr && coef_reset) iff (live) {bins hit = {1'b1};}
    in_flush: coverpoint (coef_done && pslverr && coef_flush) iff (live) {bins hit = {1'b1};}
    in_soft_reset: coverpoint (coef_done && pslverr && coef_soft_rst) iff (live) {
      bins hit = {1'b1};
    }
    out_of_range: coverpoint (coef_done && pslverr && coef_range) iff (live) {bins hit = {1'b1};}
  endgroup

  covergroup cg_c8 @(posedge i_clk);
    read: coverpoint coef_addr.cls iff (live && coef_done && !pslverr && !pwrite) {
      bins cls[] = {[CLASS_ECHO : CLASS_DFE]};
    }
    write: coverpoint coef_addr.cls iff (live && coef_done && !pslverr && pwrite) {
      bins cls[] = {[CLASS_ECHO : CLASS_DFE]};
    }
  endgroup

  covergroup cg_c9 @(posedge i_clk);
    write_upper: coverpoint (access_accept && access_addr_ok && access_we &&
                             access_wdata == access_limit_max) iff (live) {
      bins hit = {1'b1};
    }
    write_lower: coverpoint (access_accept && access_addr_ok && access_we &&
                             access_wdata == access_limit_min) iff (live) {
      bins hit = {1'b1};
    }
    lms_upper: coverpoint lms_upper iff (live) {bins hit = {1'b1};}
    lms_lower: coverpoint lms_lower iff (live) {bins hit = {1'b1};}
  endgroup

  covergroup cg_c10 @(posedge i_clk);
    sat: coverpoint sat_event iff (live) {
      bins echo = {6'b000001};
      bins next = {6'b000010};
      bins ffe = {6'b000100};
      bins dfe = {6'b001000};
      bins window = {6'b010000};
      bins fext = {6'b100000};
    }
  endgroup

  covergroup cg_c11 @(posedge i_clk);
    clip_pair0: coverpoint clip_event[0] iff (live) {bins hit = {1'b1};}
    clip_pair1: coverpoint clip_event[1] iff (live) {bins hit = {1'b1};}
    clip_pair2: coverpoint clip_event[2] iff (live) {bins hit = {1'b1};}
    clip_pair3: coverpoint clip_event[3] iff (live) {bins hit = {1'b1};}
    window_end: coverpoint clip_window_end iff (live) {bins hit = {1'b1};}
    count_sat: coverpoint any_clip_at_max iff (live) {bins hit = {1'b1};}
  endgroup

  covergroup cg_c12 @(posedge i_clk);
    clear_on_set: coverpoint status_clear_on_set iff (live) {bins hit = {1'b1};}
  endgroup

  covergroup cg_c13 @(posedge i_clk);
    taken: coverpoint sched_taken iff (live) {bins hit = {1'b1};}
    write_when_taken: coverpoint (sched_taken && write_ok && paddr == ADDR_SCHED_CTRL) iff (live) {
      bins hit = {1'b1};
    }
  endgroup

  covergroup cg_c14 @(posedge i_clk);
    active: coverpoint mode_active iff (live && run) {
      bins mode_10g = {MODE_10G};
      bins mode_5g = {MODE_5G};
      bins mode_2g5 = {MODE_2G5};
    }
    outside_silent: coverpoint mode_write_outside_silent iff (live) {bins hit = {1'b1};}
  endgroup

  // sampled once per pair at every frame boundary
  covergroup cg_c15 with function sample (logic [DESKEW_W-1:0] pair_deskew);
    deskew: coverpoint pair_deskew {
      bins value[] = {[0 : 16]};
      bins above = {[17 : 31]};
    }
  endgroup

  // every permutation of the four lanes, lane 0 in bits 1:0
  covergroup cg_c16 @(posedge i_clk);
    permutation: coverpoint lane_map iff (live && frame_sample) {
      bins map[] = {8'h1B, 8'h1E, 8'h27, 8'h2D, 8'h36, 8'h39,
                    8'h4B, 8'h4E, 8'h63, 8'h6C, 8'h72, 8'h78,
                    8'h87, 8'h8D, 8'h93, 8'h9C, 8'hB1, 8'hB4,
                    8'hC6, 8'hC9, 8'hD2, 8'hD8, 8'hE1, 8'hE4};
    }
  endgroup

  covergroup cg_c17 @(posedge i_clk);
    strobe: coverpoint pstrb iff (live && write_ok && !w1c_address && paddr != ADDR_COEF_DATA) {
      bins pattern[] = {[0 : 15]};
    }
  endgroup

  covergroup cg_c18 @(posedge i_clk);
    above: coverpoint |fold_high iff (live) {bins hit = {1'b1};}
    below: coverpoint |fold_low iff (live) {bins hit = {1'b1};}
  endgroup

  cg_c1  u_c1 = new;
  cg_c2  u_c2 = new;
  cg_c3  u_c3 = new;
  cg_c4  u_c4 = new;
  cg_c5  u_c5 = new;
  cg_c6  u_c6 = new;
  cg_c7  u_c7 = new;
  cg_c8  u_c8 = new;
  cg_c9  u_c9 = new;
  cg_c10 u_c10 = new;
  cg_c11 u_c11 = new;
  cg_c12 u_c12 = new;
  cg_c13 u_c13 = new;
  cg_c14 u_c14 = new;
  cg_c15 u_c15 = new;
  cg_c16 u_c16 = new;
  cg_c17 u_c17 = new;
  cg_c18 u_c18 = new;

  bit rst_n_fall_prev;

  initial rst_n_fall_prev = 1'b0;

  always @(negedge i_clk) begin
    if (armed && rst_n_fall_prev && !rst_n) u_c4.sample(state);
    rst_n_fall_prev = rst_n;
  end

  always @(posedge i_clk) begin
    if (live && frame_sample) begin
      for (int pair = 0; pair < NUM_PAIRS; pair++) u_c15.sample(deskew[pair]);
    end
  end
endmodule

// The cover points live only in the coverage build, which adds this file to
// the testbench file list, so the ordinary builds stay as they are.
bind tb apd_cover u_cover (.i_clk(dut.i_clk));
bind apd_lms_lane apd_cover_lane u_cover_lane (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_sat  (o_sat),
    .i_low  (new_r[$bits(new_r)-1])
);
