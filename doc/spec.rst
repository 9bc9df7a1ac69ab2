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
sequencer is in the silent state. After a mode change the first enabled
cycle comes one period of the new mode (1, 2 or 4 clock cycles) after the
boundary cycle.

Resets
------

The hard reset (i_rst_n low, synchronous) clears every register of the block
including the register file. The soft datapath reset (CTRL.SOFT_RST) clears
the datapath, the coefficients, the LMS and sequencer state and the status
counters, and keeps the configuration registers. While either reset is
asserted, the ADC and DAC words are ignored, o_soft_valid is low and nothing
adapts. The sequencer returns to the silent state. The save store keeps its
banks through the soft reset (Section 16.6).

Flush
-----

Coefficients, adaptation state and control state are reset. Sample delay
lines and partial sums are not, to save area. Instead, after every release of
either reset the block runs a flush of FLUSH_CYCLES = 128 enabled cycles in
which the ADC and DAC words are replaced by zero, nothing adapts, the LFSRs
are held at their seeds and the sequencer is held in silent. At the end of
the flush every delay line holds the response to zero input, so the model
starts from zero histories. Enabled cycle E = 0 is the first enabled cycle
after the flush. STATE.FLUSH reads 1 from the first clock cycle out of reset
to the end of the last flush cycle. That cycle is the first one with i_rst_n
high after a hard reset, even when the first enabled cycle comes later, and
the second clock cycle after the access that clears CTRL.SOFT_RST, so a read
right after a reset does not show a live silent state. A COEF_DATA access
whose setup cycle lies in a reset or the flush ends with PSLVERR.

Timing After Layout
-------------------

The block is closed at 2.5 ns on ASAP7 at the slow corner (SS, 0.63 V,
100 C) for setup and at the slow and fast corners (FF, 0.77 V, 25 C) for
hold. ``make pnr`` lays out every block with the stock OpenROAD flow from one
configuration and one SDC (syn/pnr), with the port budget of the interface
datasheet (Port Timing) on every unit port. A block of up to 40,000 cells is
laid out whole. A larger block is laid out at a reduced size or unit by unit,
as the table below gives, and syn/pnr/units.txt lists the units. A unit meets
sign-off when every net is routed, the router leaves no DRC violation and no
setup or hold slack is negative at either corner.

The window pair and the FEXT bank are laid out whole, with their filters and
paths as hard blocks. Each filter or path is first laid out alone, with its
power grid and wires at M5 and below and its power pins on M5, and its
abstract (LEF and timing models at both corners) is then placed by the unit
that holds it, which routes over it on M6 and M7. The sizes of every hard
block instance are checked against the sizes of its layout.

The following table gives the layout of each block.

=================================  ============  ==============================================================
Block                              Cells         Layout units
=================================  ============  ==============================================================
Dense echo bank, four filters      163,011       ffir_echo: one filter (apd_ffir, KIND 0) at 32 taps; the bank
                                                 holds no logic of its own
NEXT bank, twelve filters          75,685        ffir_next: one filter (KIND 1) at 32 taps
Window pair, per pair              26,011 and    window_pair: whole, with its five window filters as hard blocks
                                   5 x 23,300    of ffir_window (KIND 2, 24 taps)
Replica and timing loop            142,716 and   timing: apd_timing with one pair of the replica
                                   the loop      (apd_replica_pair, syn/pnr/apd_pnr_timing.sv)
Receive pair, per pair             85,499        rx_pair: apd_rx_pair with a 10-tap FFE
Slicer, four pairs                 46,693        slicer: whole; slicer_pair: one pair
FEXT bank                          7,331 and     fext_bank: whole, with its twelve paths as hard blocks of
                                   12 x 18,095   fext_path
LMS engine                         397,608       unit by unit: lms_sched, lms_access and lms_restore at 32 and
                                                 16 taps, back_filter, lms_scale, lms_win, lms_fext, lfsr and
                                                 the lanes lms_lane (20-bit echo), lane_ffe, lane_dfe,
                                                 lane_win and lane_fext; the engine's own 6,683 cells and the
                                                 lane array's own 5,675 cells are not laid out
LMS lag origin                     9,154         lms_origin: whole
Window placer                      12,515        placer: whole
History store                      17,191        hist_store: whole, with its fakeram7_64x256 macros
Save store                         with macros   save_store: at 32 and 16 taps, three fakeram7_256x256
Link monitor                       24,047        monitor: whole
Register file and sequencer        9,570         regs: together (syn/pnr/apd_pnr_regs.sv)
Cadence                            229           cadence: whole
Top level, own logic               1,969         not laid out
=================================  ============  ==============================================================

Cell counts are those of ``make synth``, with the blocks a module holds
counted apart. The LMS access and restore units, the register file and the
LMS origin are bound by their ports, so they are placed at 25, 8, 25 and
30 % utilisation. The logic that is not laid out joins units that are only
laid out at reduced sizes or as one of many, so its layout would need every
unit around it as a full-size abstract. The results of the last runs are
given in the README (``make pnr``).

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
Fast-FIR output Y      24      2^-8      ADC codes, exact sum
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

Every tap product is formed from the radix-8 digits of the coefficient. For
a coefficient c of width W, sign-extended to D = ceil(W/3) digits of three
bits, digit j is

   t_j = -4 c[3j+2] + 2 c[3j+1] + c[3j] + c[3j-1],   c[-1] = 0

so that every t_j lies in -4 to 4 and c = sum t_j 8^j. A 16-bit coefficient
has six digits, and coefficients of 10 to 12 bits have four (hs_i of the C
sub-filter is one bit wider than its coefficients). Row j is R_j = t_j x 8^j,
in units of the coefficient LSB times one DAC code (2^-16 ADC code). Rows
with 3j >= 8 are exact. Rows j = 0, 1 and 2 are each rounded to the nearest
multiple of 2^8, with ties to even, at column CANC_TRUNC = 8, so the product
of one tap in units of 2^-8 ADC code is

   P(c, x) = sum_{j<3} rne8(R_j) + sum_{j>=3} R_j / 2^8
   rne8(R) = (R + 2^7 - 1 + ((R >>> 8) AND 1)) >>> 8

A zero digit gives an exact zero, and R_j / 2^8 is an integer for j >= 3.
At most three rows of a tap are rounded, each by at most half an LSB, so
P(c, x) lies within 1.5 LSB of c x / 2^8. Its error is about 0.47 LSB rms
for uniform coefficients and inputs, against 0.53 LSB for radix-4 Booth rows
rounded the same way.

The multiples x and 3x = x + 2x are formed once per sub-filter and
registered in the multiples register, and 2x and 4x are shifts of x. Each
row selects the magnitude m_j = abs(t_j) x from them. Rounding to even is
symmetric about zero, so rne8(R_j) = sign(t_j) rne8(m_j 8^j). The kept part
of a rounded row is bits 8 - 3j and up of m_j, and its increment into
column 8 is

   g_j = m[7-3j] AND ( m[8-3j] OR m[6-3j] OR ... OR m[0] )

where m is m_j in two's complement (for j = 2 the bits from m[6-3j] down
are m[0] alone).
A row with a positive digit adds its kept part and g_j. A row with a
negative digit adds the inverted kept part and 1 - g_j, which is
-(kept part + g_j). An exact row with a negative digit adds the inverted
m_j and a one at its LSB. The flags g_j of the four multiples for the three
rounded rows are formed ahead of the multiples register and registered with
it, so a tap selects its increments by digit and forms none of the columns
below 2^8.

Ties are common because the low 3j bits of a row are zero, so rounding half
up would add a bias that depends on the input statistics. A bias of that
kind changes the replica DC between the PAM2 training signal and data,
while the offset loop is held in data mode. Rounding each row to even keeps
every sub-filter free of bias. A constant per product would not survive the
fast-FIR combination, because Y1 = C - A - B subtracts the constants of A
and B.

The sum of a sub-filter is the exact integer sum of its tap products, and
every partial-sum register is wide enough that it never overflows (package
function canc_psum_w). Y0 and Y1 are exact sums of 24 bits (FFIR_OUT_W) at
2^-8 ADC code, and they are rounded only once, in the replica sum.

Rounding at column 8 rather than 10 adds two columns to every rounded row,
every partial-sum register and the post-add. At 192 echo taps with rail
inputs, the head partial sums of A, B and C are 21, 21 and 23 bits.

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

Canceller coefficients share the LSB 2^-16 ADC code per DAC code and are
graded by 16-tap block. Each width must keep 6 dB of headroom over the
largest coefficient magnitude of the channel class of the testbench. The
table gives the filter widths; the stored widths are four bits more.

========  ===============  ===========
Block     Dense echo bits  NEXT bits
========  ===============  ===========
0         16               14
1         14               12
2         13               11
3         13               10
4, 5      12               10
6, 7      11               --
8 to 11   10               --
========  ===============  ===========

The optimal coefficient of a tap equals the channel's sampled echo or NEXT
response at that lag, referred to the ADC in codes per DAC code, so the
response arrays of the channel class are the measurement. ``make widths``
builds 480 channels (48 seeds, 1 to 100 m, every third seed with 10 dB hybrid
rejection, 25 dB NEXT loss and four reflections 30 dB below the hybrid
reference) and fails when a block lacks the headroom. Its result is listed
below, with margin the ratio of the largest word value to the largest
coefficient.

==========  =====  ===========  ======  ======  ===========
Filter      Block  Largest LSB  Needed  Graded  Margin (dB)
==========  =====  ===========  ======  ======  ===========
Dense echo  0      10,362.2     16      16      10.00
Dense echo  1      1,214.3      13      14      16.58
Dense echo  2      871.5        12      13      13.44
Dense echo  3      575.4        12      13      17.05
Dense echo  4      390.3        11      12      14.40
Dense echo  5      288.8        11      12      17.01
Dense echo  6      178.3        10      11      15.18
Dense echo  7      117.1        9       11      18.83
Dense echo  8      83.3         9       10      15.76
Dense echo  9      60.3         8       10      18.57
Dense echo  10     37.9         8       10      22.60
Dense echo  11     27.9         7       10      25.25
NEXT        0      2,589.7      14      14      10.00
NEXT        1      261.1        11      12      17.89
NEXT        2      72.3         9       11      23.01
NEXT        3      18.4         7       10      28.89
NEXT        4      4.6          5       10      40.93
NEXT        5      1.2          3       10      52.52
Reflection  --     1,036.2      13      13      11.94
==========  =====  ===========  ======  ======  ===========

NEXT block 0 needed 14 bits and the windows 13, and both were widened to
that. The largest reflection sets the window width (WIN_COEF_W). The echo
and NEXT responses of the channel class do not depend on cable length.

Replica Pipeline and L_AFE
--------------------------

Canceller lag 0 is defined at L_AFE = 24 symbols (12 cycles). The replica
sum for ADC symbol m is

   S[m] = E_p[m] + sum_q N_qp[m]
   R[m] = sat18( (S[m] + 1 + ((S[m] >>> 2) AND 1)) >>> 2 )

where E_p[m] = sum_l P(c_l, x_p[m - 24 - l]) over the dense echo taps of pair
p, and N_qp is the same sum over the NEXT path from disturber q into pair p
with x_q. S is exact at 2^-8 ADC code and is rounded to the replica LSB of
2^-6 with ties to even, then saturated. The sums follow the fast-FIR
arithmetic above, with Y1 formed as C - A - B. Because each sub-filter rounds
its own rows, Y1 differs from a direct-form sum, so a model must form the
three sub-filters as the RTL does. The replica that the residual stage
subtracts from ADC symbol n is taken from the replica sums by the lag
origin k and the interpolator coefficients C of Section 15.4:

   r[n] = sat18( ( sum_{j=-3..4} C[j] R[n + k + j] + 2^13 ) >>> 14 )

With k = 0 and f = 0 the coefficients are the unit centre tap, so
r[n] = R[n] exactly. The stages from the DAC port to the residual subtraction are listed
below.

======  ==============================================================
Cycles  Stage
======  ==============================================================
1       DAC input register
1       carrying the other pairs' words across the die (all paths)
3       fast FIR: input multiples, head multiply-accumulate, post-add
1       replica sum of echo and NEXT, rounded and saturated to 18 bits
4       look-ahead of 8 symbols for the select and the interpolator
1       whole-symbol select of 8 samples per lane
1       interpolator products
1       interpolator sum, rounding and saturation (replica register)
======  ==============================================================

The ADC word presented 12 cycles after a DAC word meets the replica of that
DAC word's lag 0 in the residual stage when k = 0, so L_AFE = 24 symbols.
The replica sum of ADC symbols 2e and 2e + 1 is registered in cycle e - 6,
and the replica register in cycle e + 1. The select reads the replica sums
of cycles e - 10 to e - 2 in cycle e - 2, which covers R[2e - 7] to
R[2e + 9], so k from -4 to 4 with taps j = -3 to 4 needs no more look-ahead
than the pipeline had before the timing unit.

Area
----

The area of the fast-FIR filters is measured by ``make synth`` on three
full-size filters of their own, selected with SYN_UNITS: the dense echo
filter (unit ffir_echo, 192 taps), a NEXT path (ffir_next, 96 taps) and a
window engine (ffir_window, 24 taps). The table gives the area in NAND2-eq
per filter tap for the tap product of Section 5.2 and for two recodes that
were built and measured and are not used: radix-4 Booth rows rounded to even
at column 8, and radix-8 rows kept exact with one rounding per tap. The
slack is the worst setup slack of the filter in use at 2.5 ns (slow corner,
before placement).

===========  ====  ================  =======  ===================  ==========
Filter       Taps  Radix-8 (in use)  Radix-4  Radix-8, exact rows  Slack (ps)
===========  ====  ================  =======  ===================  ==========
Dense echo   192   1,517.4           1,676.7  1,761.5              750.0
NEXT path    96    1,412.9           1,572.2  1,657.1              754.0
Window       24    1,734.2           1,844.2  1,952.0              989.7
===========  ====  ================  =======  ===================  ==========

The breakdown of the radix-4 filter follows. Flops are counted by register
in the netlists, and every enabled flop is charged 2.25 NAND2-eq for its
enable multiplexer. The coefficient write enables and the lane multiplexer
were measured on a copy of the filter without its multiply-accumulate
chains. The row selection and the carry-propagate adds are estimates from
the same logic mapped alone with the same script, and the last line is the
rest of the measured total.

=================================================  ========  ========
Item (NAND2-eq per tap)                            Echo      NEXT
=================================================  ========  ========
Coefficient flops                                  79.2      75.8
Coefficient write enables, lane multiplexer        64.2      61.8
H0+H1 flops, enables and adders                    93.5      88.3
Partial-sum flops                                  136.3     126.7
Partial-sum enables                                61.3      57.0
Input multiples and post-add registers             4.9       9.3
Row selection and recode                           445.0     422.2
Carry-propagate adds                               205.7     190.1
Compressors, buffers and the rest                  586.7     540.9
Total                                              1,676.7   1,572.2
=================================================  ========  ========

The radix-8 recode keeps the coefficient, H0+H1 and partial-sum registers
of the radix-4 filter, so its saving of 159.3 NAND2-eq per tap in both the
dense echo and the NEXT filter lies in the row selection, the recode and
the compressors. Its rows are a third fewer, and each rounded row drops the
columns below 2^8 in full, because the round-up flags depend only on the
multiple and the row and are formed once per sub-filter. Each kept row bit
selects one of four multiples and is then inverted for a negative digit. The
exact radix-8 variant must sum the low columns for the carry into column 8
and its single rounding, which costs more than its smaller compressor saves.

The enable multiplexers of the coefficient, H0+H1 and partial-sum flops were
bounded on a copy of the radix-8 filter whose registers take gated clocks
instead of enables (an AND of the clock with the enable, hard reset
included). That copy measured 1,407.2 NAND2-eq per tap for the dense echo
filter and 1,309.4 for the NEXT path, 110.2 and 103.5 below the filters in
use. One ASAP7 clock gate per coefficient register (ICGx1, 4.5 NAND2-eq)
would return about 4.5 of that per tap.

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
keeps them as 4-bit codes x_q = regq_code(x, 7) in a decimated chain of
REGR_CHAIN_LEN entries per pair that shifts once per frame. During canceller
LMS frame F (Section 7.1), output o_regr[b] of pair p holds

   regq_code(x_p[16(F - b - 2) + 8], 7)   for b = 0 to REGR_OUTPUTS - 1 = 66.

The chain reaches from the newest regressor that a frame needs to the oldest
one. With integer division,

   REGR_CHAIN_LEN = (2 CANC_ERR_LAT + L_AFE + BF_DELAY + 16 + 1,023) / 16 + 1 = 71

where CANC_ERR_LAT = 20 cycles is the canceller error latency including the
deskew complement, L_AFE is 24 symbols, BF_DELAY = 32 symbols is the delay of
the back-filter (Section 7.7), 16 symbols are the extra block taken at a
negative lag origin (Section 15.6) and 1,023 is the last window tap. The
first (2 CANC_ERR_LAT + L_AFE) / 16 = 4 entries lie ahead of output 0, so
there are REGR_OUTPUTS = REGR_CHAIN_LEN - 4 outputs. The largest output that
a lane or the placer selects is 63 + 3 = 66 (Section 7.7), and an assertion
checks that every selected output lies inside the chain.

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
canceller LMS frame F covers cycles 8F + 20 to 8F + 27. From the equalizer
state on, the canceller lanes take these errors through the back-filter of
Section 7.7, which delays them by exactly two frames, so the phase, the frame
and the read schedule stay the same and the regressors move by two chain
outputs. The FFE and DFE take
the tentative error, which reaches the engine for symbols
n = 2(E - 8) + par, so their phase is p = E mod 8 and frame F covers cycles
8F + 8 to 8F + 15.

The architecture asks for the FFE and DFE to take the final error on aligned
timing. They take the tentative error instead, because the aligned error
depends on the pair's deskew and would give every FFE and DFE lane a phase
and a regressor delay per deskew value. The two errors are equal in
training. In data mode they differ by the FEXT residual, which is
uncorrelated with the pair's own regressors. FEXT keeps the aligned error.

The regressors per class during frame F are as follows, for the canceller
classes in the echo-only and crosstalk states and with k = 0. Section 7.7
gives the offset from the equalizer state on and Section 15.6 that of the
origin.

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
the end of cycle E + 2, so the filters use it from cycle E + 3. The step
size is applied to the error before it reaches the lanes, once per pair,
class and lane parity, so a lane holds no variable shifter. With the
quantized error e_q, the regressor code x_q, the step shift m of the class,
the dither d (8 bits) and the leak flag v of cycle E,

   e_m = (e_q * 2^12) >>> m
   t   = sigma * x_q * e_m
   k   = v ? C : 0
   C'  = sat_Ws( C + ((t - k + 16 d + 8) >>> 12) )

where sigma = -1 for the FFE and +1 for every other class, and Ws is the
stored width of the tap. The update is computed at LMS_FRAC = 12 bits below
the stored LSB, so e_m is exact for every step shift up to 12. The dither
fills bits 4 to 11 of that fraction and the constant 8 rounds the bits
below it. Adding d before truncation makes the rounding unbiased and spreads
its error as noise, following *Multichannel coherent arbitrary waveform
generator* (thesis), Sections 2.4.4 and 3.2.2. When the sum leaves the
range, C' is clamped and the class's saturation status bit is set in the
clock cycle after the clamped write at the end of E + 2. A W1C clear that
completes in that clock cycle leaves the bit set. A coefficient never wraps.

The step shift is the one that applies in cycle E (Sections 7.5 and 13.2),
and e_m is registered at the end of E, so all lanes of one error use it in
E + 1. A lane forms x_q e_m by selecting among e_m, 3 e_m, 5 e_m and 7 e_m
and, for FEXT, their doubles. The lanes therefore accept only the regressor
codes that Sections 7.1 and 13.2 give: odd levels from -7 to 7 for the
cancellers and the FFE, +1 or -1 for the DFE, and every level from -7 to 7
for FEXT.

Leakage subtracts the coefficient at the fixed shift of 12 bits on one visit
in every 2^n of a tap. With the LEAK field L of the class's step register,
L = 0 disables leakage, and otherwise n = max(L - 12, 0) and

   v = ( (E >> 3) mod 2^n == 0 )

where E is the enabled cycle of the read, counted from 0 at the end of the
flush (Section 2.3). Every tap is read once in every 8 enabled cycles, so
exactly one of every 2^n consecutive visits of a tap leaks, and the mean
leakage per visit is C 2^-max(L, 12). The leak is dithered with the update.
The flag is formed once per engine from a shared count of enabled cycles.

Errors and Regressor Codes
--------------------------

The engine quantizes with errq_code(v, k) = sat8((v + 2^(k-1)) >>> k) and
regq_code(v, k) = clamp(2 (v >>> k) + 1, -7, 7).

================================  ===============  ================================
Error                             Source value     e_q
================================  ===============  ================================
Canceller, echo-only, crosstalk   residual s       errq_code(s, 4)
Canceller, equalizer and later    final error      errq_code(e, 2), back-filtered
FFE, DFE                          tentative error  errq_code(e, 2)
================================  ===============  ================================

The residual of symbol n is delayed to reach the engine with the same latency
as the final error. The final error of symbol n passes a complement delay of
16 - d symbols after the final slicer, so every pair's canceller error
arrives in cycle floor(n/2) + 20 whatever its deskew.

A deskew change makes one canceller frame of the pair straddle two deskew
values. Let the deskew stage use d0 up to a frame boundary and d1 from the
next enabled cycle c0 on. The canceller LMS frame that starts in cycle c0 + 4
takes the symbols n = 2(c0 - 16) + k, k = 2p + par from 0 to 15, of which
those with n + d0 < 2(c0 - 8) passed the deskew stage with d0 and the others
with d1. The complement delay and the validity of symbol k in that frame are
given in the table below. Every other frame uses 16 - d with the deskew d of
the frame boundary before it.

=========================  ================  ==========================
Symbol k of the frame      Complement delay  Canceller error
=========================  ================  ==========================
k < 16 - d0                16 - d0           valid if the slicer was on
16 - d0 <= k < 16 - d1     16 - d1           not valid
otherwise                  16 - d1           valid if the slicer was on
=========================  ================  ==========================

Without a change the table gives 16 - d for every symbol. An increase
(d1 > d0) makes the deskew stage pass d1 - d0 symbols twice. Their errors are
taken from the first pass and every error stays valid. A decrease (d1 < d0)
skips the d0 - d1 symbols k = 16 - d0 to 15 - d1, which never reach the final
slicer, and exactly their canceller errors are not valid. While the lag
origin of Section 15.6 is not zero, the deskew-change table applies to the
symbols, and the origin delay moves each symbol's error with its validity.
The lanes with an
invalid error skip their update as in Section 7.5. The echo, NEXT and window
lanes all take this error, from the equalizer state on through the
back-filter, where a position that is not valid makes 24 filter outputs not
valid (Section 7.7). FEXT lanes take the final error on aligned timing
(Section 13.2), which passes no complement delay, so the rule does not apply
to them.

Dither LFSR
-----------

Each pair has one 32-bit Galois LFSR, held at its seed during reset and flush
and advanced by LFSR_STEPS = 8 steps in every enabled cycle. One step is
s = (s >> 1) ^ (s[0] ? 0x80200003 : 0), the polynomial
x^32 + x^22 + x^2 + x + 1, which has the maximal period 2^32 - 1, and the
eight steps are one XOR network. The seeds of pairs 0 to 3 are 0x0000ACE1,
0x12345678, 0x9E3779B9 and 0x7F4A7C15. Lane k of a pair takes d = low 8 bits
of s rotated right by (8k mod 32), with s the state held in the lane's read
cycle. The Galois form and the dither argument follow *Multichannel coherent
arbitrary waveform generator* (thesis), Section 2.4.5.

Neighbouring lanes therefore take disjoint bytes of one state, and a lane's
successive updates, one frame apart, are 64 steps apart, so their dither
values share no bit. Lanes k and k + 4 take the same byte in one cycle. They
serve taps 32 lags apart, whose rounding errors then agree, which adds no
error power to the replica because their regressors are uncorrelated. A
single step per cycle, as first built, gave neighbouring fields a shared bit
and successive values of a tap only 8 steps apart, and the unit test measured
their correlation above its bound.

The lanes of a pair are numbered from 0, at their full-size positions, so a
reduced build keeps the same dither fields.

============  ===================================  =========
Class         Lane k                               Range
============  ===================================  =========
Dense echo    2b + par                             0 to 23
NEXT          24 + 12j + 2b + par, j-th disturber  24 to 59
FFE           60 + 2b + par                        60 to 63
DFE           64 + par                             64, 65
Window        66 + 4w + 2b + tp, engine w          66 to 85
FEXT          86 + 2j + par, j-th disturber        86 to 91
============  ===================================  =========

The NEXT disturbers of pair p are the other pairs in ascending order.

Step Sizes and Enables
----------------------

Each class has a training shift, a tracking shift and a leakage field in the
step register of its class. The sequencer table of Section 10 chooses which
step applies and which classes adapt, and the canceller gate of Section
10.2 may add to the shift of the echo, NEXT and window classes of one pair.
No lane updates while the global
FREEZE bit is set, during a reset or flush, or when its error is not valid.
A lane whose error comes from pair p skips its update while that pair's clip
window is open (Section 8.2). The FFE lanes of the precursor taps also skip
their update on the slave while the timing loop runs (Section 15.9). The
skipped slot leaves the coefficient unchanged.

Coefficient Access Channel
--------------------------

An APB access to COEF_DATA goes through the lane of the addressed tap. It is
served in the first enabled cycle E, at least two clock cycles after the APB
access phase began, in which that lane reads that tap. A read returns the
stored value held in E. A write stores the written value, saturated to the
tap's stored range, at the end of enabled cycle E + 2 in place of that slot's
update. The access completes (PREADY high) in the clock cycle after E + 2,
which at 5G and 2.5G comes before enabled cycle E + 3. An address outside
the built taps, an access during a reset or flush, an access while the soft
reset bit is set, and an access while a save or restore runs (Section 16.5) end
with PSLVERR and no effect.

Back-Filtered Canceller Error
-----------------------------

From the equalizer state on, the cancellers sit ahead of the FFE and adapt on
the slicer error. Paired with the regressor of the same symbol, that error
converges only while the FFE phase stays within 90 degrees of the main-tap
delay at every frequency, and a far-end phase near half a UI puts a 100 m FFE
at that limit near Nyquist. Each pair therefore passes its canceller error
through the time-reversed FFE before the dense echo, NEXT and window lanes
and the placer take it, and the regressors are taken later by the filter's
delay. The product is the gradient of the slicer MSE with respect to a
canceller tap, weighted by abs(F)^2, which is never negative. The filter is
off the receive path, so no latency of Section 4 changes. The FFE, DFE and
FEXT lanes keep the plain error, and in the echo-only and crosstalk states the
cancellers keep the residual, as Section 7.3 gives.

The inputs are the sequences of the canceller error port of Section 15.6,
indexed by the enabled cycle E in which the port carries them:

=================  ===========================================================
Sequence           Value on lane parity par of the port in cycle E
=================  ===========================================================
g[2E + par]        final error code errq_code(e, 2) after the origin select
v[2E + par]        its validity, 0 in every cycle of a reset or flush
h[2E + par]        shadow error e_s of Section 11.3 formed from it
=================  ===========================================================

Each pair rounds the filter values f_i (16 bits, LSB 2^-14, Section 8.4) of
all 24 FFE taps to BF_COEF_W = 6 bits,

   b_i = clamp( (f_i + 2^9) >>> 10, -32, 31 )       i = 0 to 23

so that a main tap of 1.0 gives 16. The filter outputs of port position j are

   t[j]   = sum_{i=0..23} b_i g[j + i - 4]
   eb[j]  = errq_code(t[j], 4) = sat8( (t[j] + 8) >>> 4 )
   vb[j]  = AND_{i=0..23} v[j + i - 4]
   ebs[j] = errq_code( sum_{i=0..23} b_i h[j + i - 4], 4 )

The products are exact (6 by 8 bits) and each sum is exact in 18 bits. Every
b_i of one output j is rounded from the f_i held in enabled cycle
floor(j/2) + 10. With the reset FFE (main tap 1.0, the others zero) eb[j] is
g[j] exactly. The shadow filter uses the same b_i and the validity vb.

Output eb[j] needs g[j + 19], which the port carries in cycle floor(j/2) + 10,
and the products, the sum and the rounding take three cycles more. The delay
is rounded up to BF_DELAY_FRAMES = 2 frames (16 enabled cycles, 32 symbols),
so in enabled cycle E the lanes of parity par can take eb[2(E - 16) + par],
vb[2(E - 16) + par] and ebs[2(E - 16) + par]. Because the delay is a whole
number of frames, the canceller LMS phase and frame of Section 7.1 and the
read schedule of every lane are unchanged.

The error that a canceller lane takes in read cycle E depends on the training
state held in E, as the table below gives.

====================================  ==================  ==================  ========
State in cycle E                      Echo, NEXT, active  Shadow lanes        Validity
                                      windows, placer
====================================  ==================  ==================  ========
Echo-only, crosstalk                  residual of E       not used            --
Equalizer, DFE-export, data, retrain  eb[2(E - 16)+par]   ebs[2(E - 16)+par]  vb
====================================  ==================  ==================  ========

Updates stop as Section 7.5 states, with FREEZE and the clip window taken in
the read cycle E.

An error taken from the filter was paired, at the port, with the regressors
of cycle E - 16, which the chain holds two outputs further on in cycle E.
Wherever Sections 7.1, 11.4 and 12.1 name chain output o_regr[b]
(b = 0 to 63) for a canceller lane or the placer, the lane or the placer takes
chain output b + s_E with

   s_E = 2 + o_(E-16)    in the equalizer, DFE-export, data and retrain states
   s_E = o_E             in every other state
   o_E = 1 when k_E < 0, and 0 otherwise

where k_E is the origin of Section 15.6 for cycle E (the split register held
in cycle E - 22), which is 0 during a reset and the flush. The largest
output taken is 63 + 3 = 66, which the chain of Section 6.3 holds.

A deskew change (Section 7.3) reaches the lanes through the filter. An
increase keeps every position valid. A decrease leaves the positions
j = 2(c0 + 4) + k, 16 - d0 <= k <= 15 - d1, of the frame that starts in
cycle c0 + 4 not valid, so vb[j] is 0 for
2(c0 + 4) - 3 - d0 <= j <= 2(c0 + 4) + 19 - d1, and the lanes skip those
outputs in cycles floor(j/2) + 16. In the same way every output whose sum
holds a position that is not valid is itself not valid, for example the
outputs up to four positions after the slicer turns on.

The lag origin, the window start lags and the shadow moves act on the
sequences at the port, so every rule that Sections 11 and 15.6 give for the
error of a cycle applies to g and h, and the filter follows them 16 cycles
later.

FFE and AGC
===========

Offset and Residual
-------------------

The residual stage forms s = sat18(a * 2^6 - o - r) from the ADC input
register, the offset and the replica. In every enabled cycle E in which the
offset loop runs,

   o <- sat16( o + ((s_0 + s_1 + 2^(k-1)) >>> k) ),   k = OFFSET_CTRL.SHIFT

using the two residual lanes held in cycle E, which carry the ADC symbols
2(E - 2) and 2(E - 2) + 1. The rounding term is zero for k = 0.

The loop runs only in cycles in which the training state held in that cycle
is silent, echo-only or crosstalk. The partner does not transmit in these
states, so the residual carries the offset, the noise and the canceller
residual only. From the first enabled cycle of the equalizer state on, the
residual also carries the far-end signal, and o holds its value. A command
or schedule back to one of the three states resumes the loop. It also stops
during a reset, a flush, FREEZE and the pair's clip window. The offset
register is cleared by either reset.

Clip Detection
--------------

A rail code (-512 or 511) on either lane of the ADC input register counts one
in the pair's clip counter (saturating at 16 bits), sets the pair's sticky
clip bit, and loads the pair's clip window counter with CLIP_WINDOW. The
counter decrements in every enabled cycle, and the window is open while it is
not zero.

Digital Gain and AGC
--------------------

The gain stage forms z = sat16((s * G + 2^11) >>> 12) on both lanes. The
gain is held in an 18-bit unsigned register Gx = 16 G + f, in which the four
fraction bits f (0 to 15) lie below the LSB of G. The multiplier, GAINn and
the save store use the integer part G = Gx >> 4. Every load of the gain sets
Gx to 16 times the loaded value, so f = 0. G is loaded from GAIN_INIT at
reset and flush, and from the saved gain at a restore.

The AGC runs only in the equalizer state. It uses two frame counts of the
sequencer, both 16 bits wide and saturating. F is the frame count of the
state, 0 in its first frame. Q counts the frames since the later of the
state's entry and the last code step. Q is cleared wherever F is cleared,
and also at the end of every enabled cycle in which the timing unit applies
a loop step or a TIM_STEP step to the code (Section 15.2). Otherwise Q rises
by one at every frame boundary at which F rises, and it keeps rising once F
has saturated. A clear wins over a rise in the same cycle. A PI_CODE write is
not a step, and neither is a step that a PI_CODE write or a restore drops.

The AGC is active in an enabled cycle of the equalizer state when::

   CTRL.MASTER = 1:   Q < AGC_DWELL
   CTRL.MASTER = 0:   F < AGC_DWELL, or
                      TIM_CTRL.ENABLE = 1, RESTART != 0 and
                      RESTART <= F < RESTART + AGC_DWELL

where RESTART is AGC_CTRL.RESTART, the sum is exact, and CTRL.MASTER,
TIM_CTRL.ENABLE and AGC_CTRL are those held in that cycle. The first window
sets a roughly right gain before the FFE trains. On a slave the loop still
pulls in during that window (Section 15.2) and the level it sees is off by
several percent, more than the FFE takes up at its training step, so the
slave measures the gain a second time once the loop has locked.

The master's loop acquires the partner's phase during the equalizer state,
most of the state from near half a UI (Section 15.2), and a gain
set in the first window is measured off the symbol centres (about 10 % high
at a quarter UI). The master's window
therefore restarts at every code step and closes only once the code has been
still for AGC_DWELL frames, and the last gain of the state is measured on the
phase that the loop has reached. A master whose code does not move has the
first window alone.

While the AGC is active it sums the level of each frame. In the enabled
cycle with phi = 0 the level sum A is
loaded with abs(z_0) + abs(z_1) from the gained-sample register held in that
cycle, and the two magnitudes of each later enabled cycle of the frame
(phi = 1 to 7) are added to it. abs() is exact (abs(-32768) = 32768). In the
enabled cycle with phi = 7 the frame's sum, which includes the magnitudes of
that cycle, updates the gain at the end of that same cycle:

   normal update:  Gx <- clamp(Gx - 16 ((A - 32768) >>> AGC_SHIFT), 0, 262143)
   fine update:    Gx <- clamp(Gx - ((A - 32768) >>> AGC_SHIFT), 0, 262143)

The target 32768 is 16 magnitudes of 2048. The update is made only if the AGC
ran in all eight enabled cycles of the frame. In each of them the AGC must
have been active and the pair running, and neither FREEZE nor the pair's clip
window may have stopped it. Gx is held in every other cycle.

The fine update is made when CTRL.MASTER = 1 and F >= AGC_DWELL, which is a
master's window that a code step has reopened after the first window.
CTRL.MASTER and F are those held in the update cycle. Every other update is
a normal update (the first window of either role and the slave's second
window). The integer part of a normal update is
clamp(G - ((A - 32768) >>> AGC_SHIFT), 0, 16383) for any f. A reopened window
averages the level over about 16 times as many frames, so it follows the
phase that the master's loop reaches (near lock at most about one code in
170 frames, Section 15.2) without the frame-to-frame noise of the level sum on a long cable. The
fraction bits keep the slow update as fine as that of the first window, so
the gain comes to rest within about 16 LSB above the level.

With the default AGC_SHIFT of 8 the gain error falls by about 1/16 per frame
in a normal update and by about 1/256 in a fine update.
The gain settles within about 50 frames of a 256-frame window, and its noise
is that of a 256-sample mean. The reset RESTART of 768 frames opens the
second window as the training loop finishes settling, and the gain reaches
the locked level well before the window closes.

FFE
---

The FFE has 24 taps and P = 4 precursor taps:

   y[n] = sat16( ( sum_k floor(f_k z[n + 4 - k] / 2^10) + 8 ) >>> 4 )

with f_k = F_k >>> 4 from the stored coefficient F_k. The product of tap k
with z[m] uses the coefficient held in the cycle in which z[m] is in the
gained-sample register. The main tap k = 4 resets to 1.0 (stored 2^18) and
the others to zero. On the slave the precursor taps 0 to 3 are held while the
timing loop runs (Section 15.9).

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
16) so that the four pairs reach the FEXT stage aligned. The deskew value is
taken at a frame boundary. A DESKEW field above 16 reads back as written and
acts as 16 in the deskew stage, the complement delay and the FEXT windows.
The link monitor never applies such a value, because a spread above 16 sets
SKEW_ERR (Section 14.2).

FEXT Stages
-----------

Three stages hold the FEXT look-ahead, product and subtraction (Section
13), so the final slicer takes u' = sat16(u - F).

The slicer hands the bank both its held deskew value and the value that the
next cycle will hold. The two differ only in reset and in the enabled cycle
that takes a new value at a frame boundary. The bank uses the second to take
the product window one cycle early.

Final Slicer, Fold and Soft Output
----------------------------------

In data mode the final slicer folds v = u' wrapped to 13 bits (range [-16,
16) units), decides L = 2 (v >>> 9) + 1, and outputs the hard index
(v >>> 9) + 8. The fold is symmetric and lossless for in-range symbols:
every u' with abs(u') < 16 units is unchanged. In training, the decision is the
tentative one, hard bit 0 is 1 for d = +1 and the other bits are 0, and
v = u'. The final error is e = v - 256 L in data mode and e = u' - 2048 d in
training. The soft symbol is sat8((v * SOFT_SCALE + 2^11) >>> 12).

Lane Crossbar
-------------

Output lane i carries physical pair LANE_MAP[i]. The default is the identity.
Soft scaling and the crossbar use SOFT_SCALE and LANE_MAP as held in the
enabled cycle at whose end the output register is loaded.
A LANE_MAP written by software that is not a permutation is used as written.
A pair named on two lanes appears on both, and a pair that is not named is not
output. o_soft_valid follows the slicer state of the named pairs. The link
monitor never applies such a map, because it sets LANE_ERR instead.

Training Reference
------------------

During training the partner sends its role's PRBS on every lane, so each
pair's next training symbol follows from its last 15 by the recurrence of
the partner's polynomial (Section 17). Each pair checks its tentative
decisions against that recurrence, and once they agree it locks a local
generator to them. From then on the generator's symbol, not the decision,
drives the pair's training arithmetic. Decision-directed training at a
slicer SNR near 0 dB converges slowly or not at all, while the generator's
symbols are right from the lock on. The reference is enabled by
REF_CTRL.ENABLE, and the same rules hold on every pair.

The rules below are stated for the two symbols that the tentative register
holds in an enabled cycle c, symbol n on lane 0 and n + 1 on lane 1. The
decision bit is a[n] = 1 for d[n] = +1. The recurrence is that of the
partner's polynomial, chosen by CTRL.MASTER:

   f(x) = x[n-14] XOR x[n-15]                                (MASTER = 0, PRBS_M)
   f(x) = x[n-5] XOR x[n-10] XOR x[n-14] XOR x[n-15]         (MASTER = 1, PRBS_S)

Each pair holds a lock flag LOCK, a mismatch count COUNT (8 bits,
saturating at 255), a run count RUN (4 bits, saturating at 15) of the
symbols in a row whose prediction matched, a window count WPOS and a
generator G of 15 bits. G holds the training decisions t of the 15 symbols
before symbol n. The prediction and the training decision of the two
symbols are

   p[n]     = f(G)
   t[n]     = (LOCK and train) ? p[n] : a[n]
   p[n + 1] = f(t[n], G)
   t[n + 1] = (LOCK and train) ? p[n + 1] : a[n + 1]

and the mismatch of each symbol is m = a XOR p. G shifts in t[n] and
t[n + 1] at the end of every enabled cycle, whatever the state. While the
pair is not locked t equals a, so G holds its last 15 decisions and p is
the recurrence applied to them. At the moment of a lock G already holds the
15 newest decisions, and from then on it runs free as the generator.

A cycle is a training cycle (train) when ENABLE is set and the symbols of
the tentative register were decided in the equalizer, DFE-export or retrain
state with the slicer on, which Section 9.1 and the state table give by the
state that the tentative slicer used for them. ENABLE, CTRL.MASTER, the
state and the clip window are all taken as held in the enabled cycle in
which the tentative slicer decided the two symbols (cycle c - 1), and kept
with them, because lane 1's feedback needs t of lane 0's symbol in that
cycle. LOCK and G are those held in cycle c, and WINDOW, LOCK_LEVEL and
LOSS_LEVEL are taken as held in cycle c. A state change is a change of the
state code, so a command to the state already held restarts its dwell but
does not clear the lock. At the end of cycle c:

1. If c is not a training cycle, or the state of its symbols differs from
   that of the symbols of the previous enabled cycle, LOCK, COUNT, RUN and
   WPOS clear.
2. Otherwise, if the pair's clip window (Section 8.2) was open when the
   two symbols were decided, RUN clears and LOCK, COUNT and WPOS hold.
3. Otherwise COUNT adds m[n] + m[n + 1] and WPOS adds 2, and RUN counts the
   two symbols in symbol order: RUN becomes 0 if m[n + 1] = 1, else 1 if
   m[n] = 1, else min(RUN + 2, 15). When WPOS reaches 2^W symbols,
   W = max(REF_CTRL.WINDOW, 4), the window ends in this cycle, and the
   counts of both of its symbols are included. At a window end an unlocked
   pair sets LOCK when COUNT is below REF_CTRL.LOCK_LEVEL and RUN, with
   this cycle's update, equals 15, and otherwise stays unlocked until a
   later window end. A locked pair with COUNT above REF_CTRL.LOSS_LEVEL
   clears LOCK and sets its STATUS.REF_LOSS bit. COUNT and WPOS then clear,
   and RUN runs on across the window end.

A RUN of 15 at the lock means that every one of the 15 decisions that the
lock leaves in G matched its prediction from the decisions before it. A
wrong decision among them mismatches its own prediction, so the run
excludes a single wrong decision, which a COUNT below LOCK_LEVEL alone does
not. Two errors can still pass, such as two placed 14 or 15 symbols apart
on PRBS_M with the first just before the run, where the second matches the
prediction that the first one flipped, but only at the square of the error
rate. Because RUN clears in a clip window, whose decisions G shifts in
unchecked, an unlocked pair locks no earlier than the window end at which
15 symbols decided after the clip window have matched.

Both resets clear LOCK, COUNT, RUN, WPOS and G, and the flush then shifts
its decisions into G. A state change clears the lock, so the equalizer,
DFE-export and retrain states each lock afresh, which takes at least one
window after their entry. A fast retrain enters the retrain state from data
mode and locks there in the same way. In data mode the reference is idle
and t is not used, so the fold, the data decisions and every data-mode
error are those of the decisions, and no loss bit can be set by a link-up.
A clip burst neither counts mismatches nor ends a window, so it never drops
a good lock.

The training decision t replaces the decision d = 2a - 1 of a training
symbol in every use except the hard output: the DFE feedback of every later
symbol (Section 9.1, including lane 0's symbol in the feedback of lane 1),
the DFE regressor, the tentative error e_t = u - 2048 t, which feeds the
FFE, DFE and canceller lanes, the shadow error and the Mueller-Muller
detector (Section 15), and the final error e = u' - 2048 t of the deskewed
symbol, which feeds the link monitor's MSE. Deskew delays t with u. The
hard output of a training symbol stays the decision a. LOCK of each pair
reads in STATE.REF_LOCK as held in the cycle of the read.

Training Sequencer
==================

The sequencer states and what each one adapts are listed below. Train and
track name the step shift used, and dwell in the gain column stands for the
AGC windows of Section 8.3.

===========  ====  ================  =====  =====  ======  =====  =====  =========
State        Code  Slicer            Echo   NEXT   Gain    FFE    DFE    Canc. err
===========  ====  ================  =====  =====  ======  =====  =====  =========
Silent       0     off               --     --     --      --     --     --
Echo-only    1     off               train  --     --      --     --     residual
Crosstalk    2     off               train  train  --      --     --     residual
Equalizer    3     PAM2 with DFE     track  track  dwell   train  train  final
DFE-export   4     PAM2, DFE frozen  track  track  --      train  --     final
Data         5     PAM16 fold        track  track  --      track  --     final
Retrain      6     PAM2, DFE frozen  track  track  --      train  --     final
===========  ====  ================  =====  =====  ======  =====  =====  =========

The state changes only at a frame boundary, and every stage uses the state
held in the cycle in which it works. A pending command (CMD.GO) wins over a
due schedule, which wins over an expired dwell timer. The dwell timer of a
state counts frames from its entry. At DWELL[state] frames (0 disables it)
the sequencer moves from each of the states 0 to 4 to the next state in the
order of the table, and from the retrain state to the data state. The data
state has no dwell move, so DWELL5 has no effect. A schedule is due when
SCHED_CTRL.ARMED is set and the symbol counter held in the boundary cycle
has reached SCHED_SYMBOL, and taking it clears ARMED. A command or schedule
for state 7 sets STATUS.CMD_ERR and is dropped. A dropped state-7 request
uses its boundary, so a dwell move due there waits for the next one.
The retrain state, its restore and its dwell
are described in Section 16.4. It adapts nothing until its restore
completes, and on the slave the timing loop coasts meanwhile (Section 15.2).

Readiness
---------

A dwell timer alone ends a state whether or not the link has converged. The
equalizer state therefore has a readiness rule. In every frame the
sequencer compares the four MSEp registers (Section 14.1) with READY_MSE.
Its readiness count R (16 bits, saturating) clears at every change of the
state code (a command to the state already held does not clear it) and at
every frame boundary at which any MSEp is above READY_MSE, and
counts one at every frame boundary at which all four are at or below it.
The MSEp values used are those held in the cycle of the frame boundary.
Because MSEp keeps its value across a state change and reads 0 after a
reset, a pair's MSEp counts only once the monitor has loaded it in the
current state, and R holds at zero at every frame boundary before all four
have been loaded since the last change of the state code or reset. A load
in the cycle of the boundary counts from the next boundary on. The link is
ready in a cycle when R as held in that cycle is at least READY_CTRL.FRAMES.

With READY_CTRL.ENABLE set, the dwell timer of the equalizer state ends it
only at a frame boundary at which the link is ready. Its dwell count keeps
counting frames past DWELL3 (saturating at 16 bits), and the sequencer moves
at the first frame boundary at which both the count has reached DWELL3 and
the link is ready. A command or a due schedule is taken as before, ready or
not. With READY_LIMIT not zero, the frame boundary of the equalizer state
at which the dwell count reaches READY_LIMIT sets STATUS.READY_TIMEOUT if
the link is not ready in that cycle, whether ENABLE is set or not and
whether or not that boundary also takes a command, a schedule or the dwell
move. R counts at every frame boundary, including one that a held retrain
request leaves unused, where the dwell count does not advance. The sequencer stays in the equalizer state, and still moves
once the link becomes ready, so firmware decides whether to restart.

The DFE-export and retrain states end when the partner changes to data, a
time that the exchange outside the block sets. There the rule holds no
transition and only reports. STATE.READY reads the readiness of the held
cycle in the equalizer, DFE-export and retrain states, whether ENABLE is
set or not, and 0 in every other state. Firmware waits for it before it
schedules the data transition.

Canceller Gate
--------------

In the equalizer and DFE-export states the slicer error is mostly equalizer
misadjustment until the FFE converges, and the cancellers would learn that
error as echo. A pair's echo, NEXT, window and shadow lanes therefore adapt
at a reduced step while that pair's MSE is above a gate:

   m' = min(m + GATE_CTRL.SHIFT, 31)   when the state is 3 or 4 and MSEp > GATE_MSE

where m is the step shift of Section 7.5 for the class, and the state and
MSEp are those held in the read cycle E of the update. The gate applies to
the errors of pair p only, and to no other class. The retrain state is not
gated. It never stops the
cancellers, because a gate that stopped them could hold the MSE above
itself for good. A SHIFT of 0 turns the gate off, and neither the gate nor
readiness acts in data mode.

Floating Echo Windows
=====================

Engines and Roles
-----------------

Each pair has WIN_ENGINES = 5 window engines of WIN_TAPS = 24 taps. Four are
active and one is the shadow. Engine w takes history stream w of its pair
(Section 6.2) at its start lag L_w, from 0 to WIN_LAG_MAX = 1,000, so tap k
of engine w sits at canceller lag L_w + k. An engine is the same two-parallel
fast FIR as the dense echo (Section 5), with 12 sub-filter taps, and its
output Y_w for symbol n is

   Y_w[n] = sum_k P(c_{w,k}, x_p[n - 24 - L_w - k])

formed with the three sub-filters of Section 5.1, at 2^-8 ADC code. Engine
outputs are registered at the same point as the dense echo output, and the
replica sum of Section 5.5 takes them in, ahead of its rounding to 2^-6 and
its saturation:

   S[n] = E_p[n] + sum_q N_qp[n] + sum_{w active, not settling} Y_w[n]

L_AFE and the 20-cycle latency do not change. The replica sum uses the
roles and settle flags held in the cycle in which it adds the engine
outputs. The shadow is never added.

The shadow index is held per pair (reset value 4). A swap makes the shadow
active and the engine it replaces the new shadow. The reset start lags are
192, 216, 240, 264 and 288 for engines 0 to 4.

Window coefficients have WIN_COEF_W = 13 bits at the common canceller LSB of
2^-16, stored with 4 more fraction bits like every adaptive tap. The channel
class puts a reflection at most 30 dB below the hybrid reference of 0.5 code
per DAC code, whose largest sampled coefficient is 1,036 LSB (Section 5.4),
so 13 bits keep 11.9 dB of headroom and 12 bits would keep only 5.9 dB.

Windows may overlap the dense span or each other. Overlapping taps then adapt
on the same error, so their sum converges to the response and the split
between them is arbitrary. The placer can make such an overlap, for example
when two neighbouring bins are placed in one pass, and the same rule
applies.

Placement and Settling
----------------------

An engine is placed by taking a new start lag at a frame boundary, from a
register write (manual placement), from the placer's direct placement, or as
the start of a shadow move. The engine then settles for WIN_SETTLE_FRAMES = 4
frames (32 enabled cycles, counted from the first cycle after the boundary).
While it settles, its output is left out of the replica sum and of the shadow
difference, its lanes do not update, and in the first 8 enabled cycles its
lanes write zero to every tap (a clear). The new lag reaches the history
store at the boundary that takes it, so the stream is exact from the 17th
enabled cycle after that boundary. The engine output held in cycle c depends
on the stream of cycles c - 15 to c - 3 (three pipeline stages, 12 sub-filter
taps and the z^-1 of B), so it is exactly the response to the stored
coefficients from the 32nd cycle, the last cycle of the settle. A placement
adds nothing to the replica until the engine has adapted.

A window copy (source s, destination d) and a window clear (destination d)
are commands through the register file. A copy sets L_d = L_s at the frame
boundary and, in the 8 enabled cycles after it, every lane of d writes the
value that the same lane of s reads in that slot in place of its update. A
copy is accepted only into the shadow engine. A copy into an active engine
sets WIN_STATUS.CMD_ERR and is dropped, as is a command with another
operation or an engine index above 4. A dropped command is answered at the
boundary at which a command would be taken, and it uses that boundary. A
clear keeps the lag and writes zero in those 8 cycles. Both then settle as a
placement does.

Placements, copies, clears and swaps are taken only at a frame boundary at
which no window-coefficient access is pending (an access of class 4 that has
begun and not completed, which it is until the end of the clock cycle in
which PREADY is high), no save is pending or running and no restore is
running, and never during a reset or flush. The placements of a restore are
the exception (Section 16.3). Otherwise they
wait for the next such boundary. At one boundary a pair takes one kind of
change, in the order of precedence manual placement, copy or clear, swap,
placer placements. The placer placements of one pass are taken together, and
each manual placement pending for the pair is taken together with the
others. The start of a shadow move is a placer placement and waits while
direct placements are pending. The rest wait.

Lanes read and write with the lag held in their read cycle, and the write
two cycles later goes to the tap that was read.

Shadow Moves
------------

In the equalizer, DFE-export and data states the placer moves a window by
shadow adaptation. It places the shadow at the new start lag and names the
victim, the active engine that the shadow will replace. After the shadow has
settled it adapts for PLACER_SHADOW_DWELL frames on the shadow error. The
swap is due at every boundary from the one that ends the dwell on, that is
from boundary WIN_SETTLE_FRAMES + PLACER_SHADOW_DWELL counted from the one
that started the move, with PLACER_SHADOW_DWELL as held at the boundary. It
is taken at the first of them that the interlock and the precedence allow,
and the shadow adapts until then. At the swap the shadow and the victim
exchange roles. The victim keeps its lag and coefficients and is not added to
the replica from that boundary on. The swap changes the replica only by what
the shadow has learnt.

The shadow updates only while a move is in flight and the shadow does not
settle, in the equalizer, DFE-export and data states. A move in flight ends
without a swap when a manual placement is requested (in the cycle of the
request), when the placer is disabled, and when a copy, clear or placer
placement of the shadow or the victim is taken. The shadow then keeps its
lag and coefficients.

The shadow error models the main path from the replica to the slicer. The
difference of the shadow and victim outputs passes the pair's origin select
and interpolator, a reduced copy of the FFE and the digital gain, so the
shadow converges to the taps that are right after the swap whatever the
origin, the fraction and the gain. For every symbol m of the pair

   D[m]  = Y_shadow[m] - Y_victim[m]       (0 while no move is in flight or the shadow settles)
   Dq[m] = sat8( D[m] >>> 6 )
   Di[m] = sat8( ( sum_{j=-3..4} Cq[j] Dq[m + k + j] + 2^6 ) >>> 7 ),   Cq[j] = sat9( (C[j] + 2^6) >>> 7 )
   t[m]  = sum_{i=0..7} fq_i Di[m + 4 - i],   fq_i = f_i >>> 8
   w[m]  = sat8( (t[m] Gq + 2^9) >>> 10 ),    Gq = G >>> 6

D[m] is taken in the cycle in which the replica sum adds the engine outputs
of symbol m, with the roles, the move and the settle flags held in that
cycle, at the fast-FIR output LSB of 2^-8 ADC code, so Dq has an LSB of 2^-2
ADC code. The origin k and the coefficients C[j] of Di[m] are exactly those
that form the replica r[m] of Section 5.5 (Section 15.4), so Di[m] follows
the replica of symbol m through every change of origin, fraction or
coefficients. The copy of the interpolator uses the coefficients rounded to
9 bits at an LSB of 2^-7, so the unit centre tap becomes 128 and, with k = 0
and that tap, Di[m] = Dq[m] exactly. Its products are exact (8 by 9 bits),
and the sum of the 8 products and 2^6 is exact in 20 bits before the shift
and the saturation. For every row of the table the error that the rounding
adds to the response is more than 40 dB below the response, in mean square
up to 0.95 of Nyquist.

The FFE coefficients f_i (filter value, 16 bits) and the gain G of w[m] are
those held in enabled cycle floor(m/2) + 4. The copy covers the FFE taps 0
to 7 (four precursors, the main tap and three postcursors) at 8 bits,
because the far postcursors change the shadow error by less than its
quantization. The products of t[m] (8 by 8 bits) and their sum are exact,
and so is t[m] Gq before the rounding.

The shadow error is formed on the canceller error port of Section 15.6. In
enabled cycle E the port carries on lane parity par the canceller error
e_q[n'] of Section 7.3 for the symbol n' = 2(E - 20) + par - d, with the
origin delay d of k_E, and the shadow error in the same position is

   e_s = sat8( e_q[n'] - w[n'] )

so e_q and w always belong to one symbol, and with k_E = 0 e_s reaches the
engine in cycle floor(n'/2) + 20. It passes the shadow back-filter of
Section 7.7 (h and ebs) before the shadow lanes take it. In the echo-only
and crosstalk states the placer places directly and the shadow does not
update.

Window LMS Lanes
----------------

Each engine has four lanes: block b (0 for taps 0 to 15, 1 for taps 16 to
23) and tap parity tp. Lane (w, b, tp) serves taps k = 16b + 2j + tp, with
j = 0 to 7 for block 0 and 0 to 3 for block 1. With L_w = 2h + r and the
canceller LMS phase p of Section 7.1, in every enabled cycle the lane

* takes the error of symbol parity par = (tp + r) mod 2,
* reads tap j = (p - h - (tp AND r)) mod 8 (a block-1 lane with j > 3 has no
  tap in that slot and does nothing),
* takes the regressor o_regr[B] of its own pair's chain with
  B = floor((L_w + k) / 16), moved to chain output B + s_E as Section 7.7
  gives.

This is the schedule of Section 7.1 at absolute lag L_w + k, so a start lag
only rotates the lane's tap order. The read, write-back delay, update, step
and dither follow Section 7.2. The step shift is the window class's training
shift for the shadow and for active engines in the echo-only and crosstalk
states, and its tracking shift for active engines from the equalizer state
on. Active engines take the canceller error and the shadow the shadow error,
both back-filtered from the equalizer state on (Section 7.7). Window lanes
adapt in the echo-only, crosstalk, equalizer, DFE-export and data states, and
stop as Section 7.5 states for the canceller classes. The dither lane numbers are
LANE_BASE_WIN + 4w + 2b + tp, from 66 to 85.

A COEF_DATA access of class 4 addresses tap k of engine w as TAP = 32w + k
(PATH is ignored). It is served in the slot in which lane (w, floor(k/16),
k mod 2) reads tap k. A write replaces the lane's write in that slot,
including a copy or clear write, and a read leaves that write as it is.

Window Placer
=============

Energy Search
-------------

The placer of each pair correlates the pair's canceller error with the
decimated regressors of its own chain. The span is divided into
PLACER_BINS = 64 bins of 16 lags, bin b holding lags 16b to 16b + 15. A pass
visits the bins in pairs (2i, 2i + 1), i = 0 to 31, and dwells on each pair
for DWELL canceller LMS frames. In every enabled cycle of the dwell, with LMS
phase p and the two errors e_q[par] that the canceller lanes take,

   acc[b][2p + par] += e_q[par] * o_regr[b]     for both bins b of the pair

where o_regr[b] is chain output b + s_E of Section 7.7, using the error and
the error validity of the window lanes (an invalid error or a clip
window adds nothing). While FREEZE is set or a restore runs, the placer adds
nothing, and its pass timing goes on.
Every accumulator starts at zero in the first frame of
a dwell. It is 19 bits wide, which holds the largest dwell of 255 frames
without overflow, because abs(e_q x_q) is at most 896. The bin energy is

   E_b = sum_{m=0..15} sat8( acc[b][m] >>> PLACER_SHIFT )^2

with the PLACER_SHIFT held at the canceller LMS frame boundary that begins
the last frame of the dwell. E_b is below 2^19.

DWELL is PLACER_SWEEP_DWELL in the echo-only and crosstalk states and
PLACER_DWELL in the equalizer, DFE-export and data states. A dwell and a pass
start at a canceller LMS frame boundary. At every boundary the placer decides
whether the frame that follows is the last of its dwell, which it is when its
number in the dwell, counted from 1, is at least the DWELL held in the
boundary cycle. A DWELL of 0 counts as 1. The last dwell of bin pair 31 ends
the pass, and the next pass starts with bin pair 0 at the same boundary.

The placer runs while PLACER_CTRL.ENABLE is set in those five states. An
enabled cycle in which ENABLE is 0, the state is none of the five, or the
state differs from that of the previous enabled cycle abandons the pass, with
its accumulators, its kept bins and any end of pass still to come, and
withdraws the placer's pending requests. A new pass starts with bin pair 0 at
the first canceller LMS frame boundary whose cycle does not abandon it.

Choice of Bins
--------------

A bin is covered when its lags meet the dense span (16b < ECHO_TAPS), the
taps L_w to L_w + 23 of an active engine, or those of the shadow while a move
is in flight. During a pass the placer keeps the four uncovered bins of
highest energy in a list sorted by falling energy. The list starts every pass
with four entries of bin 0 and energy 0. An uncovered bin enters ahead of the
first entry whose energy is below its own, and the last entry drops out. A
bin of energy 0 therefore never enters, and of two bins of equal energy the
lower one stays ahead. A window position for bin b is L = 16b - 4, clamped to
the range ECHO_TAPS to WIN_LAG_MAX.

The magnitude M_w of engine w is the sum of abs(C >>> 4) over the values that
its lanes read in the slots that have a tap, during the eight enabled cycles
of one canceller LMS frame. Each of the 24 taps is read once in that frame,
and M_w saturates at 2^16 - 1.

An active engine is a victim candidate when it is not locked, its M_w is
below PLACER_KEEP and its hold count is 0. Each engine has a hold count. It
is set to PLACER_HOLD when the engine takes a direct placement from the
placer, and for the shadow and the victim of a swap at the swap. Every count
above 0 falls by one at each end of pass, after the candidates are chosen, so
an engine sits out PLACER_HOLD passes. An abandoned pass leaves the counts
unchanged. The two levels PLACER_THRESH (a bin must exceed it) and
PLACER_KEEP (a window at or above it is kept) are the hysteresis that stops a
window from moving between two bins.

At the end of a pass:

* in the echo-only and crosstalk states, each of the kept bins, highest
  first, whose energy exceeds PLACER_THRESH is given to the victim candidate
  of least M_w (lowest engine on a tie) that is still free, as a direct
  placement,
* in the equalizer, DFE-export and data states, when no move is in flight,
  the highest kept bin above PLACER_THRESH starts a shadow move with the
  victim candidate of least M_w (lowest engine on a tie).

A pass that ends with no bin above PLACER_THRESH or no victim changes
nothing, and so does a pass that ends while a request of the placer is still
pending. The chosen bins of the last pass, their energies, the lags and the
move count are readable through the registers.

Pass Timing
-----------

The energies of a dwell whose last frame is canceller LMS frame F are formed
in frame F + 1, while the next dwell accumulates. The placer acts in the
following enabled cycles of frame F + 1, given by their LMS phase.

=====  =====================================================================
Phase  Action
=====  =====================================================================
4      bin 2i enters the kept list if it is uncovered
5      bin 2i + 1 enters the kept list if it is uncovered
6      after bin pair 31, the inputs of the end of pass are sampled
7      after bin pair 31, the end of pass
=====  =====================================================================

Coverage is decided from the lags, the shadow index and the move-busy flag
held in the cycle in which the bin enters. The end of pass takes the kept
list, the M_w of frame F, the lock bits, the shadow index, the move-busy flag,
the hold counts, PLACER_THRESH, PLACER_KEEP, the state and the pending
requests as held in phase 6. At the end of phase 7 the kept list becomes the
list of the last pass and the next pass's list starts empty, the hold counts
above 0 fall by one, and the requests rise. A pass abandoned in phase 7 or earlier has no end
of pass.

A request stays raised until the window engines take it, the placements of
one pass together. A move in flight is cancelled in the clock cycle after the
first one in which ENABLE reads 0 while the move is busy.

Requests That Meet
------------------

A manual placement written while a shadow move is in flight cancels the move
(the shadow keeps its lag and is left settled with no updates, MOVE_CANCEL
is set), then is taken at the next boundary. A locked engine is never chosen
as a victim but can be placed manually. Writing PLACER_CTRL.ENABLE to 0
cancels an in-flight move in the same way.

FEXT Canceller
==============

Replica
-------

Each pair p is the victim of three FEXT paths, one from each other pair q
(the disturber), of FEXT_TAPS = 16 taps. A path multiplies the disturber's
tentative unfolded decisions, taken before the disturber's deskew, by its
coefficients. FEXT coupled near the receiver arrives with the disturber's
timing and FEXT coupled near the partner with the victim's, so a path's
window starts up to the relative skew plus two symbols ahead of the victim's
symbol.

Every pair keeps a decision line of its last FEXT_LINE = 40 tentative
decisions, age 0 being the newest (lane 1 of its tentative register in that
cycle). In data mode the entry is the unfolded decision L_t of Section 9.1
(an odd value from -127 to 127). It is 0 when the pair's tentative slicer is
not in data mode or when the pair's clip window (Section 8.2) is open, both
taken in the cycle in which the tentative slicer decides, whose end loads
the tentative register that holds ages 0 and 1 in the next cycle. A clipping
pair's decisions therefore leave the FEXT replicas and updates of the other
pairs. Products use the coefficients held in the product cycle.

The FEXT stages follow the deskew stage. A symbol formed by the deskew stage
in cycle c waits in the look-ahead register in cycle c + 1, meets the
products in cycle c + 2, and holds u' = sat16(u - F) in cycle c + 3, where the
final slicer of Section 9.4 takes it. In the product cycle c + 1 the products
of lane l of victim p are

   F = ( sum_{q != p} sum_{k=0..15} g_{qp,k} L_q(A) + 2^3 ) >>> 4
   A = 1 - l + k + min(d_p, d_q)

where L_q(A) is the entry of age A in disturber q's line in cycle c + 1, g
is the filter coefficient of tap k (FEXT_COEF_W = 12 bits, LSB 2^-12 unit
per unit, stored with 4 more fraction bits), and d_p and d_q are the deskew
values held in cycle c + 1. F is registered in cycle c + 2 and subtracted
there. With equal deskew, tap k multiplies the disturber's decision of the
victim's symbol index plus 2 - k, and a disturber that arrives d symbols
early has its window moved d symbols further ahead.

The RTL registers the 17 entries of a path's window one enabled cycle early,
in cycle c, with the deskew values that cycle c + 1 will hold. The entry of
age A in cycle c + 1 is then the entry of age A - 2 in cycle c, and only the
entries of ages 0 and 1, which enter the line in cycle c + 1, are taken
directly in the product cycle. Each window entry is recoded once into four
radix-4 Booth digits for both lanes. A row takes g, 2g or the complement of
either through a one-hot select, so a negative digit costs no XOR per row
bit, and the 1 that completes a negative row depends on the window entry
alone: lane 0 multiplies entries 1 to 16 and lane 1 entries 0 to 15, so the
ones of the registered entries 2 to 15 are counted once per digit place and
the count enters the sums of both lanes. The 64 rows of a lane and its ones
are summed in one carry-save tree with a single carry-propagate adder. The
sum is exact, so F is the value defined above.

FEXT coefficients are 12 bits because the channel class couples FEXT at
least 25 dB below the far-end signal, so no tap exceeds about 0.06 unit per
unit (250 LSB), which leaves more than 18 dB of headroom.

Adaptation
----------

FEXT lanes take the final error of the victim on aligned timing, before the
complement delay: e_q = errq_code(e, 2) of the symbol in the final register,
which holds aligned symbol a in cycle floor(a/2) + 12. The LMS phase is the
canceller phase of Section 7.1, since (E - 12) mod 8 = (E - 20) mod 8. Lane
(j, par) of victim p serves the path from its j-th disturber (the other pairs
in ascending order) and reads tap k = 2p + par in the cycle with LMS phase p.
Its regressor is the disturber's decision of age

   A_lms = 7 - par + k + min(d_p, d_q)

in that cycle, which is the decision that tap k multiplied for the same
symbol, coded as x_q = sgn(L) min((abs(L) + 1) >> 1, 7), so a zero entry gives a
zero regressor. The update is that of Section 7.2 with sigma = +1. The dither
lane numbers are LANE_BASE_FEXT + 2j + par, from 86 to 91.

FEXT adapts only in the data state. A lane uses the training shift of its
class when, in its read cycle, the data state has lasted fewer than
FEXT_DWELL frames (the sequencer's frame count of the state, 0 in its first
frame, as for AGC_DWELL), and the tracking shift after.
In every other state the FEXT lanes write zero in place of their update in
every enabled cycle outside reset and flush, whatever FREEZE, the clip window
or the error validity, so the coefficients are zero within one frame of
leaving the data state and stay zero until it is entered again. A lane skips its update
while its victim's clip window is open, as every lane with that pair's error
does.

A COEF_DATA access of class 5 addresses tap k (TAP 0 to 15) of the path from
the PATH-th disturber of victim PAIR. It is served in the slot in which lane
(PATH, k mod 2) of PAIR reads tap k.

Depth Bound
-----------

The depth of a path is the FEXT power of the path divided by the power left
after its 16 taps. In the channel class FEXT is the first difference of the
far-end pulse, so through the victim's gain and FFE the path has the
response h = (1 - z^-1) c to the disturber's precoded symbols x, where c is
the equalized far-end pulse. The taps multiply the unfolded decisions
v = (1 + B) x, where 1 + B is the partner's precoder for the disturber. The
residual is x filtered by h - (1 + B) W, and x is white, so the best taps W
minimize the energy of that sequence. Because c = 1 + B + epsilon, where
epsilon is the ISI that the FFE and DFE leave (precursors and the tail
beyond tap 16), the path seen on the decisions is (1 - z^-1)(1 + epsilon /
(1 + B)). Its main part is two taps at partner offsets 0 and 1, inside the
window, so the bound is set by epsilon and not by the number of taps. Skew
adds a second limit, because coupling spread between the two pairs' timing
can fall outside the window.

The bound was computed by least squares on the equalizers that training
leaves and compared with the taps reached. The table below gives the range
over the 12 paths of fext_entry (100 m, FEXT 40 dB, zero skew, seed 30) on
the reduced-size build of ``make test_top``, run with +REAL_MODEL=1 so that
the real-valued model trains on its own reference link.

===============================  ================  ================
Equalizer                        Bound, 16 taps    Trained taps
===============================  ================  ================
Block equalizers                 19.2 to 28.8 dB   3.0 to 14.9 dB
Real-valued model                17.1 to 24.5 dB   6.8 to 18.3 dB
MMSE DFE, scripts/fext_bound.py  61.4 dB           not trained
===============================  ================  ================

The bound stays above the 10 dB aim on every path with either equalizer.
The worst path of the block (0 into 3) reaches 3.0 dB against a bound of
19.2 dB, so the shortfall lies in the adaptation and not in the span of 16
taps. The script computes the MMSE DFE of the channel-class pulse at
0.3 codes of noise and gives 61.4 dB at 100 m and more on shorter cables
(87.7 dB at 50 m), so the residual ISI of the trained equalizers, not the
precoder response, sets the bound.

Link Monitor
============

MSE and SNR Margin
------------------

Each pair accumulates the squares of its aligned final error e_q =
errq_code(e, 2) (the value in the final register, LSB 2^-6 unit) over blocks
of 2^W symbols that the final slicer decides while it is on, W =
MON_CTRL.MSE_W from 4 to 20. At the end of a block

   MSE = sat20( (sum e_q^2) >>> (W - 4) )      LSB 2^-16 unit^2

is loaded into MSEp and the sum restarts at zero. The two symbols of a cycle
are taken lane 0 first. A symbol that the slicer does not decide restarts the
block, and so does an enabled cycle whose MSE_W differs from that of the
previous enabled cycle. MSE_W values below 4 act as 4 and values above 20 as
20. MSEp is loaded at the end of clock cycle E + 2, where E is the enabled
cycle in which the final register holds the last symbol of the block. The sum
is 35 bits wide, which holds 2^20 squares of -128. The SNR margin against the
reference MON_REF (same units) is formed with a base-2 logarithm of 1/64
steps,

   LG(x)  = 64 floor(log2 x) + T[f],   f = the four bits below the leading one
   MARGIN = ( (LG(MON_REF) - LG(MSE)) * 385 + 2^9 ) >>> 10     1/8 dB, signed

with T[f] = round(64 log2(1 + (2f + 1)/32)) for f = 0 to 15 (the table 3, 8,
13, 18, 23, 27, 31, 35, 39, 43, 47, 50, 53, 56, 60, 63) and LG(0) = 0. Below
16 the bits below bit 0 are taken as zeros. The
factor 385/1024 is 8 x 10 log10(2) / 64 to 0.1 percent. MARGINp is loaded
three clock cycles after its MSEp, with the MON_REF held in the first clock
cycle after the MSEp load. The reset value of MON_REF, 11,115, is the MSE of
a PAM16 slicer at 27 dB SNR.

Skew and Lane Detection
-----------------------

In the equalizer state the partner's lane i sends the partner's training
PRBS (Section 17, period 32,767) advanced by 4,096 i symbols, so lanes differ
by at least 4,096 symbols modulo the period. The detector correlates against
the polynomial of the partner's role: PRBS_M when CTRL.MASTER is 0 and the
block is the slave, PRBS_S when CTRL.MASTER is 1. A physical pair p that carries
lane s_p with an arrival skew of t_p symbols therefore decides b_p[n] =
b_0[n - (t_p - t_0) + 4,096 (s_p - s_0)], where b is 1 for a decision of +1.

Detection starts when the equalizer state has lasted MON_CTRL.DET_START
frames, if MON_CTRL.DETECT is set. It tests the relative lanes r = s_p - s_0
from -3 to 3 in turn, one dwell of 2^DET_W tentative decisions of every pair
per value (DET_W = MON_CTRL.DET_W from 8 to 15). For a value r the reference
is

   ref[n] = b_0[n + 4,096 r],

formed from the last 15 decisions of pair 0 by a constant XOR mask, because
every shift of the sequence is a sum of 15 consecutive bits. Each polynomial
has its own set of masks, and CTRL.MASTER selects the set. For pairs 1 to
3 and j = 0 to 32, with Delta = j - 16,

   c[p][j] += (b_p[n - 16] == ref[n - 16 - Delta]) ? +1 : -1

over the dwell. A correct hypothesis gives c near 2^DET_W and a wrong one
near zero. Pair p is found at (r, Delta) for the lowest j whose count reaches
2^(DET_W - 1) at the end of the dwell. Pairs are found on decisions taken
before deskew, so the result does not depend on the deskew in use.

After the seven dwells:

* every pair 1 to 3 must be found exactly once, otherwise LANE_ERR,
* the lanes s_0 = -min(0, r_1, r_2, r_3) and s_p = s_0 + r_p must be a
  permutation of 0 to 3, otherwise LANE_ERR,
* with Delta_0 = 0, the spread max Delta - min Delta must be at most 16,
  otherwise SKEW_ERR,
* the deskew of pair p is max_q Delta_q - Delta_p, and output lane s_p
  carries pair p (LANE_MAP[s_p] = p).

MON_STATUS.DONE is then set with the results in MON_LANES and MON_SKEW. When
neither error is set and MON_CTRL.AUTO is set, the found deskew and lane map
replace DESKEW and LANE_MAP at the next frame boundary and APPLIED is set.
Otherwise nothing is loaded. Detection runs once per entry into the
equalizer state, and again from its start when MON_CTRL is written with
DETECT set during the equalizer state. A command or schedule for the
equalizer state while in it restarts neither the detection nor the
monitor's frame count.

A polarity swap inside a pair gives negative counts and is reported as not
found.

Detection Timing
----------------

The monitor counts the frames of the equalizer state from its first enabled
cycle. Detection starts in the first enabled cycle with phi = 0 at which at
least DET_START frames have passed, if DETECT is set in that cycle. DET_W is
taken at the start, and values below 8 act as 8, because below 8 a wrong
hypothesis of the sequence can reach the threshold on a clean link. Every dwell is 2^(DET_W - 1)
enabled cycles, so the dwells start at frame boundaries and follow each other
without a gap. The decisions of a dwell are those of the tentative register
in its enabled cycles. The formula reaches back to decisions taken before the
dwell, which the monitor keeps in its decision lines in every enabled cycle.

A write of MON_CTRL that strobes byte 1 with DETECT set restarts the
detection when the state is the equalizer state. The monitor takes the
restart in the clock cycle in which MON_CTRL takes the written value. It
drops a detection in progress, its pending results and a pending apply, and
the new detection starts at the next enabled cycle with phi = 0 after the
restart that meets the rule above. An enabled cycle of a dwell whose state is
not the equalizer state abandons the detection. BUSY is set from the start of
the first dwell until DONE, a restart or an abandon. DONE, SKEW_ERR, LANE_ERR
and APPLIED clear when a detection starts and at a restart.

The following rules complete the evaluation:

* a pair found in more than one dwell keeps its first finding, the one of
  lowest r,
* a pair that is not found counts as r = 0 and Delta = 0,
* MON_LANES holds s_p modulo 4, and a deskew above 31 reads as 31 (only with
  SKEW_ERR).

MON_STATUS, MON_LANES and MON_SKEW are loaded at the end of clock cycle c + 6,
where c is the last enabled cycle of the last dwell. AUTO is taken in that
clock cycle. The apply then happens in the next enabled cycle with phi = 7,
in which DESKEW and LANE_MAP take the found values and APPLIED is set. The
slicer takes the new deskew at the following frame boundary, as it does after
a register write. When a register write and an apply meet in one cycle, the
found values stand. The detection results, the status and the MSE and margin
values are cleared by either reset.

With a lane step of 4,096 the seven hypotheses r = -3 to 3 lie at least
4,096 symbols apart modulo the period, because 6 x 4,096 is less than the
period, and no two of them can explain the same decisions. Two other steps
fail. With 8,192, 4 x 8,192 is one more than the period, so the hypotheses r
and r - 4 differ by one symbol and every pair off lane 0 is found twice. With
a seventh of the period (4,681), x^4,681 lies in the subfield of 8 elements,
so lane 3 is the sum of lanes 0 and 1 modulo 2 at both ends of the link, and
a cold start at 100 m ends with symbol errors on pair 3.

Timing Recovery
===============

Timing recovery steers the phase-interpolator code o_pi_code (128 codes per
UI, wrapping) with a Mueller-Muller detector and a second-order loop. The
code moves by at most one per frame. On the slave (CTRL.MASTER = 0) the
recovered clock drives the ADC, the DAC and the block clock, so both loop
paths run, the echo delay is constant and the phase count stays zero. On the
master the partner is loop-timed, so the integral path is held and only the
phase is tracked. Every code step on the master then moves the ADC phase
against the DAC, and the replica follows it through a whole-symbol select
and a fractional interpolator (Section 5.5). The code increases towards a
later ADC sampling instant. The AFE's elastic buffer drops no word when the
code wraps, so on the master a wrap moves the DAC-to-echo delay by one
symbol, and the unwrapped phase count includes it. The unit advances on
enabled cycles only.

Detector
--------

The detector takes the tentative register of every pair, before deskew. In
enabled cycle E it holds symbols 2(E - 8) and 2(E - 8) + 1 of the pair with
their quantized tentative errors e_q = errq_code(e_t, 2) (Section 9.1, LSB
2^-6 unit) and their decisions D, which are 8 d (d = +1 or -1) for a symbol
decided in training and the unfolded level L_t (an odd value from -127 to
127) for a symbol decided in data mode. The term of symbol n is

   m[n] = e_q[n] D[n - 1] - e_q[n - 1] D[n]

which equals u[n] D[n - 1] - u[n - 1] D[n] up to the quantization of the
error. Symbol n - 1 of lane 0 is lane 1 of the previous enabled cycle. A
term counts when both symbols were decided with the tentative slicer on,
the pair's bit of TIM_CTRL.PAIRS is set and the pair's clip window is closed,
all taken in cycle E. Otherwise it is zero. The cycle sum M(E) is the exact
sum of the 8 terms (19 bits) and the frame sum is

   S_F = sum_{E = 8F .. 8F+7} M(E)       (22 bits, exact)

over the tentative cycles with phi = 0 to 7. Enabled cycles before E = 0
add nothing.

Frame F is lost when at least one of its terms counts and the error e_q[n]
of every counted term lies outside -64 to 63, that is one unit or more
from the PAM2 decision. The lost flag is formed over the same cycles as S_F
and held with it.

S_F falls as the code rises. A later sampling instant raises the precursor
seen by e_q[n - 1] D[n], so with TIM_CTRL.INVERT clear the loop steps the
code down, towards an earlier sampling instant. With the FFE and DFE held,
the slope near lock was measured on a 30 m channel as follows.

=========  =====================  ==================
State      Slope of S_F per code  Linear range
=========  =====================  ==================
Training   about -2,600           beyond +-16 codes
Data       about -3,500           +-5 codes
=========  =====================  ==================

In data mode the quantized error saturates at 2 units beyond about 5 codes,
so the slope falls there and turns over near 6 codes.

Loop Filter and Code Update
---------------------------

The loop works on S_F in three enabled cycles, 8F + 10, 8F + 11 and
8F + 12. In cycle 8F + 10 it takes TIM_CTRL (except PAIRS, which the
detector takes in cycle E), CTRL.FREEZE, CTRL.MASTER, STORE_STATUS.RESTORE_BUSY
and the sequencer state, and the later two cycles use these values. The loop
is enabled for frame F when TIM_CTRL.ENABLE is set, TIM_CTRL.FREEZE and
CTRL.FREEZE are clear, the state is equalizer, DFE-export or data, and the
block is not in reset or flush. The timing unit takes the fast retrain state
(state 6) as the DFE-export state (Section 16.4). An enabled loop runs for
frame F when no restore runs (RESTORE_BUSY clear). While a restore runs
(RESTORE_BUSY set), an enabled loop coasts on the slave (CTRL.MASTER 0) and
neither runs nor coasts on the master.

With S' = S_F, or -S_F when TIM_CTRL.INVERT is set, the integrator I (24
bits, LSB 2^-16 code per frame) and the proportional term of a running frame
are

   I  <- sat24( I + ((g S') >>> KI) )     end of 8F + 10, slave only
   Pp  = S' >>> KP                         slave, and master with g = 1
   Pp  = (L + g (S' - L)) >>> KP           master with g = 8
   Pp  = (g^2 S') >>> KP                   master with g = 8, lost frame
   L   = min(max(S', -K), K)               knee K = 24,576

with the gear g = 8 in the equalizer and DFE-export states and g = 1 in the
data state, taken from the state held in cycle 8F + 10, and CTRL.MASTER held
in that cycle. In state 6 the loop therefore runs at gear 8 once the restore
has completed. The products and sums are exact before the shift and the
saturation. The integrator holds on the master
and in every frame in which the loop does not run, and only a restore loads
it there (Section 15.8). A coasting frame holds I and takes Pp = 0, so it
does not use S_F. In
cycle 8F + 11 the phase accumulator sum

   T = A + Pp + I      (I taken as 0 on the master)

is formed exactly from the accumulator A (17 bits, LSB 2^-16 code, range
-2^16 to 2^16 - 1) and registered. At the end of cycle 8F + 12 the loop step
and the new accumulator are

=================  ====  ===============================
Condition          Step  A
=================  ====  ===============================
T >= 2^16          +1    min(T - 2^16, 2^16 - 1)
T < -2^16          -1    max(T + 2^16, -2^16)
otherwise          0     T
=================  ====  ===============================

A coasting frame forms T and makes the loop step and the new A as a running
frame does, so the slave's code keeps moving at the frequency held in I. A
restore lasts 32 frames at full size, and the slave's partner keeps drifting
through it, so the slave holds its frequency and follows the partner without
using the detector while the equalizer is reloaded. The restore loads the
saved I at the end of its first frame (Sections 15.8 and 16.3), so from
there the coast runs at the frequency found before the save, also after a
soft reset. A frame in which the loop
neither runs nor coasts gives no loop step and leaves A and I unchanged
apart from that load. A
manual step request (TIM_STEP, Section 15.7) that is pending in cycle 8F + 12
is taken there instead of the loop step. It moves the code by one in its
direction, and A becomes T clamped to its range if the loop runs or coasts.
The code C is then (C + step) mod 128, and the wrap count (8 bits, two's
complement, modulo 2^8) rises by one when a step takes the code from 127 to
0 and falls by one when it takes it from 0 to 127. The port o_pi_code carries
C from the clock after that cycle.

A write of PI_CODE loads C with the written value at the end of the clock in
which the access completes, as before the timing unit was built. It does not
count as a step. It moves neither the phase count nor the wrap count, and a
step due in that clock is dropped (a pending manual step is consumed), while
A and I update as usual. With
the loop disabled and no manual step, o_pi_code therefore equals PI_CODE. A
PI_CODE write is meant for the start-up phase. On the master in the
equalizer state and later it moves the ADC phase without moving the replica,
and the cancellers must relearn the change, so TIM_STEP is used there.

The gear and the reset shifts (KP 2, KI 10) serve the slave, which must pull
in the partner's frequency offset from cold start. An offset of 100 ppm moves
the partner's phase by 0.205 codes per frame, which the integrator cancels at
I = 13,422. The gear multiplies the integral gain by 8 in training, so that
the offset is acquired early in the equalizer dwell, and the FFE precursor
taps are held on the slave while the loop runs (Section 15.9). The data state
runs the narrower loop, because the data-mode detector is linear over +-5
codes only. With the slopes of the detector table, the loop has the
following natural frequency and damping.

=========  ============  =====================  =======
State      Gear g        Natural frequency      Damping
=========  ============  =====================  =======
Training   8             0.0176 rad per frame   0.28
Data       1             0.0072 rad per frame   0.92
=========  ============  =====================  =======

The training loop is underdamped so that it settles within about 800 frames
(4 / (damping x natural frequency)), well inside an equalizer dwell of 2,500
frames.

The master holds I, so its loop is proportional only, and in training the
gear acts on the part of S' beyond the knee K. Far from the partner's phase
the frame sum on the clean far end is 51,000 to 65,000 (1/8 to 3/8 UI), and
the geared excess moves the code by 0.06 to 0.08 codes per frame, about the
rate of the training walk at its reset dwell. Near lock S' stays inside the
knee and the loop keeps the small-signal gain of KP 6. That gain sets how far a master
drifts in training at long reach. On the master every FFE tap adapts, so
the precursor taps null the same precursor that the detector nulls, the
detector sees only a small biased sum, and the loop and the FFE drift
together at a rate that grows with the loop gain. Versions of the loop that
geared the whole sum by 4 and by 8 moved the code of tim_half and
tim_half_5g (100 m) by 13 to 15 and 20 to 25 codes in training, and the
cancellers then trailed the walk far enough to make data errors. With the
knee, 4.5 to 17 % of their training frames exceed it, and the code of
tim_half, tim_half_5g and tim_half_2g5 moves 5 to 6 codes, as at the plain
KP 6 (make test_top).

Half a UI from the partner the detector sum has a second null, which is
unstable. The sampling instant there lies between two symbols, the PAM2 eye
is closed and the sum averages near zero (17 over the first 100 frames on
the clean far end), so at the plain gain noise moves the loop off the null
only after about 1,500 frames, too late for the equalizer dwell. The lost
frame of the detector tells the two nulls apart. Near half a UI every
counted error stands at the 2-unit limit of e_q once the AGC has raised the
gain, within the first 64 frames, while near lock the mean error of a clean
far end is about a sixth of a unit and at 100 m about one symbol in seven is
below one unit from the first frame of training. A lost frame takes the
square of the gear on the whole sum, which moves the code off the null at
up to a code per frame, and once the eye opens the frames are no longer
lost and the loop acquires as from any other phase. On the clean far end a
master with the partner 1/8 to 7/8 UI away, half a UI and 0.49 to 0.51 UI
among them, ends the 2,500-frame state 2 to 4 codes from the partner's
symbol centres and makes no data error (agc_master rows, make test_top).
At 0.49 to 0.51 UI it ends 2 to 3 codes off at both sizes.

The knee is set for the sum of four pairs, which is 4 times the sum of one
pair. With fewer bits set in TIM_CTRL.PAIRS the sum far from lock stays
inside the knee and the master acquires as with the plain KP 6, so the
master runs its training with all four bits set (the reset value).

The figures above were taken on the clean far end, which has no echo or
crosstalk. On a channel with echo the walk hands every code of the
acquisition to the cancellers, which track it with the time constant of
Section 15.3, so a master that acquires far from its echo-training phase
enters the data state with the echo residual of that lag (Section 15.3
gives it).

The loop gains are set per role, as the following table gives. The reset
value of TIM_CTRL serves the slave. For the master, firmware writes
CTRL.MASTER = 1 and then TIM_CTRL with ENABLE set and KP = 6, both before it
commands or schedules the equalizer state, and it writes KP back to 2 before
it starts the block as a slave again. The sequencer never changes KP or KI.

=======  ===========  ==  =====================  ========================
Role     CTRL.MASTER  KP  KI                     FFE taps 0 to 3
=======  ===========  ==  =====================  ========================
Slave    0            2   10, gear 8 and 1       held while the loop runs
Master   1            6   not used (held path)   adapt
=======  ===========  ==  =====================  ========================

At KP 2 a master on a 100 m channel moved its code by 30 codes during
training (4 codes at KP 6) and then made symbol errors in the data state,
which is the drift described above. The hold of Section 15.9 does not make
KP 2 usable on the master (see there), so no single set of reset gains was
found for both roles.

Phase Count and Reference
-------------------------

The phase count P is a 16-bit two's complement count of codes. The reference
phase P_ref is a 20-bit two's complement count of sixteenths of a code, so it
carries four bits below one code, and its whole-code part is P_ref >>> 4. At
the end of every enabled cycle in which CTRL.MASTER is 0 or the state is
silent, echo-only or crosstalk, both are cleared. Otherwise a step of cycle
8F + 12 (loop or manual) adds the step to P, so P is the unwrapped phase
moved since the end of crosstalk training. A step that would take P out of
its range leaves P unchanged and sets TIM_STATUS.PHASE_SAT.

The reference is walked towards 16 P, one sixteenth of a code at a time,
while the cancellers adapt. A whole-code step of the reference would move a
strong echo by about 32 dB below its own level near Nyquist until the
cancellers relearn it, and a sixteenth of a code moves it about 24 dB less.
A walk counter (16 bits) works in the walk cycles, which are the enabled
cycles with phi = 4 in which P is not being cleared. Its dwell is
TIM_WALK.TRAIN in the equalizer and DFE-export states and TIM_WALK.DATA in
every other state, with the state and dwell held in that cycle. State 6 is
taken as the DFE-export state, so there the walk uses TIM_WALK.TRAIN once the
restore has completed (it holds while the restore runs, see below). At the end of
a walk cycle in which the counter plus one is at least the dwell, the counter
returns to 0 and P_ref moves by one towards 16 P (by +1 when 16 P > P_ref, by
-1 when 16 P < P_ref and not at all when they are equal, using the P and
P_ref held in that cycle, before its step is added). At the end of any other
walk cycle the counter rises by one. A dwell of 0 stops the walk and holds
the counter at 0. The counter is cleared with P. A dwell of W frames walks
the reference by one code in 16 W frames.

The walk holds while a save or a restore is pending, so the saved
coefficients and the saved reference agree. In a walk cycle in which the
save store has a save requested (STORE_CMD.SAVE_GO set) or a save or restore
running (STORE_STATUS.SAVE_BUSY or RESTORE_BUSY set), all as held in that
cycle, neither the counter nor P_ref changes.

Each move of the reference hands a sixteenth of a code of phase from the
interpolator to the cancellers, which relearn it at their tracking step. In
the update of Section 7.2 the mean move of an echo or NEXT tap in one frame
is a fraction 2^-(14+m) G_b X of its distance from the channel's value. Here
m is the MU_TRACK shift, G_b = G sum_i f_i b_i is the gain in units per ADC
code from the residual to the back-filtered error (Sections 8.3 and 7.7), and
X is the mean of x_q x over the DAC words. The tracking time constant is

   tau = 2^(14+m) / (G_b X)     frames

The AGC and the FFE bring the far-end cursor of the default channel, 6 codes,
to one unit. G_b measured 0.168 at 5 m, 0.18 to 0.20 at 30 m and 0.31 at
100 m, so the slowest tracking is taken at G_b = 1/6. X is 1,600 for the
PAM2 training words of 320 codes and 746.7 for data words uniform in -384 to
383. A move of the reference by four codes at 30 m with MU_TRACK 5 decayed
with a time constant of 3,200 to 3,840 frames in the fixed-point model and
3,290 to 3,680 frames in the real-valued model, against 3,470 to 3,920 frames
from the formula with the G_b of each pair.

A walk of one sixteenth per W frames moves the taps that the cancellers must
reach at a steady rate, and the cancellers follow them tau / W sixteenths
behind. A ramp of one code per 400 frames left the taps of the real-valued
model 8 codes behind, against 8.7 codes from the formula. A lag of L
sixteenths leaves the echo about 56 - 20 log10(L) dB below its level near
Nyquist, and the models measured it 8 to 10 dB further down over the band of
the default echo. TIM_WALK.DATA is therefore set to at least a quarter of
the data-state time constant, which keeps the lag near a quarter of a code.
Its residual, 44 dB below the echo near Nyquist, then adds less than 1 dB to
the data-mode canceller residual of the default channel, which is 39 to 45
dB below the echo at 30 m. A phase count that moves faster than the walk
leaves the reference behind, and the interpolator then works away from its
centre row, where it is least accurate near half a UI. The fastest master
phase drift that the data state follows without symbol errors is therefore
the walk's own rate of one code per 16 TIM_WALK.DATA frames. A drift of one
code per frame equals 10^6 / 2048 = 488 ppm. At one code per 16,384 frames,
three codes across the code wrap and back at 30 m kept the residual 43 to 48
dB below the echo, and no symbol error was made in 1.57 million symbols per
pair.

The data-state dwells for the reset tracking shift and for the shift that
the testbench programs are listed below. The time constant is in frames, the
lag in sixteenths of a code and the residual in dB below the echo near
Nyquist. The drift is the fastest one that the data state follows.

========  =======  =============  ===  ========  ===============  =======
MU_TRACK  tau      TIM_WALK.DATA  Lag  Residual  Codes per frame  ppm
========  =======  =============  ===  ========  ===============  =======
5         4,213    1,024          4.1  43.7      6.10e-5          0.030
12        539,268  65,535         8.2  37.7      9.54e-7          0.00047
========  =======  =============  ===  ========  ===============  =======

With the reset shift the data state would need a dwell of 134,817 frames,
more than the field holds, so its lag is 8.2 sixteenths at the largest
dwell. The reset DATA dwell of 16 frames walks far faster than either shift
tracks, so TIM_WALK.DATA must be programmed together with MU_TRACK before
the master reaches the data state.

TIM_WALK.TRAIN follows another rule. In the equalizer state the loop moves P
by up to 63 codes while it acquires the far-end phase, and the walk must
bring P_ref onto 16 P within the equalizer dwell, so TRAIN may be at most
the dwell divided by 16 x 63 frames. At the equalizer dwell of 2,500 frames
that the testbench programs this allows 1 or 2, and the reset value of 1
walks 63 codes in 1,008 frames. The cancellers then trail the walk, because
their time constant in training is 1,966 frames at MU_TRACK 5 (X = 1,600).
PAM2 decisions leave 18 dB more room for that residual than PAM16 data,
because their distance to the threshold is 8 units instead of 1.

Note that the cancellers have no tap ahead of lag 0. Once the walk has taken
P_ref far enough for part of the echo to arrive ahead of lag 0 while k is 0,
that part stays uncancelled.

Split, Select and Interpolator
------------------------------

At the end of every enabled cycle the split register takes the split of
D = 16 P - P_ref (21 bits, in sixteenths of a code) held in that cycle:

   k0 = (D + 1024) >>> 11
   k  = clamp(k0, -4, 4)
   f  = D - 2048 k0          when abs(k0) <= 4
   f  = 1023 (k0 > 4) or -1024 (k0 < -4)

The lag origin k (4 bits) is the whole-symbol part and the fraction f (11
bits, -1024 to 1023) is in sixteenths of a code. Its row index is
fi = f >>> 4 (-64 to 63, whole codes) and its weight is fw = f AND 15 (0 to
15). When abs(k0) > 4 the origin stays at its limit, TIM_STATUS.RANGE is set
and the LMS tracks the rest.

The interpolator coefficients are formed from table rows fi and fi + 1
(Section 15.5) by linear interpolation:

   C[j] = T_fi[j] + ( ( fw (T_(fi+1)[j] - T_fi[j]) + 8 ) >>> 4 )     j = -3 to 4

where the product and the sum are exact before the shift. With fw = 0 the
coefficients are row fi exactly, so at D = 0 they are the unit centre tap.
Every C[j] fits 16 bits.

Three registers carry the split to the interpolator, and each is loaded at
the end of every enabled cycle:

==============  ============================================================
Register        Loaded with
==============  ============================================================
Split           k, f of the D held in the cycle
Row             T_fi, T_(fi+1) and fw of the D held in the cycle
Coefficient     C formed from the row register held in the cycle
==============  ============================================================

The replica register of cycle e + 1, which holds r[2e] and r[2e + 1], is
formed with the split of the D held in cycle e - 3, using the formula of
Section 5.5. The select stage reads k from the split register in cycle e - 2,
and the coefficient register feeds the products in cycle e - 1. The products
are exact (18 by 16 bits), and the sum of the 8 products and 2^13 is exact
before the shift and the saturation. Because the three registers follow D in
every enabled cycle, the origin, the fraction and the coefficients change
together, on the replica of the first ADC word that a code step reaches, in
whichever cycle of a frame the step or the walk falls. The interface
datasheet states the AFE latency of the PI code that this alignment assumes.

Interpolator Table
------------------

The table holds 129 rows of 8 signed 16-bit coefficients T_f[j], f = -64 to
64, j = -3 to 4, LSB 2^-14. Row f approximates a delay of t = f / 128 UI by a
windowed sinc, with sinc(0) = 1 and sinc(x) = sin(pi x) / (pi x) otherwise:

   g[j]    = sinc(t - j) w(t - j)
   w(x)    = 0.5 + 0.5 cos(pi x / 4.5)
   T_f[j]  = floor(2^14 g[j] / G + 0.5)        for j != 0
   T_f[0]  = 2^14 - sum_{j != 0} T_f[j]

where G = sum_j g[j], computed in IEEE double precision. Every row therefore
sums to exactly 2^14, and row 0 is the unit centre tap. Row 64 is used only
as the upper row of fi = 63. The table is a constant of the RTL and is
generated from these formulas.

The table follows r[n] = R(n + k + t). A row with t > 0 takes the replica
sum between symbols n + k and n + k + 1, which is the echo seen by an ADC
that samples t UI later.

LMS Lag Origin
--------------

The filter inputs and the window streams stay at fixed lags, and the tap at
filter lag l models the echo at absolute lag l - k. Its update must pair the
error of a symbol n' with n' mod 16 = (l - k) mod 16 with the regressor
x[n' + k - 24 - l], which its replica term multiplied. The canceller lanes
keep their read schedule of Section 7.1 and take a delayed error instead. Let
k_E be the origin held in the split register in cycle E - 22, which formed
the replica of symbols 2(E - 20) and 2(E - 20) + 1. In enabled cycle E the
canceller error port of the engine for lane parity par (final and residual
error and their validity) carries the error of symbol

   n' = 2(E - 20) + par - d,   d = k_E for k_E >= 0, d = 16 + k_E for k_E < 0

and the regressor chain output b presented to the engine and the placer in
cycle E is the chain's output b + 1 when k_E < 0 and output b otherwise, in
the echo-only and crosstalk states. From the equalizer state on the error
passes the back-filter of Section 7.7, which takes the origin of cycle
E - 16 instead. The dense echo, NEXT, window and shadow lanes and the placer
all take these. The shadow error of Section 11.3 pairs the error of symbol
n' with the shadow difference of the same symbol after the origin select
and the interpolator of its replica, so a shadow move made while k is not 0
learns the taps that are right after the swap. FFE, DFE and FEXT lanes are
unchanged.

Registers and Status
--------------------

TIM_CTRL configures the loop and TIM_WALK the reference walk. TIM_PHASE
returns P and the whole-code part of P_ref, TIM_REF the whole of P_ref, and
TIM_SPLIT the origin k, the row index fi and the weight fw. A write of
TIM_STEP with exactly one of UP and DOWN set makes that step request pending
from the clock after the access, replacing a pending one. A write with both
or neither bit set withdraws it. The request is taken at the end of the
first enabled cycle with phi = 4 outside reset and flush, and the bit then
clears. It is kept through the soft reset and taken after the flush. The
read-only registers return the value held in the setup cycle of the read.
TIM_STATUS.RANGE and PHASE_SAT are sticky, a hardware set wins over a W1C
clear in the same cycle, and the soft reset clears them and holds them at
zero while SOFT_RST is set.

Reset and Restore
-----------------

The hard reset clears every timing register, so C = 0 and the loop is
disabled. The soft reset clears the detector, I, A, P, P_ref, the walk
counter, the split register (k = 0, f = 0), the row register (rows 0 and 1,
fw = 0) and the coefficient register (row 0), and keeps the code, the wrap count, the configuration and a pending
step request. With the loop disabled and no step taken, P and P_ref stay
zero, the replica equals the replica sum exactly and every latency is as
before the timing unit was built.

The unit exports its state as tim_state_t (code, wrap count, P, P_ref, lag
origin and integrator) for the save store, which saves all of it in both
roles. A restore pulse, given in an enabled cycle with phi = 7, acts at the
end of that cycle according to CTRL.MASTER as held in that cycle, and wins
over every other change of the values it loads in that cycle:

* On the master it loads every field and clears A and the walk counter.
* On the slave it loads P, P_ref, the lag origin and I and clears the walk
  counter, and it leaves the code, the wrap count and A unchanged (and with
  them the PI_CODE register, Section 16.3), so a PI_CODE write in that
  cycle loads the code as in any other cycle. The slave's recovered clock
  follows the partner, so its saved code and wrap count are stale by the
  partner's drift since the save, while the tracked ones are current. The
  saved I holds the partner's frequency offset, which does not change with
  the time since the save. The tracked I does not always hold it, because
  the soft reset clears it and a loop that has lost lock winds it up, so
  the coast through the restore runs on the saved I. The partner's offset
  in ppm gives the same phase drift per symbol at every rate, so I (codes
  per frame of 16 symbols) keeps its meaning when a retrain changes the
  mode.

The saved I is the partner's offset when the set was saved in the data
state by a slave whose loop ran, on the same link, which is the use of the
fast retrain (Section 16.4). A set saved in the other role, before lock or
with another partner brings a wrong I, as it brings wrong equalizer taps.
After a soft reset the slave's code stands from its last loop step before
the reset until the restore takes the saved I, while the partner drifts on
(0.205 codes per frame at 100 ppm). The flush alone lasts 16 frames, so the
refinement of state 6 starts at least 3.3 codes from lock and must pull that
phase in within RETRAIN_CTRL.DWELL frames. Firmware therefore writes the
command for state 6 before it clears SOFT_RST, so that the sequencer takes
it at the first frame boundary after the flush. Every frame of wait in the
silent state adds 0.205 codes. With the partner at 100 ppm the retrain made
no error with up to 4 frames of wait at both sizes and both DWELL settings,
single errors from 6 to 8 frames and lost lock from about 24 frames
(retrain_slave_soft rows, make test_top and make targets).

The split register takes the restored origin with f = 0 and the row
register rows 0 and 1 with fw = 0, and both are loaded from the restored P
and P_ref at the end of the next enabled cycle.
P and P_ref then follow the clearing rule above, so they survive only on the
master outside the silent, echo-only and crosstalk states. While the restore
runs the walk holds, the master's loop holds and the slave's loop coasts on
I (Sections 15.2 and 15.3).

FFE Constraint
--------------

On the slave the four FFE precursor taps (k = 0 to 3) are held while the
loop runs, so that the loop alone sets the precursor at the slicer. In
enabled cycle E the FFE lanes of block 0, which then read taps 2p and
2p + 1 with the LMS phase p = E mod 8 (Section 7.1), skip their update for
p = 0 and p = 1 when all of the following hold in cycle E:

* CTRL.MASTER is 0,
* TIM_CTRL.ENABLE is set and TIM_CTRL.FREEZE is clear,
* the training state is equalizer, DFE-export, data or retrain.

This applies to every pair and both lane parities. A skipped update
leaves the stored coefficient unchanged, takes no leakage and sets no
saturation bit, as for an error that is not valid (Section 7.5). The block 1
lanes and the block 0 lanes at p = 2 to 7 (taps 4 to 15) adapt as before.
The hold has no register of its own and no state. A coefficient access
through COEF_DATA in a held slot writes or reads the tap as in Section 7.6,
and a restore loads the taps from the saved set. Taps 0 to 3 reset to zero
(Section 8.4), so on a slave that has run the loop since the reset they stay
zero. The filter, the back-filters and the shadow's FFE copy use the stored
values of all 24 taps as before. In every other case (on the master and with
the loop disabled or frozen) all 24 taps adapt, and the stops of Section 7.5
apply as well. The loop runs in the retrain state once its restore has
completed, so the hold applies there too.

The detector nulls the first precursor left at the slicer, because the DFE
takes the postcursor in training and the precoder does in data mode. An
adapting precursor tap nulls that same precursor, and on a long cable every
precursor tap reaches it through the channel's postcursors (at 100 m the
first postcursor is about 0.75 of the cursor). The loop then sees no error
from a slow phase drift. On a slave at 100 m and 0 ppm the integrator
settled near -1,000 instead of 0, the code drifted down while taps 2 and 3
grew, and once the code moved by one code in every frame the integrator wound
up and the code ran away. The following table gives slave runs at 100 m
with the hold on the taps named, the reset gains and the gear (seeds 86, 87
and 88 at +100, 0 and -100 ppm, 0 ppm unless noted).

==================  ==========  ==========  ==============================
Taps held           Code moves  Integrator  Data mode
==================  ==========  ==========  ==============================
none                2,252       -255,138    errors from the first symbol
4 (main tap)        2,701       -353,380    errors from the first symbol
3                   1,908       -132,347    errors from the first symbol
2 and 3             102         -213        errors from the first symbol
0 to 4              2,740       -220,320    errors from the first symbol
0 to 3              102         -90         no error in 62,128 symbols
0 to 3, +100 ppm    796         -13,556     no error
0 to 3, -100 ppm    691         13,288      no error
==================  ==========  ==========  ==============================

With taps 0 to 3 held, the slave also locked without error at 1 m and
+100 ppm, 30 m and +-100 ppm, 60 m and -100 ppm, and at 5G and 2.5G on
30 m. The gear is still needed, because with the hold and g = 1 in training
the slave at 100 m and +100 ppm made errors from the first data symbol. The
hold is not applied on the master, because the master's phase moves the ADC
against the DAC and the cancellers must follow every code step.
With the hold on the master as well, the loop moved the phase to null the
precursor, and on a 100 m channel with the far-end phase near half a UI the
echo residual fell to 19.2 dB below the echo at KP 6 and 14.3 dB at KP 2,
1.42 dB and 3.72 dB short of the real-valued model. Without the hold the
same master at KP 6 reaches 35.2 dB, against 31.6 dB in the real-valued
model.

Save Store and Fast Retrain
===========================

Saved Sets
----------

The save store keeps one set of the adaptive state for each mode, in bank
0 (10G), bank 1 (5G) and bank 2 (2.5G). Each bank is one single-port SRAM
of 256 words of 256 bits (the fakeram7_256x256 macro behind the RAM
wrapper). A save copies the running state into the bank of the active mode,
and a restore, made by the fast retrain state, copies a bank back. Every
bank has a valid bit. It clears when a save into the bank starts and sets
when that save completes, so a bank whose save did not complete is never
restored.

A set contains the following values.

=====================  =========================================================
Value                  Content
=====================  =========================================================
Coefficients           every stored tap of the dense echo, NEXT, FFE, DFE, window
                       and FEXT classes, in its stored width
Window lags            the start lag of each of the five window engines of a pair
Gain and offset        G and o of every pair
Deskew and lane map    the DESKEW and LANE_MAP registers
Timing state           PI code, wrap count, phase count, reference phase with
                       its sub-code bits, lag origin and integrator of the
                       timing unit
=====================  =========================================================

The exported DFE taps are the DFE coefficients, so they are part of the set
and need no field of their own. Until the timing unit is built, the timing
state holds the PI_CODE register and zeros. The whole timing state is saved
in both roles, and a restore applies it as Section 15.8 gives, on the slave
in part. Window engines are saved by role.
Role slots 0 to 3 are the active engines of the pair in ascending engine
order, and slot 4 is the shadow, whose lag and taps are saved as well. With
shadow index s, slot r below 4 is engine r when r < s and engine r + 1
otherwise. A restore writes each slot into the engine that holds the same
role at that time, so a swap between a save and a restore does not exchange
the roles of the saved windows.

Lane Groups and Word Order
--------------------------

Coefficients move through the LMS lanes (Section 7.1), twelve lanes per SRAM
word. The lanes of a build are numbered in the order of the table below,
each class following the previous one, with EB = ECHO_TAPS/16 and
NB = NEXT_TAPS/16.

==========  ===================================================  =========
Class       Index inside the class                               Lanes
==========  ===================================================  =========
Dense echo  2 (EB p + b) + par, pair p, block b                  8 EB
NEXT        2 (NB (3p + j) + b) + par, j-th disturber of p       24 NB
FFE         4p + 2b + par                                        16
DFE         2p + par                                             8
Window      20p + 4r + 2b + tp, role slot r, block b             80
FEXT        6p + 2j + par, j-th disturber of p                   24
==========  ===================================================  =========

There are N = 8 EB + 24 NB + 128 lanes (368 at full size, 168 at the
reduced test size). Lane l belongs to group g = floor(l/12) and field
f = l mod 12, and there are G = ceil(N/12) groups (31 at full size, 14 at
the reduced size). The SRAM word at address 8g + phi holds the values that
the lanes of group g read in the enabled cycle with frame phase phi. Field f
occupies bits 20f + 19 to 20f, sign-extended from the stored width, and
fields past lane N - 1 and bits 255 to 240 are zero. A window lane of block
1 that has no tap in a slot, and an FFE lane of block 1 at phases 4 to 7,
store zero there. The tap that a lane reads at
a phase is fixed by the schedules of Sections 7.1, 11.4 and 13.2, and a
window lane's tap follows its lag, so a restore with the saved lags writes
every value back into the tap it came from.

Three header words follow the coefficient words, with the layout below.
Bits not listed are zero.

=======  ================================  ============================
Address  Field                             Bits
=======  ================================  ============================
248      lag of role slot r of pair p      10k + 9 to 10k, k = 5p + r
249      gain of pair p                    14p + 13 to 14p
249      offset of pair p                  16p + 71 to 16p + 56
249      deskew of pair p                  5p + 124 to 5p + 120
249      lane map                          147 to 140
250      timing state                      78 to 0
=======  ================================  ============================

The timing state is the packed tim_state_t, with the PI code in bits 78 to
72, the wrap count in 71 to 64, P in 63 to 48, P_ref (with its sub-code
bits) in 47 to 28, the lag origin in 27 to 24 and the integrator in 23 to 0.

Transfer Schedule
-----------------

A save or restore lasts T = G + 1 frames counted from its start boundary B,
frame k being the 8 enabled cycles that follow boundary B + k frames. Frame 0
carries the header and frame g + 1 carries group g. Every enabled cycle of a
transfer moves one SRAM word, so a transfer takes 8T enabled cycles at every
cadence.

A save captures the header values held in the cycle of B. In the enabled
cycle E of frame g + 1 with phase phi, each lane of group g captures the
stored value it reads in E (for a window lane, the engine of its role slot),
and the word is written to address 8g + phi in the second clock cycle after
E. The header words are written in frame 0. A save does not stop
adaptation, so each coefficient is the value held in its own read cycle. The
save completes at the end of the second clock cycle after the boundary that
ends frame G. There the valid bit of the bank sets and SAVE_BUSY clears.

A restore reads the header in frame 0 and applies it at the boundary that
ends frame 0:

* the timing unit takes the saved timing state as Section 15.8 gives, and
  on the master the PI_CODE register takes the saved PI code,
* DESKEW and LANE_MAP take the saved values, and the slicer takes the new
  deskew at the following frame boundary, as after a register write,
* G and o of every pair take the saved values from the next clock cycle,
* every window engine of every pair is placed manually at the lag of its
  role slot. This placement is taken at that boundary ahead of every other
  window change, and it cancels a shadow move in flight as a manual
  placement does (MOVE_CANCEL is set). Manual placements pending in the
  registers are dropped.

The header is applied whenever the restore runs in that boundary cycle, even
when the state is left there. In the enabled cycle E of frame g + 1 with phase phi, each lane of group g
writes field f of word 8g + phi at the end of E + 2, in place of its update,
as a COEF_DATA write would, and also while FREEZE is set. A window lane
writes only when it has a tap in E, into the engine of its role slot, and
the write replaces the clear of the placement. An FFE lane of block 1
writes nothing at phases 4 to 7. From the first enabled cycle after B to the boundary that
ends frame G, no lane updates, whatever its class, so every coefficient
holds the saved value when the restore completes at that boundary. Lanes
read in the enabled cycles after it update as the state allows.

A restore that stops at a boundary, or that a new restore replaces there,
still writes the word whose cycle E is that boundary cycle, at the end of
E + 2, and no later word. The new restore writes no coefficient in its frame
0, so a coefficient of a group that the replaced restore had not reached
keeps its value until the new restore writes it.

At full size a transfer takes 256 enabled cycles, which is 256 clock cycles
at 10G, 512 at 5G and 1,024 at 2.5G. SAVE_CYCLES and RESTORE_CYCLES report
the length of the last transfer, counted from the clock cycle after B to the
completion cycle, both included, so a save reads two cycles more than a
restore.

Fast Retrain State
------------------

State 6 is entered by a command or a schedule (Section 10). At the boundary
that takes it, the bank of the target mode RETRAIN_CTRL.MODE (3 acts as
2.5G) is checked.

* If the bank is valid, the state becomes 6, the cadence changes to the
  target mode at that boundary whatever the state before, the restore
  starts there and RETRAIN_COUNT increases by one.
* If the bank is empty, the state becomes silent, STORE_STATUS.EMPTY_ERR is
  set, nothing is restored and the cadence follows CTRL.MODE as in the silent
  state.

In state 6 the datapath acts as in the DFE-export state. Every unit other
than the sequencer, the register file and the LMS engine takes state 6 as
state 4, so a placer pass running in state 4 goes on into state 6. The
slicer makes PAM2 decisions with the restored DFE taps, which stay frozen,
so the taps that the partner uses for its precoder do not change. The echo,
NEXT and window classes track and the FFE trains, while gain, offset, DFE
and FEXT hold. The FEXT lanes neither update nor write zero in state 6, so
the restored FEXT taps are kept, and the data state that follows counts its
FEXT_DWELL from its first frame. Nothing adapts while the restore runs. The
timing loop then holds on the master and coasts on the slave (Section 15.2).
The timing unit takes state 6 as state 4 as well, so once the restore has
completed the timing loop runs at gear 8 and the reference walk uses the
TIM_WALK.TRAIN dwell. The restore leaves a slave's tracked code and wrap
count as they are and loads its saved integrator (Section 15.8).

The frame count of state 6 stays at zero at every boundary at which the
restore is running and counts from the boundary that completes it. The
dwell timer does not expire while the restore runs. When the count
reaches RETRAIN_CTRL.DWELL frames, the sequencer moves to the data state,
so the refinement lasts DWELL frames after the restore. The retrain time,
from the boundary that takes state 6 to the boundary that enters the data
state, is therefore T + DWELL frames (8 (T + DWELL) enabled cycles) at the
target cadence. A DWELL of 0 keeps the state until a command or schedule
leaves it. A command or schedule for state 6 during state 6 starts a new
restore from its frame 0.

Requests That Meet
------------------

A save is requested with STORE_CMD.SAVE_GO. It starts at the first frame
boundary at which GO is set, the block runs (no reset or flush), no save or
restore is running, no restore starts and no COEF_DATA access is pending. GO
clears there. A save always writes the bank of the mode active in the cycle
of its start boundary. The remaining cases are listed below.

===================================================================  ==============================================
Case                                                                 Outcome
===================================================================  ==============================================
State-6 command or schedule while a save runs                        the sequencer leaves the boundary unused, so
                                                                     no command, schedule or dwell is taken and the
                                                                     frame count holds, and the request stays
                                                                     pending
State 6 entered at the boundary where a save is due                  the restore starts and the save waits
SAVE_GO written while a restore runs                                 the save starts after the restore completes
State 6 left before the last boundary of its restore                 the restore stops at that boundary and
                                                                     RESTORE_ABORT is set
COEF_DATA access while a save or restore runs                        PSLVERR with no effect
COEF_DATA access pending when a restore starts                       the access ends with PSLVERR, and a write it
                                                                     has already made is overwritten by the restore
Window change due while a save is pending or a save or restore runs  the change waits for the first frame boundary
                                                                     after the transfer completes
PI_CODE, DESKEW or LANE_MAP written as the header is applied         the restored value stands, but on the slave,
                                                                     whose PI code is not restored (Section
                                                                     15.8), the written PI_CODE stands
===================================================================  ==============================================

A save is pending from the clock cycle in which SAVE_GO is set. A restore
runs from the clock cycle after its start boundary to its last boundary,
and a save from the clock cycle after its start boundary to its completion
cycle. A COEF_DATA access meets a transfer when the transfer runs in the
first clock cycle of the access phase, in which the access begins. An access
set up in the last boundary cycle of a restore or in the completion cycle of
a save therefore begins after the transfer and is served. An access is
pending until the end of the clock cycle in which PREADY is high, so a save
pending at a boundary in that clock cycle starts at a later boundary. An
access pending when a restore starts ends with PSLVERR in the first clock
cycle of the restore. This includes an access whose enabled cycle E + 2
(Section 7.6) is the start boundary, which would otherwise complete in that
clock cycle.

Resets
------

The hard reset clears the valid bits, the status, the counters and
STORE_CMD, and stops any transfer. The SRAM contents are not cleared, and
the cleared valid bits make them unreachable. The soft reset and the
datapath reset that follows stop a running save or restore in the clock
cycle in which the datapath reset is asserted, and SAVE_ABORT or
RESTORE_ABORT is then set. The block does not run in that cycle, so a
restore whose header is due there applies no header, the reset's clear of
the timing state stands and the master's PI code is not loaded. The bank of a stopped save stays invalid, and
the other banks keep their contents and valid bits. The soft reset keeps
STORE_CMD, STORE_STATUS, STORE_COUNT and STORE_CYCLES, so a pending save
is taken after the flush. No transfer starts and the SRAM is not accessed
while either reset is asserted or the flush runs.

Training Pattern
================

The two ends of a link send training sequences of different primitive
polynomials of degree 15, chosen by role. The master's lanes carry PRBS_M
and the slave's lanes PRBS_S:

==========  ====================================  ====================================
Sequence    Polynomial                            Recurrence
==========  ====================================  ====================================
PRBS_M      x^15 + x^14 + 1                       b[n] = b[n-14] XOR b[n-15]
PRBS_S      x^15 + x^14 + x^10 + x^5 + 1          b[n] = b[n-5] XOR b[n-10] XOR b[n-14]
                                                  XOR b[n-15]
==========  ====================================  ====================================

PRBS_S is PRBS_M decimated by 3, so the two form a preferred pair. Their
periodic cross-correlation over the period of 32,767 symbols, in +-1 levels,
takes only the values -257, -1 and 255, which is at most 42.1 dB below the
autocorrelation peak at every relative shift. The two ends start at an
arbitrary relative time, so a far-end lane can fall at any lag of a local
lane. With one polynomial at both ends a far-end lane inside the dense echo,
window or NEXT span of a local lane would look like echo to the cancellers
and the placer. With the two polynomials the far-end training signal is
uncorrelated with every local regressor whatever the relative start.

Within one end the lane delays differ, modulo the period, by more than 1,120
symbols (the full canceller reach plus L_AFE), so that no echo tap and NEXT
tap of a pair see identical regressors. The testbench sends lane i of the
partner advanced by 4,096 i symbols (Section 14.2) and lane i of the local
transmitter by 2,048 + 4,096 i, each end with its own role's polynomial, and
draws the relative start of the two ends over the whole period on every
seed.
