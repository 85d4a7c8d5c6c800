#!/usr/bin/env python3
"""Expected outcome of the 4,092-chip BOC fine acquisition trials."""

import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gen_vectors  # noqa: E402
from gen_vectors import facq  # noqa: E402

PERIOD = 4
FRESH_SEED = 40920
TAIL = 0.01
LOCAL_DECAY = 0.75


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
    r, _ = facq.requantize(candidate["words"][:, :length + 1])
    d = facq.products(r, length, 1)
    chosen = result.get("chosen", {"k": result["k"]})
    _, q = facq.rate_bins(config[2], True, PERIOD)
    increment = int(q[chosen["k"]]) & 0xFFFFFFFF
    n = np.arange(d.shape[1], dtype=np.int64)
    e = facq.derotate(d[result["tap"]], ((n * increment) & 0xFFFFFFFF) >> 24)
    _, sigma = facq.block_signs(e[:length])
    data = np.concatenate([[1], np.cumprod(sigma[:length - 1])])
    counts = []
    for polarity in (0, 1):
        error = data * signs[:length] * signs[0] * (-1) ** (polarity * np.arange(length))
        counts.append(int(np.sum(error[1:] != error[:-1])))
    return min(counts)


def local_signs(x, steps):
    """Dump signs decided against a decaying sum of the earlier decided dumps, moved on by the product phase."""
    signs = np.ones(len(x))
    reference = x[0] * np.exp(1j * steps[0])
    for m in range(1, len(x)):
        signs[m] = 1 if (x[m] * np.conj(reference)).real >= 0 else -1
        if m < len(x) - 1:
            reference = (LOCAL_DECAY * reference + signs[m] * x[m]) * np.exp(1j * steps[m])
    return signs


def float_correct(candidate, config, signs=None):
    """Same method in double precision, with the decided dump signs, the true ones (an array) or signs decided
    against a local reference ("local")."""
    t_ms, _, nb0, log2_nf = config[:4]
    length = t_ms // PERIOD
    nf = 1 << log2_nf
    ts = PERIOD * 1e-3
    rates = -500.0 + np.arange(nb0 + 1) * 1000.0 / nb0
    r = (candidate["words"][..., 0] + 1j * candidate["words"][..., 1])[:, :length + 1]
    d = r[:, 1:] * np.conj(r[:, :-1])
    n = np.arange(length)

    # pick the rate cell with signs chosen against the running sum
    def select(blocks):
        total = blocks[0]
        sigma = [1]
        for block in blocks[1:]:
            sign = 1 if block.real * total.real + block.imag * total.imag >= 0 else -1
            sigma.append(sign)
            total = total + sign * block
        return abs(total) ** 2, np.array(sigma)

    best = max(((select(d[tap] * np.exp(-2j * np.pi * a * ts * ts * n))[0], tap, k)
                for tap in range(3) for k, a in enumerate(rates)))
    _, tap, best_k = best

    # run the residual transform on two bins either side
    jobs = []
    for k in range(max(0, best_k - 2), min(nb0, best_k + 2) + 1):
        derotated = d[tap] * np.exp(-2j * np.pi * rates[k] * ts * ts * n)
        _, sigma = select(derotated)
        if signs is None:
            data = np.concatenate([[1], np.cumprod(sigma[:length - 1])])
        elif isinstance(signs, str):
            mean = np.angle(np.sum(sigma * derotated))
            data = local_signs(r[tap, :length], mean + 2.0 * np.pi * rates[k] * ts * ts * n)
        else:
            data = signs[:length] * signs[0]
        v = 2 * n + 1 - length
        x = np.zeros(nf, dtype=complex)
        x[:length] = data * r[tap, :length] * np.exp(-2j * np.pi * rates[k] * ts * ts * v * v / 8.0)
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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("vectors", help="facq_cases.txt written by gen_vectors.py")
    parser.add_argument("--fresh", type=int, default=0, help="trials drawn from a seed of their own")
    args = parser.parse_args()

    # same trials as the testbench
    config, candidates = read_case(args.vectors, "boc_4092")
    misses = []
    float_misses = []
    local_misses = []
    for index, candidate in enumerate(candidates):
        if not model_correct(candidate, config):
            misses.append(index)
        if not float_correct(candidate, config):
            float_misses.append(index)
        if not float_correct(candidate, config, "local"):
            local_misses.append(index)
        if index % 20 == 19:
            print("boc_4092: %d of %d trials modelled" % (index + 1, len(candidates)), flush=True)
    hits = len(candidates) - len(misses)
    print("boc_4092 bit-accurate model: %d of %d correct, misses %s" % (hits, len(candidates), misses))
    print("boc_4092 double precision: %d of %d correct, misses %s" % (len(candidates) - len(float_misses),
                                                                     len(candidates), float_misses))
    print("boc_4092 double precision, signs against a local reference: %d of %d correct, misses %s" % (
        len(candidates) - len(local_misses), len(candidates), local_misses))
    p = hits / len(candidates)
    for trials in (8, len(candidates)):
        floor = binomial_floor(trials, p, TAIL)
        print("binomial floor at p = %.2f, %d%% tail: %d of %d" % (p, round(100 * TAIL), floor, trials))

    # fresh trials, the method in double precision and with the true signs
    if args.fresh:
        counts = {"model": 0, "float": 0, "true signs": 0, "local reference": 0}
        clean = [0, 0]
        inverted = [0, 0]
        for index, (candidate, signs) in enumerate(fresh_trials(args.fresh, config, FRESH_SEED)):
            hit, places = model_correct(candidate, config, signs)
            counts["model"] += hit
            tally = inverted if places else clean
            tally[0] += 1
            tally[1] += hit
            counts["float"] += float_correct(candidate, config)
            counts["true signs"] += float_correct(candidate, config, signs)
            counts["local reference"] += float_correct(candidate, config, "local")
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
