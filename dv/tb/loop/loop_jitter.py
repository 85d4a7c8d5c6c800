#!/usr/bin/env python3
"""Steady Doppler jitter of the loop model with parts of the loop switched off"""

import argparse
import math
import os
import sys
from concurrent.futures import ProcessPoolExecutor

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

import doppler_noise  # noqa: E402
import loop_model  # noqa: E402
from itz_model import track  # noqa: E402

CHIP_RATE = 1.023e6
L1_HZ = 1575.42e6
STEPS = 32
AMPLITUDE = 40000.0

# BOC(1,1) loop of the end-to-end cases: 25 Hz PLL, 10 Hz FLL, 2 Hz DLL, 0.25 chip, 4 ms
BOC = dict(pll_bw=25.0, fll_bw=10.0, dll_bw=2.0, spacing=0.25, length=4092, lock_shift=1, cn0_window=2)

VARIANTS = {
    "as built": {},
    "FLL off after PLL lock": dict(fll_after_lock=False),
    "FLL off": dict(fll=False),
    "field without the proportional term": dict(field="integrator"),
    "DLL staircase of 1/8 chip": dict(staircase=8),
    "DLL off, code 1/16 chip off": dict(dll=False, code_error=1.0 / 16.0),
    "update without the dump of delay": dict(delay=1),
}


def correlation(distance):
    return np.where(distance <= 0.5, 1.0 - 3.0 * distance, np.where(distance < 1.0, distance - 1.0, 0.0))


def coefficient_set(fs, fll=True, dll=True):
    words = loop_model.loop_coefficients(fs, 4e-3, pll_bw=BOC["pll_bw"], fll_bw=BOC["fll_bw"], dll_bw=BOC["dll_bw"],
                                         spacing=BOC["spacing"], boc=True, period_ms=4)
    words[7] = (words[7] & ~0xFF) | BOC["lock_shift"] << 4 | BOC["cn0_window"]
    if not fll:
        words[3] &= ~0xFFFFFF
        words[4] &= ~0xFFFFFF
    if not dll:
        words[5] &= ~0xFFFFFF
    return words


def run(args):
    """Doppler field error (Hz) per dump from a start without errors, at a constant rate."""
    fs, cn0, rate_hz_s, dumps, seed, high_dynamic, variant = args
    rng = np.random.default_rng(seed)
    two64 = 2.0 ** 64
    length = float(BOC["length"])
    half = BOC["spacing"] / 2.0
    coefs = coefficient_set(fs, variant.get("fll", True), variant.get("dll", True))
    channel = loop_model.Channel(coefs, round(CHIP_RATE / fs * two64), high_dynamic)
    fll_words = (coefs[3], coefs[4])
    delay = variant.get("delay", 2)
    staircase = variant.get("staircase", 0)

    # Start on the signal, carrier at 1,500 Hz
    start_freq = round(1500.0 / fs * two64)
    start_rate = round(rate_hz_s / fs ** 2 * two64)
    code_freq, code_rate, _ = channel.start(start_freq, start_rate, 0, 1, 2)
    sig_freq, sig_rate, sig_phase = 1500.0 / fs, rate_hz_s / fs ** 2, float(rng.uniform())
    sig_code = variant.get("code_error", 0.0)
    nco_freq, nco_rate, nco_phase = start_freq / two64, start_rate / two64, sig_phase - variant.get("phase", 0.0)
    nco_code, nco_code_freq, nco_code_rate = 0.0, code_freq / two64, loop_model.wrap(code_rate, 32) / two64
    aiding = CHIP_RATE / L1_HZ
    c = track.cn0_ratio(cn0)
    sigma = AMPLITUDE / math.sqrt(2.0 * c * length / CHIP_RATE)
    sample = 2_000_000
    pending = []
    errors = []
    for _ in range(dumps):
        # Integrate one code period with one symbol
        span = int((length - nco_code) / nco_code_freq) + 1
        t = (np.arange(STEPS) + 0.5) * span / STEPS
        symbol = float(rng.choice([-1.0, 1.0]))
        phase = (sig_phase + sig_freq * t + 0.5 * sig_rate * t * t) - (nco_phase + nco_freq * t + 0.5 * nco_rate * t * t)
        offset = (sig_code + (CHIP_RATE / fs + sig_freq * aiding) * t) - (nco_code + nco_code_freq * t
                                                                          + 0.5 * nco_code_rate * t * t)
        if staircase:
            offset = np.floor(offset * staircase + 0.5) / staircase
        rotation = np.exp(2j * np.pi * phase) * symbol / STEPS

        def tap(shift):
            value = AMPLITUDE * np.sum(correlation(np.abs(offset + shift)) * rotation)
            return [int(value.real + sigma * rng.normal()), int(value.imag + sigma * rng.normal())]

        taps = tap(half) + tap(0.0) + tap(-half)
        outer = tuple(tap(0.5) + tap(-0.5))

        # Advance signal and NCO to the boundary
        sig_phase += sig_freq * span + 0.5 * sig_rate * span ** 2
        sig_code += (CHIP_RATE / fs + sig_freq * aiding) * span + 0.5 * sig_rate * aiding * span ** 2 - length
        sig_freq += sig_rate * span
        nco_phase += nco_freq * span + 0.5 * nco_rate * span ** 2
        nco_freq += nco_rate * span
        nco_code += nco_code_freq * span + 0.5 * nco_code_rate * span ** 2 - length
        nco_code_freq += nco_code_rate * span

        # Switch the FLL off once the PLL holds lock
        if not variant.get("fll_after_lock", True):
            if channel.pll_lock:
                coefs[3] &= ~0xFFFFFF
                coefs[4] &= ~0xFFFFFF
            else:
                coefs[3], coefs[4] = fll_words

        sample += span
        pending.append(channel.dump(sample, taps, outer))
        if len(pending) >= delay:
            held = pending.pop(0)
            nco_freq = loop_model.wrap(held["carr_freq"], 64) / two64
            nco_rate = loop_model.wrap(held["carr_rate"], 32) / two64
            nco_code_freq = loop_model.wrap(held["code_freq"], 64) / two64
            nco_code_rate = loop_model.wrap(held["code_rate"], 32) / two64
            nco_code += loop_model.wrap(held["code_step"], 44) / 2.0 ** 32
        field = nco_freq
        if variant.get("field") == "integrator":
            field = loop_model.wrap(channel.acc2, 64) / two64
        errors.append(((field - sig_freq) * fs, (sig_code - nco_code)))
    return errors


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--fs", type=float, default=8.184e6)
    parser.add_argument("--cn0", type=float, default=48.0)
    parser.add_argument("--rate", type=float, default=0.0, help="signal rate in Hz/s")
    parser.add_argument("--seeds", type=int, default=100)
    parser.add_argument("--dumps", type=int, default=150)
    parser.add_argument("--skip", type=int, default=50, help="dumps left out at the start")
    parser.add_argument("--terrestrial", action="store_true")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--variants", nargs="*", default=list(VARIANTS))
    options = parser.parse_args()
    gains = doppler_noise.register_gains(coefficient_set(options.fs), options.fs, not options.terrestrial)
    predicted = track.doppler_noise_gain(gains, 4e-3) * track.discriminator_sigma_cycles(options.cn0, 4e-3)
    print(f"loop_jitter: {options.cn0:g} dB-Hz, {options.rate:g} Hz/s, {options.seeds} seeds, dumps "
          f"{options.skip} to {options.dumps}, transfer of the loop as built {predicted:.3f} Hz")
    with ProcessPoolExecutor(options.jobs) as pool:
        for name in options.variants:
            variant = VARIANTS[name]
            jobs = [(options.fs, options.cn0, options.rate, options.dumps, seed, not options.terrestrial, variant)
                    for seed in range(1, options.seeds + 1)]
            doppler, code = [], []
            for errors in pool.map(run, jobs):
                doppler += [entry[0] for entry in errors[options.skip:]]
                code += [entry[1] for entry in errors[options.skip:]]
            doppler = np.asarray(doppler)
            print(f"loop_jitter: {name}: Doppler rms {np.sqrt(np.mean(doppler ** 2)):.3f} Hz, mean "
                  f"{np.mean(doppler):+.3f} Hz, code error rms {np.sqrt(np.mean(np.square(code))):.4f} chip",
                  flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
