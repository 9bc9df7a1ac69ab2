# Apus-DSP

Apus-DSP is the receive signal processor of a four-pair 10GBASE-T-class copper
PHY at 10G, 5G and 2.5G (800, 400 and 200 MBd per pair). It runs on one
400 MHz clock and processes two symbols per pair in every enabled cycle. The
RTL is SystemVerilog, with the testbench, reference models and scripts that
build, lint and test it.

```
 DAC words ──┬──► history store (SRAM per pair) ──► LMS regressor chains, window streams
             ├──► dense echo (192 taps per pair) ──┐
             └──► NEXT bank (12 x 96 taps) ────────┴─► replica sum ─► select/interpolator slot ─┐
 ADC words ─► offset, clip ───────────────────────────────────────────────────────────────► (−) ─► gain/AGC ─► FFE (24)
     ─► tentative slicer + DFE (16) ─► deskew ─► FEXT stages ─► fold, final slicer, soft scaling ─► lane crossbar ─► soft out
 slicer and residual errors ─► shared LMS engine ◄──► every coefficient        APB4 ─► registers, sequencer
```

## Features

Built and tested:

- Four pairs end to end at 10G: ADC input, offset loop, clip detection with a
  per-pair window, offset and replica subtraction in one stage, digital gain
  with AGC, 24-tap two-parallel FFE, tentative PAM2 slicer with a 16-tap
  speculative DFE, PAM16 data mode with the modulo-32 fold, deskew, soft
  scaling, hard decisions and the lane crossbar.
- Dense echo canceller (192 taps per pair) and NEXT bank (12 paths of 96 taps)
  on one two-parallel fast-FIR block with Booth-recoded graded coefficients
  and a registered H0+H1.
- Transmit history store: one single-port SRAM per pair behind a RAM wrapper,
  six read streams with forwarding, and the decimated LMS regressor chain.
- Shared LMS engine: partial update (every tap once per 16 symbols), leakage,
  saturation, dithered rounding from per-pair Galois LFSRs, freezes, and the
  coefficient access channel for APB indirect access.
- APB4 register file, cadence generator for all three rates, training
  sequencer (silent, echo-only, crosstalk, equalizer, DFE-export, data) with
  commands, dwell timers and scheduled transitions, and a C register header
  (`sw/apd_regs.h`).

Not built yet (see the known issues): floating echo windows and the placer,
the FEXT bank, timing recovery and the replica interpolator, the link
monitor, the save store and fast retrain.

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

CI runs `.ci/run`, which calls `make lint`, `make elab`, `make test` and
`make mutants`.

## Measured Results

The figures below were measured on this tree. Each names the make target
that produced it.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Latency, ADC word to soft symbol at 10G, deskew 0 | at most 20 cycles | 12 cycles | `make targets` (latency) |
| Latency at 10G with the maximum deskew of 16 symbols | at most 20 cycles | 20 cycles | `make targets` (latency) |
| Slicer SNR in data mode, 100 m, full size | none | 34.7 to 36.3 dB per pair, 0 symbol errors in 119,477 symbols per pair | `make targets` (convergence) |
| Convergence from cold start, 100 m, full size | under 400,000 symbols per pair | pairs 0 to 2 within 1 dB after 210,310 to 234,886 symbols, pair 3 not settled (known issue) | `make targets` (convergence) |
| Accuracy against the real-valued model, 100 m | within 0.5 dB | no valid figure (known issue) | `make targets` (accuracy) |
| Canceller area per built tap (768 echo and 1,152 NEXT taps, LMS share and history store included), ASAP7 | under 1,800 NAND2-eq | 1,668.3 NAND2-eq | `make synth` |
| Whole block area, ASAP7 cells and SRAM macros | none | 228,095 um2 (3.91 M NAND2-eq) | `make synth` |
| Worst setup slack at 2.5 ns, slow corner, before placement | 0 ps or more | +367.7 ps (LMS engine), every module positive | `make synth` |
| Mutants killed (deliberate one-line faults, each on a copy) | 30 of 30, at most two waived | 30 of 30, none waived | `make mutants` |
| CI time on 8 cores, clean clone | about 30 minutes | 2,036 s (34 min), of which the mutants take about 13 min | `.ci/run` |

## Known Issues

Every item below is a known miss, an unbuilt feature or a known weakness.
Failing tests in the list are reported by `make test` without failing it.

| Item | Reason |
|---|---|
| Floating echo windows and the window placer are not built | the history store serves their six streams, which have no consumer yet |
| FEXT bank is not built | its three pipeline stages pass the value unchanged |
| Timing recovery, the replica interpolator and the whole-symbol select are not built | the PI code is the PI_CODE register and the select stages are plain delays |
| Link monitor is not built | DESKEW and LANE_MAP are programmed by firmware, and skew and pair swap are not detected |
| Save store and fast retrain are not built | a command or schedule for state 6 or 7 sets STATUS.CMD_ERR |
| Accuracy target has no valid figure | the real-valued model diverges in data mode (24 dB against 35 dB for the block) |
| Convergence target missed on pair 3 of the 100 m run | the offset loop averages the residual, which carries the far-end signal, so the estimate wanders by about one ADC code and the SNR of pair 3 moves by 1.4 dB |
| Bit-exactness is observed at the ports and registers only | the soft symbol has a quarter-unit LSB, so a small internal difference can stay hidden between register reads |
| Area per tap for the full product (2,496 taps) cannot be formed yet | windows, placer, FEXT and the save store are not built |
| Timing is pre-placement only, and `make pnr` is not run | the figures come from Yosys and OpenSTA on unplaced netlists |
| Graded canceller widths are not yet checked against the coefficient statistics of the channel class | no run has measured the largest coefficient per block |
| Canceller errors stay marked valid for up to 8 cycles after a deskew change | the complement delay and the deskew line change at one frame boundary |
| Dither fields of one pair come from one LFSR state | the LMS unit test accepts a drift within 25 percent of the exact value |
| Yosys elaboration in CI runs at the reduced size | full size was run once and found no problem in 3 min 43 s |
| Coverage, formal and the cover points are not in CI yet | they join once every unit runs at the top level |
| CI takes 34 min on 8 cores, above the 10-minute aim | the full-size build for the targets and the 30 mutant builds dominate, and a 2-core machine will take about three times as long |
