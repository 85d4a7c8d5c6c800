"""Bit-accurate tracking lane in fine mode"""

import math

import numpy as np

from . import facq

M32 = (1 << 32) - 1
M64 = (1 << 64) - 1
M96 = (1 << 96) - 1

# Fine start of the loop engine: 1 chip early-late, 2 chips very-early-very-late
FINE_SPACING = 64 | 128 << 8
AIDING = 713968589


def _table(scale):
    values = []
    for p in range(64):
        angle = 2.0 * math.pi * (p + 0.5) / 64
        values.append((int(math.copysign(math.floor(abs(scale * math.cos(angle)) + 0.5), math.cos(angle))),
                       int(math.copysign(math.floor(abs(scale * math.sin(angle)) + 0.5), math.sin(angle)))))
    return np.array([c for c, _ in values], dtype=np.int64), np.array([s for _, s in values], dtype=np.int64)


COS_T, SIN_T = _table(15)


def sext(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def mul(a, b, shift=0):
    """Loop-engine product: a as 48-bit and b as 32-bit signed, floor shift, low 64 bits."""
    return sext((sext(a, 48) * sext(b, 32)) >> shift, 64)


def fine_code_freq(carr_freq, nom_code_freq):
    """Carrier-aided code rate that the loop engine adds to a fine start."""
    return (nom_code_freq + mul(sext(carr_freq, 64) >> 24, AIDING, 16)) & M64


class Code:
    def __init__(self, chips, boc=False, sec_len=0, sec_mask=0):
        self.chips = np.asarray(chips, dtype=np.int64) & 1
        self.length = len(self.chips)
        self.boc = int(bool(boc))
        self.sec_len = sec_len if sec_len > 1 else 0
        self.sec_mask = sec_mask


def correlate(samples, start, count, code, carr_freq, code_chip, code_frac, code_freq, spacing=FINE_SPACING,
              carr_phase=0, int_len=1, dump_chips=None):
    """Open-loop channel from sample `start`: every dump of the next `count` samples.

    `samples` is the front-end output (n, 2) counted from enable. The NCOs carry no rate or jerk,
    which is the state of a fine-mode channel. `dump_chips` below the code length dumps every that many
    chips instead of at the code period ends. Returns a list of dumps, each with the boundary sample
    and the five taps as [I, Q] pairs.
    """
    n = np.arange(count + 1, dtype=object)
    freq = carr_freq & M64
    carr_low = ((carr_phase & M32) << 32) & M64
    carr = [(carr_low + int(k) * freq) & M64 for k in n[:-1]]
    index = np.array([c >> 58 for c in carr], dtype=np.int64)

    # code NCO, 64-bit fraction with carries into the chip count
    phase0 = (code_frac & M32) << 32
    total = [phase0 + int(k) * code_freq for k in n]
    carries = np.array([t >> 64 for t in total], dtype=np.int64)
    visible = np.array([(t >> 57) & 127 for t in total], dtype=np.int64)
    chips = code_chip + carries
    if dump_chips:
        quarters = chips // dump_chips
        boundaries = np.nonzero(quarters[1:] > quarters[:-1])[0] + 1
    else:
        periods = chips // code.length
        boundaries = np.nonzero(periods[1:] > periods[:-1])[0] + 1
        full = (periods[boundaries] % int_len) == 0
        boundaries = boundaries[full]

    # wipe-off and taps
    block = np.asarray(samples[start:start + count], dtype=np.int64)
    c = COS_T[index]
    s = SIN_T[index]
    yi = block[:, 0] * c + block[:, 1] * s
    yq = block[:, 1] * c - block[:, 0] * s
    base = chips[:-1] * 128 + visible[:-1]
    s1 = spacing & 0xFF
    s2 = (spacing >> 8) & 0xFF
    edges = np.concatenate([[0], boundaries, [count]])
    dumps = []
    sums = []
    for offset in (-s2, -s1, 0, s1, s2):
        position = base + offset
        chip = code.chips[np.mod(position >> 7, code.length)]
        sub = (position >> 6) & 1

        sign = 1 - 2 * (chip ^ (code.boc & sub))
        cum_i = np.concatenate([[0], np.cumsum(sign * yi)])
        cum_q = np.concatenate([[0], np.cumsum(sign * yq)])
        sums.append((cum_i[edges[1:-1]] - cum_i[edges[:-2]], cum_q[edges[1:-1]] - cum_q[edges[:-2]]))
    for d, k in enumerate(boundaries):
        taps = [[int(sums[t][0][d]), int(sums[t][1][d])] for t in range(5)]
        dumps.append({"sample": start + int(k), "taps": taps, "first": start + int(edges[d])})
    return dumps


def fine_dump_chips(code):
    """Chips of a fine-mode dump: the code period, or a quarter period (1,023 chips) of a 4,092-chip code."""
    return facq.CA_CHIPS if code.length == facq.MEMORY_CHIPS else code.length


def fine_dumps(samples, candidate, code, hz_to_nco, nom_code_freq, depth):
    """Kept fine-mode dumps R(0) .. R(depth-1) of one candidate, shape (3, depth, 2), and the first sample of R(0)."""
    start = facq.dispatch(candidate, hz_to_nco, nom_code_freq)
    carr = start["carr"]
    code_freq = fine_code_freq(carr, nom_code_freq)
    fine_start = candidate["fine_start"]
    dump_chips = fine_dump_chips(code)
    periods = depth + 4
    count = int(math.ceil(periods * dump_chips * 2.0 ** 64 / code_freq)) + 1
    if fine_start + count > len(samples):
        raise ValueError(f"fine start {fine_start} needs {count} samples, the file has {len(samples) - fine_start}")
    dumps = correlate(samples, fine_start, count, code, carr, start["code_chip"], start["code_frac"], code_freq,
                      dump_chips=dump_chips if dump_chips < code.length else None)

    # the first dump is partial unless the fine start is a dump boundary
    aligned = start["code_chip"] % dump_chips == 0 and start["code_frac"] == 0
    later = dumps if aligned else dumps[1:]
    kept = later[:depth]
    if len(kept) < depth:
        raise ValueError(f"{len(kept)} fine dumps, {depth} needed")
    values = np.array([[d["taps"][tap] for d in kept] for tap in (1, 2, 3)], dtype=np.int64)
    return values, kept[0]["first"], {"carr": carr, "code_freq": code_freq, "dispatch": start,
                                      "edge": facq.symbol_edge(start["code_chip"], start["code_frac"])
                                      if dump_chips < code.length else None,
                                      "samples": [d["sample"] for d in kept],
                                      "next": [d["sample"] for d in later[depth:]]}


def process(samples, candidate, code, registers, sequence, high_dynamic=True, channel=facq.NO_CHANNEL):
    """Model handover record of a candidate processed with the signal from `samples`."""
    period = facq.code_period({"code_len": code.length})
    t, nb, nb0, log2_nf = facq.record_config(registers["fa_cfg"], period)
    depth = t + 2 * nb - 1
    values, reference, info = fine_dumps(samples, candidate, code, registers["hz_to_nco"],
                                         registers["nom_code_freq"], depth)
    doppler = sext(candidate["doppler_hz"], 32)
    result = facq.fine_acquisition(values, registers["fa_cfg"], registers["rate_thr"], registers["res_thr"],
                                   doppler, high_dynamic, period, edge=info["edge"])
    record = facq.pass_record(result, candidate, sequence, channel, reference)
    info.update(reference=reference, depth=depth, dumps=values)
    return record, result, info


def self_test(verbose=True):
    """Per-sample reading of the NCO and correlator equations against the vector form."""
    rng = np.random.default_rng(31)
    chips = rng.integers(0, 2, size=1023)
    long_chips = rng.integers(0, 2, size=facq.MEMORY_CHIPS)
    samples = rng.integers(-7, 8, size=(30000, 2))

    # C/A, BOC on a 1,023-chip code, and a 4,092-chip BOC code in quarter-period fine dumps
    for values, boc, quarter, chip0 in ((chips, False, False, 700), (chips, True, False, 700),
                                        (long_chips, True, True, 3500)):
        length = len(values)
        code = Code(values, boc, 25 if boc else 0, 0x1234567 if boc else 0)
        dump_chips = facq.CA_CHIPS if quarter else length
        freq = int(rng.integers(0, 1 << 62))
        code_freq = int(round(1.023e6 / 8.184e6 * 2.0 ** 64)) + int(rng.integers(-1 << 40, 1 << 40))
        frac0, start = int(rng.integers(0, 1 << 32)), 123
        got = correlate(samples, start, 20000, code, freq, chip0, frac0, code_freq,
                        dump_chips=dump_chips if quarter else None)
        carr = 0
        phase = frac0 << 32
        chip = chip0
        acc = [[0, 0] for _ in range(5)]
        want = []
        for k in range(20000):
            p = (carr >> 58) & 63
            i_value, q_value = (int(x) for x in samples[start + k])
            yi = i_value * int(COS_T[p]) + q_value * int(SIN_T[p])
            yq = q_value * int(COS_T[p]) - i_value * int(SIN_T[p])
            x = 128 * chip + (phase >> 57)
            for tap, offset in enumerate((-128, -64, 0, 64, 128)):
                position = x + offset
                neg = int(values[(position >> 7) % length])
                if boc:
                    neg ^= (position >> 6) & 1
                sign = -1 if neg else 1
                acc[tap][0] += sign * yi
                acc[tap][1] += sign * yq
            carr = (carr + freq) & M64
            phase += code_freq
            if phase >> 64:
                phase &= M64
                chip += 1

                # wrap at the period end
                if chip == length:
                    chip = 0
                if chip % dump_chips == 0:
                    want.append({"sample": start + k + 1, "taps": acc})
                    acc = [[0, 0] for _ in range(5)]
        if [(d["sample"], d["taps"]) for d in got] != [(d["sample"], d["taps"]) for d in want] or not want:
            raise AssertionError(f"lane model differs from the per-sample reading (boc {boc}, length {length})")
        if verbose:
            print(f"lane self-test: {len(want)} dumps of a {length}-chip {'BOC' if boc else 'C/A'} channel"
                  f"{' in quarter periods' if quarter else ''} match the per-sample equations")


if __name__ == "__main__":
    self_test()
