#!/usr/bin/env python3
# =============================================================================
# fext_bound.py : FEXT depth of 16 taps on unfolded decisions
# =============================================================================
"""Least-squares depth of the FEXT canceller over the channel-class lengths.

The far-end pulse and the FEXT coupling follow the testbench channel class
(two-pole cable pulse, FEXT as the difference of the far-end pulse). The
victim equalizer is the finite-length MMSE decision-feedback equalizer (24
FFE taps, four precursors, 16 DFE taps) in double precision, and the
partner's precoder uses the same 1 + B, as the pairs share one cable.
"""
import numpy as np

FAR_PRE = 3
FAR_LEN = 32
FFE_TAPS = 24
FFE_PRE = 4
DFE_TAPS = 16
FEXT_TAPS = 16
FIRST = FAR_PRE + FFE_PRE - 2        # tap k meets partner offset k - 2
ROWS = 400


def step(t, tau1, tau2):
    if t <= 0:
        return 0.0
    return 1 - (tau1 * np.exp(-t / tau1) - tau2 * np.exp(-t / tau2)) / (tau1 - tau2)


def pulse(t, tau1, tau2):
    return step(t, tau1, tau2) - step(t - 1, tau1, tau2)


def pulse_peak(tau1, tau2):
    times = 0.01 * np.arange(1, 600)
    return times[int(np.argmax([pulse(t, tau1, tau2) for t in times]))]


def bound(length, noise_codes=0.3, symbol_power=32.0 ** 2 / 12):
    tau1 = 0.25 + 0.022 * length
    peak = pulse_peak(tau1, 0.3)
    far = np.array([pulse(peak + k - FAR_PRE, tau1, 0.3) for k in range(FAR_LEN)])
    far *= 6.0 / far[FAR_PRE]
    fext = np.zeros(FAR_LEN)
    fext[1:] = far[1:] - far[:-1]

    # MMSE FFE with the DFE taking the 16 postcursors
    span = FFE_TAPS + FAR_LEN - 1
    conv = np.zeros((FFE_TAPS, span))
    for i in range(FFE_TAPS):
        conv[i, i:i + FAR_LEN] = far
    delay = FAR_PRE + FFE_PRE
    keep = [j for j in range(span) if not delay < j <= delay + DFE_TAPS]
    kept = conv[:, keep]
    target = np.zeros(span)
    target[delay] = 1.0
    ffe = np.linalg.solve(symbol_power * kept @ kept.T + noise_codes ** 2 * np.eye(FFE_TAPS),
                          symbol_power * kept @ target[keep])
    shaped = conv.T @ ffe
    ffe /= shaped[delay]
    shaped /= shaped[delay]
    one_b = np.concatenate(([1.0], shaped[delay + 1:delay + 1 + DFE_TAPS]))

    # FEXT against the precoded symbols, and the regressors through 1 + B
    seen = np.zeros(ROWS)
    through = np.convolve(ffe, fext)
    seen[:len(through)] = through
    regress = np.zeros((ROWS, FEXT_TAPS))
    for k in range(FEXT_TAPS):
        regress[FIRST + k:FIRST + k + DFE_TAPS + 1, k] = one_b
    taps, *_ = np.linalg.lstsq(regress, seen, rcond=None)
    residual = seen - regress @ taps
    return 10 * np.log10(seen @ seen / (residual @ residual))


if __name__ == "__main__":
    print("length_m  depth_dB")
    for length in (1, 10, 30, 50, 70, 100):
        print(f"{length:8d}  {bound(length):8.1f}")
