#!/usr/bin/env python3
"""Worst-case cycles per candidate of the itz_facq schedule."""

import argparse
import random

CLOCK_HZ = 425_000_000
SLOTS = 8

# Set the pass costs in cycles
SEQ_MUL = 133
FIRST_BIN_SETUP = 3 * SEQ_MUL + 8
NEXT_BIN_SETUP = 12
DRAIN = 16
COARSE_JOB = 28_744
FFT_64 = 80
FFT_2048 = 3_134


def fine_fft(nf):
    return FFT_64 if nf == 64 else FFT_2048


def product_interval(nb):
    return 8 if nb == 1 else 6


def candidate(t_ms, nb, nb0, nf_log2, long_code):
    nf = 1 << nf_log2
    products = t_ms + nb - 1
    length = (t_ms // nb) * nb
    used = min(length, nf)
    interval = product_interval(nb)

    # Count the rate stage
    product_pass = 3 * (6 * products + DRAIN)
    bin_setup = 3 * (FIRST_BIN_SETUP + nb0 * NEXT_BIN_SETUP)
    bins = bin_setup + 3 * (nb0 + 1) * (interval * products + 6 * nb + DRAIN)
    rate = product_pass + bins + 2 * SEQ_MUL + 8

    # Count the residual stage
    resid_bins = 9 if long_code else 3
    if long_code:
        jobs = 9
    else:
        jobs = 3 if nb == 1 else 6
    restream = FIRST_BIN_SETUP + (resid_bins - 1) * NEXT_BIN_SETUP
    restream += resid_bins * (interval * products + DRAIN + 2 * SEQ_MUL)
    sign = resid_bins * (4 * SEQ_MUL + 20 + 9 * (5 * used + 24)) if long_code else 0
    hold = 6 * used + (nf - used) + DRAIN + fine_fft(nf) + 2 * nf + 2 * DRAIN
    resid = restream + sign + jobs * hold

    convert = 8 * SEQ_MUL
    work = rate + resid + convert
    wait = jobs * 5 * COARSE_JOB
    return {
        "rate": rate,
        "resid": resid,
        "convert": convert,
        "hold": hold,
        "wait": wait,
        "total": work + wait,
    }


def record_cycles(t_ms, nb):
    return (t_ms + 2 * nb - 1) * CLOCK_HZ // 1000


def mixed_sweep():
    """Slot freed first against seven candidates of the slower code, C/A at the register's NB with long codes."""
    misses = []
    worst = None
    swept = 0
    for t_ms in range(20, 501):
        for nf_log2 in range(6, 11):
            long_cost = candidate(t_ms, 4, 64, nf_log2, True)["total"]
            for nb in range(1, min(20, t_ms) + 1):
                ca_cost = candidate(t_ms, nb, 64, nf_log2, False)["total"]
                slowest = max(ca_cost, long_cost)
                for own, own_nb, name in ((ca_cost, nb, "C/A"), (long_cost, 4, "long code")):
                    share = (own + (SLOTS - 1) * slowest) / record_cycles(t_ms, own_nb)
                    swept += 1
                    if worst is None or share > worst[0]:
                        worst = (share, t_ms, nb, 1 << nf_log2, name)
                    if share > 1.0:
                        misses.append((share, t_ms, nb, 1 << nf_log2, name))
    return swept, worst, misses


def lane_phase_check(trials):
    """Four lane recursions of the residual phase against the direct product, modulo 2^35."""
    mask = (1 << 35) - 1
    rng = random.Random(35)
    failed = 0
    checked = 0
    for nf_log2 in range(6, 11):
        nf = 1 << nf_log2
        for _ in range(trials):
            length = rng.randrange(20, 501)
            q = rng.randrange(-(1 << 31), 1 << 31)
            start = q * (length - 1) ** 2
            first = q * (1 - length)
            for lane in range(4):
                shift = lane * lane << (2 * nf_log2 - 2)
                phase = (start + (lane * first << nf_log2) + q * shift) & mask
                increment = (4 * (first + q) + (lane * q << (nf_log2 + 1))) & mask
                for beat in range(nf // 4):
                    v = 2 * (beat + lane * nf // 4) + 1 - length
                    checked += 1
                    failed += phase != (q * v * v) & mask
                    phase = (phase + increment) & mask
                    increment = (increment + 8 * q) & mask
    return checked, failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.parse_args()
    cases = [
        ("C/A, T = 20, NB = 20, Nf = 64", 20, 20, 64, 6, False),
        ("C/A, T = 20, NB = 1, Nf = 64", 20, 1, 64, 6, False),
        ("C/A, T = 20, NB = 1, Nf = 1024", 20, 1, 64, 10, False),
        ("C/A, T = 500, NB = 20, Nf = 1024", 500, 20, 64, 10, False),
        ("4,092-chip, T = 20, Nf = 64", 20, 4, 64, 6, True),
        ("4,092-chip, T = 500, Nf = 1024", 500, 4, 64, 10, True),
    ]
    print("Computing the worst case of %d slots at %d MHz" % (SLOTS, CLOCK_HZ // 1_000_000))
    failed = 0
    for name, t_ms, nb, nb0, nf_log2, long_code in cases:
        cost = candidate(t_ms, nb, nb0, nf_log2, long_code)
        dumps = t_ms + 2 * nb - 1
        budget = dumps * CLOCK_HZ // 1000
        slots = SLOTS * cost["total"]
        verdict = "PASS" if slots <= budget else "FAIL"
        failed += verdict == "FAIL"
        print("%-34s rate %7d resid %7d wait %9d candidate %9d eight %10d record %11d %s"
              % (name, cost["rate"], cost["resid"], cost["wait"], cost["total"], slots, budget,
                 verdict))
        print("%-34s FFT hold per fine job %d" % ("", cost["hold"]))
    print("%d of %d cases within the record time" % (len(cases) - failed, len(cases)))

    # Sweep every record length, bit length, code and residual size, with NB0 = 64
    print("Sweeping T from 20 to 500 ms and Nf from 64 to 1,024")
    worst = None
    swept = 0
    for t_ms in range(20, 501):
        settings = [(nb, False) for nb in range(1, 21) if nb <= t_ms] + [(4, True)]
        for nf_log2 in range(6, 11):
            for nb, long_code in settings:
                cost = candidate(t_ms, nb, 64, nf_log2, long_code)
                share = SLOTS * cost["total"] / ((t_ms + 2 * nb - 1) * CLOCK_HZ // 1000)
                swept += 1
                if worst is None or share > worst[0]:
                    worst = (share, t_ms, nb, 1 << nf_log2, long_code)
    share, t_ms, nb, nf, long_code = worst
    verdict = "PASS" if share <= 1.0 else "FAIL"
    failed += verdict == "FAIL"
    print("%d records swept, largest share of the record time %.3f at T = %d, NB = %d, Nf = %d%s %s"
          % (swept, share, t_ms, nb, nf, ", long code" if long_code else "", verdict))

    # Mix C/A candidates at the register's NB with long codes, which run at NB = 4
    print("Sweeping one candidate against seven of the slower code")
    swept, worst, misses = mixed_sweep()
    share, t_ms, nb, nf, name = worst
    print("%d mixes swept, largest share %.3f for a %s candidate at T = %d, register NB = %d, Nf = %d"
          % (swept, share, name, t_ms, nb, nf))
    for share, t_ms, nb, nf, name in misses:
        print("KNOWN mix over the record time: %s candidate, T = %d, register NB = %d, Nf = %d, share %.3f"
              % (name, t_ms, nb, nf, share))
    print("%d mixes over the record time (listed in the known issues)" % len(misses))

    # Check the lane recursions of the residual phase
    checked, wrong = lane_phase_check(20)
    verdict = "PASS" if wrong == 0 else "FAIL"
    failed += wrong != 0
    print("Lane recursions of the residual phase: %d of %d samples equal to q v^2 %s"
          % (checked - wrong, checked, verdict))
    return 1 if failed else 0


if __name__ == "__main__":
    raise SystemExit(main())
