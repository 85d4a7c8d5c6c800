#!/usr/bin/env python3
"""Write the loop engine test vectors: scripted dumps and the model's expected updates."""
import math
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import loop_model as model  # noqa: E402

FS = 16.368e6
SAMPLES_PER_MS = 16368
NOM_CODE = round(1.023e6 / FS * 2**64)
OPEN_LOOP_DUMPS = 48


def hex_word(value, bits):
    return format(value & ((1 << bits) - 1), "0{}x".format((bits + 3) // 4))


def write_open_loop(out_dir, coefs, start_freq, start_rate, start_jerk, start_sample, high_dynamic, suffix):
    """Scripted dumps and the updates that the model expects for one build."""
    rng = random.Random(20261220)
    channel = model.Channel(coefs, NOM_CODE, high_dynamic=high_dynamic)
    channel.prev_sample = 0
    code_freq, code_rate, code_jerk = channel.start(start_freq, start_rate, start_jerk, 1, 2)
    with open(os.path.join(out_dir, "loop_start{}.txt".format(suffix)), "w") as handle:
        handle.write("{} {} {}\n".format(hex_word(code_freq, 64), hex_word(code_rate, 32), hex_word(code_jerk, 32)))

    print("gen_vectors: {} scripted dumps, {}".format(OPEN_LOOP_DUMPS, "high-dynamic" if high_dynamic else "terrestrial"))
    sample = start_sample
    amp = 60000
    phase = 0.1
    with open(os.path.join(out_dir, "loop_dumps.txt"), "w") as dumps, open(
        os.path.join(out_dir, "loop_expect{}.txt".format(suffix)), "w"
    ) as expect:
        for index in range(OPEN_LOOP_DUMPS):
            sample += SAMPLES_PER_MS + rng.choice((-1, 0, 0, 1))
            phase += rng.uniform(-0.05, 0.05)
            if index == 30:
                phase += 0.3
            level = amp * (0.02 if index in (5, 6) else 1.0)
            sign = -1 if (index // 7) % 2 else 1
            pi = int(sign * level * math.cos(2 * math.pi * phase)) + rng.randint(-2000, 2000)
            pq = int(sign * level * math.sin(2 * math.pi * phase)) + rng.randint(-2000, 2000)
            ei = int(0.5 * pi) + rng.randint(-4000, 4000)
            eq = int(0.5 * pq) + rng.randint(-4000, 4000)
            li = int(0.45 * pi) + rng.randint(-4000, 4000)
            lq = int(0.45 * pq) + rng.randint(-4000, 4000)
            if index == 12:
                ei = eq = li = lq = 0
            if index == 20:
                pi, pq = -(2**27), 2**27 - 1
            # Outer taps at half the prompt, stronger than it for a few dumps on each side
            outer_gain = (1.4, 0.5) if 34 <= index < 39 else (0.5, 1.3) if 40 <= index < 46 else (0.5, 0.5)
            vei = int(outer_gain[0] * pi) + rng.randint(-2000, 2000)
            veq = int(outer_gain[0] * pq) + rng.randint(-2000, 2000)
            vli = int(outer_gain[1] * pi) + rng.randint(-2000, 2000)
            vlq = int(outer_gain[1] * pq) + rng.randint(-2000, 2000)
            taps = (ei, eq, pi, pq, li, lq)
            outer = (vei, veq, vli, vlq)
            dumps.write(" ".join([hex_word(sample, 48)] + [hex_word(t, 28) for t in taps + outer]) + "\n")
            result = channel.dump(sample, taps, outer)
            expect.write(
                " ".join(
                    [
                        hex_word(result["mask"], 12),
                        hex_word(result["carr_freq"], 64),
                        hex_word(result["carr_rate"], 32),
                        hex_word(result["carr_jerk"], 32),
                        hex_word(result["code_freq"], 64),
                        hex_word(result["code_rate"], 32),
                        hex_word(result["code_jerk"], 32),
                        hex_word(result["code_step"], 44),
                        hex_word(result["status"], 16),
                    ]
                )
                + "\n"
            )


def fine_boundaries(start, chip, frac, code_freq, count, length=1023):
    """Dump samples and 64-bit code fractions of a fine channel, one code period each."""
    phase0 = (chip << 64) + (frac << 32)
    period = length << 64
    result = []
    for j in range(1, count + 1):
        steps = -(-(j * period - phase0) // code_freq)
        result.append((start + steps, phase0 + steps * code_freq - j * period))
    return result


def write_switch(out_dir, fine_freq, ho_freq, ho_rate, ho_phase, ho_code):
    """Two handovers whose switch boundary is one sample off the previous period length."""
    code_freq = model.Channel([0] * 8, NOM_CODE).code_terms(fine_freq, 0, 0)[0]
    bounds = fine_boundaries(0, 100, 0x80000000, code_freq, 400)
    lengths = [bounds[0][0]] + [bounds[j][0] - bounds[j - 1][0] for j in range(1, len(bounds))]
    cases = []
    # Shorter period after the handover dump, switch on a block edge
    # Longer period after the handover dump, switch one sample after a block edge
    for change, edge in ((-1, 0), (1, 1)):
        j = next(j for j in range(200, 398) if lengths[j + 1] - lengths[j] == change)
        start = 6000128 + ((edge - bounds[j + 1][0]) % 512)
        dumps = [(start + sample, frac) for sample, frac in bounds[: j + 1]]
        switch = start + bounds[j + 1][0]
        assert switch % 512 == edge
        predicted = model.switch_boundary(dumps[-1][0], dumps[-1][0] - dumps[-2][0], dumps[-1][1], dumps[-2][1],
                                          code_freq)
        assert predicted == switch, (predicted, switch)
        assert switch != 2 * dumps[-1][0] - dumps[-2][0]
        freq, phase_step, code_step = model.handover(switch, start, ho_freq, ho_rate, ho_phase, ho_code, fine_freq)
        cases.append((start, dumps, switch, freq, phase_step, code_step))
        print("gen_vectors: switch case at sample {} ({} mod 512), {} fine dumps".format(switch, edge, len(dumps)))
    with open(os.path.join(out_dir, "loop_switch.txt"), "w") as handle:
        for start, dumps, switch, freq, phase_step, code_step in cases:
            handle.write("{} {} {} {} {} {}\n".format(hex_word(start, 48), len(dumps), hex_word(switch, 48),
                                                     hex_word(freq, 64), hex_word(phase_step, 32),
                                                     hex_word(code_step, 44)))
            for sample, frac in dumps:
                handle.write("{} {}\n".format(hex_word(sample, 48), hex_word(frac, 64)))


def write_boc_handover(out_dir, sets, high_dynamic, suffix):
    """Handover of a 4,092-chip BOC slot on set 0, then scripted 4 ms dumps on the set it selects.

    The fine dumps are quarter periods from chip 100, so their epoch flags are 0, 0, 1, 0. The BOC
    handover arrives after the first dump and switches at the code epoch after the third, and the
    same dumps on a C/A slot switch after the second."""
    rng = random.Random(4092)
    fine_freq = round(1525.0 / FS * 2**64)
    ho_freq = round(1531.75 / FS * 2**64)
    ho_rate = round(60.0 / FS**2 * 2**64)
    ho_phase = 0x2000_0000
    ho_code = 0x20
    ref = 3000000
    code_freq = model.Channel(sets[0], NOM_CODE).code_terms(fine_freq, 0, 0)[0]
    bounds = fine_boundaries(ref, 100, 0x80000000, code_freq, 4, length=1023)
    switch = model.switch_boundary(bounds[2][0], bounds[2][0] - bounds[1][0], bounds[2][1], bounds[1][1], code_freq)
    assert switch == bounds[3][0], (switch, bounds)
    ca_switch = model.switch_boundary(bounds[1][0], bounds[1][0] - bounds[0][0], bounds[1][1], bounds[0][1],
                                      code_freq)
    assert ca_switch == bounds[2][0], (ca_switch, bounds)
    ca_freq, ca_phase, ca_code = model.handover(ca_switch, ref, ho_freq, ho_rate, ho_phase, ho_code, fine_freq)
    ca_terms = model.Channel(sets[0], NOM_CODE, high_dynamic=high_dynamic).start(ca_freq, ho_rate, 0, 1, 2)
    chosen = model.handover_set(sets[0], True)
    assert chosen == 3 and model.handover_set(sets[0], False) == 0
    coefs = sets[chosen]
    freq, phase_step, code_step = model.handover(switch, ref, ho_freq, ho_rate, ho_phase, ho_code, fine_freq)
    channel = model.Channel(coefs, NOM_CODE, high_dynamic=high_dynamic)
    code_terms = channel.start(freq, ho_rate, 0, 1, 2)
    channel.prev_sample = switch
    channel.have_prev = True
    count = 40
    print("gen_vectors: BOC handover on set {} at sample {}, {} scripted 4 ms dumps, {}".format(
        chosen, switch, count, "high-dynamic" if high_dynamic else "terrestrial"))
    with open(os.path.join(out_dir, "loop_boc4{}.txt".format(suffix)), "w") as handle:
        handle.write(" ".join([hex_word(ref, 48), hex_word(fine_freq, 64), hex_word(ho_freq, 64),
                               hex_word(ho_rate, 32), hex_word(ho_phase, 32), hex_word(ho_code, 32)]) + "\n")
        for sample, frac in bounds:
            handle.write("{} {}\n".format(hex_word(sample, 48), hex_word(frac, 64)))
        handle.write(" ".join([hex_word(freq, 64), hex_word(phase_step, 32), hex_word(code_step, 44),
                               hex_word(coefs[7] >> 16, 16), hex_word(code_terms[0], 64),
                               hex_word(code_terms[1], 32)]) + "\n")
        handle.write(" ".join([hex_word(ca_freq, 64), hex_word(ca_phase, 32), hex_word(ca_code, 44),
                               hex_word(ca_terms[0], 64), hex_word(ca_terms[1], 32)]) + "\n")
        handle.write("{}\n".format(count))
        sample = switch
        phase = 0.05
        for index in range(count):
            sample += 4 * SAMPLES_PER_MS + rng.choice((-1, 0, 1))
            phase += rng.uniform(-0.02, 0.02)
            level = 200000 * (-1 if (index // 9) % 2 else 1)
            pi = int(level * math.cos(2 * math.pi * phase)) + rng.randint(-9000, 9000)
            pq = int(level * math.sin(2 * math.pi * phase)) + rng.randint(-9000, 9000)
            ei = int(0.62 * pi) + rng.randint(-9000, 9000)
            eq = int(0.62 * pq) + rng.randint(-9000, 9000)
            li = int(0.58 * pi) + rng.randint(-9000, 9000)
            lq = int(0.58 * pq) + rng.randint(-9000, 9000)
            vei = int(-0.2 * pi) + rng.randint(-9000, 9000)
            veq = int(-0.2 * pq) + rng.randint(-9000, 9000)
            vli = int(-0.2 * pi) + rng.randint(-9000, 9000)
            vlq = int(-0.2 * pq) + rng.randint(-9000, 9000)
            taps = (ei, eq, pi, pq, li, lq)
            outer = (vei, veq, vli, vlq)
            result = channel.dump(sample, taps, outer)
            handle.write(" ".join([hex_word(sample, 48)] + [hex_word(t, 28) for t in taps + outer] + [
                hex_word(result["mask"], 12), hex_word(result["carr_freq"], 64), hex_word(result["carr_rate"], 32),
                hex_word(result["carr_jerk"], 32), hex_word(result["code_freq"], 64),
                hex_word(result["code_rate"], 32), hex_word(result["code_step"], 44),
                hex_word(result["status"], 16)]) + "\n")
        print("gen_vectors: BOC handover, C/N0 after {} dumps {} dB-Hz".format(count, channel.cn0))


def write_start_code(out_dir):
    """Track and hold starts from host register words with a negative Doppler and a host code rate."""
    m64 = (1 << 64) - 1
    doppler = -1200.3
    freq = round(doppler / FS * 2**64) & m64
    rate = round(-25.0 / FS**2 * 2**64) & 0xFFFFFFFF
    jerk = 0xFFFFF000
    host_code = round(1.023e6 * (1.0 + doppler / 1575.42e6) / FS * 2**64) & m64
    for high_dynamic, suffix in ((True, ""), (False, "_terr")):
        words = [(freq, 64), (rate, 32), (jerk, 32), (host_code, 64)]
        for mode in (2, 3):
            channel = model.Channel(model.loop_coefficients(FS, 1e-3), NOM_CODE, high_dynamic=high_dynamic)
            code_freq, code_rate, code_jerk = channel.start(freq, rate, jerk, 1, mode, host_code)
            words += [(code_freq, 64), (code_rate, 32), (code_jerk, 32)]
        with open(os.path.join(out_dir, "loop_start_code{}.txt".format(suffix)), "w") as handle:
            handle.write("".join(hex_word(value, bits) + "\n" for value, bits in words))
    print("gen_vectors: track and hold starts with a host code rate written")


# C/N0 runs: coefficient set, dump length in ms, levels in dB-Hz. Each level gets 64 dumps of a carrier
# turning at 7 Hz (no PLL lock) and then 64 locked dumps, two windows of 32 dumps each.
CN0_RUNS = ((0, 1, (35, 40, 45, 50)), (3, 4, (30, 35, 40, 45)))
CN0_AMPLITUDE = 40000.0


def cn0_bound(level, period_ms):
    """Largest error of one 32-dump window, four standard deviations of the estimate (2.3 dB below a dump
    SNR of 10 dB, 1.7 dB from there, python3 cn0_bias.py). The mean of a level's four windows must lie
    within half of it."""
    return 9 if level + 10.0 * math.log10(period_ms * 1e-3) < 10.0 else 7


def write_cn0(out_dir, sets, high_dynamic, suffix):
    """Scripted dumps of known C/N0, with and without carrier lock, and the model's updates."""
    rng = random.Random(20261221)
    with open(os.path.join(out_dir, "loop_cn0_dumps.txt"), "w") as dumps, open(
        os.path.join(out_dir, "loop_cn0_expect{}.txt".format(suffix)), "w"
    ) as expect:
        for set_index, period_ms, levels in CN0_RUNS:
            channel = model.Channel(sets[set_index], NOM_CODE, high_dynamic=high_dynamic)
            channel.start(int(1500.0 / FS * 2**40) << 24, 0, 0, 1, 2)
            sample = 3000000
            phase = rng.random()
            bit = 1
            windows = 0
            for level in levels:
                sigma = CN0_AMPLITUDE / math.sqrt(2.0 * 10.0 ** (level / 10.0) * period_ms * 1e-3)
                for index in range(128):
                    sample += period_ms * SAMPLES_PER_MS + rng.choice((-1, 0, 1))
                    turning = index < 64
                    phase = phase + 7.0 * period_ms * 1e-3 if turning else 0.03
                    if period_ms > 1 or index % 20 == 0:
                        bit = rng.choice((-1, 1))
                    signal = bit * CN0_AMPLITUDE * complex(math.cos(2 * math.pi * phase), math.sin(2 * math.pi * phase))
                    prompt = signal + complex(rng.gauss(0.0, sigma), rng.gauss(0.0, sigma))
                    # Early, prompt, late, very early, very late
                    taps = []
                    for gain in (0.5, 1.0, 0.5, 0.5, 0.5):
                        value = prompt if gain == 1.0 else gain * signal + complex(rng.gauss(0.0, sigma),
                                                                                  rng.gauss(0.0, sigma))
                        taps += [int(round(value.real)), int(round(value.imag))]
                    inner = tuple(taps[0:6])
                    outer = tuple(taps[6:10])
                    result = channel.dump(sample, inner, outer)
                    window_end = channel.cn0_count == 0
                    windows += window_end
                    dumps.write(" ".join([str(set_index), hex_word(sample, 48)] + [hex_word(t, 28) for t in taps] + [
                        str(level if window_end else 0), str(cn0_bound(level, period_ms)), str(int(turning))]) + "\n")
                    expect.write(" ".join([
                        hex_word(result["mask"], 12),
                        hex_word(result["carr_freq"], 64),
                        hex_word(result["carr_rate"], 32),
                        hex_word(result["carr_jerk"], 32),
                        hex_word(result["code_freq"], 64),
                        hex_word(result["code_rate"], 32),
                        hex_word(result["code_jerk"], 32),
                        hex_word(result["code_step"], 44),
                        hex_word(result["status"], 16),
                    ]) + "\n")
            print("gen_vectors: C/N0 run on set {}, {} ms dumps, levels {} dB-Hz, {} windows, {}".format(
                set_index, period_ms, levels, windows, "high-dynamic" if high_dynamic else "terrestrial"))


def main():
    out_dir = sys.argv[1] if len(sys.argv) > 1 else "."
    print("gen_vectors: coefficient sets for fs = 16.368 Msps, T = 1 ms")
    base = model.loop_coefficients(FS, 1e-3)
    sets = [base, base[:], base[:], base[:]]
    sets[1][7] = (7 << 12) | (3 << 8) | (2 << 4) | 2
    sets[2] = model.loop_coefficients(FS, 1e-3, spacing=0.25, boc=True)
    sets[1][6] = (24 << 24) | (20 << 16) | 12000
    # Set 3 tracks 4 ms BOC(1,1) periods, and set 0 hands BOC slots over to it
    sets[3] = model.loop_coefficients(FS, 4e-3, spacing=0.25, boc=True, period_ms=4)
    sets[0][5] |= 3 << 30
    coefs = [word for regs in sets for word in regs]

    # Open-loop run on set 1: a started track channel fed scripted dumps
    start_freq = round(1234.5 / FS * 2**64)
    start_rate = round(20.0 / FS**2 * 2**64)
    start_jerk = 0x1234
    start_sample = 100000
    with open(os.path.join(out_dir, "loop_config.txt"), "w") as handle:
        for word in coefs:
            handle.write(hex_word(word, 32) + "\n")
        handle.write(hex_word(NOM_CODE, 64) + "\n")
        for value, bits in ((start_freq, 64), (start_rate, 32), (start_jerk, 32), (start_sample, 48)):
            handle.write(hex_word(value, bits) + "\n")

    for high_dynamic, suffix in ((True, ""), (False, "_terr")):
        write_open_loop(out_dir, sets[1], start_freq, start_rate, start_jerk, start_sample, high_dynamic, suffix)

    # Handover extrapolation case
    fine_freq = round(2000.0 / FS * 2**64)
    ho_freq = round(2137.25 / FS * 2**64)
    ho_rate = round(-310.0 / FS**2 * 2**64)
    ho_phase = 0x40000000
    ho_code = -0x1234
    ref = 5000000
    dump_sample = ref + 300 * SAMPLES_PER_MS + 7
    span = SAMPLES_PER_MS
    freq, phase_step, code_step = model.handover(dump_sample + span, ref, ho_freq, ho_rate, ho_phase, ho_code,
                                                 fine_freq)
    commit_freq = round(2140.0 / FS * 2**64)
    code_freq_commit = model.wrap(NOM_CODE + model.mul(commit_freq >> 24, model.K1540, 16), 64)
    code_rate_ho = model.wrap(model.mul(ho_rate, model.K1540, 40), 32)
    with open(os.path.join(out_dir, "loop_handover.txt"), "w") as handle:
        for value, bits in (
            (fine_freq, 64),
            (ho_freq, 64),
            (ho_rate, 32),
            (ho_phase, 32),
            (ho_code, 32),
            (ref, 48),
            (dump_sample, 48),
            (span, 48),
            (commit_freq, 64),
            (freq, 64),
            (phase_step, 32),
            (code_step, 44),
            (code_freq_commit, 64),
            (code_rate_ho, 32),
        ):
            handle.write(hex_word(value, bits) + "\n")
    print("gen_vectors: handover case written")
    write_start_code(out_dir)
    write_switch(out_dir, fine_freq, ho_freq, ho_rate, ho_phase, ho_code)
    for high_dynamic, suffix in ((True, ""), (False, "_terr")):
        write_boc_handover(out_dir, sets, high_dynamic, suffix)
        write_cn0(out_dir, sets, high_dynamic, suffix)
    print("gen_vectors: done")


if __name__ == "__main__":
    main()
