..
   ==========================================================================
   interface.rst : Apus-DSP ports, registers and access outcomes
   ==========================================================================

===========================
Apus-DSP Interface Datasheet
===========================

.. sectnum::

Top Level
=========

The top-level module is apd_top. It has one clock and one synchronous
active-low reset, which also resets the APB port. Section numbers refer to the
functional specification.

Parameters
----------

The canceller sizes are parameters of the top level so that tests can run at
reduced size. Both must be multiples of 16.

==========  =======  ===============================================
Parameter   Default  Meaning
==========  =======  ===============================================
ECHO_TAPS   192      dense echo taps per pair (16 to 192)
NEXT_TAPS   96       taps per NEXT path (16 to 96)
==========  =======  ===============================================

Ports
-----

The ports are listed below. Lane 0 of a pair carries the older symbol.

=============  =====  =================  ==========================================
Port           Dir    Width              Content
=============  =====  =================  ==========================================
i_clk          in     1                  400 MHz clock
i_rst_n        in     1                  synchronous active-low reset
i_adc          in     [4][2][10]         ADC words, signed, sampled when strobed
i_dac          in     [4][2][10]         DAC words sent this cycle, signed
o_sym_strobe   out    1                  cycle carries ADC and DAC words
o_soft         out    [4][2][8]          soft symbols after the crossbar, signed
o_hard         out    [4][2][4]          PAM16 index, or PAM2 in bit 0
o_soft_valid   out    1                  o_soft and o_hard carry symbols
o_pi_code      out    7                  phase-interpolator code
i_psel         in     1                  APB select
i_penable      in     1                  APB enable
i_pwrite       in     1                  APB write
i_paddr        in     12                 APB byte address
i_pwdata       in     32                 APB write data
i_pstrb        in     4                  APB byte strobes
i_pprot        in     3                  APB protection (not checked)
o_prdata       out    32                 APB read data
o_pready       out    1                  APB ready
o_pslverr      out    1                  APB error
=============  =====  =================  ==========================================

The array ports are packed, with the pair index outermost, so i_adc[p][l] is
lane l of pair p.

The integration must give an AFE loop latency of at least L_AFE = 24 symbols
from the cycle a DAC word is presented to the first ADC word that can carry
its echo (Section 5.5). The symbol strobe is a registered output; the AFE
presents its words in the strobed cycle.

Registers
=========

Access
------

The register file is an APB4 slave with 32-bit registers at word-aligned byte
addresses. Accesses to every register except COEF_DATA complete without wait
states. Read data is taken in the setup cycle of the access (PSEL high,
PENABLE low), so a live value such as GAINn, OFFSETn, STATE or SYMBOL_COUNT is
the value held in that cycle. A write takes effect in the clock after the
access completes. Setting CTRL.SOFT_RST stops o_soft_valid from that clock,
and the datapath reset follows one clock later.

PSTRB masks the bytes of a write to a read-write register and of a W1C clear
of STATUS. CMD.GO and SCHED_CTRL.ARMED sit in byte 3. COEF_DATA ignores PSTRB.
An access to an unmapped or misaligned address, a write to a read-only
register, and the COEF_DATA cases of Section 7.6 of the functional
specification end with PSLVERR and have no effect. PPROT is not checked.

The soft reset clears STATUS and the clip counters and holds them at zero
while SOFT_RST is set. It keeps CMD and SCHED_CTRL, so a pending command or
schedule is taken at the first frame boundary after the flush. A command or
schedule that names the current state enters it again and restarts its dwell
and AGC frame counts.

Map
---

The registers are listed below. RW registers read back what was written,
except where the table says otherwise.

======  ==============  ======  ===========================================================
Offset  Name            Access  Fields (reset value)
======  ==============  ======  ===========================================================
0x000   ID              RO      0x41500100
0x004   CTRL            RW      0 SOFT_RST (0), 1 FREEZE (0), 3:2 MODE (0), 4 MASTER (0)
0x008   STATE           RO      2:0 STATE, 5:4 MODE_ACTIVE, 8 FLUSH
0x00C   CMD             RW      2:0 TARGET (0), 31 GO (0), GO clears when taken
0x010   SCHED_CTRL      RW      2:0 TARGET (0), 31 ARMED (0), ARMED clears when taken
0x014   SCHED_SYMBOL    RW      31:0 symbol count (0)
0x018   SYMBOL_COUNT    RO      31:0 symbols since the flush ended
0x020   DWELL0..5       RW      15:0 frames (0), one register per state at 0x020 + 4 s
0x040   STEP0..5        RW      4:0 MU_TRAIN (8), 12:8 MU_TRACK (12), 20:16 LEAK (0),
                                one register per class at 0x040 + 4 c
0x060   GAIN_INIT       RW      13:0 (0x0800)
0x064   AGC_CTRL        RW      4:0 AGC_SHIFT (8), 31:16 AGC_DWELL frames (256)
0x068   OFFSET_CTRL     RW      3:0 SHIFT (10)
0x06C   CLIP_WINDOW     RW      15:0 enabled cycles (64)
0x070   SOFT_SCALE      RW      7:0 (64)
0x074   PI_CODE         RW      6:0 manual code (0)
0x078   DESKEW          RW      4:0, 12:8, 20:16, 28:24 symbols for pairs 0 to 3 (0)
0x07C   LANE_MAP        RW      2 bits per output lane, lane 0 in 1:0 (0xE4)
0x080   STATUS          W1C     3:0 CLIP per pair, 13:8 SAT per class, 16 CMD_ERR
0x084   CLIP_COUNT0..3  RO      15:0 per pair at 0x084 + 4 p
0x0A0   GAIN0..3        RO      13:0 current gain per pair at 0x0A0 + 4 p
0x0B0   OFFSET0..3      RO      15:0 current offset per pair, sign-extended
0x0C0   COEF_ADDR       RW      18:16 CLASS, 13:12 PAIR, 11:10 PATH, 9:0 TAP (0)
0x0C4   COEF_DATA       RW      stored coefficient, sign-extended (Section 7.6)
0x100   DFE_TAP         RO      64 registers at 0x100 + 4 (16 p + k - 1), k = 1 to 16,
                                filter value b_k sign-extended
======  ==============  ======  ===========================================================

The class numbers are 0 dense echo, 1 NEXT, 2 FFE, 3 DFE, 4 window and 5
FEXT. Classes 4 and 5 are not built yet, and an access to them ends with
PSLVERR. For NEXT, PAIR is the victim and PATH the index of the disturber
among the other pairs in ascending order. DFE taps are numbered 1 to 16.

Requests That Meet
==================

Where two requests meet on one register or resource in one cycle, the outcome
is as follows.

=========================================  ===========================================
Case                                       Outcome
=========================================  ===========================================
STATUS bit set by hardware and cleared by  the bit stays set
a W1C write in one cycle
CMD written while a command is pending     the new command replaces the old one
SCHED_CTRL written in the cycle the        the write wins; the new value stands
schedule is taken
Command, schedule and dwell expiry due at  command first, then schedule, then dwell
one frame boundary
COEF_DATA access and an LMS update in one  the access replaces the update
lane slot
Two SRAM accesses of the history store     never happen; each has its own slot
CTRL.SOFT_RST written during a COEF_DATA   the access ends with PSLVERR, no effect
access
=========================================  ===========================================
