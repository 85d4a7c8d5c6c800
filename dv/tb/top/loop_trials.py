#!/usr/bin/env python3
"""Loop-model trials of a top-level tracking case"""

import argparse
import os
import sys
import tempfile

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import gen_boc  # noqa: E402
import gen_e2e  # noqa: E402
import gen_track  # noqa: E402
from itz_model import fe, siggen, track  # noqa: E402
import trk_model  # noqa: E402


def percentile_text(values):
    values = np.asarray(values, dtype=float)
    return (f"median {np.median(values):.2f}, 90 % {np.percentile(values, 90):.2f}, "
            f"99 % {np.percentile(values, 99):.2f}, largest {values.max():.2f}, "
            f"rms {np.sqrt(np.mean(values ** 2)):.2f}")


def start_error(handover, signal, switch, rate):
    """Frequency error of the handover at a switch sample, in Hz."""
    t_switch = switch / rate
    return handover["doppler"] + handover["rate"] * (t_switch - handover["centre"]) - signal.doppler_at(t_switch)


def doppler_bound(kind, cn0):
    """Doppler bound of the measurement accuracy table for the case's loop set."""
    if kind == "ca":
        return gen_e2e.accuracy_bounds(cn0, 0.0)[1]
    loops = gen_boc.LOOPS[kind]
    return track.bounds(cn0, loops["pll_bw"], loops["fll_bw"], loops["dll_bw"], 4e-3, loops["spacing"])["doppler_hz"]


def read_epochs(out_dir):
    expect = dict(line.split() for line in open(os.path.join(out_dir, "e2e_expect.txt")) if line.strip())
    return [int(expect[f"tick{index}"]) for index in range(int(expect.get("ticks", 1)))]


def trials(coefficients, rate, kind, cn0, handover, signal, high_dynamic, epoch_dumps, options):
    """Run the loop model of the generator over many seeds from the case's handover and print the lock time,
    the errors and the C/N0 field at each epoch."""
    period_ms = 4.0 if kind == "boc" else 1.0
    extra = int(options.extra_ms / period_ms)
    bound = doppler_bound(kind, cn0)
    for switch in handover["switch"]:
        freq_error = start_error(handover, signal, switch, rate)
        lag = handover["lag"][switch]
        dumps = epoch_dumps[switch]
        print(f"loop_trials: switch {lag:g} periods after the collection, start error {freq_error:+.2f} Hz, "
              f"start rate {handover['rate']:+.1f} Hz/s against {signal.rate_hz_s:+.1f}, code error "
              f"{handover['code_error']:.3f} chip, epochs at dumps {dumps}")
        first_lock, held_from, unlocked_at = [], [], [0] * len(dumps)
        doppler = [[] for _ in dumps]
        cn0_field = [[] for _ in dumps]
        code = [[] for _ in dumps]
        for seed in range(1, options.seeds + 1):
            sign = 1.0 if seed % 2 else -1.0
            history = gen_boc.predict_tracking(coefficients, rate, kind, cn0, freq_error, signal.rate_hz_s,
                                               handover["rate"], sign * handover["code_error"],
                                               max(dumps) + 1 + extra, seed, high_dynamic)
            locked = [dump for dump, entry in enumerate(history) if entry[1]]
            unlocked = [dump for dump, entry in enumerate(history) if not entry[1]]
            first_lock.append((lag + (locked[0] + 1 if locked else len(history))) * period_ms)
            held_from.append((lag + (unlocked[-1] + 1 if unlocked else 0)) * period_ms)
            for index, dump in enumerate(dumps):
                doppler[index].append(abs(history[dump][0]))
                code[index].append(abs(history[dump][2]))
                cn0_field[index].append(history[dump][3])
                unlocked_at[index] += 0 if history[dump][1] else 1
        print(f"loop_trials: first PLL lock (ms after the collection): {percentile_text(first_lock)}")
        print(f"loop_trials: PLL lock held to the end of the run ({(lag + len(history)) * period_ms:g} ms) from (ms): "
              f"{percentile_text(held_from)}")
        for index, dump in enumerate(dumps):
            over = sum(1 for value in doppler[index] if value > bound)
            print(f"loop_trials: epoch {index}: without PLL lock in {unlocked_at[index]} of {options.seeds} seeds, "
                  f"Doppler error above {bound:.3f} Hz in {over}")
            print(f"loop_trials: epoch {index} Doppler error (Hz): {percentile_text(doppler[index])}")
            print(f"loop_trials: epoch {index} code error (chip): {percentile_text(code[index])}")
            print(f"loop_trials: epoch {index} C/N0 field (dB-Hz): lowest {min(cn0_field[index])}, median "
                  f"{np.median(cn0_field[index]):.0f}, highest {max(cn0_field[index])}")
            if options.doppler is not None and index < len(options.doppler):
                beyond = sum(1 for value in doppler[index] if value >= options.doppler[index])
                print(f"loop_trials: epoch {index}: {beyond} of {options.seeds} seeds reach the run's "
                      f"{options.doppler[index]:.3f} Hz")
    return 0, 0.0, 0.0


def load_samples(out_dir, if_word):
    """Front-end output of the case's sample file, packed as the tracking model reads it."""
    with open(os.path.join(out_dir, "samples.hex"), "rb") as handle:
        lines = np.frombuffer(handle.read(), dtype=np.uint8).reshape(-1, 4)

    # Read the one-digit hex pair of each line
    digits = np.where(lines[:, (0, 2)] >= ord("a"), lines[:, (0, 2)] - ord("a") + 10, lines[:, (0, 2)] - ord("0"))
    fe_i = digits[:, 0].astype(np.int64)
    fe_q = digits[:, 1].astype(np.int64)
    out = fe.front_end(fe_i, fe_q, 2, gen_boc.gen_top_acq.FE_SHIFT, if_word)
    return ((out[:, 0] & 15) << 4 | (out[:, 1] & 15)).astype(np.int64)


def replay(samples, coefficients, rate, kind, signal, switch, errors, epochs, high_dynamic):
    """Closed loop of the bit-accurate tracking and loop models on the case's own samples, started at the
    switch from the truth with the given start errors. Returns the Doppler error (Hz), the code error (chip)
    and the loop status at each epoch, and the sample of the first PLL lock."""
    boc = kind == "boc"
    length = len(signal.code)

    # Start at the code-period boundary nearest to the modelled switch
    period = int(round(signal.chips_at(np.array([switch / rate]))[0] / length))
    switch = int(np.ceil(signal.time_of_chip(period * length) * rate))
    channel = track.Channel(0, signal, 0, rate, switch, errors)
    spacing = 0x4010 if boc else gen_track.SPACING
    loop = gen_track.loop_model.Channel(coefficients, track.nominal_code_freq(rate), high_dynamic)
    freq = track.freq_word(channel.start_doppler, rate)
    rate_word = track.rate_word(channel.start_rate, rate)
    code_freq, code_rate, _ = loop.start(freq, rate_word, 0, 1, gen_track.MODE_TRACK)
    sec_len = len(signal.secondary) if signal.secondary is not None else 0
    state = trk_model.State(slot=0, int_len=1, spacing=spacing, carr_phase=channel.start_phase, carr_freq=freq,
                            carr_rate=rate_word, code_chip=(channel.start_code >> 32) % length,
                            code_frac=channel.start_code & track.M32, code_freq=code_freq, code_rate=code_rate,
                            mode=gen_track.MODE_TRACK, sec=period % sec_len if sec_len else 0)
    if boc:
        slot = trk_model.Slot(signal.code, 1, sec_len, gen_track.secondary_mask(signal))
    else:
        slot = trk_model.Slot(signal.code, 0, 0, 0)
    piece = int(2.5e-3 * rate * length / 1023)
    end = min(len(samples) - 1, max(epochs) + piece)
    sample = switch
    pending = None
    latched = {}
    status = []
    prompts = []
    while sample < end:
        segment = trk_model.Segment(state, slot, sample, min(piece, end - sample), samples, high_dynamic)
        boundaries = [int(k) for k in segment.boundaries if k > 0]
        stop = boundaries[0] if boundaries else segment.count
        for epoch in epochs:
            if sample <= epoch < sample + stop and epoch not in latched:
                at = segment.state_at(epoch - sample)
                latched[epoch] = ((at.chip << 32) | (at.cphase >> 32), at.freq)
        if not boundaries:
            break
        taps = segment.acc(0, stop)
        at_boundary = segment.state_at(stop)
        if pending is not None:
            at_boundary = trk_model.apply_update(at_boundary, pending, {0: slot}, high_dynamic)
        pending = loop.dump(sample + stop, tuple(taps[2:8]), tuple(taps[0:2]) + tuple(taps[8:10]))
        status.append((sample + stop, pending["status"]))
        prompts.append((sample + stop // 2, taps[4]))
        sample += stop
        state = at_boundary
    results = []
    for epoch in epochs:
        code, freq = latched[epoch]
        t = epoch / rate
        truth_code = track.code_units(float(signal.chips_at(np.array([t]))[0]), length)
        span = length * track.CODE_UNITS
        code_error = (code - truth_code + span // 2) % span - span // 2
        doppler_error = (track.signed(freq, 64) - track.signed(track.freq_word(signal.doppler_at(t), rate), 64)) \
            * rate / 2.0 ** 64
        held = [word for at, word in status if at < epoch - epoch % gen_track.BLOCK]
        results.append((doppler_error, code_error / track.CODE_UNITS, held[-1] if held else 0))
    locked = [at for at, word in status if (word >> 3) & 1]
    return results, (locked[0] if locked else None), symbol_signs(signal, rate, prompts)


def symbol_signs(signal, rate, prompts):
    """Sign of each data symbol after the switch against the generated bit: prompt I summed over the bit with
    the bit removed, + for agreement. A change of sign between symbols is a half-cycle slip of the carrier."""
    if signal.bits is None or signal.boc:
        return ""
    sums = {}
    for middle, prompt_i in prompts:
        period = int(np.floor(signal.chips_at(np.array([middle / rate]))[0] / len(signal.code)))
        bit = (period + signal.bit_offset_periods) // signal.bit_periods
        sums[bit] = sums.get(bit, 0) + prompt_i * (1 - 2 * signal.bit_at_period(period))
    return "".join("+" if sums[bit] > 0 else "-" for bit in sorted(sums)[:8])


def fresh_case(out_dir, captured, suffix, options):
    """Closed-loop replays of the bit-accurate models on new noise, from the first switch of the handover."""
    rate, kind, signal, handover = captured["rate"], captured["kind"], captured["signal"], captured["handover"]
    if_word = round(gen_boc.gen_top_acq.IF_HZ / rate * 2 ** 32) & 0xFFFFFFFF
    epochs = read_epochs(out_dir)
    switch = handover["switch"][0]
    freq_error = start_error(handover, signal, switch, rate)
    first = int(switch) - int(0.01 * rate)
    end = max(epochs) + int(0.02 * rate)
    samples = np.zeros(end, dtype=np.int64)
    errors_at = [[] for _ in epochs]
    unlocked = [0] * len(epochs)
    print(f"loop_trials: {options.fresh} replays on new noise from the switch "
          f"{(switch - handover['collect_end']) / rate * 1e3:.1f} ms after the collection, start phase errors spread "
          f"over a cycle")
    for trial in range(options.fresh):
        fe_i, fe_q, _ = siggen.generate([signal], rate, end - first, bits=4, if_hz=gen_boc.gen_top_acq.IF_HZ,
                                                seed=10_000 + trial, start=first)
        out = fe.front_end(fe_i, fe_q, 2, gen_boc.gen_top_acq.FE_SHIFT, if_word, first)
        samples[first:] = ((out[:, 0] & 15) << 4 | (out[:, 1] & 15)).astype(np.int64)
        sign = 1.0 if trial % 2 == 0 else -1.0
        errors = dict(doppler_hz=freq_error, rate_hz_s=handover["rate"] - signal.rate_hz_s,
                      code_chips=sign * handover["code_error"], carrier_cycles=(0.618034 * (trial // 2)) % 1.0)
        results, _, _ = replay(samples, captured["coefficients"], rate, kind, signal, switch, errors, epochs,
                            suffix == "hd")
        for index, (doppler, _, word) in enumerate(results):
            errors_at[index].append(abs(doppler))
            unlocked[index] += 0 if (word >> 3) & 1 else 1
    bound = doppler_bound(kind, signal.cn0_dbhz)
    for index, values in enumerate(errors_at):
        over = sum(1 for value in values if value > bound)
        print(f"loop_trials: new noise, epoch {index}: without PLL lock in {unlocked[index]} of {options.fresh}, "
              f"Doppler error above {bound:.3f} Hz in {over}, {percentile_text(values)}")


def replay_case(out_dir, captured, suffix, options):
    """Closed-loop replays from each switch of the handover, both code error signs and several start phases."""
    rate, kind, signal, handover = captured["rate"], captured["kind"], captured["signal"], captured["handover"]
    if_word = round(gen_boc.gen_top_acq.IF_HZ / rate * 2 ** 32) & 0xFFFFFFFF
    samples = load_samples(out_dir, if_word)
    epochs = read_epochs(out_dir)
    print(f"loop_trials: replay on the case's samples, epochs at {epochs}")
    for switch in handover["switch"]:
        freq_error = start_error(handover, signal, switch, rate)
        for trial in range(options.replay):
            sign = 1.0 if trial % 2 == 0 else -1.0
            phase = options.phase_span * (trial // 2) / max(1, options.replay // 2)
            errors = dict(doppler_hz=freq_error, rate_hz_s=handover["rate"] - signal.rate_hz_s,
                          code_chips=sign * handover["code_error"], carrier_cycles=phase)
            results, locked, signs = replay(samples, captured["coefficients"], rate, kind, signal, switch, errors, epochs,
                                     suffix == "hd")
            lock_ms = (locked - handover["collect_end"]) / rate * 1e3 if locked is not None else float("nan")
            text = ", ".join(f"epoch {index} Doppler error {doppler:+.3f} Hz, code error {code:+.4f} chip, PLL "
                             f"lock {(word >> 3) & 1}, C/N0 {(word >> 8) & 0xFF} dB-Hz"
                             for index, (doppler, code, word) in enumerate(results))
            print(f"loop_trials: replay switch {(switch - handover['collect_end']) / rate * 1e3:.1f} ms, code error "
                  f"{sign * handover['code_error']:+.3f} chip, start phase {phase:.2f} cycle: first PLL lock "
                  f"{lock_ms:.1f} ms after the collection, {text}{', symbol signs ' + signs if signs else ''}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case")
    parser.add_argument("--terrestrial", action="store_true")
    parser.add_argument("--seeds", type=int, default=200)
    parser.add_argument("--extra-ms", type=float, default=0.0)
    parser.add_argument("--epochs-ms", type=float, nargs="+", help="epochs after the collection instead of the case's")
    parser.add_argument("--doppler", type=float, nargs="*", help="Doppler errors of a run at its epochs (Hz)")
    parser.add_argument("--out", default=None)
    parser.add_argument("--phase-span", type=float, default=1.0, help="start phase errors of the replays (cycle)")
    parser.add_argument("--fresh", type=int, default=0,
                        help="closed-loop replays on fresh noise of the case's signal from the first switch")
    parser.add_argument("--replay", type=int, default=0,
                        help="closed-loop replays on the case's own samples, with start phase errors spread over "
                             "a cycle")
    options = parser.parse_args()
    suffix = "terr" if options.terrestrial else "hd"
    out_dir = options.out or tempfile.mkdtemp(prefix="loop_trials_", dir=os.environ.get("TMPDIR", "/tmp"))
    os.makedirs(out_dir, exist_ok=True)

    # Replace the generator's prediction with the trials, for the build of the case only
    def predict_case(coefficients, rate, kind, cn0, handover, signal, high_dynamic, epoch_dumps):
        if high_dynamic != (suffix == "hd"):
            return 0, 0.0, 0.0
        return trials(coefficients, rate, kind, cn0, handover, signal, high_dynamic, epoch_dumps, options)

    captured = {}

    def capture(coefficients, rate, kind, cn0, handover, signal, high_dynamic, epoch_dumps):
        if high_dynamic == (suffix == "hd"):
            captured.update(coefficients=coefficients, rate=rate, kind=kind, handover=dict(handover), signal=signal)
        return predict_case(coefficients, rate, kind, cn0, handover, signal, high_dynamic, epoch_dumps)

    gen_boc.predict_case = capture

    # Move the epochs of the case when asked
    if options.epochs_ms and options.case in gen_boc.CASES:
        gen_boc.CASES[options.case][f"{suffix}_epochs_ms"] = tuple(options.epochs_ms)
    elif options.epochs_ms:
        gen_e2e.SCENARIOS[options.case]["ticks_ms"] = tuple(options.epochs_ms)
    print(f"loop_trials: {options.case}, {suffix} build, {options.seeds} seeds, vectors in {out_dir}")
    if options.case in gen_boc.CASES:
        gen_boc.build(out_dir, options.case, gen_boc.CASES[options.case], suffix)
    else:
        gen_e2e.build(out_dir, options.case, gen_e2e.SCENARIOS[options.case])
    if options.replay and captured:
        replay_case(out_dir, captured, suffix, options)
    if options.fresh and captured:
        fresh_case(out_dir, captured, suffix, options)
    return 0


if __name__ == "__main__":
    sys.exit(main())
