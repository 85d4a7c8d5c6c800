"""Floating-point detection statistics"""

import numpy as np
from scipy import optimize, stats



# Noise passes the chi-square thresholds of a 4,092-chip code at T = 100 and 500 ms (156 of 1,000 and 200 of 200,
# fine_trials.py --boc --noise), so those records take thresholds just above the largest noise-only statistics of
# the model: 21.2 and 24.8 over 3,000 runs at T = 100 (Nf = 128), 63.8 and 65.6 over 1,200 runs at T = 500
# (Nf = 1,024), both at NB0 = 64. Fewer rate bins give fewer noise cells, so the values hold for NB0 below 64.
MEMORY_NOISE_THRESHOLDS = {100: (22 * 256, 25 * 256), 500: (64 * 256, 66 * 256)}

def cell_pfa(plane_pfa, cells):
    """False-alarm probability of one cell that gives plane_pfa over `cells` independent cells."""
    return -np.expm1(np.log1p(-plane_pfa) / cells)


def threshold_ratio(plane_pfa, cells, dof):
    """Peak-over-mean ratio of a noise-only chi-square(dof) plane for plane_pfa."""
    return stats.chi2.isf(cell_pfa(plane_pfa, cells), dof) / dof


def register_threshold(ratio):
    """SRCH_THRESHOLD value (unsigned 8.8), rounded up."""
    return int(np.ceil(ratio * 256.0))


def plane_pfa(ratio, cells, dof):
    """Plane false-alarm probability for a peak-over-mean threshold ratio."""
    return -np.expm1(cells * np.log1p(-stats.chi2.sf(ratio * dof, dof)))


def detection_probability(ratio, dof, noncentrality, cells=1):
    """Probability that the signal cell passes the threshold (Marcum Q through ncx2.sf).

    The plane mean includes the signal cell, so the test level is
    ratio * (dof + noncentrality / cells).
    """
    level = ratio * (dof + noncentrality / cells)
    return stats.ncx2.sf(level, dof, noncentrality)


def weighted_sf(level, weights, noncentralities, dof_each=2):
    """P(sum_j w_j X_j >= level) with X_j ~ ncx2(dof_each, lambda_j).

    The sum is matched in its first three cumulants to c * ncx2(nu, delta),
    which is exact when all weights are equal.
    """
    w = np.asarray(weights, dtype=float)
    lam = np.asarray(noncentralities, dtype=float)
    k1 = np.sum(w * (dof_each + lam))
    k2 = 2.0 * np.sum(w ** 2 * (dof_each + 2.0 * lam))
    k3 = 8.0 * np.sum(w ** 3 * (dof_each + 3.0 * lam))
    if np.allclose(w, w[0], rtol=1e-9):
        candidates = [w[0]]
    else:
        root = np.sqrt(max(k2 * k2 - k1 * k3 / 2.0, 0.0))
        candidates = [(k2 + root) / (2.0 * k1), (k2 - root) / (2.0 * k1)]

    # take the root with a valid noncentral chi-square, else match two cumulants
    c = k2 / (2.0 * k1)
    for value in candidates:
        delta = k2 / (2.0 * value * value) - k1 / value
        if delta >= -1e-9 and k1 / value - delta > 0:
            c = value
            break
    delta = max(k2 / (2.0 * c * c) - k1 / c, 0.0)
    nu = k1 / c - delta
    if delta <= 0.0:
        return stats.chi2.sf(level / c, nu)
    return stats.ncx2.sf(level / c, nu, delta)


def coarse_noncentrality(cn0_dbhz, coherent_s, blocks, efficiency=1.0):
    """Total noncentrality of K blocks: 2 C/N0 T per block times the correlation efficiency."""
    return 2.0 * 10.0 ** (cn0_dbhz / 10.0) * coherent_s * blocks * efficiency


def coarse_dof(blocks, pieces=1, sidebands=1):
    return 2 * blocks * pieces * sidebands


def piece_efficiency(code_spectrum_power, masks):
    """Fraction of the matched-filter noncentrality each mask keeps (BPSK or BOC code spectrum)."""
    power = np.asarray(code_spectrum_power, dtype=float)
    total = power.sum()
    return [power[lo:hi + 1].sum() / total for lo, hi in masks]


def equal_width_masks(n, pieces):
    width = n // pieces
    return [(p * width, (p + 1) * width - 1) for p in range(pieces)]


def equal_power_masks(code_spectrum_power, pieces):
    """Masks in natural bin order whose code power is as equal as the bins allow."""
    power = np.asarray(code_spectrum_power, dtype=float)
    cumulative = np.cumsum(power) / power.sum()
    edges = [0]
    for p in range(1, pieces):
        edges.append(int(np.searchsorted(cumulative, p / pieces)) + 1)
    edges.append(len(power))
    return [(edges[p], edges[p + 1] - 1) for p in range(pieces)]


def cn0_for_pd(pd, ratio, dof, noncentrality_at, cells=1, low=10.0, high=60.0):
    """C/N0 (dB-Hz) at which the float model reaches pd; noncentrality_at(cn0) gives lambda."""
    def gap(cn0):
        return detection_probability(ratio, dof, noncentrality_at(cn0), cells) - pd
    return optimize.brentq(gap, low, high, xtol=1e-4)


def fine_threshold(plane_pfa_value, cells):
    """Threshold over the noise mean of a chi-square(2) search of `cells` cells."""
    return threshold_ratio(plane_pfa_value, cells, 2)


def fine_noncentrality(cn0_dbhz, integration_s, efficiency=1.0):
    return 2.0 * 10.0 ** (cn0_dbhz / 10.0) * integration_s * efficiency


def mean_acquisition_time(dwell_s, cells, pd, pfa, penalty_factor):
    """Mean time of a single-dwell serial search over `cells` bins.

    Filter-bank BOC acquisition paper, Section 5.2. A false alarm costs
    penalty_factor dwells.
    """
    return dwell_s * (2.0 + (2.0 - pd) * (cells - 1) * (1.0 + penalty_factor * pfa)) / (2.0 * pd)


def binomial_interval(trials, probability, confidence=0.99):
    """Central interval of the count of events for a Binomial(trials, probability)."""
    low, high = stats.binom.interval(confidence, trials, probability)
    return int(low), int(high)


def clopper_pearson(events, trials, confidence=0.99):
    """Exact confidence interval of a measured proportion."""
    alpha = 1.0 - confidence
    low = stats.beta.ppf(alpha / 2, events, trials - events + 1) if events else 0.0
    high = stats.beta.ppf(1 - alpha / 2, events + 1, trials - events) if events < trials else 1.0
    return float(low), float(high)


def self_test(verbose=True):
    rng = np.random.default_rng(3)

    # noise-only planes of chi-square cells against the plane Pfa
    cells, dof, trials = 256, 8, 20000
    ratio = threshold_ratio(0.05, cells, dof)
    x = rng.chisquare(dof, size=(trials, cells))
    rate = np.mean(x.max(axis=1) >= ratio * x.mean(axis=1))
    low, high = clopper_pearson(int(rate * trials), trials)
    if verbose:
        print(f"stats self-test: plane Pfa 0.05 measured {rate:.4f} (99% interval {low:.4f} to {high:.4f})")
    if not low <= plane_pfa(ratio, cells, dof) <= high:
        raise AssertionError("plane Pfa prediction outside the interval")

    # signal cell against the ncx2 prediction
    lam = 30.0
    y = rng.noncentral_chisquare(dof, lam, size=trials)
    measured = np.mean(y >= ratio * (dof + lam / cells))
    predicted = detection_probability(ratio, dof, lam, cells)
    if verbose:
        print(f"stats self-test: Pd predicted {predicted:.4f}, measured {measured:.4f}")
    if abs(measured - predicted) > 0.02:
        raise AssertionError("Pd prediction departs from simulation")

    # a perfect detector finds the cell halfway through the search on average
    if abs(mean_acquisition_time(1e-3, 101, 1.0, 0.0, 1.0) - 51e-3) > 1e-12:
        raise AssertionError("mean acquisition time")

    # unequal piece weights against simulation
    weights = np.array([1.0, 1.3, 0.8, 1.1])
    lams = np.array([4.0, 6.0, 2.0, 5.0])
    total = sum(w * rng.noncentral_chisquare(2 * 4, l, size=trials) for w, l in zip(weights, lams))
    level = np.quantile(total, 0.3)
    predicted = weighted_sf(level, weights, lams, 8)
    if verbose:
        print(f"stats self-test: weighted sum P(Q >= level) predicted {predicted:.4f}, measured 0.7000")
    if abs(predicted - 0.7) > 0.01:
        raise AssertionError("weighted chi-square approximation departs from simulation")


if __name__ == "__main__":
    self_test()
    print("stats self-test passed")
