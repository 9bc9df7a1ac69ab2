..
   ==========================================================================
   spec.rst : Apus-DSP functional and arithmetic specification
   ==========================================================================

==============================
Apus-DSP Receive DSP Datasheet
==============================

.. sectnum::

Design
======

Apus-DSP is the receive signal processor of a four-pair copper PHY at 10G, 5G
and 2.5G (800, 400 and 200 MBd per pair). It runs on one 400 MHz clock and
processes two symbols per pair in every enabled cycle. Each pair removes the
ADC offset, subtracts the echo and NEXT replicas, applies a digital gain and a
24-tap FFE, makes a tentative decision with a training DFE, is deskewed, and
leaves through a modulo-32 fold, the final slicer and a lane crossbar. One
shared LMS engine adapts every coefficient, and the cancellers take their
regressors from one transmit history store per pair.

The ports and registers are given in the interface document. This document
fixes every number format, pipeline position and rounding rule, so that a
transaction-level model written from it is bit-exact with the RTL.

Symbol indices are used throughout. The ADC sample of pair p with index n is
written a_p[n], the DAC sample x_p[m]. In enabled cycle E (counted from zero
at the first enabled cycle after a flush, Section 2.3), lane 0 of the ADC and
DAC ports carries symbol 2E and lane 1 carries symbol 2E+1. Samples with a
negative index are zero. The floor division a >>> k is an arithmetic shift,
and sat_W(v) clamps v to the signed W-bit range.

The two-lane datapath follows the parallel phase accumulator of
*Multichannel coherent arbitrary waveform generator* (thesis), Section 3.2.1:
one counter advances by the number of lanes in each enabled cycle and lane i
takes the count plus i. The symbol counter and the frame phase are made this
way.

Clock, Reset and Cadence
========================

Cadence
-------

Every cycle is enabled at 10G, every second cycle at 5G and every fourth at
2.5G. The block drives the enable out as the symbol strobe, and the ADC and
DAC words are sampled only in strobed cycles. All datapath registers advance
only in enabled cycles. The APB port, the register file and the sequencer
timers that count clock cycles run in every cycle.

A frame is 16 symbols, which is 8 enabled cycles. The frame phase is
phi = E mod 8, and a frame boundary is the end of an enabled cycle with
phi = 7. The mode register takes effect at a frame boundary while the
sequencer is in the silent state.

Resets
------

The hard reset (i_rst_n low, synchronous) clears every register of the block
including the register file. The soft datapath reset (CTRL.SOFT_RST) clears
the datapath, the coefficients, the LMS and sequencer state and the status
counters, and keeps the configuration registers. While either reset is
asserted, the ADC and DAC words are ignored, o_soft_valid is low and nothing
adapts. The sequencer returns to the silent state.

Flush
-----

Coefficients, adaptation state and control state are reset. Sample delay
lines and partial sums are not, to save area. Instead, after every release of
either reset the block runs a flush of FLUSH_CYCLES = 128 enabled cycles in
which the ADC and DAC words are replaced by zero, nothing adapts, the LFSRs
are held at their seeds and the sequencer is held in silent. At the end of
the flush every delay line holds the response to zero input, so the model
starts from zero histories. Enabled cycle E = 0 is the first enabled cycle
after the flush. STATE.FLUSH reads 1 during the flush. An APB coefficient
access during a reset or a flush ends with PSLVERR.

Number Formats
==============

The datapath signals use the following formats. A unit is one PAM16 level
step of the equalized signal, so PAM16 levels are the odd integers -15 to 15.

=====================  ======  ========  =====================================
Signal                 Width   LSB       Notes
=====================  ======  ========  =====================================
ADC word a             10      1 code    two's complement, rails -512 and 511
DAC word x             10      1 code    two's complement
Offset o               16      2^-6      ADC codes
Replica r, residual s  18      2^-6      ADC codes, saturating
Gain G                 14      2^-14     unsigned, unit per ADC code
Gained sample z        16      2^-8      units, saturating
FFE output y           16      2^-8      units, saturating
DFE-corrected u        16      2^-8      units, saturating
Folded value v         13      2^-8      units, range [-16, 16)
Soft symbol            8       1/4 unit  at SOFT_SCALE = 64
Canceller coefficient  10-16   2^-16     code per DAC code, stored 4 bits finer
FFE coefficient        16      2^-14     stored 20 bits, LSB 2^-18
DFE coefficient        14      2^-11     stored 18 bits, LSB 2^-15
Quantized error e_q    8       see 7.3   signed
Regressor code x_q     4       see 7.3   odd levels -7 to 7
=====================  ======  ========  =====================================

Every adaptive coefficient is stored with COEF_XFRAC = 4 fraction bits below
the LSB that its filter multiplies with, and the filter uses the stored value
C as c = C >>> 4. The finer storage keeps the LMS rounding walk small
(Section 7.2).

Receive Path and Latency
========================

Stage Table
-----------

The stages of one pair are listed below with the enabled cycle in which each
register holds the values of the ADC words presented in cycle e. The
deskew of the pair is d symbols (0 to 16).

=====  ============================================  ==========================
Cycle  Register contents                             Section
=====  ============================================  ==========================
e+1    ADC input register a                          8.1
e+2    residual s, clip flag                         8.1, 8.2
e+3    gained sample z (FFE input)                   8.3
e+7    FFE output y                                  8.4
e+8    tentative value u, decision, tentative error  9.1
+d/2   deskew line                                   9.2
+3     FEXT stages (replica zero until built)        9.3
e+12   final slicer, soft scaling, crossbar (+d/2)   9.4
=====  ============================================  ==========================

The soft symbol of ADC symbol n leaves on lane (n + d) mod 2 of the output in
cycle floor((n + d)/2) + 12. At 10G this is at most 20 cycles for every
pair, including the 8 cycles of the largest deskew. The FFE waits for
P = FFE_PRE = 4 precursor samples inside the cycles e+3 to e+7.

Cadence of the Outputs
----------------------

o_soft_valid is asserted for one clock in the clock after each enabled cycle
in which the output register was loaded with a symbol that passed the
tentative slicer while the slicer was on (Section 10). It is low during a
reset and a flush.

Canceller Datapath
==================

Fast-FIR Structure
------------------

The dense echo and each NEXT path are two-parallel fast FIR filters. With the
polyphase coefficients H0 (even taps) and H1 (odd taps) and the input lanes
X0 = x[2k] and X1 = x[2k+1],

* A = H0 X0, B = H1 X1 and C = (H0 + H1)(X0 + X1) are three transposed
  sub-filters of N/2 taps whose input is broadcast to every tap,
* Y0 = A + z^-1 B and Y1 = C - A - B.

The output Y0 is the response for lane 0 and Y1 for lane 1. Tap l of the
filter (lag l) is sub-filter tap floor(l/2) of H0 for even l and of H1 for
odd l. The C sub-filter tap i multiplies the registered sum
hs_i = c(2i) + c(2i+1) of the two filter coefficients.

Tap Product
-----------

Every tap product is formed from the radix-4 Booth digits of the coefficient.
For a coefficient c of width W (sign-extended to an even width), digit
t_j = -2 c[2j+1] + c[2j] + c[2j-1] with c[-1] = 0, so that c = sum t_j 4^j.
The broadcast input multiples 0, +-x, +-2x are formed once per sub-filter.
Row j is R_j = t_j x 4^j. Each row is rounded half up at column
CANC_TRUNC = 10 and the bits below it are dropped, so the product of one tap,
in units of 2^10 coefficient-input LSBs (2^-6 ADC code), is

   P(c, x) = sum_j floor((R_j + 2^9) / 2^10).

In hardware the rounding is bit 9 of the row, added into column 10. Rows with
2j >= 10 are exact, and a zero digit gives an exact zero. The architecture
names a rounding constant here. A constant per product does not survive the
fast-FIR combination, because Y1 = C - A - B subtracts the constants of A and
B, so the two lanes would carry different offsets that no canceller can
remove. Rounding each row keeps the error of every sub-filter near zero mean.

The sum of a sub-filter is the exact integer sum of its tap products, and
every partial-sum register is wide enough that it never overflows (package
function canc_psum_w).

Timing and Coefficient Lag
--------------------------

A fast-FIR block takes its input lanes in cycle u, registers the multiples
(cycle u+1), accumulates the transposed chain (the head partial sum holds the
lag-0 product in cycle u+2) and registers Y0 and Y1 in cycle u+3. The product
of tap i for an input sample uses the coefficient held in the cycle in which
that sample's multiples are broadcast (the multiples register cycle). The C
sub-filter uses hs_i, which is loaded in every enabled cycle from the
coefficients held in that cycle, so C follows a coefficient write one enabled
cycle later than A and B.

Graded Widths
-------------

Canceller coefficients share the LSB 2^-16 and are graded by 16-tap block.
The widths were set with 6 dB of headroom over the largest coefficient
magnitudes expected from the channel class of the testbench (hybrid echo and
NEXT coupling). The table gives the filter widths; the stored widths are four
bits more.

========  ===============  ===========
Block     Dense echo bits  NEXT bits
========  ===============  ===========
0         16               13
1         14               12
2         13               11
3         13               10
4, 5      12               10
6, 7      11               --
8 to 11   10               --
========  ===============  ===========

Replica Pipeline and L_AFE
--------------------------

Canceller lag 0 is defined at L_AFE = 24 symbols (12 cycles). The replica for
ADC symbol n is

   r[n] = sat18( E_p[n] + sum_q N_qp[n] )

where E_p[n] = sum_l P(c_l, x_p[n - 24 - l]) over the dense echo taps of pair
p, and N_qp is the same sum over the NEXT path from disturber q into pair p
with x_q. The sums follow the fast-FIR arithmetic above, with Y1 formed as
C - A - B. Because each sub-filter rounds its own rows, Y1 differs from a
direct-form sum by up to 256 LSB (4 ADC codes) at 192 taps with rail inputs,
so a model must form the three sub-filters as the RTL does. The stages from the DAC port to
the residual subtraction are listed below.

======  ==============================================================
Cycles  Stage
======  ==============================================================
1       DAC input register
1       carrying the other pairs' words across the die (all paths)
3       fast FIR: input multiples, head multiply-accumulate, post-add
1       replica sum of echo and NEXT, saturated to 18 bits
2       whole-symbol select range of +-4 symbols (look-ahead)
2       interpolator look-ahead (8 taps)
2       interpolator multiply and add
1       replica register into the residual stage
======  ==============================================================

The ADC word presented 12 cycles after a DAC word meets the replica of that
DAC word's lag 0 in the residual stage, so L_AFE = 24 symbols. Until the
timing unit is built, the phase count is zero, the select stages pass the
centre sample and the interpolator stages are plain delays.

Transmit History Store
======================

SRAM and Frame Schedule
-----------------------

Each pair has one single-port SRAM of 64 words of 16 samples (160 of 256
bits, the fakeram7_64x256 macro behind the RAM wrapper). The 16 newest
samples collect in a staging register and are written as one word per frame.
Each frame has 8 SRAM slots, one per enabled cycle: one write, one read for
each of the five window streams and the placer stream, and one spare. The
order of slots inside a frame is the designer's, and no two accesses ever
share a slot.

Streams
-------

Stream s (0 to 5) of a pair has a start lag L_s from 0 to 1,000, sampled at
frame boundaries. In enabled cycle t its output lanes carry x[2(t-2) - L_s]
and x[2(t-2) - L_s + 1], which aligns a window engine of start lag L_s with
the dense echo filter input. Each stream keeps the previous SRAM word, so one
new word per frame serves it. Samples not yet written to the SRAM are
forwarded from the staging register. A new L_s is sampled at a frame
boundary, and the output is exact from the second frame boundary after that
one. The SRAM holds 64 frames, four times the flush, so a count of the words
written since the reset makes every older word read as zero, and the
regressor chain resets to the code of zero.

Regressor Chain
---------------

The LMS regressors are one sample in every 16, at symbol phase 8. The store
keeps them as 4-bit codes x_q = regq_code(x, 7) in a decimated chain of about
68 entries per pair that shifts once per frame. During canceller LMS frame F
(Section 7.1), output o_regr[b] of pair p holds

   regq_code(x_p[16(F - b - 2) + 8], 7)   for blocks b = 0 to 63.

Shared LMS Engine
=================

Schedule
--------

Every adaptive coefficient is updated once per frame. A tap at lag l is
updated with the error of a symbol n with n mod 16 = l mod 16, so that its
regressor x[n - 24 - l] always falls on the decimated phase. The engine has
one lane per 16-tap block and lane parity. In each enabled cycle a lane reads
the tap of its block at the cycle's LMS phase p, in which it takes the error
of lane parity par, and updates tap 16b + 2p + par.

The canceller errors reach the engine in cycle E for symbols
n = 2(E - 20) + par, so the canceller LMS phase is p = (E - 20) mod 8 and
canceller LMS frame F covers cycles 8F + 20 to 8F + 27. The FFE and DFE take
the tentative error, which reaches the engine for symbols
n = 2(E - 8) + par, so their phase is p = E mod 8 and frame F covers cycles
8F + 8 to 8F + 15.

The architecture asks for the FFE and DFE to take the final error on aligned
timing. They take the tentative error instead, because the aligned error
depends on the pair's deskew and would give every FFE and DFE lane a phase
and a regressor delay per deskew value. The two errors are equal in
training. In data mode they differ by the FEXT residual, which is
uncorrelated with the pair's own regressors. FEXT keeps the aligned error.

The regressors per class during frame F are as follows.

=========  ====================================================  =============
Class      Regressor of tap l in block b                          Code
=========  ====================================================  =============
Echo       x_p[16(F - b - 2) + 8], pair p's chain                 regq_code(x,7)
NEXT q->p  x_q[16(F - b - 2) + 8], disturber q's chain            regq_code(x,7)
FFE        z_p[16(F - b) + 4], tap k = 16b + r                    regq_code(z,10)
DFE        d_p[16F] for taps 1 to 15, d_p[16F - 16] for tap 16    +1 or -1
=========  ====================================================  =============

The FFE's tap k pairs the error of symbol n with z[n + 4 - k]. The DFE tap k
sits at lag k, in block 0 with phase (k mod 16) / 2 and parity k mod 2.

Update
------

A lane reads the stored coefficient C in cycle E and writes its new value at
the end of cycle E + 2, so the filters use it from cycle E + 3. With the
quantized error e_q, the regressor code x_q, the step shift m, the leakage
shift lambda and the dither d (8 bits) of cycle E,

   g  = sigma * e_q * x_q
   t  = (g * 2^8) >>> m
   k  = (C * 2^8) >>> lambda      (k = 0 when lambda = 0)
   C' = sat_Ws( C + ((t - k + d) >>> 8) )

where sigma = -1 for the FFE and +1 for every other class, and Ws is the
stored width of the tap. Adding d before truncation makes the rounding
unbiased and spreads its error as noise, following *Multichannel coherent
arbitrary waveform generator* (thesis), Sections 2.4.4 and 3.2.2. Leakage is
dithered with the update. When the sum leaves the range, C' is clamped and
the class's saturation status bit is set. A coefficient never wraps.

Errors and Regressor Codes
--------------------------

The engine quantizes with errq_code(v, k) = sat8((v + 2^(k-1)) >>> k) and
regq_code(v, k) = clamp(2 (v >>> k) + 1, -7, 7).

================================  ===============  =================
Error                             Source value     e_q
================================  ===============  =================
Canceller, echo-only, crosstalk   residual s       errq_code(s, 4)
Canceller, equalizer and later    final error      errq_code(e, 2)
FFE, DFE                          tentative error  errq_code(e, 2)
================================  ===============  =================

The residual of symbol n is delayed to reach the engine with the same latency
as the final error. The final error of symbol n passes a complement delay of
16 - d symbols after the final slicer, so every pair's canceller error
arrives in cycle floor(n/2) + 20 whatever its deskew.

Dither LFSR
-----------

Each pair has one 32-bit Galois LFSR, held at its seed during reset and flush
and stepped once per enabled cycle. One step is
s = (s >> 1) ^ (s[0] ? 0x80200003 : 0), the polynomial
x^32 + x^22 + x^2 + x + 1, which has the maximal period 2^32 - 1. The seeds
of pairs 0 to 3 are 0x0000ACE1, 0x12345678, 0x9E3779B9 and 0x7F4A7C15. Lane
k of a pair takes d = low 8 bits of s rotated right by (7k mod 32), with s the
state held in the lane's read cycle. The Galois form and the dither argument
follow *Multichannel coherent arbitrary waveform generator* (thesis),
Section 2.4.5.

The lanes of a pair are numbered from 0, at their full-size positions, so a
reduced build keeps the same dither fields.

============  ==================================  =========
Class         Lane k                              Range
============  ==================================  =========
Dense echo    2b + par                            0 to 23
NEXT          24 + 12j + 2b + par, j-th disturber 24 to 59
FFE           60 + 2b + par                       60 to 63
DFE           64 + par                            64, 65
============  ==================================  =========

The NEXT disturbers of pair p are the other pairs in ascending order.

Step Sizes and Enables
----------------------

Each class has a training shift, a tracking shift and a leakage shift in the
step register of its class. The sequencer table of Section 10 chooses which
step applies and which classes adapt. No lane updates while the global
FREEZE bit is set, during a reset or flush, or when its error is not valid.
A lane whose error comes from pair p skips its update while that pair's clip
window is open (Section 8.2). The skipped slot leaves the coefficient
unchanged.

Coefficient Access Channel
--------------------------

An APB access to COEF_DATA goes through the lane of the addressed tap. It is
served in the first enabled cycle E, at least two clock cycles after the APB
access phase began, in which that lane reads that tap. A read returns the
stored value held in E. A write stores the written value, saturated to the
tap's stored range, at the end of E + 2 in place of that slot's update. The
access completes (PREADY high) in cycle E + 3. An address outside the built
taps, an access during a reset or flush, and an access while the soft reset
bit is set end with PSLVERR and no effect.

FFE and AGC
===========

Offset and Residual
-------------------

The residual stage forms s = sat18(a * 2^6 - o - r) from the ADC input
register, the offset and the replica. In every enabled cycle in which the
offset loop runs,

   o <- sat16( o + ((s_0 + s_1 + 2^(k-1)) >>> k) ),   k = OFFSET_CTRL.SHIFT

using the two residual lanes held in that cycle. The loop runs in every
state, and stops during a reset, flush, FREEZE or the pair's clip window.

Clip Detection
--------------

A rail code (-512 or 511) on either lane of the ADC input register counts one
in the pair's clip counter (saturating at 16 bits), sets the pair's sticky
clip bit, and loads the pair's clip window counter with CLIP_WINDOW. The
counter decrements in every enabled cycle, and the window is open while it is
not zero.

Digital Gain and AGC
--------------------

z = sat16((s * G + 2^11) >>> 12). G is loaded from GAIN_INIT at reset and
flush. During the first AGC_DWELL frames of the equalizer state, in each
enabled cycle with phi = 0 in which neither FREEZE nor the pair's clip window
stops it, G <- clamp(G - ((|z0| - 2048) >>> AGC_SHIFT), 0,
16383), where z0 is lane 0 of the gained-sample register in that cycle. G is
held otherwise.

FFE
---

The FFE has 24 taps and P = 4 precursor taps:

   y[n] = sat16( ( sum_k floor(f_k z[n + 4 - k] / 2^10) + 8 ) >>> 4 )

with f_k = F_k >>> 4 from the stored coefficient F_k. The product of tap k
with z[m] uses the coefficient held in the cycle in which z[m] is in the
gained-sample register. The main tap k = 4 resets to 1.0 (stored 2^18) and
the others to zero.

Slicer
======

Tentative Slicer and DFE
------------------------

In training (equalizer and DFE-export) the tentative slicer subtracts the DFE
feedback and makes PAM2 decisions d in {-1, +1}:

   u[n] = sat16( y[n] - sum_{k=1..16} d[n-k] b_k ),   d[n] = +1 if u[n] >= 0

with b_k = B_k >>> 4 from the stored tap. PAM2 training symbols are sent at
+-8 units, so b_k in its LSB of 2^-11 times 8 units lands on the LSB of y.
The tentative error is e_t = u - 2048 d. All feedback terms for the symbols
decided in a cycle use the taps held one enabled cycle earlier. The RTL
speculates on taps 1 and 2 for lane 0 and on taps 1 to 3 for lane 1, and sums
the rest a cycle ahead, so the decision loop is one compare and two
multiplexer levels.

In data mode there is no DFE: u = y, the tentative decision is the nearest
odd level L_t = 2 (u >>> 9) + 1 without folding, and e_t = u - 256 L_t.
In the silent, echo-only and crosstalk states the slicer is off.

Deskew
------

Each pair delays u, its decision and its mode flag by DESKEW symbols (0 to
16, values above 16 act as 16) so that the four pairs reach the FEXT stage
aligned. The deskew value is taken at a frame boundary.

FEXT Stages
-----------

Three stages hold the FEXT look-ahead, product and subtraction. The FEXT bank
is not built yet, so the value passes unchanged.

Final Slicer, Fold and Soft Output
----------------------------------

In data mode the final slicer folds v = u' wrapped to 13 bits (range [-16,
16) units), decides L = 2 (v >>> 9) + 1, and outputs the hard index
(v >>> 9) + 8. The fold is symmetric and lossless for in-range symbols:
every |u'| < 16 units is unchanged. In training, the decision is the
tentative one, hard bit 0 is 1 for d = +1 and the other bits are 0, and
v = u'. The final error is e = v - 256 L in data mode and e = u' - 2048 d in
training. The soft symbol is sat8((v * SOFT_SCALE + 2^11) >>> 12).

Lane Crossbar
-------------

Output lane i carries physical pair LANE_MAP[i]. The default is the identity.

Training Sequencer
==================

The sequencer states and what each one adapts are listed below. Train and
track name the step shift used.

===========  ====  ================  =====  =====  ======  =====  =====  =========
State        Code  Slicer            Echo   NEXT   Gain    FFE    DFE    Canc. err
===========  ====  ================  =====  =====  ======  =====  =====  =========
Silent       0     off               --     --     --      --     --     --
Echo-only    1     off               train  --     --      --     --     residual
Crosstalk    2     off               train  train  --      --     --     residual
Equalizer    3     PAM2 with DFE     track  track  dwell   train  train  final
DFE-export   4     PAM2, DFE frozen  track  track  --      train  --     final
Data         5     PAM16 fold        track  track  --      track  --     final
===========  ====  ================  =====  =====  ======  =====  =====  =========

The state changes only at a frame boundary, and every stage uses the state
held in the cycle in which it works. A pending command (CMD.GO) wins over a
due schedule, which wins over an expired dwell timer. The dwell timer of a
state counts frames from its entry; at DWELL[state] frames (0 disables it)
the sequencer moves to the next state in the order of the table. A schedule
is due when SCHED_CTRL.ARMED is set and the symbol counter has reached
SCHED_SYMBOL; taking it clears ARMED. A command or schedule for state 6 or
7 sets STATUS.CMD_ERR and is dropped, because fast retrain and the save store
are not built yet.

Units Not Built Yet
===================

The rules below bind the units that come later and are recorded here so that
the units built now leave room for them.

Timing and Lag Origin
---------------------

On the master, the whole-symbol part of the phase count moves the replica
select at the output of the replica sum, not the filter inputs, and the LMS
regressor schedule is offset by the same count. The filter inputs and window
streams stay at fixed lags, so a whole-symbol step changes the replica in one
cycle without leaving stale partial sums in the transposed chains. After
phase acquisition, the canceller reference phase is walked towards the
current phase one code per dwell while the cancellers adapt, so that the
interpolator covers only a few codes in steady state.

In slave mode the recovered clock drives the ADC, the DAC and the block
clock, so the echo delay is constant and the phase count stays zero. The
elastic-buffer rule of the AFE (a wrap moves the DAC-to-echo delay by one
symbol and drops no word) applies to the master only.

Save Store and Fast Retrain
---------------------------

Each saved set holds the PI code and its wrap count with the phase count, lag
origin, deskew and lane map. On restore the AFE is returned to the saved
phase before adaptation starts.

Training Pattern
----------------

The link partner's four lanes carry one PRBS with lane delays that differ,
modulo the PRBS period, by more than 1,120 symbols (the full canceller reach
plus L_AFE). The local transmitter is required to do the same, so that no
echo tap and NEXT tap of a pair see identical regressors.
