..
   ==========================================================================
   test_plan.rst : Apus-DSP top-level testbench and test plan
   ==========================================================================

=============================
Apus-DSP Top-Level Test Plan
=============================

.. sectnum::

Testbench
=========

The top-level testbench is module ``tb``. It instantiates apd_top with the
parameters ECHO_TAPS and NEXT_TAPS of ``tb`` (defaults 192 and 96), generates
the clock, and selects a test with ``+TEST=name`` and a seed with
``+SEED=n``. A test ends with ``PASS <test>`` or with ``$fatal`` and one line
that gives the test, seed, cycle, expected value and seen value.

The environment works at cycle level. At every rising clock edge it samples
the outputs of the cycle that ends, runs the reference model for that cycle,
checks the outputs, and computes the inputs of the next cycle, which are
driven with nonblocking assignments. The ADC and DAC words presented in a
cycle are consumed only when the block asserts the symbol strobe in that
cycle, so the same code serves every cadence. The classes of package
apd_env_pkg are listed below.

===============  ===============================================================
Class            Role
===============  ===============================================================
apd_rng          seeded xorshift generator, one stream per class
apd_prbs         PRBS15 table of the training pattern
apd_channel      cable, hybrid echo, NEXT, FEXT, reflections, skew, noise
apd_afe          ADC quantizer, ADC offset, clip bursts, loop latency
apd_partner      far-end transmitter: PAM2 training, THP-precoded PAM16
apd_near_tx      local transmitter: the DAC words the block sees
apd_apb_driver   APB4 master with PSTRB and PPROT
apd_regmap       register table of the interface datasheet
apd_scoreboard   lockstep bit-exact model and the real-valued model
apd_measure      symbol errors, error power, latency probe
apd_env          one clock of the whole environment
apd_test         test sequences
apd_if           pins of the block, reached through a virtual interface
===============  ===============================================================

Stimulus
========

Channel
-------

All channel responses are referred to the ADC input in codes, and the AFE
gain is folded into them. The far-end pulse response is a two-pole cable
model driven by a one-symbol DAC pulse and sampled at its peak. The first
time constant is 0.25 + 0.022 L symbols for a cable of L metres and the flat
loss is 0.04 dB/m. The AFE gain scales the cursor to 6 codes per unit, and
the background noise is referred to the cable so that it grows with the AFE
gain on short cables. The responses and their defaults are listed below.

=================  ============================================================  ==========================
Item               Model                                                         Default
=================  ============================================================  ==========================
Far-end path       3 precursors, 29 postcursors, cursor 6 codes per unit         100 m (+LENGTH)
                   (first postcursor 0.75 of the cursor at 100 m)
Hybrid echo        short two-pole impulse with a negative lobe, peak             rejection 10 to 16 dB
                   0.5 x 10^(-R/20) code per DAC code
Return loss        Gaussian taps decaying with a constant of 40 symbols at       0.012 x 0.6 rms
                   full size, scaled to the built span
NEXT               two-pole impulse and decaying tail, peak                      25 to 35 dB per path
                   0.5 x 10^(-N/20) code per DAC code, within NEXT_TAPS
FEXT               derivative of the disturbing pair's far-end response          off (+FEXT_DB)
Reflections        single taps at random lags from ECHO_TAPS to 1,000            off (+REFLECTIONS)
Skew, pair swap    per-pair far-end delay, source pair map                       0, identity
Background noise   Gaussian, ADC codes rms at 100 m                              0.3 (+NOISE)
=================  ============================================================  ==========================

Echo and NEXT responses start at canceller lag 0, which the channel places
exactly at the AFE loop latency (L_AFE = 24 symbols unless the AFE adds
more), and end inside the built canceller span. Every tap is clamped to half
of the full range of its canceller block, which is the headroom the graded
widths assume. At the reduced size the return-loss and NEXT tails are
compressed to the built span. FEXT and reflections stay off by default,
because the FEXT canceller and the window engines are not built.

AFE
---

The AFE adds a per-pair ADC offset (uniform in +-3 codes), rounds to the
nearest code and clips at -512 and 511. A clip burst overdrives one pair to a
rail for a chosen number of conversions. The PI code output is not used,
because the timing loop is not built and the sampling phase stays fixed.

Transmitters
------------

The training pattern is PRBS15 (x^15 + x^14 + 1, period 32,767). The far-end
lanes start 8,192 symbols apart and the local lanes 4,096 symbols further
on, so every two lanes differ by at least 4,095 symbols modulo the period,
which exceeds the 1,120 symbols the specification asks for.

The local transmitter sends PAM2 at +-320 DAC codes (8 units of 40 codes).
This level falls on a bin centre of the regressor quantizer, so the echo and
NEXT regressors carry the codes +-5 without bias. In data mode it sends
uniform samples in [-384, 383]. The partner sends PAM2 at +-8 units, and in
data mode PAM16 symbols (odd levels -15 to 15) through a Tomlinson-Harashima
precoder, x[m] = mod32(a[m] - sum b_k x[m-k] / 2048), with the DFE taps b_k
read from the DFE_TAP registers in the DFE-export state.

The transmitters follow the training state of the reference model. The local
transmitter is silent in the silent state and sends PAM2 from the echo-only
state on. The partner is silent until the equalizer state. The data state is
taken by schedule (SCHED_SYMBOL = 2E for a frame boundary at the end of
enabled cycle E), and the partner's first THP symbol is timed so that its
cursor reaches the tentative slicer in the first cycle of the data state,
which works on the ADC words of cycle E - 6. The local transmitter switches
to data with the state.

Checking
========

Lockstep Model
--------------

The scoreboard runs the bit-exact model apd_model on the ADC and DAC words of
every strobed cycle outside the hard reset, in the order below. A hard reset
replaces the models with new ones, and the end of either reset calls
datapath_reset().

1. The outputs of the ending cycle are compared with the model outputs of the
   previous enabled cycle: o_soft_valid always, o_soft and o_hard when valid.
   In a cycle that does not follow an enabled cycle, and from the second
   cycle of a hard reset on, o_soft_valid must be low.
2. A read is compared with read_reg() taken in its setup cycle, before the
   model steps, because the block returns the registers held in that cycle.
3. A COEF_DATA access whose access phase begins in the cycle is given to
   coef_access() before the step.
4. The model steps.
5. A write completing in the cycle is given to write_reg() after the step,
   because the register changes at the end of the cycle.
6. A served COEF_DATA access must complete in the clock after the enabled
   cycle in which the model reports it done. A refused access must end with
   PSLVERR whenever it ends, and both must match the model's data and error.

Registers
---------

Every access is checked against the register table of the interface
datasheet, independently of the model: an unmapped or unaligned address and
a write to a read-only register end with PSLVERR, and every other plain
access ends without it. PPROT is random on every access. Reset values,
writable masks and PSTRB merging are checked against the same table.

Symbols and Measurements
------------------------

In data mode every hard decision is compared with the partner's PAM16 symbol,
starting 512 symbols after the partner's first THP symbol. The output of
symbol n is expected in the clock after enabled cycle floor((n + d)/2) + 11
on lane (n + d) mod 2, and ADC symbol n carries the partner symbol
n - 3 - skew. The error power of the port soft symbols is kept per pair in
windows of 4,096 symbols. An SNR is 10 log10(85 / MSE) with the error in
units, 85 being the power of PAM16. The ports carry the soft symbol in
quarter units, which hides errors below an eighth of a unit, so the accuracy
figure takes the slicer error of the bit-exact model instead. Its outputs
matched those of the block in every cycle of the same run, but its internal
error itself is not observed at the ports.

Training Settings
=================

The tests program the training with the values below, which converged on the
channels of Section 2.1 at both sizes in the runs made so far. Every value
can be overridden by a plusarg of the same name.

=================  ===============  =================================================
Register           Value            Note
=================  ===============  =================================================
STEP0 (echo)       0x0000_0500      MU_TRAIN 0 at the reduced size, 2 at full size,
                                    MU_TRACK 5
STEP1 (NEXT)       0x0000_0500      as STEP0
STEP2 (FFE)        0x0000_0300      MU_TRAIN 0, MU_TRACK 3
STEP3 (DFE)        0x0000_0400      MU_TRAIN 0, MU_TRACK 4
AGC_CTRL           0x0080_0005      AGC_SHIFT 5, AGC_DWELL 128 frames
DWELL0             8                silent
DWELL1, DWELL2     700, 600         echo-only and crosstalk, four times longer at
                                    full size
DWELL3             2500             equalizer, doubled in the target runs
DWELL4             0                DFE-export ends by schedule after 400 cycles
OFFSET_CTRL        15               written on entry to the equalizer state
=================  ===============  =================================================

One LMS update of a canceller tap changes the error of later symbols through
every tap of the pair, so the canceller loop of a pair is mean-square stable
only while mu x^2 N stays well below 2 per frame, with N the echo and NEXT
taps of the pair. With the training PAM2 at +-320 codes this product is 0.49
at the reduced size and 2.9 at full size for MU_TRAIN 0. The full-size
cancellers diverged at MU_TRAIN 0 and train at 2 (0.73), which is why their
dwell times are four times longer.

The offset loop averages the residual, which carries the far-end signal from
the equalizer state on. With the default shift of 10 the offset estimate
wanders by about one ADC code rms, which held the data-mode error power of
the 100 m channel near 0.1 unit squared, so the tests raise the shift to 15
there.

Tests
=====

The tests of dv/tb/tests.txt run at the reduced size (ECHO_TAPS 32,
NEXT_TAPS 16) from one build, with assertions on and the random initial
state of ``+verilator+rand+reset+2``. The bit-exact comparison of Section
3.1 runs in every cycle of every test. The tests are listed below.

===================  ========================================================================
Test                 Checks
===================  ========================================================================
cold_start_short     5 m channel: every state from silent to data, DFE_TAP readout, THP
                     data mode, zero symbol errors
cold_start_long      the same on the 100 m channel
reset_hard           hard reset of 1 to 6 cycles in the crosstalk state with traffic, a read
                     whose setup phase is the first cycle after the reset, every register at
                     its reset value, retraining
reset_soft           CTRL.SOFT_RST in the equalizer state, configuration kept, COEF_DATA
                     refused during the soft reset, release followed at once by a COEF_DATA
                     access (refused in the flush), STATE.FLUSH set, retraining
apb_regs             reset values, unmapped and unaligned addresses, writes to read-only
                     registers, random data with random PSTRB on every read-write register,
                     COEF_ADDR fields, STATUS W1C, CMD_ERR for state 6
clip_burst           rail burst of 3 to 12 conversions on one pair in the echo-only state,
                     CLIP_COUNT against the rail cycles the testbench sent, sticky CLIP bit
                     and its W1C, offset and an echo tap of the pair held inside the window
coef_sat             COEF_DATA writes of +max, max+1 and min-1 saturate on every class, an
                     echo beyond the range pushes two taps to the upper and lower limit
                     under LMS, STATUS.SAT of the echo class
coef_access          160 random COEF_DATA reads and writes during echo training, including
                     taps outside the built range and classes 4 and 5
cadence_5g           MODE 1 taken in the silent state, STATE.MODE_ACTIVE, one strobe in two
cadence_2g5          MODE 2, one strobe in four
===================  ========================================================================

Target Measurements
===================

The target runs of dv/tb/targets.txt use the full-size build. Each prints
one line ``FIGURE <name> <value> <unit> target <target>`` and fails when the
target is missed. The runs are listed below.

===========  ===================================================================  ================
Run          Method                                                               Target
===========  ===================================================================  ================
latency      data state by CMD with FREEZE set, ADC words forced to zero, one     at most 20
             word of pair 0 raised by 64 codes, cycles from its presentation      cycles
             to the first soft symbol of 16 or more, with DESKEW 0 and 16
accuracy     100 m at 10G, cold start, SNR of the slicer error over the second    within 0.5 dB
             half of 40,000 data cycles against the real-valued model run in      of the real
             lockstep on the same words, the real model below 27 dB and a         model
             symbol error rate above 1e-3 failing the run
convergence  100 m at 10G, cold start, steady state from the last quarter of the  under 400,000
             data windows of the port soft symbols, symbols from the first        symbols per pair
             enabled cycle until the SNR over 16,384 symbols stays within 1 dB
             of it
===========  ===================================================================  ================

Cover Points
============

The cover points below are what later coverage will check, and each names
the test that reaches it now.

======  ===============================================================  =====================
Point   Event                                                            Reached by
======  ===============================================================  =====================
C1      each training state entered by dwell expiry, CMD and schedule    cold_start, latency
C2      command, schedule and dwell expiry due at one frame boundary     planned
C3      CMD for state 6 or 7 sets CMD_ERR                                apb_regs
C4      hard reset in each training state                                reset_hard (crosstalk)
C5      soft reset in each training state                                reset_soft (equalizer)
C6      APB access in the first cycle after each reset                   reset_hard, reset_soft
C7      COEF_DATA refused in reset, flush, soft reset and out of range   reset_soft, coef_access
C8      COEF_DATA read and write of every class 0 to 3                   coef_access, coef_sat
C9      coefficient at the upper and lower limit, by write and by LMS    coef_sat
C10     STATUS.SAT set for each class                                    coef_sat (echo only)
C11     clip on each pair, window expiry, counter saturation             clip_burst (one pair)
C12     STATUS W1C in the cycle hardware sets the bit                    planned
C13     schedule taken at the boundary after SYMBOL_COUNT reaches it,    cold_start (first);
        and SCHED_CTRL written in the cycle it is taken                  second planned
C14     each MODE value, mode change outside the silent state            cadence
C15     each DESKEW value 0 to 16 and above 16                           latency (0 and 16)
C16     each LANE_MAP permutation                                        planned
C17     PSTRB of every byte pattern on read-write registers              apb_regs
C18     data-mode fold of symbols beyond +-16 units                      cold_start_long
======  ===============================================================  =====================

Units Not Built Yet
===================

The window engines, tap placer, FEXT bank, timing loop, link monitor, save
store and fast retrain are not built. Their tests are planned as follows.

=====================  ===========================================================================
Unit                   Planned test
=====================  ===========================================================================
Windows, placer        reflections on (+REFLECTIONS) beyond the dense span, window placement and
                       cancellation of each reflection, placer moves under live traffic
FEXT bank              FEXT couplings on (+FEXT_DB), SNR gain of the FEXT canceller in data mode
Timing loop            PI code driven into the AFE sampling phase, phase steps under traffic,
                       master and slave loop timing, elastic-buffer wrap of the AFE
Link monitor           MSE and SNR margin readout against apd_real_model, skew of up to 16
                       symbols per pair and pair swap detection, with LANE_MAP and DESKEW
                       programmed from it
Save store, retrain    state 6 and 7 commands, restore of a saved set, retrain time
=====================  ===========================================================================

Second Review Cases
-------------------

The cases of the second design review that concern units not built yet are
planned as the tests below. Their rules are in the functional specification,
Section 11.

======  ======================================================================================
Case    Planned test
======  ======================================================================================
S1      master whose PI code settles half a UI from the crosstalk-training phase, echo
        residual after the reference-phase walk against the real-valued model without
        interpolator
S2      master in data mode at phase count 64, one-code step to 65, no symbol error and no
        replica burst across the whole-symbol change, repeated with phase jitter at 64/65
S4      fast retrain from 10G to 5G after the PI code has moved by half a UI and wrapped
        since the 5G save, replica aligned before adaptation restarts
S5      training with the old 64-symbol lane delay on the near-end transmitter, showing the
        echo and NEXT taps of a pair converge to their sum only; the normal training pattern
        of Section 2.3 already keeps every lane 4,095 symbols apart
S6      slave with the partner 100 ppm fast and an AFE with a finite elastic buffer, no
        overflow over 200,000 symbols
======  ======================================================================================

Readings of the Specification
=============================

Where the specifications leave a choice, the testbench takes the reading
below.

=======================  ==========================================================================
Subject                  Reading
=======================  ==========================================================================
End of a reset           the first cycle in which i_rst_n is high and CTRL.SOFT_RST reads 0 is
                         the first cycle of the flush if it is strobed
Soft and hard outputs    compared only in cycles with o_soft_valid high
COEF_DATA timing         the access phase begins in the first cycle with PENABLE high
Refused COEF_DATA        may end in any cycle, with PSLVERR
Soft reset outputs       o_soft_valid is low from the first cycle in which CTRL.SOFT_RST reads 1,
                         while a hard reset may leave it set in its first cycle
Unaligned address        an address with bits 1:0 not zero is unmapped and ends with PSLVERR
NEXT path 3              outside the built taps, ends with PSLVERR
Echo, FFE, DFE path      the PATH field is left at 0 for these classes
=======================  ==========================================================================

Running
=======

Each line of tests.txt and targets.txt holds a run name followed by its
plusargs. The plusargs that shape a run are listed below.

==================  =================================================================
Plusarg             Meaning
==================  =================================================================
+TEST, +SEED        test and seed
+LENGTH, +NOISE     cable length in metres and noise in codes rms at 100 m
+FEXT_DB            FEXT loss in dB, 0 switches FEXT off
+REFLECTIONS        number of reflections per pair
+HYBRID_DB          hybrid rejection of every pair
+NEXT_DB            NEXT loss of every path
+MODE               cadence of the cadence test
+DWELL_SCALE        multiplier of the dwell times in the target runs
+DATA_CYCLES        data-mode cycles of the cold start and target runs
+MU_*, +DWELL_*     training settings of Section 4
+VERBOSE            error power of every window
==================  =================================================================
