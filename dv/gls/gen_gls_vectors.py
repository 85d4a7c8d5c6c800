#!/usr/bin/env python3
"""Vectors of the gate-level search: 64 points, two blocks, four hypotheses of one C/A satellite"""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "tb", "top"))

import gen_vectors  # noqa: E402
import gen_top_acq  # noqa: E402

RATE = 8.184e6
SEED = 7
OUTPUT_RATE = 2.048e6
LOG2N = 6


def main():
    if len(sys.argv) != 2:
        print("usage: gen_gls_vectors.py <out_dir>")
        return 2
    out_dir = sys.argv[1]

    # Records of the first search after reset, acquisition ring inside the testbench memory window
    gen_top_acq.SEARCH_ID = 1
    gen_top_acq.ACQ_RING_BASE = 0x1_0400
    gen_top_acq.ACQ_RING_LOG2 = 4
    gen_top_acq.CN0_DBHZ = 60.0

    # Four hypotheses 500 Hz apart, every one detected (threshold 0, no dedup window)
    bin_hz = OUTPUT_RATE / (1 << LOG2N)
    grid = dict(dop_start=round(-1000.0 / bin_hz * 65536), dop_step=round(500.0 / bin_hz * 65536), dop_count=4,
                dop_start_hz=round(-1000.0 * 256), dop_step_hz=round(500.0 * 256))
    scenario = dict(output_rate=OUTPUT_RATE, log2n=LOG2N, blocks=2, threshold=0, dedup=0, grid=grid)
    status = gen_top_acq.make_vectors(out_dir, rate=RATE, seed=SEED, prns=1, go_sample=1, scenario=scenario)
    if status:
        return status
    gen_vectors.write_expectations(out_dir, RATE)
    return 0


if __name__ == "__main__":
    sys.exit(main())
