#!/usr/bin/env python3
"""Detection statistics of the bit-accurate model against the floating-point model"""

import argparse
import os
import sys
import time

import numpy as np
from scipy import optimize
from scipy.stats import norm

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
from itz_model import cacq, facq, facq_float, fe, rn, rsmp, siggen, stats  # noqa: E402

PLANE_PFA = 1e-3
LOSS_LIMIT_DB = 0.5
NOISE_LSB = 3.5
FE_SHIFT = 7
IF_HZ = 123.5e3
REFERENCE_CN0 = 40.0
SNAPSHOT_MAX = 65536
LOW_RATE = 8.184e6
HIGH_RATE = 32.736e6

FINE_PFA = 1e-3
FINE_NOISE_QUANTILE = 0.99
FINE_DUMP_SCALE = 4096.0
FINE_NB0 = {20: 1, 100: 8, 500: 64}
FINE_LOG2_NF = {20: 6, 100: 7, 500: 9}
RATE_CHECK_MIN_T = 100
QUICK_LEAVES_OUT = ("fine_T500_NB1_hd", "fine_T500_NB20_hd")


def boc_code():
    return siggen.memory_code(4092, seed=77)


def coarse_points():
    points = []
    for rate in (LOW_RATE, HIGH_RATE):
        tag = "r8" if rate == LOW_RATE else "r32"
        points.append(dict(name=f"ca_N2048_K20_p1_{tag}", rate=rate, output=2.048e6, log2n=11, blocks=20,
                           boc=False, sideband=0, pieces="full"))
        points.append(dict(name=f"boc_N16384_K4_p1_{tag}", rate=rate, output=4.096e6, log2n=14, blocks=4,
                           boc=True, sideband=0, pieces="full"))
    for pieces in ("width2", "width4", "power2", "power4"):
        points.append(dict(name=f"boc_N16384_K4_{pieces}_r8", rate=LOW_RATE, output=4.096e6, log2n=14, blocks=4,
                           boc=True, sideband=0, pieces=pieces))
    for mode, label in ((1, "single"), (3, "dual")):
        points.append(dict(name=f"boc_N16384_K4_{label}_r8", rate=LOW_RATE, output=4.096e6, log2n=14, blocks=4,
                           boc=True, sideband=mode, pieces="full"))
    return points


def setup(point, round_product):
    """Signal, register settings and float-model terms of one sweep point."""
    n = 1 << point["log2n"]
    rate = point["rate"]
    output = point["output"]
    if point["boc"]:
        code, code_len = boc_code(), 4092
    else:
        code, code_len = siggen.ca_code(5), siggen.CA_LEN
    bin_hz = output / n
    doppler = 5.25 * bin_hz
    ratio = rate / output
    count = int(np.ceil((point["blocks"] * n + 8) * ratio)) + 64

    # code phase puts the peak near a third of the block
    code_offset = n // 3 + 0.3
    chips = (-code_offset * siggen.CHIP_RATE / output) % code_len
    signal = siggen.Signal(code, doppler_hz=doppler, code_phase_chips=chips, boc=point["boc"])

    rs_rate = round(output / rate * 2 ** 32)
    rs_shift = int(round(np.log2(53.0 * np.sqrt(ratio) / 2.0)))
    code_inc = round(siggen.CHIP_RATE / output * 2 ** 32)
    code_spectrum_float = np.fft.fft(cacq.code_samples(code, code_len, point["boc"], point["sideband"], code_inc,
                                                       point["log2n"]).astype(float))
    power = np.abs(code_spectrum_float) ** 2
    kind = point["pieces"]
    if kind == "full":
        masks = [(0, n - 1)]
    elif kind.startswith("width"):
        masks = stats.equal_width_masks(n, int(kind[-1]))
    else:
        masks = stats.equal_power_masks(power, int(kind[-1]))
    sb_rot = round(siggen.CHIP_RATE / bin_hz) if point["sideband"] else 0
    cfg = dict(slot=1, log2n=point["log2n"], blocks=point["blocks"], sideband=point["sideband"], sb_rot=sb_rot,
               mask_count=len(masks), masks=masks, dop_start=round(doppler / bin_hz * 65536), dop_step=0,
               dop_count=1, dop_start_hz=0, dop_step_hz=0, threshold=0, code_inc=code_inc, dedup=2,
               fine_start=0, tag_sample=0, tag_phase=0, search_id=0, round_product=round_product)
    jobs = point["blocks"] * len(masks) * len(cacq.sideband_offsets(cfg))
    ratio_threshold = stats.threshold_ratio(PLANE_PFA, n, 2 * jobs)
    cfg["threshold"] = stats.register_threshold(ratio_threshold)
    setup_values = dict(point=point, n=n, code=code, code_len=code_len, signal=signal, count=count, cfg=cfg,
                        rs_rate=rs_rate, rs_shift=rs_shift, masks=masks, jobs=jobs,
                        code_spectrum_float=code_spectrum_float)
    setup_values.update(float_model(setup_values))
    return setup_values


def float_resample(values, rate_word):
    """Accumulate and dump in double precision with the dump pattern of the rate NCO."""
    index = np.arange(len(values), dtype=np.int64)
    carry = ((index + 1) * rate_word) >> 32 > (index * rate_word) >> 32
    dumps = np.nonzero(carry)[0]
    starts = np.concatenate([[0], dumps[:-1] + 1])
    total = np.concatenate([[0], np.cumsum(values)])
    return total[dumps + 1] - total[starts], dumps - starts + 1, starts


def float_model(s):
    """Per-job signal amplitudes and noise variances of the double-precision chain at REFERENCE_CN0."""
    cfg = s["cfg"]
    n = s["n"]
    rate = s["point"]["rate"]
    t = np.arange(s["count"]) / rate
    amplitude = NOISE_LSB * np.sqrt(2.0 * 10.0 ** (REFERENCE_CN0 / 10.0) / rate)
    clean = amplitude * s["signal"].baseband(t)
    outputs, counts, starts = float_resample(clean, s["rs_rate"])

    # snapshot from the second output, as after a go at sample 0
    first = 1
    snap = outputs[first:first + cfg["blocks"] * n].reshape(cfg["blocks"], n)
    sample_noise = NOISE_LSB ** 2 * np.mean(counts[first:first + cfg["blocks"] * n])
    sub_bin = cfg["dop_start"] & 0xFFFF
    rotation = cfg["dop_start"] >> 16
    wipe = np.exp(-2j * np.pi * np.arange(n) * sub_bin / 65536.0 / n)
    spectra = np.fft.fft(snap * wipe, axis=1)
    code = s["code_spectrum_float"]
    k = np.arange(n)

    # every job: peak amplitude and noise variance per rail
    amplitudes = []
    variances = []
    plane = np.zeros(n)
    for block in range(cfg["blocks"]):
        for lo, hi in s["masks"]:
            keep = (k >= lo) & (k <= hi)
            for offset in cacq.sideband_offsets(cfg):
                y = spectra[block, (k + rotation + offset) % n] * np.conj(code) * keep
                z = np.fft.ifft(y) * n
                plane += np.abs(z) ** 2
                amplitudes.append(z)
                variances.append(n * sample_noise * np.sum(np.abs(code[keep]) ** 2))
    peak = int(np.argmax(plane))
    lam = np.array([np.abs(z[peak]) ** 2 for z in amplitudes]) / np.array(variances)
    weights = np.array(variances)
    signal_mean = np.mean(plane)
    return dict(peak=peak, lam_ref=lam, weights=weights, signal_mean_ref=signal_mean,
                tag_first_input=int(starts[first]))


def float_pd(s, cn0):
    scale = 10.0 ** ((cn0 - REFERENCE_CN0) / 10.0)
    lam = s["lam_ref"] * scale
    level = s["cfg"]["threshold"] / 256.0 * (np.sum(2.0 * s["weights"]) + s["signal_mean_ref"] * scale)
    return stats.weighted_sf(level, s["weights"], lam)


def cn0_for(s, pd):
    return optimize.brentq(lambda cn0: float_pd(s, cn0) - pd, 0.0, 70.0, xtol=1e-4)


def monte_carlo(s, cn0, trials, seed, batch=8):
    """Fraction of trials whose plane is detected with its peak within one cell of the true peak."""
    cfg = s["cfg"]
    n = s["n"]
    point = s["point"]
    code_spectrum, code_exponent = cacq.code_spectrum(s["code"], s["code_len"], point["boc"], cfg["sideband"],
                                                      cfg["code_inc"], point["log2n"])
    signal = s["signal"]
    signal.cn0_dbhz = cn0
    rng = np.random.default_rng(seed)
    hits = 0
    cell_hits = 0
    for first in range(0, trials, batch):
        count = min(batch, trials - first)
        snapshots = []
        for trial in range(count):
            signal.carrier_phase_cycles = float(rng.uniform())
            fe_i, fe_q, truth = siggen.generate([signal], point["rate"], s["count"], bits=4, if_hz=IF_HZ,
                                                seed=int(rng.integers(1 << 30)), noise_lsb=NOISE_LSB)
            samples = fe.front_end(fe_i, fe_q, 2, FE_SHIFT, round(IF_HZ / point["rate"] * 2 ** 32))
            snap = rsmp.capture(samples, s["rs_shift"], 0, s["rs_rate"], 0, cfg["blocks"] * n // 8)
            snapshots.append(snap["samples"])
        spectra, exponents = cacq.signal_spectra(np.array(snapshots), cfg["dop_start"] & 0xFFFF, point["log2n"],
                                                 cfg["blocks"])
        cells, e_a = cacq.planes(spectra, exponents, code_spectrum, code_exponent, cfg["dop_start"] >> 16, cfg)
        for trial in range(count):
            result = cacq.detect(cells[trial], e_a[trial], cfg)
            near = cacq.circular_distance(result["n1"], s["peak"], n) <= 1
            hits += result["detected"] and near
            cell_hits += (int(cells[trial][s["peak"]]) << point["log2n"]) * 256 >= cfg["threshold"] * result["sum"]
    return hits / trials, cell_hits / trials


def run_point(point, trials, seed, round_product, levels):
    start = time.time()
    s = setup(point, round_product)
    print(f"{point['name']}: N={s['n']} K={point['blocks']} jobs/plane={s['jobs']} "
          f"masks={s['masks']} threshold {s['cfg']['threshold']}/256 true peak {s['peak']}")
    worst = 0.0
    ok = True
    for target in levels:
        cn0 = cn0_for(s, target)
        pd, cell_pd = monte_carlo(s, cn0, trials, seed + int(target * 100))
        sigma = np.sqrt(max(pd * (1 - pd), 0.25 / trials) / trials)
        if 0.0 < pd < 1.0:
            equivalent = cn0_for(s, pd)
            loss = cn0 - equivalent
            slope = (float_pd(s, cn0 + 0.05) - float_pd(s, cn0 - 0.05)) / 0.1
            spread = sigma / slope
            text = f"loss {loss:+.2f} dB (+-{spread:.2f} dB one sigma)"
            worst = max(worst, abs(loss))
            ok = ok and abs(loss) <= LOSS_LIMIT_DB
        else:
            text = "loss not measurable (Monte Carlo Pd at 0 or 1)"
            ok = False
            worst = float("inf")
        print(f"  {point['name']}: float Pd {target:.2f} at {cn0:.2f} dB-Hz, bit-accurate Pd {pd:.3f} "
              f"(true cell over threshold {cell_pd:.3f}, {trials} trials), {text}, {time.time() - start:.0f} s")
    return ok, worst


def fine_points():
    points = []
    for t in (20, 100, 500):
        for nb in (1, 20):
            for high_dynamic in (True, False):
                build = "hd" if high_dynamic else "terr"
                points.append(dict(name=f"fine_T{t}_NB{nb}_{build}", t=t, nb=nb, nb0=FINE_NB0[t],
                                   log2_nf=FINE_LOG2_NF[t], high_dynamic=high_dynamic))
    return points


def fine_scenario(point, seed, index, trial):
    """Truth of one fine trial and the generator of its noise, equal at every C/N0."""
    rng = np.random.default_rng([seed, index, trial, 0])
    nb = point["nb"]
    depth = point["t"] + 2 * nb - 1
    truth = dict(f0=rng.uniform(-250.0, 250.0),
                 rate=rng.uniform(-500.0, 500.0) if point["high_dynamic"] else 0.0,
                 b0=int(rng.integers(0, nb)), bits=rng.integers(0, 2, size=depth // nb + 2))

    # NB = 1 runs with constant data, because a data sign on every dump makes both polarities the same tone
    # 500 Hz apart, and the Doppler cannot be resolved
    if nb == 1:
        truth["bits"][:] = 0
    truth["edges"] = equivalent_edges(point, truth)
    return truth


def equivalent_edges(point, truth):
    """Edge hypotheses whose noise-free blocks are as coherent as those of the true edge.

    The differential products carry B_j B_(j+1), so a record whose product signs change too rarely cannot
    single out the edge. Such edges count as right, with the Doppler truth taken at their own window centre.
    """
    nb = point["nb"]
    t = point["t"]
    count = t + nb - 1
    signs = rn.data_signs(t + 2 * nb - 1, truth["b0"], nb, truth["bits"])
    product = signs[nb:nb + count] * signs[:count]
    blocks = t // nb
    scores = [np.sum(np.abs(product[b0:b0 + blocks * nb].reshape(blocks, nb).sum(axis=1))) for b0 in range(nb)]
    return [b0 for b0 in range(nb) if scores[b0] == scores[truth["b0"]]]


def fine_values(point, truth, cn0, seed, index, trial):
    nb = point["nb"]
    depth = point["t"] + 2 * nb - 1
    noise_rng = np.random.default_rng([seed, index, trial, 1])
    return rn.dumps(depth, cn0, truth["f0"], truth["rate"], truth["b0"], nb, truth["bits"], rng=noise_rng)


def fine_correct(point, truth, passed, b0, rate_hz_s, doppler_hz):
    # a 20 ms record cannot resolve the rate, so only longer records check it
    rate_bin = 1000.0 / point["nb0"] if point["high_dynamic"] else 0.0
    if point["t"] < RATE_CHECK_MIN_T:
        rate_bin = float("inf")
    residual_bin = 1000.0 / (1 << point["log2_nf"])
    centre = rn.truth_doppler_at_centre(truth["f0"], truth["rate"], b0, point["nb"], point["t"])
    return bool(passed and b0 in truth["edges"] and abs(rate_hz_s - truth["rate"]) <= rate_bin / 2 + 1e-9
                and abs(doppler_hz - centre) <= residual_bin / 2)


def bit_accurate_rate(result, point):
    """Rate in Hz/s of the bit-accurate model, which includes the quarter-bin step h."""
    return result["rate"] / 65536.0


def fine_thresholds(point, trials, seed, index):
    """Register values of the rate and residual tests.

    The rate threshold is the larger of the chi-square value and the noise-only quantile of the
    double-precision model, because sign selection raises the noise-only statistic.
    """
    cells = 3 * (point["nb0"] + 1 if point["high_dynamic"] else 1) * point["nb"]
    chi_square = np.log(cells / FINE_PFA)
    depth = point["t"] + 2 * point["nb"] - 1
    rng = np.random.default_rng([seed, index, 99])
    ratios = []
    for first in range(0, trials, 20):
        count = min(20, trials - first)
        noise = np.stack([rn.dumps(depth, -np.inf, 0.0, 0.0, 0, point["nb"], np.zeros(depth + 2, dtype=int), rng=rng)
                          for _ in range(count)])
        statistic, _, _, energy, _ = facq_float.rate_stage(noise, point["t"], point["nb"], point["nb0"],
                                                           point["high_dynamic"])
        flat = statistic.reshape(count, -1)
        best = np.argmax(flat, axis=1)
        tap = np.unravel_index(best, statistic.shape[1:])[0]
        ratios.extend(flat[np.arange(count), best] / energy[np.arange(count), tap])
    quantile = float(np.quantile(ratios, FINE_NOISE_QUANTILE))
    rate_thr = stats.register_threshold(max(chi_square, quantile))
    res_thr = stats.register_threshold(np.log(6 * (1 << point["log2_nf"]) / FINE_PFA))
    return rate_thr, res_thr, chi_square, quantile


def fine_float_pd(point, cn0, trials, seed, index, rate_thr, res_thr):
    hits = 0
    for first in range(0, trials, 20):
        batch = range(first, min(trials, first + 20))
        truths = [fine_scenario(point, seed, index, trial) for trial in batch]
        values = np.stack([fine_values(point, truth, cn0, seed, index, trial) for truth, trial in zip(truths, batch)])
        results = facq_float.fine_acquisition(values, point["t"], point["nb"], point["nb0"], point["log2_nf"],
                                              rate_thr / 256.0, res_thr / 256.0, point["high_dynamic"])
        for truth, result in zip(truths, results):
            hits += fine_correct(point, truth, result["passed"], result["b0"], result["rate"],
                                 result["doppler_centre"])
    return hits / trials


def fine_locate(point, pd, trials, seed, index, rate_thr, res_thr, low=10.0, high=70.0, steps=8):
    """C/N0 where the double-precision model reaches pd, by bisection on a fixed set of trials."""
    if fine_float_pd(point, high, trials, seed, index, rate_thr, res_thr) < pd:
        return None
    for _ in range(steps):
        middle = (low + high) / 2
        if fine_float_pd(point, middle, trials, seed, index, rate_thr, res_thr) >= pd:
            high = middle
        else:
            low = middle
    return (low + high) / 2


def probit_fit(levels, hits, trials):
    """Maximum-likelihood fit of Pd = Phi((C/N0 - mu) / s). Returns (mu, s) or None."""
    levels = np.asarray(levels, dtype=float)
    hits = np.asarray(hits, dtype=float)
    if hits.sum() == 0 or hits.sum() == trials * len(levels):
        return None

    def cost(p):
        z = (levels - p[0]) / np.exp(p[1])
        log_pd = norm.logcdf(z)
        log_miss = norm.logsf(z)
        return -np.sum(hits * log_pd + (trials - hits) * log_miss)

    fit = optimize.minimize(cost, [float(np.mean(levels)), 0.0], method="Nelder-Mead",
                            options=dict(xatol=1e-4, fatol=1e-6, maxiter=2000))
    return float(fit.x[0]), float(np.exp(fit.x[1]))


def ceiling_fit(levels, hits, trials):
    """Maximum-likelihood fit of Pd = top * Phi((C/N0 - mu) / s) for a curve that levels off below one.

    Returns (mu, s, top) or None.
    """
    levels = np.asarray(levels, dtype=float)
    hits = np.asarray(hits, dtype=float)
    if hits.sum() == 0:
        return None

    def cost(p):
        top = 1.0 / (1.0 + np.exp(-p[2]))
        pd = np.clip(top * norm.cdf((levels - p[0]) / np.exp(p[1])), 1e-12, 1.0 - 1e-12)
        return -np.sum(hits * np.log(pd) + (trials - hits) * np.log1p(-pd))

    top = min(max(hits.max() / trials, 0.05), 0.99)
    fit = optimize.minimize(cost, [float(np.mean(levels)), 0.0, float(np.log(top / (1.0 - top)))],
                            method="Nelder-Mead", options=dict(xatol=1e-4, fatol=1e-6, maxiter=4000))
    return float(fit.x[0]), float(np.exp(fit.x[1])), float(1.0 / (1.0 + np.exp(-fit.x[2])))


def fitted_cn0(fit, pd):
    """C/N0 at which a fitted curve reaches pd, None when the curve stays below it."""
    top = fit[2] if len(fit) == 3 else 1.0
    if pd >= top:
        return None
    return fit[0] + norm.ppf(pd / top) * fit[1]


def loss_spread(fit, pd, trials):
    """One-sigma spread of the loss from the binomial spread of both Pd estimates at one level.

    The trials of the two models share R(n), so the true spread of the difference is smaller.
    """
    top = fit[2] if len(fit) == 3 else 1.0
    slope = top * norm.pdf(norm.ppf(pd / top)) / fit[1]
    return float(np.sqrt(2.0 * pd * (1.0 - pd) / trials) / slope)


def run_fine_point(point, index, trials, seed, levels, quick):
    start = time.time()
    rate_thr, res_thr, chi_square, quantile = fine_thresholds(point, 100 if quick else 1000, seed, index)
    print(f"{point['name']}: T={point['t']} ms NB={point['nb']} NB0={point['nb0'] if point['high_dynamic'] else '-'} "
          f"Nf={1 << point['log2_nf']} rate threshold {rate_thr}/256 (chi-square {chi_square:.2f}, noise-only "
          f"{100 * FINE_NOISE_QUANTILE:.0f}% {quantile:.2f}), residual threshold {res_thr}/256")

    # locate the levels with the double-precision model
    locate_trials = min(trials, 40 if quick else 100)
    anchors = [fine_locate(point, pd, locate_trials, seed, index, rate_thr, res_thr, steps=6 if quick else 8)
               for pd in levels]
    ok = True
    worst = 0.0
    ceiling = None
    for pd, anchor in zip(levels, anchors):
        if anchor is None:
            ceiling = fine_float_pd(point, 70.0, locate_trials, seed, index, rate_thr, res_thr)
            print(f"  {point['name']}: the double-precision model stays below Pd {pd} up to 70 dB-Hz (Pd "
                  f"{ceiling:.2f}, {locate_trials} trials), so both curves are compared below their ceilings")
    reached = [(pd, anchor) for pd, anchor in zip(levels, anchors) if anchor is not None]
    if not reached:
        print(f"  {point['name']}: no Pd level reached by the double-precision model")
        return False, float("inf")
    levels = [pd for pd, _ in reached]
    anchors = [anchor for _, anchor in reached]
    if ceiling is None:
        grid = [round(float(c), 2) for c in np.linspace(anchors[0] - 1.0, anchors[-1] + 1.0, 3 if quick else 5)]
    else:
        # extend the sweep past the C/N0 where the curve levels off
        upper = fine_locate(point, 0.9 * ceiling, locate_trials, seed, index, rate_thr, res_thr,
                            steps=6 if quick else 8)
        upper = anchors[-1] + 2.0 if upper is None else max(upper, anchors[-1])
        grid = [round(float(c), 2) for c in np.linspace(anchors[0] - 1.0, upper + 3.0, 4 if quick else 7)]
    print(f"  {point['name']}: double-precision Pd {'/'.join(str(p) for p in levels)} near "
          f"{', '.join(f'{a:.2f}' for a in anchors)} dB-Hz ({locate_trials} trials), grid {grid} dB-Hz, "
          f"{time.time() - start:.0f} s")

    # both models on the same R(n) at every level
    cfg_word = facq.fa_cfg_word(point["t"], point["nb"], point["nb0"], point["log2_nf"])
    float_hits = np.zeros((len(grid), trials), dtype=bool)
    bit_hits = np.zeros((len(grid), trials), dtype=bool)
    for level, cn0 in enumerate(grid):
        for trial in range(trials):
            truth = fine_scenario(point, seed, index, trial)
            values = fine_values(point, truth, cn0, seed, index, trial)
            f = facq_float.fine_acquisition(values, point["t"], point["nb"], point["nb0"], point["log2_nf"],
                                            rate_thr / 256.0, res_thr / 256.0, point["high_dynamic"])[0]
            float_hits[level, trial] = fine_correct(point, truth, f["passed"], f["b0"], f["rate"],
                                                    f["doppler_centre"])
            b = facq.fine_acquisition(rn.to_dump_words(values, FINE_DUMP_SCALE), cfg_word, rate_thr, res_thr, 0,
                                      point["high_dynamic"])
            bit_hits[level, trial] = fine_correct(point, truth, b["passed"], b["b0"], bit_accurate_rate(b, point),
                                                  b["doppler_centre"] / 256.0)
        print(f"  {point['name']}: {cn0:.2f} dB-Hz, double-precision Pd {float_hits[level].mean():.3f}, "
              f"bit-accurate Pd {bit_hits[level].mean():.3f} ({trials} trials), {time.time() - start:.0f} s")

    # compare the fitted crossings
    fit = probit_fit if ceiling is None else ceiling_fit
    fit_float = fit(grid, float_hits.sum(axis=1), trials)
    fit_bit = fit(grid, bit_hits.sum(axis=1), trials)
    if fit_float is None or fit_bit is None:
        print(f"  {point['name']}: loss not measurable (Pd at 0 or 1 at every level)")
        return False, float("inf")
    if ceiling is not None:
        # compare at Pd 0.5 and at 90 % of the lower of the two fitted ceilings
        common = min(fit_float[2], fit_bit[2])
        top_levels = 2 if quick else 3
        plateau_float = float_hits[-top_levels:].mean()
        plateau_bit = bit_hits[-top_levels:].mean()
        spread = np.sqrt(2.0 * plateau_float * (1.0 - plateau_float) / (top_levels * trials))
        print(f"  {point['name']}: fitted ceilings {fit_float[2]:.3f} double precision and {fit_bit[2]:.3f} "
              f"bit-accurate, Pd over the top {top_levels} levels {plateau_float:.3f} and {plateau_bit:.3f} "
              f"(+-{spread:.3f} one sigma)")
        if plateau_bit < plateau_float - 3.0 * spread:
            print(f"  {point['name']}: the bit-accurate ceiling lies more than three sigma below the "
                  f"double-precision ceiling")
            ok = False
            worst = float("inf")
        levels = [pd for pd in (0.5, round(0.9 * common, 3)) if pd < common]
    for pd in levels:
        cn0_float = fitted_cn0(fit_float, pd)
        cn0_bit = fitted_cn0(fit_bit, pd)
        if cn0_float is None or cn0_bit is None:
            print(f"  {point['name']}: Pd {pd:.2f} not measurable, a fitted curve stays below it")
            worst = float("inf")
            ok = False
            continue
        loss = cn0_bit - cn0_float
        inside = grid[0] - 1.0 <= cn0_bit <= grid[-1] + 1.0 and grid[0] - 1.0 <= cn0_float <= grid[-1] + 1.0
        if not inside:
            print(f"  {point['name']}: Pd {pd:.2f} not measurable, fitted crossings {cn0_float:.2f} and "
                  f"{cn0_bit:.2f} dB-Hz lie more than 1 dB outside the grid")
            worst = float("inf")
            ok = False
            continue
        print(f"  {point['name']}: Pd {pd:.2f} at {cn0_float:.2f} dB-Hz double precision, {cn0_bit:.2f} dB-Hz "
              f"bit-accurate, loss {loss:+.2f} dB (+-{loss_spread(fit_float, pd, trials):.2f} dB one sigma)")
        worst = max(worst, abs(loss))
        ok = ok and abs(loss) <= LOSS_LIMIT_DB
    return ok, worst


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--quick", action="store_true",
                        help="two coarse points and the fine points but " + ", ".join(QUICK_LEAVES_OUT)
                        + ", one Pd level, fewer trials")
    parser.add_argument("--trials", type=int, default=None)
    parser.add_argument("--seed", type=int, default=100)
    parser.add_argument("--only", default=None, help="run the points whose name contains this text")
    parser.add_argument("--leave-out-fine", action="store_true",
                        help="leave out the fine-acquisition points (listed, not counted as run)")
    parser.add_argument("--leave-out-coarse", action="store_true", help="run the fine-acquisition points only")
    parser.add_argument("--floor-product", action="store_true",
                        help="evaluate the former floor of the spectrum product shift, for comparison")
    parser.add_argument("--known", default="",
                        help="comma-separated points listed as known issues: a miss prints KNOWN and does not fail")
    args = parser.parse_args()
    known = {name for name in args.known.split(",") if name}
    mode = "quick" if args.quick else "full"
    points = coarse_points()
    if args.quick:
        points = [p for p in points if p["name"] in ("ca_N2048_K20_p1_r8", "boc_N16384_K4_p1_r8")]
    fines = fine_points()
    indices = {p["name"]: i for i, p in enumerate(fines)}
    left_out = []
    if args.quick:
        left_out = [p["name"] for p in fines if p["name"] in QUICK_LEAVES_OUT]
        fines = [p for p in fines if p["name"] not in QUICK_LEAVES_OUT]
    if args.leave_out_fine:
        left_out = [p["name"] for p in fine_points()]
        fines = []
    if args.leave_out_coarse:
        points = []
    if args.only:
        points = [p for p in points if args.only in p["name"]]
        fines = [p for p in fines if args.only in p["name"]]
    trials = args.trials or (40 if args.quick else 200)
    fine_trials = args.trials or (40 if args.quick else 200)
    levels = (0.5,) if args.quick else (0.5, 0.9)
    variant = "_floor_product" if args.floor_product else ""

    if not points and not fines:
        print("FAIL detection statistics: no sweep point selected")
        return 1

    failed = []
    for point in points:
        ok, worst = run_point(point, trials, args.seed, not args.floor_product, levels)
        print(f"MEASURE detection_loss_{mode}{variant}_{point['name']} {worst:.2f} dB")
        if not ok:
            failed.append(point["name"])

    for point in fines:
        ok, worst = run_fine_point(point, indices[point["name"]], fine_trials, args.seed, levels, args.quick)
        print(f"MEASURE detection_loss_{mode}_{point['name']} {worst:.2f} dB")
        if not ok:
            failed.append(point["name"])
    for name in left_out:
        print(f"NOT RUN {name}: left out by {'--leave-out-fine' if args.leave_out_fine else '--quick'}")

    for name in [name for name in failed if name in known]:
        print(f"KNOWN detection {name}: misses the {LOSS_LIMIT_DB} dB limit, listed in the known issues")
    failed = [name for name in failed if name not in known]
    if failed:
        print(f"FAIL detection statistics: {len(failed)} points failed or not run: {', '.join(failed)}")
        return 1
    print(f"PASS detection statistics within {LOSS_LIMIT_DB} dB at every point run")
    return 0


if __name__ == "__main__":
    sys.exit(main())
