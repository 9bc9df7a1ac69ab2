# Apus-DSP

Apus-DSP is the receive signal processor of a four-pair 10GBASE-T-class copper
PHY at 10G, 5G and 2.5G (800, 400 and 200 MBd per pair). It runs on one
400 MHz clock and processes two symbols per pair in every enabled cycle. The
RTL is SystemVerilog, with the testbench, reference models and scripts that
build, lint and test it.

```
 DAC words ──┬──► history store (SRAM per pair) ──► window streams, LMS regressor chains ──► placer
             ├──► dense echo (192 taps per pair) ──┐
             ├──► NEXT bank (12 x 96 taps) ────────┼─► replica sum ─► select, interpolator ────┐
             └──► window engines (5 x 24 per pair) ┘                                           │
 ADC words ─► offset, clip ─────────────────────────────────────────────────────────────► (−) ─► gain/AGC ─► FFE (24)
     ─► tentative slicer + DFE (16) ─► deskew ─► (− FEXT, 12 x 16 taps) ─► fold, final slicer, soft scaling ─► lane crossbar ─► soft out
                  └─► decision lines ─► FEXT bank            link monitor (MSE, margin, skew, lanes) ─► DESKEW, LANE_MAP
 slicer and residual errors ─► shared LMS engine ◄──► every coefficient        APB4 ─► registers, sequencer
```

## Features

Built and tested:

- Four pairs end to end at 10G, 5G and 2.5G: ADC input, offset loop (silent,
  echo-only and crosstalk states, held from the equalizer state on), clip
  detection with a per-pair window, offset and replica subtraction in one
  stage, digital gain with an AGC that sums every sample of a frame, 24-tap
  two-parallel FFE, tentative PAM2 slicer with a 16-tap speculative DFE,
  PAM16 data mode with the modulo-32 fold, deskew, FEXT subtraction, soft
  scaling, hard decisions and the lane crossbar.
- Dense echo canceller (192 taps per pair) and NEXT bank (12 paths of 96 taps)
  on one two-parallel fast-FIR block with radix-8 recoded graded coefficients
  and a registered H0+H1.
- Floating echo windows: five 24-tap engines per pair (four active, one
  shadow) fed by the history streams at start lags up to 1,000, manual
  placement, copy and clear, and hitless moves by shadow adaptation and a
  swap at a frame boundary, with the shadow error formed through copies of
  the pair's origin select, interpolator, gain and FFE.
- Window placer: correlation energy search over the span in passes of 32 bin
  pairs, the four strongest uncovered bins, direct placement in the
  echo-only and crosstalk states and shadow moves from the equalizer state
  on, with two-level hysteresis and hold counts.
- FEXT bank: 12 paths of 16 taps on the other pairs' unfolded tentative
  decisions taken before deskew, held at zero until data mode, trained for a
  dwell and then tracked.
- Link monitor: MSE and SNR margin per pair, and skew and pair-swap detection
  from the partner's training PRBS with auto-apply of DESKEW and LANE_MAP.
  The two ends train on different degree-15 polynomials by role (a
  preferred pair), and the detector correlates against the partner's, chosen
  by CTRL.MASTER.
- Transmit history store: one single-port SRAM per pair behind a RAM wrapper,
  six read streams with forwarding, and the decimated LMS regressor chain.
- Shared LMS engine: partial update (every tap once per 16 symbols), the step
  size applied once per pair, class and parity to the broadcast error so that
  a lane holds no shifter, leakage at a fixed shift on one visit in 2^n of a
  tap from a shared cycle count, saturation, dithered rounding from per-pair
  Galois LFSRs advanced eight steps per cycle, freezes, and the coefficient
  access channel for APB indirect access to every class. From the equalizer
  state on, each pair passes its canceller and shadow errors through the
  time-reversed FFE at 6-bit coefficients, two frames later, and the
  regressor chain is lengthened by formula to match.
- APB4 register file, cadence generator for all three rates, training
  sequencer (silent, echo-only, crosstalk, equalizer, DFE-export, data and
  fast retrain) with
  commands, dwell timers and scheduled transitions, and a C register header
  (`sw/apd_regs.h`).
- Timing recovery: Mueller-Muller detector on both symbols of every pair,
  second-order loop with power-of-two gains and an integral gain 8 times
  higher in training, moving the PI code by at most one code per frame,
  manual step and freeze, slave (both paths, FFE precursor taps held while
  the loop runs) and master (integral held) modes with loop gains per role,
  and on the master the unwrapped phase count with a reference that walks a
  sixteenth of a code per step, the whole-symbol select of the replica sums
  (origin up to 4 symbols either way), an 8-tap polyphase interpolator whose
  coefficients are interpolated between the rows of a generated constant
  table (`scripts/gen_interp_table.py`) and the matching offset of the
  canceller LMS schedule. The slave holds data mode at +-100 ppm from 1 to
  100 m, and the master follows a ramp across the code wrap at the data-mode
  drift that the specification derives; faster master phase moves against a
  strong echo still cost symbols (known issues).
- Save store and fast retrain: one set per mode in a 256 x 256 SRAM behind the
  RAM wrapper (every coefficient, window lags by role, gain, offset, deskew,
  lane map and the timing state with the reference's sub-code bits), saved
  as a snapshot in 15 to 32 frames and restored at frame boundaries, with
  the reference walk held while a transfer is pending, the fast-retrain state (state 6) with its
  cadence change and dwell, bank valid bits, the empty-bank error and the
  aborts on reset.

## Layout

| Folder | Content |
|---|---|
| `rtl/` | RTL, one module per file, with `apd.f` (synthesis) and `apd_sim.f` (simulation) file lists |
| `dv/` | unit testbenches, reference models, top-level testbench, tests and the mutant table |
| `doc/` | functional specification, interface datasheet, test plan, design review |
| `syn/` | synthesis and elaboration scripts, and the layout config and SDC in `syn/pnr/` |
| `sw/` | C register header |
| `scripts/` | test runner, mutant, synthesis, layout report and gate-level scripts |

## Use

The tools are Verilator 5.052, slang, Yosys 0.69 with read_slang and, for
synthesis, the OpenROAD flow with ASAP7.

| Command | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the synthesis and simulation builds |
| `make elab` | Yosys elaboration, fails on a latch, loop, undriven or multiply driven net |
| `make test` | unit tests, top-level tests at reduced size and the target measurements at full size |
| `make synth` | synthesis on ASAP7, area per canceller tap and timing in `build/synth/area.txt`; `SYN_UNITS` selects rows of `syn/units.txt` (outside CI) |
| `make pnr` | OpenROAD flow on ASAP7 unit by unit at reduced size from `syn/pnr/config.mk` and one SDC; slack per corner, area, utilisation and DRC in `build/pnr/pnr.txt`; `PNR_UNITS` selects units (outside CI) |
| `make gatesim` | gate-level run in Icarus of the synthesized fast-FIR filter (32 taps) and a small LMS engine, from unknown flop values, against vectors written by their unit tests (outside CI) |
| `make mutants` | runs the mutant table `dv/mutants/mutants.tsv` against the unit tests |
| `make formal` | SymbiYosys proofs at small sizes in `dv/formal/`, each also a concurrent assertion in its module |
| `make top_<test>` | one top-level test of `dv/tb/tests.txt` by name on the reduced-size build |
| `make coverage` | line and branch coverage of `rtl/` and the test plan's cover points over the reduced-size tests (outside CI) |
| `make widths` | largest canceller coefficient per 16-tap block over the channel class against the graded widths (outside CI) |

CI runs `.ci/run`, which installs ccache if it is missing and calls
`make lint`, `make elab`, `make formal`, and `make test` together with
`make mutants`. The mutant builds share a compiler cache under
`build/ccache`, because each differs from the baseline in one module. They
build at -O0, except the LMS unit test, whose run is over four times as long
at -O0 and which builds at -O1 as in the baseline.
`make coverage` needs lcov (Debian package `lcov`).

## Measured Results

The figures below were measured on this tree. Each names the make target
that produced it.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, ADC word to soft symbol at 10G, deskew 0 | at most 20 cycles | 12 cycles | `make targets` (latency) |
| Latency at 10G with the maximum deskew of 16 symbols | at most 20 cycles | 20 cycles | `make targets` (latency) |
| Convergence from cold start at 1, 30, 60 and 100 m, full size | under 400,000 symbols per pair | every pair within 1 dB after at most 304,518, 226,694, 218,502 and 234,886 symbols, 0 symbol errors in 199,477 symbols per pair at each length | `make targets` (convergence_1m to convergence_100m) |
| Accuracy against the real-valued model, 100 m, full size | within 0.5 dB | block 36.72 to 38.47 dB, real-valued model 36.25 to 38.18 dB, loss -0.61, -0.47, 0.39 and -0.24 dB on pairs 0 to 3 (seed 1, partner start drawn); met | `make targets` (accuracy) |
| Cold start with windows placed by the placer, 100 m, full size | none | converged in 252,166 symbols, 0 symbol errors in 63,527 data symbols per pair | `make targets` (window_cold_start_full) |
| Graded widths against the channel class (480 channels) | 6 dB headroom per block | every block of the dense echo, NEXT and the windows keeps 6 dB or more after NEXT block 0 and the windows were widened; see the specification, Graded Widths | `make widths` |
| Canceller area per tap, full size, with the LMS engine and the save store in proportion | under 1,800 NAND2-eq | 2,092.7 NAND2-eq per tap over 2,496 taps with the radix-8 filters, the shifter-free lanes, the back-filters inside the LMS engine and the shadow copies of the origin select and interpolator in the window pairs; 2,064.6 before the shadow copies and 1,995.5 before the back-filters; missed (known issue) | `make synth` |
| LMS engine, full size | lane within 850 NAND2-eq | 644,714 NAND2-eq over 368 lanes with the four pairs' back-filters and the FFE precursor hold, 1,752 per lane (458,642 and 1,246 without the back-filters); a 16-bit lane alone 819.3, lanes of 14 to 16 bits and the DFE lane within 850, 17 and 18-bit, window, FFE and FEXT lanes 866 to 962; 529.4 ps of slack | `make synth` (SYN_UNITS=lms_engine lms_lane) |
| Fast-FIR filters of their own, full size | none | 1,517.4 (dense echo), 1,412.9 (NEXT) and 1,734.2 (window) NAND2-eq per tap with radix-8 rows, the three below column 8 rounded to even, and 750.0, 754.0 and 989.7 ps of slack; the radix-4 rows before measured 1,676.7, 1,572.2 and 1,844.2, and radix-8 with exact rows and one rounding per tap 1,761.5, 1,657.1 and 1,952.0 (specification, Area) | `make synth` (SYN_UNITS=ffir_echo ffir_next ffir_window) |
| Setup slack at 2.5 ns, slow corner, before placement, every distinct module at full size | no negative slack | every module meets it; the smallest slacks are the FEXT path (75.1 ps), the receive pair with the summed AGC (164.0 ps, i_phi to the gain), the window pair with the shadow copies (191.2 ps, 818.4 ps between its own registers), the replica with the interpolators (233.7 ps), the LMS engine with the back-filters (529.4 ps) and the timing unit with the interpolated coefficients (555.9 ps), and the window replica sum across the window pair and the replica 87.3 ps | `make synth` |
| Save store, full size | none | 155,602 NAND2-eq with its three fakeram7_256x256 macros, 1,040.7 ps of slack | `make synth` (save_store) |
| Fast retrain from 10G to 5G, state 6 entry to data mode, reduced size | T + DWELL frames, 8 (T + DWELL) enabled cycles (specification) | 504 enabled cycles, 1,008 clock cycles at 5G (T = 15, DWELL = 48); first data symbol checked after the 512-symbol settling guard 1,535 clock cycles after the entry, and 0 symbol errors in 11,473 symbols per pair | `make test_top` (retrain_10g_5g) |
| Mutants killed (deliberate one-line faults, each on a copy) | all, at most two waived | 71 of 72 killed in the CI rehearsal of this tree and M52 waived (equivalent by construction, `dv/mutants/waivers.txt`). Rows M76 to M81 were drawn for the back-filter, the radix-8 filter and the summed AGC, and M16 left the table because the radix-8 recode removed its line. No rows were drawn for the lines that the sub-code walk, the shadow copies and the FFE precursor hold added; the rows of those files still apply to their old lines | `make mutants` |
| Formal proofs at small sizes | every proof passes | 12 of 12 unbounded proofs pass (access channel progress, write and read, save store, register file response and no effect on error, empty-bank restore, data-mode fold, window hold while an access is pending, PI code step, reference walk step by k-induction, LMS lane saturation), 0 to 39 s each with 2 jobs beside the CI builds | `make formal` |
| Gate-level run from unknown flop values, ASAP7 cell models in Icarus | every output and control flop known after reset, results equal to the unit test | fast-FIR echo filter at 32 taps with radix-8 rows (1,967 flops): 0 mismatches in 14,409 checks, 924 flops unknown in the first cycle after reset and every flop known from 220.5 ns. LMS engine at 16 and 16 taps with the back-filters and the FFE precursor hold (15,103 flops), first 2,100 clocks of its environment: 0 mismatches in 2,100 checks, 7,504 flops unknown in the first cycle after reset and every flop known from 941.0 ns except the 2,325 save registers, which the unit test never loads and which are known after one save capture at the end (known issue). Run on this tree, about 20 minutes for both units beside other builds | `make gatesim` |
| Layout on ASAP7 at 400 MHz, unit by unit at reduced size | every net routed, no DRC violation, no negative setup or hold slack at WC and BC | LMS lane (the shifter-free lane, COEF_W 20): routed, 1,320 cells, 131.7 um2 at 28.7% utilisation, setup 1,090.1 and hold 93.9 ps at WC, 1,441.7 and 50.4 ps at BC, 0 DRC; FEXT path at global route with setup 218.2 and hold 31.0 ps at WC and 1,071.3 and 51.8 ps at BC, its detailed route stopped by the machine's memory limit after 1.5 hours; dense echo filter at 32 taps (50,557 cells) at global route with setup 768.1 and hold 48.1 ps at WC and 1,196.3 and 43.3 ps at BC, its detailed route stopped at 10.9 GB; slicer pair and history store at global route in an earlier run of the flow with no negative slack; the other units not run (known issue) | `make pnr` |
| Coverage of `rtl/`, reduced size, 49 tests of the list | 90% of lines and branches, every cover point | lines 99.8% (3,280 of 3,286), branches 97.0% (2,138 of 2,205), with the SRAM models, the constant functions and the property declarations excluded, and every cover point reached (18 of 18). Taken on the RTL of this tree with the test list of the merge before the last test changes: 48 tests of that list and tim_reset_master, which failed there on its old walk settings (so that run of `make coverage` failed) and was run again on the coverage build of this tree, its data merged with `--merge-only`. The 29 tests that were known failures in that list were not run, among them tim_wrap, tim_drift and the three 100 m slave tests, which pass on this tree. The tests ran for about 85 minutes three at a time beside other builds | `make coverage` |
| CI time on 8 cores, clean clone, empty HOME | about 30 minutes | 1,987 s (33.1 min) for the rehearsal of this tree, with a coverage run at the lowest priority beside it; 54 top-level tests passing and 25 known failures, 7 of 7 target runs passing, 12 proofs passing, 71 mutants killed; over the aim (known issue) | `.ci/run` |

`make synth` maps every distinct module once with the hierarchy kept, two
at a time (`SYN_JOBS`), and multiplies the areas by the instance counts. The
FEXT bank is mapped as 12 instances of its path module. The window replica
sum, which crosses the window pair and the replica, is timed as one path on
the linked unit netlists. A full run takes about 25 minutes on this machine,
most of it in the LMS engine (810 s) and the dense echo filter (409 s).

The area per tap breaks down as follows, in NAND2-eq per counted tap from
the same run: dense echo filters 467, NEXT filters 652, window engines 334,
window pairs and placers 106, history stores 92, FEXT bank 142, the LMS
engine's share with the back-filters 241 and the save store's share 58. The
filters alone come to between 1,413 (NEXT) and 1,734 (window) per tap of
their own, against the 1,200 that the architecture's estimate allows for
multiply-accumulate, coefficient, H0+H1 and multiplexer together.

## Known Issues

Every item below is a known miss, an unbuilt feature or a known weakness.
Failing tests in the list are reported by `make test` without failing it
(`dv/tb/known_failures.txt` gives each reason).

| Item | Reason |
|---|---|
| The accuracy margin rests on one seed | the block meets the target on seed 1 (worst loss 0.39 dB on this tree, 0.16 dB before the back-filter, the summed AGC and the radix-8 rows), where it lost 0.20 to 0.93 dB before the LMS update moved the step onto the error at 12 fraction bits. The real-valued model's own SNR moved by up to 0.19 dB between model-only runs, and negative losses of up to 0.61 dB show the spread of one run. Model-only probes at full size (test plan, Quantizer Probes) found no single dominant quantizer |
| window_cold_start passes at reduced size only at some partner starts | with the LMS update on the error and the partner start fixed, data mode ended with 1,154 symbol errors in 106,972 (limit 1e-3), and at the start drawn for seed 23 it passes (1 error in 26,743 symbols on pair 1). During the 6,000-frame echo-only dwell nothing drifts: the echo taps walk 1.39 to 1.78 LSB rms (at most 4.63) under dithered rounding, flat over the dwell, and the offsets move 12 to 17/64 of a code. The echo residual falls 4 to 8 dB at the entry to the equalizer state in both models, and a doubled equalizer dwell gives 0 errors (see the start-dependent row below) |
| fext_entry, fext_skew and fext_deskew miss their figures | at the partner starts drawn for their seeds, fext_entry gains 0.33 dB (aim 1 dB), fext_skew -0.12 dB and fext_deskew -0.04 dB on this tree (`dv/tb/known_failures.txt`). The earlier loss of 4 to 7 dB on a pair with a far-end skew of 2 was not the far-lane case of the design review: with drawn starts the loss moves to pairs with no skew, so it is the start-dependent training loss below. The specification (FEXT Canceller, Depth Bound) derives the depth that 16 taps on unfolded decisions can reach with the trained equalizers, 19.2 to 28.8 dB on fext_entry's channel; the block's taps reach 3.0 to 14.9 dB and the real-valued model's 6.8 to 18.3 dB, so the shortfall is in adaptation, not in the tap count |
| fext_clip fails its zero-error check | at the partner start drawn for its seed it ends with 29 symbol errors on pair 1 around the clip of pair 0 (317 before the back-filter and the frame-summed AGC); it is one of the start-dependent failures below |
| No single set of reset loop gains serves both roles | the specification gives the gains per role with the firmware flow that loads them: the reset shifts (KP 2, KI 10, training gear 8) with the FFE precursor taps held serve the slave from 1 to 100 m, and the master is programmed with KP 6. tim_half at KP 2 on the master moved the code 30 codes in training and ended with 34,188 data errors before the hold existed, and holding the precursor taps on the master as well left the echo residual of a 100 m half-UI master 1.42 dB (KP 6) and 3.72 dB (KP 2) short of the real-valued model, so the hold is slave-only; the cause at KP 2 is not analysed |
| Master phase moves faster than the walk leave symbol errors (tim_step, tim_step_frame_100m, tim_step_frame_20m) | every run is bit-exact through every step, the half-UI origin change and the code wraps. The reference now walks a sixteenth of a code per step, and the specification (Phase Count and Reference) derives from the tracking step the data-mode dwell (1,024 frames per sixteenth at MU_TRACK 5) and the fastest drift that the data state follows, one code per 16,384 frames (6.1e-5 codes per frame, 0.030 ppm of phase drift). tim_drift ramps across the code wrap at exactly that drift and passes with 0 errors in 1,572,438 symbols per pair, and tim_wrap, tim_step_margin and tim_walk_no_margin pass. The step tests ramp the phase count to 64 at one code per frame or faster, so the reference stays near 0 and the interpolator works near half a UI, where the echo residual is only 10.9 to 16.5 dB below the echo: tim_step_frame_100m makes 44,864 errors in 140,492 and tim_step_frame_20m 28,143, and the frame phase of the TIM_STEP write changes neither count (so the switch of select, fraction and coefficients is aligned, design review T6). tim_step, with the walk stopped at half a UI, makes 7 |
| The master half-UI case of the design review fails (tim_half_ui, tim_half_ui_held) | bit-exact throughout. tim_half_ui moves the phase count to -69 and ends with 64,079 errors in 78,216, the echo residual 2.8 to 6.6 dB below the echo in both models. tim_half_ui_held (loop frozen) now checks the T2 rule of the design review, that the residual of each model stays within 1 dB of its value at the start of the equalizer state, and fails: with the back-filtered error the residual still falls by up to 10.59 dB (real-valued model, pair 3, 28.09 to 17.50 dB below the echo; bit-exact model 32.2 to 35.4 dB falling to 23.1 to 31.5 dB), with the echo and NEXT taps drifting from the channel. tim_half_ui_held_errors keeps the earlier data-error check (72,780 errors in 78,220). Two causes add up there: the training slicer error stays near the signal power for about 12,000 of the 20,000 equalizer cycles and the real-valued FFE ends with a main tap of 0.15 to 0.35, and the testbench takes the partner's timing from the later of the two half-UI samples while both models decide on the earlier one, so the checked alignment is off by a symbol for this case (a testbench weakness, not fixed) |
| The back-filters cost 73 NAND2-eq per canceller tap | one pair's two back-filters (canceller and shadow error) map to 45,518 NAND2-eq with 883.0 ps of slack at the slow corner before placement, 5,700 of it in flops (radix-4 rows on recoded 6-bit coefficients; 56,745 with a plain multiply). Inside the LMS engine they take `make synth` from 1,995.5 to 2,064.6 per tap, which the plan's engine share does not hold. A shorter filter around the FFE main tap or coarser coefficients were not tried. The shadow copies of the origin select and interpolator add 17,106 NAND2-eq per window pair (43,039 against 25,933, `make synth` SYN_UNITS=window_pair, 818.4 ps of register-to-register slack), 27.4 per canceller tap, and the sub-code walk adds 359.4 um2 (about 6,160 NAND2-eq) to the timing unit, which is not counted per tap |
| Master phase moves against a strong echo break the link | retrain_loop, tim_step_margin, tim_walk_no_margin, tim_step_5g, tim_reset_master, tim_wrap and window_cold_start pass on an eased channel, with the hybrid at 30 dB and NEXT at 40 dB, which their names do not say (tim_step fails on the same channel). The default-level cases are tim_step_frame_100m, tim_step_frame_20m and retrain_loop_default. At the default 20 m echo, 16 TIM_STEP codes in data mode already give symbol errors (tim_step at +LENGTH=20: 24,288 errors in 103,916), because the 8-tap interpolator matches a moved echo whose pulse has content above half the symbol rate to only 13 to 25 dB (offline estimate, not simulated), so the master's phase moves rely on the reference walk and on canceller tracking. retrain_loop at the default levels (retrain_loop_default) stops on 2,055 errors after its 113 steps |
| A master whose partner phase sits a tenth of a UI from the training phase misses its residual bound (tim_half_tenth, tim_half_tenth_5g) | both stay bit-exact and stop on the echo residual check against the real-valued model: 0.54 dB above it at 10G and 1.48 dB at 5G (limit 0.5 dB). With the data-mode dwell derived for the sub-code walk the reference stays a code behind the phase count at 10G; before it, the 10G test ended with 126 data errors. The real-valued model's own residual in tim_half is 3.5 dB worse than the bit-exact one (31.48 against 34.96 dB), a gap that predates this tree; not analysed |
| A fast retrain with the reference far from zero ends with symbol errors (retrain_ref_far) | bit-exact, and the checks of design review T7 pass: the reference with its sub-code bits reads 784 sixteenths through TIM_REF in every read while the save and the restore are pending or busy and in every read after the restore header, and the phase count and reference are restored (P 49). The steps, now taken in the equalizer state so that the training walk follows them, still leave the echo residual only 6.4 to 12.6 dB below the echo when the equalizer state ends, so the saved set was trained on a broken link and data mode ends with 25,347 errors in 46,080 |
| The window moves of design review T8 are not shown (window_move_gain, window_move_origin) | the shadow error now passes copies of the origin select, the interpolator (coefficients rounded to 9 bits), the gain and the reduced FFE before its back-filter, and unit_win checks it with origins other than zero. Both tests stay bit-exact and fail as before, because the placer puts the move on another bin: a reflection 30 dB below the reference breaks the data-mode decisions as soon as it arrives and its bins stay among the noise bins (at 40 dB the gain case moves onto the reflection and recovers to 0.18 dB of its SNR, with 1 error). On the master with origin 1 every seed tried (93 to 95) placed the shadow on a wrong bin, with this tree and without the shadow change alike |
| The testbench echo now starts 2 symbols behind L_AFE | the AFE's loop latency is L_AFE + 2 by default, as the interface datasheet asks of a master integration (+AFE_EXTRA=0 restores the old stimulus, and tests that use it say no_margin in their names). On the radix-8 tree before the back-filter and the summed AGC it stopped cover_sat from reaching STATUS.SAT of the DFE class, so cover_sat_no_margin keeps that stimulus; on this tree cover_sat passes with the margin too. tim_walk_no_margin keeps the walked step test's old stimulus, and tim_step_margin runs it with the margin |
| The reset TIM_WALK dwells do not match the reset tracking step | TIM_WALK resets to 1 and 16 frames per sixteenth of a code, which walk far faster than the echo and NEXT track at the reset MU_TRACK of 12, where even the largest 16-bit data dwell leaves a lag of 8.2 sixteenths (specification, Phase Count and Reference). Firmware must program TIM_WALK together with MU_TRACK before the master leaves the crosstalk state, as the tests do |
| The origin delay and the deskew-change rule are not specified together | the timing unit delays the canceller error by the lag origin and the deskew-change rule picks the complement delay per symbol; the model subtracts the origin delay from the aligned index, and no test changes DESKEW while the origin is not zero |
| Model readings not yet compared with the RTL | the placer's hold count, the PLACER_SHIFT sampling and the pass start after an abandon are read differently by the model and the RTL (found by reading, not by a failing test) |
| The fixed-point model leaves the release of the soft reset to the testbench environment | the environment calls the model's datapath reset in the second clock after SOFT_RST is cleared, as the interface datasheet states, so the model alone does not keep that timing |
| reset_soft does not check an output symbol after the soft reset | it stops in the crosstalk state; window_reset covers the release timing |
| Window replica sum adds eight terms in one stage | the path from a window engine's output register through the pair's sum into the replica sum register meets 2.5 ns with 87.3 ps of slack before placement (`make synth`, win_sum), so it is not pipelined; placement may take that margin |
| Bit-exactness is observed at the ports and registers only | the soft symbol has a quarter-unit LSB, so a small internal difference can stay hidden between register reads |
| Layout reached sign-off for one unit only | `make pnr` routed the shifter-free LMS lane (COEF_W 20, 1,320 cells, 28.7% utilisation) with setup and hold slack of 1,090.1 and 93.9 ps at WC and 1,441.7 and 50.4 ps at BC and no DRC error. The FEXT path reached global routing with setup 218.2 and hold 31.0 ps at WC and 1,071.3 and 51.8 ps at BC, but its detailed route was killed by the out-of-memory handler after 1.5 hours at 6.3 GB while other builds ran, with 7,044 violations left in its second pass. One slicer pair and the history store reached global routing with no negative slack in an earlier run (worst setup 129.3 ps, slicer pair at WC; worst hold 16.3 ps) and did not finish detailed routing. The dense echo filter at 32 taps (50,557 cells, 6,149 um2 at 40% utilisation) reached global routing with setup 768.1 and hold 48.1 ps at WC and 1,196.3 and 43.3 ps at BC, and its detailed route was stopped at half of its first pass, at 10.9 GB, to leave memory for the test builds beside it. The save store, the timing unit with the replica and the NEXT and window filters were not run. The four-pair slicer (50,983 cells) and the whole window pair exceed the unit size the flow can route here, so one slicer pair and one window engine stand for them, and the LMS lanes of one pair are represented by one lane |
| CI takes over half an hour | the rehearsal of this tree took 33.1 minutes with eight make jobs, and the last CI run of the tree before it 2,055 s. The seven full-size target runs took 229 to 414 s each, and the 72 mutants, started once the unit tests had passed, ran four at a time to the end; the LMS unit test builds at -O1 for its mutants. tim_drift (768 s), tim_step_margin and tim_walk_no_margin (516 s each) are the longest top-level runs |
| Yosys elaboration in CI runs at the reduced size | full size was run once earlier |
| Coverage is outside CI | the instrumented testbench builds at -O0 in about 4 to 10 minutes and its tests ran for about 85 minutes three at a time on a loaded machine, which the CI time cannot take. The known failures write no coverage data, so the coverage run skips them and their code counts only through the other tests. Constant functions and property declarations are excluded, each span listed by `scripts/coverage.py` |
| Formal proofs leave parts unproved | `make formal` proves the access channel, the save store, the register file, the data-mode fold, the empty-bank restore, the window hold while an access is pending, the PI code step and the LMS lane saturation. The lane proof shows that every write stays in the stored width and that an update moves a coefficient by at most the largest step, not the exact written value, which the lane's own assertion checks in simulation. The window proof takes the pending flag as an input, so how the top level forms it from SAVE_GO, the transfers and window accesses is not proved. The save header words, the SRAM contents and the cadence and reset timing of the harnesses are not proved |
| Canceller area per tap is 2,092.7 NAND2-eq, above the 1,800 target | `make synth` gives 2,092.7 per tap on this tree, 2,064.6 before the shadow copies of the origin select and interpolator and 1,995.5 before the back-filters, against 2,178.9 before the shifter-free lanes and the radix-8 filters. The fast-FIR filters cost 1,413 to 1,734 NAND2-eq per tap of their own against the 1,100 of the plan's budget, and the LMS engine 1,752 per lane with the back-filters against 850. Clock gates in place of the enable multiplexers of the coefficient, H0+H1 and partial-sum flops would save about 106 per dense echo tap and 99 per NEXT tap, about 78 per counted tap for those two filters (a copy with gated clocks measured 110.2 and 103.5 less, less one 4.5 NAND2-eq clock gate per coefficient register), and about 63 per lane (estimate from the breakdown); they are not built, so the T9 checks are not needed yet. Even with them the sum stays near 1,950. Yosys and abc map no adder cells, so every carry-save stage is built from XOR and majority gates |
| Dither fields of lanes k and k + 4 of a pair are equal in one cycle | one 32-bit state gives four distinct bytes; the LMS unit test checks neighbouring lanes and successive values of one tap |
| Training tests end data mode with symbol errors at some partner starts | since the testbench draws the relative start of the two ends over the whole period, tim_half (17 errors), tim_half_2g5 (1), t5_far_in_span (2,953), t5_master_in_span (135), mon_skew_swap (14), fext_clip (29) and window_move (the reflection at lag 591 not under a window after the swap) fail at the starts drawn for their seeds, bit-exact throughout. cold_start_long and tim_half_5g, which failed at their drawn starts before, pass on this tree. tim_half_2g5 passed before the echo margin, the radix-8 rows and the frame-summed AGC and fails with them, so it is a regression of this tree. The AGC now sums all 16 samples of a frame, and the tests program it at its reset shift of 8. At the shift of 5 that the tests used before, the summed AGC spread four alike pairs from 1,789 to 3,149 (cold_start_long, 1,382 errors), and the pair of lowest gain made the errors with its FFE main tap still rising; at the shift of 8 the same test passes. With one polynomial at the same start cold_start_long failed too, so the role polynomials are not the cause. An FFE main tap started from the gain is not built |
| Leakage breaks the link (cold_start_leak, cold_start_leak_every, cold_start_leak_canc) | all three stay bit-exact, and the real-valued model on its own reference link reaches the same SNR within 0.05 dB, so the losses are what the specified leak does. On this tree LEAK 14 leaves the 30 m link with 6,002 symbol errors in 61,908, and 2,418 with the leak on the canceller classes alone; LEAK 12 leaves the 5 m link with 43,601. Measured before the back-filter: with the canceller leak alone the echo residual falls from 40.9 dB to 21.6 dB below the echo, because the leak outweighs the canceller tracking step of the test, and with the leak on the FFE and DFE only the SNR falls from about 43 dB to 29 dB with no error |
| LMS rounding has a mean of about -0.002 LSB per update | the LMS unit test measures -0.00214 LSB in every environment against its bound of 0.0033, which counts one independent sample per dither byte; with one sample per update the bound was 0.0011 and the check failed. The RTL matches the model bit for bit, so the mean comes from the dither values or from updates that share a dither byte; the cause is not proved |
| The LMS engine module has 902 lines | `rtl/lms/apd_lms_engine.sv` grew past the 600 lines of logic at which a module is split, with the error scales, the leak flags and the regressor select of the back-filtered error; it is not split yet |
| The gate-level LMS run covers the start of the soak only | `make gatesim` replays on the LMS engine at 16 and 16 taps the first 2,100 clocks of its unit environment with every cycle enabled, which hold the reset, the flush, 251 frames of updates and accesses, the second reset and 6 more frames. The rest of the soak, the directed scenarios, the other enable modes and the full-size engine are not run at gate level, and the FEXT, save and restore inputs stay at zero as in the unit test. The 2,325 save registers (o_save_word and the captured window and FEXT values) have no reset and stay unknown until the first save capture, although o_save_word is an output. It is qualified by o_save_valid, which is reset. The replay asserts one capture after the vectors to show that they become known, and their values are not compared |
