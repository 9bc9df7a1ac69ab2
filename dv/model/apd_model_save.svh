// =============================================================================
// apd_model_save.svh : save store and fast retrain of the model
// =============================================================================

typedef class apd_model;

// =============================================================================
// Store registers
// =============================================================================
localparam int unsigned REG_ADDR_STORE_CMD    = 'h3C0;
localparam int unsigned REG_ADDR_RETRAIN_CTRL = 'h3C4;
localparam int unsigned REG_ADDR_STORE_STATUS = 'h3C8;
localparam int unsigned REG_ADDR_STORE_COUNT  = 'h3CC;
localparam int unsigned REG_ADDR_STORE_CYCLES = 'h3D0;

localparam int BANK_COUNT          = 3;
localparam int WORD_FIELDS         = 12;
localparam int STORE_LANES_MAX     = 8 * ECHO_BLOCKS_FULL + 24 * NEXT_BLOCKS_FULL + 128;
localparam int RETRAIN_DWELL_RESET = 64;
localparam int STORE_COUNT_MASK    = 'hFFFF;
// A save completes at the end of the second clock after its last boundary,
// so the count starts at three in the clock of that boundary.
localparam int SAVE_TAIL_CLOCKS    = 3;

class apd_model_store;

  apd_model model;

  // ===========================================================================
  // Registers
  // ===========================================================================
  bit          save_go;
  int          retrain_mode;
  int          retrain_dwell;
  bit          empty_err;
  bit          save_abort;
  bit          restore_abort;
  bit          valid      [BANK_COUNT];
  int          retrain_count;
  int          save_count;
  int          save_cycles;
  int          restore_cycles;

  // ===========================================================================
  // Banks: coefficient fields by lane and phase, and the header
  // ===========================================================================
  int          field      [BANK_COUNT][STORE_LANES_MAX][FRAME_CYCLES];
  int          lag        [BANK_COUNT][NUM_PAIRS][WIN_ENGINES];
  int          gain       [BANK_COUNT][NUM_PAIRS];
  int          offset     [BANK_COUNT][NUM_PAIRS];
  int unsigned deskew     [BANK_COUNT];
  int unsigned lane_map   [BANK_COUNT];
  int          pi_code    [BANK_COUNT];
  int          tim_wrap   [BANK_COUNT];
  int          tim_phase  [BANK_COUNT];
  int          tim_ref    [BANK_COUNT];
  int          tim_origin [BANK_COUNT];
  int          tim_integ  [BANK_COUNT];

  // ===========================================================================
  // Transfers
  // ===========================================================================
  int          num_lanes;
  int          groups;
  bit          saving;
  int          save_bank;
  int          save_frame;
  int          save_tail;
  longint      save_start;
  bit          restoring;
  bit          restore_fresh;
  int          restore_bank;
  int          restore_frame;
  longint      restore_start;
  longint      clock_index;
  longint      header_clock;
  int          accesses_ended;

  // values held in the current enabled cycle, for the header of a save
  int          held_gain   [NUM_PAIRS];
  int          held_offset [NUM_PAIRS];
  int          held_lag    [NUM_PAIRS][WIN_ENGINES];
  int          held_shadow [NUM_PAIRS];

  function new(apd_model owner);
    model = owner;
    num_lanes = 8 * (model.num_echo_taps / BLOCK_TAPS) + 24 * (model.num_next_taps / BLOCK_TAPS) +
                128;
    groups    = (num_lanes + WORD_FIELDS - 1) / WORD_FIELDS;
    save_go        = 0;
    retrain_mode   = 0;
    retrain_dwell  = RETRAIN_DWELL_RESET;
    empty_err      = 0;
    save_abort     = 0;
    restore_abort  = 0;
    retrain_count  = 0;
    save_count     = 0;
    save_cycles    = 0;
    restore_cycles = 0;
    saving         = 0;
    restoring      = 0;
    restore_fresh  = 0;
    save_tail      = 0;
    clock_index    = 0;
    header_clock   = -1;
    accesses_ended = 0;
    foreach (valid[b]) valid[b] = 0;
    foreach (field[b, l, f]) field[b][l][f] = 0;
  endfunction

  function int frames();
    return groups + 1;
  endfunction

  function bit busy();
    return saving || restoring;
  endfunction

  // window changes wait from the write of SAVE_GO to the end of the transfer
  function bit holds_windows();
    return save_go || saving || restoring;
  endfunction

  // SAVE_GO, SAVE_BUSY or RESTORE_BUSY as held in the cycle
  function bit holds_walk();
    return save_go || saving || restoring;
  endfunction

  // ===========================================================================
  // Lanes of the build and the tap each reads in the current enabled cycle
  // ===========================================================================
  function bit lane_tap(input int l, output int cls, output int pair, output int path,
                        output int tap);
    int index;
    int echo_blocks;
    int next_blocks;
    int canc_phase;
    int eq_phase;
    int block;
    int parity;
    int engine;
    int slot;
    int k;
    echo_blocks = model.num_echo_taps / BLOCK_TAPS;
    next_blocks = model.num_next_taps / BLOCK_TAPS;
    canc_phase  = (model.cycle - CANC_ERR_LAT) & (FRAME_CYCLES - 1);
    eq_phase    = model.cycle & (FRAME_CYCLES - 1);
    index       = l;
    path        = 0;
    parity      = index & 1;

    if (index < 8 * echo_blocks) begin
      cls   = ECHO_CLASS;
      pair  = index / (2 * echo_blocks);
      block = (index % (2 * echo_blocks)) / 2;
      tap   = BLOCK_TAPS * block + 2 * canc_phase + parity;
      return 1;
    end
    index -= 8 * echo_blocks;

    if (index < 24 * next_blocks) begin
      cls   = NEXT_CLASS;
      pair  = index / (6 * next_blocks);
      path  = (index / (2 * next_blocks)) % OTHER_PAIRS;
      block = (index % (2 * next_blocks)) / 2;
      tap   = BLOCK_TAPS * block + 2 * canc_phase + parity;
      return 1;
    end
    index -= 24 * next_blocks;

    if (index < 16) begin
      cls   = FFE_CLASS;
      pair  = index / 4;
      block = (index % 4) / 2;
      tap   = BLOCK_TAPS * block + 2 * eq_phase + parity;
      return tap < FFE_TAPS;
    end
    index -= 16;

    if (index < 8) begin
      cls  = DFE_CLASS;
      pair = index / 2;
      tap  = 2 * eq_phase + parity;
      if (tap == 0) tap = DFE_TAPS;
      return 1;
    end
    index -= 8;

    if (index < 80) begin
      cls    = WINDOW_CLASS;
      pair   = index / 20;
      block  = (index % 4) / 2;
      engine = role_engine(pair, (index % 20) / 4);
      slot   = model.window.lane_slot(model.window.lag[pair][engine], parity);
      k      = BLOCK_TAPS * block + 2 * slot + parity;
      tap    = WIN_TAP_STRIDE * engine + k;
      return k < WIN_TAPS;
    end
    index -= 80;

    cls  = FEXT_CLASS;
    pair = index / 6;
    path = (index % 6) / 2;
    tap  = 2 * canc_phase + parity;
    return 1;
  endfunction

  // role slots 0 to 3 are the active engines in ascending order, slot 4 the shadow
  function int role_engine(input int p, input int slot);
    int shadow;
    shadow = model.window.shadow[p];
    if (slot == WIN_ACTIVE) return shadow;
    return (slot < shadow) ? slot : slot + 1;
  endfunction

  // ===========================================================================
  // Enabled cycle: capture or write the group of the current frame
  // ===========================================================================
  function void begin_cycle();
    for (int p = 0; p < NUM_PAIRS; p++) begin
      held_gain[p]   = model.gain[p];
      held_offset[p] = model.offset[p];
      held_shadow[p] = model.window.shadow[p];
      for (int w = 0; w < WIN_ENGINES; w++) held_lag[p][w] = model.window.lag[p][w];
    end
  endfunction

  function void stage();
    int phase;
    int first;
    int cls;
    int pair;
    int path;
    int tap;
    int value;
    phase = model.frame_phase();

    if (saving && save_tail == 0 && save_frame >= 1) begin
      first = WORD_FIELDS * (save_frame - 1);
      for (int l = first; l < first + WORD_FIELDS && l < num_lanes; l++)
        field[save_bank][l][phase] = lane_tap(l, cls, pair, path, tap) ?
                                     model.get_coef(cls, pair, path, tap) : 0;
    end

    if (restoring && restore_frame >= 1) begin
      first = WORD_FIELDS * (restore_frame - 1);
      for (int l = first; l < first + WORD_FIELDS && l < num_lanes; l++)
        if (lane_tap(l, cls, pair, path, tap)) begin
          value = int'(sat_signed(longint'(field[restore_bank][l][phase]),
                                  model.stored_width(cls, tap)));
          model.push_write(cls, pair, path, tap, value);
        end
    end
  endfunction

  // ===========================================================================
  // Frame boundary, after the sequencer
  // ===========================================================================
  function void start_restore(input int bank);
    if (model.access_busy || model.access_served_now()) begin
      model.finish_access(1);
      accesses_ended++;
    end
    restoring     = 1;
    restore_fresh = 1;
    restore_bank  = bank;
    restore_frame = 0;
    restore_start = clock_index;
    retrain_count = (retrain_count + 1) & STORE_COUNT_MASK;
    $display("STORE restore of bank %0d starts at enabled cycle %0d", bank, model.cycle);
  endfunction

  // the state leaves 6, or a new restore replaces this one, at a boundary
  function void stop_restore(input bit aborted);
    if (!restore_fresh && restore_frame == 0) apply_header();
    if (!restore_fresh && restore_frame == groups) begin
      restore_cycles = saturate(clock_index - restore_start);
      aborted        = 0;
    end
    restoring     = 0;
    restore_fresh = 0;
    if (aborted) restore_abort = 1;
    $display("STORE restore stopped at enabled cycle %0d, frame %0d", model.cycle, restore_frame);
  endfunction

  function void boundary(input int held_mode);
    bit busy_here;
    busy_here = saving || restoring;

    if (saving && save_tail == 0) begin
      if (save_frame == groups) save_tail = SAVE_TAIL_CLOCKS;
      else save_frame++;
    end

    if (restoring && restore_fresh) begin
      restore_fresh = 0;
    end else if (restoring) begin
      if (restore_frame == 0) apply_header();
      if (restore_frame == groups) begin
        restoring      = 0;
        restore_cycles = saturate(clock_index - restore_start);
        $display("STORE restore completes at enabled cycle %0d", model.cycle);
      end else begin
        restore_frame++;
      end
    end

    if (save_go && !busy_here && !model.access_busy) begin
      save_go    = 0;
      saving     = 1;
      save_bank  = held_mode;
      save_frame = 0;
      save_tail  = 0;
      save_start = clock_index;
      valid[save_bank] = 0;
      for (int p = 0; p < NUM_PAIRS; p++) begin
        gain[save_bank][p]   = held_gain[p];
        offset[save_bank][p] = held_offset[p];
        for (int r = 0; r < WIN_ENGINES; r++)
          lag[save_bank][p][r] = held_lag[p][held_role_engine(p, r)];
      end
      $display("STORE save into bank %0d starts at enabled cycle %0d", save_bank, model.cycle);
      deskew[save_bank]   = model.deskew_word;
      lane_map[save_bank] = model.lane_map_word;
      pi_code[save_bank]    = model.tim.code;
      tim_wrap[save_bank]   = model.tim.wrap_count;
      tim_phase[save_bank]  = model.tim.phase_count;
      tim_ref[save_bank]    = model.tim.phase_ref;
      tim_origin[save_bank] = model.tim.split_origin;
      tim_integ[save_bank]  = model.tim.integrator;
    end
  endfunction

  function int held_role_engine(input int p, input int slot);
    if (slot == WIN_ACTIVE) return held_shadow[p];
    return (slot < held_shadow[p]) ? slot : slot + 1;
  endfunction

  function int saturate(input longint count);
    return (count > 'hFFFF) ? 'hFFFF : int'(count);
  endfunction

  // header of the bank written back at the boundary that ends frame 0
  function void apply_header();
    int engine;
    header_clock        = clock_index;
    if (model.master) model.pi_code = pi_code[restore_bank];
    model.tim.restore(pi_code[restore_bank], tim_wrap[restore_bank], tim_phase[restore_bank],
                      tim_ref[restore_bank], tim_origin[restore_bank], tim_integ[restore_bank]);
    model.deskew_word   = deskew[restore_bank];
    model.lane_map_word = lane_map[restore_bank];
    for (int p = 0; p < NUM_PAIRS; p++) begin
      model.load_gain(p, gain[restore_bank][p]);
      model.offset[p] = offset[restore_bank][p];
      model.window.cancel_move(p);
      for (int r = 0; r < WIN_ENGINES; r++) begin
        engine = role_engine(p, r);
        model.window.manual_pending[p][engine] = 0;
        model.window.place(p, engine, lag[restore_bank][p][r], WIN_FILL_CLEAR);
      end
    end
  endfunction

  // ===========================================================================
  // Every clock: completion of a save, clock count
  // ===========================================================================
  function void end_of_clock();
    if (saving && save_tail != 0) begin
      save_tail--;
      if (save_tail == 0) begin
        saving           = 0;
        valid[save_bank] = 1;
        save_count       = (save_count + 1) & STORE_COUNT_MASK;
        save_cycles      = saturate(clock_index - save_start);
        $display("STORE save into bank %0d completes, %0d clock cycles", save_bank, save_cycles);
      end
    end
    clock_index++;
  endfunction

  // soft reset: transfers stop, banks and registers are kept
  function void soft_reset();
    if (saving) save_abort = 1;
    if (restoring) restore_abort = 1;
    if (busy()) $display("STORE transfer stopped by the soft reset");
    saving        = 0;
    save_tail     = 0;
    restoring     = 0;
    restore_fresh = 0;
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================
  static function bit reg_readable(input int unsigned addr);
    return addr >= REG_ADDR_STORE_CMD && addr <= REG_ADDR_STORE_CYCLES && addr % 4 == 0;
  endfunction

  static function bit reg_writable(input int unsigned addr);
    return addr == REG_ADDR_STORE_CMD || addr == REG_ADDR_RETRAIN_CTRL ||
           addr == REG_ADDR_STORE_STATUS;
  endfunction

  function int unsigned status_word();
    return {21'd0, restore_abort, save_abort, empty_err, 2'd0, restoring, saving, 1'b0, valid[2],
            valid[1], valid[0]};
  endfunction

  function int unsigned read_reg(input int unsigned addr);
    case (addr)
      REG_ADDR_STORE_CMD:    return {save_go, 31'd0};
      REG_ADDR_RETRAIN_CTRL: return {retrain_dwell[15:0], 14'd0, retrain_mode[1:0]};
      REG_ADDR_STORE_STATUS: return status_word();
      REG_ADDR_STORE_COUNT:  return {save_count[15:0], retrain_count[15:0]};
      REG_ADDR_STORE_CYCLES: return {restore_cycles[15:0], save_cycles[15:0]};
      default:               return 0;
    endcase
  endfunction

  function void write_reg(input int unsigned addr, input int unsigned data, input bit [3:0] strb);
    int unsigned value;
    case (addr)
      REG_ADDR_STORE_CMD: begin
        value   = win_merge({save_go, 31'd0}, data, strb, 'h8000_0000);
        save_go = value[31];
      end
      REG_ADDR_RETRAIN_CTRL: begin
        value = win_merge({retrain_dwell[15:0], 14'd0, retrain_mode[1:0]}, data, strb,
                          'hFFFF_0003);
        retrain_mode  = int'(value[1:0]);
        retrain_dwell = int'(value[31:16]);
      end
      REG_ADDR_STORE_STATUS: begin
        value = win_merge(0, data, strb, 'h0000_0700);
        if (value[8]) empty_err = 0;
        if (value[9]) save_abort = 0;
        if (value[10]) restore_abort = 0;
      end
      default: ;
    endcase
  endfunction

endclass
