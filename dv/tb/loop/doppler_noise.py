#!/usr/bin/env python3
"""Doppler jitter of the carrier loop from its closed-loop transfer"""

import argparse
import math
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

import loop_model  # noqa: E402
from itz_model import track  # noqa: E402

# Loop sets of the top-level cases: bandwidths in Hz, integration time in s, sample rate, BOC(1,1)
SETS = {
    "boc_r8": dict(pll_bw=25.0, fll_bw=10.0, t=4e-3, fs=8.184e6, boc=True),
    "boc_r32": dict(pll_bw=25.0, fll_bw=10.0, t=4e-3, fs=32.736e6, boc=True),
    "e2e_ca": dict(pll_bw=35.0, fll_bw=25.0, t=1e-3, fs=8.184e6, boc=False),
    "track": dict(pll_bw=30.0, fll_bw=5.0, t=1e-3, fs=16.368e6, boc=False),
}


def gain(word):
    """Value m * 2^(8 - e) of a coefficient word."""
    mant, shift = loop_model.coef_parts(word)
    return mant * 2.0 ** (8 - shift)


def register_gains(coefs, fs, high_dynamic):
    """Gains of a coefficient set in Hz, Hz/s and Hz/s^2 per cycle, as the registers hold them."""
    freq = fs / 2.0 ** 32
    rate = fs ** 2 / 2.0 ** 64
    field = (coefs[7] >> 12) & 0xF
    jerk = fs / 2.0 ** (16 + field) if (high_dynamic and field) else 0.0
    return dict(k1p=gain(coefs[0]) * freq, k2p=gain(coefs[1]) * freq, k3p=gain(coefs[2]) * rate,
                k2f=gain(coefs[3]) * freq, k3f=gain(coefs[4]) * rate, jerk=jerk)


def noise_bandwidth(gains, t, **options):
    """One-sided noise bandwidth of the transfer from discriminator noise to the Doppler field, in Hz, with the
    proportional gain k1p as its reference, from a numerical integral over the unit circle."""
    response = track.loop_response(gains, t, kick=1.0, **options)
    spectrum = np.fft.rfft(response, 1 << 16)
    power = np.trapezoid(np.abs(spectrum) ** 2, dx=np.pi / (len(spectrum) - 1)) / np.pi
    return power, power / (2.0 * t * gains["k1p"] ** 2)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cn0", type=float, nargs="+", default=[46.0, 48.0])
    options = parser.parse_args()
    for name, settings in SETS.items():
        t = settings["t"]
        coefs = loop_model.loop_coefficients(settings["fs"], t, pll_bw=settings["pll_bw"], fll_bw=settings["fll_bw"],
                                             boc=settings["boc"], period_ms=int(round(t * 1e3)))
        design = track.doppler_noise_gain(track.loop_gains(settings["pll_bw"], settings["fll_bw"], t), t)
        print(f"doppler_noise: {name}, PLL {settings['pll_bw']:g} Hz, FLL {settings['fll_bw']:g} Hz, "
              f"T {t * 1e3:g} ms, design gains {design:.2f} Hz per cycle")
        for high_dynamic in (True, False):
            gains = register_gains(coefs, settings["fs"], high_dynamic)
            power, bandwidth = noise_bandwidth(gains, t)
            summed = track.doppler_noise_gain(gains, t)
            parts = {
                "without FLL": track.doppler_noise_gain(gains, t, fll=False),
                "integrator field": track.doppler_noise_gain(gains, t, field="integrator"),
                "update delay 1": track.doppler_noise_gain(gains, t, delay=1),
            }
            print(f"doppler_noise:   {'high-dynamic' if high_dynamic else 'terrestrial'} registers: "
                  f"{math.sqrt(power):.2f} Hz per cycle from the spectrum, {summed:.2f} from the impulse response, "
                  f"noise bandwidth {bandwidth:.2f} Hz at k1p {gains['k1p']:.2f} Hz per cycle; "
                  + ", ".join(f"{key} {value:.2f}" for key, value in parts.items()))
            sigma = [summed * track.discriminator_sigma_cycles(cn0, t) for cn0 in options.cn0]
            print("doppler_noise:   " + ", ".join(f"{cn0:g} dB-Hz: s_d {track.discriminator_sigma_cycles(cn0, t):.5f} "
                                                  f"cycle, s_f {value:.3f} Hz, bound {5 * value + 0.05:.3f} Hz"
                                                  for cn0, value in zip(options.cn0, sigma)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
