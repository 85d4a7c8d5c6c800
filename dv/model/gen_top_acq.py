#!/usr/bin/env python3
"""Top-level acquisition vectors"""

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from itz_model import cacq, facq, fe, rsmp, siggen  # noqa: E402

OUTPUT_RATE = 2.048e6
LOG2N = 11
BLOCKS = 10
SLOT = 3
FE_SHIFT = 7
IF_HZ = 123.5e3
CN0_DBHZ = 45.0
THRESHOLD = 6 * 256
DEDUP = 2
DOP_COUNT = 41
SEARCH_ID = 0x5A01
ACQ_RING_BASE = 0x10_0000
ACQ_RING_LOG2 = 4

# register offsets
CTRL = 0x008
FE_CFG = 0x020
FE_IF_FREQ = 0x024
RS_CFG = 0x030
RS_SB_FREQ = 0x034
RS_RATE = 0x038
SNAP_CTRL = 0x040
HZ_TO_NCO = 0x0BC
NOM_CODE_FREQ = 0x0C4
CODE_SLOT = 0x200
CODE_DATA = 0x204
CODE_LEN = 0x208
CODE_GEN = 0x20C
CODE_SEC_LEN = 0x210
CODE_SEC = 0x214
ACQ_RING = 0x180 + 0x20 * 2


def code_writes(code, use_generator, prn):
    writes = [(CODE_SLOT, SLOT)]
    if use_generator:
        writes.append((CODE_GEN, (1 << 31) | siggen.g2_state_word(siggen.g2_initial_state(prn))))
        return writes
    for word in range(0, len(code), 32):
        chips = code[word:word + 32]
        writes.append((CODE_DATA, sum(int(bit) << k for k, bit in enumerate(chips))))
    writes.append((CODE_LEN, len(code)))
    return writes


def write_apb(path, writes):
    with open(path, "w") as handle:
        for address, data in writes:
            handle.write(f"{address:04x} {data & 0xFFFFFFFF:08x}\n")


def secondary_writes(secondary):
    """CODE_SEC_LEN and CODE_SEC0 to CODE_SEC3 of a secondary code given as 0/1 chips."""
    words = [0, 0, 0, 0]
    for chip, bit in enumerate(secondary):
        words[chip // 32] |= int(bit) << (chip % 32)
    return [(CODE_SEC_LEN, len(secondary))] + [(CODE_SEC + 4 * k, words[k]) for k in range(4)]


def default_signals(rng, prns):
    """C/A satellites with random Doppler, code phase, carrier phase and data, the first one searched."""
    chosen = [int(p) for p in rng.choice(np.arange(1, 33), size=prns, replace=False)]
    signals = []
    for prn in chosen:
        signals.append(siggen.Signal(siggen.ca_code(prn), doppler_hz=float(rng.uniform(-10e3, 10e3)),
                                     code_phase_chips=float(rng.uniform(0, siggen.CA_LEN)),
                                     carrier_phase_cycles=float(rng.uniform()), cn0_dbhz=CN0_DBHZ,
                                     bits=rng.integers(0, 2, size=8), bit_offset_periods=int(rng.integers(0, 20))))
    return chosen, signals


def default_grid(n, output_rate, count=41, centre_hz=0.0):
    """Doppler grid in 500 Hz steps: the C/A target from -10 kHz to +10 kHz, or count hypotheses of it
    around centre_hz."""
    bin_hz = output_rate / n
    start_hz = -10e3
    if count < 41:
        start_hz = 500.0 * round(centre_hz / 500.0) - 500.0 * (count // 2)
        start_hz = min(max(start_hz, -10e3), 10e3 - 500.0 * (count - 1))
    return dict(dop_start=round(start_hz / bin_hz * 65536), dop_step=round(500.0 / bin_hz * 65536), dop_count=count,
                dop_start_hz=round(start_hz * 256), dop_step_hz=round(500.0 * 256))


def make_vectors(out_dir, rate=8.184e6, seed=1, prns=2, bits=4, go_sample=1, code_gen=False, scenario=None):
    """Write the vectors of one search. scenario may replace the signals, code, resampler and search settings."""
    scenario = scenario or {}
    os.makedirs(out_dir, exist_ok=True)
    rng = np.random.default_rng(seed)
    print(f"gen_top_acq: {rate / 1e6:.3f} Msps, {prns} PRN, seed {seed}")

    # satellites, the first one is searched
    if "signals" in scenario:
        prn_list, signals = scenario["prns"], scenario["signals"]
    else:
        prn_list, signals = default_signals(rng, prns)
    output_rate = scenario.get("output_rate", OUTPUT_RATE)
    log2n = scenario.get("log2n", LOG2N)
    blocks = scenario.get("blocks", BLOCKS)

    # input samples with margin for the capture start
    n = 1 << log2n
    snapshot_words = blocks * n // fe.WORD_SAMPLES
    ratio = rate / output_rate
    count = int(np.ceil((blocks * n + 4) * ratio)) + 64 + go_sample
    fe_i, fe_q, truth = siggen.generate(signals, rate, count, bits=bits, if_hz=IF_HZ, seed=seed)
    print(f"gen_top_acq: {count} input samples")

    # front end and resampler settings
    bits_mode = {2: 0, 3: 1, 4: 2}[bits]
    fe_shift = FE_SHIFT - (4 - bits)
    if_word = round(IF_HZ / rate * 2 ** 32) & 0xFFFFFFFF
    rs_rate = round(output_rate / rate * 2 ** 32)
    rs_shift = scenario.get("rs_shift", 6 + int(round(np.log2(ratio / 4.0) / 2.0)))
    rs_sb_freq = round(scenario.get("rs_sb_hz", 0.0) / rate * 2 ** 32) & 0xFFFFFFFF
    samples = fe.front_end(fe_i, fe_q, bits_mode, fe_shift, if_word)
    snap = rsmp.capture(samples, rs_shift, rs_sb_freq, rs_rate, go_sample, snapshot_words)
    print(f"gen_top_acq: front-end rms {samples.std():.2f}, snapshot rms {snap['samples'].std():.2f}, "
          f"tag sample {snap['tag_sample']}, tag phase 0x{snap['tag_phase']:08x}")

    # coarse search of the first signal
    code = scenario.get("code", None)
    if code is None:
        code = siggen.ca_code(prn_list[0])
    code = np.asarray(code, dtype=np.int64)
    boc = scenario.get("boc", False)
    masks = scenario.get("masks", [(0, n - 1)])
    cfg = dict(slot=SLOT, log2n=log2n, blocks=blocks, sideband=scenario.get("sideband", 0),
               sb_rot=scenario.get("sb_rot", 0), mask_count=len(masks), masks=masks)
    cfg.update(scenario.get("grid", None) or default_grid(n, output_rate, DOP_COUNT, signals[0].doppler_hz))
    cfg.update(threshold=scenario.get("threshold", THRESHOLD),
               code_inc=round(siggen.CHIP_RATE / output_rate * 2 ** 32), dedup=scenario.get("dedup", DEDUP),
               fine_start=count, tag_sample=snap["tag_sample"], tag_phase=snap["tag_phase"], search_id=SEARCH_ID)
    print(f"gen_top_acq: {cfg['dop_count']} Doppler hypotheses from {cfg['dop_start_hz'] / 256.0:.0f} Hz, "
          f"{blocks} blocks of {n} points")
    result = cacq.coarse_search(snap["samples"], code, len(code), boc, cfg)
    for candidate in result["candidates"]:
        print(f"gen_top_acq: candidate h={candidate['hypothesis']} n1={candidate['code_offset']} "
              f"Doppler {candidate['doppler_hz'] / 256.0:.1f} Hz v1={candidate['v1']} e_a={candidate['e_a']}")
    start_chips = signals[0].chips_at(snap["tag_sample"] / rate) % len(code)
    expected_offset = ((-start_chips) % len(code)) * output_rate / siggen.CHIP_RATE
    print(f"gen_top_acq: PRN {prn_list[0]} true Doppler {signals[0].doppler_hz:.1f} Hz, "
          f"code offset {expected_offset:.2f} samples")
    if not result["candidates"]:
        print("gen_top_acq: no candidate, the vectors would not exercise the search")
        return 1

    # coarse-only records, fine acquisition stays disabled
    hz_to_nco = round(2.0 ** 72 / rate) & facq.MASK48
    nom_code_freq = round(siggen.CHIP_RATE / rate * 2.0 ** 64) & facq.MASK64
    records = [facq.coarse_only_record(candidate, candidate["sequence"], hz_to_nco, nom_code_freq)
               for candidate in result["candidates"]]

    # register scripts
    setup = [(FE_CFG, bits_mode | fe_shift << 4), (FE_IF_FREQ, if_word), (RS_CFG, rs_shift),
             (RS_SB_FREQ, rs_sb_freq), (RS_RATE, rs_rate), (HZ_TO_NCO, hz_to_nco & 0xFFFFFFFF),
             (HZ_TO_NCO + 4, hz_to_nco >> 32), (NOM_CODE_FREQ, nom_code_freq & 0xFFFFFFFF),
             (NOM_CODE_FREQ + 4, nom_code_freq >> 32)]
    setup += code_writes(code, code_gen, prn_list[0])
    if boc:
        setup.append((CODE_LEN, len(code) | 1 << 16))
    if "secondary" in scenario:
        setup += secondary_writes(scenario["secondary"])
    setup += [(ACQ_RING + 0x00, ACQ_RING_BASE), (ACQ_RING + 0x04, 0), (ACQ_RING + 0x08, ACQ_RING_LOG2),
              (ACQ_RING + 0x14, 1), (CTRL, 1)]
    write_apb(os.path.join(out_dir, "setup.apb"), setup)
    write_apb(os.path.join(out_dir, "capture.apb"), [(SNAP_CTRL, (1 << 31) | (snapshot_words & 0x3FFF))])
    write_apb(os.path.join(out_dir, "search.apb"), cacq.register_writes(cfg))

    # samples and expected results
    with open(os.path.join(out_dir, "samples.hex"), "w") as handle:
        for i_value, q_value in zip(fe_i, fe_q):
            handle.write(f"{int(i_value) & 15:x} {int(q_value) & 15:x}\n")
    with open(os.path.join(out_dir, "snapshot.hex"), "w") as handle:
        for word in snap["words"]:
            handle.write(f"{word:016x}\n")
    with open(os.path.join(out_dir, "candidates.hex"), "w") as handle:
        for candidate in result["candidates"]:
            handle.write(f"{candidate['packed']:080x}\n")
    with open(os.path.join(out_dir, "acq_records.hex"), "w") as handle:
        for record in records:
            handle.write(f"{record:064x}\n")
    truth.update(prns=prn_list, snapshot_tag_sample=snap["tag_sample"], snapshot_tag_phase=snap["tag_phase"],
                 go_sample=go_sample, search=cfg, expected_code_offset=expected_offset,
                 planes=[{key: value for key, value in plane.items()} for plane in result["planes"]])
    with open(os.path.join(out_dir, "truth.json"), "w") as handle:
        json.dump(truth, handle, indent=1, default=int)
    print(f"gen_top_acq: wrote {len(result['candidates'])} candidates, {len(records)} coarse-only records and {len(snap['words'])} snapshot words "
          f"to {out_dir}")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out_dir")
    parser.add_argument("--rate", type=float, default=8.184e6, help="input sample rate, 8.184e6 to 32.736e6")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--prns", type=int, default=2, choices=(1, 2), help="satellites in the signal")
    parser.add_argument("--bits", type=int, default=4, choices=(2, 3, 4))
    parser.add_argument("--go-sample", type=int, default=1,
                        help="first input sample the resampler takes after the SNAP_CTRL go write")
    parser.add_argument("--code-gen", action="store_true", help="fill the slot with CODE_GEN instead of CODE_DATA")
    args = parser.parse_args()
    return make_vectors(args.out_dir, rate=args.rate, seed=args.seed, prns=args.prns, bits=args.bits,
                        go_sample=args.go_sample, code_gen=args.code_gen)


if __name__ == "__main__":
    sys.exit(main())
