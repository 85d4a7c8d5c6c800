#!/usr/bin/env python3
"""Vectors of the top-level secondary-code sync tests on host-started channels"""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "trk"))
sys.path.insert(0, os.path.join(HERE, "..", "sync"))
sys.path.insert(0, HERE)

from itz_model import fe, siggen, track  # noqa: E402
import gen_boc  # noqa: E402
import gen_top_acq  # noqa: E402
import sync_model  # noqa: E402
import trk_model  # noqa: E402

# Register offsets
FE_CFG = 0x020
FE_IF_FREQ = 0x024
SYNC_CFG = 0x0F0
CODE_SLOT = 0x200
CODE_DATA = 0x204
CODE_LEN = 0x208
CODE_SEC_LEN = 0x210
CODE_SEC0 = 0x214
OWN_CLAIM = 0xF00

MODE_HOLD = 3
SPACING = 0x8040
SLOT = 1

# 8.184 Msps, 4-bit input with noise of 3.5 LSB, 0.6 MHz IF, 128-chip code of 1,024 samples (125 us)
RATE = 8.184e6
BITS_MODE, FE_SHIFT, NOISE_LSB = 2, 7, 3.5
IF_HZ = 0.6e6
CODE_LEN_CHIPS = 128
DOPPLER_HZ = 1200.0
CN0_DBHZ = 50.0

# Secondary code of five chips, mask 0x03: no cyclic shift of it equals the mask or its inverse, and a window
# across a data change can equal a shift of it
SEC_LEN = 5
SEC_MASK = 0x03
# Soft shift 5, secondary-code sync on, mismatch limit 0, no loss check
SYNC_WORD = 0x0004_0500

# Symbols delivered before the stop, and the stop in the middle of a secondary period
SYMBOLS = 10
START_SAMPLES = 2000

# Cases: seed, the channel's secondary index minus the signal's for each channel (None draws it), and the
# secondary periods from the start over which the data stays constant before it changes at the next two symbol
# edges (0: one random data bit per secondary period from the start). Seed 78 puts a data change into the first
# round of the search, where a window across it equals a shift of the code.
CASES = {
    "sec_host_aligned": dict(seed=71, channels=[5], offsets=[0], constant=4),
    "sec_host_offset": dict(seed=72, channels=[9, 22, 30, 41], offsets=[None, None, None, None], constant=4),
    "sec_host_data": dict(seed=78, channels=[3, 17, 28, 36, 45], offsets=[0, None, None, None, None],
                          constant=0),
}

# Fine acquisition and handover of a 4,092-chip BOC(1,1) memory code whose signal carries a secondary code of
# sec_sync chips at a random phase, 48 dB-Hz, 30 Hz/s, T = 20 ms on three hypotheses, and a release after
# sec_symbols symbols past the sync search and the PLL lock (gen_boc.py). The three-chip code keeps the CI case
# short, and the 25-chip case runs in make test-long. In sec_boc3 seed 69 gives records whose rate lies within
# 126 Hz/s of the truth in the high-dynamic build, so that the loop model holds PLL lock from 33 ms (high-dynamic)
# and 37 ms (terrestrial) after the collection at the latest. In sec_boc25_long the high-dynamic record is
# 376 Hz/s off and the loop model locks at 141 ms, well before its data change.
BOC_CASES = {
    "sec_boc3": dict(rate=8.184e6, code="boc", seed=69, cn0=48.0, rate_hz_s=30.0, fine=gen_boc.FINE_SHORT,
                     epochs_ms=(0.0,), handover_only=True, hypotheses=3, margin=25_000, sec_sync=3, sec_symbols=2,
                     sec_check_ms=46.0),
    "sec_boc25_long": dict(rate=8.184e6, code="boc", seed=69, cn0=48.0, rate_hz_s=30.0, fine=gen_boc.FINE_SHORT,
                           epochs_ms=(0.0,), handover_only=True, hypotheses=3, margin=25_000, sec_sync=25,
                           sec_symbols=2, sec_check_ms=46.0),
}


def shifts_distinct(mask, length):
    """True when no cyclic shift other than 0 equals the mask or its inverse, and the mask is not all-equal."""
    full = (1 << length) - 1
    for shift in range(length):
        rotated = ((mask >> shift) | (mask << (length - shift))) & full
        if shift and rotated == mask:
            return False
        if rotated == mask ^ full:
            return False
    return True


def lock_bound(length):
    """Prompts from the start by which secondary sync must lock on clean signs: the first prompt fetches the
    mask, and the first round of the search ends on prompt 2S - 1 counted from the next one."""
    return 1 + 2 * length - 1


def symbol_nominal(cn0_dbhz, samples, shift):
    """Soft symbol of a noise-free signal: the input amplitude of siggen, a gain of 2 x 31 / 2^7 through the front
    end and 15 through the carrier table, summed over the symbol's samples and shifted."""
    amplitude = NOISE_LSB * np.sqrt(2.0 * 10.0 ** (cn0_dbhz / 10.0) / RATE)
    return int(amplitude * 2.0 * 31.0 / 2 ** FE_SHIFT * 15.0 * samples) >> shift


def main(out_dir, name, target="hd"):
    if name in BOC_CASES:
        return gen_boc.build(out_dir, name, BOC_CASES[name], target)
    if name not in CASES:
        print(f"gen_sec: test {name} needs no vectors")
        return 0
    case = CASES[name]
    rng = np.random.default_rng(case["seed"])
    if not shifts_distinct(SEC_MASK, SEC_LEN):
        print(f"gen_sec: mask {SEC_MASK:#x} has a shift equal to itself or its inverse")
        return 1

    # Offsets: one drawn, the others the remaining nonzero offsets in random order
    offsets = list(case["offsets"])
    if None in offsets:
        drawn = iter(int(k) for k in rng.permutation(np.arange(1, SEC_LEN)))
        offsets = [next(drawn) if offset is None else offset for offset in offsets]

    # Signal: code and secondary chips, one data bit per secondary period starting at index 0
    code = siggen.memory_code(CODE_LEN_CHIPS, case["seed"])
    secondary = [(SEC_MASK >> k) & 1 for k in range(SEC_LEN)]
    start = START_SAMPLES + int(rng.integers(0, 1024))
    phase_periods = int(rng.integers(0, SEC_LEN))
    signal = siggen.Signal(code, doppler_hz=DOPPLER_HZ, code_phase_chips=phase_periods * CODE_LEN_CHIPS
                           + float(rng.uniform(0, CODE_LEN_CHIPS)), carrier_phase_cycles=float(rng.uniform()),
                           cn0_dbhz=CN0_DBHZ, secondary=secondary, bit_periods=SEC_LEN, bit_offset_periods=0)
    probe = track.Channel(0, signal, SLOT, RATE, start, {})
    first_period = probe.period_at(start)
    first_sec = first_period // SEC_LEN
    bits = rng.integers(0, 2, size=64)
    constant = case["constant"]
    if constant:
        bits[first_sec:first_sec + constant] = bits[first_sec]
        # Transitions at the first two symbol edges after the search
        bits[first_sec + constant] = 1 - bits[first_sec]
        bits[first_sec + constant + 1] = bits[first_sec]
    signal.bits = bits
    signal.memory = True

    # Stop in the middle of the secondary period after SYMBOLS whole ones past the lock bound
    last_lock_period = first_period + lock_bound(SEC_LEN)
    first_symbol_period = (last_lock_period // SEC_LEN + 1) * SEC_LEN
    stop_period = first_symbol_period + SYMBOLS * SEC_LEN + 2
    stop_sample = probe.boundary_sample(stop_period) + 512
    run_samples = probe.boundary_sample(stop_period + 2)
    print(f"gen_sec: {name}, {RATE / 1e6:.3f} Msps, {CODE_LEN_CHIPS}-chip code with the {SEC_LEN}-chip secondary "
          f"code {SEC_MASK:#04x}, {CN0_DBHZ} dB-Hz, start at sample {start} in period {first_period} (secondary "
          f"index {first_period % SEC_LEN}), stop at sample {stop_sample}, {run_samples} samples")
    print(f"gen_sec: data bits of the secondary periods from the start: "
          f"{''.join(str(int(b)) for b in bits[first_sec:first_sec + 6])}...")

    # Samples and the front-end output that the lanes read
    if_word = track.if_word(IF_HZ, RATE)
    if_hz = if_word * RATE / 2.0 ** 32
    fe_i, fe_q, _ = siggen.generate([signal], RATE, run_samples, bits=4, if_hz=if_hz, seed=case["seed"],
                                    noise_lsb=NOISE_LSB)
    gen_boc.write_lines(os.path.join(out_dir, "samples.hex"), [f"{int(i) & 15:x} {int(q) & 15:x}" for i, q in zip(fe_i, fe_q)])
    out = fe.front_end(fe_i, fe_q, BITS_MODE, FE_SHIFT, if_word)
    packed = ((out[:, 0] & 15) << 4 | (out[:, 1] & 15)).astype(np.int64)

    # Setup: front end, sync, code slot with its secondary code, navigation symbols, claim
    chips = [int(c) for c in code]
    setup = [(FE_CFG, BITS_MODE | FE_SHIFT << 4), (FE_IF_FREQ, if_word), (SYNC_CFG, SYNC_WORD), (CODE_SLOT, SLOT)]
    setup += [(CODE_DATA, sum(chips[32 * w + k] << k for k in range(32))) for w in range(CODE_LEN_CHIPS // 32)]
    setup += [(CODE_LEN, CODE_LEN_CHIPS), (CODE_SEC_LEN, SEC_LEN), (CODE_SEC0, SEC_MASK)]
    claim = sum(1 << ch for ch in case["channels"])
    setup += [(OWN_CLAIM, claim & 0xFFFFFFFF), (OWN_CLAIM + 4, claim >> 32)]
    gen_top_acq.write_apb(os.path.join(out_dir, "setup.apb"), setup)

    # Hold-mode starts at the signal's carrier and code terms, secondary index offset per channel
    code_freq = track.code_freq_word(signal.chip_rate * (1.0 + signal.doppler_hz / siggen.L1_HZ), RATE)
    starts = []
    channels = []
    for number, offset in zip(case["channels"], offsets):
        channel = track.Channel(number, signal, SLOT, RATE, start, {})
        index = (first_period + offset) % SEC_LEN
        writes = channel.start_registers(MODE_HOLD, 1, SPACING, 0, code_freq=code_freq)
        base = 0x1000 + 0x40 * number
        writes = [(address, data | index << 16 if address == base + 0x20 else data) for address, data in writes]
        starts += writes
        channels.append((channel, index, offset))
    gen_top_acq.write_apb(os.path.join(out_dir, "start.apb"), starts)

    # Truth: each secondary period of the signal, its first sample and its data bit
    truth = []
    period = first_sec * SEC_LEN
    while period < stop_period + SEC_LEN:
        if period >= first_period:
            truth.append((probe.boundary_sample(period), signal.bit_at_period(period)))
        period += SEC_LEN

    # Model: prompts of the lane model in hold mode, then the symbol sync model
    expect = {"rate_sps": int(RATE), "run_samples": run_samples, "stop_sample": stop_sample, "sec_len": SEC_LEN,
              "channels": len(channels), "start": start, "symbols": SYMBOLS,
              "symbol_nominal": symbol_nominal(CN0_DBHZ, SEC_LEN * CODE_LEN_CHIPS / siggen.CHIP_RATE * RATE,
                                               SYNC_WORD >> 8 & 0xF)}
    records = []
    status = 0
    for order, (channel, index, offset) in enumerate(channels):
        registers = dict(channel.start_registers(MODE_HOLD, 1, SPACING, 0, code_freq=code_freq))
        base = 0x1000 + 0x40 * channel.number
        state = trk_model.State(slot=0, int_len=1, spacing=SPACING, carr_phase=registers[base + 0x24],
                                carr_freq=registers[base + 0x0C] | registers[base + 0x10] << 32, carr_rate=0,
                                code_chip=registers[base + 0x20] & 0xFFF, code_frac=registers[base + 0x1C],
                                code_freq=code_freq, code_rate=0, mode=MODE_HOLD, sec=index)
        slots = {0: trk_model.Slot(code, 0, SEC_LEN, SEC_MASK)}
        dumps, _ = trk_model.run_channel(state, start, stop_sample - 512, packed, slots, {})
        model = sync_model.Model(SYNC_WORD, {SLOT: (SEC_LEN, SEC_MASK)})
        lock_prompt = None
        for count, dump in enumerate(dumps, start=1):
            model.prompt(channel.number, SLOT, dump["sample"], dump["acc"][4])
            if lock_prompt is None and model.channel(channel.number).status() >> 1 & 1:
                lock_prompt = (count, dump["sample"])
        model.stop(channel.number)
        signs = "".join("-" if dump["acc"][4] < 0 else "+" for dump in dumps[:3 * SEC_LEN])
        print(f"gen_sec: channel {channel.number} secondary index {index} (signal's plus {offset}), model prompt "
              f"signs {signs}..., {len(dumps)} prompts, mean |prompt| "
              f"{np.mean([abs(d['acc'][4]) for d in dumps]):.0f}")
        bound_sample = dumps[lock_bound(SEC_LEN) - 1]["sample"]
        expect[f"ch{order}"] = channel.number
        expect[f"offset{order}"] = offset
        expect[f"lock_bound{order}"] = bound_sample
        if lock_prompt is None:
            print(f"gen_sec: FAIL the model never locks channel {channel.number}")
            expect[f"lock_model{order}"] = bound_sample
            status = 1
        else:
            print(f"gen_sec: model locks channel {channel.number} on prompt {lock_prompt[0]} (sample "
                  f"{lock_prompt[1]}), bound prompt {lock_bound(SEC_LEN)} (sample {bound_sample})")
            expect[f"lock_model{order}"] = lock_prompt[1]
            if lock_prompt[0] > lock_bound(SEC_LEN):
                print(f"gen_sec: FAIL the model locks after the bound")
                status = 1

        # The model's symbols against the data of the signal
        edges = dict(truth)
        for record in model.records:
            number, count, _, first_number, first_sample, symbols = record
            samples = [first_sample + k * SEC_LEN * 1024 for k in range(count)]
            for k, value in enumerate(symbols):
                near = [s for s in edges if abs(s - samples[k]) <= 4]
                if not near or (value < 0) != (edges[near[0]] == 1):
                    print(f"gen_sec: FAIL model symbol {first_number + k} of channel {number} is {value}, "
                          f"which does not carry the data of a secondary period")
                    status = 1
            records.append(record)
        print(f"gen_sec: model records of channel {channel.number}: "
              + ", ".join(f"{r[1]} from symbol {r[3]} at sample {r[4]}" for r in model.records))

    lines = []
    for number, count, fine, first_number, first_sample, symbols in records:
        word = 0x04 | number << 8 | count << 16 | fine << 20 | first_number << 32 | first_sample << 64
        for k, value in enumerate(symbols):
            word |= (value & 0xFFFF) << (128 + 16 * k)
        lines.append(f"{word:064x}")
    gen_boc.write_lines(os.path.join(out_dir, "sec_records.hex"), lines)
    gen_boc.write_lines(os.path.join(out_dir, "sec_truth.txt"), [f"{sample} {bit}" for sample, bit in truth])
    gen_boc.write_lines(os.path.join(out_dir, "sec_expect.txt"), [f"{key} {value}" for key, value in expect.items()])
    print(f"gen_sec: {len(records)} model records, {len(truth)} secondary periods of truth, about "
          f"{run_samples * 12 / 1e6:.2f} M cycles")
    return status


if __name__ == "__main__":
    sys.exit(main(sys.argv[1], sys.argv[2], "terr" if "--terrestrial" in sys.argv[3:] else "hd"))
