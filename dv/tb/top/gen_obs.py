#!/usr/bin/env python3
"""Vectors of the top-level search variants, AGC, time-mark, overrun, interrupt and reset tests"""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
sys.path.insert(0, HERE)

import gen_top_acq  # noqa: E402
from itz_model import cacq, facq, fe, lane, rsmp, siggen  # noqa: E402

CHIP_RATE = siggen.CHIP_RATE
BOC_LONG = 4092
SECONDARY_LEN = 25


def boc_psd(f_hz):
    """Power spectral density of sine-phased BOC(1,1), unnormalized."""
    f = np.asarray(f_hz, dtype=float)
    x = np.pi * f / CHIP_RATE
    with np.errstate(divide="ignore", invalid="ignore"):
        value = (np.tan(x / 2.0) * np.sin(x) / x) ** 2
    return np.where(f == 0.0, 0.0, value)


def lobe_bins(n, output_rate):
    """Last bin of the upper main lobe (below 2.046 MHz) and first bin of the lower one."""
    bin_hz = output_rate / n
    top = int(np.floor(2.0 * CHIP_RATE / bin_hz))
    top = min(top, n // 2 - 1)
    return top, n - top


def pieces_equal_width(n, output_rate, per_side):
    """Masks that split each main lobe into pieces of equal width."""
    top, _ = lobe_bins(n, output_rate)
    edges = [round(k * (top + 1) / per_side) for k in range(per_side + 1)]
    upper = [(edges[k], edges[k + 1] - 1) for k in range(per_side)]
    lower = [(n - hi, n - lo if lo > 0 else n - 1) for lo, hi in upper]
    return sorted(upper + lower)


def pieces_equal_power(n, output_rate, per_side):
    """Masks that split each main lobe into pieces of equal BOC(1,1) power, mirrored on the lower side."""
    top, _ = lobe_bins(n, output_rate)
    bin_hz = output_rate / n
    power = boc_psd(np.arange(top + 1) * bin_hz)
    cumulative = np.cumsum(power) / np.sum(power)
    edges = [0]
    for k in range(1, per_side):
        edges.append(int(np.searchsorted(cumulative, k / per_side)) + 1)
    edges.append(top + 1)
    upper = [(edges[k], edges[k + 1] - 1) for k in range(per_side)]
    lower = [(n - hi, n - lo if lo > 0 else n - 1) for lo, hi in upper]
    for lo, hi in upper:
        share = float(np.sum(power[lo:hi + 1]) / np.sum(power))
        print(f"gen_obs: piece {lo} to {hi} holds {share:.3f} of the upper lobe")
    return sorted(upper + lower)


def grid(n, output_rate, center_hz, step_hz, count):
    """Doppler hypotheses around a centre, in bin units and in 2^-8 Hz."""
    bin_hz = output_rate / n
    start_hz = round((center_hz - step_hz * (count // 2)) / step_hz) * step_hz
    return dict(dop_start=round(start_hz / bin_hz * 65536), dop_step=round(step_hz / bin_hz * 65536),
                dop_count=count, dop_start_hz=round(start_hz * 256), dop_step_hz=round(step_hz * 256))


def satellite(rng, code, boc, secondary=None, cn0=48.0):
    """One signal with Doppler, Doppler rate, code Doppler (carrier aided), data and a random code phase."""
    return siggen.Signal(code, doppler_hz=float(rng.uniform(-4e3, 4e3)), rate_hz_s=float(rng.uniform(-300, 300)),
                         code_phase_chips=float(rng.uniform(0, len(code))), carrier_phase_cycles=float(rng.uniform()),
                         cn0_dbhz=cn0, boc=boc, bits=rng.integers(0, 2, size=8),
                         bit_offset_periods=int(rng.integers(0, 20)), secondary=secondary)


# Search variants: input rate, output rate, log2 N, blocks, code, pieces, sideband settings and Doppler
# hypotheses (five when not given). The 16,384-point searches take two hypotheses, because each one costs
# about 290,000 cycles there and the masks, not the Doppler grid, are checked. One block at 32.736 Msps
# keeps the 8:1 resampling of obs_boc_r32 and drops three quarters of its snapshot.
SEARCHES = {
    "obs_boc16k_width": dict(rate=8.184e6, output=4.096e6, log2n=14, blocks=2, code="boc_long", pieces="width4",
                             hypotheses=2),
    "obs_boc16k_power": dict(rate=8.184e6, output=4.096e6, log2n=14, blocks=2, code="boc_long", pieces="power4",
                             hypotheses=2),
    "obs_boc_two": dict(rate=8.184e6, output=4.096e6, log2n=14, blocks=1, code="boc_long", pieces="power2",
                        hypotheses=2),
    "obs_boc_ssb_hi": dict(rate=8.184e6, output=2.048e6, log2n=11, blocks=4, code="boc_short", sideband=1,
                           rs_sb_hz=CHIP_RATE, sb_rot=0, pieces="baseband"),
    "obs_boc_ssb_lo": dict(rate=8.184e6, output=2.048e6, log2n=11, blocks=4, code="boc_short", sideband=2,
                           sb_rot=1023, pieces="baseband", cn0=52.0),
    "obs_boc_dsb": dict(rate=8.184e6, output=2.048e6, log2n=11, blocks=4, code="boc_short", sideband=3,
                        sb_rot=1023, pieces="baseband", cn0=52.0),
    "obs_ca_r32": dict(rate=32.736e6, output=2.048e6, log2n=11, blocks=4, code="ca", pieces="full", bits=3,
                       code_gen=True),
    "obs_boc_r8": dict(rate=8.184e6, output=4.096e6, log2n=12, blocks=4, code="boc_short", pieces="full"),
    "obs_boc_r32": dict(rate=32.736e6, output=4.096e6, log2n=12, blocks=1, code="boc_short", pieces="full"),
    "obs_fine_boc_r2": dict(rate=8.184e6, output=2.048e6, log2n=11, blocks=2, code="boc_short", pieces="full",
                            fine=True),
}

FA_CFG = 0x0B0
FA_RATE_THR = 0x0B4
FA_RES_THR = 0x0B8
CTRL = 0x008

# Short search of the minimum-reset case, repeated after every reset: 8 blocks of 64 points, 41 hypotheses,
# no threshold and no deduplication
RESET_RATE = 8.184e6
RESET_SEED = 7
RESET_FINE = {"t": 20, "nb": 1, "nb0": 1, "log2_nf": 6}

# Fine records of the abort case: T = 20 ms, N_B = 1, N_B0 = 1, N_f = 64
ABORT_FINE = {"t": 20, "nb": 1, "nb0": 1, "log2_nf": 6}
ABORT_RATE = 8.184e6
ABORT_SEED = 41
ABORT_FINE_START = (10_000, 24_000)


def search_vectors(out_dir, name):
    spec = SEARCHES[name]
    seed = 100 + sorted(SEARCHES).index(name)
    rng = np.random.default_rng(seed)
    n = 1 << spec["log2n"]
    output = spec["output"]

    # code and signals, a second satellite on another code as interference
    boc = spec["code"].startswith("boc")
    prn = int(rng.integers(1, 33))
    if spec["code"] == "ca":
        code = siggen.ca_code(prn)
        secondary = None
    else:
        code = siggen.memory_code(BOC_LONG if spec["code"] == "boc_long" else siggen.CA_LEN, seed)
        secondary = siggen.memory_code(SECONDARY_LEN, seed + 1)
    searched = satellite(rng, code, boc, secondary, spec.get("cn0", 48.0))
    other = satellite(rng, siggen.ca_code(prn % 32 + 1), False, None, 44.0)

    # pieces of the spectrum
    pieces = spec["pieces"]
    if pieces == "width4":
        masks = pieces_equal_width(n, output, 2)
    elif pieces == "power4":
        masks = pieces_equal_power(n, output, 2)
    elif pieces == "power2":
        masks = pieces_equal_power(n, output, 1)
    elif pieces == "baseband":
        masks = [(0, n // 2 - 1), (n // 2 + 1, n - 1)]
    else:
        masks = [(0, n - 1)]
    print(f"gen_obs: {name}, {n} points, {spec['blocks']} blocks, masks {masks}")

    # hypotheses a half bin apart around the true Doppler
    bin_hz = output / n
    scenario = dict(signals=[searched, other], prns=[prn, prn % 32 + 1], code=code, boc=boc, output_rate=output,
                    log2n=spec["log2n"], blocks=spec["blocks"], masks=masks, sideband=spec.get("sideband", 0),
                    sb_rot=spec.get("sb_rot", 0), rs_sb_hz=spec.get("rs_sb_hz", 0.0),
                    grid=grid(n, output, searched.doppler_hz, bin_hz / 2, spec.get("hypotheses", 5)), threshold=4 * 256, dedup=3)
    if secondary is not None:
        scenario["secondary"] = secondary
    gen_top_acq.SEARCH_ID = 1
    status = gen_top_acq.make_vectors(out_dir, rate=spec["rate"], seed=seed, bits=spec.get("bits", 4),
                                      code_gen=spec.get("code_gen", False), scenario=scenario)
    if status:
        return status

    # coarse-only records and expectations as for the other search tests
    import gen_vectors
    gen_vectors.write_expectations(out_dir, spec["rate"])
    if spec.get("fine"):
        return fine_unsupported(out_dir, gen_vectors)
    return 0


def fine_unsupported(out_dir, gen_vectors):
    """Fine acquisition enabled: every candidate is retired at the dispatch with a not-handed-over record."""
    with open(os.path.join(out_dir, "candidates.hex")) as handle:
        packed = [int(line, 16) for line in handle if line.strip()]
    for sequence, word in enumerate(packed):
        candidate = cacq.unpack_candidate(word)
        if facq.handover_supported(candidate):
            print(f"gen_obs: candidate {sequence} would be handed over, the case needs unsupported candidates")
            return 1
    records = gen_vectors.model_records(out_dir, packed, facq.STATUS_UNSUPPORTED)
    with open(os.path.join(out_dir, "acq_records.hex"), "w") as handle:
        for record in records:
            handle.write(f"{record:064x}\n")

    # enable fine acquisition with a valid FA_CFG after the generator's setup
    with open(os.path.join(out_dir, "setup.apb"), "a") as handle:
        handle.write(f"{FA_CFG:04x} {facq.fa_cfg_word(20, 1, 1, 6):08x}\n")
        handle.write(f"{CTRL:04x} {3:08x}\n")
    print(f"gen_obs: {len(records)} not-handed-over records (status 5) from the model")
    return 0


def fine_abort_vectors(out_dir):
    """Two short searches on one snapshot of noise and a C/A signal. The candidates of the first are aborted by
    host releases, the candidate of the second is processed in full."""
    import gen_e2e
    rng = np.random.default_rng(ABORT_SEED)
    os.makedirs(out_dir, exist_ok=True)
    rate = ABORT_RATE
    output = gen_top_acq.OUTPUT_RATE
    prn = int(rng.integers(1, 33))
    code = siggen.ca_code(prn)
    signal = siggen.Signal(code, doppler_hz=float(rng.uniform(-4e3, 4e3)),
                           code_phase_chips=float(rng.uniform(0, siggen.CA_LEN)), cn0_dbhz=45.0,
                           bits=rng.integers(0, 2, size=16), bit_offset_periods=int(rng.integers(0, 20)))
    period = rate / 1e3
    depth = ABORT_FINE["t"] + 2 * ABORT_FINE["nb"] - 1
    count = int(ABORT_FINE_START[1] + (depth + 5) * period) + 2_000
    fe_i, fe_q, _ = siggen.generate([signal], rate, count, bits=4, if_hz=gen_top_acq.IF_HZ, seed=ABORT_SEED)

    # front end and a snapshot of 8 blocks of 64 points, go at sample 1
    if_word = round(gen_top_acq.IF_HZ / rate * 2 ** 32) & 0xFFFFFFFF
    rs_rate = round(output / rate * 2 ** 32)
    rs_shift = 6 + int(round(np.log2(rate / output / 4.0) / 2.0))
    samples = fe.front_end(fe_i, fe_q, 2, gen_top_acq.FE_SHIFT, if_word)
    log2n, blocks = 6, 8
    words = blocks * (1 << log2n) // fe.WORD_SAMPLES
    snap = rsmp.capture(samples, rs_shift, 0, rs_rate, 1, words)

    # first search two hypotheses, second search one, no threshold and no deduplication
    hz_to_nco = round(2.0 ** 72 / rate) & facq.MASK64
    nom_code_freq = round(siggen.CHIP_RATE / rate * 2.0 ** 64) & facq.MASK64
    registers = gen_e2e.fine_registers(ABORT_FINE, True)
    registers.update(hz_to_nco=hz_to_nco, nom_code_freq=nom_code_freq)
    searches = []
    for search_id, (fine_start, hypotheses, first_hz) in enumerate(
            ((ABORT_FINE_START[0], 2, -1000.0), (ABORT_FINE_START[1], 1, 2500.0)), start=1):
        bin_hz = output / (1 << log2n)
        cfg = dict(slot=gen_top_acq.SLOT, log2n=log2n, blocks=blocks, sideband=0, sb_rot=0, mask_count=1,
                   masks=[(0, (1 << log2n) - 1)], dop_start=round(first_hz / bin_hz * 65536),
                   dop_step=round(500.0 / bin_hz * 65536), dop_count=hypotheses, dop_start_hz=round(first_hz * 256),
                   dop_step_hz=round(500.0 * 256), threshold=0, code_inc=round(siggen.CHIP_RATE / output * 2 ** 32),
                   dedup=0, fine_start=fine_start, tag_sample=snap["tag_sample"], tag_phase=snap["tag_phase"],
                   search_id=search_id)
        candidates = cacq.coarse_search(snap["samples"], code, siggen.CA_LEN, False, cfg)["candidates"]
        if len(candidates) != hypotheses:
            print(f"gen_obs: search {search_id} gives {len(candidates)} candidates, {hypotheses} expected")
            return 1
        searches.append((cfg, candidates))

    # aborted records of the first search, the processed record of the second, channel fields left at 63
    aborted = [facq.coarse_only_record(c, c["sequence"], hz_to_nco, nom_code_freq, status=facq.STATUS_ABORTED)
               for c in searches[0][1]]
    candidate = searches[1][1][0]
    record, result, info = lane.process(samples, candidate, lane.Code(code), registers, candidate["sequence"], True)
    print(f"gen_obs: search 2 candidate n1={candidate['code_offset']} {'pass' if result['passed'] else 'fail'}, "
          f"statistics {result['rate_statistic']} {result['residual_statistic']}, R(0) at {info['reference']}, "
          f"last kept dump ends at {info['samples'][-1]}")
    if result["passed"]:
        print("gen_obs: the processed candidate passes, the case expects a fail and a returned channel")
        return 1

    setup = [(gen_top_acq.FE_CFG, 2 | gen_top_acq.FE_SHIFT << 4), (gen_top_acq.FE_IF_FREQ, if_word),
             (gen_top_acq.RS_CFG, rs_shift), (gen_top_acq.RS_SB_FREQ, 0), (gen_top_acq.RS_RATE, rs_rate),
             (gen_top_acq.HZ_TO_NCO, hz_to_nco & 0xFFFFFFFF), (gen_top_acq.HZ_TO_NCO + 4, hz_to_nco >> 32),
             (gen_top_acq.NOM_CODE_FREQ, nom_code_freq & 0xFFFFFFFF),
             (gen_top_acq.NOM_CODE_FREQ + 4, nom_code_freq >> 32),
             (FA_CFG, registers["fa_cfg"]), (FA_RATE_THR, registers["rate_thr"]), (FA_RES_THR, registers["res_thr"])]
    setup += gen_top_acq.code_writes(code, False, prn)
    setup += [(gen_top_acq.ACQ_RING + 0x00, gen_top_acq.ACQ_RING_BASE), (gen_top_acq.ACQ_RING + 0x04, 0),
              (gen_top_acq.ACQ_RING + 0x08, gen_top_acq.ACQ_RING_LOG2), (gen_top_acq.ACQ_RING + 0x14, 1)]
    gen_top_acq.write_apb(os.path.join(out_dir, "setup.apb"), setup)
    gen_top_acq.write_apb(os.path.join(out_dir, "capture.apb"), [(gen_top_acq.SNAP_CTRL, (1 << 31) | words)])
    for index, (cfg, _) in enumerate(searches, start=1):
        gen_top_acq.write_apb(os.path.join(out_dir, f"search{index}.apb"), cacq.register_writes(cfg))
    with open(os.path.join(out_dir, "samples.hex"), "w") as handle:
        for i_value, q_value in zip(fe_i, fe_q):
            handle.write(f"{int(i_value) & 15:x} {int(q_value) & 15:x}\n")
    with open(os.path.join(out_dir, "abort_records.hex"), "w") as handle:
        for value in aborted:
            handle.write(f"{value:064x}\n")
    with open(os.path.join(out_dir, "fine_records.hex"), "w") as handle:
        handle.write(f"{record:064x}\n")
    expect = dict(tag_sample=snap["tag_sample"], tag_phase=snap["tag_phase"], fine_start1=ABORT_FINE_START[0],
                  fine_start2=ABORT_FINE_START[1], collect_end=info["samples"][-1], samples=count)
    with open(os.path.join(out_dir, "expect.txt"), "w") as handle:
        for key, value in expect.items():
            handle.write(f"{key} {int(value)}\n")
    print(f"gen_obs: {count} input samples, tag sample {snap['tag_sample']}, fine starts {ABORT_FINE_START}")
    return 0


def reset_vectors(out_dir):
    """The search that follows each reset, its candidates and coarse-only records, and the fine settings of the
    search that runs while a reset arrives."""
    import gen_vectors
    for key, value in gen_vectors.SETTINGS["many"].items():
        setattr(gen_top_acq, key, value)
    gen_top_acq.SEARCH_ID = 1
    status = gen_top_acq.make_vectors(out_dir, rate=RESET_RATE, seed=RESET_SEED, prns=1)
    if status:
        return status
    gen_vectors.write_expectations(out_dir, RESET_RATE)
    fa_cfg = facq.fa_cfg_word(RESET_FINE["t"], RESET_FINE["nb"], RESET_FINE["nb0"], RESET_FINE["log2_nf"])
    gen_top_acq.write_apb(os.path.join(out_dir, "fine.apb"), [(FA_CFG, fa_cfg), (CTRL, 3)])
    print(f"gen_obs: fine acquisition T = {RESET_FINE['t']} ms for the search cut by a reset, FA_CFG {fa_cfg:08x}")
    return 0


def main(out_dir, name):
    if name == "obs_reset_min":
        return reset_vectors(out_dir)
    if name == "obs_fine_abort":
        return fine_abort_vectors(out_dir)
    if name in SEARCHES:
        return search_vectors(out_dir, name)
    print(f"gen_obs: test {name} needs no vectors")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1], sys.argv[2]))
