// =============================================================================
// apd_apb_driver.svh : APB4 master for the register port
// =============================================================================

class apd_apb_txn;
  bit          write;
  int unsigned addr;
  int unsigned wdata;
  bit [3:0]    strb;
  bit [2:0]    prot;
  int          expect_err;      // -1 no expectation, otherwise 0 or 1

  // results
  int unsigned rdata;
  bit          err;
  bit          done;
  longint      access_cycle;    // first cycle of the access phase
  longint      end_cycle;       // cycle in which PREADY was seen
  int unsigned model_rdata;
  bit          model_err;
  bit          model_done;
  longint      model_done_cycle;

  function new(bit write, int unsigned addr, int unsigned wdata = 0, bit [3:0] strb = 4'hF,
               bit [2:0] prot = 3'b000, int expect_err = -1);
    this.write      = write;
    this.addr       = addr;
    this.wdata      = wdata;
    this.strb       = write ? strb : 4'h0;
    this.prot       = prot;
    this.expect_err = expect_err;
    done       = 1'b0;
    model_done = 1'b0;
  endfunction
endclass

class apd_apb_driver;
  typedef enum int {PHASE_IDLE, PHASE_SETUP, PHASE_ACCESS} phase_e;
  localparam int WAIT_LIMIT = 64;

  apd_apb_txn  queue [$];
  apd_apb_txn  current;
  phase_e      phase;
  int          wait_count;
  bit          hold;            // no new transfer starts while set

  // pins for the coming cycle
  bit          psel;
  bit          penable;
  bit          pwrite;
  bit [11:0]   paddr;
  bit [31:0]   pwdata;
  bit [3:0]    pstrb;
  bit [2:0]    pprot;

  function new();
    phase = PHASE_IDLE;
    hold  = 1'b0;
    idle_pins();
  endfunction

  function void idle_pins();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  endfunction

  function void push(apd_apb_txn txn);
    queue.push_back(txn);
  endfunction

  function bit busy();
    return phase != PHASE_IDLE || queue.size() != 0;
  endfunction

  // the cycle now ending is the setup phase of a transfer
  function bit in_setup();
    return phase == PHASE_SETUP;
  endfunction

  // the access phase begins in the cycle now ending
  function bit access_begins();
    return phase == PHASE_ACCESS && wait_count == 0;
  endfunction

  // sample the slave in the cycle now ending; returns the finished transfer
  function apd_apb_txn sample(longint cycle, bit pready, bit [31:0] prdata, bit pslverr);
    apd_apb_txn finished;
    finished = null;
    if (phase == PHASE_ACCESS) begin
      if (wait_count == 0) current.access_cycle = cycle;
      if (pready) begin
        current.rdata     = prdata;
        current.err       = pslverr;
        current.done      = 1'b1;
        current.end_cycle = cycle;
        finished          = current;
      end else if (++wait_count > WAIT_LIMIT) begin
        $fatal(1, "APB cycle %0d: no PREADY within %0d cycles at address 0x%03h",
               cycle, WAIT_LIMIT, current.addr);
      end
    end
    return finished;
  endfunction

  // advance the phase after sample(); sets the pins for the next cycle
  function void advance(bit finished);
    case (phase)
      PHASE_SETUP: begin
        phase      = PHASE_ACCESS;
        wait_count = 0;
      end
      PHASE_ACCESS: if (finished) phase = PHASE_IDLE;
      default: ;
    endcase
    if (phase == PHASE_IDLE && queue.size() != 0 && !hold) begin
      current = queue.pop_front();
      phase   = PHASE_SETUP;
    end

    if (phase == PHASE_IDLE) begin
      idle_pins();
    end else begin
      psel    = 1'b1;
      penable = (phase == PHASE_ACCESS);
      pwrite  = current.write;
      paddr   = current.addr[11:0];
      pwdata  = current.wdata;
      pstrb   = current.strb;
      pprot   = current.prot;
    end
  endfunction

  // drop everything, as at a hard reset of the port
  function void abort();
    queue.delete();
    phase = PHASE_IDLE;
    idle_pins();
  endfunction
endclass
