..
   ==========================================================================
   design_review.rst : review findings against the plan and their cover
   ==========================================================================

=======================
Apus-DSP Design Review
=======================

.. sectnum::

Findings
========

The plan was reviewed twice before the RTL was written and once more after
the first full implementation, by reviewers who had no part in it and worked
concrete cases through it. Every finding that held
is listed below with its severity, the fix taken and the test or run that
covers it. Where the unit is not built yet, the rule is in the functional
specification and the case is in the test plan, and the status column says
so. A test named as a known failure is in the known-issues list of the
README with its reason.

First Review
------------

The findings of the first review are listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 9 26 26 22 12

   * - Id
     - Severity
     - Failing case
     - Fix
     - Test or run
     - Status
   * - R1
     - serious
     - FEXT trained on PAM2 in the equalizer state leaves about 0.6 of the
       FEXT when the precoded data starts
     - FEXT held at zero until data mode, then trained for a dwell and
       tracked
     - fext_entry (data-mode entry at 40 dB FEXT, SNR with and without the
       FEXT term, every path against the channel)
     - built; fext_entry is bit-exact and a known failure on its residual
       figure
   * - R2
     - serious
     - An early disturber puts its future symbols into the victim's sample
       after deskew
     - tentative slicer before deskew, FEXT reads pre-deskew decisions with a
       look-ahead window
     - fext_skew (16 symbols of skew at 40 dB FEXT coupled along the cable
       between the victim's and the disturber's timing, DESKEW programmed by
       hand); skew detection: mon_skew_swap (skews 6, 0, 16 and 11 with a
       pair swap, found and applied by AUTO), mon_errors and the monitor
       cases of unit_model
     - built; fext_skew is a known failure on its SNR-gain figure,
       mon_skew_swap and mon_errors pass
   * - R3
     - serious
     - A 7-bit offset cannot tell a wrapped master phase from a whole-symbol
       move
     - unwrapped phase count split into whole symbols and a fraction
     - tim_wrap (phase ramp of 160 codes across the code wrap both ways,
       origins 1 to -2), tim_step (one-code steps at fraction 1 and across
       the half-UI point), tim_walk_no_margin and tim_step_margin (paced steps
       with the reference walked), tim_drift (ramp across the wrap at the
       fastest data-mode drift)
     - built; every run is bit-exact across the wraps and steps.
       tim_wrap, tim_step_margin and tim_walk_no_margin pass, and so does
       tim_drift (3 codes each way across the wrap at the fastest data-mode
       drift of the specification); tim_step is a known failure on symbol
       errors (README)
   * - R4
     - serious
     - Soft reset during an indirect coefficient access leaves the access
       waiting forever
     - COEF_DATA ends with PSLVERR during a reset or flush, and an access in
       flight is ended
     - regfile unit test (PSLVERR when SOFT_RST is set or the run ends
       mid-access); save part: save_soft_reset (soft reset in mid-save and
       in mid-restore, then a restore from that bank), save_reset_access
       (hard and soft reset in mid-save, an access in the first cycle after
       each)
     - built; unit_regs, save_soft_reset and save_reset_access pass
   * - R5
     - serious
     - Fast retrain restores a set with the wrong phase reference and deskew
     - the saved set holds phase count, lag origin, deskew and lane map
     - retrain_10g_5g (10G to 5G on the master with pair skew, DESKEW and
       LANE_MAP restored), retrain_loop (the same with the timing unit
       enabled and frozen, phase count 112 to 119 and origin 1 at the save)
     - built, both pass; retrain_10g_5g saves the timing state as zero, and
       retrain_loop restores TIM_CODE, TIM_PHASE and TIM_SPLIT as read
       before the save, at hybrid 30 dB and NEXT 40 dB as tim_step
   * - R6
     - serious
     - The latency table left out the FFE precursor wait
     - offset and replica subtraction in one stage, P fixed at 4
     - latency target test (make targets)
     - built, passes
   * - R7
     - serious
     - An unregistered H0+H1 puts a wide add in the multiply-accumulate stage
     - H0+H1 registered, one enabled cycle behind a write
     - fast-FIR unit test with mid-stream writes, unit synthesis at 2.5 ns
     - built, passes
   * - R8
     - serious
     - Full-size tests cannot meet the CI time
     - tap counts are top-level parameters, CI tests at reduced size, targets
       at full size
     - CI time in the README
     - built
   * - R9
     - moderate
     - FEXT regressors and errors misaligned when deskews differ
     - FEXT uses aligned errors and regressors at the path's lag offset
     - fext_deskew (unequal deskew on two pairs, FEXT taps read against the
       model), the FEXT cases of unit_fext and unit_model; deskew from skew
       detection: mon_skew_swap, mon_errors; canceller errors across a
       deskew change: unit_slicer (increases and decreases, dropped errors)
       and mon_skew_swap (apply while the cancellers adapt)
     - built; fext_deskew is bit-exact and a known failure on its SNR-gain
       figure; mon_skew_swap passes bit-exact across the apply
   * - R10
     - moderate
     - Windows placed only in data mode miss the convergence budget
     - placer sweeps in echo-only and places windows directly
     - window_cold_start (reduced size in the test list, full size in the
       targets) for the sweep and the direct placement, window_move for a
       shadow move in data mode
     - built; window_move passes. Both window_cold_start runs converge
       within the budget (163,910 and 268,550 symbols) and are known
       failures on their symbol error rate, which a plain cold start with
       the same long echo-only dwell also misses
   * - R11
     - moderate
     - A window swap during a save mixes positions
     - swaps wait while a save, restore or window access is pending
     - access part: window_meet (swap due while a window COEF_DATA access is
       pending) and unit_win; save part: save_window (swap and copy held by
       a save, the copy ending the move of its pair, then a restore by role)
     - built; window_meet, unit_win and save_window pass (save_window also
       on seeds 1 to 8)
   * - R12
     - moderate
     - A clip burst on one pair corrupts the others' FEXT
     - the clipping pair leaves FEXT replicas and updates for its window
     - clip_burst (adaptation stop), fext_clip (taps reading the clipping
       pair held in its window, the other pairs' SNR) and unit_fext
     - adaptation stop and fext_clip pass
   * - R13
     - moderate
     - Tap 2 of lane 0 and taps 2, 3 of lane 1 of the DFE cannot be summed
       ahead
     - speculation on taps 1, 2 (lane 0) and 1 to 3 (lane 1)
     - slicer unit test bit-exact in training
     - built, passes
   * - R14
     - moderate
     - L_AFE of 12 symbols does not fit the replica pipeline
     - L_AFE derived stage by stage, 24 symbols
     - top-level tests with the AFE at the minimum L_AFE
     - built, passes
   * - R15
     - moderate
     - The area table missed the H0+H1 adders, the placer and the shadow FFE
     - table corrected to about 1,520 per tap
     - make synth, area per canceller tap
     - see the README for the figure
   * - R16
     - moderate
     - Regressors taken at the frame start are off the error they are paired
       with
     - regressors at the frame phase that matches the error latency
     - LMS and history unit tests with the error latency of the
       specification
     - built, passes

Second Review
-------------

The cases of the second review were found by reading the plan. Each one held
for the plan and is listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 9 26 26 22 12

   * - Id
     - Severity
     - Failing case
     - Fix
     - Test or run
     - Status
   * - S1
     - serious
     - Cancellers trained at one phase and used half a UI away leave the echo
       only 13 dB down after the interpolator, which has a null at Nyquist
     - the canceller reference phase is walked towards the current phase
       while the cancellers adapt, now a sixteenth of a code per step (T3)
     - tim_half_ui (master at 100 m with the far-end phase half a UI from
       the training phase, the loop moving the phase count by 63 codes or
       more in the equalizer state, echo residual after the walk against
       the real-valued model with its own interpolator); tim_half,
       tim_half_5g and tim_half_2g5 (the same a few codes from the training
       phase); tim_half_tenth and tim_half_tenth_5g (a tenth of a UI)
     - built; tim_half_5g passes. tim_half_ui reaches the case and is a
       known failure with both models 2.8 to 6.6 dB below the echo after
       the walk; tim_half (17 errors) and tim_half_2g5 (1) fail at the
       partner starts drawn for their seeds, and the two tenth-UI tests on
       their residual bound (README)
   * - S2
     - serious
     - Moving the lag origin at the filter inputs leaves stale partial sums
       in the transposed chains, so a step at the half-UI point corrupts up
       to 192 symbols
     - the whole-symbol select sits at the replica-sum output, filter inputs
       stay at fixed lags
     - tim_step (phase count 63 to 64 to 65 and jitter across them in data
       mode, reference walk stopped), tim_step_margin (the same steps with
       the reference walked and the echo 2 symbols behind L_AFE),
       tim_step_frame_100m and tim_step_frame_20m (the steps at the default
       channel levels, written from every frame phase)
     - built; bit-exact through the 63 to 65 steps and the jitter in every
       test. tim_step_margin passes with zero symbol errors; tim_step is a
       known failure on symbol errors at half a UI, and the two
       tim_step_frame tests on their symbol count (T6)
   * - S3
     - serious
     - Rounding every update to the coefficient LSB adds a random walk that
       costs about 1.9 dB
     - every coefficient is stored 4 bits finer than its filter LSB and
       rounded with dither there
     - LMS unit test (dither mean and correlation bounds), accuracy target
       test against the real-valued model
     - built; the accuracy target is missed for another cause (README)
   * - S4
     - serious
     - A restored set carries a phase count that no longer matches the ADC
       phase
     - the saved set holds the PI code and its wrap count, and the master's
       AFE is returned to it before adaptation (a slave keeps its tracked
       timing, see H2)
     - retrain_10g_5g (PI code moved by half a UI and wrapped between save
       and restore; the testbench AFE samples at the code), retrain_loop
       (saved phase count 112 to 119, code 49 to 63 codes below the saved
       one at the restore)
     - built, both pass with zero symbol errors after the restore
   * - S5
     - moderate
     - One training PRBS on all lanes with a short lane delay makes echo and
       NEXT regressors identical, so LMS learns only their sum
     - lane delays differ by more than 1,120 symbols modulo the PRBS period,
       for the partner and the local transmitter
     - the testbench transmitters follow the rule (partner lanes 4,096
       apart, local lanes 2,048 further on); the monitor tests its lane
       hypotheses with the same step (unit_model, mon_errors,
       mon_skew_swap); s5_lane_delay (local lanes 16 symbols apart at the
       reduced size, echo tap 16 + k and NEXT tap k of pair 1 against the
       channel, then the same channel with the lanes 4,096 apart)
     - rule and testbench; lane detection passes in mon_errors and in
       mon_skew_swap. s5_lane_delay passes (``make test_top``): at the
       short delay the taps miss the channel by 2.9 dB more than the power
       of the NEXT path while their sums fit 32.9 dB below it, and with
       the lanes 4,096 apart the taps fit 24.3 dB below it
   * - S6
     - serious
     - A slave with a frequency offset overflows an AFE elastic buffer built
       to the wrap rule
     - in slave mode the recovered clock drives the ADC, DAC and block, and
       the wrap rule applies to the master only
     - tim_slave_fast and tim_slave_slow (slave at +100 and -100 ppm with
       the elastic buffer of the AFE model checked), tim_slave_5g and
       tim_slave_2g5 (the same at 5G and 2.5G)
     - built; the four tests pass with zero symbol errors. The AFE model
       keeps the slave's buffer at 4 words by construction, so the runs show
       the rule as the testbench models it

Third Review
------------

The first full implementation measured five faults of the plan itself, and
a further reading of the amended plan found five more. They are listed
below. Rows whose fix is not built yet say so in the status column, and the
rule they need is in the plan but not yet in the functional specification.

.. list-table::
   :header-rows: 1
   :widths: 5 9 26 26 22 12

   * - Id
     - Severity
     - Failing case
     - Fix
     - Test or run
     - Status
   * - T1
     - serious
     - The canceller area is 2,178.9 NAND2-eq per tap against under 1,800,
       with every Booth row rounded at its own column and LMS lanes of about
       1,530 NAND2-eq, most of it in per-lane step and leak shifters
     - the step is applied once per pair, class and parity to the broadcast
       error, and leakage subtracts the coefficient at one fixed shift on one
       visit in 2^n of a tap; the coefficients are recoded in radix 8 against
       shared multiples with the three rows below column 8 rounded to even
       (the variant with exact rows and one rounding per tap was larger);
       clock gates were measured on a copy and are not built
     - ``make synth`` at full size (2,064.6 NAND2-eq per tap with the
       back-filters, 1,995.5 before them), with SYN_UNITS lms_engine and
       lms_lane (a 16-bit lane 819.3 alone) and ffir_echo, ffir_next and
       ffir_window for each tap product (specification, Area); unit_lms
       checks the leak schedule and the mean leakage
     - partly built; the lane alone meets 850 up to 17 bits, the engine is
       1,747 per lane with the back-filters and the area target is missed
       (README)
   * - T2
     - serious
     - Master at 100 m with the far-end phase near half a UI: cancellers
       adapting on the slicer error with regressors delayed by the FFE main
       tap drift with the phase held
     - slicer error back-filtered through the time-reversed FFE per pair
       before the canceller lanes
     - tim_half_ui (phase moving) and tim_half_ui_held (loop frozen, phase
       held at the training phase), both at the default channel levels
     - built (specification, Back-Filtered Canceller Error) and checked
       against its reference in unit_lms and in both models.
       tim_half_ui_held now checks that each model's residual stays within
       1 dB of its value at the start of the equalizer state and fails (it
       falls by up to 10.59 dB), so the fix does not yet meet this case;
       tim_half_ui and tim_half_ui_held_errors are known failures too
   * - T3
     - serious
     - Every whole-code step of the reference walk moves a strong echo about
       32 dB below itself until the cancellers relearn it
     - reference with four sub-code bits, walked a sixteenth of a code per
       step, interpolator coefficients interpolated between table phases
     - one-code steps and a wrap ramp at default channel levels:
       tim_step_frame_100m and tim_step_frame_20m (steps at phase count 0 and
       64 to 65 with the walk at its reset dwells), tim_drift (140 codes up
       and down across the code wrap at one step per 5 frames)
     - built (specification, Phase Count and Reference, and Split, Select
       and Interpolator), with the walk dwells and the fastest data-mode
       drift derived there from the tracking step; tim_drift (3 codes up
       and 3 down across the code wrap at that drift, one code per 16,384
       frames) and tim_wrap pass. tim_step, tim_step_frame_100m and
       tim_step_frame_20m ramp far faster than the walk follows and remain
       known failures
   * - T4
     - serious
     - Slave at 100 m: the loop and the adapting FFE drift together and the
       code runs away
     - FFE constrained so that it cannot take over the timing; reset gains
       for both roles or per role
     - slave at 100 m at +100, 0 and -100 ppm in data mode:
       tim_slave_100m_fast, tim_slave_100m and tim_slave_100m_slow, with
       tim_slave_1m and tim_slave_60m beside them
     - built: the four FFE precursor taps are held on the slave while the
       loop runs, and the loop gains are given per role (specification, FFE
       Constraint, and Loop Filter and Code Update); the three 100 m tests
       pass with zero symbol errors, and the 1 m, 30 m and 60 m slave tests
       pass with the hold
   * - T5
     - serious
     - With one training PRBS at both ends, the ends start at an arbitrary
       relative time, so a far-end lane can fall inside a local lane's echo,
       window or NEXT span and the cancellers learn the far-end training
       signal as echo
     - the master's lanes send PRBS_M and the slave's PRBS_S, a preferred
       pair; the monitor correlates against the partner's polynomial chosen
       by CTRL.MASTER; the testbench draws the relative start of the two
       ends over the whole period on every seed
     - t5_far_in_span and t5_master_in_span (start chosen so that one shared
       polynomial would put far lanes on echo and NEXT lag 8), unit_mon and
       unit_model (both roles, the other polynomial not found)
     - built; the aliased taps stay 57.8 to 75.3 dB below the far cursor,
       against 24.9 to 29.7 dB and 18,669 symbol errors with one shared
       polynomial (+PRBS_SHARED); both tests still end data mode with
       start-dependent symbol errors (README)
   * - T6
     - serious
     - Interpolator coefficients switched at a frame boundary while a new PI
       code reaches the ADC words mid-frame
     - coefficients interpolated ahead of use; select, fraction and
       coefficients switch on the first ADC word of a new code
     - a one-code register step at every cycle offset in a frame:
       tim_step_frame_100m and tim_step_frame_20m write TIM_STEP from each of
       the 8 frame phases at phase count 0 and at 64 to 65 and check that
       all 16 writes are made. Both run with +ERRORS_TO_END, so a symbol
       error does not end them before the writes
     - built: the split, row and coefficient registers follow the phase
       difference in every enabled cycle, so select, fraction and
       coefficients change on the same replica. Both tests make all 16
       writes and stay bit-exact through every write phase. They remain
       known failures on their symbol count (44,864 and 28,143 errors in
       140,492), which starts 541 symbols into data mode at 100 m, ahead of
       the first write, and in the ramp to 64 codes at 20 m. The count per
       write phase does not depend on the phase (a request is taken at
       phase 4 whatever phase its write ends in)
   * - T7
     - serious
     - The saved set lacks the canceller reference, so a fast retrain on the
       master restores a fraction about 21 codes off
     - reference with its sub-code bits saved per mode; walk held during a
       save or restore
     - fast retrain with the reference far from zero: retrain_ref_far
       (reference walked to at least 32 codes before the save, TIM_REF read
       back after the restore and held while a transfer is busy)
     - built; the T7 checks of retrain_ref_far pass (TIM_REF holds 784
       sixteenths through the save and the restore and reads the saved value
       after it), and the test is a known failure on the data errors of a
       link that its steps broke before the save
   * - T8
     - serious
     - The shadow error leaves out the digital gain and the lag origin, so a
       window move at a gain of 2 leaves the reflection after the swap
     - the shadow's forward model is the whole main path, then the
       back-filter
     - window move onto a strong reflection at a gain of 2 or more, and on a
       master with an origin not zero: window_move_gain (GAIN_INIT 4,096
       held) and window_move_origin (origin 1)
     - built: the shadow difference passes a copy of the pair's origin
       select and interpolator, the gain and the reduced FFE, then the second
       back-filter (specification, Shadow Moves); unit_win checks it with
       non-zero origins. Both tests remain known failures, because the
       placer puts the move on another bin before the shadow error acts
   * - T9
     - moderate
     - A clock-gated register gets no edge during a reset while its enable
       is low, so a soft reset leaves old coefficients
     - every gate enable includes the hard and the soft reset, asserted in
       the clock-gate wrapper
     - a soft reset in mid-traffic at 2.5G against the model
     - the RTL has no clock gate, so every register takes its synchronous
       clear on every edge and the case cannot arise; the check is to be
       added with the gates
   * - T10
     - moderate
     - The decimated regressor chain is short by the back-filter's delay, so
       the top taps of a window at start lag 1,000 have no regressor
     - chain length derived by formula; an assertion that every scheduled
       index is inside the chain
     - a window at start lag 1,000 adapting every tap: window_lag_top
     - built: 71 entries from the formula in the package, and an engine
       assertion on every window lane's chain output; window_lag_top passes
       on the slave with the origin at 0

Fourth Review
-------------

After the second redesign round the plan gained reference-directed training,
a readiness rule, a canceller gate, a choice of master acquisition, a usable
leak range, a measured area budget, a partner-start sweep and a two-core CI.
A further reading found five cases, listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 9 26 26 22 12

   * - Id
     - Severity
     - Failing case
     - Fix
     - Test or run
     - Status
   * - F1
     - high
     - A master acquiring half a UI in the equalizer state starts near 0 dB
       of slicer SNR, so a gate that stops the cancellers above an MSE level
       freezes them while the code moves, readiness times out and a restart
       repeats it
     - the gate lowers the canceller step by a programmed shift and never
       stops it (specification, Canceller Gate); the master's acquisition
       choice must show it does not wait on gated cancellers
     - gate_step; tim_phase_sweep at 100 m with the partner half a UI away
     - gate built and gate_step passes (taps move 8.1 to 12.1 times more at
       the full step); the acquisition choice and tim_phase_sweep are not
       built
   * - F2
     - high
     - A fixed cable length gives one partner phase and the window tests run
       at origin zero, so removing the back-filters and the shadow copies on
       those tests alone can break a longer cable or a drifted master
     - the removal decision includes a master at 100 m with the partner at
       0, 1/4, 1/2 and 3/4 UI and a window move with a moved origin
     - tim_phase_sweep rows; window_move_origin
     - not built; the back-filters and shadow copies stay in
   * - F3
     - medium
     - One slow pair holds the block in DFE-export after the partner has
       switched to PAM16, so the lock drops and the FFE trains on wrong
       decisions
     - readiness holds only the equalizer state; in DFE-export and retrain it
       sets STATE.READY, which firmware waits for before it schedules data
       (specification, Readiness)
     - ready_export, ready_late, ready_never
     - built; the three tests pass
   * - F4
     - medium
     - Thirty-odd Verilator builds, the suite, the mutants, formal and the
       full-size cold starts do not fit 200 core-minutes, so a two-core
       machine runs past the CI limit
     - CI in timed steps with the full-size work limited to the target runs,
       unit and mutant builds sharing flags and a compiler cache, and long
       runs in make targets outside CI
     - .ci/run pinned to two CPUs on a clean clone
     - partly built; the pinned run measured 2,837 s for the six steps
       before the mutants, and the LMS rows of the mutant step, at about 3.2
       minutes each, bring it to about 120 minutes (estimate)
   * - F5
     - low
     - A clip burst longer than the loss threshold drops a good lock, and a
       count that runs in data mode sets every loss bit at every link-up
     - the lock and its count clear at the entry to each training state,
       hold during the clip window and are idle in data mode (specification,
       Training Reference)
     - ref_clip
     - built; ref_clip passes, with the lock kept through the burst and no
       loss bit after the link-up

Findings from the Reference Tests
---------------------------------

Runs of the training reference and of the working reset values found the
following cases, which the plan did not list.

.. list-table::
   :header-rows: 1
   :widths: 5 9 26 26 22 12

   * - Id
     - Severity
     - Failing case
     - Fix
     - Test or run
     - Status
   * - G1
     - medium
     - At a window error rate just under LOCK_LEVEL one of the 15 decisions
       that the lock loads into the generator can be wrong, so a pair locks
       and loses the lock at the next window end
     - a lock also needs a run of 15 matched predictions (specification,
       Training Reference)
     - ref_lock, ref_lock_max_rate, mutant row M97
     - built; both tests pass and M97 is killed
   * - G2
     - medium
     - The run holds during a clip window while the decisions shift into the
       generator, so a window end just after the clip window can lock on
       decisions that no prediction checked
     - the run clears in the clip window, so a lock needs 15 matched
       symbols decided after it
     - ref_lock_after_clip
     - built; the test passes and fails on the earlier rule
   * - G3
     - high
     - With the gate on at reset and GATE_MSE equal to READY_MSE, a pair
       with a strong echo stays above the gate level with its cancellers at
       a sixteenth of the step, and enters data mode with symbol errors
       (tim_half_5g, pair 2)
     - not built; the reference, readiness and gate stay off at reset until
       a gate level and readiness level are derived together
     - tim_half_5g and accuracy with the working reset values
     - open

Findings from the Retrain, Cold-Start and Runner Tests
------------------------------------------------------

Top-level cases on the slave role, on register writes in data mode and on
the test runner found the following faults, which the plan did not list.

.. list-table::
   :header-rows: 1
   :widths: 5 9 26 26 22 12

   * - Id
     - Severity
     - Failing case
     - Fix
     - Test or run
     - Status
   * - H1
     - high
     - The timing unit took the raw sequencer state, so in the retrain state
       the slave's loop held and the master's walk used the data dwell
     - the timing unit takes state 6 as state 4, with the loop held while
       the restore runs, and the slave's FFE precursor hold applies in
       state 6 as well
     - retrain_tim_loop, retrain_tim_walk
     - built; both pass
   * - H2
     - high
     - A slave's restore loads a PI code that is stale by the partner's
       drift since the save, and the link loses lock in data mode
     - a restore on the slave leaves the code, wrap count, accumulator and
       PI_CODE as they are and loads the saved integrator (K1)
     - retrain_slave_train_fast and retrain_slave_train_slow (100 and 300
       frames between save and retrain), retrain_slave_follow,
       retrain_slave_48, retrain_slave_dwell_reset, retrain_slave_late,
       retrain_slave_10g_5g
     - built; all pass with zero symbol errors after the retrain
   * - H3
     - high
     - A slave's AGC dwell ends while its loop still pulls in the partner's
       phase, and the gain it leaves is about 9 % high
     - a second AGC window of AGC_DWELL frames opens AGC_CTRL.RESTART frames
       after the equalizer entry on a slave whose loop runs
     - agc_slave rows at 0, 1/4, 1/2 and 3/4 UI at 100 ppm (eight phases in
       make test_long)
     - built; the four CI rows pass
   * - H4
     - medium
     - A legal SOFT_SCALE write in data mode fired the fold assertion
     - the assertion takes SOFT_SCALE of the cycle that loads the output
     - soft_scale_10g, soft_scale_5g
     - built; both pass
   * - H5
     - medium
     - A state-6 request during state 6 let a word of the old restore into
       frame 0 of the new one, from the wrong bank when the bank changed
     - the read issued at the restart boundary is dropped
     - restart_frame0, restart_frame2, restart_bank, restart_bank_end, save
       unit test
     - built; all pass
   * - H6
     - medium
     - The runner counted any failure of a listed test as its known failure,
       and the initial state was drawn from an unrecorded seed
     - each known failure names its one failure line, and every row runs on
       its own +SEED
     - make test_top
     - built
   * - H7
     - high
     - At full size a restore lasts 32 frames. A slave's loop held through
       it while a partner at 100 ppm moved 6.6 codes away, the refinement
       dwell ended with TIM_INTEG near 18,600 against 13,422, and the data
       state lost lock
     - the slave's loop coasts on its accumulator and integrator while a
       restore runs, without the detector, and the master's loop holds
     - retrain_slave_full_48, retrain_slave_full_dwell_reset and
       retrain_slave_full_10g_5g at full size, and the timing unit test
     - built; all three fail without the coast and pass with it
   * - H8
     - high
     - A master at KP 6 still acquiring the partner's phase set its gain in
       the first AGC window about 10 % high a quarter UI off, kept it, and
       made a third of its PAM16 symbols wrong
     - the master's AGC window restarts at every code step, and a window
       reopened after the first one makes fine updates on a gain with four
       fraction bits
     - agc_master rows at every eighth of a UI and at 0.49 UI, and the regs
       and rx unit tests
     - built; every gain is measured on the phase reached, and with the
       geared acquisition of N1 every row but the one at half a UI passes

Review of the Restore Coast and the Master's AGC Window
-------------------------------------------------------

The coast of the slave's loop during a restore and the restart of the
master's AGC window at every code step were given to a reviewer with the
requirements and the specification, who worked cases through them by
reading and arithmetic. No simulation was part of that review.

.. list-table::
   :header-rows: 1
   :widths: 5 9 26 26 22 12

   * - Id
     - Severity
     - Failing case
     - Fix
     - Test or run
     - Status
   * - R1
     - medium
     - The coast uses the slave's tracked integrator. After a soft reset it
       is zero, so a retrain commanded from silent drifts 6.55 codes in a
       full-size restore at 100 ppm, as the hold did, and after a lost lock
       a wound-up integrator steps the code once in every frame of the
       restore
     - the slave's restore loads the saved integrator, so the coast runs
       at the partner's offset found before the save; no clamp of I is
       built
     - retrain_slave_soft_48 and retrain_slave_soft_dwell_reset, and
       retrain_slave_full_soft_48 and retrain_slave_full_soft_dwell_reset
       at full size, after a soft reset; retrain_slave_lost_lock does not
       wind the integrator far enough to show the load
     - built; the four rows fail without the load (TIM_INTEG -481 to -839
       after the restore) and pass with it
   * - R2
     - high
     - A slave's retrain that changes the mode keeps the code of the old
       mode. Where the AFE derives the new rate's sampling clock so that a
       code names another fraction of the new UI, the refinement dwell
       starts up to 64 codes from lock and cannot pull it in
     - none built; the testbench's AFE keeps the fraction of the UI across
       a mode change, so no test here can show the case
     - retrain_slave_10g_5g and retrain_slave_full_10g_5g run on the
       testbench's AFE only
     - open
   * - R3
     - medium
     - Q rose only where F rose, so a master held in the equalizer state
       past 65,535 frames that stepped once more kept its AGC window open
       for good
     - Q rises at every frame boundary of the state at which it is not
       cleared, and saturates on its own
     - regs unit test, with F held at its limit and a step after it
     - built; passes
   * - R4
     - medium
     - On a 100 m master that steps through the equalizer state, windows
       reopened at the full AGC step let the gain wander by several percent
       until late in the state (tim_half_5g made one symbol error)
     - a reopened window makes fine updates, sixteen times slower, on a
       gain with four fraction bits
     - tim_half_5g and tim_half pass; the MSE and the time to readiness at
       100 m were not compared with a first-window-only run
     - built; comparison not run
   * - R5
     - low
     - Five sentences of the specification still stated the old rules
     - rewritten in Loop Filter and Code Update, Reset and Restore, Fast
       Retrain State, the sequencer text and Digital Gain and AGC
     - reading of the specification
     - built

Review of the Slave's Restored Integrator
-----------------------------------------

The load of the saved integrator on the slave's restore was given to a
reviewer with the requirements and the specification. The reviewer worked
cases through the loop equations with a frame-level model of its own, so
the figures below are estimates until a test gives them.

.. list-table::
   :header-rows: 1
   :widths: 5 9 26 26 22 12

   * - Id
     - Severity
     - Failing case
     - Fix
     - Test or run
     - Status
   * - K1
     - serious
     - After a soft reset the slave's code stands from its last loop step
       until the restore while a partner at 100 ppm drifts 0.205 codes per
       frame, so a command for state 6 that waits in the silent state after
       the flush starts the refinement further from lock. At the reset
       DWELL the estimate fails once the wait exceeds the shortest by about
       15 frames
     - the specification states the lost phase and that the refinement
       must pull it in within DWELL frames; nothing in the loop recovers it
     - retrain_slave_soft rows, with state 6 commanded at the end of the
       flush and 6 frames later, and retrain_slave_soft_gap_limit at 7
       frames
     - built; waits of up to 4 frames pass at both sizes and both DWELL
       settings, 6 to 8 frames make single errors in some runs and about
       24 frames lose lock, so the edge lies nearer than estimated; the
       limit row is a known failure
   * - K2
     - moderate
     - The saved integrator is wrong for a set saved in the other role,
       before lock, after a lost lock or with another partner, and the load
       then replaces a tracked integrator that was right
     - the specification states that the saved integrator holds the
       partner's offset only for a set saved in the data state by a slave
       in lock on the same link, as the equalizer taps require anyway; no
       role bit or validity flag is built
     - none
     - open
   * - K3
     - low
     - A soft reset asserted in the cycle that applies the restore's header
       had no stated outcome for the integrator and the master's PI code
     - the block does not run in that cycle, so no header is applied and
       the reset's clear stands
     - none
     - specification only
   * - K4
     - low
     - The interface datasheet said the slave coasts on the restored
       integrator from the start and left out the phase fields that the
       slave's restore loads
     - rewritten
     - reading of the datasheet
     - built
   * - K5
     - low
     - Loop Filter and Code Update said the integrator holds in every frame
       in which the loop does not run, which the load contradicts
     - the load of a restore is named as the exception
     - reading of the specification
     - built
   * - K6
     - low
     - The specification said the code keeps its meaning across a mode
       change, which holds for the integrator only
     - the sentence names the integrator alone, and the code across a mode
       change stays with R2 above
     - none
     - built
   * - K7
     - low
     - A set saved as master and restored on a slave loads a non-zero phase
       count for one cycle and FFE taps 0 to 3 that the slave then holds
     - none; the case is outside the use stated in K2
     - none
     - open

Review of the Master's Geared Acquisition
-----------------------------------------

A master at KP 6 acquired a far-end phase too slowly for the equalizer
dwell. The mend and the findings of the reviewer who then read the amended
specification with the requirements are listed below. The reviewer's figures
came from a frame-level model of the loop equations of its own.

.. list-table::
   :header-rows: 1
   :widths: 5 9 26 26 22 12

   * - Id
     - Severity
     - Failing case
     - Fix
     - Test or run
     - Status
   * - N1
     - high
     - A master with the partner 3/8 UI away on the clean far end moved
       one code per 60 to 80 frames, ended the equalizer state 13 codes off
       and made a third of its data symbols wrong; 1/4, 5/8 and 3/4 UI ended
       4 to 13 codes off with errors
     - in training the master's proportional term takes the gear of 8 on
       the part of the frame sum beyond a knee of 24,576; a gear on the
       whole term acquired every phase but made the 100 m master drift 20
       to 25 codes with its FFE and broke tim_half and tim_half_5g
     - agc_master rows at every eighth of a UI and at 0.49 UI,
       agc_master_full_3eighth, tim_half rows, timing unit test
     - built; every row but agc_master_half passes, tim_half_2g5 now
       passes too
   * - N2
     - serious
     - A partner at or within about 1 to 3 codes of half a UI is not
       acquired, because the detector sum there averages near zero and the
       gain near lock is that of KP 6, and a retrain in the same mode meets
       the same phase
     - the detector marks a frame lost when every counted error is a unit
       or more, which holds near half a UI with the eye closed and not near
       lock, and in training a lost frame takes the square of the gear on
       the whole sum, so the master leaves the null early in the dwell
     - agc_master_half, agc_master_0495_limit, agc_master_0499,
       agc_master_0501, timing unit test
     - built; the master ends the equalizer state 2 to 3 codes from the
       partner's centre at 0.49 to 0.51 UI with no data error
   * - N3
     - moderate
     - The knee is set for the sum of four pairs, so with one or two bits
       of TIM_CTRL.PAIRS set the gear never acts and a 3/8 UI master ends
       16 to 39 codes off (estimate)
     - the specification has the master train with all four pairs, the
       reset value; scaling the knee with the pair count was proposed and
       not built
     - none
     - open
   * - N4
     - moderate
     - On a channel with echo the walk hands every acquired code to the
       cancellers, which the tracking formulas leave far behind a move of
       3/8 UI at the end of the equalizer state
     - the specification states that the acquisition figures hold for a
       far end without echo; the case is that of tim_half_ui
     - probes of tim_half on six seeds at 30 m with the partner 3/8 UI
       away and at 100 m with it 1/8 UI away
     - open; at 30 m every seed fails in both trees (26 to 697 errors,
       317 to 1,679 before the mend), at 100 m every seed fails in both
       with the residual up to 1.42 dB short of the real-valued model
   * - N5
     - moderate
     - At 100 m, noise that carries the frame sum past the knee raises the
       small-signal gain and may bring back the drift with the FFE
     - none needed at the channel class's noise
     - probe of tim_half on seeds 52, 70 and 200 at the class's highest
       noise (0.32 codes)
     - closed; all pass in both trees and the code moves 5 to 6 codes in
       training, as at the default noise
   * - N6
     - low
     - The AGC text still gave the old rate of the master's code, and the
       interface datasheet claimed the acquisition in general and left out
       the retrain state
     - rewritten
     - reading of both documents
     - built
   * - N7
     - low
     - The specification cited a 0.49 UI run that no test list held, and
       the known failures still described the old loop
     - agc_master_049 added, known failures updated
     - make test_top
     - built
