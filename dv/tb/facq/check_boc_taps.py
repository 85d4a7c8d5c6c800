#!/usr/bin/env python3
"""Fine-mode taps of a 4,092-chip BOC(1,1) code in the tracking lane model."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from itz_model import lane  # noqa: E402

SAMPLE_RATE = 16.368e6
LENGTH = 4092
PERIODS = 6
SECONDARY_CODE = "0011100000001010110110010"

# A quarter period of a random code correlates with a spread of about 1 / sqrt(1023) at +-1 chip and half that
# at +-1/2 chip, so its taps get wider limits: (+-1/2 chip, +-1 chip)
TOLERANCE = {None: (0.02, 0.02), 1023: (0.05, 0.1)}


def main():
    rng = np.random.default_rng(4092)
    chips = rng.integers(0, 2, size=LENGTH)
    sec_mask = sum(1 << i for i, c in enumerate(SECONDARY_CODE) if c == "1")
    code = lane.Code(chips, boc=True, sec_len=len(SECONDARY_CODE), sec_mask=sec_mask)
    code_freq = round(1.023e6 / SAMPLE_RATE * 2**64)
    count = int(PERIODS * LENGTH * SAMPLE_RATE / 1.023e6) + 16

    # Build a noise-free signal on the replica's own code NCO, secondary chips included
    total = np.arange(count + 1, dtype=object) * code_freq
    position = np.array([int(t >> 57) for t in total[:-1]], dtype=np.int64)
    chip = chips[(position >> 7) % LENGTH]
    sub = (position >> 6) & 1
    period = (position >> 7) // LENGTH
    sec = np.array([int(SECONDARY_CODE[p % len(SECONDARY_CODE)]) for p in period])
    value = 7 * (1 - 2 * (chip ^ sub ^ sec))
    samples = np.stack([value, np.zeros(count, dtype=np.int64)], axis=1)

    # Dump every code period as in track mode, and every quarter period as in fine mode
    failed = False
    for dump_chips in (None, lane.fine_dump_chips(code)):
        dumps = lane.correlate(samples, 0, count, code, 0, 0, 0, code_freq, dump_chips=dump_chips)
        chips_per_dump = dump_chips or LENGTH
        print("%d-chip dumps: %d dumps, boundaries %s" % (chips_per_dump, len(dumps), [d["sample"] for d in dumps]))
        spacing = np.diff([d["sample"] for d in dumps])
        expected = round(chips_per_dump * SAMPLE_RATE / 1.023e6)
        if not np.all(np.abs(spacing - expected) <= 1):
            print("FAIL dump spacing %s, %d samples expected" % (spacing, expected))
            failed = True
        for d in dumps[1:]:
            taps = [t[0] for t in d["taps"]]
            ratios = [t / taps[2] for t in taps]
            print("dump at %d: taps %s, relative to the prompt %s" % (
                d["sample"], taps, " ".join("%.3f" % r for r in ratios)))
            # Expect -1/2 at -1/2 and +1/2 chip and 0 at -1 and +1 chip
            near, far = TOLERANCE[dump_chips]
            if abs(ratios[1] + 0.5) > near or abs(ratios[3] + 0.5) > near or abs(ratios[0]) > far \
                    or abs(ratios[4]) > far:
                failed = True
    print("FAIL" if failed else "PASS", "fine taps of a 4,092-chip BOC code")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
