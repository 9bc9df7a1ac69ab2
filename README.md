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
     ─► tentative slicer + DFE (16), training reference ─► deskew ─► (− FEXT, 12 x 16 taps) ─► fold, final slicer, soft scaling ─► lane crossbar ─► soft out
                  └─► decision lines ─► FEXT bank            link monitor (MSE, margin, skew, lanes) ─► DESKEW, LANE_MAP
 slicer and residual errors ─► shared LMS engine ◄──► every coefficient        APB4 ─► registers, sequencer
```

## Features

- Four pairs at 10G, 5G and 2.5G on one datapath with a clock-enable cadence:
  offset loop, clip detection, digital gain with a frame-summed AGC, 24-tap
  FFE, tentative PAM2 slicer with a 16-tap speculative DFE, PAM16 data mode
  with the modulo-32 fold, deskew, FEXT subtraction, soft scaling, hard
  decisions and the lane crossbar.
- Dense echo (192 taps per pair), NEXT (12 paths of 96 taps) and five 24-tap
  floating echo windows per pair on one two-parallel fast-FIR block with
  graded radix-8 coefficients, all fed from one SRAM history store per pair.
- Window placer with an energy search over the span and hitless moves by
  shadow adaptation and swap.
- FEXT bank of 12 paths of 16 taps on the other pairs' unfolded decisions.
- Shared LMS engine: every tap once per 16 symbols, step on the broadcast
  error, dithered rounding from Galois LFSRs, leakage, saturation, and the
  coefficient access channel. Canceller errors are back-filtered through the
  time-reversed FFE.
- Timing recovery: Mueller-Muller detector, second-order loop, master and
  slave roles, PI code, and on the master a phase count with a sub-code
  reference walk, whole-symbol origin select and interpolated replicas.
- Link monitor: MSE, SNR margin, skew and pair-swap detection with
  auto-apply.
- Training sequencer with dwell timers, commands and schedules; training
  reference locked to the partner's PRBS; readiness rule for the equalizer
  state; canceller gate on the MSE.
- Save store with one coefficient set per mode and fast retrain.
- APB4 register file with a C header (`sw/apd_regs.h`).

## Layout

| Folder | Content |
|---|---|
| `rtl/` | RTL, one module per file, with `apd.f` (synthesis) and `apd_sim.f` (simulation) file lists |
| `dv/` | unit testbenches, reference models, top-level testbench, test lists and the mutant table |
| `doc/` | functional specification, interface datasheet, test plan, design review |
| `syn/` | synthesis, elaboration and layout scripts and settings |
| `sw/` | C register header |
| `scripts/` | test, mutant, synthesis, layout and gate-level scripts |

## Use

The tools are Verilator 5.052, slang, Yosys 0.69 with read_slang, SymbiYosys
and, outside CI, the OpenROAD flow with ASAP7 and Icarus Verilog.

| Command | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the synthesis and simulation builds |
| `make elab` | Yosys elaboration, fails on a latch, loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs at small sizes |
| `make units` | unit tests at reduced size (`make units_full` adds the full-size LMS and fast-FIR environments) |
| `make test_top` | top-level tests of `dv/tb/tests.txt` at reduced size |
| `make targets` | target measurements of `dv/tb/targets.txt` at full size |
| `make test` | `units`, `test_top` and `targets` |
| `make mutants` | the mutant table `dv/mutants/mutants.tsv` against its tests |
| `make test_long`, `make targets_long`, `make sweep` | runs outside CI: the long directed tests, the other target runs, the partner-start sweep |
| `make synth` | ASAP7 synthesis, area per canceller tap and slack per module |
| `make pnr` | OpenROAD layout of every block, whole, at a reduced size or unit by unit as `syn/pnr/units.txt` gives, one unit at a time |
| `make gatesim` | gate-level runs in Icarus from unknown flop values |
| `make coverage` | line, branch and cover-point coverage (needs `lcov`) |
| `make widths` | coefficient widths against the channel class |

CI runs `.ci/run`, which installs ccache if it is missing and runs the steps
below, each printing its time. The full-size build and the target runs go
beside the other steps on any number of CPUs.

| Step | What it runs | Time on 4 CPUs | Time on 2 CPUs | Time on 6 CPUs |
|---|---|---|---|---|
| checks | `make lint elab formal` | 278 s | 329 s | 198 s |
| tb_full | full-size top-level build | 977 s, beside checks and units | 1,434 s, beside checks and units | 489 s, beside checks and units |
| targets | `make targets` | 233 s, beside units and tb | 443 s, beside units and tb | 112 s, beside units |
| units | `make units` | 831 s | 1,155 s | 427 s |
| tb | reduced-size top-level build | 314 s | 500 s | 176 s |
| test_top | `make test_top` | 645 s | 783 s | 273 s |
| mutants | `scripts/run_mutants.py` | 1,138 s | 1,449 s | 611 s |
| total | | 3,206 s (53.4 minutes) | 4,216 s (70.3 minutes) | 1,685 s (28.1 minutes) |

Each column is from `.ci/run` on a clean clone with an empty HOME, pinned
by taskset. The four-CPU run is of this tree, on CPUs 4 to 7 beside a
layout on CPUs 0 to 3. The two-CPU and six-CPU runs are of the tree before
the COEF_DATA access rows at a restore's start and the master rows near
half a UI, on CPUs 2 and 3 and on CPUs 0, 1 and 4 to 7, with the six-CPU
run beside the first 28 minutes of the two-CPU run.

A mutant row of the LMS test first builds only the 2.5G environment at 16
and 16 taps (`dv/unit/lms/mutant_flags`, `make unit_lms_mutant`) and stops at
the first mismatch (`+stop_first`). Only a row that this environment leaves
alive runs the whole LMS test. The CI run of the whole test is unchanged.

The window test builds with loops left rolled and modules not inlined,
because inlining its clock task with the loops unrolled at every call gives
about 160 MB of C++ against about 22 MB. That build takes about a sixth of
the time, and the test runs about 15 % longer. The placer test stops at its
first mismatch under `+stop_first`.

## Measured Results

Each figure names the make target that measured it.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, ADC word to soft symbol at 10G | at most 20 cycles | 12 cycles at deskew 0, 20 at the maximum deskew of 16 symbols | `make targets` (latency) |
| Convergence from cold start, 100 m, full size | under 400,000 symbols per pair | 234,886 symbols, every pair within 1 dB of its steady state over the run's whole data interval | `make targets` (convergence_100m) |
| Convergence at 1, 30 and 60 m, full size | under 400,000 symbols per pair | 304,518, 226,694 and 218,502 symbols (earlier tree, not rerun) | `make targets_long` |
| Accuracy against the real-valued model, 100 m, full size | within 0.5 dB | worst loss 0.39 dB over the four pairs (seed 1) | `make targets` (accuracy) |
| Cold start with placer windows, 100 m, full size | none | 252,166 symbols, 0 errors in 63,527 per pair (earlier tree, not rerun) | `make targets_long` |
| Canceller area per tap, full size | under 1,800 NAND2-eq | 2,092.7 on an earlier tree (missed); the FEXT path is now 572.6 smaller (27,769.7) and the FEXT lane 33.5 smaller (927.5), about 2.8 less per tap, and the readiness gate adds 5,332 to the LMS engine (650,046), about 2.1 more per tap; a full run was not made | `make synth` |
| LMS lanes alone | 850 NAND2-eq each | 768.8 (DFE) to 963.5 (20-bit echo); the 17, 18 and 20-bit, window (926.5), FFE (951.8) and FEXT (927.5) lanes miss | `make synth` (lane_*) |
| Slicer with the training reference | 2.5 ns, slow corner, before placement | 82,322 NAND2-eq (80,099 before), 371.6 ps of slack, 832.6 ps between registers | `make synth` (slicer) |
| Setup slack of every module, before placement | no negative slack | met on earlier trees; the units changed since meet it: FEXT path 81.2 ps, slicer 371.6 ps, LMS engine 450.8 ps, register file 576.3 ps (earlier trees), the rx pair 166.4 ps (the AGC update into the gain fraction), sequencer 770.7 ps and top 1,884.2 ps on the tree before the geared acquisition, and on this tree the timing unit 506.3 ps (945.9 ps between registers) and the replica 188.9 ps | `make synth` (SYN_UNITS="rx_pair sequencer timing top", then SYN_UNITS="timing replica") |
| Training reference lock | none | every pair locks 2 windows after the entry to the retrain state, and after a jump of the partner's sequence the lock is lost and regained in 1 to 2 windows | `make test_top` (ref_retrain, ref_jump) |
| Lock on a checked history | none | at 7.27 mismatches per 256-symbol window (LOCK_LEVEL 8) 64 locks, each at a window end with a run of 15, none lost at the next window end, 10 window ends refused by the run alone; no lock on decisions of a clip window | `make test_top` (ref_lock_max_rate, ref_lock_after_clip) |
| Canceller gate | none | canceller taps move 8.1 to 12.1 times more at the full step than gated | `make test_top` (gate_step) |
| Fast retrain 10G to 5G | T + DWELL frames | 1,008 clock cycles at 5G (T = 15, DWELL = 48), 0 errors after the settling guard | `make test_top` (retrain_10g_5g) |
| Fast retrain on a slave, partner at 100 ppm, reduced size | 0 errors after the retrain | 0 errors after the settling guard at +100 and -100 ppm, 100 to 600 frames between save and retrain, DWELL 48 and the reset DWELL, and 10G to 5G; after a soft reset with state 6 commanded at the end of the flush or 6 frames later, 0 errors at DWELL 48 and the reset DWELL, the phase 4.4 to 6.0 codes from lock after the restore and within 1 code at the end; a wait of 7 frames at the reset DWELL makes 1 error (a limit row); after 160 frames of inverted detector, 0 errors; TIM_INTEG ends within 1,500 of the offset | `make test_top` (retrain_slave_*) |
| Fast retrain on a slave, partner at 100 ppm, full size | 0 errors after the retrain | 0 errors after the settling guard at DWELL 48, the reset DWELL and 10G to 5G, with the loop coasting through the 32-frame restore, and after a soft reset at DWELL 48 and the reset DWELL (4.9 codes from lock after the restore, within 1 code at the end); TIM_INTEG -13,521 to -13,959 after the retrain against -13,422 for the offset | `make targets` (retrain_slave_full_*) |
| Slave cold start at 100 ppm on the clean far end | error-free data at every phase | 0 errors in 22,196 symbols at 0, 1/4, 1/2 and 3/4 UI, gains within 1 % of the far-end level | `make test_top` (agc_slave_*) |
| Master cold start at KP 6 on the clean far end | error-free data at every phase | with the partner 0 to 7/8 UI away, 0.49 to 0.501 UI among them, the master ends the equalizer state within 4 codes of the partner's centre, with gains of 2,049 to 2,061 and 0 errors in 24,000; at 0.49 to 0.51 UI it ends 2 to 3 codes off, at both sizes on the rows' seeds and a second seed at 1/2 UI | `make test_top` (agc_master_*), full size by the rows' plusargs |
| Master cold start at 3/8, 1/2 and 0.501 UI, full size | error-free data | the master ends the equalizer state 2, 3 and 3 codes from the partner's centre, gains 2,057 to 2,061, 0 errors in 24,000 at each phase | `make targets` (agc_master_full_3eighth, agc_master_full_half, agc_master_full_0501) |
| Top-level tests, reduced size | every test passes or is a listed known failure | 108 pass and the 26 known failures end on their recorded failure line alone | `make test_top` |
| Long directed test | passes | tim_drift passes: 0 errors in 1,048,150 symbols per pair across the code wrap both ways at the stated drift | `make test_long` |
| Mutants (deliberate one-line test bugs on copies) | every row killed, at most two waived | 84 of 87 rows killed; M52 and M95 waived, M91 proved equivalent with eqy | `make mutants` |
| Formal proofs at small sizes | every proof passes | 14 of 14 pass, 1 to 87 s each, the training lock (lock) and the readiness rule (ready_timeout) among them | `make formal` |
| Graded widths, 480 channels | 6 dB headroom per block | met for every block (earlier tree) | `make widths` |
| Gate-level from unknown values, Icarus | control flops known after reset, results equal | fast FIR at 32 taps: 0 mismatches in 14,409 checks; LMS engine at 16 and 16 taps: 0 in 2,100 (earlier tree, not rerun) | `make gatesim` |
| Layout on ASAP7 at 400 MHz | routed, no DRC, no negative slack at WC and BC | on this tree the timing unit (apd_timing with one pair of the replica, 58,553 cells) is routed with 248.4 and 77.5 ps of setup and hold slack at WC, 1,160.6 and 50.0 ps at BC, no DRC error and no unrouted net; the receive pair at 10 FFE taps (46,187 cells) is routed with 317.6 and 70.5 ps at WC and 1,256.1 and 46.7 ps at BC; the cadence, LMS scheduler, step scale, LFSR and the FFE, DFE, window and FEXT lanes are routed and met, the least slack 583.9 ps of setup (step scale, WC) and 50.5 ps of hold (BC); nine more units reach global route with positive slack (known issue); the LMS lane, dense echo, NEXT and window filters, FEXT path, slicer pair, history store, save store, monitor and register file were routed and met on an earlier tree | `make pnr` |
| Coverage, reduced size | 90 % of lines and branches, every cover point | 99.8 % lines, 97.0 % branches, 18 of 18 cover points (earlier tree, not rerun) | `make coverage` |
| CI time | about 30 minutes | 3,206 s (53.4 minutes) on four CPUs beside a layout on the other four; 1,685 s (28.1 minutes) on six CPUs on the tree before the access and half-UI rows | `.ci/run` pinned to four and six CPUs with taskset |
| CI time, 2 CPUs | under 100 minutes | 4,216 s (70.3 minutes) on the tree before the access and half-UI rows, which add seven top-level rows; not run again on two CPUs | `.ci/run` pinned to two CPUs with taskset |

## Known Issues

Failing tests are listed in `dv/tb/known_failures.txt`, each with the one
failure line it is known for and its reason. They run in CI with the other
tests and count as known failures only when that line is their only failure
message, so any other mismatch, assertion or crash fails CI.

| Item | Reason |
|---|---|
| Canceller area per tap is above 1,800 NAND2-eq | 2,092.7 on the last full `make synth`; the filters cost 1,413 to 1,734 per tap of their own, the FEXT multiply-accumulate alone about 1,310 per FEXT tap with the XOR and majority gates the flow maps, and clock gates, coarser rounding columns, fewer stored fraction bits and the back-filter removal are not built |
| Several LMS lanes are above 850 NAND2-eq | the 17, 18 and 20-bit echo, window, FFE and FEXT lanes map to 866 to 964; a 20-bit lane without any enable multiplexer still maps to 880 |
| The training reference, readiness rule and canceller gate are off at reset | with them on at reset, GATE_MSE at the READY_MSE level holds a pair with a strong echo at the gated step (tim_half_5g: 20 errors on pair 2, 0 with the gate off), and the accuracy loss on pair 2 is 0.63 dB because neither model has settled by the end of the equalizer dwell (0.18 dB with the dwell doubled); firmware enables them before the equalizer state, as the interface datasheet describes |
| The readiness level READY_MSE resets to 16,384, a PAM16 SNR of 25.3 dB | zero symbol errors over the tests' data intervals needs about 33 dB, which a level of 2,048 gives with 1.1 dB of margin; with that level and GATE_MSE at 16,384 both ref_start rows at 100 m pass on a branch that was not merged, because it needs the working reset values |
| The partner-start sweep at 100 m fails | the two CI rows at 100 m (ref_start) fail on seed 130; `make sweep` was not rerun on this tree |
| Clock gates are not in the filters | not built on this tree |
| M95 survives | its logical shift gives a line index near -2^31 for the taps after the main tap, which reads X in four-state simulation, but Verilator cuts the index to the line's address bits and reads the same entry, so no test here can see it; waived |
| Known failing tests | 26 tests, each with its current reason in `dv/tb/known_failures.txt`; most are start-dependent training losses, FEXT depth, master phase moves at or beyond half a UI or faster than the stated drift, window moves onto a 30 dB reflection, and leaks outside the usable range |
| The master's geared acquisition assumes all four pairs in TIM_CTRL.PAIRS | the knee is set for the sum of four pairs, so with fewer the master acquires at the plain KP 6; not tested (design review N3) |
| A master acquiring far from its echo-training phase on a channel with echo leaves the cancellers behind | probes of tim_half at 30 m with the partner 3/8 UI away made 26 to 697 errors on six seeds (317 to 1,679 before the geared acquisition), and at 100 m 1/8 UI away every seed failed in both trees, with the echo residual up to 1.42 dB short of the real-valued model; outside CI (design review N4) |
| tim_half at 100 m fails on about half of other seeds | probes on 20 further seeds failed on 9 with the geared acquisition and on 10 before it, with tens of errors each, the start-dependent training loss; CI runs seeds 52, 70 and 71 |
| The master's reopened AGC windows were not compared against the first window alone at 100 m | their fine updates average the level over about 256 frames, and tim_half_5g and tim_half now pass, but the equalizer-state MSE and the time to readiness were not measured against a first-window-only run (design review R4) |
| The quarter-UI slave case does not show its gain error on the clean far end here | with the second window off, the quarter-UI row ends at 2,057 to 2,062 and the half-UI row at 2,134 to 2,149; every agc_slave row fails on the model comparison against the design without the second window |
| The eight-phase agc_slave rows of `make test_long` were not run | CI runs four phases |
| A slave's fast retrain after a soft reset must be commanded before the flush ends | the code stands through the reset, the flush and any wait in the silent state, 0.205 codes per frame at 100 ppm; waits of up to 4 frames passed every run, 6 to 8 frames made single errors in some runs (retrain_slave_soft_gap_limit fails with 1), and about 24 frames lose lock (design review K1) |
| A slave's restore takes the saved integrator whatever set it comes from | a set saved in the other role, before lock or with another partner brings a wrong I, as it brings wrong equalizer taps; the specification states that the saved I holds the partner's offset only for a set saved in the data state by a slave in lock on the same link, and no flag checks it (design review K2) |
| The lost-lock test does not show the integrator load | retrain_slave_lost_lock inverts the detector for 160 frames, which moves the phase 4 codes but the integrator only 6 % before the phase runs away, so the old rule passes it too; a stimulus that winds the integrator up with the phase still near lock is not built |
| A slave's retrain to another mode keeps the old mode's code | whether that code names the partner's symbol centres at the new rate depends on how the AFE derives the new sampling clock; the testbench's AFE keeps the fraction of the UI, so no test can show it (design review R2) |
| No test changes DESKEW while the lag origin is not zero | the specification gives the rule, and no test drives it |
| The slicer unit test never enables the fold assertions | its data-mode sweep keeps a non-zero deskew from earlier segments; soft_scale_10g and soft_scale_5g check them at the top level |
| tim_step_frame_100m and tim_step_frame_20m fail on their symbol count | both run with +ERRORS_TO_END, make all 16 TIM_STEP writes bit-exact and end on 44,864 and 28,143 symbol errors in 140,492, which start ahead of the writes at 100 m and in the ramp to 64 codes at 20 m |
| Some timing tests pass on an eased channel | retrain_loop, tim_step_margin, tim_walk_no_margin, tim_step_5g, tim_reset_master, tim_wrap and window_cold_start use the hybrid at 30 dB and NEXT at 40 dB, which their names do not say |
| Convergence at 1, 30 and 60 m and the full-size window cold start run outside CI | CI measures each target once; `make targets_long` was not rerun on this tree |
| tim_drift runs outside CI | 261 s of CPU at the stated drift; `make test_long` |
| Full-size LMS and fast-FIR unit environments run outside CI | CI takes no full-size work but the target runs; `make units_full` was not run on this tree |
| The accuracy margin rests on one seed | three seeds are not run |
| No single set of reset loop gains serves both roles | the specification gives gains per role |
| The reset TIM_WALK dwells do not match the reset tracking step | firmware programs TIM_WALK with MU_TRACK before the master leaves the crosstalk state |
| Placer readings of the model and the RTL differ in three places | the hold count, the PLACER_SHIFT sampling and the pass start after an abandon, found by reading and not by a failing test |
| The model leaves the release of the soft reset to the environment | the environment calls the model's datapath reset in the second clock after SOFT_RST clears |
| reset_soft checks no output symbol after the soft reset | window_reset covers the release timing |
| The window replica sum adds eight terms in one stage | 69.0 ps of slack before placement |
| Bit-exactness is observed at the ports and registers only | the soft symbol has a quarter-unit LSB |
| Layout is not complete on this tree | `make pnr` was not run end to end here, because the detailed routes of the larger units need 6 to 16 GB each and the machine's 24 GB did not hold them beside each other and the test builds; the placer, the LMS origin, access, restore, back filter, window and FEXT units, and the window filter and FEXT path as hard blocks reach global route with positive slack at both corners (least 214.7 ps of setup and 17.7 ps of hold, WC), and their detailed routes were stopped by the memory limit; the slicer, the window pair and the FEXT bank were not run (the window pair passed synthesis, floorplan and macro placement with an abstract of the window filter taken from its global route) |
| Units laid out on an earlier tree were not run again | the LMS lane, dense echo and NEXT filters, slicer pair, history store, save store, monitor and register file; their RTL is unchanged since, apart from an assertion of the register file (the netlist of `make synth` is identical), and the flow's hold repair after the clock tree now allows buffers up to 50 % of the instances against 20 % then |
| The own logic of the LMS engine, its lane array and the top level is not laid out | 6,683, 5,675 and 1,969 cells (`make synth` with their blocks as black boxes); it joins units that are only laid out at reduced sizes or as one of many, so its layout needs every unit around it as a full-size abstract |
| The model starts a save at a boundary where a COEF_DATA slot ends in the same clock | the specification holds that access pending at the boundary, so the save should wait for a later one; no test covers it |
| The lost-frame rule of the master is shown on the clean far end only | it needs every counted error of a frame at one unit or more, which the AGC gives near half a UI; a half-UI partner on a channel with echo was not tested (tim_half_ui stays a known failure), and the squared gear of 64 was chosen by trial |
| agc_master checks the phase before the symbols | a row that misses both ends on the phase line alone; the error counts are in its FIGURE line |
| Coverage runs outside CI | its instrumented build and tests take over an hour; not rerun on this tree |
| Formal proofs leave parts unproved | the lane proof bounds the step rather than the exact value, and the window proof takes its pending flag as an input |
| Dither fields of lanes k and k + 4 of a pair are equal in one cycle | one 32-bit state gives four distinct bytes |
| LMS rounding has a mean of about -0.002 LSB per update | within the unit test's bound of 0.0033; cause not proved |
| The gate-level LMS run covers the start of its soak only | the save registers have no reset and are known after one capture |
