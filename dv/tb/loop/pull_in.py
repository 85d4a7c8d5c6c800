#!/usr/bin/env python3
"""Pull-in of the loop model after a handover, with a behavioral correlator"""

import argparse
import math
import sys
from concurrent.futures import ProcessPoolExecutor

import numpy as np

import loop_model as model

CHIP_RATE = 1.023e6
STEPS = 32
AMPLITUDE = 40000.0

# Errors at the switch of a T = 20 ms handover: frequency in Hz, true and handed-over rate in Hz/s
SCENARIOS = {
    "e2e_ca": (21.0, 105.7, 500.0),
    "rate_0_true_500": (-32.8, 500.0, 0.0),
    "rate_0_true_-500": (32.8, -500.0, 0.0),
    "far_end_bin": (-50.0, 500.0, -500.0),
    "near_end_bin": (-7.8, -500.0, -500.0),
}


def correlate(offset, code_error, rotation, data):
    distance = np.abs(code_error + offset)
    weight = np.where(distance < 1.0, 1.0 - distance, 0.0) * data / STEPS
    return np.sum(weight * rotation)


def run(coefs, fs, cn0, freq_error, true_rate, nco_rate_hz, dumps, seed, high_dynamic=True):
    """Closed loop from a track start with the given errors; per dump (frequency error, PLL lock, C/N0)."""
    rng = np.random.default_rng(seed)
    two64 = 2.0**64
    nom = round(CHIP_RATE / fs * two64)
    channel = model.Channel(coefs, nom, high_dynamic)
    start_freq = round((1500.0 + freq_error) / fs * two64)
    start_rate = round(nco_rate_hz / fs**2 * two64)
    code_freq, code_rate, _ = channel.start(start_freq, start_rate, 0, 1, 2)
    sig_freq, sig_rate, sig_phase, sig_code = 1500.0 / fs, true_rate / fs**2, 0.3, 0.0
    nco_freq, nco_rate, nco_phase = start_freq / two64, start_rate / two64, 0.0
    nco_code, nco_code_freq, nco_code_rate = 0.0, code_freq / two64, model.wrap(code_rate, 32) / two64
    sigma = AMPLITUDE / math.sqrt(2.0 * 10.0 ** (cn0 / 10.0) * 1e-3)
    held = None
    sample = 2_000_000
    history = []
    for n in range(dumps):
        # Integrate one code period
        length = int((1023.0 - nco_code) / nco_code_freq) + 1
        t = (np.arange(STEPS) + 0.5) * length / STEPS
        data = -1.0 if (n // 20) % 3 == 1 else 1.0
        phase = (sig_phase + sig_freq * t + 0.5 * sig_rate * t * t) - (nco_phase + nco_freq * t + 0.5 * nco_rate * t * t)
        code_error = (sig_code + (CHIP_RATE / fs + sig_freq / 1540.0) * t) - \
            (nco_code + nco_code_freq * t + 0.5 * nco_code_rate * t * t)
        rotation = np.exp(2j * np.pi * phase)
        taps = []
        for offset in (0.5, 0.0, -0.5):
            value = correlate(offset, code_error, rotation, data)
            taps += [int(AMPLITUDE * value.real + sigma * rng.normal()), int(AMPLITUDE * value.imag + sigma * rng.normal())]

        # Advance signal and NCO to the boundary
        sig_phase += sig_freq * length + 0.5 * sig_rate * length**2
        sig_code += (CHIP_RATE / fs + sig_freq / 1540.0) * length - 1023.0
        sig_freq += sig_rate * length
        nco_phase += nco_freq * length + 0.5 * nco_rate * length**2
        nco_freq += nco_rate * length
        nco_code += nco_code_freq * length + 0.5 * nco_code_rate * length**2 - 1023.0
        nco_code_freq += nco_code_rate * length
        sample += length

        # Apply the update of the previous dump at this boundary
        if held is not None:
            nco_freq = model.wrap(held["carr_freq"], 64) / two64
            nco_rate = model.wrap(held["carr_rate"], 32) / two64
            nco_code_freq = model.wrap(held["code_freq"], 64) / two64
            nco_code_rate = model.wrap(held["code_rate"], 32) / two64
        held = channel.dump(sample, taps)
        status = held["status"]
        history.append(((nco_freq - sig_freq) * fs, (status >> 3) & 1, status >> 8, sig_code - nco_code))
    return history


def summary(args):
    coefs, fs, cn0, scenario, dumps, seed = args
    history = run(coefs, fs, cn0, *SCENARIOS[scenario], dumps, seed)
    unlocked = [n for n, entry in enumerate(history) if not entry[1]]
    held_from = unlocked[-1] + 1 if unlocked else 0
    tail = np.array([entry[0] for entry in history[-60:]])
    first = next((entry[2] for entry in history if entry[2] > 0), 0)
    return held_from, float(np.sqrt(np.mean(tail**2))), history[-1][2], first


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--fs", type=float, default=8.184e6)
    parser.add_argument("--cn0", type=float, default=45.0)
    parser.add_argument("--pll", type=float, nargs="+", default=[15.0, 30.0])
    parser.add_argument("--fll", type=float, nargs="+", default=[10.0, 20.0])
    parser.add_argument("--dll", type=float, default=4.0)
    parser.add_argument("--dumps", type=int, default=250)
    parser.add_argument("--seeds", type=int, default=12)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    if len(args.pll) != len(args.fll):
        print("pull_in: give as many FLL as PLL bandwidths")
        return 1
    print(f"pull_in: {args.fs / 1e6:.3f} Msps, {args.cn0} dB-Hz, {args.dumps} dumps, {args.seeds} seeds per case")
    print("pull_in: lock held from dump (worst, median), Doppler rms over the last 60 dumps, C/N0 of the first "
          "window and last C/N0")
    with ProcessPoolExecutor(args.jobs) as pool:
        for pll, fll in zip(args.pll, args.fll):
            coefs = model.loop_coefficients(args.fs, 1e-3, pll_bw=pll, fll_bw=fll, dll_bw=args.dll)
            for scenario in SCENARIOS:
                jobs = [(coefs, args.fs, args.cn0, scenario, args.dumps, seed) for seed in range(1, args.seeds + 1)]
                results = list(pool.map(summary, jobs))
                held = sorted(result[0] for result in results)
                rms = math.sqrt(sum(result[1] ** 2 for result in results) / len(results))
                cn0 = sorted(result[2] for result in results)
                first = sorted(result[3] for result in results)
                print(f"pull_in: PLL {pll:g} Hz FLL {fll:g} Hz {scenario:16s} lock from {held[-1]:4d} "
                      f"({held[len(held) // 2]:3d}), Doppler rms {rms:5.2f} Hz, C/N0 {first[0]} to {first[-1]} "
                      f"then {cn0[0]} to {cn0[-1]} dB-Hz", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
