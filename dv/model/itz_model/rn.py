"""R(n) dump model of a channel in fine mode"""

import numpy as np

DUMP_S = 1e-3
TAP_OFFSETS = (-0.5, 0.0, 0.5)


def boc_correlation(offset):
    """BOC(1,1) code and subcarrier correlation at an offset in chips."""
    x = np.abs(np.asarray(offset, dtype=float))
    return np.where(x <= 0.5, 1.0 - 3.0 * x, np.where(x <= 1.0, x - 1.0, 0.0))


def code_correlation(offset, boc=False):
    if boc:
        return boc_correlation(offset)
    return np.maximum(0.0, 1.0 - np.abs(np.asarray(offset, dtype=float)))


def tap_correlation(boc=False):
    """Noise correlation between the early, prompt and late taps."""
    offsets = np.array(TAP_OFFSETS)
    return code_correlation(offsets[:, None] - offsets[None, :], boc)


def data_signs(count, b0, nb, bits):
    """B(n) for dumps 0..count-1: edges where n = b0 (mod NB), bits[0] before the first edge."""
    n = np.arange(count)
    index = np.floor_divide(n - b0, nb) + 1
    return 1.0 - 2.0 * np.asarray(bits)[index]


def dumps(count, cn0_dbhz, f0_hz, rate_hz_s, b0, nb, bits, code_error=0.0, rng=None, noise=True, boc=False):
    """Complex dumps R_k(n), shape (3, count), at unit noise power per tap. `boc` takes the BOC(1,1)
    correlation for the tap gains and the noise of a 1 ms dump of a 4,092-chip code."""
    amplitude = np.sqrt(10.0 ** (cn0_dbhz / 10.0) * DUMP_S)
    t = (np.arange(count) + 0.5) * DUMP_S
    frequency = f0_hz + rate_hz_s * t
    phase = 2.0 * np.pi * (f0_hz * t + rate_hz_s * t * t / 2.0)
    signs = data_signs(count, b0, nb, bits)
    taps = code_correlation(code_error + np.array(TAP_OFFSETS), boc)
    clean = amplitude * taps[:, None] * (signs * np.sinc(frequency * DUMP_S) * np.exp(1j * phase))[None, :]
    if not noise:
        return clean
    rng = rng or np.random.default_rng()
    mix = np.linalg.cholesky(tap_correlation(boc) + 1e-12 * np.eye(3))
    white = (rng.standard_normal((3, count)) + 1j * rng.standard_normal((3, count))) / np.sqrt(2.0)
    return clean + mix @ white


def to_dump_words(values, scale):
    """Round to integer I and Q dumps, shape (3, count, 2), as the 28-bit tap sums."""
    scaled = np.asarray(values) * scale
    words = np.stack([np.round(scaled.real), np.round(scaled.imag)], axis=-1).astype(np.int64)
    limit = (1 << 27) - 1
    if np.any(np.abs(words) > limit):
        raise OverflowError("dump exceeds 28 bits, lower the scale")
    return words


def truth_doppler_at_centre(f0_hz, rate_hz_s, b0, nb, t_ms):
    """Doppler at the centre of the residual window of the true bit edge."""
    length = (t_ms // nb) * nb
    return f0_hz + rate_hz_s * (b0 + length / 2.0) * DUMP_S


def symbol_signs(count, sec_code, sec_phase, replica_index, data):
    """Sign of each 4 ms symbol of a 4,092-chip code: data, the signal's secondary chip at its phase and the
    replica's secondary chip from `replica_index` on. `sec_code` holds the chips as 0 and 1."""
    chips = 1 - 2 * np.asarray(sec_code, dtype=np.int64)
    j = np.arange(count)
    return chips[(j + sec_phase) % len(chips)] * chips[(j + replica_index) % len(chips)] * np.asarray(data)[:count]
