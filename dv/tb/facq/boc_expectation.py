#!/usr/bin/env python3
"""Expected outcome of the 4,092-chip BOC fine acquisition trials."""

import argparse
import math
import multiprocessing
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gen_vectors  # noqa: E402
from gen_vectors import facq  # noqa: E402

PERIOD = 4
FRESH_SEED = 40920
TAIL = 0.01
DECAY_SHIFTS = (1, 2, 3, 4, 5, 6)


def read_case(path, name):
    """Configuration and candidates of one case of a vector file, with their dump words."""
    with open(path) as handle:
        tokens = handle.read().split("\n")
    line = 0
    while line < len(tokens):
        fields = tokens[line].split()
        line += 1
        if not fields or fields[0] != "CASE":
            continue
        config = [int(x) for x in fields[2:9]]
        count = int(fields[9])
        candidates = []
        for _ in range(count):
            values = [int(x) for x in tokens[line].split()[1:]]
            line += 2
            length = values[14]
            depth = config[0] // PERIOD + 1 if length == gen_vectors.MEMORY_LENGTH else config[0] + 2 * config[1] - 1
            words = None
            if values[1] not in (2, 10, 11):
                raw = np.array([[int(x, 16) for x in tokens[line + n].split()] for n in range(depth)], dtype=np.int64)
                raw = np.where(raw >= 1 << 27, raw - (1 << 28), raw)
                words = raw.reshape(depth, 3, 2).transpose(1, 0, 2)
                line += depth
            coarse = values[3] - (1 << 32) if values[3] >= 1 << 31 else values[3]
            candidates.append({"coarse": coarse, "rate": values[11] / 65536.0, "residual": values[12] / 65536.0,
                               "words": words})
        if fields[1] == name:
            return config, candidates
    raise SystemExit("case %s not found in %s" % (name, path))


def correct(rate_hz, centre_hz, candidate, config):
    """Target criterion of the testbench: rate within half a rate bin, Doppler at t_c within half a residual bin."""
    t_ms, _, nb0, log2_nf = config[:4]
    centre_s = (t_ms // PERIOD) / 2.0 * PERIOD * 1e-3
    truth = candidate["coarse"] / 256.0 + candidate["residual"] + candidate["rate"] * centre_s
    return (abs(rate_hz - candidate["rate"]) <= 500.0 / nb0
            and abs(centre_hz - truth) <= 500.0 / (PERIOD << log2_nf))


def model_correct(candidate, config, signs=None):
    """Bit-accurate model of one candidate against the truth. With the true dump signs, also returns the count of
    places where the wipe-off of the chosen job inverts the rest of the window against them."""
    t_ms, nb, nb0, log2_nf, rate_thr, res_thr = config[:6]
    result = facq.fine_acquisition(candidate["words"], facq.fa_cfg_word(t_ms, nb, nb0, log2_nf), rate_thr, res_thr,
                                   candidate["coarse"], True, PERIOD)
    centre_s = (result["b0"] + result["window"] / 2.0) * PERIOD * 1e-3
    rate_hz = result["record_rate"] / 256.0
    centre_hz = result["doppler_start"] / 256.0 + rate_hz * centre_s
    hit = result["passed"] and correct(rate_hz, centre_hz, candidate, config)
    if signs is None:
        return hit
    return hit, inversions(candidate, config, result, signs)


def inversions(candidate, config, result, signs):
    """Places where the model's wipe-off signs of the chosen job turn against the true ones, either polarity."""
    length = config[0] // PERIOD
    data = result.get("chosen", {}).get("signs")
    if data is None:
        return length
    counts = []
    for polarity in (0, 1):
        error = data * signs[:length] * signs[0] * (-1) ** (polarity * np.arange(length))
        counts.append(int(np.sum(error[1:] != error[:-1])))
    return min(counts)


def fresh_correct(job):
    """Bit-accurate model outcome of one fresh trial."""
    candidate, config = job
    return model_correct(candidate, config)


def fresh_model_rate(count, config, pool):
    """Correct trials of the bit-accurate model over fresh trials, run on a process pool."""
    jobs = ((candidate, config) for candidate, _ in fresh_trials(count, config, FRESH_SEED))
    return sum(pool.imap(fresh_correct, jobs, chunksize=20))


def reference_signs(x, step, decay):
    """Dump signs decided against a decaying sum of the earlier decided dumps, each dump turned back by the
    Doppler step of the rate cell. A decay of 1 gives the plain running sum."""
    z = x * np.exp(-1j * step * np.arange(len(x)))
    signs = np.ones(len(x))
    reference = z[0]
    for m in range(1, len(x)):
        signs[m] = 1 if (z[m] * np.conj(reference)).real >= 0 else -1
        reference = decay * reference + signs[m] * z[m]
    return signs


def float_rate_cell(candidate, config):
    """Tap and rate bin of the double-precision rate stage, with signs chosen against the running sum."""
    t_ms, _, nb0 = config[:3]
    length = t_ms // PERIOD
    ts = PERIOD * 1e-3
    rates = -500.0 + np.arange(nb0 + 1) * 1000.0 / nb0
    r = (candidate["words"][..., 0] + 1j * candidate["words"][..., 1])[:, :length + 1]
    d = r[:, 1:] * np.conj(r[:, :-1])
    n = np.arange(length)
    best = max(((float_select(d[tap] * np.exp(-2j * np.pi * a * ts * ts * n))[0], tap, k)
                for tap in range(3) for k, a in enumerate(rates)))
    return {"tap": best[1], "k": best[2], "r": r, "d": d, "rates": rates}


def float_select(blocks):
    """Signs chosen one product at a time against the running sum. Returns (|C|^2, sigma, C)."""
    total = blocks[0]
    sigma = [1]
    for block in blocks[1:]:
        sign = 1 if block.real * total.real + block.imag * total.imag >= 0 else -1
        sigma.append(sign)
        total = total + sign * block
    return abs(total) ** 2, np.array(sigma), total


def float_correct(candidate, config, signs=None, cell=None):
    """Same method in double precision, with the product signs (None), the true dump signs (an array) or dump
    signs decided against a reference of the earlier dumps (("decay", k) for a decay of 1 - 2^-k, ("running",)
    for the plain running sum)."""
    t_ms, _, nb0, log2_nf = config[:4]
    length = t_ms // PERIOD
    nf = 1 << log2_nf
    ts = PERIOD * 1e-3
    cell = cell or float_rate_cell(candidate, config)
    tap, best_k, r, d, rates = cell["tap"], cell["k"], cell["r"], cell["d"], cell["rates"]
    n = np.arange(length)

    # run the residual transform on two bins either side
    jobs = []
    for k in range(max(0, best_k - 2), min(nb0, best_k + 2) + 1):
        derotated = d[tap] * np.exp(-2j * np.pi * rates[k] * ts * ts * n)
        _, sigma, total = float_select(derotated)
        v = 2 * n + 1 - length
        chirp = r[tap, :length] * np.exp(-2j * np.pi * rates[k] * ts * ts * v * v / 8.0)
        if signs is None:
            data = np.concatenate([[1], np.cumprod(sigma[:length - 1])])
        elif isinstance(signs, tuple):
            # Doppler step of the chirp-free dumps from the product sum of the bin
            step = np.angle(total) + 2.0 * np.pi * rates[k] * ts * ts * (length - 2) / 2.0
            decay = 1.0 if signs[0] == "running" else 1.0 - 2.0 ** -signs[1]
            data = reference_signs(chirp, step, decay)
        else:
            data = signs[:length] * signs[0]
        x = np.zeros(nf, dtype=complex)
        x[:length] = data * chirp
        power = np.abs(np.fft.fft(x)) ** 2
        i = int(np.argmax(power))
        g = np.sign(power[(i + 1) % nf] - power[i - 1])
        jobs.append((power[i], k, i, g))
    peak, k, i, g = max(jobs, key=lambda job: job[0])
    peaks = {job[1]: job[0] for job in jobs}
    h = np.sign(peaks[k + 1] - peaks[k - 1]) if k - 1 in peaks and k + 1 in peaks else 0
    rate_hz = rates[k] + h * 250.0 / nb0
    offset = ((i if i < nf // 2 else i - nf) + g / 4.0) * 1000.0 / (PERIOD * nf)

    # fold the 125 Hz alias towards the coarse Doppler moved by the rate
    change = rate_hz * length / 2.0 * ts
    alias = 500.0 / PERIOD
    centre_hz = candidate["coarse"] / 256.0 + offset - alias * round((offset - change) / alias)
    return correct(rate_hz, centre_hz, candidate, config)


def fresh_trials(count, config, seed):
    """Trials of the boc_4092 signal model drawn from a seed of their own, with their true dump signs."""
    rng = np.random.default_rng(seed)
    depth = config[0] // PERIOD + 1
    for _ in range(count):
        rate = rng.uniform(-150.0, 150.0)
        residual = rng.uniform(-25.0, 25.0)
        coarse = 256 * 500 * int(rng.integers(-10, 11))
        signs = gen_vectors.memory_signs(rng, depth, False)
        taps = gen_vectors.memory_dumps(rng, depth, rate, residual, signs, 30.0, 0.0)
        words = np.zeros((3, depth, 2), dtype=np.int64)
        for tap, values in enumerate(taps):
            words[tap, :, 0] = [gen_vectors.quantize(v.real) for v in values]
            words[tap, :, 1] = [gen_vectors.quantize(v.imag) for v in values]
        yield {"coarse": coarse, "rate": rate, "residual": residual, "words": words}, signs


def binomial_floor(trials, p, tail):
    """Fewest successes whose lower binomial tail stays within `tail`."""
    below = 0.0
    for k in range(trials + 1):
        pmf = math.comb(trials, k) * p ** k * (1.0 - p) ** (trials - k)
        if below + pmf > tail:
            return k
        below += pmf
    return trials + 1


def sweep_trial(job):
    """Double-precision outcome of one fresh trial under every sign method of the sweep."""
    candidate, signs, config = job
    cell = float_rate_cell(candidate, config)
    outcome = [float_correct(candidate, config, None, cell), float_correct(candidate, config, signs, cell),
               float_correct(candidate, config, ("running",), cell)]
    outcome += [float_correct(candidate, config, ("decay", k), cell) for k in DECAY_SHIFTS]
    return outcome


def sweep(count, config):
    """Success of the dump-sign references in double precision over fresh trials."""
    names = ["product signs", "true signs", "running sum"] + ["decay 1 - 2^-%d" % k for k in DECAY_SHIFTS]
    totals = [0] * len(names)
    jobs = ((candidate, signs, config) for candidate, signs in fresh_trials(count, config, FRESH_SEED))
    with multiprocessing.Pool(2) as pool:
        for index, outcome in enumerate(pool.imap(sweep_trial, jobs, chunksize=10)):
            totals = [a + b for a, b in zip(totals, outcome)]
            if index % 100 == 99:
                print("sweep: %d of %d trials" % (index + 1, count), flush=True)
    for name, hits in zip(names, totals):
        print("double precision, %s: %d of %d correct" % (name, hits, count))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("vectors", help="facq_cases.txt written by gen_vectors.py")
    parser.add_argument("--fresh", type=int, default=0, help="trials drawn from a seed of their own")
    parser.add_argument("--sweep", type=int, default=0,
                        help="fresh trials of the dump-sign references in double precision, then stop")
    args = parser.parse_args()

    # same trials as the testbench
    config, candidates = read_case(args.vectors, "boc_4092")
    if args.sweep:
        sweep(args.sweep, config)
        return
    method = ("decay", facq.SIGN_DECAY_SHIFT)
    misses = []
    float_misses = []
    product_misses = []
    for index, candidate in enumerate(candidates):
        if not model_correct(candidate, config):
            misses.append(index)
        cell = float_rate_cell(candidate, config)
        if not float_correct(candidate, config, method, cell):
            float_misses.append(index)
        if not float_correct(candidate, config, None, cell):
            product_misses.append(index)
        if index % 20 == 19:
            print("boc_4092: %d of %d trials modelled" % (index + 1, len(candidates)), flush=True)
    hits = len(candidates) - len(misses)
    print("boc_4092 bit-accurate model: %d of %d correct, misses %s" % (hits, len(candidates), misses))
    print("boc_4092 double precision: %d of %d correct, misses %s" % (len(candidates) - len(float_misses),
                                                                     len(candidates), float_misses))
    print("boc_4092 double precision, signs of the products: %d of %d correct, misses %s" % (
        len(candidates) - len(product_misses), len(candidates), product_misses))

    # fresh trials, the method in double precision, the product signs and the true signs
    if args.fresh:
        counts = {"model": 0, "float": 0, "product signs": 0, "true signs": 0}
        clean = [0, 0]
        inverted = [0, 0]
        for index, (candidate, signs) in enumerate(fresh_trials(args.fresh, config, FRESH_SEED)):
            hit, places = model_correct(candidate, config, signs)
            counts["model"] += hit
            tally = inverted if places else clean
            tally[0] += 1
            tally[1] += hit
            cell = float_rate_cell(candidate, config)
            counts["float"] += float_correct(candidate, config, method, cell)
            counts["product signs"] += float_correct(candidate, config, None, cell)
            counts["true signs"] += float_correct(candidate, config, signs, cell)
            if index % 100 == 99:
                print("fresh: %d of %d trials, %s" % (index + 1, args.fresh, counts), flush=True)
        for name, hits in counts.items():
            rate = hits / args.fresh
            spread = 2.0 * math.sqrt(rate * (1.0 - rate) / args.fresh)
            print("fresh trials, %s: %d of %d correct (%.3f +- %.3f)" % (name, hits, args.fresh, rate, spread))
        for trials in (8, len(candidates)):
            print("binomial floor at the fresh model rate, %d%% tail: %d of %d" % (
                round(100 * TAIL), binomial_floor(trials, counts["model"] / args.fresh, TAIL), trials))
        print("fresh trials, model: %d of %d correct without a wrong wipe-off sign, %d of %d with one or more" % (
            clean[1], clean[0], inverted[1], inverted[0]))

if __name__ == "__main__":
    main()
