#!/usr/bin/env python3
"""Front-end vectors from the documented front-end arithmetic."""

import math
import random
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from itz_model import fe as fe_model  # noqa: E402

SEED = 4242
RING_SAMPLES = 4096
RING_WORDS = 512
MIN_GAP = 12


def round_half_away(value):
    return int(math.copysign(math.floor(abs(value) + 0.5), value))


# Wipe-off table W[p] = (C[p], S[p])
TABLE_C = np.array([round_half_away(31 * math.cos(2 * math.pi * (p + 0.5) / 64)) for p in range(64)],
                   dtype=np.int64)
TABLE_S = np.array([round_half_away(31 * math.sin(2 * math.pi * (p + 0.5) / 64)) for p in range(64)],
                   dtype=np.int64)


def requantize(y, shift):
    half = (1 << (shift - 1)) if shift else 0
    return np.clip(np.floor_divide(y + half, 1 << shift), -7, 7)


def front_end(raw_i, raw_q, bits_code, shift, freq):
    bits = {0: 2, 1: 3, 2: 4, 3: 4}[bits_code]
    mask = (1 << bits) - 1

    def to_value(raw):
        x = raw & mask
        x = np.where(x >= (1 << (bits - 1)), x - (1 << bits), x)
        return 2 * x + 1

    vi = to_value(raw_i)
    vq = to_value(raw_q)
    n = np.arange(len(raw_i), dtype=np.int64)
    phase = (n * (freq & 0xFFFFFFFF)) % (1 << 32)
    index = phase >> 26
    c = TABLE_C[index]
    s = TABLE_S[index]
    yi = vi * c + vq * s
    yq = vq * c - vi * s
    return requantize(yi, shift), requantize(yq, shift)


def ring_image(out_i, out_q):
    words = [None] * RING_WORDS
    for last in range(7, len(out_i), 8):
        value = 0
        for j in range(8):
            n = last - 7 + j
            value |= (((int(out_i[n]) & 0xF) << 4) | (int(out_q[n]) & 0xF)) << (8 * j)
        words[(last // 8) % RING_WORDS] = value
    return words


# AGC step kinds
AGC_RESET, AGC_ENABLE, AGC_CONFIG, AGC_WIDTH, AGC_SAME_WIDTH = range(5)
AGC_STEP_WORDS = 7
AGC_WINDOW_WORDS = 21
AGC_IDLE_WINDOW = 20


def agc_steps():
    """Steps of the AGC case: kind, bits code, W, samples, constant input, constant gap.

    A constant input is 0x100 | raw I << 4 | raw Q. A gap of zero takes the gaps from the sample file.
    """
    return [
        (AGC_RESET, 0, 8, 256 * 3 + 100, 0, 0),
        (AGC_CONFIG, 0, 9, 512 * 2, 0, 0),
        (AGC_CONFIG, 0, 8, 256 * 2 + 10, 0, 0),
        (AGC_WIDTH, 1, 8, 256 * 4 + 50, 0, 0),
        (AGC_WIDTH, 2, 8, 256 + 100, 0, 0),
        (AGC_SAME_WIDTH, 3, 8, 156 + 256, 0, 0),
        (AGC_ENABLE, 2, 8, 300, 0x187, 12),
        (AGC_RESET, 2, 8, 256 * 2 + 3, 0, 0),
        (AGC_CONFIG, 2, 20, (1 << 20) + 5, 0x180, 1),
        (AGC_ENABLE, 0, 20, 200, 0, 0),
        (AGC_CONFIG, 0, 8, 256 + 7, 0x1FE, 1),
        (AGC_WIDTH, 2, 8, 256 * 2, 0, 1),
    ]


def agc_vectors(rng):
    """Step, sample and expected window lines for the AGC case."""
    step_lines, sample_lines, window_lines = [], [], []
    offset = 0
    width = None
    window = None
    seg_i, seg_q, seg_index = [], [], []
    expected = 0

    def flush(by_reset):
        nonlocal expected
        if not seg_i:
            return
        level_i = np.concatenate(seg_i)
        level_q = np.concatenate(seg_q)
        index = np.concatenate(seg_index)
        count_i, count_q = fe_model.agc_windows(level_i, level_q, window)
        length = 1 << window
        if by_reset and len(level_i) % length == 0:
            raise ValueError("a reset step must not follow the last sample of a window")
        for w in range(len(count_i)):
            port_i = fe_model.agc_port(fe_model.agc_fraction(count_i[w], window))
            port_q = fe_model.agc_port(fe_model.agc_fraction(count_q[w], window))
            words = [int(index[(w + 1) * length - 1])]
            words += [int(v) for v in count_i[w]] + [int(v) for v in count_q[w]]
            words += [port_i & 0xFFFFFFFF, port_i >> 32, port_q & 0xFFFFFFFF, port_q >> 32]
            window_lines.extend(f"{v:x}" for v in words)
            expected += 1
        seg_i.clear()
        seg_q.clear()
        seg_index.clear()

    for kind, bits_code, window_log2, count, fill, gap in agc_steps():
        bits = fe_model.input_bits(bits_code)
        if kind in (AGC_SAME_WIDTH, AGC_CONFIG) and width is not None and bits != width:
            raise ValueError("only width steps may change the width")
        if kind == AGC_WIDTH and bits == width:
            raise ValueError("a width step must change the width")
        if kind != AGC_CONFIG and window is not None and window_log2 != window:
            raise ValueError("only configuration steps may change W")
        if kind != AGC_SAME_WIDTH:
            flush(kind == AGC_RESET)
        width = bits
        window = window_log2
        if fill and not gap:
            raise ValueError("a constant input needs a constant gap")
        if fill:
            raw_i = np.full(count, (fill >> 4) & 15, dtype=np.int64)
            raw_q = np.full(count, fill & 15, dtype=np.int64)
        else:
            raw_i = rng.integers(0, 16, count)
            raw_q = rng.integers(0, 16, count)
            gaps = rng.integers(1, 20, count)
            for k in range(count):
                sample_lines.append(f"{gaps[k]:x} {raw_i[k]:x} {raw_q[k]:x}")
        seg_i.append(fe_model.agc_level(raw_i, bits))
        seg_q.append(fe_model.agc_level(raw_q, bits))
        seg_index.append(offset + np.arange(count, dtype=np.int64))
        step_lines.append(f"{kind:x} {bits_code:x} {window_log2:x} {count:x} {len(sample_lines) - (0 if fill else count):x} "
                          f"{fill:x} {gap:x}")
        print(f"agc step {len(step_lines) - 1}: kind {kind}, bits code {bits_code}, W {window_log2}, "
              f"{count} samples{', constant input' if fill else ''}")
        offset += count
    flush(False)
    return step_lines, sample_lines, window_lines, offset, expected


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(SEED)
    py_rng = random.Random(SEED)

    # bits code, shift, IF increment, samples, start (0 reset, 1 enable), gap style,
    # stop with a sample in flight (0 none, 1 reset, 2 disable)
    cases = [
        (0, 0, py_rng.getrandbits(32), 600, 0, "wide", 0),
        (1, 2, py_rng.getrandbits(32), 5000, 0, "tight", 0),
        (2, 3, (-py_rng.getrandbits(30)) & 0xFFFFFFFF, 3000, 1, "tight", 0),
        (3, 5, 0, 800, 1, "wide", 0),
        (2, 1, py_rng.getrandbits(32), 1000, 0, "short", 0),
        (2, 15, py_rng.getrandbits(32), 200, 1, "tight", 0),
        (1, 4, py_rng.getrandbits(32), 700, 0, "tight", 1),
        (0, 1, 0x40000000, 300, 0, "tight", 0),
        (2, 0, py_rng.getrandbits(32), 2000, 1, "tight", 0),
        (1, 2, py_rng.getrandbits(32), 500, 1, "wide", 2),
        (2, 3, py_rng.getrandbits(32), 400, 1, "tight", 0),
    ]

    case_lines, sample_lines, ring_lines = [], [], []
    offset = 0
    for number, (bits_code, shift, freq, count, start, style, reset_end) in enumerate(cases):
        raw_i = rng.integers(0, 16, count)
        raw_q = rng.integers(0, 16, count)
        if style == "wide":
            gaps = rng.integers(MIN_GAP, 40, count)
        elif style == "tight":
            gaps = rng.integers(MIN_GAP, MIN_GAP + 3, count)
        else:
            gaps = rng.integers(MIN_GAP, 20, count)
            for pick in rng.choice(np.arange(1, count), 40, replace=False):
                gaps[pick] = rng.choice([1, 2, 5, 8, 11])
        gaps[0] = 1
        errors = (gaps < MIN_GAP).astype(int)
        errors[0] = 0
        out_i, out_q = front_end(raw_i, raw_q, bits_code, shift, freq)
        case_lines.append(f"{bits_code:x} {shift:x} {freq:x} {count:x} {start:x} {reset_end:x} {offset:x}")
        for k in range(count):
            sample_lines.append(f"{gaps[k]:x} {raw_i[k]:x} {raw_q[k]:x} {int(out_i[k]) & 0xF:x} "
                                f"{int(out_q[k]) & 0xF:x} {errors[k]:x}")
        for word in ring_image(out_i, out_q):
            ring_lines.append("0" if word is None else f"1{word:016x}")
        offset += count
        print(f"case {number}: bits code {bits_code}, shift {shift}, IF 0x{freq:08x}, "
              f"{count} samples, {int(errors.sum())} short gaps")

    (out / "fe_case.hex").write_text("\n".join(case_lines) + "\n")
    (out / "fe_smp.hex").write_text("\n".join(sample_lines) + "\n")
    (out / "fe_ring.hex").write_text("\n".join(ring_lines) + "\n")
    agc_step_lines, agc_sample_lines, agc_window_lines, agc_total, agc_expected = agc_vectors(rng)
    (out / "fe_agc_step.hex").write_text("\n".join(agc_step_lines) + "\n")
    (out / "fe_agc_smp.hex").write_text("\n".join(agc_sample_lines) + "\n")
    (out / "fe_agc_win.hex").write_text("\n".join(agc_window_lines) + "\n")
    print(f"agc: {len(agc_step_lines)} steps, {agc_total} samples, {agc_expected} windows expected")
    (out / "fe_meta.hex").write_text(f"{len(cases):x} {offset:x} {len(agc_step_lines):x} {agc_expected:x} "
                                     f"{AGC_IDLE_WINDOW:x}\n")


if __name__ == "__main__":
    main()
