#!/usr/bin/env python3
"""Bias and spread of the loop engine's C/N0 estimators against the true C/N0"""

import argparse
import math
import sys

import numpy as np

import loop_model as model

AMPLITUDE = 40000.0

# Dump kinds: integration time, code period exponent p, data bit length in dumps
KINDS = {
    "ca_1ms": dict(t=1e-3, period=0, bit_dumps=20),
    "boc_4ms": dict(t=4e-3, period=2, bit_dumps=1),
}


def prompts(rng, cn0, kind, count, locked, freq_hz=7.0, gain=1.0, swing=False):
    """Prompt sums of count dumps. Unlocked prompts turn at freq_hz from a random phase. A swinging
    amplitude moves between 0.625 and 1 over 13 dumps, as a BOC(1,1) correlation does when the sample grid
    slides along the chips."""
    t = kind["t"]
    sigma = AMPLITUDE / math.sqrt(2.0 * 10.0 ** (cn0 / 10.0) * t)
    bits = rng.choice((-1.0, 1.0), size=count // kind["bit_dumps"] + 2)
    data = np.repeat(bits, kind["bit_dumps"])[:count]
    if locked:
        phase = np.full(count, 0.02)
    else:
        phase = 2.0 * np.pi * (rng.uniform() + freq_hz * t * np.arange(count))
    if swing:
        gain = gain * (0.8125 + 0.1875 * np.cos(2.0 * np.pi * (np.arange(count) / 13.0 + rng.uniform())))
    signal = gain * AMPLITUDE * data * np.exp(1j * phase)
    noise = sigma * (rng.normal(size=count) + 1j * rng.normal(size=count))
    value = signal + noise
    return np.round(value.real).astype(np.int64), np.round(value.imag).astype(np.int64)


def log2q_three_bits(value):
    """Log2 in 1/16 steps that keeps the leading one and three bits below it, 0 to 1.5 dB high."""
    if value <= 0:
        return 0
    length = value.bit_length()
    norm = (value << (64 - length)) & ((1 << 64) - 1)
    return 16 * (length - 1) + (norm >> 60)


def inphase_estimate(pi, pq, window, int_len, period, log2q=model.log2q):
    """Estimator with the signal power from the prompt I sum: Ps = (sum |P_I| >> n)^2."""
    pi, pq = pi[1:], pq[1:]
    amp = sum(abs(int(v)) for v in pi) >> window
    power = sum(int(i) * int(i) + int(q) * int(q) for i, q in zip(pi, pq)) >> window
    signal = amp * amp
    noise = power - signal
    log_value = model.wrap(log2q(signal) - log2q(noise if noise > 0 else 1) - log2q(int_len)
                           - 16 * period, 12)
    db = (model.mul(log_value, 771) + 124928) >> 12
    return 0 if signal == 0 else max(0, min(255, db))


def moments_estimate(pi, pq, window, int_len, period):
    """Moments estimator of loop_model, window scale from the first dump. The prompts hold one dump
    ahead of the window, the previous dump of the first power difference."""
    sum2 = 0
    sum4 = 0
    shift = 0
    previous = int(pi[0]) ** 2 + int(pq[0]) ** 2
    for index, (i, q) in enumerate(zip(pi[1:], pq[1:])):
        power = int(i) * int(i) + int(q) * int(q)
        if index == 0:
            shift = model.cn0_shift(power)
        scaled = model.cn0_power(power, shift)
        change = scaled - model.cn0_power(previous, shift)
        previous = power
        sum2 += scaled
        sum4 += model.mul(change, change, 8)
    return model.cn0_estimate(sum2, sum4, window, int_len, period)


def fourth_moment_estimate(pi, pq, window, int_len, period):
    """The same arithmetic with V = M4 - M2^2 from the fourth moment of the window, D = 2 M2^2 - M4."""
    sum2 = 0
    sum4 = 0
    shift = 0
    for index, (i, q) in enumerate(zip(pi[1:], pq[1:])):
        power = int(i) * int(i) + int(q) * int(q)
        if index == 0:
            shift = model.cn0_shift(power)
        scaled = model.cn0_power(power, shift)
        sum2 += scaled
        sum4 += model.mul(scaled, scaled, 8)
    m2 = sum2 >> window
    spread = 2 * model.mul(m2, m2, 8) - (sum4 >> window)
    signal = math.isqrt(spread) if spread > 0 else 0
    noise = m2 - 16 * signal
    if signal == 0:
        return 0
    log_value = model.wrap(model.log2q(signal) + 64 - model.log2q(noise if noise > 0 else 1) - model.log2q(int_len)
                           - 16 * period, 12)
    return max(0, min(255, (model.mul(log_value, 771) + 124928) >> 12))


def float_moments(pi, pq, t):
    """Double-precision moments estimator of one window after a leading dump, dB-Hz, NaN when the signal
    term is not positive."""
    power = pi.astype(float) ** 2 + pq.astype(float) ** 2
    m2 = power[1:].mean()
    variance = 0.5 * (np.diff(power) ** 2).mean()
    spread = m2 * m2 - variance
    if spread <= 0.0:
        return float("nan")
    signal = math.sqrt(spread)
    return 10.0 * math.log10(signal / (m2 - signal) / t) if m2 > signal else float("inf")


def inphase_three_bits(pi, pq, window, int_len, period):
    return inphase_estimate(pi, pq, window, int_len, period, log2q_three_bits)


# Mean power of the swinging amplitude, dB
SWING_DB = 10.0 * math.log10(0.8125**2 + 0.1875**2 / 2.0)

ESTIMATORS = {"inphase3": inphase_three_bits, "inphase": inphase_estimate, "m2m4": fourth_moment_estimate,
              "moments": moments_estimate}


def measure(estimator, kind_name, cn0, window, locked, trials, seed, swing=False):
    """Mean, standard deviation, lowest and highest reading over trials windows, in dB-Hz."""
    kind = KINDS[kind_name]
    rng = np.random.default_rng(seed)
    count = 1 << window
    readings = []
    for _ in range(trials):
        pi, pq = prompts(rng, cn0, kind, count + 1, locked, swing=swing)
        readings.append(ESTIMATORS[estimator](pi, pq, window, 1, kind["period"]))
    values = np.array(readings, dtype=float)
    return values.mean(), values.std(), values.min(), values.max()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--trials", type=int, default=200)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--levels", default="25,30,35,40,45,50")
    parser.add_argument("--check", action="store_true", help="fail when a moments reading is off its bound")
    args = parser.parse_args()
    levels = [float(v) for v in args.levels.split(",")]
    failures = 0

    # Readings of both estimators, locked and turning carrier
    print("cn0_bias: mean error, standard deviation and range of the reading, dB (reading minus true C/N0)")
    print("  inphase3: Ps = (sum |P_I| >> n)^2 with a log of the leading one and three bits below it")
    print("  inphase:  the same with the four bits below the leading one")
    print("  m2m4:     Ps = sqrt(2 M2^2 - M4), the fixed-point arithmetic of moments otherwise")
    print("  moments:  Ps = sqrt(M2^2 - V), V from successive power differences, of loop_model, the loop")
    print("            engine's estimator")
    print(f"{'kind':8} {'W':>4} {'carrier':8} {'estimator':9} " + " ".join(f"{c:>17.0f}" for c in levels))
    for kind_name, windows in (("ca_1ms", (4, 5, 7)), ("boc_4ms", (2, 4, 5))):
        for window in windows:
            for carrier in ("locked", "turning", "swinging"):
                for estimator in ESTIMATORS:
                    cells = []
                    for cn0 in levels:
                        mean, std, low, high = measure(estimator, kind_name, cn0, window, carrier == "locked",
                                                       args.trials, args.seed + int(cn0), carrier == "swinging")
                        truth = cn0 + (SWING_DB if carrier == "swinging" else 0.0)
                        cells.append(f"{mean - truth:+5.1f} {std:4.1f} {low - truth:+3.0f}/{high - truth:+3.0f}")
                    print(f"{kind_name:8} {1 << window:4} {carrier:8} {estimator:9} "
                          + " ".join(f"{c:>17}" for c in cells), flush=True)

    # Losses that any estimator sees in the correlator output
    print("cn0_bias: correlation losses that the field reports as a lower C/N0, dB")
    print(f"  C/A code 1/4 chip off: {20 * math.log10(0.75):+.2f}")
    print(f"  BOC(1,1) code 1/8 chip off: {20 * math.log10(1 - 3 * 0.125):+.2f}")
    for freq in (10.0, 25.0):
        for t in (1e-3, 4e-3):
            print(f"  carrier {freq:.0f} Hz off over {t * 1e3:.0f} ms: {20 * math.log10(np.sinc(freq * t)):+.2f}")
    for name, log2q in (("four bits below the leading one", model.log2q), ("leading one and three bits",
                                                                           log2q_three_bits)):
        error = [log2q(1024 + f) - 160 - 16 * math.log2(1 + f / 1024) for f in range(1024)]
        print(f"  piecewise-linear log, {name}: {10 * math.log10(2) / 16 * min(error):+.2f} to "
              f"{10 * math.log10(2) / 16 * max(error):+.2f} dB per logarithm")

    # Double-precision reference of the moments estimator
    print("cn0_bias: double-precision moments estimator, mean error and deviation over positive windows, dB")
    for kind_name, window in (("ca_1ms", 5), ("boc_4ms", 2), ("boc_4ms", 5)):
        kind = KINDS[kind_name]
        rng = np.random.default_rng(args.seed)
        cells = []
        for cn0 in levels:
            values = []
            for _ in range(args.trials):
                pi, pq = prompts(rng, cn0, kind, (1 << window) + 1, True)
                values.append(float_moments(pi, pq, kind["t"]))
            values = np.array(values)
            good = values[np.isfinite(values)]
            cells.append(f"{good.mean() - cn0:+5.1f} {good.std():4.1f} ({len(values) - len(good):3d} out)")
        print(f"  {kind_name:8} W {1 << window:3}: " + "  ".join(cells), flush=True)

    if args.check:
        # Bound of the moments estimator: mean within 1 dB over 35 to 50 dB-Hz for W = 32 at 1 ms, locked or not
        for locked in (True, False):
            for cn0 in (35.0, 40.0, 45.0, 50.0):
                mean, std, _, _ = measure("moments", "ca_1ms", cn0, 5, locked, args.trials, args.seed + 100)
                if abs(mean - cn0) > 1.0:
                    print(f"cn0_bias: FAIL moments mean {mean:.2f} at {cn0} dB-Hz, {'locked' if locked else 'turning'}")
                    failures += 1
        print("cn0_bias: check " + ("FAILED" if failures else "PASSED"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
