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
  stage, digital gain with AGC, 24-tap two-parallel FFE, tentative PAM2
  slicer with a 16-tap speculative DFE, PAM16 data mode with the modulo-32
  fold, deskew, FEXT subtraction, soft scaling, hard decisions and the lane
  crossbar.
- Dense echo canceller (192 taps per pair) and NEXT bank (12 paths of 96 taps)
  on one two-parallel fast-FIR block with Booth-recoded graded coefficients
  and a registered H0+H1.
- Floating echo windows: five 24-tap engines per pair (four active, one
  shadow) fed by the history streams at start lags up to 1,000, manual
  placement, copy and clear, and hitless moves by shadow adaptation and a
  swap at a frame boundary, with the shadow error formed through a reduced
  copy of the FFE.
- Window placer: correlation energy search over the span in passes of 32 bin
  pairs, the four strongest uncovered bins, direct placement in the
  echo-only and crosstalk states and shadow moves from the equalizer state
  on, with two-level hysteresis and hold counts.
- FEXT bank: 12 paths of 16 taps on the other pairs' unfolded tentative
  decisions taken before deskew, held at zero until data mode, trained for a
  dwell and then tracked.
- Link monitor: MSE and SNR margin per pair, and skew and pair-swap detection
  from the partner's training PRBS with auto-apply of DESKEW and LANE_MAP.
- Transmit history store: one single-port SRAM per pair behind a RAM wrapper,
  six read streams with forwarding, and the decimated LMS regressor chain.
- Shared LMS engine: partial update (every tap once per 16 symbols), leakage,
  saturation, dithered rounding from per-pair Galois LFSRs advanced eight
  steps per cycle, freezes, and the coefficient access channel for APB
  indirect access to every class.
- APB4 register file, cadence generator for all three rates, training
  sequencer (silent, echo-only, crosstalk, equalizer, DFE-export, data and
  fast retrain) with
  commands, dwell timers and scheduled transitions, and a C register header
  (`sw/apd_regs.h`).
- Timing recovery: Mueller-Muller detector on both symbols of every pair,
  second-order loop with power-of-two gains, an integral gain 8 times higher
  in training, moving the PI code by at most one code per frame, manual step and freeze, slave (both paths) and master
  (integral held) modes, and on the master the unwrapped phase count with a
  walked reference, the whole-symbol select of the replica sums (origin up
  to 4 symbols either way), an 8-tap polyphase interpolator from a generated
  constant table (`scripts/gen_interp_table.py`) and the matching offset of
  the canceller LMS schedule. The slave loop does not yet hold data mode on
  a 100 m channel (known issue).
- Save store and fast retrain: one set per mode in a 256 x 256 SRAM behind the
  RAM wrapper (every coefficient, window lags by role, gain, offset, deskew,
  lane map and the timing state), saved as a snapshot in 15 to 32 frames and
  restored at frame boundaries, the fast-retrain state (state 6) with its
  cadence change and dwell, bank valid bits, the empty-bank error and the
  aborts on reset.

## Layout

| Folder | Content |
|---|---|
| `rtl/` | RTL, one module per file, with `apd.f` (synthesis) and `apd_sim.f` (simulation) file lists |
| `dv/` | unit testbenches, reference models, top-level testbench, tests and the mutant table |
| `doc/` | functional specification, interface datasheet, test plan, design review |
| `syn/` | synthesis and elaboration scripts |
| `sw/` | C register header |
| `scripts/` | test runner, mutant and synthesis scripts |

## Use

The tools are Verilator 5.052, slang, Yosys 0.69 with read_slang and, for
synthesis, the OpenROAD flow with ASAP7.

| Command | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the synthesis and simulation builds |
| `make elab` | Yosys elaboration, fails on a latch, loop, undriven or multiply driven net |
| `make test` | unit tests, top-level tests at reduced size and the target measurements at full size |
| `make synth` | synthesis on ASAP7, area per canceller tap and timing in `build/synth/area.txt` (outside CI) |
| `make mutants` | runs the mutant table `dv/mutants/mutants.tsv` against the unit tests |
| `make widths` | largest canceller coefficient per 16-tap block over the channel class against the graded widths (outside CI) |

CI runs `.ci/run`, which installs ccache if it is missing and calls
`make lint`, `make elab`, and `make test` together with `make mutants`. The
mutant builds share a compiler cache under `build/ccache`, because each
differs from the baseline in one module.

## Measured Results

The figures below were measured on this tree. Each names the make target
that produced it.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, ADC word to soft symbol at 10G, deskew 0 | at most 20 cycles | 12 cycles | `make targets` (latency) |
| Latency at 10G with the maximum deskew of 16 symbols | at most 20 cycles | 20 cycles | `make targets` (latency) |
| Convergence from cold start at 1, 30, 60 and 100 m, full size | under 400,000 symbols per pair | every pair within 1 dB after at most 181,638, 181,638, 181,638 and 230,790 symbols, 0 symbol errors in 199,477 symbols per pair at 100 m | `make targets` (convergence_1m to convergence_100m) |
| Accuracy against the real-valued model, 100 m, full size | within 0.5 dB | block 36.92 to 38.50 dB, real-valued model 37.43 to 38.94 dB, loss 0.20, 0.51, 0.93 and 0.43 dB on pairs 0 to 3, missed on pairs 0 and 2 (known issue) | `make targets` (accuracy) |
| Cold start with windows placed by the placer, 100 m, full size | none | converged in 256,262 symbols, 0 symbol errors in 62,743 data symbols per pair | `make targets` (window_cold_start_full) |
| Graded widths against the channel class (480 channels) | 6 dB headroom per block | every block of the dense echo, NEXT and the windows keeps 6 dB or more after NEXT block 0 and the windows were widened; see the specification, Graded Widths | `make widths` |
| Canceller area per tap | under 1,800 NAND2-eq | 1,967.8 NAND2-eq per tap over 2,496 taps before the canceller rounding change, the timing unit and the save store were merged, missed (known issue); worst setup slack at 2.5 ns before placement is 237 ps in the window pair and 309 ps in the LMS engine, and the FEXT path misses by 503 ps (known issue) | `make synth` |
| Fast retrain from 10G to 5G, state 6 entry to data mode, reduced size | T + DWELL frames, 8 (T + DWELL) enabled cycles (specification) | 504 enabled cycles, 1,008 clock cycles at 5G (T = 15, DWELL = 48); first data symbol checked after the 512-symbol settling guard 1,535 clock cycles after the entry, and 0 symbol errors in 11,491 symbols per pair | `make test_top` (retrain_10g_5g) |
| Mutants killed (deliberate one-line faults, each on a copy) | all, at most two waived | 45 of 46 killed, 1 waived (M52, equivalent by construction, `dv/mutants/waivers.txt`); 10 new rows for the timing unit, the save store and the FEXT path; rows M02, M35, M36 and M37 left the table because their lines are gone | `make mutants` |
| CI time on 8 cores, clean clone, empty HOME | about 30 minutes | 1,397 s (23.3 min), with the LMS unit test stopping at its 20th mismatch, the window and placer unit tests built at -O0, and lint and elaboration run beside the builds | `.ci/run` |

`make synth` maps every distinct module once with the hierarchy kept, two
at a time (`SYN_JOBS`), and multiplies the areas by the instance counts. The
FEXT bank is mapped as 12 instances of its path module. The window replica
sum, which crosses the window pair and the replica, is timed as one path on
the linked unit netlists.

## Known Issues

Every item below is a known miss, an unbuilt feature or a known weakness.
Failing tests in the list are reported by `make test` without failing it
(`dv/tb/known_failures.txt` gives each reason).

| Item | Reason |
|---|---|
| Accuracy target missed on two pairs, loss 0.20 to 0.93 dB at 100 m | each canceller row is now rounded to even at column 8, the fast-FIR outputs are exact at 2^-8 ADC code and the replica sum is rounded once, and the real-valued model runs the windows and FEXT lanes as the block does. This took the loss from 2.81 to 3.34 dB down to 0.20 to 0.93 dB, with pairs 0 (0.51 dB) and 2 (0.93 dB) above the target. The rest is not attributed; the dithered LMS rounding walk and the 8-bit error and 4-bit regressor codes are named as candidates but not measured |
| window_cold_start fails its error-rate limit at reduced size | data mode ends with 1,228 symbol errors in 106,972 (1.1e-2, limit 1e-3), while the full-size run (window_cold_start_full) now passes with 0 errors. A plain cold start with a 6,000-frame echo-only dwell, windows left at their reset step and no reflection, ends with 179 errors in 61,908 symbols (cold_start, seed 2), so the long echo-only dwell at the reduced dense span is the cause; it is not found further |
| fext_entry, fext_skew and fext_deskew miss their figures | the worst FEXT path of fext_entry stays 4.9 dB below its FEXT (aim 10 dB). The test channel couples FEXT evenly along the cable, so a skewed path spreads between the victim's and the disturber's timing, and in fext_skew the paths carry too little power for a 1 dB gain (measured -0.08 dB) while the pairs 16 symbols apart leave 3.0 dB outside the 16-tap window. In fext_deskew a far-end skew of 2 symbols on pair 1, 2 or 3 changes that pair's DFE in training and costs it 4 to 7 dB before any FEXT correction, with FEXT at 40 or 60 dB and with echo and NEXT tracking stopped, while the same skew on pair 0 costs nothing (cause not found) |
| fext_clip fails its zero-error check | pair 3 runs at 31.3 dB SNR at reduced size, so one symbol error in the interval counted around the clip of pair 0 is a matter of chance; after the canceller arithmetic change its first error fell inside that interval |
| The slave timing loop does not hold data mode on a 100 m channel | the four tim_slave tests (30 m) now lock at +-100 ppm, and runs of the same test at 1 m and 60 m lock too, but at 100 m the slave makes errors from the first data symbol at +100, 0 and -100 ppm (seeds 62 and 63, +LENGTH=100), with the code running away by up to 2,193 codes. The design before the training gear fails the 0 ppm case as well. With the FFE and DFE held the detector slope at 100 m is normal, so the joint drift of the adapting FFE and the loop is the suspect; not analysed further. No test in the list covers it |
| Master phase steps leave symbol errors (tim_step, tim_wrap, tim_step_walk) | bit-exact through every step, the half-UI origin change and both code wraps. With the walk stopped the interpolator works at half a UI, where it leaves the echo 11.5 dB down on the worst pair, and tim_step makes 10 errors. In tim_wrap the walk hands codes to the cancellers faster than the data-mode tracking relearns them while it lags the phase count by up to 140 codes, and 343 errors follow. With a slow ramp the walk keeps the reference on the phase count, but part of the echo then arrives ahead of canceller lag 0, where no tap reaches it, and tim_step_walk makes 2 errors in 4.2 million symbols. tim_half settles only 4 codes from the training phase, so the half-UI case is not reached there |
| The master half-UI case of the design review fails (tim_half_ui) | bit-exact, and the loop moves the phase count by 63 codes in the equalizer state with the walk keeping the reference within a code of it, but the echo residual of the bit-exact and the real-valued model falls together from 32 dB to about 4 dB below the echo, so data mode fails. tim_half, on the same channel 4 codes from the training phase, passes |
| The origin delay and the deskew-change rule are not specified together | the timing unit delays the canceller error by the lag origin and the deskew-change rule picks the complement delay per symbol; the model subtracts the origin delay from the aligned index, and no test changes DESKEW while the origin is not zero |
| The interpolator's last stage adds eight products and saturates in one cycle | not timed by `make synth` yet; the timing unit and the save store were merged after the last synthesis run |
| The save store's area and timing are not measured | the synthesis script and the area report name only the 64 x 256 macro, so the store's SRAM is not counted, and `make synth` was not run after the store was merged |
| Model readings not yet compared with the RTL | the placer's hold count, the PLACER_SHIFT sampling and the pass start after an abandon are read differently by the model and the RTL (found by reading, not by a failing test) |
| The fixed-point model leaves the release of the soft reset to the testbench environment | the environment calls the model's datapath reset in the second clock after SOFT_RST is cleared, as the interface datasheet states, so the model alone does not keep that timing |
| reset_soft does not check an output symbol after the soft reset | it stops in the crosstalk state; window_reset covers the release timing |
| Window replica sum adds eight terms in one stage | the path from a window engine's output register through the pair's sum into the replica sum register meets 2.5 ns with 187 ps of slack before placement (`make synth`, win_sum), so it is not pipelined |
| Bit-exactness is observed at the ports and registers only | the soft symbol has a quarter-unit LSB, so a small internal difference can stay hidden between register reads |
| Timing is pre-placement only, and `make pnr` is not run | no layout has been run |
| Yosys elaboration in CI runs at the reduced size | full size was run once earlier |
| Coverage, formal and the cover points are not in CI yet | they join once every unit runs at the top level |
| Canceller area per tap is 1,967.8 NAND2-eq, above the 1,800 target | measured before the canceller rounding change (two more columns per row and partial sum) and without the save store. The 12 FEXT paths add 521,280 NAND2-eq. Their 32 plain products stalled the SAT sweeps of the default abc script for over an hour, so the path is mapped with a lighter script (`syn/abc_light.script`), which gives a larger area than the full script would. The units without the FEXT paths came to 1,759 NAND2-eq per tap |
| FEXT path misses 2.5 ns by 503 ps before placement | the deskew offset selects the window, which feeds 16 products and their sum in one cycle (39 failing endpoints, ports at 20 percent of the period, register to register 610 ps of slack). Pipelining the products needs a change to the FEXT stage timing, which is not made |
| Dither fields of lanes k and k + 4 of a pair are equal in one cycle | one 32-bit state gives four distinct bytes; the LMS unit test checks neighbouring lanes and successive values of one tap |
