#!/usr/bin/env python3
"""Vectors of the top-level search variants, AGC, time-mark, overrun, interrupt and reset tests"""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
sys.path.insert(0, HERE)

import gen_top_acq  # noqa: E402
from itz_model import siggen  # noqa: E402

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


# Search variants: input rate, output rate, log2 N, blocks, code, pieces, sideband settings
SEARCHES = {
    "obs_boc16k_width": dict(rate=8.184e6, output=4.096e6, log2n=14, blocks=2, code="boc_long", pieces="width4"),
    "obs_boc16k_power": dict(rate=8.184e6, output=4.096e6, log2n=14, blocks=2, code="boc_long", pieces="power4"),
    "obs_boc_two": dict(rate=8.184e6, output=4.096e6, log2n=14, blocks=1, code="boc_long", pieces="power2"),
    "obs_boc_ssb_hi": dict(rate=8.184e6, output=2.048e6, log2n=11, blocks=4, code="boc_short", sideband=1,
                           rs_sb_hz=CHIP_RATE, sb_rot=0, pieces="baseband"),
    "obs_boc_ssb_lo": dict(rate=8.184e6, output=2.048e6, log2n=11, blocks=4, code="boc_short", sideband=2,
                           sb_rot=1023, pieces="baseband", cn0=52.0),
    "obs_boc_dsb": dict(rate=8.184e6, output=2.048e6, log2n=11, blocks=4, code="boc_short", sideband=3,
                        sb_rot=1023, pieces="baseband", cn0=52.0),
    "obs_ca_r32": dict(rate=32.736e6, output=2.048e6, log2n=11, blocks=4, code="ca", pieces="full", bits=3,
                       code_gen=True),
    "obs_boc_r8": dict(rate=8.184e6, output=4.096e6, log2n=12, blocks=4, code="boc_short", pieces="full"),
    "obs_boc_r32": dict(rate=32.736e6, output=4.096e6, log2n=12, blocks=4, code="boc_short", pieces="full"),
}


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

    # five hypotheses a half bin apart around the true Doppler
    bin_hz = output / n
    scenario = dict(signals=[searched, other], prns=[prn, prn % 32 + 1], code=code, boc=boc, output_rate=output,
                    log2n=spec["log2n"], blocks=spec["blocks"], masks=masks, sideband=spec.get("sideband", 0),
                    sb_rot=spec.get("sb_rot", 0), rs_sb_hz=spec.get("rs_sb_hz", 0.0),
                    grid=grid(n, output, searched.doppler_hz, bin_hz / 2, 5), threshold=4 * 256, dedup=3)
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
    return 0


def main(out_dir, name):
    if name in SEARCHES:
        return search_vectors(out_dir, name)
    print(f"gen_obs: test {name} needs no vectors")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1], sys.argv[2]))
