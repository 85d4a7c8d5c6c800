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


def main():
    out_dir = sys.argv[1] if len(sys.argv) > 1 else "."
    print("gen_vectors: coefficient sets for fs = 16.368 Msps, T = 1 ms")
    base = model.loop_coefficients(FS, 1e-3)
    sets = [base, base[:], base[:], base[:]]
    sets[1][7] = (7 << 12) | (3 << 8) | (2 << 4) | 2
    sets[2] = model.loop_coefficients(FS, 1e-3, spacing=0.25, boc=True)
    sets[1][6] = (24 << 24) | (20 << 16) | 12000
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
    write_switch(out_dir, fine_freq, ho_freq, ho_rate, ho_phase, ho_code)
    print("gen_vectors: done")


if __name__ == "__main__":
    main()
