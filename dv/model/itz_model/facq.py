"""Bit-accurate fine acquisition"""

import numpy as np

from . import fft
from .fft import round_half_away

MASK64 = (1 << 64) - 1
MASK48 = (1 << 48) - 1
CA_CHIPS = 1023
MEMORY_CHIPS = 4092
MEMORY_SYMBOL = 4
CA_CODE_INC = 1023 << 21
BOC_INC_LIMIT = 1 << 30

STATUS_PASS = 0
STATUS_FAIL = 1
STATUS_LATE = 2
STATUS_ABORTED = 3
STATUS_COARSE = 4
STATUS_UNSUPPORTED = 5
NO_CHANNEL = 63


def _tables():
    u = np.arange(256)
    return round_half_away(32767.0 * np.cos(2.0 * np.pi * u / 256.0)), \
        round_half_away(32767.0 * np.sin(2.0 * np.pi * u / 256.0))


COS_TABLE, SIN_TABLE = _tables()
ANGLE_STEPS = 14
ANGLE_TABLE = [int(round_half_away(65536.0 * np.arctan(2.0 ** -i) / (2.0 * np.pi))) for i in range(ANGLE_STEPS)]
SIGN_DECAY_SHIFT = 2
ALIAS_STEPS = 8
STEP_TABLE = [0] + [int(np.floor(65536000.0 / m + 0.5)) for m in range(1, 65)]


def sat(x, width):
    limit = (1 << (width - 1)) - 1
    return np.clip(x, -limit, limit)


def bitlen(x):
    return int(x).bit_length()


def config(fa_cfg):
    """Decode FA_CFG into T, NB, NB0 and log2 Nf as the unit takes them."""
    t = fa_cfg & 0x3FF
    nb = (fa_cfg >> 10) & 0x1F
    nb0 = (fa_cfg >> 15) & 0x7F
    log2_nf = max(6, (fa_cfg >> 22) & 0xF)
    nb0 = min(max(nb0, 1), 64)
    if not 20 <= t <= 500 or not 1 <= nb <= 20 or t < nb:
        raise ValueError(f"FA_CFG T={t} NB={nb} out of range")
    return t, nb, nb0, log2_nf


def record_config(fa_cfg, period=1):
    """T and NB that the engine takes for a code of `period` 1 ms periods. Fine dumps are 1 ms for both codes,
    and a 4,092-chip code has a symbol of one code period (NB = 4) whatever FA_CFG holds."""
    t, nb, nb0, log2_nf = config(fa_cfg)
    if period > 1:
        return t, MEMORY_SYMBOL, nb0, log2_nf
    return t, nb, nb0, log2_nf


def symbol_edge(code_chip, code_frac):
    """Symbol edge b0 of a 4,092-chip code from its code phase at the fine start. R(0) is the first whole
    quarter-period dump, and b0 counts its dumps up to the next code period."""
    position = (code_chip << 32) + code_frac
    quarter = -(-position // (CA_CHIPS << 32))
    return (MEMORY_SYMBOL - quarter) % MEMORY_SYMBOL


def fa_cfg_word(t, nb, nb0, log2_nf):
    return (t & 0x3FF) | (nb & 0x1F) << 10 | (nb0 & 0x7F) << 15 | (log2_nf & 0xF) << 22


def requantize(dumps_iq):
    """R(n) buffer from the kept dumps, shape (3, D, 2) of 28-bit values."""
    x = np.asarray(dumps_iq, dtype=np.int64)
    peak = int(np.max(np.abs(x[:, 0, :])))
    shift = max(0, bitlen(peak) - 11)
    half = (1 << (shift - 1)) if shift else 0
    return sat((x + half) >> shift, 16), shift


def rate_bins(nb0, high_dynamic):
    """a_k in 2^-16 Hz/s and q_k in 2^-32 cycle per 1 ms dump squared."""
    if not high_dynamic:
        return np.array([0], dtype=np.int64), np.array([0], dtype=np.int64)
    k = np.arange(nb0 + 1, dtype=np.int64)
    a = -32768000 + k * STEP_TABLE[nb0]
    q = (a * 1099512 + (1 << 23)) >> 24
    return a, q


def derotate(d, theta_index):
    c = COS_TABLE[theta_index]
    s = SIN_TABLE[theta_index]
    e_i = (d[..., 0] * c + d[..., 1] * s + (1 << 14)) >> 15
    e_q = (d[..., 1] * c - d[..., 0] * s + (1 << 14)) >> 15
    return np.stack([e_i, e_q], axis=-1)


def block_signs(blocks):
    """Sign selection over the blocks of one hypothesis. Returns (C, sigma)."""
    c, sigma = block_signs_all(np.asarray(blocks)[None])
    return c[0], list(sigma[0])


def block_signs_all(blocks):
    """Sign selection of many hypotheses at once, blocks of shape (..., J, 2). Returns C (..., 2) and the signs
    (..., J)."""
    c = blocks[..., 0, :].copy()
    sigma = np.ones(blocks.shape[:-1], dtype=np.int64)
    for j in range(1, blocks.shape[-2]):
        cq = c >> 6
        dot = blocks[..., j, 0] * cq[..., 0] + blocks[..., j, 1] * cq[..., 1]
        sigma[..., j] = np.where(dot >= 0, 1, -1)
        c = c + sigma[..., j, None] * blocks[..., j, :]
    return c, sigma


def vector_angle(c_i, c_q):
    """Angle of (c_i, c_q) in 2^-16 cycle, by vectoring after a half turn into the right half plane."""
    x, y, z = (c_i, c_q, 0) if c_i >= 0 else (-c_i, -c_q, 1 << 15)
    for i in range(ANGLE_STEPS):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + ANGLE_TABLE[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - ANGLE_TABLE[i]
    return z & 0xFFFF


def symbol_sums(r, tap, b0, length, window, q_k, step):
    """Symbol sums Z of the first `window` dumps from b0 after rate and Doppler wipe-off with the step w."""
    m = np.arange(window, dtype=np.int64)
    v = 2 * m + 1 - length
    u = ((((q_k * v * v) >> 3) + m * step) & 0xFFFFFFFF) >> 24
    rn = r[tap, b0 + m]
    z_i = (rn[:, 0] * COS_TABLE[u] + rn[:, 1] * SIN_TABLE[u] + (1 << 14)) >> 15
    z_q = (rn[:, 1] * COS_TABLE[u] - rn[:, 0] * SIN_TABLE[u] + (1 << 14)) >> 15
    return z_i.reshape(-1, MEMORY_SYMBOL).sum(axis=1), z_q.reshape(-1, MEMORY_SYMBOL).sum(axis=1)


def symbol_signs(r, tap, b0, length, nf, q_k, c):
    """Sign of each 4 ms symbol of a 4,092-chip code in the window, decided against a decaying sum of the
    earlier decided symbols after rate and Doppler wipe-off. Returns the signs (+1 or -1) of the first
    min(length, nf) / 4 symbols and the decision data."""
    window = min(length, nf)
    q_k = int(q_k)
    angle = vector_angle(int(c[0]), int(c[1]))

    # 4 ms product angle to a 1 ms step, known up to whole 125 Hz steps
    base = ((angle << 14) + ((q_k * (2 * b0 + length - 5)) >> 1)) & 0xFFFFFFFF

    # take the step whose symbol sums hold the most energy, the first on ties
    energies = []
    sums = None
    for alias in range(ALIAS_STEPS):
        step = (base + (alias << 29)) & 0xFFFFFFFF
        sum_i, sum_q = symbol_sums(r, tap, b0, length, window, q_k, step)
        energies.append(int(np.sum(sum_i * sum_i + sum_q * sum_q)))
        if energies[-1] > max(energies[:-1], default=-1):
            sums = (sum_i, sum_q)
    alias = int(np.argmax(energies))
    step = (base + (alias << 29)) & 0xFFFFFFFF
    sum_i, sum_q = sums

    # decide each symbol sum against the decaying reference
    y_i, y_q = int(sum_i[0]), int(sum_q[0])
    signs = [1]
    for j in range(1, len(sum_i)):
        sign = 1 if int(sum_i[j]) * y_i + int(sum_q[j]) * y_q >= 0 else -1
        signs.append(sign)
        y_i = y_i - (y_i >> SIGN_DECAY_SHIFT) + sign * int(sum_i[j])
        y_q = y_q - (y_q >> SIGN_DECAY_SHIFT) + sign * int(sum_q[j])
        if max(abs(y_i), abs(y_q)) >= 1 << 21:
            raise OverflowError("symbol reference beyond 22 bits")
    return np.array(signs, dtype=np.int64), {"angle": angle, "base": base, "energies": energies, "alias": alias,
                                             "step": step}


def products(r, t, nb):
    """Differential products d(n) of every tap, shape (3, P, 2)."""
    count = t + nb - 1
    late = r[:, nb:nb + count]
    early = r[:, :count]
    p_i = late[..., 0] * early[..., 0] + late[..., 1] * early[..., 1]
    p_q = late[..., 1] * early[..., 0] - late[..., 0] * early[..., 1]
    return sat((np.stack([p_i, p_q], axis=-1) + (1 << 11)) >> 12, 18)


def rate_stage(r, t, nb, nb0, high_dynamic, edges=None):
    """Rate-stage statistics of every cell, over the edge hypotheses `edges` (all NB by default). Returns a dict
    of the best cell and the per-cell data."""
    edges = list(range(nb)) if edges is None else list(edges)
    d = products(r, t, nb)
    count = d.shape[1]
    noise = np.sum(d[:, :t, 0] ** 2 + d[:, :t, 1] ** 2, axis=1)
    a, q = rate_bins(nb0, high_dynamic)
    blocks_per_edge = t // nb
    n = np.arange(count, dtype=np.int64)
    if high_dynamic:
        increment = (nb * q) & 0xFFFFFFFF
        index = ((n[None, :] * increment[:, None]) & 0xFFFFFFFF) >> 24
        e = derotate(d[:, None, :, :], index[None, :, :])
    else:
        e = d[:, None, :, :]
    cells = np.zeros((3, len(a), len(edges)), dtype=np.int64)
    for index, b0 in enumerate(edges):
        used = e[:, :, b0:b0 + blocks_per_edge * nb].reshape(3, len(a), blocks_per_edge, nb, 2)
        c, _ = block_signs_all(used.sum(axis=3))
        cells[:, :, index] = c[..., 0] ** 2 + c[..., 1] ** 2
    # first cell with the largest statistic, tap outermost, then bin, then edge
    tap, k, index = np.unravel_index(int(np.argmax(cells)), cells.shape)
    best = {"m": int(cells[tap, k, index]), "tap": int(tap), "k": int(k), "b0": int(edges[index])}
    best["noise"] = int(noise[best["tap"]])
    best["noise_all"] = noise
    best["a"] = a
    best["q"] = q
    best["cells"] = cells
    best["d"] = d
    return best


def residual_job(r, d, tap, k, b0, polarity, t, nb, log2_nf, q_k, high_dynamic, long_code=False):
    """One residual transform. Returns (peak, i, g, energy, exponent)."""
    nf = 1 << log2_nf
    blocks_per_edge = t // nb
    length = blocks_per_edge * nb
    count = d.shape[1]
    n = np.arange(count, dtype=np.int64)

    # bit signs of this bin, again as in the rate stage
    if high_dynamic:
        increment = (nb * int(q_k)) & 0xFFFFFFFF
        e = derotate(d[tap], ((n * increment) & 0xFFFFFFFF) >> 24)
    else:
        e = d[tap]
    used = e[b0:b0 + length].reshape(blocks_per_edge, nb, 2)
    c, sigma = block_signs(used.sum(axis=1))
    data = [1]
    for j in range(blocks_per_edge - 1):
        data.append(data[-1] * sigma[j])
    data = np.array(data, dtype=np.int64) * np.where(np.arange(blocks_per_edge) % 2 == 1, -1, 1) ** polarity

    # a long code decides each symbol against the earlier symbols instead
    step = None
    if long_code:
        window_signs, step = symbol_signs(r, tap, b0, length, nf, q_k, c)
        data = np.ones(blocks_per_edge, dtype=np.int64)
        data[:len(window_signs)] = window_signs

    # rate wipe-off around the window centre
    m = np.arange(min(length, nf), dtype=np.int64)
    v = 2 * m + 1 - length
    psi = ((int(q_k) * v * v) >> 3) & 0xFFFFFFFF
    u = psi >> 24
    rn = r[tap, b0 + m]
    y_i = rn[:, 0] * COS_TABLE[u] + rn[:, 1] * SIN_TABLE[u]
    y_q = rn[:, 1] * COS_TABLE[u] - rn[:, 0] * SIN_TABLE[u]
    sign = data[m // nb]
    x = np.zeros((nf, 2), dtype=np.int64)
    x[:len(m), 0] = sign * sat((y_i + (1 << 16)) >> 17, 15)
    x[:len(m), 1] = sign * sat((y_q + (1 << 16)) >> 17, 15)
    energy = int(np.sum(x * x))

    spectrum, exponent = fft.spectrum(x, log2_nf)
    power = spectrum[:, 0] ** 2 + spectrum[:, 1] ** 2
    aligned = [min(int(p) << (2 * exponent), MASK64) for p in power]
    i = int(np.argmax(aligned))
    peak = aligned[i]
    after = int(power[(i + 1) % nf])
    before = int(power[(i - 1) % nf])
    g = 1 if after > before else (-1 if after < before else 0)
    return {"peak": peak, "i": i, "g": g, "energy": energy, "exponent": exponent, "k": k, "polarity": polarity,
            "signs": data, "step": step}


def fine_acquisition(dumps_iq, fa_cfg, rate_thr, res_thr, coarse_doppler, high_dynamic=True, period=1, edge=None):
    """Rate and residual stages of one candidate from its kept 1 ms dumps (3, D, 2).

    `period` is the code period in ms (4 for a 4,092-chip code), whose symbol edge `edge` (b0) the dispatch
    takes from the code phase. Returns a dict with the pass flag, the statistics and the record values.
    """
    long_code = period > 1
    if long_code and edge is None:
        raise ValueError("a 4,092-chip code needs its symbol edge")
    t, nb, nb0, log2_nf = record_config(fa_cfg, period)
    nf = 1 << log2_nf
    depth = t + 2 * nb - 1
    dumps_iq = np.asarray(dumps_iq, dtype=np.int64)
    if dumps_iq.shape[1] < depth:
        raise ValueError(f"{dumps_iq.shape[1]} dumps, {depth} needed")
    r, shift = requantize(dumps_iq[:, :depth])

    # rate stage, at the known edge alone for a long code
    best = rate_stage(r, t, nb, nb0, high_dynamic, [edge] if long_code else None)
    rate_pass = best["m"] * (1 << 8) >= (rate_thr & 0xFFFF) * best["noise"]
    rate_statistic = min((best["m"] << 8) >> bitlen(best["noise"]), 0xFFFF)
    result = {
        "shift": shift, "tap": best["tap"], "k": best["k"], "b0": best["b0"], "m": best["m"],
        "noise": best["noise"], "rate_pass": bool(rate_pass), "rate_statistic": rate_statistic,
        "residual_pass": False, "residual_statistic": 0, "jobs": [], "cells": best["cells"],
    }
    a = best["a"]
    q = best["q"]
    length = (t // nb) * nb
    result["window"] = length

    # residual stage on the neighbouring bins
    if rate_pass:
        # four bins either side for a long code, whose four-product blocks resolve the rate less well
        width = 4 if long_code else 1
        bins = [k for k in range(best["k"] - width, best["k"] + width + 1) if 0 <= k < len(a)]
        # At NB = 1 the second sequence is the first moved by Nf/2, and a long code decides its symbol signs
        polarities = (0,) if nb == 1 or long_code else (0, 1)
        for k in bins:
            for polarity in polarities:
                result["jobs"].append(residual_job(r, best["d"], best["tap"], k, best["b0"], polarity, t, nb,
                                                  log2_nf, q[k], high_dynamic, long_code))
        chosen = result["jobs"][0]
        for job in result["jobs"][1:]:
            if job["peak"] > chosen["peak"]:
                chosen = job
        result["residual_pass"] = chosen["peak"] * 256 >= (res_thr & 0xFFFF) * chosen["energy"]
        result["residual_statistic"] = min((chosen["peak"] << 8) >> bitlen(chosen["energy"]), 0xFFFF)
        result["chosen"] = chosen
        # quarter-bin rate step from the larger neighbouring rate bin
        peaks = {}
        for job in result["jobs"]:
            peaks[job["k"]] = max(peaks.get(job["k"], 0), job["peak"])
        h = 0
        if high_dynamic and chosen["k"] - 1 in peaks and chosen["k"] + 1 in peaks:
            upper, lower = peaks[chosen["k"] + 1], peaks[chosen["k"] - 1]
            h = 1 if upper > lower else (-1 if upper < lower else 0)
        rate = int(a[chosen["k"]]) + h * (STEP_TABLE[nb0] >> 2)
        kf = chosen["i"] if chosen["i"] < nf // 2 else chosen["i"] - nf
        change = (rate * (2 * best["b0"] + length) * 2147484 + (1 << 39)) >> 40
        offset = ((4 * kf + chosen["g"]) * 64000) >> log2_nf
        doppler_centre = coarse_doppler + offset
    else:
        rate = int(a[best["k"]])
        change = (rate * (2 * best["b0"] + length) * 2147484 + (1 << 39)) >> 40
        doppler_centre = coarse_doppler
    doppler_start = doppler_centre - change

    # code phase at R(0), which starts a quarter period of a long code, on the side of the handover step
    length_chips = CA_CHIPS * period
    first_chip = CA_CHIPS * ((MEMORY_SYMBOL - best["b0"]) % MEMORY_SYMBOL) if long_code else 0
    result.update(
        passed=bool(rate_pass and result["residual_pass"]),
        rate=rate,
        record_rate=(rate + 128) >> 8,
        doppler_centre=doppler_centre,
        doppler_start=doppler_start,
        code_chip=((first_chip - 1) % length_chips, first_chip, first_chip)[best["tap"]],
        code_frac=(1 << 31, 0, 1 << 31)[best["tap"]],
    )
    return result


def edge_hypotheses(period, nb):
    """Edge hypotheses of the rate test's cell count: one for a long code, whose edge is known."""
    return 1 if period > 1 else nb


def residual_cells(period, log2_nf):
    """Cells of the residual test: 6 Nf for C/A (three bins, two polarities), 9 Nf for a long code (nine bins of
    polarity 0)."""
    return (9 if period > 1 else 6) << log2_nf


def handover_supported(candidate, periods=(1, 4)):
    """A candidate is handed over for a code of one of `periods` 1,023-chip periods, for BOC at four samples
    per chip or more, and in a sideband mode only for a BOC slot. The default takes 1,023- and 4,092-chip codes."""
    length = candidate.get("code_len", CA_CHIPS)
    increment = candidate.get("code_inc", CA_CODE_INC)
    boc = candidate.get("boc", 0)
    sideband = candidate.get("sideband", 0)
    return (length in [CA_CHIPS * p for p in periods] and not (boc and increment > BOC_INC_LIMIT)
            and not (sideband and not boc))


def code_period(candidate):
    """Code period of a candidate in 1 ms units."""
    return max(1, candidate.get("code_len", CA_CHIPS) // CA_CHIPS)


def dispatch(candidate, hz_to_nco, nom_code_freq, periods=(1, 4)):
    """Fine start of a candidate: carrier word, code rate and code phase at the fine start sample.
    Candidates without the rate and code fields are taken as 2.048 Msps C/A candidates."""
    # take the field as a 32-bit two's complement word, whether signed or not
    doppler = ((candidate["doppler_hz"] + (1 << 31)) & 0xFFFFFFFF) - (1 << 31)
    length = candidate.get("code_len", CA_CHIPS)
    increment = candidate.get("code_inc", CA_CODE_INC) & 0xFFFFFFFF
    carr = (doppler * (hz_to_nco & MASK64)) >> 16
    cfreq = ((nom_code_freq & MASK64) + ((carr * 713968589) >> 40)) & MASK64
    age = (candidate["fine_start"] - candidate["tag_sample"]) & MASK48
    phi = ((age * cfreq) >> 32) - candidate["code_offset"] * increment
    return {
        "carr": carr & MASK64,
        "cfreq": cfreq,
        "phi": phi,
        "code_chip": (phi >> 32) % length,
        "code_frac": phi & 0xFFFFFFFF,
        "epoch_start": (phi >> 32) % length == 0 and phi & 0xFFFFFFFF == 0,
        "supported": handover_supported(candidate, periods),
    }


def handover_record(status, candidate, sequence, channel=NO_CHANNEL, bit_edge=0, reference=None,
                    rate_statistic=0, code_frac=0, code_chip=0, residual_statistic=0, doppler=0, rate=0):
    """256-bit handover record (type 0x05)."""
    reference = candidate["fine_start"] if reference is None else reference
    word0 = (0x05 | (status & 7) << 8 | (bit_edge & 31) << 11 | (channel & 63) << 16
             | (candidate["slot"] & 63) << 22 | (candidate["search_id"] & 0xFFFF) << 32
             | (candidate["hypothesis"] & 0x7F) << 48 | (sequence & 0xFF) << 56)
    word1 = (reference & MASK48) | (rate_statistic & 0xFFFF) << 48
    word2 = (code_frac & 0xFFFFFFFF) | (code_chip & 0xFFF) << 32 | (residual_statistic & 0xFFFF) << 48
    word3 = (doppler & 0xFFFFFFFF) | (rate & 0xFFFFFFFF) << 32
    return word0 | word1 << 64 | word2 << 128 | word3 << 192


def coarse_only_record(candidate, sequence, hz_to_nco, nom_code_freq, status=STATUS_COARSE):
    """Record of a candidate popped while fine acquisition is disabled, or of one retired at the
    dispatch (late or not handed over)."""
    start = dispatch(candidate, hz_to_nco, nom_code_freq)
    return handover_record(status, candidate, sequence, code_frac=start["code_frac"],
                           code_chip=start["code_chip"], doppler=candidate["doppler_hz"])


def pass_record(result, candidate, sequence, channel, reference):
    """Record of a processed candidate (pass or fail). The Doppler field carries Fr, at R(0)."""
    status = STATUS_PASS if result["passed"] else STATUS_FAIL
    return handover_record(status, candidate, sequence, channel=channel, bit_edge=result["b0"], reference=reference,
                           rate_statistic=result["rate_statistic"], code_frac=result["code_frac"],
                           code_chip=result["code_chip"], residual_statistic=result["residual_statistic"],
                           doppler=result["doppler_start"], rate=result["record_rate"])


def handover_carrier(result, hz_to_nco, nom_code_freq):
    """ho_carr_freq and ho_carr_rate of a passed candidate."""
    freq = (result["doppler_start"] * (hz_to_nco & MASK64)) >> 16
    x2 = (((result["record_rate"] * (hz_to_nco & MASK64)) >> 16) * (nom_code_freq & MASK64)) >> 64
    return {"carr_freq": freq & MASK64, "carr_rate": (x2 * 1074791) >> 40,
            "code_step": (-(1 << 23), 0, 1 << 23)[result["tap"]]}


def self_test(verbose=True):
    """Strong-signal trials of both builds and the dispatch arithmetic against floating point."""
    from . import rn
    if STEP_TABLE[64] != 1024000:
        raise AssertionError("rate step table")
    rng = np.random.default_rng(21)
    for high_dynamic in (True, False):
        # a 500 ms record resolves the rate to a bin, 100 ms does not
        t, nb, nb0, log2_nf = (500, 20, 64, 9) if high_dynamic else (100, 20, 64, 7)
        depth = t + 2 * nb - 1
        for trial in range(2):
            alpha = rng.uniform(-500, 500) if high_dynamic else 0.0
            f0 = rng.uniform(-250, 250)
            b0 = int(rng.integers(0, nb))
            values = rn.dumps(depth, 45.0, f0, alpha, b0, nb, rng.integers(0, 2, size=depth // nb + 2), rng=rng)
            result = fine_acquisition(rn.to_dump_words(values, 2048.0), fa_cfg_word(t, nb, nb0, log2_nf),
                                      4000, 4000, 0, high_dynamic)
            truth = rn.truth_doppler_at_centre(f0, alpha, b0, nb, t)
            rate_error = result["rate"] / 65536.0 - alpha
            doppler_error = result["doppler_centre"] / 256.0 - truth
            if verbose:
                print(f"facq self-test hd={int(high_dynamic)}: edge {result['b0']} (true {b0}), rate error "
                      f"{rate_error:+.2f} Hz/s, Doppler error {doppler_error:+.3f} Hz, passed {result['passed']}")
            rate_limit = 1000.0 / nb0 / 2 if high_dynamic else 0.0
            if (result["b0"] != b0 or abs(rate_error) > rate_limit + 1e-9
                    or abs(doppler_error) > 1000.0 / (1 << log2_nf) / 2 or not result["passed"]):
                raise AssertionError("fine acquisition missed a 45 dB-Hz signal")

    # quarter-period dumps of a 4,092-chip code with a sign on every symbol
    period = 4
    for trial in range(2):
        t, nb0, log2_nf = 500, 64, 9
        depth = t + 2 * MEMORY_SYMBOL - 1
        alpha = rng.uniform(-500, 500)
        f0 = rng.uniform(-250, 250)
        b0 = int(rng.integers(0, MEMORY_SYMBOL))
        bits = rng.integers(0, 2, size=depth // MEMORY_SYMBOL + 2)
        values = rn.dumps(depth, 45.0, f0, alpha, b0, MEMORY_SYMBOL, bits, rng=rng, boc=True)
        result = fine_acquisition(rn.to_dump_words(values, 2048.0), fa_cfg_word(t, 20, nb0, log2_nf), 4000, 4000, 0,
                                  True, period, edge=b0)
        truth = rn.truth_doppler_at_centre(f0, alpha, b0, MEMORY_SYMBOL, t)
        rate_error = result["rate"] / 65536.0 - alpha
        doppler_error = result["doppler_centre"] / 256.0 - truth
        first_chip = CA_CHIPS * ((MEMORY_SYMBOL - b0) % MEMORY_SYMBOL)
        if verbose:
            print(f"facq self-test 4,092 chips: edge {result['b0']} (true {b0}), rate error {rate_error:+.2f} Hz/s, "
                  f"Doppler error {doppler_error:+.3f} Hz, code chip {result['code_chip']}, passed {result['passed']}")
        if (result["b0"] != b0 or abs(rate_error) > 1000.0 / nb0 / 2 or result["code_chip"] != first_chip
                or abs(doppler_error) > 1000.0 / (1 << log2_nf) / 2 or not result["passed"]):
            raise AssertionError("fine acquisition missed a 45 dB-Hz signal of a 4,092-chip code")

    # symbol edges of the dispatch examples
    for chip, frac, edge in ((3000, 5, 1), (4091, 0, 0), (1023, 0, 3), (0, 0, 0), (0, 1, 3), (3069, 0, 1)):
        if symbol_edge(chip, frac) != edge:
            raise AssertionError(f"symbol edge of chip {chip} fraction {frac}")

    # propagated code phase against floating point
    rate = 32.736e6
    candidate = {"doppler_hz": int(-3250.5 * 256) & 0xFFFFFFFF, "fine_start": 5_000_000, "tag_sample": 17,
                 "code_offset": 1500, "slot": 1, "search_id": 2, "hypothesis": 3}
    start = dispatch(candidate, round(2.0 ** 72 / rate), round(1.023e6 / rate * 2.0 ** 64))
    chips = (5_000_000 - 17) * 1.023e6 / rate * (1.0 - 3250.5 / 1575.42e6) - 1500 * 1023 / 2048
    expected = chips % CA_CHIPS
    got = start["code_chip"] + start["code_frac"] / 2.0 ** 32
    if abs(got - expected) > 1e-3:
        raise AssertionError(f"propagated code phase {got} != {expected}")
    if verbose:
        print(f"facq self-test: propagated code phase {got:.5f} chips, floating point {expected:.5f}")

    # 4,092-chip BOC code of a 4.096 Msps search
    candidate.update(code_inc=1023 << 20, code_len=4092, boc=1, code_offset=13000)
    start = dispatch(candidate, round(2.0 ** 72 / rate), round(1.023e6 / rate * 2.0 ** 64))
    chips = (5_000_000 - 17) * 1.023e6 / rate * (1.0 - 3250.5 / 1575.42e6) - 13000 * 1023 / 4096
    expected = chips % 4092
    got = start["code_chip"] + start["code_frac"] / 2.0 ** 32
    if abs(got - expected) > 1e-3 or not start["supported"]:
        raise AssertionError(f"propagated 4,092-chip code phase {got} != {expected}")
    if verbose:
        print(f"facq self-test: 4,092-chip code phase {got:.5f} chips, floating point {expected:.5f}")


if __name__ == "__main__":
    self_test()
    print("facq self-test passed")
