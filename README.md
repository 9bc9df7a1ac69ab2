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
| `scripts/` | test runner and mutant scripts |

## Use

The tools are Verilator 5.052, slang, Yosys 0.69 with read_slang and, for
synthesis, the OpenROAD flow with ASAP7.

| Command | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the synthesis and simulation builds |
| `make elab` | Yosys elaboration, fails on a latch, loop, undriven or multiply driven net |
| `make test` | unit tests, top-level tests at reduced size and the target measurements at full size |
| `make synth` | synthesis on ASAP7 with area per canceller tap (outside CI) |

CI runs `.ci/run`, which calls `make lint`, `make elab` and `make test`.

## Measured Results

Results are filled in from the runs named in each row.

| Figure | Target | Measured | Make target |
|---|---|---|---|

## Known Issues

| Item | Reason |
|---|---|
