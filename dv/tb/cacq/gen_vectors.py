#!/usr/bin/env python3
"""Write coarse search test vectors and expected candidates from the bit-accurate model."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from itz_model import cacq  # noqa: E402

CFG_WORDS = 40
MODE_NORMAL = 0
MODE_FULL_QUEUE = 1
MODE_ABORT = 2
MODE_REFUSE = 3
MODE_RESET = 4
MODE_ABORT_DEDUP = 5
MODE_GO_ABORT = 6
MODE_GO_ABORT_BUSY = 7
MODE_ABORT_LAST = 8
MODE_ABORT_OFFER = 9


def code_inc(chips, samples):
    return round(chips / samples * 2 ** 32) & 0xFFFFFFFF


def code_wave(chips, length, boc, inc, count):
    n = np.arange(count, dtype=np.int64)
    phase = n * inc
    c = 1 - 2 * np.asarray(chips, dtype=np.int64)[(phase >> 32) % length]
    if boc:
        c = np.where(phase & 0x80000000, -c, c)
    return c


def snapshot(rng, chips, length, boc, inc, count, delay, doppler_bins, log2n, amplitude, sigma):
    """Delayed code on a carrier plus noise, quantized to 4-bit samples."""
    c = code_wave(chips, length, boc, inc, count + delay)[delay:delay + count] if delay >= 0 else None
    t = np.arange(count)
    carrier = np.exp(2j * np.pi * doppler_bins * t / (1 << log2n))
    x = amplitude * c * carrier + sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    return np.stack([np.clip(np.round(x.real), -7, 7), np.clip(np.round(x.imag), -7, 7)], axis=1).astype(np.int64)


def base_cfg(log2n, blocks, count, start, step, inc, threshold, dedup, search_id):
    return dict(slot=5, log2n=log2n, blocks=blocks, sideband=0, sb_rot=0, mask_count=1,
                masks=[(0, (1 << log2n) - 1)], dop_start=start & 0xFFFFFFFF, dop_step=step & 0xFFFFFFFF,
                dop_start_hz=(-1000 * 256) & 0xFFFFFFFF, dop_step_hz=125 * 256, dop_count=count,
                threshold=threshold, code_inc=inc, dedup=dedup, fine_start=0x123456789AB,
                tag_sample=0xBA9876543210, tag_phase=0x13579BDF, search_id=search_id)


def cases(rng):
    out = []

    # small search, N = 256, K = 2, a strong signal between two hypotheses
    chips = rng.integers(0, 2, size=255)
    inc = code_inc(255, 256)
    cfg = base_cfg(8, 2, 5, -1 << 16, 0x8000, inc, 5 * 256, 2, 1)
    snap = snapshot(rng, chips, 255, False, inc, 512, 37, 0.3, 8, 1.5, 1.5)
    out.append(("small", cfg, snap, chips, False, MODE_REFUSE))

    # odd size with radix-2 first pass, BOC code, both sidebands, two masks, one class per hypothesis
    chips = rng.integers(0, 2, size=63)
    inc = code_inc(63, 128)
    cfg = base_cfg(7, 3, 6, -3 << 14, 0x6000, inc, 3 * 256, 1, 2)
    cfg.update(sideband=3, sb_rot=32, mask_count=2, masks=[(0, 63), (64, 127)])
    snap = snapshot(rng, chips, 63, True, inc, 384, 90, 0.4, 7, 3.0, 1.0)
    out.append(("odd", cfg, snap, chips, True, MODE_NORMAL))

    # strong signal spanning adjacent code and Doppler cells
    chips = rng.integers(0, 2, size=511)
    inc = code_inc(511, 1024)
    cfg = base_cfg(10, 2, 9, -2 << 16, 0x8000, inc, 4 * 256, 3, 3)
    snap = snapshot(rng, chips, 511, False, inc, 2048, 301, 0.25, 10, 3.0, 1.0)
    out.append(("dedup", cfg, snap, chips, False, MODE_NORMAL))

    # noise only with a zero threshold, more candidates than queue entries
    chips = rng.integers(0, 2, size=31)
    inc = code_inc(31, 64)
    cfg = base_cfg(6, 1, 40, -20 << 16, 1 << 16, inc, 0, 0, 4)
    snap = snapshot(rng, chips, 31, False, inc, 64, 0, 0.0, 6, 0.0, 2.0)
    out.append(("full", cfg, snap, chips, False, MODE_FULL_QUEUE))
    full = out[-1]

    # abort with a transform in flight, then the small search again
    small = out[0]
    cfg = dict(small[1], search_id=5)
    out.append(("abort", cfg, small[2], small[3], False, MODE_ABORT))
    cfg = dict(small[1], search_id=6)
    out.append(("again", cfg, small[2], small[3], False, MODE_NORMAL))

    # largest transform, one hypothesis per group
    chips = rng.integers(0, 2, size=4092)
    inc = code_inc(4092, 16384)
    cfg = base_cfg(14, 1, 3, -1 << 15, 0x8000, inc, 8 * 256, 2, 7)
    snap = snapshot(rng, chips, 4092, False, inc, 16384, 5000, 0.5, 14, 0.5, 2.0)
    out.append(("large", cfg, snap, chips, False, MODE_NORMAL))

    # C/A target: N = 2048, K = 10, +-10 kHz in 500 Hz steps
    chips = rng.integers(0, 2, size=1023)
    inc = code_inc(1023, 2048)
    cfg = base_cfg(11, 10, 41, -10 << 16, 0x8000, inc, 6 * 256, 2, 8)
    cfg.update(dop_start_hz=(-10000 * 256) & 0xFFFFFFFF, dop_step_hz=500 * 256)
    snap = snapshot(rng, chips, 1023, False, inc, 20480, 777, 3.3, 11, 0.7, 2.0)
    out.append(("target", cfg, snap, chips, False, MODE_NORMAL))

    # reset in the middle of a search, then a command in the first cycle after it
    cfg = dict(small[1], search_id=1)
    out.append(("reset", cfg, small[2], small[3], False, MODE_RESET))

    # abort while the code windows are being fetched
    cfg = dict(small[1], search_id=2)
    out.append(("abort_early", cfg, small[2], small[3], False, MODE_ABORT))

    # all-zero snapshot, every cell equal, so both tie rules decide
    cfg = dict(small[1], search_id=3, threshold=0, dedup=1, dop_count=6)
    out.append(("ties", cfg, np.zeros_like(small[2]), small[3], False, MODE_NORMAL))

    # BOC slot searched with the subcarrier in the code spectrum (sideband mode 0)
    chips = rng.integers(0, 2, size=127)
    inc = code_inc(127, 256)
    cfg = base_cfg(8, 2, 4, -1 << 15, 0x8000, inc, 4 * 256, 2, 4)
    snap = snapshot(rng, chips, 127, True, inc, 512, 58, 0.0, 8, 2.0, 1.5)
    out.append(("boc", cfg, snap, chips, True, MODE_NORMAL))

    # C/A code at 4.096 Msps, four samples per chip
    chips = rng.integers(0, 2, size=1023)
    inc = 1023 << 20
    cfg = base_cfg(12, 1, 5, -2 << 16, 0x8000, inc, 16 * 256, 3, 5)
    cfg.update(dop_start_hz=(-1000 * 256) & 0xFFFFFFFF, dop_step_hz=500 * 256)
    snap = snapshot(rng, chips, 1023, False, inc, 4096, 1333, -1.0, 12, 0.6, 2.0)
    out.append(("ca_4096", cfg, snap, chips, False, MODE_NORMAL))

    # BOC(1,1) code of 1,023 chips at 4.096 Msps, subcarrier in the code spectrum
    chips = rng.integers(0, 2, size=1023)
    cfg = base_cfg(12, 1, 5, -2 << 16, 0x8000, inc, 16 * 256, 3, 6)
    cfg.update(dop_start_hz=(-1000 * 256) & 0xFFFFFFFF, dop_step_hz=500 * 256)
    snap = snapshot(rng, chips, 1023, True, inc, 4096, 2222, -0.5, 12, 0.8, 2.0)
    out.append(("boc_4096", cfg, snap, chips, True, MODE_NORMAL))

    # abort while the candidates of the noise search are queued
    cfg = dict(full[1], search_id=7)
    out.append(("abort_dedup", cfg, full[2], full[3], False, MODE_ABORT_DEDUP))

    # go and abort in one write, idle and while a search runs
    cfg = dict(small[1], search_id=8)
    out.append(("go_abort", cfg, small[2], small[3], False, MODE_GO_ABORT))
    cfg = dict(small[1], search_id=9)
    out.append(("go_abort_busy", cfg, small[2], small[3], False, MODE_GO_ABORT_BUSY))

    # abort around the last cycle of a search, each search after a reset
    cfg = dict(small[1], search_id=1)
    out.append(("abort_last", cfg, small[2], small[3], False, MODE_ABORT_LAST))

    # abort while a job waits for the engine, then the same search to its end, after a reset each
    chips = rng.integers(0, 2, size=63)
    inc = code_inc(63, 128)
    cfg = base_cfg(7, 2, 6, -3 << 14, 0x6000, inc, 3 * 256, 1, 2)
    cfg.update(mask_count=2, masks=[(0, 63), (64, 127)])
    snap = snapshot(rng, chips, 63, False, inc, 256, 90, 0.4, 7, 3.0, 1.0)
    out.append(("abort_offer", cfg, snap, chips, False, MODE_ABORT_OFFER))
    return out


def write_case(out_dir, index, name, cfg, snap, chips, boc, mode):
    result = cacq.coarse_search(snap, chips, len(chips), boc, cfg)
    candidates = [] if mode in (MODE_ABORT, MODE_GO_ABORT_BUSY) else result["candidates"]
    words = [0] * CFG_WORDS
    words[0] = cfg["slot"]
    words[1] = cfg["log2n"]
    words[2] = cfg["blocks"]
    words[3] = cfg["sideband"]
    words[4] = cfg["sb_rot"]
    words[5] = cfg["mask_count"]
    masks = list(cfg["masks"]) + [(0, 0)] * 4
    for m in range(4):
        words[6 + m] = masks[m][0]
        words[10 + m] = masks[m][1]
    words[14] = cfg["dop_start"]
    words[15] = cfg["dop_step"]
    words[16] = cfg["dop_start_hz"]
    words[17] = cfg["dop_step_hz"]
    words[18] = cfg["dop_count"]
    words[19] = cfg["threshold"]
    words[20] = cfg["code_inc"]
    words[21] = cfg["dedup"]
    words[22] = cfg["fine_start"] & 0xFFFFFFFF
    words[23] = cfg["fine_start"] >> 32
    words[24] = cfg["tag_sample"] & 0xFFFFFFFF
    words[25] = cfg["tag_sample"] >> 32
    words[26] = cfg["tag_phase"]
    words[27] = len(chips)
    words[28] = int(boc)
    words[29] = len(candidates)
    words[30] = mode
    words[31] = cfg["search_id"]
    words[32] = len(snap) // 8
    words[33] = int(name == "target")
    words[34] = int(name == "abort_early")
    words[35] = int(name in ("small", "odd", "dedup", "full", "large", "ties", "boc", "ca_4096", "boc_4096"))
    with open(os.path.join(out_dir, f"cfg_{index}.hex"), "w") as handle:
        handle.writelines(f"{w & 0xFFFFFFFF:08x}\n" for w in words)

    # snapshot words, sample 8w+j in byte j, I in the upper nibble
    with open(os.path.join(out_dir, f"snap_{index}.hex"), "w") as handle:
        for w in range(len(snap) // 8):
            word = 0
            for j in range(8):
                i, q = snap[8 * w + j]
                word |= (((int(i) & 15) << 4) | (int(q) & 15)) << (8 * j)
            handle.write(f"{word:016x}\n")
    with open(os.path.join(out_dir, f"code_{index}.hex"), "w") as handle:
        handle.writelines(f"{int(c)}\n" for c in chips)
    with open(os.path.join(out_dir, f"cand_{index}.hex"), "w") as handle:
        handle.writelines(f"{c['packed']:096x}\n" for c in candidates)
        if not candidates:
            handle.write(f"{0:096x}\n")
    with open(os.path.join(out_dir, f"plane_{index}.hex"), "w") as handle:
        for p in result["planes"]:
            handle.write(f"{int(p['detected']):x} {p['v1']:08x} {p['n1']:04x} {p['v2']:08x} {p['e_a']:02x} "
                         f"{p['sum']:012x}\n")
    detected = sum(int(p["detected"]) for p in result["planes"])
    print(f"case {index} {name}: L={cfg['log2n']} K={cfg['blocks']} hyps={cfg['dop_count']} "
          f"detected {detected} candidates {len(candidates)}")


def main(out_dir):
    os.makedirs(out_dir, exist_ok=True)
    rng = np.random.default_rng(20261220)
    all_cases = cases(rng)
    for index, case in enumerate(all_cases):
        write_case(out_dir, index, *case)
    with open(os.path.join(out_dir, "cases.hex"), "w") as handle:
        handle.write(f"{len(all_cases):08x}\n")
    print(f"wrote {len(all_cases)} cases to {out_dir}")


if __name__ == "__main__":
    main(sys.argv[1] if len(sys.argv) > 1 else ".")
