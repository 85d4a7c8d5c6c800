#!/usr/bin/env python3
"""Fine acquisition trials on model R(n)"""

import argparse
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
from itz_model import facq, facq_float, rn  # noqa: E402

REQUIRED = 0.95
CN0_DBHZ = 30.0
T_MS = 500
NB = 20
NB0 = 64
LOG2_NF = 9
DUMP_SCALE = 4096.0
PFA = 1e-3

# 4,092-chip BOC(1,1) code: 1 ms dumps of a quarter period, one symbol per 4 ms period
BOC_NB = 4
BOC_SECONDARY = "0011100000001010110110010"

# Doppler at R(0) against the coarse Doppler, half the 500 Hz coarse step of M_f = T as in the C/A trials
BOC_OFFSET_HZ = 250.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--quick", action="store_true", help="20 trials for CI")
    parser.add_argument("--trials", type=int, default=None)
    parser.add_argument("--seed", type=int, default=500)
    parser.add_argument("--code-error", type=float, default=0.0,
                        help="largest code error in chips, drawn uniformly (the requirement draws none)")
    parser.add_argument("--boc", action="store_true", help="4,092-chip BOC(1,1) code with a 25-chip secondary code")
    parser.add_argument("--boc-offset", type=float, default=BOC_OFFSET_HZ,
                        help="largest Doppler offset at R(0) from the coarse Doppler of a BOC trial, Hz")
    parser.add_argument("--thresholds", type=int, nargs=2, default=None, metavar=("RATE", "RESIDUAL"),
                        help="with --boc: FA_RATE_THR and FA_RES_THR register values instead of the chi-square ones")
    parser.add_argument("--noise", type=int, default=0, metavar="T_MS",
                        help="with --boc: noise-only trials at T = T_MS ms, counting records that pass both tests")
    args = parser.parse_args()
    trials = args.trials or (20 if args.quick else 200)
    mode = ("quick" if args.quick else "full") + ("_code_error" if args.code_error else "")
    if args.boc and args.noise:
        return boc_noise(args, args.trials or 1000)
    if args.boc:
        return boc_trials(args, trials, "boc_" + mode)
    rng = np.random.default_rng(args.seed)

    # chi-square thresholds of the unit document, two degrees of freedom
    rate_cells = 3 * (NB0 + 1) * NB
    rate_thr = int(np.ceil(np.log(rate_cells / PFA) * 256))
    res_thr = int(np.ceil(np.log(6 * (1 << LOG2_NF) / PFA) * 256))
    rate_bin = 1000.0 / NB0
    residual_bin = 1000.0 / (1 << LOG2_NF)
    depth = T_MS + 2 * NB - 1
    print(f"fine trials: {trials} at {CN0_DBHZ} dB-Hz, T={T_MS} ms, NB={NB}, NB0={NB0}, Nf={1 << LOG2_NF}, "
          f"code error within {args.code_error} chip, rate threshold {rate_thr}/256, residual threshold {res_thr}/256")

    correct = 0
    passed = 0
    start = time.time()
    for trial in range(trials):
        f0 = rng.uniform(-250.0, 250.0)
        alpha = rng.uniform(-500.0, 500.0)
        b0 = int(rng.integers(0, NB))
        bits = rng.integers(0, 2, size=depth // NB + 2)
        code_error = rng.uniform(-args.code_error, args.code_error)
        values = rn.dumps(depth, CN0_DBHZ, f0, alpha, b0, NB, bits, code_error=code_error, rng=rng)
        result = facq.fine_acquisition(rn.to_dump_words(values, DUMP_SCALE), facq.fa_cfg_word(T_MS, NB, NB0, LOG2_NF),
                                       rate_thr, res_thr, 0, high_dynamic=True)
        truth = rn.truth_doppler_at_centre(f0, alpha, b0, NB, T_MS)
        correct += score_trial(trial, result, b0, f0, alpha, truth, rate_bin, residual_bin)
        passed += result["passed"]
        if (trial + 1) % 20 == 0:
            print(f"  {trial + 1} trials, {correct} correct, {passed} passed both tests, {time.time() - start:.0f} s")

    fraction = correct / trials
    print(f"MEASURE fine_correct_{mode} {correct}/{trials} ({100 * fraction:.1f}%)")
    print(f"MEASURE fine_passed_{mode} {passed}/{trials}")
    return verdict(fraction)


def score_trial(trial, result, b0, f0, alpha, truth, rate_bin, residual_bin):
    """Whether a record has the right edge, rate within half a rate bin and Doppler within half a residual
    bin. A miss is printed."""
    rate_error = result["rate"] / 65536.0 - alpha
    doppler_error = result["doppler_centre"] / 256.0 - truth
    good = (result["b0"] == b0 and abs(rate_error) <= rate_bin / 2 and abs(doppler_error) <= residual_bin / 2)
    if not good:
        print(f"MISS trial {trial}: edge {result['b0']} (true {b0}), rate error {rate_error:+.2f} Hz/s, "
              f"Doppler error {doppler_error:+.3f} Hz, f0 {f0:+.1f} Hz, rate {alpha:+.1f} Hz/s, "
              f"passed {result['passed']}")
    return good


def verdict(fraction):
    """Exit status of a trial run against the required fraction."""
    if fraction < REQUIRED:
        print(f"FAIL {100 * fraction:.1f}% correct, {100 * REQUIRED:.0f}% required")
        return 1
    print(f"PASS {100 * fraction:.1f}% correct, {100 * REQUIRED:.0f}% required")
    return 0


def boc_trials(args, trials, mode):
    """The same trials on the quarter-period dumps of a 4,092-chip BOC(1,1) code. The symbol edge follows from a
    random code phase at the fine start, and each symbol carries its data sign and the signal's and the replica's
    secondary chips."""
    rng = np.random.default_rng(args.seed)
    rate_cells = 3 * (NB0 + 1) * facq.edge_hypotheses(4, BOC_NB)
    rate_thr = int(np.ceil(np.log(rate_cells / PFA) * 256))
    res_thr = int(np.ceil(np.log(facq.residual_cells(4, LOG2_NF) / PFA) * 256))
    if args.thresholds:
        rate_thr, res_thr = args.thresholds
    rate_bin = 1000.0 / NB0
    residual_bin = 1000.0 / (1 << LOG2_NF)
    depth = T_MS + 2 * BOC_NB - 1
    print(f"fine trials, 4,092-chip BOC(1,1): {trials} at {CN0_DBHZ} dB-Hz, T={T_MS} ms, 1 ms dumps, symbol of "
          f"{BOC_NB} dumps, NB0={NB0}, Nf={1 << LOG2_NF}, code error within {args.code_error} chip, rate threshold "
          f"{rate_thr}/256, residual threshold {res_thr}/256")

    correct = 0
    passed = 0
    float_correct = 0
    start = time.time()
    for trial in range(trials):
        f0 = rng.uniform(-args.boc_offset, args.boc_offset)
        alpha = rng.uniform(-500.0, 500.0)
        b0 = int(rng.integers(0, BOC_NB))
        phase = int(rng.integers(0, len(BOC_SECONDARY)))
        data = rng.choice([-1, 1], size=depth // BOC_NB + 2)
        code_error = rng.uniform(-args.code_error, args.code_error)

        # sign k covers the period k after the fine start, whose replica secondary index is k
        signs = rn.symbol_signs(len(data), [int(c) for c in BOC_SECONDARY], phase, 0, data)
        values = rn.dumps(depth, CN0_DBHZ, f0, alpha, b0, BOC_NB, (1 - signs) // 2, code_error=code_error, rng=rng,
                          boc=True)
        result = facq.fine_acquisition(rn.to_dump_words(values, DUMP_SCALE),
                                       facq.fa_cfg_word(T_MS, NB, NB0, LOG2_NF), rate_thr, res_thr, 0,
                                       high_dynamic=True, period=4, edge=b0)
        truth = rn.truth_doppler_at_centre(f0, alpha, b0, BOC_NB, T_MS)
        correct += score_trial(trial, result, b0, f0, alpha, truth, rate_bin, residual_bin)
        passed += result["passed"]

        # same method in double precision on the same dumps
        reference = facq_float.fine_acquisition(values, T_MS, NB, NB0, LOG2_NF, rate_thr / 256.0, res_thr / 256.0,
                                                True, edges=[b0])[0]
        float_correct += (reference["passed"] and abs(reference["rate"] - alpha) <= rate_bin / 2
                          and abs(reference["doppler_centre"] - truth) <= residual_bin / 2)
        if (trial + 1) % 20 == 0:
            print(f"  {trial + 1} trials, {correct} correct, {passed} passed both tests, {float_correct} correct in "
                  f"double precision, {time.time() - start:.0f} s")

    fraction = correct / trials
    print(f"MEASURE fine_correct_{mode} {correct}/{trials} ({100 * fraction:.1f}%)")
    print(f"MEASURE fine_passed_{mode} {passed}/{trials}")
    print(f"MEASURE fine_correct_{mode}_float {float_correct}/{trials}")
    return verdict(fraction)


def boc_noise(args, trials):
    """Noise-only records of a 4,092-chip code at the chi-square thresholds of its cells. The count has no target,
    because the statistics of a long code do not follow the chi-square law."""
    rng = np.random.default_rng(args.seed)
    t_ms = args.noise
    log2_nf = max(6, int(np.ceil(np.log2(t_ms))))
    rate_thr = int(np.ceil(np.log(3 * (NB0 + 1) * facq.edge_hypotheses(4, BOC_NB) / PFA) * 256))
    res_thr = int(np.ceil(np.log(facq.residual_cells(4, log2_nf) / PFA) * 256))
    if args.thresholds:
        rate_thr, res_thr = args.thresholds
    depth = t_ms + 2 * BOC_NB - 1
    print(f"fine noise trials, 4,092-chip BOC(1,1): {trials} at T={t_ms} ms, NB0={NB0}, Nf={1 << log2_nf}, rate "
          f"threshold {rate_thr}/256, residual threshold {res_thr}/256")
    rate_passed = 0
    passed = 0
    start = time.time()
    for trial in range(trials):
        b0 = int(rng.integers(0, BOC_NB))
        values = rn.dumps(depth, -np.inf, 0.0, 0.0, b0, BOC_NB, np.zeros(depth // BOC_NB + 2, dtype=int), rng=rng,
                          boc=True)
        result = facq.fine_acquisition(rn.to_dump_words(values, DUMP_SCALE),
                                       facq.fa_cfg_word(t_ms, NB, NB0, log2_nf), rate_thr, res_thr, 0,
                                       high_dynamic=True, period=4, edge=b0)
        rate_passed += result["rate_pass"]
        passed += result["passed"]
        if (trial + 1) % max(1, trials // 10) == 0:
            print(f"  {trial + 1} trials, {rate_passed} passed the rate test, {passed} both, "
                  f"{time.time() - start:.0f} s")
    print(f"MEASURE fine_noise_rate_pass_boc_t{t_ms} {rate_passed}/{trials}")
    print(f"MEASURE fine_noise_pass_boc_t{t_ms} {passed}/{trials} (chi-square prediction {PFA * trials:.1f} at its "
          f"thresholds)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
