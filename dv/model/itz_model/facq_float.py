"""Double-precision fine acquisition"""

import numpy as np

DUMP_S = 1e-3
RATE_SPAN_HZ_S = 1000.0
LONG_SYMBOL = 4
SYMBOL_DECAY = 0.75


def rate_bins(nb0, high_dynamic):
    """Rate of every bin in Hz/s."""
    if not high_dynamic:
        return np.zeros(1)
    return -RATE_SPAN_HZ_S / 2 + np.arange(nb0 + 1) * RATE_SPAN_HZ_S / nb0


def block_sums(e, b0_count, blocks, nb):
    """S(b0, j) from the derotated products, shape (..., NB, J)."""
    running = np.concatenate([np.zeros(e.shape[:-1] + (1,), dtype=complex), np.cumsum(e, axis=-1)], axis=-1)
    start = np.arange(b0_count)[:, None] + np.arange(blocks)[None, :] * nb
    return running[..., start + nb] - running[..., start]


def select_signs(blocks):
    """Sign selection against the running sum over the last axis. Returns (C, sigma)."""
    c = blocks[..., 0].copy()
    sigma = np.ones(blocks.shape, dtype=np.int8)
    for j in range(1, blocks.shape[-1]):
        s = blocks[..., j]
        sign = np.where(s.real * c.real + s.imag * c.imag >= 0.0, 1, -1)
        sigma[..., j] = sign
        c += sign * s
    return c, sigma


def rate_stage(r, t, nb, nb0, high_dynamic):
    """Statistic of every cell (tap, k, b0) for a batch of R(n), r of shape (batch, 3, D). Returns the
    statistics, the block signs, the coherent sums C, the noise estimates and the bin rates."""
    count = t + nb - 1
    d = r[..., nb:nb + count] * np.conj(r[..., :count])
    noise = np.sum(np.abs(d[..., :t]) ** 2, axis=-1)
    rates = rate_bins(nb0, high_dynamic)

    # derotate every product by the rate of each bin
    n = np.arange(count)
    rotation = np.exp(-2j * np.pi * rates[:, None] * nb * DUMP_S ** 2 * n[None, :])
    e = d[:, :, None, :] * rotation[None, None, :, :]

    # combine the blocks of every edge hypothesis
    blocks = block_sums(e, nb, t // nb, nb)
    c, sigma = select_signs(blocks)
    return np.abs(c) ** 2, sigma, c, noise, rates


def symbol_decisions(r, total, rate, b0, length, nf):
    """Symbol signs of a 4,092-chip code in the window, decided against a decaying sum of the earlier symbols
    after rate and Doppler wipe-off. The Doppler step comes from the angle of the bin's coherent sum C, with
    the one of its eight 125 Hz aliases whose symbol sums hold the most energy."""
    window = min(length, nf)
    base = np.angle(total) / LONG_SYMBOL + 2.0 * np.pi * rate * DUMP_S ** 2 * (2 * b0 + length - 5) / 2.0
    m = np.arange(window)
    v = 2 * m + 1 - length
    chirp = r[b0 + m] * np.exp(-2j * np.pi * rate * DUMP_S ** 2 * v * v / 8.0)
    best = None
    for alias in range(8):
        sums = (chirp * np.exp(-1j * (base + alias * 2.0 * np.pi / 8.0) * m)).reshape(-1, LONG_SYMBOL).sum(axis=1)
        energy = float(np.sum(np.abs(sums) ** 2))
        if best is None or energy > best[0]:
            best = (energy, sums)
    sums = best[1]
    signs = np.ones(len(sums))
    reference = sums[0]
    for j in range(1, len(sums)):
        signs[j] = 1 if (sums[j] * np.conj(reference)).real >= 0 else -1
        reference = SYMBOL_DECAY * reference + signs[j] * sums[j]
    return signs


def residual_job(r, sigma, rate, b0, polarity, t, nb, nf, symbol_signs=None):
    """One residual transform on tap samples r (D,). Returns (peak, i, g, energy)."""
    blocks = t // nb
    length = blocks * nb
    data = np.concatenate([[1], np.cumprod(sigma[:blocks - 1])])
    data = data * np.where(np.arange(blocks) % 2 == 1, -1, 1) ** polarity
    if symbol_signs is not None:
        data = np.ones(blocks)
        data[:len(symbol_signs)] = symbol_signs

    # remove the rate around the window centre
    m = np.arange(min(length, nf))
    v = 2 * m + 1 - length
    chirp = np.exp(-2j * np.pi * rate * DUMP_S ** 2 * v * v / 8.0)
    x = np.zeros(nf, dtype=complex)
    x[:len(m)] = data[m // nb] * r[b0 + m] * chirp
    energy = float(np.sum(np.abs(x) ** 2))

    power = np.abs(np.fft.fft(x)) ** 2
    i = int(np.argmax(power))
    after = power[(i + 1) % nf]
    before = power[(i - 1) % nf]
    g = 1 if after > before else (-1 if after < before else 0)
    return {"peak": float(power[i]), "i": i, "g": g, "energy": energy}


def fine_acquisition(dumps, t, nb, nb0, log2_nf, rate_ratio, residual_ratio, high_dynamic=True, edges=None):
    """Fine stage of a batch of candidates from complex dumps (batch, 3, D).

    The thresholds are ratios (the 8.8 register values divided by 256). `edges` gives the known symbol edge
    of each candidate of a 4,092-chip code, whose 1 ms dumps then carry a symbol of 4 dumps (nb is taken as 4).
    Returns one dict per candidate with the pass flag and the decided values.
    """
    long_code = edges is not None
    if long_code:
        nb = LONG_SYMBOL
    nf = 1 << max(6, log2_nf)
    nb0 = min(max(nb0, 1), 64)
    depth = t + 2 * nb - 1
    r = np.asarray(dumps, dtype=complex)
    if r.ndim == 2:
        r = r[None]
    r = r[..., :depth]
    statistic, sigma, total, noise, rates = rate_stage(r, t, nb, nb0, high_dynamic)
    step = RATE_SPAN_HZ_S / nb0 if high_dynamic else 0.0
    length = (t // nb) * nb

    results = []
    for index in range(r.shape[0]):
        # take the first largest cell, tap outermost, then k, then b0 (the known edge of a long code)
        if long_code:
            b0 = int(edges[index])
            tap, k = np.unravel_index(int(np.argmax(statistic[index, :, :, b0])), statistic.shape[1:3])
            tap, k = int(tap), int(k)
        else:
            flat = int(np.argmax(statistic[index]))
            tap, k, b0 = np.unravel_index(flat, statistic[index].shape)
            tap, k, b0 = int(tap), int(k), int(b0)
        m = statistic[index, tap, k, b0]
        w = noise[index, tap]
        result = {"tap": tap, "k": k, "b0": b0, "m": float(m), "noise": float(w),
                  "rate_pass": bool(m >= rate_ratio * w), "residual_pass": False, "jobs": []}

        # residual jobs on the neighbouring bins, one polarity at NB = 1 and for a long code, both otherwise
        if result["rate_pass"]:
            width = 4 if long_code else 1
            for kk in range(k - width, k + width + 1):
                if 0 <= kk < len(rates):
                    for polarity in ((0,) if nb == 1 or long_code else (0, 1)):
                        signs = symbol_decisions(r[index, tap], total[index, tap, kk, b0], rates[kk], b0, length,
                                                 nf) if long_code else None
                        job = residual_job(r[index, tap], sigma[index, tap, kk, b0], rates[kk], b0, polarity,
                                           t, nb, nf, signs)
                        job.update(k=kk, polarity=polarity)
                        result["jobs"].append(job)
            # take the first job at the largest peak, treating rounding-level differences as ties
            largest = max(job["peak"] for job in result["jobs"])
            chosen = next(job for job in result["jobs"] if job["peak"] >= largest * (1.0 - 1e-9))
            result["residual_pass"] = bool(chosen["peak"] >= residual_ratio * chosen["energy"])
            h = quarter_step(result["jobs"], chosen["k"])
            kf = chosen["i"] if chosen["i"] < nf // 2 else chosen["i"] - nf
            result["rate"] = rates[chosen["k"]] + h * step / 4.0
            result["doppler_centre"] = (kf + chosen["g"] / 4.0) * 1000.0 / nf
        else:
            result["rate"] = rates[k]
            result["doppler_centre"] = 0.0
        result["passed"] = result["rate_pass"] and result["residual_pass"]
        result["window"] = length
        results.append(result)
    return results


def quarter_step(jobs, k):
    """Quarter-bin rate step h from the job peaks of the bins beside k."""
    bins = {job["k"] for job in jobs}
    if k - 1 not in bins or k + 1 not in bins:
        return 0
    above = max(job["peak"] for job in jobs if job["k"] == k + 1)
    below = max(job["peak"] for job in jobs if job["k"] == k - 1)
    return 1 if above > below else (-1 if above < below else 0)


def self_test(verbose=True):
    """Strong-signal trials of both builds against the truth of the signal model."""
    from . import rn
    rng = np.random.default_rng(33)
    for high_dynamic in (True, False):
        t, nb, nb0, log2_nf = (500, 20, 64, 9) if high_dynamic else (100, 20, 64, 7)
        depth = t + 2 * nb - 1
        for trial in range(3):
            alpha = rng.uniform(-500, 500) if high_dynamic else 0.0
            f0 = rng.uniform(-250, 250)
            b0 = int(rng.integers(0, nb))
            values = rn.dumps(depth, 45.0, f0, alpha, b0, nb, rng.integers(0, 2, size=depth // nb + 2), rng=rng)
            result = fine_acquisition(values, t, nb, nb0, log2_nf, 15.0, 15.0, high_dynamic)[0]
            truth = rn.truth_doppler_at_centre(f0, alpha, b0, nb, t)
            rate_error = result["rate"] - alpha
            doppler_error = result["doppler_centre"] - truth
            if verbose:
                print(f"facq_float self-test hd={int(high_dynamic)}: edge {result['b0']} (true {b0}), rate error "
                      f"{rate_error:+.2f} Hz/s, Doppler error {doppler_error:+.3f} Hz, passed {result['passed']}")
            rate_limit = 1000.0 / nb0 / 2 if high_dynamic else 0.0
            if (result["b0"] != b0 or abs(rate_error) > rate_limit + 1e-9
                    or abs(doppler_error) > 1000.0 / (1 << log2_nf) / 2 or not result["passed"]):
                raise AssertionError("double-precision fine acquisition missed a 45 dB-Hz signal")


    # 4,092-chip code: 1 ms dumps, a symbol of four dumps and the edge known from the code phase
    t, nb0, log2_nf = 500, 64, 9
    depth = t + 2 * LONG_SYMBOL - 1
    for trial in range(3):
        alpha = rng.uniform(-500, 500)
        f0 = rng.uniform(-250, 250)
        b0 = int(rng.integers(0, LONG_SYMBOL))
        values = rn.dumps(depth, 45.0, f0, alpha, b0, LONG_SYMBOL, rng.integers(0, 2, size=depth // LONG_SYMBOL + 2),
                          rng=rng, boc=True)
        result = fine_acquisition(values, t, 20, nb0, log2_nf, 15.0, 15.0, True, edges=[b0])[0]
        truth = rn.truth_doppler_at_centre(f0, alpha, b0, LONG_SYMBOL, t)
        rate_error = result["rate"] - alpha
        doppler_error = result["doppler_centre"] - truth
        if verbose:
            print(f"facq_float self-test 4,092 chips: edge {result['b0']} (true {b0}), rate error {rate_error:+.2f} "
                  f"Hz/s, Doppler error {doppler_error:+.3f} Hz, passed {result['passed']}")
        if (result["b0"] != b0 or abs(rate_error) > 1000.0 / nb0 / 2 + 1e-9
                or abs(doppler_error) > 1000.0 / (1 << log2_nf) / 2 or not result["passed"]):
            raise AssertionError("double-precision fine acquisition missed a 45 dB-Hz signal of a 4,092-chip code")


if __name__ == "__main__":
    self_test()
    print("facq_float self-test passed")
