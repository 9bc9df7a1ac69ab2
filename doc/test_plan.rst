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
apd_rng          pool of words from randomize() on a seeded object
apd_prbs         PRBS15 table of one role's training pattern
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
loss is 0.035 to 0.045 dB/m. The AFE gain scales the cursor to 6 codes per
unit, and the background noise is referred to the cable so that it grows with
the AFE gain on short cables. The responses and their defaults are listed below.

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
Reflections        0 to 4 per pair of 8-tap cable pulses, peak 30 to 60 dB       off (+REFLECTIONS)
                   below 0.5 code per DAC code, lag ECHO_TAPS + 1 to 1,000
Skew, pair swap    per-pair far-end delay, source pair map                       0, identity
Background noise   Gaussian, ADC codes rms at 100 m                              0.28 to 0.32 (+NOISE)
=================  ============================================================  ==========================

Echo and NEXT responses start at canceller lag 2, because the AFE loop
latency is L_AFE + 2 = 26 symbols unless +AFE_EXTRA names another margin.
This is the margin that the interface datasheet asks of a master
integration, and the slave sees it too, since the loop latency is a property
of the board. The last two taps of each response then fall past the built
canceller span, where the return-loss and NEXT tails are small. A check
against a channel response reads it at the canceller lag, so the margin
moves the expected taps with it. No tap is clamped to the
canceller widths, so the graded widths are measured against the real
responses (functional specification, Graded Widths). At the reduced size the
return-loss and NEXT tails are compressed to the built span. Reflections
are off unless a test adds them. FEXT is off except in the FEXT tests, which
set +FEXT_DB=40, the strongest coupling of the channel class. The channel
couples FEXT with the victim pair's timing, so it arrives with the victim's
skew.

The channel samples every path at the phase the AFE gives it. At phase zero
it uses the symbol-spaced responses above unchanged, so a run with the PI
code at 0 gives the same samples as before the timing unit was built.
Between symbols the far-end, FEXT and reflection pulses are evaluated from
their continuous-time formulas, and the hybrid echo and NEXT are the
continuous pulse plus the random return-loss and NEXT taps interpolated with
a Hann-windowed sinc of 16 symbols. The echo and NEXT are tabulated per PI
code and the far end per 1/1,024 symbol, each on first use. The partner
sends on its own clock, so far-end symbols are generated as far as the
samples reach.

The channel parameters are rand fields drawn by one randomize() per channel
on a seed derived from the test seed. A test pins a field by an inline
constraint or by overriding the derived value before build(), and
add_reflection() places a reflection (peak canceller lag, level in dB below
0.5) before the build or, during a run, from the next symbol on.

AFE
---

The AFE adds a per-pair ADC offset (uniform in +-3 codes), rounds to the
nearest code and clips at -512 and 511. A clip burst overdrives one pair to a
rail for a chosen number of conversions.

The ADC samples code/128 symbol later than at code 0. The AFE reads o_pi_code
in every strobed cycle, unwraps it (a change of more than 63 codes is taken
the short way) and applies it to the words of the third strobed cycle after,
the first cycle whose replica takes the split of that step. A hard reset
returns the phase to code 0. The clocking follows CTRL.MASTER as listed
below.

==========  ==============================================================================
Clocking    Model
==========  ==============================================================================
Master      The DAC and block clocks stay fixed, so the echo, NEXT and far end all move
            with the phase. ADC words cross an elastic buffer of 8 words that holds 4
            at phase count zero and one fewer per symbol of later phase, so a wrap
            drops no word and moves the DAC-to-echo delay by one symbol. A fill outside
            1 to 8 fails the test.
Slave       The PI output clocks the ADC, the DAC and the block, so the echo and NEXT
            stay at phase zero and the buffer stays at 4 words. The partner runs at
            +PPM parts per million from its first training symbol, and its phase
            moves against the code.
==========  ==============================================================================

A test can make the partner's delay follow every code step (hold_far), so
that only the echo path moves, and can offset the far-end phase
(+FAR_OFFSET, symbols). The symbol check follows the largest far-end tap at
the phase of the data-mode entry.

Transmitters
------------

Each end sends the training pattern of its role, PRBS_M (x^15 + x^14 + 1)
on the master and PRBS_S (x^15 + x^14 + x^10 + x^5 + 1) on the slave, both
of period 32,767. The local transmitter follows CTRL.MASTER of the model and
the partner takes the other role. The far-end lanes start 4,096 symbols
apart and the local lanes 2,048 symbols further on, so every two lanes of
one end differ by at least 2,048 symbols modulo the period, which exceeds
the 1,120 symbols the specification asks for. The partner's sequence starts
prbs_start symbols ahead of the local one, drawn by the channel over the
whole period on every seed from a stream of its own, so the other channel
fields keep their values. Pair p of the
channel carries partner lane pair_source[p] with a delay of skew[p]
symbols, and invert[p] reverses the polarity of everything the pair
receives from the far end.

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

The window engines and the placer are modelled in their own classes, which
the fixed-point model calls at fixed points of its enabled cycle. Their parts
are listed below.

=====================  ==================================================================
Part                   Model
=====================  ==================================================================
Engines                five fast-FIR engines per pair on a 4,096-symbol transmit history,
                       Booth-row products as the dense echo, outputs
                       added to the replica sum with the roles and settle flags of the
                       cycle that adds them
Settle, copy, clear    32 cycles from the boundary, the first 8 writing zero or the value
                       the source lane reads, a COEF_DATA write replacing either
Window LMS lanes       four lanes per engine with the rotated tap order of the start lag,
                       error parity, regressor block of the absolute lag, dither fields
                       66 to 85, training and tracking shifts, saturation status
Shadow error           difference of the shadow and victim outputs, the 8-tap reduced FFE
                       copy with the taps and gain of cycle floor(n/2) + 4, e_s = e_q - w
Boundaries             manual placement, command, swap and placer changes in that order,
                       none while a class-4 access is pending
Placer                 accumulators per bin pair and LMS phase, bin energies, the kept
                       list, coverage, magnitudes M_w, hold counts, direct placements in
                       echo-only and crosstalk, shadow moves from the equalizer state on,
                       MOVE_COUNT and MOVE_CANCEL
=====================  ==================================================================

The link monitor has its own class too. MSEp, MARGINp and the detection
results are loaded a given number of clock cycles after an enabled cycle,
which matters at 5G and 2.5G, so the clock loop of the test calls
end_of_clock() on the model at the end of every clock, after the writes of
that clock. An apply by the monitor and a DESKEW or LANE_MAP write that land
at the same edge leave the found values.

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
AGC_CTRL           0x0080_0008      AGC_SHIFT 8 (reset value), AGC_DWELL 128 frames
DWELL0             8                silent
DWELL1, DWELL2     700, 600         echo-only and crosstalk, four times longer at
                                    full size
DWELL3             2500             equalizer, doubled in the target runs
DWELL4             0                DFE-export ends by schedule after 400 cycles
OFFSET_CTRL        15               written on entry to the equalizer state
STEP5 (FEXT)       0x0000_0605      FEXT tests only, MU_TRAIN 5, MU_TRACK 6
FEXT_CTRL          2048             FEXT tests only, frames at the training shift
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

The tests run at the reduced size (ECHO_TAPS 32, NEXT_TAPS 16) from one
build, with assertions on and the random initial state of
``+verilator+rand+reset+2``, drawn from ``+verilator+seed`` set to the row's
+SEED (1 where the row has none) and printed at the head of the log. CI runs
the list dv/tb/tests.txt (``make test_top``). A test passes when it exits with
status 0, prints its PASS line and logs no failure message. Each line of
dv/tb/known_failures.txt gives a test, the one failure line it is known for as
an extended regular expression, and the reason. A listed test counts as a
known failure only when it exits with the status of ``$fatal`` and that line
is its only failure message. Any other model mismatch, assertion, time-out or
crash fails the run. The list dv/tb/tests_long.txt (``make
test_long``) holds the directed tests whose length the CI time on two cores
cannot take, and runs outside CI. The bit-exact
comparison of Section 3.1 runs in every cycle of every test. Every failed
check ends the run. A data interval that must carry zero symbol errors ends
it at its first error, so the error counts that a diagnosis needs are taken
with +ERRORS_TO_END. The tests are listed below.

=======================  ========================================================================
Test                     Checks
=======================  ========================================================================
cold_start_short         5 m channel: every state from silent to data, DFE_TAP readout, THP
                         data mode, zero symbol errors
cold_start_long          the same on the 100 m channel
cold_start_leak          30 m channel with LEAK 14 on every class, so one visit in four of a
                         tap leaks, which exercises the leak schedule against the model
cold_start_leak_every    5 m channel with LEAK 12, a leak on every visit
reset_hard               hard reset of 1 to 6 cycles in the crosstalk state with traffic, a read
                         whose setup phase is the first cycle after the reset, every register at
                         its reset value, retraining
reset_soft               CTRL.SOFT_RST in the equalizer state, configuration kept, COEF_DATA
                         refused during the soft reset, release followed at once by a COEF_DATA
                         access (refused in the flush), STATE.FLUSH set, retraining
apb_regs                 reset values, unmapped and unaligned addresses, writes to read-only
                         registers, random data with random PSTRB on every read-write register,
                         COEF_ADDR fields, STATUS W1C, CMD_ERR for state 6
clip_burst               rail burst of 3 to 12 conversions on one pair in the echo-only state,
                         CLIP_COUNT against the rail cycles the testbench sent, sticky CLIP bit
                         and its W1C, offset and an echo tap of the pair held inside the window
coef_sat                 COEF_DATA writes of +max, max+1 and min-1 saturate on every class, an
                         echo beyond the range pushes two taps to the upper and lower limit
                         under LMS, STATUS.SAT of the echo class
coef_access              160 random COEF_DATA reads and writes during echo training, including
                         taps outside the built range and classes 4 and 5
cadence_5g               MODE 1 taken in the silent state, STATE.MODE_ACTIVE, one strobe in two
cadence_2g5              MODE 2, one strobe in four
window_manual            one reflection per pair beyond the dense span (33 dB below the hybrid
                         reference), a manual placement over it in the silent state, the lag read
                         back after the settle, and each placed engine within 10 dB of the
                         reflection taps (read through COEF_DATA) at the end of crosstalk training
window_cold_start        100 m, one reflection per pair 30 dB below the reference beyond the dense
                         span and NEXT at 40 dB, the placer enabled after 300 frames of echo-only
                         training for one sweep pass of 128 frames per bin pair, every reflection
                         under an active engine and no two active engines overlapping at the end
                         of the pass, the placer then off, data mode with a symbol error rate
                         below 1e-3 and the convergence figure of the target runs (under 400,000
                         symbols)
window_move              cold start at 100 m without reflections, then in data mode a reflection
                         40 dB below the reference on one pair and the placer enabled (255 frames
                         per bin pair, shadow dwell 255 frames): the shadow is placed over it,
                         trained on the shadow error and swapped in, MOVE_COUNT rises by one, zero
                         symbol errors from the shadow placement on, and the SNR at the end within
                         1 dB of the SNR before the reflection (the log gives the three figures
                         and the symbol errors while the reflection was uncancelled)
window_meet              fast placer moves in the equalizer state: a swap due while a window
                         COEF_DATA access is pending waits one boundary, a manual placement
                         cancels a move in flight (MOVE_CANCEL, shadow lag kept), a copy into the
                         shadow, a copy into an active engine (CMD_ERR and its W1C), a clear, and
                         a manual placement and a clear command due at one boundary (manual first)
fext_entry               100 m with FEXT at 40 dB, cold start and data mode through the FEXT dwell:
                         SNR of every pair with and without the FEXT term over the 16,384 symbols
                         after the dwell (gain of 1 dB or more), every path's coefficients read
                         through COEF_DATA at least 10 dB below the channel's FEXT seen through
                         the equalizer, zero symbol errors after the dwell
fext_skew                the same with channel skews 0, 16, 5 and 11 symbols and DESKEW programmed
                         by hand from them, every path against the channel and the SNR gain
fext_deskew              the same with skews 0, 6, 0 and 2 (unequal DESKEW on two pairs), every
                         FEXT, FFE and gain value read twice through the registers against the
                         model, the taps moving under tracking and within 10 dB at the end
fext_clip                a rail burst of 8 conversions on one pair in data mode with CLIP_WINDOW
                         8,000: the taps of the paths from that pair and the pair's own taps read
                         twice inside the window and unchanged, the other pairs' SNR inside the
                         window above their SNR without the FEXT term, no symbol error on them
fext_access              FEXT_CTRL reset value, strobed writes and read-back, 24 class-5 writes
                         and reads under FREEZE in the data state (in range, above and below the
                         stored range), PATH 3 and TAP 16 to 1,023 refused with PSLVERR, every tap
                         zero two frames after leaving the data state
window_reset             a soft reset and a hard reset while a shadow adapts, each followed by a
                         read of WIN_CTRL whose setup phase is the first cycle after the reset,
                         and every window register at its reset value (LOCK and PLACER_CTRL kept
                         through the soft reset)
mon_skew_swap            100 m with FEXT at 40 dB, channel skews 6, 0, 16 and 11 symbols and
                         partner lanes 2, 0, 3, 1 on pairs 0 to 3, MON_CTRL.AUTO with DET_W 10
                         and DET_START 1,024 frames: MON_STATUS, MON_LANES and MON_SKEW against
                         the channel, DESKEW and LANE_MAP loaded in the equalizer state, output
                         lane i carrying partner lane i, then DFE export, data mode through the
                         FEXT dwell and zero symbol errors over 8,000 cycles
mon_errors               equalizer state by CMD with a silent near end, DET_W 8: skews 10, 0, 24,
                         5 (SKEW_ERR), pair 2 inverted (not found, LANE_ERR), pairs 1 and 2 on one
                         partner lane (LANE_ERR), each with DESKEW and LANE_MAP left alone; a
                         swap without AUTO (nothing loaded), the same with AUTO restarted in its
                         fourth dwell (applied), and a detection abandoned by a command to the
                         DFE-export state; back-to-back reads of MON_STATUS and DESKEW around
                         the result load and the apply; again at 5G (mon_errors_5g)
tim_step                 master, loop frozen, no reference walk, weak echo (hybrid 30 dB, NEXT
                         40 dB): in data mode one TIM_STEP up and 8 down-up pairs at fraction 1,
                         the partner's delay held while the phase count is stepped to 63, then
                         63 to 64 (origin 0 to 1), 64 to 65 and 16 rounds of jitter across 63 to
                         65, zero symbol errors
tim_wrap                 master as tim_step with the walk at the derived dwells: the
                         phase count stepped up 160 codes, down 320 and up 160 with the partner's
                         delay held, crossing the code wrap both ways with origins -2 to 1, the
                         elastic buffer moving by at least two words, zero symbol errors
tim_walk_no_margin       tim_step with the reference walked at the reset dwells (1 and 16
                         frames) and the steps to phase 63 paced one per 512 frames, twice the
                         256 frames in which the walk closes a code, so the reference stays on
                         the phase count through 63 to 64 and 64 to 65,
                         with the echo onset at L_AFE (+AFE_EXTRA=0, no margin), zero symbol
                         errors
tim_step_margin          the same with the echo onset two symbols behind L_AFE (+AFE_EXTRA=2,
                         the default)
tim_half                 master at 100 m with the loop running from the equalizer state and the
                         walk at the derived dwells, the far-end phase offset by
                         +FAR_OFFSET (0 by default): the reference within 8 codes of the
                         phase count after 8,000 data cycles, then the echo, NEXT and
                         reflection residual of both models against the channel over 2,000
                         cycles, the bit-exact residual within 0.5 dB of the real-valued
                         model, zero symbol errors
tim_half_ui              tim_half with the far-end phase half a UI from the training phase
                         (FAR_OFFSET -0.5), loop shift KP 2 and FFE training shift 3, so that
                         the loop rather than the FFE takes up the phase: the phase count and
                         the residual of both models every 2,000 cycles of the equalizer
                         state, a phase count at least 56 codes from zero at its end, then
                         the checks of tim_half
tim_slave_fast           slave, partner 100 ppm fast, loop on from cold start: lock in the
                         equalizer state, data mode for 8,000 cycles with zero symbol errors
tim_slave_slow           the same 100 ppm slow, with loop shifts KP 2 and KI 10
tim_slave_5g             tim_slave_fast at 5G
tim_slave_2g5            tim_slave_slow at 2.5G
tim_reset                slave at 100 ppm (KP 2, KI 10) in the equalizer state: soft reset (code and
                         configuration kept, phase and integrator cleared, a step request made
                         in the reset taken after the flush), a TIM_CODE read whose setup phase
                         is the first cycle after the release; hard reset with a TIM_CTRL read in
                         the first cycle after it, every timing register at its reset value, and
                         a new lock to data mode with zero symbol errors
agc_slave_*              slave cold start by commands on the clean far end (+CLEAN_FAR: raised
                         cosine of roll-off 0.5 at 8 codes a unit, no echo or crosstalk,
                         uniform noise of +-1 code), the partner 100 ppm fast with its symbol
                         centres +FAR_PHASE UI ahead of the sampling phase at the equalizer
                         entry, TIM_CTRL.ENABLE at the reset gains, OFFSET_CTRL.SHIFT 12 and
                         every other register at reset: 10,000 cycles in state 1, 1,000 in
                         state 2, 10,000 in state 3 and 1,000 in state 4, then the data state
                         by schedule for 3,000 cycles. GAIN0 to GAIN3 at the end of state 3
                         must lie within 2,048 to 2,063, the far-end level's gain and the
                         16 LSB that the rounding of the AGC update leaves, and the data state
                         must carry zero symbol errors. CI runs the phases 0, 1/4, 1/2 and
                         3/4, dv/tb/tests_long.txt the eight phases 0 to 7/8
agc_master_*             master cold start by commands on the clean far end, the partner locked
                         to the master's clock with its symbol centres +FAR_PHASE UI ahead of
                         the sampling phase at the equalizer entry, TIM_CTRL.ENABLE with KP 6,
                         OFFSET_CTRL.SHIFT 12, STEP0 0x0C02 for the first 8,000 cycles of
                         state 1 and 0x0C04 after, and every other register at reset: 10,000
                         cycles in state 1, 1,000 in state 2, 20,000 (2,500 frames) in state 3
                         and 1,000 in state 4, each command written in the state's last frame
                         and the lengths checked, then the data state by schedule for 5,000
                         cycles, of which the last 3,000 are counted. At the end of state 3 the
                         sampling phase must lie within 4 codes of the partner's symbol centre
                         (the phase count plus +FAR_PHASE in codes, folded into -64 to 63), and
                         GAIN0 to GAIN3 within 2,028 to 2,083 (20 LSB below and 35 above the
                         far-end level's gain of 2,048). The counted symbols must carry zero
                         errors. The rows start at the eight phases 0 to 7/8 UI in steps of 1/8
                         and at 0.49, 0.495, 0.499, 0.501, 0.505 and 0.51 UI about half a UI
                         (agc_master_049, agc_master_0495_limit, agc_master_0499,
                         agc_master_0501, agc_master_0505 and agc_master_051). +GAIN_INIT
                         with +AGC_DWELL=0 fixes the gain, which tells a gain loss from a
                         phase loss
tim_half_5g              tim_half at 5G. Its data and measurement intervals are counted in clock
                         cycles, so they hold half the symbols of the 10G run
tim_half_2g5             tim_half at 2.5G, with a quarter of the symbols of the 10G run
tim_step_5g              tim_step_margin at 5G with the walk in the data state at 8 frames and
                         the steps to phase 63 paced one per 4,096 clock cycles (256 frames at
                         5G), so the ramp stays slower than the walk, zero symbol errors
tim_reset_master         master at hybrid 30 dB and NEXT 40 dB, loop enabled and frozen, walk at
                         1 and 4 frames, the partner's delay following every code step: in
                         data mode 80 to 96 TIM_STEP downs across the code wrap (P the steps
                         taken, P_ref between 0 and P, split non-zero), then a soft reset while
                         the model's walk counter is 1 or 2. In the reset TIM_CODE (code and wrap
                         count), TIM_CTRL, TIM_WALK, CTRL and a step request made in it are kept
                         and TIM_PHASE, TIM_SPLIT and TIM_INTEG read 0; a TIM_CODE read whose
                         setup phase is the first cycle after the release; the step taken after
                         the flush and a new training to data mode with zero symbol errors. Then
                         80 to 96 ups, a hard reset with a TIM_CTRL read in the first cycle after
                         it, every timing register and CTRL at its reset value, and a new
                         training from code 0 to data mode with zero symbol errors
mon_mse                  constant ADC words under FREEZE (MSE of 262,144, 16,384, 0 and 65,536
                         by hand) at MSE_W 4, 2, 9 and 6 with MON_REF 11,115, 1, 2^20 - 1 and 0,
                         then the partner's PAM2 through the training equalizer at MSE_W 5, 11,
                         7 and 8; every MARGINp within 3/8 dB of 80 log10(MON_REF / MSE) and
                         back-to-back reads of MSE0 and MARGIN0 across their loads; again at
                         2.5G (mon_mse_2g5)
retrain_10g_5g           20 m on the master with channel skews of 0 to 6 symbols and DESKEW
                         programmed from them, PI_CODE set in the silent state, cold start at 5G,
                         zero symbol errors and a save into bank 1 (SAVE_CYCLES against 8T + 2
                         clock cycles per enabled cycle), the same coefficients to 10G through
                         the silent state and zero symbol errors there; then, under FREEZE, the
                         PI code moved by half a UI and wrapped, DESKEW 0 and LANE_MAP 0x1B,
                         state 6 for 5G with a dwell of 48 frames: the strobe cadence from the
                         entry boundary, both transmitters on PAM2, data exactly T + 48 frames
                         after the entry, PI_CODE, o_pi_code, DESKEW and LANE_MAP back at the
                         saved values, RETRAIN_COUNT, RESTORE_CYCLES and zero symbol errors from
                         the data-mode entry over 12,000 cycles of data
retrain_loop             retrain_10g_5g at hybrid 30 dB and NEXT 40 dB with the timing unit
                         enabled and frozen and the reference walk stopped: at 5G, 112 to 119
                         TIM_STEP ups in data mode with the partner's delay held (origin 1,
                         fraction -16 to -9), zero symbol errors over 6,000 cycles from 2,000
                         cycles after the last step, TIM_CODE, TIM_PHASE and TIM_SPLIT read
                         and a save into bank 1; the 10G link with the code back at the
                         training phase and zero symbol errors; under FREEZE the code 49 to 63
                         codes below the saved one, DESKEW 0 and LANE_MAP 0x1B, state 6 for 5G
                         with a dwell of 48 frames: data exactly T + 48 frames after the entry,
                         TIM_CODE, TIM_PHASE, TIM_SPLIT and PI_CODE at the values read before
                         the save, DESKEW and LANE_MAP restored and zero symbol errors from the
                         data-mode entry over 12,000 cycles of data
save_window              fast placer moves in the equalizer state, SAVE_GO 20 cycles before a
                         swap falls due and a copy command into the shadow of another pair whose
                         move is in flight: the swap and the copy wait until the save completes
                         and are then taken (the victim becomes the shadow and MOVE_COUNT rises,
                         the copy takes the source lag and ends the other move without a swap,
                         with MOVE_COUNT and MOVE_CANCEL unchanged), and a restore of the 10G
                         bank places every role slot of every pair at the lag read while the save
                         was pending, with every window, echo, NEXT, FFE, DFE and FEXT tap read
                         through COEF_DATA
save_soft_reset          soft reset in mid-save (SAVE_ABORT, the bank invalid, state 6 on it goes
                         to silent with EMPTY_ERR), soft reset in mid-restore (RESTORE_ABORT, the
                         bank kept valid, a second restore runs to the end and every third tap is
                         read), and SAVE_GO written during the soft reset taken after the flush
save_empty               state 6 by command on an empty bank in the echo-only state (silent,
                         EMPTY_ERR, no CMD_ERR, 10G cadence kept, RETRAIN_COUNT 0), by schedule on
                         the empty 5G bank with the 10G bank valid, and state 7 (CMD_ERR)
save_reset_access        hard reset in mid-save with a STORE_STATUS read whose setup phase is the
                         first cycle after it (all zero), soft reset in mid-save released with a
                         STORE_STATUS read in the first cycle after it (SAVE_ABORT) and a
                         COEF_DATA read behind it (refused in the flush)
save_coef                COEF_DATA reads of every class and FFE writes while a save runs, each
                         ending with PSLVERR, and a read whose access phase is the completion
                         cycle refused as well, the FFE taps unchanged afterwards; a COEF_DATA
                         read pending at the boundary that takes state 6 (PSLVERR), reads refused
                         while the restore runs, its last boundary cycle included, and served
                         after it; a read set up in the last boundary cycle of a second restore
                         and one set up in the completion cycle of a second save, both served
restore_access_10g       data state after 200 cycles of equalizer training, a completed save of
                         the active mode's bank and RETRAIN_CTRL with DWELL 40 and that bank,
                         then state 6 by CMD 0x80000006 taken at a boundary B, the write
                         completing two clock cycles before a COEF_DATA access of a dense-echo
                         tap that its lane reads in enabled cycle B - 2. With P clock cycles per
                         enabled cycle, reads begin their access phase 2P + 4 to 2P + 1 clock
                         cycles before B, one cycle before B, in B and one cycle after it, and
                         writes at the first four offsets. Every access ends with PSLVERR, in the
                         clock after B when it begins by B, and the model's engine slot of
                         exactly the first three reads and writes ends in the clock of B. A write
                         made there is overwritten by the restore, the model's coefficients equal
                         the saved set two enabled cycles after the last boundary, and a read of
                         the tap set up in the clock after that boundary is served with the saved
                         value
restore_access_5g        restore_access_10g at 5G
restore_access_2g5       restore_access_10g at 2.5G
s5_lane_delay            30 m, local transmitter lanes 16 symbols apart (+LANE_DELAY=16), so the
                         NEXT from pair 0 into pair 1 at lag k and the echo of pair 1 at lag
                         16 + k share one regressor: echo-only training and 600 frames of
                         crosstalk training, then FREEZE and the 16 coupled tap pairs read
                         through COEF_DATA against the channel responses; the same channel after
                         a soft reset with the lanes 4,096 apart. At the short delay the taps
                         must miss the channel by more than the power of the NEXT path (less
                         than 0 dB below it) while their sums fit at least 10 dB below it, and
                         at the normal delay the taps and their sums must fit at least 10 dB
                         below it (squared tap errors summed over the 16 pairs against the
                         summed squared NEXT response)
random_101               to 104    constrained-random batches on a random cable of 5 to 100 m, one
                         randomize() per batch: commands and schedules for states 0 to 7,
                         hard and soft resets each followed by an access whose setup phase is
                         the first cycle after the reset, reads and strobed writes of every
                         register, COEF_DATA accesses of every class in and out of range with
                         limit values, saves, state 6 by command and schedule, mode and FREEZE
                         changes, DESKEW, LANE_MAP, dwell and W1C writes and clip bursts, and
                         every register read back at the end
cover_seq                dwell expiry into states 1 to 5, a save and state 6 back to data by its
                         dwell, a command into every state followed by a soft reset, a schedule
                         into every state followed by a hard reset, each with an access in the
                         first cycle after it; a command, a due schedule and an expired dwell
                         at one boundary and SCHED_CTRL writes meeting a taken schedule, each
                         tried at every frame phase; CTRL.MODE written in the echo-only state;
                         DESKEW 0 to 31 and the 24 lane permutations, each over two frames
cover_sat                taps of one class at a time written to alternate limits with MU_TRAIN
                         and MU_TRACK 0 (echo and window in the echo-only state, NEXT in
                         crosstalk, FFE and then DFE in the equalizer state, FEXT in data), the
                         class's STATUS.SAT bit after 600 cycles, then the taps cleared
cover_sat_no_margin      cover_sat with the echo onset at L_AFE (+AFE_EXTRA=0, no margin),
                         because with the default margin the DFE class does not set
                         STATUS.SAT
cover_tim                master with the loop enabled and frozen and the walk stopped: 8
                         TIM_STEP ups and 8 downs in the echo-only state, where P must stay
                         at 0, then in the equalizer state 140 ups, 280 downs and 140 ups,
                         each taken before the next, with P at 140, -140 and 0 after the
                         three ramps and TIM_SPLIT read after every step, which must show
                         all 128 fractions and the origins -1, 0 and 1
cover_clip               a short burst on every pair in the echo-only state, a single rail
                         conversion met by a STATUS clear ending 0 to 11 cycles later, and a
                         burst of 66,000 conversions on one pair with STATUS clears on the way,
                         CLIP_COUNT at 65,535 at its end
t5_far_in_span           100 m at the default levels, partner lanes swapped as 0, 2, 1, 3, and
                         the partner's start chosen so that, were both ends on one polynomial,
                         the far-end cursor of pairs 0 and 3 would equal the echo regressor of
                         lag 8 and that of pairs 1 and 2 the NEXT regressor of lag 8 from pairs
                         2 and 1 (start FAR_PRE - L_AFE - 8 + 2,048 modulo the period). The
                         monitor must find the lanes and apply them, the four aliased taps must
                         stay at least 40 dB below the far cursor away from the channel after
                         the DFE-export state, and data mode must run with zero symbol errors
t5_master_in_span        the same with the block as the master (+MASTER=1, seed 47), so that the
                         local end sends PRBS_M and the monitor detects the partner's PRBS_S
tim_step_frame_100m      master at 100 m, loop enabled and frozen, walk at the reset dwells (1
                         and 16 frames per sixteenth of a code), run with +ERRORS_TO_END: in
                         data mode a TIM_STEP up and one down written from each of the 8 frame
                         phases at phase count 0, the steps to 63 with the partner's delay held,
                         63 to 64, then 64 to 65 and back from each of the 8 frame phases, every
                         phase reached checked, all 16 writes made, P read back, zero symbol
                         errors
tim_step_frame_20m       the same at 20 m
tim_drift                master at 30 m, loop enabled and frozen, walk at the derived dwells,
                         PI_CODE 126 from the silent state and the partner's delay held: in data
                         mode 2 TIM_STEP ups and 2 downs, one per 16,384 frames (16 times
                         TIM_WALK.DATA, which is 6.1e-5 codes per frame or 0.030 ppm, the fastest
                         data-mode drift that the specification gives), the ramp up crossing the
                         code wrap on its second step and the ramp down on its first, each
                         crossing one drift interval after the step before it, 16 P - P_ref read
                         through TIM_PHASE and TIM_REF within one sixteenth before every step,
                         TIM_CODE.WRAP one up after the ramp up and back after the ramp down,
                         the elastic buffer moving, the residual over the last 2,000 cycles of
                         every step, zero symbol errors
tim_half_ui_held         tim_half_ui with the loop frozen (+TIM_HOLD=1) and the master's FFE
                         training shift, so the phase count stays at zero and the FFE alone
                         takes up the half-UI far-end phase. The echo, NEXT and reflection
                         residual of each model is measured per pair over the first 2,000
                         cycles of the equalizer state, then over every later 2,000 cycles of
                         that state and of 10,000 data-mode cycles, and it must never fall
                         more than 1 dB below its first value (+RESIDUAL_ONLY=1). The symbol
                         errors, the data-mode slicer SNR of both models and the decisions
                         against the sent symbols one and two symbols either side of the
                         meter's alignment are logged
tim_half_ui_held_errors
                         the same run with the checks of tim_half_ui instead: the reference
                         within 8 codes of the phase count, the residual within 0.5 dB of the
                         real-valued model and zero symbol errors
tim_half_tenth           tim_half with the far-end phase a tenth of a UI from the training
                         phase (+FAR_OFFSET=0.1)
tim_half_tenth_5g        tim_half_tenth at 5G
tim_slave_100m_fast      tim_slave_fast at 100 m
tim_slave_100m           tim_slave at 100 m with the partner at 0 ppm
tim_slave_100m_slow      tim_slave at 100 m with the partner 100 ppm slow
tim_slave_1m             tim_slave at 1 m, 100 ppm fast
tim_slave_60m            tim_slave at 60 m, 100 ppm slow
retrain_loop_default     retrain_loop at the default hybrid and NEXT levels
retrain_ref_far          retrain_loop at the default levels with 40 to 56 TIM_STEP ups taken at
                         the start of the equalizer state (+REF_TRAIN=1), so the walk
                         follows them at its training dwell of one frame per sixteenth of a code,
                         and with the data dwell of the other timing tests (+REF_WALK=1024): P_ref
                         at least 32 codes before the save, the symbol errors before the retrain
                         logged, and zero symbol errors after the restore. TIM_REF is
                         read from the SAVE_GO write to the end of the save and through the
                         restore, and every read while STORE_CMD or STORE_STATUS still shows the
                         save pending or running must agree, as must every read in frame 0 of
                         the restore. Every read after the header and before RESTORE_BUSY clears
                         must equal the saved value. After the dwell of state 6, P is as saved
                         and TIM_REF lies between the saved value and the training walk's reach
                         over the dwell
window_move_gain         window_move with the reflection 30 dB below the reference, the
                         strongest of the channel class, and GAIN_INIT 4,096 held by
                         AGC_DWELL 0 (twice the reset gain), every GAINp at least 4,096 in data
                         mode; placer dwell 64 frames at shift 5, keep level 4,096, shadow dwell
                         64 frames
window_move_origin       window_move with the reflection 30 dB below the reference on a master
                         whose loop is frozen with the walk stopped, 128 TIM_STEP ups before the
                         reflection arrives (origin 1, fraction 0, the errors of the ramp logged
                         and not counted), TIM_SPLIT.ORIGIN non-zero, placer settings as
                         window_move_gain
window_lag_top           50 m, a reflection 33 dB below the reference with its peak at lag 1,002
                         on every pair and one engine per pair placed at start lag 1,000 in the
                         silent state, each of its 24 taps written 400 LSB off the channel with
                         alternating sign; at the end of crosstalk training every tap within
                         200 LSB of the channel and each engine within 10 dB of the reflection,
                         then data mode with zero symbol errors
ref_lock                 100 m with skews of 7, 0, 13 and 3 symbols and the partner lanes
                         swapped (2, 0, 3, 1), REF_CTRL.ENABLE at the reset window and levels:
                         REF_LOCK 0 in the first two frames of the equalizer state, every pair
                         locked within 24 windows of the entry and held for 16 windows, no
                         REF_LOSS, the lock cleared at the DFE-export entry and taken again. A
                         pair locks only at a window end with fewer than LOCK_LEVEL mismatches
                         and a run of 15 matched symbols, and the STATE reads of every poll are
                         compared with the model, so a lock taken on the count alone fails the
                         run at its window end
ref_jump                 50 m, lock in the equalizer state, then the partner's sequence index
                         jumps by 5,000 symbols: every pair unlocked within 4 windows with its
                         REF_LOSS bit set, locked again within 4 windows of the loss, REF_LOSS
                         held until its W1C
ref_wrong_poly           30 m, the block the master (PRBS_S expected) and the partner on PRBS_M:
                         REF_LOCK 0 in every read of the equalizer and DFE-export states and no
                         REF_LOSS, while every MSEp ends the equalizer state at or below 16,384
ref_retrain              20 m at 10G with the reference on: lock in the equalizer state, cleared
                         and taken again in DFE-export, cleared in data mode, a save of bank 0,
                         state 6 by CMD with a dwell of 128 frames, REF_LOCK 0 at its entry and
                         every pair locked within 24 windows and held to the end of the dwell,
                         cleared again in data mode, zero symbol errors before and after
ref_soft_reset           30 m, lock, a partner jump so REF_LOSS is set, relock, then CTRL.SOFT_RST:
                         REF_LOCK and REF_LOSS read 0 in the reset, a STATE read in the first
                         cycle after the release shows FLUSH and no lock, the six reference,
                         readiness and gate registers keep their written values, each written
                         away from its reset value (LOSS_LEVEL 96, FRAMES 48, GATE_CTRL 3,
                         GATE_MSE 24,576), and the link locks again from cleared counts and a
                         cleared run after the retraining
ref_clip                 30 m, lock, a rail burst of 12 conversions on one pair inside a window:
                         every pair stays locked for 16 windows, STATUS.CLIP of the pair set and
                         no REF_LOSS, then data mode with zero symbol errors, REF_LOCK 0 and no
                         REF_LOSS after the link-up
ref_lock_max_rate        30 m with the background noise at 41 codes rms at 100 m (+NOISE), so
                         that an unlocked window of 256 symbols at the reset REF_CTRL counts
                         about LOCK_LEVEL - 1 = 7 mismatches, and the equalizer dwell off.
                         After 256 frames of the equalizer state with LOCK_LEVEL 0, the mean
                         count of 64 unlocked windows per pair must lie from 6 to below 8.
                         Then with LOCK_LEVEL 8, in each of 16 rounds every pair locks and
                         holds through its next window end, and REF_CTRL.ENABLE is cleared
                         and set again. A tracker applies the lock rule to the model's
                         training flag, state, clip flag and mismatch of every tentative
                         symbol and must agree with the model's COUNT, WPOS, RUN and LOCK in
                         every cycle. Every lock of the model must come at a window end with
                         RUN 15, no lock may be lost at the next window end, every STATE and
                         STATUS read must agree with the model and the tracker, and at least
                         one window end below LOCK_LEVEL must be refused by the run. The noise
                         was taken from runs of seed 131 at 40, 41, 42, 45 and 55 codes,
                         whose unlocked windows counted 6.1, 7.2, 8.2, 12.3 and 30.0
                         mismatches on average over 32 windows per pair. The run measures
                         7.27 (6.00 to 8.56 per pair) and takes 64 locks, with 10 window ends
                         refused by the run alone, in about 19 s of CPU time
ref_lock_after_clip      30 m, every pair locked in the equalizer state, then eight trials,
                         each restarting the reference by REF_CTRL.ENABLE and starting a rail
                         burst of 2 conversions on one pair (0 to 3 in turn) so that its clip
                         window of 64 cycles ends k = 1 to 8 counted cycles before the window
                         end. At that window end the pair must be unlocked with fewer than
                         LOCK_LEVEL mismatches and a run of 15 had the clip window only held
                         it, so a lock there would rest on decisions of the clip window. The
                         tracker of ref_lock_max_rate, whose RUN clears in the clip window,
                         expects no lock there for k up to 7 and a lock for k = 8. The
                         model's COUNT, WPOS, RUN and LOCK must agree with it in every cycle,
                         and every STATE read with it and the model. Every pair must
                         be locked one window later, and no REF_LOSS is set. The run takes
                         about 9 s of CPU time
ready_late               100 m, READY_CTRL.ENABLE with FRAMES 16, an equalizer dwell of 160 frames
                         and a READY_MSE level reached only after the dwell: READY reads 0 at
                         the end of the dwell and the state ends at the first frame boundary
                         after READY first reads 1, then data mode with zero symbol errors
ready_never              30 m, READY_MSE 0 with an equalizer dwell of 160 frames, READY_LIMIT
                         256 and FRAMES 80, longer than the first MSE block of the state:
                         READY_TIMEOUT set at the boundary of the limit, the sequencer in the
                         equalizer state with READY 0 for 96 frames more, then READY_MSE at its
                         largest value moves it FRAMES + 1 boundaries after the write
ready_export             30 m, READY_MSE 4,096: READY set in DFE-export, then an offset of 4,096
                         on DFE tap 1 of one pair (the DFE is frozen there) clears it within three
                         MSE blocks, READY reads 0 for 160 frames and in every read until the
                         scheduled data transition, which is taken at its boundary
gate_step                30 m, GATE_CTRL.SHIFT 4 in the equalizer state, echo taps of every pair
                         read through COEF_DATA over three spans of 4,000 cycles with GATE_MSE at
                         0 (every pair gated), at its largest value and at 0 again: the
                         movement at the full step at least 3 times the gated one on every pair
ref_start_*              cold start with REF_CTRL.ENABLE and READY_CTRL.ENABLE (READY_LIMIT of
                         5,000 frames) at a fixed partner start (+PRBS_START), as slave and as
                         master (+MASTER=1), lock within 24 windows, data mode with zero symbol
                         errors in 16,000 cycles, and no READY_TIMEOUT or REF_LOSS; two rows
                         at 100 m here and the sweep of dv/tb/sweep.txt outside CI
=======================  ========================================================================

Every walk dwell of the timing tests is given in frames per sixteenth of a
code. tim_wrap, tim_half, tim_half_ui and tim_drift use the derived dwells,
which are the training dwell of 1 frame (16 frames per code, the rate these
tests had before) and the data dwell of 1,024 frames that the specification
derives for the tracking shift of 5. Their earlier data dwell of 8 frames per
code is faster than the walk can run. tim_step_margin, tim_walk_no_margin,
tim_step_5g and tim_step_frame keep the rates that they had in frames per
code (16 and 256, and 16 and 128), so they now write 1 and 16, and 1 and 8.
tim_reset_master walks at 1 and 4 frames (16 and 64 frames per code),
because its reference must move within a ramp of about 100 frames and its
walk counter must be caught between two moves, which a dwell of 1 never
allows.

The save and retrain tests take the transfer length T = G + 1 frames from
the lane count of the build (G = 14, so T = 15 at the reduced size) and
compare every register, output and coefficient read with the model. The
retrain test trains its own link. On the master the testbench AFE samples
at the PI code, so the restore of the saved code also returns the sampling
phase at which the saved coefficients were trained.

The window tests start from a cold start of the block. None of them loads a
state trained by the model through the coefficient access channel. The tests
window_meet and window_reset enter the equalizer state by CMD without
training, because only the timing of the moves matters there.

Target Measurements
===================

The target runs use the full-size build. CI runs dv/tb/targets.txt (``make
targets``), which measures every target once, and dv/tb/targets_long.txt
(``make targets_long``) repeats the convergence run at the other cable
lengths and the cold start with the placer's windows outside CI. Each prints
one line ``FIGURE <name> <value> <unit> target <target>`` and fails when the
target is missed. The runs are listed below.

======================  ===================================================================  ================
Run                     Method                                                               Target
======================  ===================================================================  ================
latency                 data state by CMD with FREEZE set, ADC words forced to zero, one     at most 20
                        word of pair 0 raised by 64 codes, cycles from its presentation      cycles
                        to the first soft symbol of 16 or more, with DESKEW 0 and 16
accuracy                100 m at 10G, cold start, SNR of the slicer error over the second    within 0.5 dB
                        half of 40,000 data cycles against the real-valued model run in      of the real
                        lockstep on the same words, the real model below 27 dB and a         model
                        symbol error rate above 1e-3 failing the run
convergence             100 m at 10G, cold start, steady state from the last quarter of the  under 400,000
                        data windows of the port soft symbols, symbols from the first        symbols per pair
                        enabled cycle until the SNR over 16,384 symbols stays within 1 dB
                        of it
window_cold_start_full  the window_cold_start test at full size with 30,000 data cycles,     under 400,000
                        the reflections placed by the sweep pass in the echo-only state      symbols per pair
======================  ===================================================================  ================

dv/tb/targets.txt also runs the slave's fast retrain at full size, where the
restore lasts 32 frames and a partner 100 ppm fast moves 6.6 codes meanwhile
(15 frames at the reduced size). These rows give no target figure. Each fails
on a symbol error after the guard of 512 symbols or on a TIM_INTEG outside
-13,422 +- 1,406, and they are listed below.

===================================  ===========================================================  ======
Row                                  Method                                                       Seed
===================================  ===========================================================  ======
retrain_slave_full_48                slave at 100 ppm with the reset loop gains on the            147
                                     raised-cosine far end, cold start to data, a save, 100
                                     frames of data, state 6 at DWELL 48 with the partner on
                                     its PRBS, then 4,000 data cycles
retrain_slave_full_dwell_reset       the same at the reset DWELL of 64 frames                     154
retrain_slave_full_10g_5g            slave at 100 ppm on the 20 m channel with pair skews of 0    157
                                     to 6 symbols, a 5G link saved into bank 1, 10G data on the
                                     same coefficients, DESKEW and LANE_MAP written wrong, then
                                     state 6 into 5G at DWELL 48 and 12,000 data cycles, with
                                     DESKEW, LANE_MAP and PI_CODE read back
retrain_slave_full_soft_48           retrain_slave_full_48 with CTRL.SOFT_RST set for 4 clock     172
                                     cycles after the 100 frames of data (+SOFT_RESET=1) and
                                     the partner on its PRBS from there. State 6 is commanded
                                     after the flush and must be entered at its first frame
                                     boundary, and TIM_INTEG is also checked after the restore
retrain_slave_full_soft_dwell_reset  retrain_slave_full_soft_48 at the reset DWELL of 64 frames   173
===================================  ===========================================================  ======

The soft reset clears the integrator, and the code stands through the flush
while the partner drifts on, so the soft-reset rows fail when the coast
through the restore does not run on the saved integrator. Each prints the
phase of its sampling instant against the partner's phase before the soft
reset, in codes, after the restore and at the end, and its symbol errors in
a ``FIGURE retrain_slave_soft`` line, which also gives the phase at the end
of state 6. dv/tb/tests.txt runs both soft-reset rows at the reduced size as
retrain_slave_soft_48 and retrain_slave_soft_dwell_reset.

A wait in the silent state between the flush and the state-6 command adds
0.205 codes per frame at 100 ppm to the phase that state 6 must pull in,
because the code stands there. +CMD_GAP_FRAMES=N makes the soft-reset test
wait N frames after the flush with the partner on its PRBS, and state 6 must
then be entered at the frame boundary after the command. The reduced build
gave the results below at DWELL 48 and at the reset DWELL, each over 100 ppm
and -100 ppm and the seeds 170, 171, 174 and 175. Seeds 177 and 178 were
added at DWELL 48 for waits of 6 to 8 frames, and seeds 177 to 180 at the
reset DWELL for 6 frames. From 24 frames one seed was run per DWELL. The
phase is the one after the restore at 100 ppm, and a failed run is one with a
symbol error in the 30,004 or 30,008 data symbols after state 6.

====  ==============  =================  ====================  =================
Wait  Phase (codes)   Runs passed,       Runs passed,          Largest error
                      DWELL 48           reset DWELL           count
====  ==============  =================  ====================  =================
0     4.4             8 of 8             8 of 8                0
4     5.2             8 of 8             8 of 8                0
6     5.6             12 of 12           16 of 16              0
7     5.8             11 of 12           6 of 8                1
8     6.0             11 of 12           4 of 8                2
12    6.8             1 of 8             1 of 8                5
16    7.6             1 of 8             0 of 8                49
24    9.3             0 of 2             0 of 2                12,970
32    10.9            0 of 2             0 of 2                17,545
====  ==============  =================  ====================  =================

At the full size, with seeds 172 and 174 at DWELL 48 and 173 and 174 at the
reset DWELL, a wait of 4 frames passed in all 4 runs at each DWELL and 6
frames passed in 3 of 4 runs at DWELL 48 (1 symbol error at seed 172 and 100
ppm) and 4 of 4 at the reset DWELL, where 7 frames also passed in 4 of 4.
Up to 16 frames the phase at the end of state 6 stays within 3 codes and the
errors are few. At 24 frames the phase runs off in the data state in one run
of four, and from 32 frames in every run.

+LOSE_LOCK_FRAMES=K makes the retrain test, without a soft reset, set
TIM_CTRL.INVERT for K frames after the gap of data, so the loop runs away
from the partner and winds its integrator up, and then clear it and command
state 6. The test prints the phase and TIM_INTEG at the end of those frames
in a ``FIGURE retrain_slave_lost_lock`` line and checks TIM_INTEG after the
restore. The inverted loop loses phase faster than its integrator winds up.
After 160 frames the phase is 3 to 5 codes off and TIM_INTEG 730 to 1,070
from the saved value (5 to 8 %), and after 256 frames 9 to 10 codes and 14 %.
From 192 frames on, the data after state 6 carries symbol errors. At 160
frames a restore that kept the tracked integrator would recover as well, so
the lost-lock row checks the recovery from a lost lock but not the integrator
load of the restore.

The rows below run at the reduced size in dv/tb/tests.txt. The limit row
fails and is listed in dv/tb/known_failures.txt, because its wait lies
beyond the one that the specification claims for the block.

==================================  ===========================================================  ======
Row                                 Method                                                       Seed
==================================  ===========================================================  ======
retrain_slave_soft_gap_48           retrain_slave_soft_48 with a wait of 6 frames between the    170
                                    flush and the state-6 command (+CMD_GAP_FRAMES=6)
retrain_slave_soft_gap_dwell_reset  retrain_slave_soft_dwell_reset with a wait of 6 frames       171
retrain_slave_soft_gap_limit        retrain_slave_soft_dwell_reset with a wait of 7 frames,      175
                                    the shortest that failed
retrain_slave_lost_lock             retrain_slave at DWELL 48 with TIM_CTRL.INVERT set for 160   176
                                    frames after the gap of data (+LOSE_LOCK_FRAMES=160) and
                                    cleared as state 6 is commanded
==================================  ===========================================================  ======

dv/tb/targets.txt also runs the master cold start of the agc_master rows at
full size with the partner 3/8, 1/2 and 0.501 UI away
(agc_master_full_3eighth, agc_master_full_half and agc_master_full_0501,
seeds 163, 165 and 223). They make the checks of the reduced rows and give
no target figure.

A convergence run takes its figure over the whole data interval of its row.
A rule that stopped the run once the figure looked decided was tried on the
reduced build and gave an earlier figure than the whole interval (127,430
against 217,542 symbols at 1 m), because an SNR that still rises slowly
raises the steady state of the longer run, so the runs keep their fixed
interval.

Every target run with a data check prints the bound of each pair and of the
link in its log (``SER bound``). The accuracy run keeps its fixed interval,
because the first 20,000 data cycles let the tracking settle after the
partner switches to THP and the second 20,000 are the measurement itself, of
about ten windows. window_cold_start_full also keeps its interval, because
its steady state is the last quarter of all windows of the run, which at
30,000 data cycles still reaches back into the equalizer state, and 16 data
windows of the convergence rule would need 32,768 cycles.

Measurements Outside the Test Runs
----------------------------------

The measurement and unit check below use the testbench classes or the unit
models and are run by their own make targets.

===================  =======================================================  ============
Check                Method                                                    Make target
===================  =======================================================  ============
Graded widths        largest coefficient per 16-tap block over 480 channels    ``widths``
                     of the channel class, 6 dB headroom per block
Dither statistics    mean of the rounded increments within 5 sigma            ``unit_lms``
                     sqrt(f (1 - f) / N) of the exact increment, correlation
                     of successive dither values of one tap and of
                     neighbouring fields within 5 / sqrt(N)
Leak schedule        zero error on taps of at least 4,096 LSB for LEAK 0,      ``unit_lms``
                     5, 12, 13, 16, 20 and 31, a leak on exactly visits 0,
                     2^n, 2 2^n and so on of every tap, and the decay over
                     N visits within K/8 + 5 sqrt(K)/2 LSB of the sum of
                     C 2^-max(L, 12) for K = N 2^-n leaks
FEXT model cases     hand-computed FEXT terms with deskew and the clip         ``unit_model``
                     zero rule, first LMS updates with their dither fields
                     and regressor ages, the zero writes outside the data
                     state, class-5 access slots and FEXT_CTRL
Monitor model cases  the log2 table against its formula, LG and MARGIN by      ``unit_model``
                     hand, MSEp and MARGINp load clocks and the MON_REF they
                     take, the shift masks of r = -3 to 3 against both
                     polynomials, and detection on synthetic PAM2 lanes
                     (skew and swap applied over a DESKEW write, spread of
                     24, inverted pair, lane step 5,000, two pairs on one
                     lane, no AUTO, PRBS_S found and PRBS_M not found as
                     master, PRBS_S not found as slave, restart, abandon)
===================  =======================================================  ============

Quantizer Probes
----------------

The accuracy loss is attributed by substitution in the fixed-point model
alone. Each plusarg below replaces one quantizer of the model by its exact
value in double precision, and the accuracy run is repeated with it on the
full-size build. The model is then no longer bit-exact, so the scoreboard
counts mismatches instead of stopping, register reads return the model's
values (the DFE taps sent to the partner among them), the AFE samples at the
model's PI code, and the figure is the model's SNR against the real-valued
model. The block itself is not changed by any probe.

=========================  ===================================================================
Plusarg                    Substitution in the fixed-point model
=========================  ===================================================================
+PROBE_EXACT_ERROR         LMS error v / 2^k instead of errq_code(v, k), no 8-bit saturation,
                           for every class including the window shadow error
+PROBE_EXACT_REGRESSOR     regressor x / 2^(k-1) instead of the 4-bit code of regq_code(x, k),
                           and L / 2 for the FEXT decisions
+PROBE_EXACT_UPDATE        each coefficient keeps the fraction of its updates, so the stored
                           value is the floor of the exact sum and no dither is added
+PROBE_EXACT_REPLICA       exact tap products c x, the replica sum rounded once to the
                           replica LSB
=========================  ===================================================================

+PROBE_BASELINE runs the same way with no substitution, which gives the
reference figure of the probes. The update is computed in double precision
whenever the error, regressor or update probe is set, so a step shift above
12 is not floored as in Section 7.2 of the specification.

The probes below ran as the accuracy line of dv/tb/targets.txt (seed 1,
100 m, 40,000 data cycles) with the plusarg added, on the build of
``make tb_full`` with the step applied to the error and, in place of the
specified Booth-row product, a tap product rounded once per tap that was
tried and not kept, and with the partner start fixed at 0. The loss is the
real-valued model's SNR
less the fixed-point model's, per pair. The baseline run was not made, and
the real-valued model's own SNR moved by up to 0.19 dB between these runs
(pair 0: 37.41 to 37.60 dB), which is the resolution of the table.

=======================  ======  ======  ======  ======
Substitution             Pair 0  Pair 1  Pair 2  Pair 3
=======================  ======  ======  ======  ======
Exact error              0.27    0.24    0.49    0.34
Exact regressor          0.29    0.05    0.41    0.38
Exact update             0.27    -0.12   0.54    0.06
Exact replica            0.50    -0.02   0.60    0.36
All four                 -0.04   -0.04   0.29    0.05
=======================  ======  ======  ======  ======

The same runs were repeated at the reduced size on the build of ``make tb``,
where both models reach about 39 dB. The baseline matched the block in every check of its run, so it is
the block's own figure at that size.

=======================  ======  ======  ======  ======
Substitution             Pair 0  Pair 1  Pair 2  Pair 3
=======================  ======  ======  ======  ======
None (baseline)          0.05    0.04    0.02    0.19
Exact error              -0.05   0.06    -0.03   -0.04
Exact regressor          -0.09   0.03    0.13    0.09
Exact update             -0.06   -0.16   -0.16   -0.06
Exact replica            -0.03   -0.04   0.01    -0.00
=======================  ======  ======  ======  ======

Coverage
========

The coverage build is the reduced-size testbench of Section 5 built again
with Verilator line and user coverage, with the cover points of Section 8
bound into it. Every test of dv/tb/tests.txt writes its own coverage data,
the data of rtl/ is merged into one lcov file, and lines and branches are
counted by lcov with branch coverage on. The target is 90% of the lines and
90% of the branches, and every bin of every cover point. ``make coverage``
fails when a figure or a cover point is missed, unless dv/tb/known_failures.txt
holds a line for it (``coverage_lines``, ``coverage_branches`` or
``cover_C<n>``).

Note that a test that ends with ``$fatal`` writes no coverage data, because
the simulator exits before the data is written. The known failures therefore
add nothing to the figures, so the coverage run skips them and lists them as
tests without data. A test that passes and leaves no data fails the target.

The LMS clamp bins of C9 are counted by a small module bound into every
LMS lane, which adds each clamp to one of two counters that the cover module
samples. A covergroup inside the bound module counted in one lane only,
because every instance registers its bins under the same name.

Figures
-------

The figures below were taken by ``make coverage`` on the RTL and the
testbench of this tree. The 40 tests of dv/tb/tests.txt that are not known
failures passed on the instrumented build and each wrote its data. The 20
known failures were not run and add nothing to the figures, among them
cold_start_long, the FEXT training tests, tim_step, tim_wrap and the random
seeds. The build took 218 s and the tests 90 minutes, three at a time on a
shared and heavily loaded machine, of which tim_step_walk and
tim_step_margin took 64 minutes each. The merge step of that run stopped
because lcov was not installed, so the figures were taken by
scripts/coverage.py with ``--merge-only`` over the data of the same run once
lcov was installed. Four files stay below 90% of their branches: apd_pkg
(63.6%), apd_lms_scale (67.9%), apd_regs_timing (83.3%) and apd_cadence
(87.5%).

=====================  =========================  ===========  ================
Measure                Value                      Target       Make target
=====================  =========================  ===========  ================
Lines of rtl/          99.7% (3,077 of 3,085)     90%          ``coverage``
Branches of rtl/       96.6% (2,000 of 2,070)     90%          ``coverage``
Cover points reached   18 of 18                   18 of 18     ``coverage``
=====================  =========================  ===========  ================

Exclusions
----------

Code is excluded only where no build can reach it at run time. Whole files
are removed from the lcov file, and spans inside a file are removed by
scripts/coverage.py, which finds each span by its first line and prints it
with its reason. The exclusions are listed below.

=================================  ==========================================================
Code                               Reason
=================================  ==========================================================
rtl/mem/fakeram7_64x256.sv         behavioural model of the SRAM macro, replaced by the macro
                                   in synthesis, removed from the lcov file
rtl/mem/fakeram7_256x256.sv        as above
sign_bias in apd_ffir              constant function, evaluated at elaboration only
row_bias in apd_fext_path          as above
poly_mulmod, poly_power and        as above
ref_mask in apd_mon_detect
store_lanes, store_groups,         as above
echo_coef_w, next_coef_w,
canc_coef_w and canc_psum_w in
apd_pkg
sum_w in apd_ffe                   as above
property declarations              concurrent assertions, which check the design and hold no
                                   logic of it
=================================  ==========================================================

No code inside the RTL carries a coverage pragma.

Cover Points
============

Each cover point is one covergroup of the coverage build, and a point is
reached when every one of its bins is hit in at least one test. The bins are
listed below with the tests that reach them.

======  ===============================================================  ==========================================  =======================
Point   Event                                                            Bins                                        Reached by
======  ===============================================================  ==========================================  =======================
C1      each training state entered by dwell expiry, CMD and schedule    entry by CMD and by schedule into states    cover_seq
                                                                         0 to 6, by dwell expiry into states 1 to 5
                                                                         (19)
C2      command, schedule and dwell expiry due at one frame boundary     one boundary with CMD.GO, a due schedule    cover_seq
                                                                         and an expired dwell (1)
C3      state 7 sets CMD_ERR, state 6 on an empty bank sets EMPTY_ERR    CMD_ERR, EMPTY_ERR (2)                      apb_regs, save_empty
C4      hard reset in each training state                                state 0 to 6 in the first cycle of a hard   cover_seq
                                                                         reset (7)
C5      soft reset in each training state                                state 0 to 6 in the first cycle with        cover_seq
                                                                         SOFT_RST set (7)
C6      APB access in the first cycle after each reset                   setup phase in the first cycle after a      reset_hard, reset_soft
                                                                         hard and after a soft reset (2)
C7      COEF_DATA refused in reset, flush, soft reset and out of range   PSLVERR with the datapath in reset, in the  reset_soft, coef_access
                                                                         flush, with SOFT_RST set, and running (4),
                                                                         taken in the setup cycle
C8      COEF_DATA read and write of every class 0 to 3                   served read and write of classes 0 to 3     coef_access, coef_sat
                                                                         (8)
C9      coefficient at the upper and lower limit, by write and by LMS    write saturated to the upper and lower      coef_sat, cover_sat
                                                                         limit of the tap, LMS update clamped up
                                                                         and down in any lane (4)
C10     STATUS.SAT set for each class                                    a cycle in which only class 0, 1, 2, 3, 4   cover_sat
                                                                         or 5 saturates (6)
C11     clip on each pair, window expiry, counter saturation             clip on pairs 0 to 3, a clip window         cover_clip
                                                                         closing, a clip on a pair whose counter
                                                                         is at 65,535 (6)
C12     STATUS W1C in the cycle hardware sets the bit                    a STATUS clear of a bit set in the same     cover_clip
                                                                         cycle (1)
C13     schedule taken at the boundary after SYMBOL_COUNT reaches it,    schedule taken, SCHED_CTRL write in that    cover_seq
        and SCHED_CTRL written in the cycle it is taken                  cycle (2)
C14     each MODE value, mode change outside the silent state            10G, 5G and 2.5G active, CTRL.MODE          cadence, cover_seq
                                                                         written with a new value outside the
                                                                         silent state (4)
C15     each DESKEW value 0 to 16 and above 16                           value 0 to 16 and above 16 on any pair at   cover_seq
                                                                         a frame boundary (18)
C16     each LANE_MAP permutation                                        every permutation held at a frame           cover_seq
                                                                         boundary (24)
C17     PSTRB of every byte pattern on read-write registers              PSTRB 0 to 15 on a completed write of a     apb_regs
                                                                         read-write register (16)
C18     data-mode fold of symbols beyond +-16 units                      fold from above +16 and from below -16      cold_start_short
                                                                         units (2)
======  ===============================================================  ==========================================  =======================

Second Review Cases
===================

The cases of the second design review are taken by the tests below. The
timing rules are in the functional specification, Timing Recovery.

======  ======================================================================================
Case    Test
======  ======================================================================================
S1      tim_half_ui, and tim_half near the training phase
S2      tim_step, tim_walk_no_margin, tim_step_margin
S4      retrain_10g_5g, retrain_loop
S5      s5_lane_delay, with a lane delay of 16 symbols at the reduced size in place of the old
        64, because the reduced echo span of 32 taps then holds every echo tap 16 + k that
        meets NEXT tap k; the normal training pattern of Section 2.3 keeps every lane 2,048
        symbols apart
S6      tim_slave_fast, tim_slave_slow (the AFE checks its elastic buffer on the slave as
        well)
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
Window access pending    a class-4 access is pending at a frame boundary from the cycle in which
                         its access phase begins until the cycle before PREADY, so the boundary
                         at the end of the served cycle E + 2 still waits
Refused window command   a copy into an active engine or a bad OP or engine index sets CMD_ERR
                         and clears GO, and is no change, so a swap or placer placement can
                         still be taken at that boundary
Copy and clear writes    written in the 8 cycles after the boundary whatever the state, FREEZE
                         or clip window, since they are not LMS updates
Shadow updates           the shadow adapts only while a move is in flight and it has settled,
                         including the boundaries a swap waits; with no move it holds
Shadow dwell             counted in frame boundaries whose last cycle the settled shadow
                         adapted in; the swap is due at the boundary that completes the dwell
Move in flight           from the boundary that places the shadow to the swap or the cancel;
                         a cancel also drops a placer move chosen but not yet placed
Cancelled shadow         keeps its lag and runs out its settle count, with no updates
Placer error validity    the canceller error valid and the pair's clip window closed; FREEZE
                         does not stop the accumulation
M_w at a pass end        the sum over the reads of the canceller LMS frame that ends with the
                         pass
Coverage                 taken when the two bins of a dwell close; an active engine or the
                         shadow of a move in flight covers a bin its taps meet
HOLD                     every engine's pass count rises at each pass end before the choice;
                         an engine placed directly, both engines of a move when it starts and
                         both at the swap restart it; an engine is a candidate at a count of
                         HOLD or more, and the reset count is 15
Overlap at a pass end    the kept bins are taken in the order of the list, and a bin that a
                         position chosen earlier in the same pass meets is skipped without
                         using a victim, so the placer never chooses an overlapping position
VICTIM field             keeps the victim of the last move after the swap or cancel
Soft reset and windows   lags, roles, settle counts, coefficients, moves, pending placements,
                         WIN_STATUS and the placer state return to reset; LOCK, WIN_CMD and
                         the placer registers are kept
FEXT line zero rule      the slicer mode and the clip window held in the cycle in which the
                         tentative slicer decides, which loads the decision into the line
FEXT taps in a product   the taps held in the product cycle, with the deskew values
FEXT zero writes         outside the data state every FEXT lane writes zero in each of its read
                         slots whatever FREEZE, the clip window or the error validity, since
                         they are not LMS updates; a COEF_DATA write replaces one
FEXT dwell               counted in sequencer frames from the entry to the data state, as
                         AGC_DWELL is, so a new entry restarts it
FEXT error validity      the slicer-on flag of the symbol in the final register
MSE block restart        an enabled cycle whose MSE_W field differs from that of the previous
                         enabled cycle, compared before the limits to 4 and 20
Monitor clock loads      MSEp, MARGINp and the detection results count clock cycles from the
                         enabled cycle that holds the last symbol or dwell cycle; AUTO and
                         MON_REF are those held in the clock named by the specification
Detection start          BUSY is set and DONE, SKEW_ERR, LANE_ERR and APPLIED clear at the end
                         of the first dwell cycle, so a read in that cycle sees the old status
Equalizer entry          a command or schedule that names the equalizer state while in it is
                         an entry, so the monitor counts DET_START frames again
Restart state            the training state held in the cycle in which the MON_CTRL write
                         completes
o_pi_code                compared with the model's code C in every cycle outside a hard reset
PI_CODE write on a step  the code, wrap count and phase count of the dropped step are taken
                         back; a PHASE_SAT set by it stays set, and A, I and the walk update
TIM_STATUS W1C           a bit set in the enabled cycle of the clock whose write clears it
                         stays set
AFE phase delay          not given by the specifications; a code reaches the ADC words of the
                         third strobed cycle after it first shows on o_pi_code
Real-valued timing       the real-valued model keeps the timing registers in a bit-exact copy,
                         sums real detector terms and takes TIM_STEP requests the same way;
                         in tim_half and tim_half_ui it runs on its own reference link, as in
                         the accuracy run, and takes the phase steps of the block, because the
                         AFE samples at the block's code; its interpolator rows are the
                         windowed-sinc values of the specification in double precision
Echo residual bound      0.5 dB, the accuracy target, which is the only figure that bounds the
                         block against the real-valued model
=======================  ==========================================================================

Formal Proofs
=============

The formal proofs run SymbiYosys on the coefficient access channel, the save
store, the register file, the final slicer's fold, the training reference
lock, the sequencer's state-6 entry and readiness rule, the window pair and
the timing unit at reduced sizes. Each proof has a harness in
dv/formal that instantiates the modules, constrains their inputs to what the
rest of the block can present, and states the properties as immediate
assertions. The formal flow takes no concurrent assertion, so the modules are
read with their own assertions ignored. Each property is also written as a
concurrent assertion at the end of its module, where Verilator checks it in
the unit and top-level tests.

The harnesses leave the symbol enable free, so every cadence and mode change
is covered, and they derive the frame phase, the datapath reset and the run
flag from it as the cadence unit does. Lane coefficients, SRAM read data and
status inputs are free in every cycle. The SRAM wrapper is replaced by one
without contents. The register file sees an APB4 master that holds an access
until PREADY, and its COEF_DATA requests go to the access channel. The save
store harness writes only STORE_CMD and STORE_STATUS. The assumptions on the
access request describe the register file, which the two register file
proofs include, and those on the restore start restate concurrent assertions
of the save store.

The fold harness holds the slicer pair in data mode with no deskew, no FEXT
term and SOFT_SCALE at 64, because a free scale factor kept the solvers from
finishing, so the slicer input y reaches the fold as u'. The retrain harness
connects the sequencer to the store registers and leaves the bus, the dwell
and schedule settings and the store events free. The readiness harness
connects the sequencer to the readiness registers (apd_regs_train) and
leaves the bus, the W1C clear, the soft reset, the four MSEp values and
their loads, the dwell, command and schedule settings and the store events
free. It keeps its own readiness count R, load flags and dwell count of the
state from the specification, clearing them in the clock after the state
code changes or the block stops, so it never uses the sequencer's next
state. The sequencer has no size parameter, so its counts keep their 16
bits. The window pair and the
timing unit are read with their datapath children as black boxes (the fast
FIR filters, the shadow error, the detector and the interpolator table),
whose outputs become free inputs.

Every proof is unbounded, by PDR of ABC or, for walk_step, by k-induction
whose depth 3 is the length of the induction, so no proof is bounded. The lane
saturation proof does not compare the written value with the exact update,
on which PDR did not finish in 15 minutes and a bounded check of 5 steps ran
past 600 s, but bounds the step, which a wrap at the stored width would
exceed. The lane's own assertion a_saturates
checks the exact value in simulation. The proofs, what
each leaves out, and the times measured by ``make formal`` with two proofs at
a time are listed below.

=================  ======================  ==================================================  =====  ===================================  ====
Proof              Modules, size           Property                                            Mode   Left out                             s
=================  ======================  ==================================================  =====  ===================================  ====
access_progress    apd_lms_access,         An accepted access is answered exactly once, in     prove  the bound for window taps, whose     8
                   ECHO_TAPS 32,           the clock after the second enabled cycle after E,          slot follows the window schedule
                   NEXT_TAPS 16            where E is the first enabled cycle at least two
                                           clocks after the request in which the tap's lane
                                           reads it. An address outside the built taps ends
                                           in the next clock with an error. The answer comes
                                           at the latest after the eleventh enabled cycle
                                           that follows the accepting clock.
access_write       apd_lms_access          A write strobes exactly one lane, the addressed     prove  the lane's own write in E + 2        41
                                           one, in one enabled cycle (E + 1), with the value
                                           saturated to the tap's stored width. A read or a
                                           refused access strobes no lane.
access_read        apd_lms_access          A read returns the value the addressed lane read    prove  the lanes                            51
                                           in E, taken in E for window and FEXT lanes and
                                           from the lane's read register in E + 1 otherwise.
save_store         apd_save_store,         A save captures its words in group and phase        prove  the header words, the SRAM           4
                   apd_regs_save,          order, one per enabled cycle. A bank's valid bit           contents, and the sequencer's check
                   ECHO_TAPS 16,           sets only after all 112 words of a save into that          of an empty bank before a restore
                   NEXT_TAPS 16            bank were captured with no reset between, and it
                                           clears in the clock after a save into it starts.
                                           A reset during a save sets SAVE_ABORT. A save
                                           starts only at a frame boundary of a running
                                           block, with no access pending and no transfer
                                           running or starting. During a reset or the flush
                                           nothing is captured or restored.
regfile_response   apd_regfile,            Every access except COEF_DATA completes without     prove  the bound for window taps, and the   9
                   apd_regs_core,          a wait state. A COEF_DATA access completes at the          read data of the registers
                   apd_lms_access,         latest after the twelfth enabled cycle counted
                   ECHO_TAPS 32,           from its first access clock. PSLVERR is set
                   NEXT_TAPS 16            exactly for an unmapped or misaligned address, a
                                           write to a read-only register and the COEF_DATA
                                           cases of the interface datasheet.
regfile_no_effect  apd_regfile,            A write that ends with PSLVERR changes no           prove  status bits set by hardware, and     13
                   apd_regs_core,          configuration register and raises no request               PI_CODE, DESKEW and LANE_MAP in a
                   apd_lms_access          (CMD.GO, SCHED_CTRL.ARMED, SAVE_GO, TIM_STEP,              clock in which the monitor or a
                                           WIN_CMD.GO or a manual placement).                         restore loads them
fold               apd_slicer_pair,        In data mode the hard index and the soft symbol of  prove  training mode, deskew, the FEXT      42
                   apd_dfe_slicer          every input value u' are those of v, u' wrapped to         term and a SOFT_SCALE other than 64
                                           13 bits, four enabled cycles after the pair takes
                                           the symbol. Every u' with abs(u') < 16 units
                                           leaves the fold unchanged, and two symbols of
                                           opposite value off the decision thresholds get
                                           mirrored indices (i and 15 - i).
retrain_empty      apd_sequencer,          A state-6 command at a running frame boundary       prove  a schedule for state 6 at a          16
                   apd_regs_save           outside a save is taken. When state 6 is taken and         boundary that drops a command for
                                           the bank of RETRAIN_CTRL.MODE (3 acting as 2.5G)           state 7, and the save store itself
                                           is empty, EMPTY_ERR is raised, no restore starts,
                                           the state is silent in the next clock and
                                           STORE_STATUS.EMPTY_ERR reads as set until it is
                                           cleared. With a valid bank the restore of that
                                           bank starts and the state is 6. EMPTY_ERR is
                                           raised in no other case.
window_hold        apd_window_pair,        At a frame boundary with i_acc_pending set, no      prove  the pending flag of apd_top          12
                   ECHO_TAPS 32            command, manual placement, placer placement or             (SAVE_GO, the transfers and class-4
                                           move is taken, and in the next clock the shadow            accesses), the filters and the
                                           index is unchanged, no move completes and no               shadow error
                                           engine starts to settle, so no swap, copy or clear
                                           starts.
pi_code_step       apd_timing,             The code changes only in the clock after the        prove  the detector, the interpolator       23
                   apd_timing_loop,        enabled cycle of frame phase 4 (8F + 12), by one           table, and the direction and size
                   apd_phase_track         code either way modulo 128, or in the clock after          of the loop's step
                                           a load. A PI_CODE write is a load to the written
                                           value and a restore on the master a load to the
                                           saved code (it wins in one clock). On the slave a
                                           restore leaves the code, and a write in its clock
                                           loads it. A load clock takes no step, so the code
                                           moves by one at most per frame apart from loads.
ready_timeout      apd_sequencer,          With READY_CTRL.ENABLE set, the equalizer state     prove  the gate (GATE_CTRL, GATE_MSE),      717
                   apd_regs_train          does not advance in a clock in which the link is           the register read data and the
                                           not ready (R below FRAMES) and no command or               monitor that loads MSEp
                                           schedule is taken, so its dwell never moves it.
                                           READY_TIMEOUT is raised exactly at the boundary
                                           of the equalizer state at which the dwell count
                                           reaches READY_LIMIT (not 0) with the link not
                                           ready, whatever ENABLE, and STATUS.READY_TIMEOUT
                                           reads as set from the next clock until a W1C
                                           clear or the soft reset, a set winning over a
                                           clear. While the state runs with READY_LIMIT
                                           held, no clear, no soft reset and no boundary at
                                           which it was ready, the bit reads as set from the
                                           clock after its READY_LIMIT-th boundary.
                                           STATE.READY is R at or above FRAMES in states 3,
                                           4 and 6 and 0 elsewhere, and commands and
                                           schedules are taken as the reference takes them.
walk_step          apd_phase_track         Outside reset and restore, P_ref holds in a         prove  the split, the row and coefficient   1
                                           disabled cycle, in an enabled cycle that is not a          registers, the counter's dwell and
                                           walk cycle (phi = 4) and in a walk cycle while the         the clearing of P and P_ref
                                           walk is held, and otherwise moves by one
                                           sixteenth of a code at most, towards 16 P.
lane_sat           apd_lms_lane, COEF_W    Every write of the lane lies inside the stored      prove  forced writes (FORCE 0), the exact   188
                   12                      width. An update written in E + 2 moves the C read         value of the update, error
                                           in E by at most 898 LSB, the largest step of the           multiples other than those of e_m
                                           update formula with x_q at most 7 and e_m at most
                                           2^19 in magnitude, so it never wraps, and an
                                           update that sets o_sat writes a limit.
lock               apd_train_ref           Outside a locked training cycle the training        prove  the slicer and the clip detection,   118
                                           decisions are the decisions, and lane 1's                  whose outputs are free inputs
                                           feedback takes lane 0's prediction only for a
                                           symbol that meets a locked training cycle. A lock
                                           is set only at a window end of a counting cycle
                                           with COUNT below LOCK_LEVEL and RUN at 15, and
                                           every one of the 15 decisions that it loads into
                                           G was decided in a counting cycle, outside the
                                           clip window, and matched its prediction.
=================  ======================  ==================================================  =====  ===================================  ====

The times of the first six rows are from a run of 64 s with FORMAL_JOBS = 2,
its default, and a later run took 32 s. The time of ready_timeout is from a
run of its proof alone with the machine loaded by other builds (load average
near 30 on 8 cores), in which ABC's PDR used about half a CPU; it proves the
seven properties in 189 frames, and its margin to the 600 s limit of the
target on an unloaded machine has not been measured. While other builds loaded the
machine, the target took up to 3 min 21 s. The times of the five rows from
fold on were measured with the machine loaded by other builds (load average
near 30 on 8 cores). In that run of ``make formal`` the first six proofs
took 134 to 417 s and access_write ran past 600 s, and the time of lane_sat
is from a run of its proof alone. The time of lock is from a run of its
proof alone with the machine loaded by other builds. A proof that fails, is undecided or runs
past 600 s fails the target, as does a missing tool (sby, yosys,
yosys-smtbmc or yosys-abc).

The concurrent assertions that restate the proofs are listed below.

===============  ===================================================================
Module           Assertions
===============  ===================================================================
apd_lms_access   a_acc_progress, a_acc_write_once, a_acc_write_made, a_acc_read_data
apd_save_store   a_save_word_order, a_save_done_full, a_save_start_free,
                 a_ram_idle_stopped
apd_regs_save    a_valid_set_by_save, a_valid_clear_at_start, a_save_abort_recorded,
                 a_empty_err_recorded
apd_regfile      a_no_wait_state, a_error_cases, a_coef_refused, a_error_no_write
apd_slicer_pair  a_fold_decision, a_fold_soft
apd_sequencer    a_empty_no_restore, a_empty_goes_silent, a_ready_reference,
                 a_timeout_exact, a_not_ready_no_dwell_move, a_timeout_within_limit
apd_regs_train   a_timeout_set_wins, a_timeout_soft_rst, a_timeout_sticky,
                 a_timeout_set_by_event
apd_window_pair  a_hold_when_pending, a_no_start_when_pending
apd_timing       a_code_hold, a_code_one_step, a_code_write, a_code_restore
apd_lms_lane     a_saturates
apd_train_ref    a_feedback_is_decision, a_next_is_decision, a_lock_set_rule,
                 a_run_after_lock_set, a_run_clear_in_clip
===============  ===================================================================

Gate-Level Run
==============

``make gatesim`` maps two units to ASAP7 with syn/synth_module.tcl, as
``make synth`` does, and simulates the netlists in Icarus Verilog 13 with the
ASAP7 RVT cell models. The flops of the cell library have no reset pin, so
every flop starts unknown and only the synchronous reset of the RTL brings
it to a known value. The units are the dense echo fast FIR at 32 taps
(apd_ffir, KIND 0, NUM_TAPS 32) and the LMS engine at ECHO_TAPS 16,
NEXT_TAPS 16 and REGR_BLOCKS 64, which holds one lane group of every class.
The netlists are written to build/gatesim and are not kept in the
repository.

The vectors come from the unit testbenches. The fast-FIR check of the 32-tap
echo filter and the LMS environment at 16 and 16 taps with every cycle
enabled run on the RTL in Verilator, check it against their unit models as
usual, and write the inputs of every clock with the model's expected outputs
and the mask of the bits they check. The replay holds every input at zero
with the reset asserted until the first vector line, applies the inputs of
each line at its time and compares the checked bits, an unknown bit counting
as a mismatch. It counts the flops with an unknown state in the first cycle
after the first reset, at every check until none is left, and at the end. A
unit passes with no mismatch and no unknown flop at the end, which for the
LMS engine is after one save capture that follows the vectors. The results
are listed below.

==========================  ==============  ============================  ==================================
Unit                        Netlist         Replay                        Result
==========================  ==============  ============================  ==================================
apd_ffir echo 32, radix-8   1,967 flops,    23,055 vector lines,          pass: 0 mismatches, 924 flops
rows                        3,663 um2       14,409 checks                 unknown in the first cycle after
                                                                          reset, every flop known from
                                                                          220.5 ns (vector line 47), before
                                                                          the first o_y check at 280 ns
apd_lms_engine 16 and 16,   15,102 flops,   2,100 vector lines,           pass: 0 mismatches, 7,509 flops
with the back-filters       27,367 um2      2,100 checks, then one        unknown in the first cycle after
                                            save capture                  reset, every flop known from
                                                                          941.0 ns except the 2,325 save
                                                                          registers, which are known after
                                                                          the capture
==========================  ==============  ============================  ==================================

The LMS vectors cover the first 2,100 clocks of the environment: the reset,
the flush, 251 frames of updates and accesses, the second reset of the soak,
its flush and 6 more frames. The save registers have no reset and are
qualified by o_save_valid, which is reset. Both runs took 39 minutes with 2
jobs at the lowest priority beside the CI rehearsal.

Running
=======

Each line of the test and target lists holds a run name followed by its
plusargs. ``make sweep`` runs dv/tb/sweep.txt on the reduced build outside
CI: ref_start at eight partner starts spread over the PRBS period, as slave
and as master, at 100, 30 and 5 m (48 runs of about 40 s of CPU time each).
The plusargs that shape a run are listed below.

==================  =================================================================
Plusarg             Meaning
==================  =================================================================
+TEST, +SEED        test and seed
+LENGTH, +NOISE     cable length in metres and noise in codes rms at 100 m
+FEXT_DB            FEXT loss in dB, 0 switches FEXT off
+REFLECTIONS        number of reflections per pair
+HYBRID_DB          hybrid rejection of every pair
+NEXT_DB            NEXT loss of every path
+MODE               cadence of the cadence and timing tests
+DWELL_SCALE        multiplier of the dwell times in the target runs
+DATA_CYCLES        data-mode cycles of the cold start runs, and the cap of the data mode
                    of the convergence runs
+ERRORS_TO_END      a data check that allows no symbol error counts every error to the end
                    of its interval instead of stopping the run at the first
+MU_*, +DWELL_*     training settings of Section 4
+FEXT_DWELL         FEXT_CTRL of the FEXT tests
+VERBOSE            error power of every window
+REFL_DB            level of the reflections of the window tests, dB below the reference
+MU_WIN_*           training and tracking shifts of the window class
+SWEEP_DWELL        placer sweep dwell of window_cold_start, frames per bin pair
+PLACER_*           placer level, shift, keep level and dwell of the window tests
+PROBE_SHADOW       window_meet reads the 24 shadow taps during the first shadow dwell
+PROBE_SWAP         window_move reads WIN_CTRL of the pair across the swap
+FEXT_DWELL         FEXT_CTRL written by window_move before training
+PPM                partner frequency offset of the slave tests, parts per million
+TIM_KP, +TIM_KI    loop shifts of the timing tests (6 and 16 on the master, the reset values on the slave)
+TIM_INVERT         TIM_CTRL.INVERT of the timing tests
+FAR_OFFSET         far-end phase of tim_half and tim_half_ui at phase count zero, symbols
+TIM_WALK_TRAIN     walk dwell of tim_half_ui in the equalizer and DFE-export states, frames
                    per sixteenth of a code
+TIM_WALK_DATA      walk dwell of tim_half_ui in the data state, frames per sixteenth of a
                    code
+RAMP               codes of each ramp of tim_wrap
+RAMP_FRAMES        frames per step of the tim_step and tim_wrap ramps (0, no pause)
+WALK_*             TIM_WALK TRAIN and DATA dwells of tim_step, frames per sixteenth of a
                    code (0, walk stopped)
+MEASURE_CYCLES     cycles of each echo-residual measurement of tim_half and tim_half_ui
+AFE_EXTRA          symbols by which the testbench AFE places the echo behind L_AFE (2)
+TIM_HOLD           1 freezes the loop of tim_half_ui, so the phase count stays at zero
+RESIDUAL_ONLY      1 makes tim_half_ui check only that the residual holds within 1 dB of its
                    value at the start of the equalizer state
+REF_WALK           walk dwell of retrain_loop in the data state, frames per sixteenth of a
                    code (0, walk stopped)
+REF_TRAIN          1 takes the steps of retrain_loop in the equalizer state
+SOFT_RESET         1 puts a soft reset and its flush in front of the state-6 command of
                    retrain_slave (0)
+CMD_GAP_FRAMES     frames in the silent state between the flush and the state-6 command of
                    retrain_slave with +SOFT_RESET=1 (0)
+LOSE_LOCK_FRAMES   frames of retrain_slave with TIM_CTRL.INVERT set before the state-6
                    command, without a soft reset (0)
+GAIN_INIT          GAIN_INIT of window_move, loaded by a soft reset before training
+ORIGIN_STEPS       TIM_STEP ups of window_move as a master before the reflection (0, slave)
+LANE_DELAY         lane step of the local training pattern, symbols (4,096)
+BATCHES            batches of the random test (240)
+TRACE              the random test prints every batch and register access
+SKIP_KINDS         mask of batch kinds that the random test turns into idle batches, bit
                    k for kind k in the order of batch_kind_e (0)
+DESKEW_MAX         largest DESKEW field that the random test writes (31)
+PRBS_START         partner's sequence index ahead of the local one, symbols (drawn)
+PRBS_SHARED        1 puts both ends on PRBS_M, which shows the hazard of one polynomial (0)
+MASTER             1 makes the block the master in t5_far_in_span and ref_start (0)
+REF_WINDOW         REF_CTRL.WINDOW of the reference tests (8)
+REF_LOCK_LEVEL     REF_CTRL.LOCK_LEVEL of the reference tests (8)
+REF_LOSS_LEVEL     REF_CTRL.LOSS_LEVEL of the reference tests (64)
+REF_TRACE          the reference tests print the mismatches of every window and the MSE
                    of every pair every 32 frames
+READY_DWELL        equalizer dwell of ready_late and ready_never, frames (160)
+READY_FRAMES       READY_CTRL.FRAMES of the readiness tests (16, ref_start 64)
+READY_LEVEL        READY_MSE of ready_late (2,048)
+READY_LIMIT        READY_LIMIT of ready_never, frames (256)
+LEAK               LEAK field of every step register the test writes (0)
+PROBE_EXACT_*      quantizer substitution of the fixed-point model, Section 6.2
+PROBE_BASELINE     model-only run of Section 6.2 without a substitution
==================  =================================================================
