..
   ==========================================================================
   interface.rst : Apus-DSP ports, registers and access outcomes
   ==========================================================================

============================
Apus-DSP Interface Datasheet
============================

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

On the master the AFE must apply a code that o_pi_code first carries in
strobed cycle s to the ADC words presented in strobed cycle s + 3 and later.
The replica follows every code step from exactly those words on.

On the master the loop latency should exceed L_AFE by at least 2 symbols.
A sampling phase that moves later by up to half a UI brings the front of the
echo pulse ahead of canceller lag 0, where no tap reaches it, and the margin
keeps it inside the dense echo span.

Port Timing
-----------

Every port is synchronous to i_clk. The budget below is given as a fraction
of the clock period T and applies to the top-level ports and to the ports of
every unit that is laid out on its own. Input delays are measured from the
clock edge at the driving register, output delays are the time the receiver
needs after the port.

==================  ========  ========
Delay               Maximum   Minimum
==================  ========  ========
Input (i_*)         0.20 T    0.05 T
Output (o_*)        0.20 T    0
==================  ========  ========

At 400 MHz this leaves 2.0 ns from an input to the first register and from
the last register to an output.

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
and the datapath reset follows one clock later. Clearing it releases the
datapath reset one clock later in the same way, so the flush begins in the
second clock after the access completes.

PSTRB masks the bytes of a write to a read-write register and of every W1C
clear (STATUS, WIN_STATUS, TIM_STATUS and STORE_STATUS). CMD.GO,
SCHED_CTRL.ARMED and WIN_CMD.GO sit in byte 3.
COEF_DATA ignores PSTRB. An access to an unmapped or misaligned address, a
write to a read-only register, and the COEF_DATA cases of Section 7.6 of the
functional specification end with PSLVERR and have no effect. PPROT is not
checked.

The soft reset clears STATUS and the clip counters and holds them at zero
while SOFT_RST is set. It keeps CMD and SCHED_CTRL, so a pending command or
schedule is taken at the first frame boundary after the flush. A command or
schedule that names the current state enters it again and restarts its dwell
count and its AGC windows.

The AGC moves GAINn in the equalizer state only, in windows of AGC_DWELL
frames (Section 8.3 of the functional specification). A slave has the first
window of the state and, with TIM_CTRL.ENABLE set, a second one from frame
RESTART. On the master the window restarts at every step of the PI code, and
an update made after the first AGC_DWELL frames of the state moves the gain
sixteen times more slowly, in sixteenths of an LSB that GAINn does not show.

The soft reset also clears WIN_STATUS and holds it at zero while SOFT_RST is
set. The placer registers, WIN_CTRL.LOCK, WIN_CMD and the pending manual
placements are kept, and a pending command or placement is taken after the
flush as CMD is.

Map
---

The registers are listed below. RW registers read back what was written,
except where the table says otherwise.

======  ==============  ======  ===========================================================
Offset  Name            Access  Fields (reset value)
======  ==============  ======  ===========================================================
0x000   ID              RO      0x41500100
0x004   CTRL            RW      0 SOFT_RST (0), 1 FREEZE (0), 3:2 MODE (0), 4 MASTER (0)
0x008   STATE           RO      2:0 STATE, 5:4 MODE_ACTIVE, 8 FLUSH, 12 READY,
                                19:16 REF_LOCK per pair
0x00C   CMD             RW      2:0 TARGET (0), 31 GO (0), GO clears when taken
0x010   SCHED_CTRL      RW      2:0 TARGET (0), 31 ARMED (0), ARMED clears when taken
0x014   SCHED_SYMBOL    RW      31:0 symbol count (0)
0x018   SYMBOL_COUNT    RO      31:0 symbols since the flush ended
0x020   DWELL0..5       RW      15:0 frames (0), one register per state at 0x020 + 4 s
0x040   STEP0..5        RW      4:0 MU_TRAIN (8), 12:8 MU_TRACK (12), 20:16 LEAK (0),
                                one register per class at 0x040 + 4 c; LEAK 0 is off,
                                L leaks 2^-max(L, 12) of a tap per update on average
0x060   GAIN_INIT       RW      13:0 (0x0800)
0x064   AGC_CTRL        RW      4:0 AGC_SHIFT (8), 15:5 RESTART frames (768),
                                31:16 AGC_DWELL frames (256)
0x068   OFFSET_CTRL     RW      3:0 SHIFT (10)
0x06C   CLIP_WINDOW     RW      15:0 enabled cycles (64)
0x070   SOFT_SCALE      RW      7:0 (64)
0x074   PI_CODE         RW      6:0 manual code (0), loaded into the PI code when written
0x078   DESKEW          RW      4:0, 12:8, 20:16, 28:24 symbols for pairs 0 to 3 (0)
0x07C   LANE_MAP        RW      2 bits per output lane, lane 0 in 1:0 (0xE4)
0x080   STATUS          W1C     3:0 CLIP per pair, 13:8 SAT per class, 16 CMD_ERR,
                                17 READY_TIMEOUT, 23:20 REF_LOSS per pair
0x084   CLIP_COUNT0..3  RO      15:0 per pair at 0x084 + 4 p
0x0A0   GAIN0..3        RO      13:0 current gain per pair at 0x0A0 + 4 p
0x0B0   OFFSET0..3      RO      15:0 current offset per pair, sign-extended
0x0C0   COEF_ADDR       RW      18:16 CLASS, 13:12 PAIR, 11:10 PATH, 9:0 TAP (0)
0x0C4   COEF_DATA       RW      stored coefficient, sign-extended (Section 7.6)
0x0D0   REF_CTRL        RW      0 ENABLE (0), 11:8 WINDOW (8), 23:16 LOCK_LEVEL (8),
                                31:24 LOSS_LEVEL (64)
0x0D4   READY_CTRL      RW      0 ENABLE (0), 31:16 FRAMES (64)
0x0D8   READY_MSE       RW      19:0 MSE level, LSB 2^-16 unit^2 (16384)
0x0DC   READY_LIMIT     RW      15:0 frames after the equalizer entry, 0 is off (0)
0x0E0   GATE_CTRL       RW      3:0 SHIFT (0), 0 is off
0x0E4   GATE_MSE        RW      19:0 MSE level, LSB 2^-16 unit^2 (0xFFFFF)
0x100   DFE_TAP         RO      64 registers at 0x100 + 4 (16 p + k - 1), k = 1 to 16,
                                filter value b_k sign-extended
0x200   PLACER_CTRL     RW      0 ENABLE (0), 15:8 DWELL frames (32), 23:16 SWEEP_DWELL
                                frames (8), 31:24 SHADOW_DWELL frames (64)
0x204   PLACER_THRESH   RW      23:0 bin energy level (4096)
0x208   PLACER_KEEP     RW      15:0 window magnitude level (256)
0x20C   PLACER_MISC     RW      3:0 SHIFT (6), 11:8 HOLD passes (2)
0x210   WIN_CMD         RW      2:0 DST (0), 6:4 SRC (0), 9:8 PAIR (0), 13:12 OP (0),
                                31 GO (0), GO clears when taken
0x214   FEXT_CTRL       RW      15:0 DWELL frames at the FEXT training step (256)
0x220   MON_CTRL        RW      4:0 MSE_W (10), 8 AUTO (0), 9 DETECT (1), 15:12 DET_W (10),
                                31:16 DET_START frames (64)
0x224   MON_REF         RW      19:0 reference MSE for the margin (11115)
0x228   MON_STATUS      RO      0 DONE, 1 SKEW_ERR, 2 LANE_ERR, 3 APPLIED, 4 BUSY
0x22C   MON_LANES       RO      1:0, 3:2, 5:4, 7:6 partner lane found on pairs 0 to 3
0x230   MON_SKEW        RO      4:0, 12:8, 20:16, 28:24 deskew found for pairs 0 to 3
0x240   WIN_LAGp_w      RW      9:0 start lag of engine w of pair p at 0x240 + 0x40 p + 4 w,
                                w = 0 to 4; reads the lag in use, a write requests a
                                manual placement (reset 192 + 24 w)
0x254   WIN_CTRLp       RW      4:0 LOCK per engine (0); read-only 10:8 SHADOW,
                                20:16 SETTLING per engine, 24 MOVE_BUSY, 30:28 VICTIM
                                (valid while MOVE_BUSY is set), at 0x254 + 0x40 p
0x258   WIN_STATUSp     W1C     0 CMD_ERR, 1 MOVE_CANCEL; read-only 31:16 MOVE_COUNT
                                (swaps, wraps), at 0x258 + 0x40 p
0x260   PLACER_BINp_i   RO      5:0 BIN, 31:8 ENERGY (saturated) of the i-th kept bin
                                of the last pass, i = 0 to 3, at 0x260 + 0x40 p + 4 i
0x340   MSEp            RO      19:0 MSE of pair p at 0x340 + 8 p, LSB 2^-16 unit^2
0x344   MARGINp         RO      11:0 SNR margin of pair p in 1/8 dB, sign-extended,
                                at 0x344 + 8 p
0x380   TIM_CTRL        RW      0 ENABLE (0), 1 FREEZE (0), 2 INVERT (0), 7:4 PAIRS (0xF),
                                12:8 KP (2), 20:16 KI (10)
0x384   TIM_WALK        RW      15:0 TRAIN frames (1), 31:16 DATA frames (16), per
                                sixteenth of a code
0x388   TIM_STEP        RW      0 UP (0), 1 DOWN (0), reads the pending request, clears
                                when taken
0x38C   TIM_CODE        RO      6:0 CODE, 15:8 WRAP count, two's complement
0x390   TIM_PHASE       RO      15:0 phase count P, 31:16 whole codes of the reference
                                P_ref >>> 4, two's complement
0x394   TIM_SPLIT       RO      3:0 ORIGIN k, 14:8 FRACTION fi (whole codes), two's
                                complement, 19:16 SUB fw (sixteenths of a code)
0x398   TIM_INTEG       RO      23:0 integrator, sign-extended
0x39C   TIM_STATUS      W1C     0 RANGE, 1 PHASE_SAT
0x3A0   TIM_REF         RO      19:0 reference P_ref in sixteenths of a code,
                                sign-extended
0x3C0   STORE_CMD       RW      31 SAVE_GO (0), SAVE_GO clears when the save starts
0x3C4   RETRAIN_CTRL    RW      1:0 MODE (0), 31:16 DWELL frames (64)
0x3C8   STORE_STATUS    W1C     8 EMPTY_ERR, 9 SAVE_ABORT, 10 RESTORE_ABORT; read-only
                                2:0 VALID per bank, 4 SAVE_BUSY, 5 RESTORE_BUSY
0x3CC   STORE_COUNT     RO      15:0 RETRAIN_COUNT, 31:16 SAVE_COUNT
0x3D0   STORE_CYCLES    RO      15:0 SAVE_CYCLES, 31:16 RESTORE_CYCLES of the last
                                completed transfer, in clock cycles
======  ==============  ======  ===========================================================

CTRL.MODE selects 10G (0), 5G (1) or 2.5G (2), and 3 acts as 2.5G, as it
does in RETRAIN_CTRL.MODE. CTRL reads back the written 3, while
STATE.MODE_ACTIVE reads 2 and a save goes into bank 2.

CTRL.MASTER selects the master role. It also selects the training
polynomial that the link monitor detects, which is the partner's: PRBS_S
when MASTER is 1 and PRBS_M when it is 0 (specification, Training Pattern).
The local transmitter, outside the block, must send the polynomial of its
own role.

WIN_CMD.OP is 1 for a copy from engine SRC to engine DST of pair PAIR and 2 for
a clear of engine DST. The register file presents the command to pair PAIR as
written. OP 0 and 3 and an engine index above 4 set WIN_STATUS.CMD_ERR of that
pair when GO is taken, as a copy into an active engine does. A command is
taken at the first frame boundary at which the rules of Section 11.2 allow it,
and GO then clears. A write to WIN_CMD while GO is set replaces the pending
command, and a write of 0 to GO withdraws it.

A write of WIN_LAGp_w requests a manual placement of engine w of pair p
(Section 11.2). The request is pending until the window pair takes it at a
frame boundary, and a later write of the same register before then replaces
the pending lag. Bytes that PSTRB leaves out are taken from the lag in use,
and a write that strobes neither byte 0 nor byte 1 has no effect. A lag above
1,000 is taken as 1,000. A write of WIN_CTRLp changes only LOCK.

REF_CTRL enables the training reference of Section 9.6 of the functional
specification. The window is 2^WINDOW symbols, and WINDOW values below 4
act as 4. A pair locks at the end of a window with fewer than LOCK_LEVEL
mismatches when its last 15 symbols all matched their predictions and none
of them was decided in the pair's clip window. It loses the lock at the end
of a window with more than LOSS_LEVEL, which sets its STATUS.REF_LOSS bit.
STATE.REF_LOCK shows the lock of each pair. READY_CTRL, READY_MSE and
READY_LIMIT set the readiness rule of Section 10.1, and GATE_CTRL and
GATE_MSE the canceller gate of Section 10.2. STATE.READY reads the readiness in the equalizer, DFE-export
and retrain states and 0 elsewhere. STATUS.READY_TIMEOUT is set when the
equalizer state is not ready READY_LIMIT frames after its entry, and the
sequencer stays in the state. These registers are kept by the soft reset,
which clears REF_LOSS and READY_TIMEOUT with the rest of STATUS.
Firmware programs them before the equalizer state, and changes CTRL.MASTER
only in the silent state, because the reference takes the partner's
polynomial from it.

CMD_ERR and MOVE_CANCEL stay set until a W1C write clears them. MOVE_CANCEL is
set when a manual placement or PLACER_CTRL.ENABLE cancels a move in flight
(Section 12.4). MOVE_COUNT counts swaps and wraps at 2^16, and writes leave it
unchanged. ENERGY saturates at 2^24 - 1.

MON_CTRL and MON_REF configure the link monitor of Section 14 and are kept by
the soft reset. A write of MON_CTRL that strobes byte 1 with DETECT set
restarts the skew and lane detection when the state is the equalizer state.
MSE_W values below 4 act as 4 and values above 20 as 20, and DET_W values
below 8 act as 8. MON_STATUS, MON_LANES and MON_SKEW hold the results of the
last detection and are valid while DONE is set. When AUTO is set and neither
SKEW_ERR nor LANE_ERR is, DESKEW and LANE_MAP take the found values at the
next frame boundary, a read of them shows those values, and APPLIED is set.
MARGINp is loaded three clock cycles after its MSEp. Either reset clears the
results, the status, MSEp and MARGINp.

The TIM registers control the timing recovery of Section 15 of the
functional specification. o_pi_code carries the code C, which PI_CODE loads
when written and the loop and TIM_STEP move by one code per frame at most.
PI_CODE reads back the written value and TIM_CODE the code in use. The
master runs with KP 6, which firmware writes with CTRL.MASTER before the
equalizer state, and with all four bits of TIM_CTRL.PAIRS set. In the
equalizer, DFE-export and retrain states its loop takes the training gear on
the part of the detector sum beyond a fixed knee and the square of the gear
on the whole sum of a frame whose every counted error is a unit or more, and
near lock it keeps the gain of KP 6 (Section 15.2 of the functional
specification, which gives the acquisition times measured on a far end
without echo). A
restore loads PI_CODE and the timing state on the master. On the slave it
loads the phase count, the reference phase, the lag origin and the
integrator, and leaves PI_CODE, the code and the wrap count as they are,
because the slave's recovered clock follows the partner, so its saved code
is stale by the partner's drift since the save, while the saved integrator
still holds the partner's frequency offset after a soft reset (Section 15.8
of the functional specification). While a restore runs, the slave's loop
coasts on its integrator without using the detector, and the integrator
takes the saved value at the end of the restore's first frame. The master's
loop holds (Section 15.2 of the functional specification). TIM_CTRL,
TIM_WALK and a pending TIM_STEP request are kept by the soft reset.
TIM_STATUS is cleared by it and held at zero while SOFT_RST is set, as
STATUS is. A TIM_STEP write with both or neither of UP and DOWN set
withdraws a pending request.

STORE_CMD, RETRAIN_CTRL and STORE_STATUS control the save store and the
retrain state of Section 16 of the functional specification. A write of
SAVE_GO requests a save into the bank of the active mode (bank 0 10G, bank
1 5G, bank 2 2.5G), and a write of 0 to SAVE_GO withdraws a save that has
not started. A command or schedule for state 6 restores the bank of
RETRAIN_CTRL.MODE, in which 3 acts as 2.5G. DWELL is the length of the
refinement after the restore, and 0 disables the timer. VALID bit b is set
while bank b holds a complete set. SAVE_BUSY and RESTORE_BUSY are set while
a transfer runs, and COEF_DATA accesses then end with PSLVERR. EMPTY_ERR is
set when state 6 names an empty bank, SAVE_ABORT and RESTORE_ABORT when a
reset or a change of state stops a transfer. RETRAIN_COUNT counts the
restores started and SAVE_COUNT the saves completed, both wrapping at 2^16.
SAVE_CYCLES and RESTORE_CYCLES saturate at 2^16 - 1. The soft reset keeps
every store register, and the hard reset clears them.

The class numbers are 0 dense echo, 1 NEXT, 2 FFE, 3 DFE, 4 window and 5
FEXT. For NEXT and FEXT, PAIR is the victim and PATH the index of the
disturber among the other pairs in ascending order, and a FEXT TAP is 0 to
15. DFE taps are numbered 1 to 16. For windows, TAP is 32 w + k for tap k (0
to 23) of engine w (0 to 4). PATH is ignored for the dense echo, FFE, DFE
and window classes.

Requests That Meet
==================

Where two requests meet on one register or resource in one cycle, the outcome
is as follows.

======================================================  ===============================================
Case                                                    Outcome
======================================================  ===============================================
STATUS or WIN_STATUS bit set as a W1C write clears it   the bit stays set
CMD or WIN_CMD written while its command is pending     the new command replaces the old one
SCHED_CTRL written in the cycle the schedule is taken   the write wins and the new value stands
CMD written with GO in the cycle GO is taken            the written command stands and is pending
WIN_CMD written with GO in the cycle GO is taken        the written command stands and is pending
WIN_LAGp_w written in the cycle its placement is taken  the written lag stands and is pending
Command, schedule and dwell expiry at one boundary      command first, then schedule, then dwell
Dwell expiry of the equalizer state before readiness    with READY_CTRL.ENABLE the move waits for the
                                                        first boundary at which the link is ready
READY_LIMIT reached at the boundary at which R reaches  READY_TIMEOUT is set, because readiness is
FRAMES                                                  judged on R as held in that cycle
REF_LOSS of a pair set as a W1C write clears it         the bit stays set
COEF_DATA access and an LMS update in one lane slot     a write replaces the update, and a read leaves
                                                        the update unchanged
PI_CODE written in the cycle of a code step             the written code stands, the step is dropped
                                                        and the phase count does not move
TIM_STEP request and a loop step in one frame           the request is taken and the loop step dropped
TIM_STATUS bit set as a W1C write clears it             the bit stays set
Two SRAM accesses of the history store                  never happen, as each has its own slot
CTRL.SOFT_RST written during a COEF_DATA access         the access ends with PSLVERR and has no effect
Window change due while a window access is pending      the swap, copy, clear or placement waits for
                                                        the first frame boundary after the access
                                                        completes
Manual placement and a placer move in flight on a pair  the move is cancelled, MOVE_CANCEL is set and
                                                        the placement is taken
Copy or clear of the shadow or victim in a move         the move ends without a swap, and MOVE_CANCEL
                                                        is not set
COEF_DATA access and a window copy or clear write       a write replaces the copy or clear write in
                                                        that lane slot, and a read leaves it
Several window changes of a pair due at one boundary    one kind is taken per pair and boundary, in the
                                                        order manual placement, command, swap, placer,
                                                        and the rest wait
DESKEW or LANE_MAP written as the monitor applies       the found values stand
MON_CTRL written with DETECT during a detection         the detection and a pending apply are dropped,
                                                        and detection starts again from its first dwell
State-6 command or schedule while a save runs           the sequencer leaves that boundary unused and
                                                        the request stays pending
STORE_CMD.SAVE_GO and a state-6 entry at one boundary   the restore starts and the save waits for it
PI_CODE, DESKEW or LANE_MAP write and a restore header  the restored value stands, but on the slave,
                                                        whose PI code is not restored, the written
                                                        PI_CODE stands
COEF_DATA access while a save or restore runs           the access ends with PSLVERR and has no effect
COEF_DATA access pending when a restore starts          the access ends with PSLVERR, and a write it
                                                        has made is overwritten by the restore
COEF_DATA access set up as a save or restore ends       the access begins after the transfer and is
                                                        served
======================================================  ===============================================
