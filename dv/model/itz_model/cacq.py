"""Bit-accurate coarse search"""

import numpy as np

from . import fft
from .fe import wipe

CODE_AMPLITUDE = 8191
PRODUCT_SHIFT = 21
POWER_SHIFT = 10
CELL_BITS = 32
SUM_BITS = 48
MAX_JOB_POINTS = 1 << 20

CANDIDATE_FIELDS = [
    # name, low bit, width
    ("search_id", 0, 16),
    ("hypothesis", 16, 7),
    ("slot", 24, 6),
    ("code_offset", 32, 16),
    ("doppler_bin", 48, 32),
    ("doppler_hz", 80, 32),
    ("v1", 112, 32),
    ("v2", 144, 32),
    ("e_a", 176, 8),
    ("tag_sample", 184, 48),
    ("log2n", 232, 8),
    ("fine_start", 240, 48),
    ("tag_phase", 288, 32),
    ("code_inc", 320, 32),
    ("code_len", 352, 13),
    ("boc", 365, 1),
    ("sideband", 366, 2),
    ("sb_rot", 368, 14),
]
CANDIDATE_BITS = 384


def signed32(value):
    value = int(value) & 0xFFFFFFFF
    return value - (1 << 32) if value & 0x80000000 else value


def pack_candidate(record):
    word = 0
    for name, low, width in CANDIDATE_FIELDS:
        word |= (int(record[name]) & ((1 << width) - 1)) << low
    return word


def unpack_candidate(word):
    return {name: (word >> low) & ((1 << width) - 1) for name, low, width in CANDIDATE_FIELDS}


def hypotheses(cfg):
    """d_h, r_h and f_h of every hypothesis."""
    count = cfg["dop_count"]
    d = np.array([signed32(cfg["dop_start"] + h * cfg["dop_step"]) for h in range(count)], dtype=np.int64)
    return d, d >> 16, d & 0xFFFF


def groups(cfg):
    """Hypothesis groups in processing order (classes by first hypothesis)."""
    d, r, f = hypotheses(cfg)
    size = fft.MAX_POINTS >> cfg["log2n"]
    order = []
    classes = {}
    for h, sub_bin in enumerate(f):
        classes.setdefault(int(sub_bin), []).append(h)
    for members in classes.values():
        order.extend(members[i:i + size] for i in range(0, len(members), size))
    return order


def code_samples(code_chips, code_len, boc, sideband, code_inc, log2n):
    """Code samples c[n] as +1/-1."""
    n = np.arange(1 << log2n, dtype=np.int64)
    phase = n * (code_inc & 0xFFFFFFFF)
    chips = np.asarray(code_chips, dtype=np.int64)[:code_len]
    c = 1 - 2 * chips[(phase >> 32) % code_len]
    if boc and sideband == 0:
        c = np.where(phase & 0x80000000, -c, c)
    return c


def code_spectrum(code_chips, code_len, boc, sideband, code_inc, log2n):
    c = code_samples(code_chips, code_len, boc, sideband, code_inc, log2n)
    x = np.stack([CODE_AMPLITUDE * c, np.zeros_like(c)], axis=1)
    return fft.spectrum(x, log2n)


def signal_spectra(snapshot_iq, sub_bin, log2n, blocks):
    """Spectra of every block after the sub-bin wipe-off, one FFT job each.

    snapshot_iq may hold several snapshots along a leading axis, shape
    (trials, samples, 2). Returns spectra (..., blocks, N, 2) and exponents
    (..., blocks).
    """
    n = 1 << log2n
    x = np.asarray(snapshot_iq, dtype=np.int64)
    lead = x.shape[:-2]
    x = x[..., :blocks * n, :].reshape(-1, n, 2)
    step = (int(sub_bin) << (16 - log2n)) & 0xFFFFFFFF
    phase = (np.arange(n, dtype=np.int64) * step) & 0xFFFFFFFF
    yi, yq = wipe(x[..., 0], x[..., 1], phase[None, :])
    spectra = np.empty_like(x)
    exponents = np.empty(len(x), dtype=np.int64)
    chunk = max(1, MAX_JOB_POINTS >> log2n)
    for first in range(0, len(x), chunk):
        part = np.stack([yi[first:first + chunk], yq[first:first + chunk]], axis=-1)
        positions, bins, e_s = fft.fft_many(part, log2n)
        spectra[first:first + chunk][:, bins] = positions
        exponents[first:first + chunk] = e_s
    return spectra.reshape(lead + (blocks, n, 2)), exponents.reshape(lead + (blocks,))


def sideband_offsets(cfg):
    mode = cfg["sideband"] & 3
    rot = cfg.get("sb_rot", 0) & 0x3FFF
    return [[0], [rot], [-rot], [rot, -rot]][mode]


def job_inputs(spectra, code, rotation, offsets, masks, log2n, round_product=True):
    """IFFT inputs in job order: block, then mask, then sideband (innermost).

    spectra has shape (..., blocks, N, 2); the result (..., jobs, N, 2).
    """
    n = 1 << log2n
    k = np.arange(n, dtype=np.int64)
    cr = code[:, 0]
    ci = code[:, 1]
    half = 1 << (PRODUCT_SHIFT - 1) if round_product else 0
    inputs = []
    for lo, hi in masks:
        keep = (k >= lo) & (k <= hi)
        for offset in offsets:
            s = spectra[..., (k + rotation + offset) % n, :]
            yr = (s[..., 0] * cr + s[..., 1] * ci + half) >> PRODUCT_SHIFT
            yi = (s[..., 1] * cr - s[..., 0] * ci + half) >> PRODUCT_SHIFT
            inputs.append(np.stack([np.where(keep, yr, 0), np.where(keep, yi, 0)], axis=-1))
    # order as (..., block, mask/sideband, N, 2)
    stacked = np.stack(inputs, axis=-3)
    shape = stacked.shape
    return stacked.reshape(shape[:-4] + (shape[-4] * shape[-3],) + shape[-2:])


def accumulate(powers, exponents):
    """Plane cells and exponent after every job in order.

    powers (..., jobs, N), exponents (..., jobs); returns cells (..., N), e_a (...).
    """
    powers = np.asarray(powers, dtype=np.int64)
    exponents = np.asarray(exponents, dtype=np.int64)
    cells = powers[..., 0, :].copy()
    e_a = exponents[..., 0].copy()
    for job in range(1, powers.shape[-2]):
        e = exponents[..., job]
        top = np.maximum(e_a, e)
        old_shift = np.minimum(top - e_a, 63)[..., None]
        new_shift = np.minimum(top - e, 63)[..., None]
        # Saturate a cell that would exceed its 32 bits
        cells = np.minimum((cells >> old_shift) + (powers[..., job, :] >> new_shift), (1 << CELL_BITS) - 1)
        e_a = top
    return cells, e_a


def circular_distance(a, b, n):
    d = np.abs(np.asarray(a) - np.asarray(b)) % n
    return np.minimum(d, n - d)


def detect(cells, e_a, cfg):
    log2n = cfg["log2n"]
    n = 1 << log2n
    n1 = int(np.argmax(cells))
    v1 = int(cells[n1])
    far = circular_distance(np.arange(n), n1, n) > (cfg["dedup"] & 15)
    v2 = int(np.max(cells[far])) if np.any(far) else 0
    total = int(np.sum(cells)) & ((1 << SUM_BITS) - 1)
    detected = (v1 << log2n) * 256 >= (cfg["threshold"] & 0xFFFF) * total
    return {"v1": v1, "n1": n1, "v2": v2, "sum": total, "e_a": int(e_a), "detected": bool(detected)}


def planes(spectra, spectrum_exponents, code, code_exponent, rotation, cfg):
    """Plane cells of one hypothesis for each leading index of spectra.

    spectra (trials, blocks, N, 2) from signal_spectra. Returns cells
    (trials, N) and plane exponents (trials,).
    """
    log2n = cfg["log2n"]
    masks = [(lo & 0x3FFF, hi & 0x3FFF) for lo, hi in cfg["masks"][:cfg["mask_count"]]]
    offsets = sideband_offsets(cfg)
    per_block = len(masks) * len(offsets)
    trials = spectra.shape[0]
    # round_product False evaluates the former floor of the product shift
    inputs = job_inputs(spectra, code, rotation, offsets, masks, log2n, cfg.get("round_product", True))
    jobs = inputs.shape[1]
    inputs = inputs.reshape(-1, 1 << log2n, 2)

    # inverse transforms, one job each, in chunks to bound memory
    chunk = max(1, MAX_JOB_POINTS >> log2n)
    powers = np.empty(inputs.shape[:2], dtype=np.int64)
    e_i = np.empty(len(inputs), dtype=np.int64)
    for first in range(0, len(inputs), chunk):
        z, bins, exponents = fft.fft_many(inputs[first:first + chunk], log2n, inverse=True)
        power = (z[..., 0] ** 2 + z[..., 1] ** 2) >> POWER_SHIFT
        powers[first:first + chunk][:, bins] = power
        e_i[first:first + chunk] = exponents

    # total exponent of every job
    e_s = np.repeat(spectrum_exponents, per_block, axis=-1)
    total = e_s + code_exponent + PRODUCT_SHIFT + e_i.reshape(trials, jobs)
    return accumulate(powers.reshape(trials, jobs, -1), 2 * total + POWER_SHIFT)


def plane(spectra, spectrum_exponents, code, code_exponent, rotation, cfg, keep_cells=False):
    """Detection result of one hypothesis plane (one snapshot)."""
    cells, e_a = planes(spectra[None], spectrum_exponents[None], code, code_exponent, rotation, cfg)
    result = detect(cells[0], e_a[0], cfg)
    if keep_cells:
        result["cells"] = cells[0]
    return result


def deduplicate(planes, dedup, n):
    keep = []
    for h, p in enumerate(planes):
        if not p["detected"]:
            continue
        dropped = False
        for other in (h - 1, h + 1):
            if other < 0 or other >= len(planes) or not planes[other]["detected"]:
                continue
            q = planes[other]
            if circular_distance(p["n1"], q["n1"], n) > dedup:
                continue
            top = max(p["e_a"], q["e_a"])
            mine = p["v1"] >> min(top - p["e_a"], 63)
            theirs = q["v1"] >> min(top - q["e_a"], 63)
            if theirs > mine or (theirs == mine and other < h):
                dropped = True
        if not dropped:
            keep.append(h)
    return keep


def coarse_search(snapshot_iq, code_chips, code_len, boc, cfg, keep_cells=False):
    """Coarse search of one snapshot. Returns {'candidates': [...], 'planes': [...]}."""
    log2n = cfg["log2n"]
    n = 1 << log2n
    blocks = cfg["blocks"]
    if not 6 <= log2n <= 14 or not 1 <= blocks <= 63:
        raise ValueError(f"log2n {log2n} or blocks {blocks} out of range")
    if not 1 <= cfg["mask_count"] <= 4 or not 1 <= cfg["dop_count"] <= 128:
        raise ValueError("mask count or hypothesis count out of range")
    if len(snapshot_iq) < blocks * n:
        raise ValueError(f"snapshot of {len(snapshot_iq)} samples is shorter than {blocks} blocks of {n}")

    code, code_exponent = code_spectrum(code_chips, code_len, boc, cfg["sideband"] & 3, cfg["code_inc"], log2n)
    d, r, f = hypotheses(cfg)
    planes = [None] * cfg["dop_count"]
    for group in groups(cfg):
        spectra, exponents = signal_spectra(snapshot_iq, f[group[0]], log2n, blocks)
        for h in group:
            planes[h] = plane(spectra, exponents, code, code_exponent, int(r[h]), cfg, keep_cells)

    candidates = []
    for sequence, h in enumerate(deduplicate(planes, cfg["dedup"] & 15, n)):
        record = {
            "search_id": cfg["search_id"],
            "hypothesis": h,
            "slot": cfg["slot"],
            "code_offset": planes[h]["n1"],
            "doppler_bin": int(d[h]),
            "doppler_hz": signed32(cfg["dop_start_hz"] + h * cfg["dop_step_hz"]),
            "v1": planes[h]["v1"],
            "v2": planes[h]["v2"],
            "e_a": planes[h]["e_a"],
            "tag_sample": cfg["tag_sample"],
            "log2n": log2n,
            "fine_start": cfg["fine_start"],
            "tag_phase": cfg["tag_phase"],
            "code_inc": cfg["code_inc"],
            "code_len": code_len,
            "boc": int(bool(boc)),
            "sideband": cfg["sideband"] & 3,
            "sb_rot": cfg["sb_rot"],
            "sequence": sequence,
        }
        record["packed"] = pack_candidate(record)
        candidates.append(record)
    return {"candidates": candidates, "planes": planes}


def register_writes(cfg):
    """APB writes (address, data) that program this search, go last."""
    masks = list(cfg["masks"]) + [(0, 0)] * 4
    srch_cfg = ((cfg["slot"] & 63) | (cfg["log2n"] & 15) << 6 | (cfg["blocks"] & 63) << 10
                | (cfg["sideband"] & 3) << 16 | (cfg["mask_count"] & 7) << 18 | (cfg["dedup"] & 15) << 24)
    writes = [
        (0x060, srch_cfg),
        (0x064, cfg["dop_start"] & 0xFFFFFFFF),
        (0x068, cfg["dop_step"] & 0xFFFFFFFF),
        (0x06C, cfg["dop_count"] & 0xFF),
        (0x070, cfg["threshold"] & 0xFFFF),
        (0x074, cfg["code_inc"] & 0xFFFFFFFF),
        (0x078, cfg.get("sb_rot", 0) & 0x3FFF),
        (0x07C, cfg["fine_start"] & 0xFFFFFFFF),
        (0x080, (cfg["fine_start"] >> 32) & 0xFFFF),
        (0x0A0, cfg["dop_start_hz"] & 0xFFFFFFFF),
        (0x0A4, cfg["dop_step_hz"] & 0xFFFFFFFF),
    ]
    for m in range(4):
        lo, hi = masks[m]
        writes.append((0x084 + 4 * m, (lo & 0x3FFF) | (hi & 0x3FFF) << 16))
    writes.append((0x094, 1))
    return writes


def float_cells(snapshot_iq, code_chips, code_len, boc, cfg, h):
    """Double-precision plane of hypothesis h, the same algorithm without rounding."""
    log2n = cfg["log2n"]
    n = 1 << log2n
    d, r, f = hypotheses(cfg)
    c = code_samples(code_chips, code_len, boc, cfg["sideband"] & 3, cfg["code_inc"], log2n).astype(float)
    code = np.fft.fft(c)
    x = np.asarray(snapshot_iq, dtype=float)[:cfg["blocks"] * n].reshape(-1, n, 2)
    x = x[..., 0] + 1j * x[..., 1]
    phase = ((np.arange(n) * ((int(f[h]) << (16 - log2n)) & 0xFFFFFFFF)) & 0xFFFFFFFF) >> 26
    wiped = x * np.exp(-2j * np.pi * (phase + 0.5) / 64.0)
    spectra = np.fft.fft(wiped, axis=1)
    k = np.arange(n)
    cells = np.zeros(n)
    for block in range(cfg["blocks"]):
        for lo, hi in cfg["masks"][:cfg["mask_count"]]:
            for offset in sideband_offsets(cfg):
                y = spectra[block, (k + int(r[h]) + offset) % n] * np.conj(code)
                y[(k < lo) | (k > hi)] = 0
                cells += np.abs(np.fft.ifft(y) * n) ** 2
    return cells


def self_test(verbose=True):
    """Bit-accurate planes against the double-precision algorithm."""
    rng = np.random.default_rng(5)
    code = rng.integers(0, 2, size=1023)
    for log2n, boc, sideband, masks in ((11, False, 0, [(0, 2047)]), (12, True, 0, [(0, 1023), (3072, 4095)]),
                                        (12, True, 3, [(0, 4095)])):
        n = 1 << log2n
        cfg = dict(slot=1, log2n=log2n, blocks=3, sideband=sideband, sb_rot=n // 4, mask_count=len(masks),
                   masks=masks, dop_start=5 << 16 | 0x4000, dop_step=0x8000, dop_count=3, dop_start_hz=0,
                   dop_step_hz=0, threshold=0, code_inc=round(1.023e6 / (n * 1000) * 2 ** 32), dedup=2,
                   fine_start=0, tag_sample=0, tag_phase=0, search_id=1)
        c = code_samples(code, 1023, boc, sideband, cfg["code_inc"], log2n)
        t = np.arange(3 * n)
        tone = np.exp(2j * np.pi * (5.75 * t / n))
        x = 3.0 * np.roll(np.tile(c, 3), 321) * tone + rng.standard_normal(3 * n) + 1j * rng.standard_normal(3 * n)
        snapshot = np.stack([np.clip(np.round(x.real), -7, 7), np.clip(np.round(x.imag), -7, 7)], axis=1)
        result = coarse_search(snapshot.astype(np.int64), code, 1023, boc, cfg, keep_cells=True)
        for h in range(3):
            exact = result["planes"][h]["cells"] * 2.0 ** result["planes"][h]["e_a"]
            ideal = float_cells(snapshot, code, 1023, boc, cfg, h)
            # leave out the cells near offset 0, where a bias of the product shift would land
            away = circular_distance(np.arange(n), 0, n) > 8
            correlation = np.corrcoef(exact[away], ideal[away])[0, 1]
            if verbose:
                level = exact.mean() / ideal.mean() / (31.0 * CODE_AMPLITUDE) ** 2
                print(f"cacq self-test L={log2n} boc={int(boc)} mode={sideband} h={h}: "
                      f"n1={result['planes'][h]['n1']} float n1={int(np.argmax(ideal))} "
                      f"correlation {correlation:.5f} level {level:.4f}")
            level = exact.mean() / ideal.mean() / (31.0 * CODE_AMPLITUDE) ** 2
            if correlation < 0.999 or result["planes"][h]["n1"] != int(np.argmax(ideal)) or abs(level - 1) > 0.01:
                raise AssertionError(f"coarse search L={log2n} h={h} departs from the float model")

    # check that the rounded product shift leaves no peak at code offset 0
    cfg.update(sideband=0, mask_count=1, masks=[(0, n - 1)], dop_count=1, blocks=3)
    noise = np.clip(np.round(2.0 * rng.standard_normal((3 * n, 2))), -7, 7).astype(np.int64)
    cells = coarse_search(noise, code, 1023, False, cfg, keep_cells=True)["planes"][0]["cells"]
    if verbose:
        print(f"cacq self-test noise only L={log2n}: cell 0 is {cells[0] / cells[1:].mean():.2f} times the mean "
              f"of the other cells")
    if cells[0] > 4.0 * cells[1:].mean():
        raise AssertionError("coarse search leaves a peak at code offset 0 on noise")

    # Saturate a cell at 2^32 - 1, also after the older sum is aligned to a larger exponent
    top = (1 << CELL_BITS) - 1
    powers = np.array([[[top - 5, 7, 1 << 24], [10, 3, 1 << 23], [0, 0, 1 << 23]]], dtype=np.int64)
    cells, e_a = accumulate(powers, np.array([[4, 4, 6]]))
    want = [top >> 2, (7 + 3) >> 2, ((1 << 24) + (1 << 23)) // 4 + (1 << 23)]
    if verbose:
        print(f"cacq self-test saturation: cells {[int(cell) for cell in cells[0]]}, exponent {int(e_a[0])}")
    if list(cells[0]) != want or int(e_a[0]) != 6:
        raise AssertionError(f"plane cells {list(cells[0])} saturate unlike the specification, expected {want}")


if __name__ == "__main__":
    self_test()
    print("cacq self-test passed")
