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
from itz_model import facq_float  # noqa: E402

PERIOD = 4
FRESH_SEED = 40920
TAIL = 0.01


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
            depth = values[19]
            words = None
            if values[1] not in (2, 10, 11):
                raw = np.array([[int(x, 16) for x in tokens[line + n].split()] for n in range(depth)], dtype=np.int64)
                raw = np.where(raw >= 1 << 27, raw - (1 << 28), raw)
                words = raw.reshape(depth, 3, 2).transpose(1, 0, 2)
                line += depth
            coarse = values[3] - (1 << 32) if values[3] >= 1 << 31 else values[3]
            candidates.append({"coarse": coarse, "rate": values[11] / 65536.0, "residual": values[12] / 65536.0,
                               "edge": values[10], "words": words})
        if fields[1] == name:
            return config, candidates
    raise SystemExit("case %s not found in %s" % (name, path))


def correct(rate_hz, centre_hz, candidate, config):
    """Target criterion of the testbench: rate within half a rate bin, Doppler at t_c within half a residual bin."""
    t_ms, _, nb0, log2_nf = config[:4]
    length = (t_ms // gen_vectors.MEMORY_NB) * gen_vectors.MEMORY_NB
    centre_s = (candidate["edge"] + length / 2.0) * 1e-3
    truth = candidate["coarse"] / 256.0 + candidate["residual"] + candidate["rate"] * centre_s
    return (abs(rate_hz - candidate["rate"]) <= 500.0 / nb0
            and abs(centre_hz - truth) <= 500.0 / (1 << log2_nf))


def model_correct(candidate, config):
    """Bit-accurate model of one candidate against the truth, as the testbench reads its record."""
    t_ms, nb, nb0, log2_nf, rate_thr, res_thr = config[:6]
    result = facq.fine_acquisition(candidate["words"], facq.fa_cfg_word(t_ms, nb, nb0, log2_nf), rate_thr, res_thr,
                                   candidate["coarse"], True, PERIOD, edge=candidate["edge"])
    centre_s = (result["b0"] + result["window"] / 2.0) * 1e-3
    rate_hz = result["record_rate"] / 256.0
    centre_hz = result["doppler_start"] / 256.0 + rate_hz * centre_s
    return bool(result["passed"] and result["b0"] == candidate["edge"] and correct(rate_hz, centre_hz, candidate,
                                                                                     config))


def float_correct(candidate, config):
    """Same method in double precision on the same dump words."""
    t_ms, nb, nb0, log2_nf, rate_thr, res_thr = config[:6]
    values = candidate["words"][..., 0] + 1j * candidate["words"][..., 1]
    result = facq_float.fine_acquisition(values, t_ms, nb, nb0, log2_nf, rate_thr / 256.0, res_thr / 256.0, True,
                                         edges=[candidate["edge"]])[0]
    centre_hz = candidate["coarse"] / 256.0 + result["doppler_centre"]
    return bool(result["passed"] and correct(result["rate"], centre_hz, candidate, config))


def fresh_correct(job):
    """Bit-accurate model outcome of one fresh trial."""
    candidate, config = job
    return model_correct(candidate, config)


def fresh_model_rate(count, config, pool):
    """Correct trials of the bit-accurate model over fresh trials, run on a process pool."""
    jobs = ((candidate, config) for candidate in fresh_trials(count, config, FRESH_SEED))
    return sum(pool.imap(fresh_correct, jobs, chunksize=20))


def fresh_trials(count, config, seed):
    """Trials of the boc_4092 signal model (pilot) drawn from a seed of their own."""
    rng = np.random.default_rng(seed)
    depth = gen_vectors.memory_depth(config[0])
    for _ in range(count):
        rate = rng.uniform(-500.0, 500.0)
        residual = rng.uniform(-gen_vectors.MEMORY_RESIDUAL_HZ, gen_vectors.MEMORY_RESIDUAL_HZ)
        coarse = 256 * 500 * int(rng.integers(-10, 11))
        edge = int(rng.integers(gen_vectors.MEMORY_NB))
        signs = gen_vectors.memory_signs(rng, depth // gen_vectors.MEMORY_NB + 2, False)
        taps = gen_vectors.memory_dumps(rng, depth, edge, rate, residual, signs, 30.0, 0.0)
        words = np.zeros((3, depth, 2), dtype=np.int64)
        for tap, values in enumerate(taps):
            words[tap, :, 0] = [gen_vectors.quantize(v.real) for v in values]
            words[tap, :, 1] = [gen_vectors.quantize(v.imag) for v in values]
        yield {"coarse": coarse, "rate": rate, "residual": residual, "edge": edge, "words": words}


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
    parser.add_argument("--case", default="boc_4092")
    parser.add_argument("--fresh", type=int, default=0, help="trials drawn from a seed of their own")
    args = parser.parse_args()

    # same trials as the testbench
    config, candidates = read_case(args.vectors, args.case)
    misses = []
    float_misses = []
    for index, candidate in enumerate(candidates):
        if candidate["words"] is None:
            continue
        if not model_correct(candidate, config):
            misses.append(index)
        if not float_correct(candidate, config):
            float_misses.append(index)
        if index % 20 == 19:
            print("%s: %d of %d trials modelled" % (args.case, index + 1, len(candidates)), flush=True)
    print("%s bit-accurate model: %d of %d correct, misses %s" % (args.case, len(candidates) - len(misses),
                                                                  len(candidates), misses))
    print("%s double precision: %d of %d correct, misses %s" % (args.case, len(candidates) - len(float_misses),
                                                               len(candidates), float_misses))

    # fresh trials of the bit-accurate model and the same method in double precision
    if args.fresh:
        counts = {"model": 0, "float": 0}
        for index, candidate in enumerate(fresh_trials(args.fresh, config, FRESH_SEED)):
            counts["model"] += model_correct(candidate, config)
            counts["float"] += float_correct(candidate, config)
            if index % 100 == 99:
                print("fresh: %d of %d trials, %s" % (index + 1, args.fresh, counts), flush=True)
        for name, hits in counts.items():
            rate = hits / args.fresh
            spread = 2.0 * math.sqrt(rate * (1.0 - rate) / args.fresh)
            print("fresh trials, %s: %d of %d correct (%.3f +- %.3f)" % (name, hits, args.fresh, rate, spread))
        for trials in (8, 100):
            print("binomial floor at the fresh model rate, %d%% tail: %d of %d" % (
                round(100 * TAIL), binomial_floor(trials, counts["model"] / args.fresh, TAIL), trials))


if __name__ == "__main__":
    main()
