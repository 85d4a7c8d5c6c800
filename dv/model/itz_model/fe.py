"""Front-end wipe-off, requantization and sample ring"""

import numpy as np

from .fft import round_half_away

RING_SAMPLES = 4096
WORD_SAMPLES = 8
SAMPLE_LIMIT = 7


def _build_wipeoff():
    angle = 2.0 * np.pi * (np.arange(64) + 0.5) / 64.0
    return round_half_away(31.0 * np.cos(angle)), round_half_away(31.0 * np.sin(angle))


WIPE_C, WIPE_S = _build_wipeoff()


def input_bits(fe_cfg_bits):
    """Input width b from FE_CFG[1:0]."""
    return (2, 3, 4, 4)[fe_cfg_bits & 3]


def sign_extend(raw, bits):
    raw = np.asarray(raw, dtype=np.int64) & ((1 << bits) - 1)
    return np.where(raw >= 1 << (bits - 1), raw - (1 << bits), raw)


def wipe(xi, xq, phase):
    """Multiply (xi + j xq) by conj(W[phase[31:26]]) exactly."""
    index = (np.asarray(phase, dtype=np.int64) >> 26) & 63
    c = WIPE_C[index]
    s = WIPE_S[index]
    return xi * c + xq * s, xq * c - xi * s


def requantize(y, shift):
    half = (1 << (shift - 1)) if shift else 0
    return np.clip((np.asarray(y, dtype=np.int64) + half) >> shift, -SAMPLE_LIMIT, SAMPLE_LIMIT)


def front_end(fe_i, fe_q, bits_mode, shift, if_freq, first_index=0):
    """Samples counted from enable through wipe-off and requantization.

    Returns an int64 array (n, 2) of 4-bit [I, Q] values.
    """
    bits = input_bits(bits_mode)
    vi = 2 * sign_extend(fe_i, bits) + 1
    vq = 2 * sign_extend(fe_q, bits) + 1
    index = first_index + np.arange(len(vi), dtype=np.int64)
    phase = (index * (if_freq & 0xFFFFFFFF)) & 0xFFFFFFFF
    yi, yq = wipe(vi, vq, phase)
    return np.stack([requantize(yi, shift), requantize(yq, shift)], axis=1)


def pack_word(samples):
    """Pack 8 [I, Q] samples into one 64-bit ring word, I in the upper nibble."""
    word = 0
    for j, (i_value, q_value) in enumerate(samples):
        word |= (((int(i_value) & 15) << 4) | (int(q_value) & 15)) << (8 * j)
    return word


def pack_words(samples):
    """Pack a sample array (8w, 2) into a list of w ring words."""
    samples = np.asarray(samples).reshape(-1, WORD_SAMPLES, 2)
    return [pack_word(group) for group in samples]


def ring_image(samples, count):
    """Ring contents after `count` samples, as 512 words (None where unwritten)."""
    words = [None] * (RING_SAMPLES // WORD_SAMPLES)
    for w in range(count // WORD_SAMPLES):
        words[w % len(words)] = pack_word(samples[WORD_SAMPLES * w:WORD_SAMPLES * (w + 1)])
    return words


AGC_LEVELS = 8
AGC_FRACTION_LOG2 = 8
AGC_FRACTION_MAX = 255


def agc_level(raw, bits):
    """Magnitude level of a raw sample: x for x >= 0, -x - 1 for x < 0."""
    x = sign_extend(raw, bits)
    return np.where(x >= 0, x, -x - 1)


def agc_windows(level_i, level_q, window_log2):
    """Level counts of every complete window of 2^W samples, as two (windows, 8) arrays."""
    length = 1 << window_log2
    full = len(level_i) // length
    counts = []
    for levels in (level_i, level_q):
        blocks = np.asarray(levels, dtype=np.int64)[:full * length].reshape(full, length)
        counts.append(np.stack([np.count_nonzero(blocks == k, axis=1) for k in range(AGC_LEVELS)], axis=1))
    return counts[0], counts[1]


def agc_fraction(counts, window_log2):
    """Port value of each level: min(255, count >> (W - 8))."""
    return np.minimum(AGC_FRACTION_MAX, np.asarray(counts, dtype=np.int64) >> (window_log2 - AGC_FRACTION_LOG2))


def agc_port(fractions):
    """Pack eight 8-bit level fractions, level k in bits [8k+7:8k]."""
    return sum(int(value) << (8 * k) for k, value in enumerate(fractions))


def self_test(verbose=True):
    """Vector form against a per-sample reading of the front-end equations."""
    rng = np.random.default_rng(11)
    for bits_mode in range(4):
        raw_i = rng.integers(0, 16, size=3000)
        raw_q = rng.integers(0, 16, size=3000)
        if_freq = int(rng.integers(0, 1 << 32))
        shift = int(rng.integers(0, 9))
        got = front_end(raw_i, raw_q, bits_mode, shift, if_freq)
        bits = input_bits(bits_mode)
        for n in range(len(raw_i)):
            values = []
            for raw in (raw_i[n], raw_q[n]):
                x = int(raw) & ((1 << bits) - 1)
                x -= (1 << bits) if x >> (bits - 1) else 0
                values.append(2 * x + 1)
            p = ((n * if_freq) % (1 << 32)) >> 26
            c, s = int(WIPE_C[p]), int(WIPE_S[p])
            y = (values[0] * c + values[1] * s, values[1] * c - values[0] * s)
            half = (1 << (shift - 1)) if shift else 0
            expected = [max(-7, min(7, (v + half) // (1 << shift))) for v in y]
            if list(got[n]) != expected:
                raise AssertionError(f"front end sample {n} mode {bits_mode}: {list(got[n])} != {expected}")
    word = pack_word([(-1, 2)] + [(0, 0)] * 6 + [(7, -7)])
    if word != 0x79_0000_0000_0000_F2:
        raise AssertionError(f"ring word packing {word:016x}")
    for bits in (2, 3, 4):
        raw = rng.integers(0, 16, size=1024)
        levels = agc_level(raw, bits)
        for n in range(len(raw)):
            x = int(raw[n]) & ((1 << bits) - 1)
            x -= (1 << bits) if x >> (bits - 1) else 0
            if levels[n] != (x if x >= 0 else -x - 1):
                raise AssertionError(f"AGC level of {raw[n]} at {bits} bits: {levels[n]}")
        count_i, count_q = agc_windows(levels, levels[::-1], 8)
        for w in range(4):
            block = [int(v) for v in levels[256 * w:256 * (w + 1)]]
            if [block.count(k) for k in range(8)] != list(count_i[w]):
                raise AssertionError(f"AGC window {w} at {bits} bits")
        if count_i.sum() != 1024 or count_q.sum() != 1024 or count_i[:, 1 << (bits - 1):].any():
            raise AssertionError(f"AGC counts at {bits} bits")
    full = agc_fraction([1 << 20, 0, 4095, 4096], 20)
    if list(full) != [255, 0, 0, 1] or agc_port([1, 2, 0, 0, 0, 0, 0, 255]) != 0xFF00_0000_0000_0201:
        raise AssertionError("AGC fraction or port packing")
    if verbose:
        print("fe self-test: 12,000 samples match the per-sample equations, ring word packing checked, "
              "AGC levels and windows checked at 2, 3 and 4 bits")


if __name__ == "__main__":
    self_test()
