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

The plan was reviewed twice before the RTL was written, by reviewers who had
no part in it and worked concrete cases through it. Every finding that held
is listed below with its severity, the fix taken and the test or run that
covers it. Where the unit is not built yet, the rule is in the functional
specification and the case is in the test plan, and the status column says
so.

First Review
------------

The findings of the first review are listed below.

====  ========  ==============================================  ==============================================  ==========================================  ===============
Id    Severity  Failing case                                    Fix                                             Test or run                                 Status
====  ========  ==============================================  ==============================================  ==========================================  ===============
R1    serious   FEXT trained on PAM2 in the equalizer state     FEXT held at zero until data mode, then         top-level data-mode entry with strong FEXT  not built
                leaves about 0.6 of the FEXT when the precoded  trained for a dwell and tracked
                data starts
R2    serious   An early disturber puts its future symbols      tentative slicer before deskew, FEXT reads      top-level test at 16 symbols of skew with   not built
                into the victim's sample after deskew           pre-deskew decisions with a look-ahead window   strong FEXT
R3    serious   A 7-bit offset cannot tell a wrapped master     unwrapped phase count split into whole          top-level phase ramp across a wrap and the  not built
                phase from a whole-symbol move                  symbols and a fraction                          one-code step
R4    serious   Soft reset during an indirect coefficient       COEF_DATA ends with PSLVERR during a reset or   regfile unit test (PSLVERR when SOFT_RST    built
                access leaves the access waiting forever        flush, and an access in flight is ended         is set or the run ends mid-access)
R5    serious   Fast retrain restores a set with the wrong      the saved set holds phase count, lag origin,    top-level retrain 10G to 5G on the master   not built
                phase reference and deskew                      deskew and lane map                             with skew
R6    serious   The latency table left out the FFE precursor    offset and replica subtraction in one stage,    latency target test (make targets)          built
                wait                                            P fixed at 4
R7    serious   An unregistered H0+H1 puts a wide add in the    H0+H1 registered, one enabled cycle behind a    fast-FIR unit test with mid-stream writes,  built
                multiply-accumulate stage                       write                                           unit synthesis at 2.5 ns
R8    serious   Full-size tests cannot meet the CI time         tap counts are top-level parameters, CI tests   CI time in the README                       built
                                                                at reduced size, targets at full size
R9    moderate  FEXT regressors and errors misaligned when      FEXT uses aligned errors and regressors at the  FEXT unit test with unequal deskew          not built
                deskews differ                                  path's lag offset
R10   moderate  Windows placed only in data mode miss the       placer sweeps in echo-only and places windows   cold-start test with far reflections        not built
                convergence budget                              directly
R11   moderate  A window swap during a save mixes positions     swaps wait while a save, restore or window      save during a window move, then restore     not built
                                                                access is pending
R12   moderate  A clip burst on one pair corrupts the others'   the clipping pair leaves FEXT replicas and      clip burst test (adaptation stop) now,      partly built
                FEXT                                            updates for its window                          FEXT part later
R13   moderate  Tap 2 of lane 0 and taps 2, 3 of lane 1 of     speculation on taps 1, 2 (lane 0) and 1 to 3    slicer unit test bit-exact in training      built
                the DFE cannot be summed ahead                  (lane 1)
R14   moderate  L_AFE of 12 symbols does not fit the replica    L_AFE derived stage by stage, 24 symbols        top-level tests with the AFE at the         built
                pipeline                                                                                        minimum L_AFE
R15   moderate  The area table missed the H0+H1 adders, the     table corrected to about 1,520 per tap          unit synthesis of a dense echo pair and a   built
                placer and the shadow FFE                                                                       NEXT path
R16   moderate  Regressors taken at the frame start are off     regressors at the frame phase that matches      LMS and history unit tests with the error   built
                the error they are paired with                  the error latency                               latency of the specification
====  ========  ==============================================  ==============================================  ==========================================  ===============

Second Review
-------------

The cases of the second review were found by reading the plan. Each one held
for the plan and is listed below.

====  ========  ==============================================  ==============================================  ==========================================  ===============
Id    Severity  Failing case                                    Fix                                             Test or run                                 Status
====  ========  ==============================================  ==============================================  ==========================================  ===============
S1    serious   Cancellers trained at one phase and used half   the canceller reference phase is walked one     test plan case: master phase settling at    rule only,
                a UI away leave the echo only 13 dB down after  code at a time towards the current phase while  half a UI, echo residual against the        timing unit
                the interpolator, which has a null at Nyquist   the cancellers adapt                            real-valued model without interpolator      not built
S2    serious   Moving the lag origin at the filter inputs      the whole-symbol select sits at the replica-    test plan case: one-code step from 64 to    structure built,
                leaves stale partial sums in the transposed     sum output, filter inputs stay at fixed lags    65 on the master in data mode               select not built
                chains, so a step at the half-UI point
                corrupts up to 192 symbols
S3    serious   Rounding every update to the coefficient LSB    every coefficient is stored 4 bits finer than   LMS unit test (dither drift), accuracy      fixed, accuracy
                adds a random walk that costs about 1.9 dB      its filter LSB and rounded with dither there    target test against the real-valued model   figure pending
S4    serious   A restored set carries a phase count that no    the saved set holds the PI code and its wrap    test plan case: retrain 10G to 5G with PI   rule only,
                longer matches the ADC phase                    count, and the AFE is returned to it before     code moved between save and restore         save store
                                                                adaptation                                                                                  not built
S5    moderate  One training PRBS on all lanes with a short     lane delays differ by more than 1,120 symbols   testbench near-end and partner training     rule and
                lane delay makes echo and NEXT regressors       modulo the PRBS period, for the partner and     patterns follow the rule; test plan case    testbench
                identical, so LMS learns only their sum         the local transmitter                           with the old 64-symbol delay
S6    serious   A slave with a frequency offset overflows an    in slave mode the recovered clock drives the    test plan case: slave at 100 ppm with a     rule only,
                AFE elastic buffer built to the wrap rule       ADC, DAC and block, and the wrap rule applies   finite-depth elastic buffer in the AFE      timing unit
                                                                to the master only                              model                                       not built
====  ========  ==============================================  ==============================================  ==========================================  ===============
