#!/usr/bin/env python3
"""Vectors of the top-level end-to-end acquisition tests"""

import math
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "loop"))

import gen_top_acq  # noqa: E402
import loop_model  # noqa: E402
from itz_model import cacq, facq, fe, lane, rsmp, siggen, stats, track  # noqa: E402

RATE = 8.184e6
OUTPUT_RATE = 2.048e6
SLOT = 3
PFA = 1e-3
PERIOD = RATE / 1e3

# Loop set 0 of the tracking cases. A record of T = 20 ms cannot resolve the rate, so the handover may be
# off by up to 500 Hz/s (1,000 Hz/s when noise picks the far end bin at NB0 = 1), and the frequency
# extrapolated from the window centre to the switch by 25 to 50 Hz. From the handover of e2e_ca_short the loop
# model holds lock from 93 ms at the latest over 200 seeds with a 30 Hz PLL and a 20 Hz FLL, and from 26 ms
# with an 80 Hz PLL and a 30 Hz FLL. A 50 Hz FLL with the 80 Hz PLL loses some seeds altogether. The wider
# PLL raises the Doppler bound of the epochs from 19.8 to 49.6 Hz.
LOOP = {"pll_bw": 80.0, "fll_bw": 30.0, "dll_bw": 4.0}
TICKS_MS = (100, 112, 124)
# Start error of the code phase at the switch: half a resampled sample at 2.048 Msps
CODE_START_ERROR = 0.25

# Fine acquisition of the tests: T = 20 ms and N_B = 20 give one block per edge hypothesis, so sign
# selection does not raise the noise-only statistic and the chi-square thresholds hold as they are.
FINE = {"t": 20, "nb": 20, "nb0": 1, "log2_nf": 6}
FINE_TIMING = {"t": 20, "nb": 1, "nb0": 64, "log2_nf": 10}

SCENARIOS = {
    # seed, C/N0, coarse threshold, blocks, log2 N, hypotheses, track periods after the handover
    "e2e_ca": dict(seed=11, cn0=45.0, threshold=6 * 256, blocks=4, log2n=11, track=130, noise_signals=1),
    "e2e_noise": dict(seed=12, cn0=45.0, threshold=None, blocks=4, log2n=11, track=0, noise_signals=0),
    # The CI twin of e2e_ca (which runs in make test-long): the same signal, search, record and handover, with
    # one early epoch and the release after the fourth symbol, so it tracks for about two thirds of the periods
    "e2e_ca_short": dict(seed=11, cn0=45.0, threshold=6 * 256, blocks=4, log2n=11, track=None, noise_signals=1,
                         ticks_ms=(40,)),
    # e2e_ca_short over five hypotheses at the lowered threshold of e2e_noise, so noise candidates fail beside
    # the signal. Its record takes the +500 Hz/s bin for a true 105.7 Hz/s.
    "e2e_ca_noise": dict(seed=11, cn0=45.0, threshold=None, blocks=4, log2n=11, track=None, noise_signals=1,
                         ticks_ms=(100,), dop_count=5),
    # e2e_ca_noise with the data bit edges moved one period after the switch. Its fine record takes the far rate
    # bin (-500 Hz/s).
    "e2e_ca_edge": dict(seed=11, cn0=45.0, threshold=None, blocks=4, log2n=11, track=None, noise_signals=1,
                        ticks_ms=(100,), dop_count=5, edge_after_switch=1),
    "e2e_ho_edge": dict(seed=13, cn0=45.0, threshold=6 * 256, blocks=4, log2n=11, track=0, noise_signals=0,
                        fine={"t": 20, "nb": 1, "nb0": 1, "log2_nf": 6}, constant_data=True),
}


def accuracy_bounds(cn0, elapsed, t=1e-3, spacing=1.0):
    """Code and Doppler bounds of the measurement accuracy table for loop set 0."""
    c = 10.0 ** ((cn0 - 2.0) / 10.0)
    s_f = track.doppler_sigma_hz(cn0, LOOP["pll_bw"], LOOP["fll_bw"], t)
    s_k = math.sqrt(LOOP["dll_bw"] * spacing / (2 * c) * (1 + 2 / ((2 - spacing) * t * c)))
    code = 5 * s_k + 1 / 128 + CODE_START_ERROR * math.exp(-4 * LOOP["dll_bw"] * elapsed)
    return code, 5 * s_f + 0.05


def write_lines(path, lines):
    with open(path, "w") as handle:
        for line in lines:
            handle.write(line + "\n")


def fine_registers(fine, high_dynamic, zero_thresholds=False):
    """FA_CFG and the chi-square thresholds for a false-alarm probability of 10^-3."""
    bins = fine["nb0"] + 1 if high_dynamic else 1
    rate_cells = 3 * bins * fine["nb"]
    residual_cells = 6 * (1 << fine["log2_nf"])
    rate_thr = stats.register_threshold(stats.fine_threshold(PFA, rate_cells))
    res_thr = stats.register_threshold(stats.fine_threshold(PFA, residual_cells))
    if zero_thresholds:
        rate_thr = res_thr = 0
    return {"fa_cfg": facq.fa_cfg_word(fine["t"], fine["nb"], fine["nb0"], fine["log2_nf"]),
            "rate_thr": rate_thr, "res_thr": res_thr}


def signal_truth(signal, sample):
    """Code phase in chips, Doppler in Hz and code period index at an input sample."""
    t = sample / RATE
    chips = float(signal.chips_at(np.array([t]))[0])
    return chips, signal.doppler_hz + signal.rate_hz_s * t


def bit_edge_truth(signal, reference, nb):
    """Dump index of the first bit edge at or after R(0)."""
    chips, _ = signal_truth(signal, reference)
    period = int(round(chips / siggen.CA_LEN))
    return (-(period + signal.bit_offset_periods)) % nb, period


# Margin of the short case's release after its last complete symbol, in ms
RELEASE_MARGIN_MS = 3.0

# Symbols that a short case completes before its release. The navigation check compares only symbols that
# start after PLL lock, and the model's lock within the second symbol leaves the last two.
RELEASE_SYMBOLS = 4

# Noise seeds of the loop model per switch, and the symbols after its lock that the navigation check needs
LOCK_SEEDS = 200
LOCKED_SYMBOLS = 2


def short_track_periods(settings, signal, fine_start, depth):
    """Periods after the collection to the release of a case with early epochs: after its last epoch, and after
    the last of RELEASE_SYMBOLS symbols that the channel completes from the first bit edge after the switch, with
    a margin."""
    collect_end = fine_start + (depth + 1) * PERIOD
    chips, _ = signal_truth(signal, collect_end + 3 * PERIOD)
    period = int(math.floor(chips / siggen.CA_LEN))
    to_edge = (-(period + signal.bit_offset_periods)) % siggen.BIT_PERIODS
    symbols_end = 3 + to_edge + RELEASE_SYMBOLS * siggen.BIT_PERIODS + RELEASE_MARGIN_MS
    return int(math.ceil(max(max(settings["ticks_ms"]) + 2, symbols_end))) + 2


def lock_trials(coefficients, handover, signal, high_dynamic, epoch_dumps):
    """Loop model of gen_boc from a handover over LOCK_SEEDS noise seeds per switch: the latest time from which
    PLL lock is held (code periods after the collection), and per run the largest Doppler and code errors at the
    epochs."""
    import gen_boc  # noqa: E402, the BOC generator imports this one
    latest = 0
    doppler = []
    code = []
    for switch in handover["switch"]:
        t_switch = switch / RATE
        freq_error = handover["doppler"] + handover["rate"] * (t_switch - handover["centre"]) - signal.doppler_at(
            t_switch)
        for seed in range(1, LOCK_SEEDS + 1):
            sign = 1.0 if seed % 2 else -1.0
            history = gen_boc.predict_tracking(coefficients, RATE, "ca", signal.cn0_dbhz, freq_error, signal.rate_hz_s,
                                               handover["rate"], sign * handover["code_error"],
                                               max(epoch_dumps[switch]) + 1, seed, high_dynamic)
            unlocked = [dump for dump, entry in enumerate(history) if not entry[1]]
            latest = max(latest, handover["lag"][switch] + (unlocked[-1] + 1 if unlocked else 0))
            doppler.append(max(abs(history[dump][0]) for dump in epoch_dumps[switch]))
            code.append(max(abs(history[dump][2]) for dump in epoch_dumps[switch]))
    return latest, np.array(doppler), np.array(code)


def symbol_starts(signal, first, last):
    """Input samples at which the data symbols between two samples begin."""
    period = int(math.ceil(float(signal.chips_at(np.array([first / RATE]))[0]) / siggen.CA_LEN))
    period += (-(period + signal.bit_offset_periods)) % siggen.BIT_PERIODS
    starts = []
    while True:
        sample = signal.time_of_chip(period * siggen.CA_LEN) * RATE
        if sample >= last:
            return starts
        starts.append(sample)
        period += siggen.BIT_PERIODS


def predict_lock(name, signal, handovers, ticks, release, code_bound, doppler_bound):
    """Loop model from each build's handover. The Doppler and code errors at the epochs must lie inside the
    bounds over the seeds of gen_boc, PLL lock must be held over LOCK_SEEDS seeds from LOCK_MARGIN_MS before the
    first epoch, and LOCKED_SYMBOLS symbols must start that long after the lock and end before the release."""
    import gen_boc  # noqa: E402
    coefficients = loop_model.loop_coefficients(RATE, 1e-3, **LOOP)
    status = 0
    for suffix, handover in handovers.items():
        end = handover["collect_end"]
        handover["switch"] = [end + wait * PERIOD for wait in gen_boc.SWITCH_DUMPS]
        handover["lag"] = {switch: (switch - end) / PERIOD for switch in handover["switch"]}
        epoch_dumps = {switch: [gen_boc.tracking_dumps(tick, end, handover["lag"][switch], PERIOD) for tick in ticks]
                       for switch in handover["switch"]}
        _, doppler_worst, code_worst = gen_boc.predict_case(coefficients, RATE, "ca", signal.cn0_dbhz, handover,
                                                            signal, suffix == "hd", epoch_dumps)
        latest, doppler, code = lock_trials(coefficients, handover, signal, suffix == "hd", epoch_dumps)
        first_ms = (ticks[0] - end) / RATE * 1e3
        print(f"gen_e2e: {name} {suffix} loop model over {gen_boc.PREDICT_SEEDS} seeds per switch: Doppler error up "
              f"to {doppler_worst:.2f} Hz (bound {doppler_bound:.2f}), code error up to {code_worst:.4f} chip (bound "
              f"{code_bound:.4f})")
        print(f"gen_e2e: {name} {suffix} loop model over {LOCK_SEEDS} seeds per switch: PLL lock held from "
              f"{latest:g} ms after the collection at the latest, first epoch at {first_ms:.1f} ms, Doppler error "
              f"up to {doppler.max():.2f} Hz ({np.sum(doppler > doppler_bound)} of {len(doppler)} runs beyond the "
              f"bound), code error up to {code.max():.4f} chip ({np.sum(code > code_bound)} beyond)")
        # Hold the errors of every seed inside the bounds, so that the run does not pass by chance
        if max(doppler_worst, doppler.max()) > doppler_bound or max(code_worst, code.max()) > code_bound:
            print(f"gen_e2e: the epochs of {name} are too early for the {suffix} build, move them")
            status = 1

        # The run checks PLL lock at the epoch, so the model must hold lock from before it in every seed
        if latest + gen_boc.LOCK_MARGIN_MS > first_ms:
            print(f"gen_e2e: the first epoch of {name} comes less than {gen_boc.LOCK_MARGIN_MS:g} ms after the "
                  f"model's lock in the {suffix} build, move it")
            status = 1

        # Count the symbols that start after the lock with the same margin and end before the release
        locked_from = end + (latest + gen_boc.LOCK_MARGIN_MS) * PERIOD
        starts = symbol_starts(signal, end, release)
        symbol = siggen.BIT_PERIODS * PERIOD
        locked = [start for start in starts if start >= locked_from and start + symbol <= release]
        print(f"gen_e2e: {name} {suffix} symbols start at "
              f"{', '.join(f'{(start - end) / PERIOD:.1f}' for start in starts)} ms after the collection, "
              f"release at {(release - end) / PERIOD:.1f} ms, {len(locked)} whole symbols after the model's lock")
        if len(locked) < LOCKED_SYMBOLS:
            print(f"gen_e2e: {name} releases its channel before {LOCKED_SYMBOLS} symbols that start "
                  f"{gen_boc.LOCK_MARGIN_MS:g} ms after the model's lock in the {suffix} build, move the release")
            status = 1
    return status


def build(out_dir, name, settings):
    rng = np.random.default_rng(settings["seed"])
    fine_settings = settings.get("fine", FINE)
    n = 1 << settings["log2n"]
    blocks = settings["blocks"]

    # signal, the searched PRN first
    prns = [int(p) for p in rng.choice(np.arange(1, 33), size=1 + settings["noise_signals"], replace=False)]
    signals = []
    for index, prn in enumerate(prns):
        signals.append(siggen.Signal(siggen.ca_code(prn), doppler_hz=float(rng.uniform(-8e3, 8e3)),
                                     rate_hz_s=float(rng.uniform(100.0, 300.0)) if index == 0 else 0.0,
                                     code_phase_chips=float(rng.uniform(0, siggen.CA_LEN)),
                                     carrier_phase_cycles=float(rng.uniform()), cn0_dbhz=settings["cn0"],
                                     bits=rng.integers(0, 2, size=64), bit_offset_periods=int(rng.integers(0, 20))))
    signal = signals[0]

    # sample span: snapshot, search, fine collection, tracking
    dop_count = settings.get("dop_count", 41)
    snapshot_inputs = int(blocks * n * RATE / OUTPUT_RATE)
    search_samples = 50_000 if blocks <= 4 else 125_000
    margin = 20_000
    if dop_count < 41:
        search_samples, margin = 12_000, 8_000
    fine_start = snapshot_inputs + search_samples + margin
    depth = fine_settings["t"] + 2 * fine_settings["nb"] - 1
    count = None
    if settings["track"] is None:
        settings = dict(settings, track=0)
    else:
        count = int(fine_start + (depth + 5 + settings["track"]) * PERIOD)

    # Move the data bit edges so that the first one follows the switch by the given periods, because the
    # release waits for two symbols from that edge
    if "edge_after_switch" in settings:
        chips, _ = signal_truth(signal, fine_start + (depth + 4) * PERIOD)
        period = int(math.floor(chips / siggen.CA_LEN))
        signal.bit_offset_periods = (-settings["edge_after_switch"] - period) % siggen.BIT_PERIODS

    # Give the fine window changing product signs. With one block per edge hypothesis, data whose
    # products keep one sign hide the bit edge (a listed limit of the fine stage at T = 20 ms).
    first_bit = int((signal_truth(signal, fine_start)[0] / siggen.CA_LEN + signal.bit_offset_periods)
                    // siggen.BIT_PERIODS)
    pattern = (0,) * 5 if settings.get("constant_data") else (0, 0, 1, 1, 0)
    for offset, bit in enumerate(pattern):
        signal.bits[(first_bit + offset) % len(signal.bits)] = bit
    if count is None:
        settings["track"] = short_track_periods(settings, signal, fine_start, depth)
        count = int(fine_start + (depth + 5 + settings["track"]) * PERIOD)
        print(f"gen_e2e: {name} tracks {settings['track']} periods after the collection")

    fe_i, fe_q, truth = siggen.generate(signals, RATE, count, bits=4, if_hz=gen_top_acq.IF_HZ, seed=settings["seed"])
    print(f"gen_e2e: {name}, {count} input samples, PRN {prns[0]} at {signal.doppler_hz:.1f} Hz, "
          f"{signal.rate_hz_s:.1f} Hz/s, {settings['cn0']} dB-Hz, fine start {fine_start}")

    # front end and snapshot
    if_word = round(gen_top_acq.IF_HZ / RATE * 2 ** 32) & 0xFFFFFFFF
    rs_rate = round(OUTPUT_RATE / RATE * 2 ** 32)
    rs_shift = 6 + int(round(np.log2(RATE / OUTPUT_RATE / 4.0) / 2.0))
    samples = fe.front_end(fe_i, fe_q, 2, gen_top_acq.FE_SHIFT, if_word)
    snap = rsmp.capture(samples, rs_shift, 0, rs_rate, 1, blocks * n // fe.WORD_SAMPLES)

    # coarse search, the noise case lowers the threshold until noise candidates appear
    cfg = dict(slot=SLOT, log2n=settings["log2n"], blocks=blocks, sideband=0, sb_rot=0, mask_count=1,
               masks=[(0, n - 1)], threshold=settings["threshold"] or 6 * 256,
               code_inc=round(siggen.CHIP_RATE / OUTPUT_RATE * 2 ** 32), dedup=gen_top_acq.DEDUP,
               fine_start=fine_start, tag_sample=snap["tag_sample"], tag_phase=snap["tag_phase"], search_id=1)
    cfg.update(gen_top_acq.default_grid(n, OUTPUT_RATE, dop_count, signal.doppler_hz))
    print(f"gen_e2e: {cfg['dop_count']} Doppler hypotheses from {cfg['dop_start_hz'] / 256.0:.0f} Hz")
    code = siggen.ca_code(prns[0])
    result = cacq.coarse_search(snap["samples"], code, siggen.CA_LEN, False, cfg)
    if settings["threshold"] is None:
        for threshold in range(6 * 256, 256, -32):
            cfg["threshold"] = threshold
            result = cacq.coarse_search(snap["samples"], code, siggen.CA_LEN, False, cfg)
            if 3 <= len(result["candidates"]) <= 8:
                break
        print(f"gen_e2e: coarse threshold {cfg['threshold'] / 256:.3f} gives {len(result['candidates'])} candidates")
    candidates = result["candidates"]
    if not candidates or len(candidates) > 8:
        print(f"gen_e2e: {len(candidates)} candidates, the scenario needs 1 to 8")
        return 1

    # true code offset of the signal in resampled samples
    chips_at_tag, _ = signal_truth(signal, snap["tag_sample"])
    true_offset = ((-chips_at_tag) % siggen.CA_LEN) * OUTPUT_RATE / siggen.CHIP_RATE

    # fine acquisition of every candidate in both builds
    hz_to_nco = round(2.0 ** 72 / RATE) & facq.MASK64
    nom_code_freq = round(siggen.CHIP_RATE / RATE * 2.0 ** 64) & facq.MASK64
    slot_code = lane.Code(code)
    expect = {"candidates": len(candidates), "fine_start": fine_start, "tag_sample": snap["tag_sample"],
              "tag_phase": snap["tag_phase"], "samples": count, "true_doppler_mhz": 0}
    status = 0
    handovers = {}
    for high_dynamic, suffix in ((True, "hd"), (False, "terr")):
        registers = fine_registers(fine_settings, high_dynamic)
        registers.update(hz_to_nco=hz_to_nco, nom_code_freq=nom_code_freq)
        expect[f"fa_cfg_{suffix}"] = registers["fa_cfg"]
        expect[f"rate_thr_{suffix}"] = registers["rate_thr"]
        expect[f"res_thr_{suffix}"] = registers["res_thr"]
        records = []
        signal_sequence = -1
        for candidate in candidates:
            record, fine, info = lane.process(samples, candidate, slot_code, registers, candidate["sequence"],
                                              high_dynamic)
            records.append(record)
            offset_error = (candidate["code_offset"] - true_offset + n / 2) % n - n / 2
            is_signal = abs(offset_error) <= 2.0 and abs(sext32(candidate["doppler_hz"]) / 256.0
                                                         - signal.doppler_hz) < 1000.0
            print(f"gen_e2e: {suffix} candidate {candidate['sequence']} h={candidate['hypothesis']} "
                  f"n1={candidate['code_offset']} ({'signal' if is_signal else 'noise'}) "
                  f"{'pass' if fine['passed'] else 'fail'}, tap {fine['tap']} edge {fine['b0']} "
                  f"rate {fine['rate'] / 65536.0:+.1f} Hz/s Doppler {fine['doppler_centre'] / 256.0:.2f} Hz "
                  f"statistics {fine['rate_statistic']} {fine['residual_statistic']}, R(0) at {info['reference']}")
            if is_signal and fine["passed"] and signal_sequence < 0:
                signal_sequence = candidate["sequence"]
                truth_edge, period = bit_edge_truth(signal, info["reference"], fine_settings["nb"])
                centre = info["reference"] + (fine["b0"] + fine["window"] / 2.0) * PERIOD
                _, doppler_centre = signal_truth(signal, centre)
                _, doppler_ref = signal_truth(signal, info["reference"])
                rate_bin = 1000.0 / fine_settings["nb0"]
                half_residual = 1000.0 / (1 << fine_settings["log2_nf"]) / 2.0
                doppler_error = fine["doppler_centre"] / 256.0 - doppler_centre
                rate_error = fine["rate"] / 65536.0 - signal.rate_hz_s
                print(f"gen_e2e: {suffix} truth edge {truth_edge}, Doppler at the window centre {doppler_centre:.2f} Hz "
                      f"(error {doppler_error:+.2f}), rate error {rate_error:+.1f} Hz/s")
                # A 20 ms record cannot resolve the rate, so the rate is printed and left out at T = 20
                rate_checked = fine_settings["t"] > 20 and high_dynamic
                if (fine["b0"] != truth_edge or abs(doppler_error) > half_residual
                        or (rate_checked and abs(rate_error) > rate_bin / 2)):
                    print(f"gen_e2e: the model misses the truth in the {suffix} build, choose another seed")
                    status = 1
                expect[f"signal_sequence_{suffix}"] = candidate["sequence"]
                expect[f"truth_edge_{suffix}"] = truth_edge
                expect[f"truth_doppler_centre_mhz_{suffix}"] = int(round(doppler_centre * 1000))
                expect[f"truth_doppler_ref_mhz_{suffix}"] = int(round(doppler_ref * 1000))
                expect[f"reference_{suffix}"] = info["reference"]
                expect[f"window_{suffix}"] = fine["window"]
                expect[f"collect_end_{suffix}"] = info["samples"][-1]
                expect[f"next_dump_{suffix}"] = info["next"][0]
                handover = facq.handover_carrier(fine, hz_to_nco, nom_code_freq)
                expect[f"ho_freq_{suffix}"] = lane.sext(handover["carr_freq"], 64)
                expect[f"ho_rate_{suffix}"] = lane.sext(handover["carr_rate"], 64)
                expect[f"fine_freq_{suffix}"] = lane.sext(info["carr"], 64)
                offset_chips = offset_error * siggen.CHIP_RATE / OUTPUT_RATE
                tap_chips = (fine["tap"] - 1) / 2.0
                handovers[suffix] = {
                    "centre": centre / RATE, "doppler": fine["doppler_centre"] / 256.0, "rate": fine["rate"] / 65536.0,
                    "code_error": min(abs(offset_chips - tap_chips), abs(offset_chips + tap_chips)),
                    "collect_end": info["samples"][-1]}
            if not is_signal and fine["passed"]:
                print(f"gen_e2e: noise candidate {candidate['sequence']} passes in the {suffix} build")
                if settings["threshold"] is None:
                    status = 1
        if signal_sequence < 0:
            print(f"gen_e2e: no signal candidate passes in the {suffix} build")
            status = 1
        write_lines(os.path.join(out_dir, f"e2e_records_{suffix}.hex"), [f"{r:064x}" for r in records])
    expect["truth_rate_mhz"] = int(round(signal.rate_hz_s * 1000))
    expect["half_residual_mhz"] = int(round(1000.0 / (1 << fine_settings["log2_nf"]) / 2.0 * 1000))
    expect["half_rate_bin_mhz"] = int(round(1000.0 / fine_settings["nb0"] / 2.0 * 1000))

    # tracking: epoch ticks after the PLL has settled, truth of each
    ticks_ms = settings.get("ticks_ms", TICKS_MS)
    if settings["track"]:
        handover = expect["collect_end_hd"]
        ticks = [int(handover + (k + 0.37) * PERIOD) for k in ticks_ms]
        for index, tick in enumerate(ticks):
            chips, doppler = signal_truth(signal, tick)
            expect[f"tick{index}"] = tick
            expect[f"tick{index}_chip_ppm"] = int(round((chips % siggen.CA_LEN) * 1e6))
            expect[f"tick{index}_doppler_mhz"] = int(round(doppler * 1000))
        code_bound, doppler_bound = accuracy_bounds(settings["cn0"], ticks_ms[0] * 1e-3)
        expect["code_bound_ppm"] = int(round(code_bound * 1e6))
        expect["doppler_bound_mhz"] = int(round(doppler_bound * 1000))
        print(f"gen_e2e: epochs {ticks_ms} ms after the collection, bounds {code_bound:.4f} chip and "
              f"{doppler_bound:.2f} Hz")
        expect["release"] = int(handover + (settings["track"] - 2) * PERIOD)
        if "ticks_ms" in settings:
            expect["ticks"] = len(ticks)
        status |= predict_lock(name, signal, handovers, ticks, expect["release"], code_bound, doppler_bound)

        # data bits by input sample, for the symbols
        bit_lines = []
        for sample in range(0, count, int(PERIOD) // 4):
            chips, _ = signal_truth(signal, sample)
            period = int(math.floor(chips / siggen.CA_LEN))
            bit = int(signal.bits[((period + signal.bit_offset_periods) // siggen.BIT_PERIODS) % len(signal.bits)])
            bit_lines.append(f"{sample} {bit}")
        write_lines(os.path.join(out_dir, "bits.txt"), bit_lines)
        expect["bit_step"] = int(PERIOD) // 4

    # loop coefficient set 0 for 1 ms at the input rate
    coefficients = loop_model.loop_coefficients(RATE, 1e-3, **LOOP)

    # register scripts
    setup = [(gen_top_acq.FE_CFG, 2 | gen_top_acq.FE_SHIFT << 4), (gen_top_acq.FE_IF_FREQ, if_word),
             (gen_top_acq.RS_CFG, rs_shift), (gen_top_acq.RS_SB_FREQ, 0), (gen_top_acq.RS_RATE, rs_rate),
             (gen_top_acq.HZ_TO_NCO, hz_to_nco & 0xFFFFFFFF), (gen_top_acq.HZ_TO_NCO + 4, hz_to_nco >> 32),
             (gen_top_acq.NOM_CODE_FREQ, nom_code_freq & 0xFFFFFFFF),
             (gen_top_acq.NOM_CODE_FREQ + 4, nom_code_freq >> 32)]
    setup += [(0x100 + 4 * k, value & 0xFFFFFFFF) for k, value in enumerate(coefficients)]
    setup += gen_top_acq.code_writes(code, False, prns[0])
    setup += [(gen_top_acq.ACQ_RING + 0x00, gen_top_acq.ACQ_RING_BASE), (gen_top_acq.ACQ_RING + 0x04, 0),
              (gen_top_acq.ACQ_RING + 0x08, gen_top_acq.ACQ_RING_LOG2), (gen_top_acq.ACQ_RING + 0x14, 1)]
    gen_top_acq.write_apb(os.path.join(out_dir, "setup.apb"), setup)
    gen_top_acq.write_apb(os.path.join(out_dir, "capture.apb"),
                          [(gen_top_acq.SNAP_CTRL, (1 << 31) | (blocks * n // fe.WORD_SAMPLES & 0x3FFF))])
    gen_top_acq.write_apb(os.path.join(out_dir, "search.apb"), cacq.register_writes(cfg))
    write_lines(os.path.join(out_dir, "samples.hex"),
                [f"{int(i) & 15:x} {int(q) & 15:x}" for i, q in zip(fe_i, fe_q)])
    write_lines(os.path.join(out_dir, "e2e_expect.txt"), [f"{key} {int(value)}" for key, value in expect.items()])
    print(f"gen_e2e: true code offset {true_offset:.2f} samples, {len(candidates)} candidates, "
          f"expectations in {out_dir}")
    return status


def build_ho_before(out_dir, name, seed=13, searches=8):
    """One signal searched several times on one snapshot, so identical candidates queue for the fine engine."""
    rng = np.random.default_rng(seed)
    prn = int(rng.integers(1, 33))
    signal = siggen.Signal(siggen.ca_code(prn), doppler_hz=float(rng.uniform(-8e3, 8e3)),
                           rate_hz_s=float(rng.uniform(100.0, 300.0)),
                           code_phase_chips=float(rng.uniform(0, siggen.CA_LEN)),
                           carrier_phase_cycles=float(rng.uniform()), cn0_dbhz=45.0,
                           bits=np.zeros(64, dtype=np.int64), bit_offset_periods=int(rng.integers(0, 20)))
    search = {"log2n": 11, "blocks": 4}
    n = 1 << search["log2n"]
    snapshot_inputs = int(search["blocks"] * n * RATE / OUTPUT_RATE)
    fine_start = snapshot_inputs + 25_000
    depth = FINE_TIMING["t"] + 2 * FINE_TIMING["nb"] - 1
    count = int(fine_start + (depth + 4 + 8) * PERIOD)
    fe_i, fe_q, _ = siggen.generate([signal], RATE, count, bits=4, if_hz=gen_top_acq.IF_HZ, seed=seed)
    if_word = round(gen_top_acq.IF_HZ / RATE * 2 ** 32) & 0xFFFFFFFF
    rs_rate = round(OUTPUT_RATE / RATE * 2 ** 32)
    rs_shift = 6 + int(round(np.log2(RATE / OUTPUT_RATE / 4.0) / 2.0))
    samples = fe.front_end(fe_i, fe_q, 2, gen_top_acq.FE_SHIFT, if_word)
    code = siggen.ca_code(prn)
    words = search["blocks"] * n // fe.WORD_SAMPLES
    snap = rsmp.capture(samples, rs_shift, 0, rs_rate, 1, words)
    print(f"gen_e2e: {name}, {count} input samples, PRN {prn} at {signal.doppler_hz:.1f} Hz, "
          f"{signal.rate_hz_s:.1f} Hz/s, fine start {fine_start}, {searches} searches of one hypothesis")

    # one hypothesis on the 500 Hz grid next to the signal, the same search repeated with new ids
    bin_hz = OUTPUT_RATE / n
    hypothesis_hz = 500.0 * round(signal.doppler_hz / 500.0)
    candidates = []
    configs = []
    for search_id in range(1, searches + 1):
        cfg = search_config(search, 6 * 256, gen_top_acq.DEDUP, fine_start, snap, search_id)
        cfg.update(dop_start=round(hypothesis_hz / bin_hz * 65536), dop_count=1,
                   dop_start_hz=round(hypothesis_hz * 256))
        found = cacq.coarse_search(snap["samples"], code, siggen.CA_LEN, False, cfg)["candidates"]
        if len(found) != 1:
            print(f"gen_e2e: search {search_id} gives {len(found)} candidates, the scenario needs one")
            return 1
        configs.append(cfg)
        candidates.append(found[0])

    # every candidate sees the same dumps, so one lane run per build gives every record
    hz_to_nco = round(2.0 ** 72 / RATE) & facq.MASK64
    nom_code_freq = round(siggen.CHIP_RATE / RATE * 2.0 ** 64) & facq.MASK64
    expect = {"candidates": len(candidates), "searches": searches, "fine_start": fine_start,
              "tag_sample": snap["tag_sample"], "tag_phase": snap["tag_phase"], "samples": count}
    for high_dynamic, suffix in ((True, "hd"), (False, "terr")):
        registers = fine_registers(FINE_TIMING, high_dynamic, zero_thresholds=True)
        registers.update(hz_to_nco=hz_to_nco, nom_code_freq=nom_code_freq)
        expect[f"fa_cfg_{suffix}"] = registers["fa_cfg"]
        expect[f"rate_thr_{suffix}"] = 0
        expect[f"res_thr_{suffix}"] = 0
        _, fine, info = lane.process(samples, candidates[0], lane.Code(code), registers, 0, high_dynamic)
        records = [facq.pass_record(fine, candidate, candidate["sequence"], facq.NO_CHANNEL, info["reference"])
                   for candidate in candidates]
        write_lines(os.path.join(out_dir, f"e2e_records_{suffix}.hex"), [f"{r:064x}" for r in records])
        if not fine["passed"] or len(info["next"]) < 2:
            print(f"gen_e2e: {suffix} candidate {'fails' if not fine['passed'] else 'has too few later dumps'}")
            return 1
        handover = facq.handover_carrier(fine, hz_to_nco, nom_code_freq)
        expect[f"reference_{suffix}"] = info["reference"]
        expect[f"collect_end_{suffix}"] = info["samples"][-1]
        expect[f"next_dump_{suffix}"] = info["next"][0]
        expect[f"switch_{suffix}"] = info["next"][1]
        expect[f"ho_freq_{suffix}"] = lane.sext(handover["carr_freq"], 64)
        expect[f"ho_rate_{suffix}"] = lane.sext(handover["carr_rate"], 64)
        expect[f"fine_freq_{suffix}"] = lane.sext(info["carr"], 64)
        print(f"gen_e2e: {suffix} R(0) at {info['reference']}, last collected dump ends at {info['samples'][-1]}, "
              f"next dumps at {info['next'][0]} and {info['next'][1]}, tap {fine['tap']}, "
              f"Doppler {fine['doppler_centre'] / 256.0:.2f} Hz, rate {fine['rate'] / 65536.0:+.1f} Hz/s")

    setup = [(gen_top_acq.FE_CFG, 2 | gen_top_acq.FE_SHIFT << 4), (gen_top_acq.FE_IF_FREQ, if_word),
             (gen_top_acq.RS_CFG, rs_shift), (gen_top_acq.RS_SB_FREQ, 0), (gen_top_acq.RS_RATE, rs_rate),
             (gen_top_acq.HZ_TO_NCO, hz_to_nco & 0xFFFFFFFF), (gen_top_acq.HZ_TO_NCO + 4, hz_to_nco >> 32),
             (gen_top_acq.NOM_CODE_FREQ, nom_code_freq & 0xFFFFFFFF),
             (gen_top_acq.NOM_CODE_FREQ + 4, nom_code_freq >> 32)]
    setup += [(0x100 + 4 * k, value & 0xFFFFFFFF)
              for k, value in enumerate(loop_model.loop_coefficients(RATE, 1e-3, **LOOP))]
    setup += gen_top_acq.code_writes(code, False, prn)
    setup += [(gen_top_acq.ACQ_RING + 0x00, gen_top_acq.ACQ_RING_BASE), (gen_top_acq.ACQ_RING + 0x04, 0),
              (gen_top_acq.ACQ_RING + 0x08, gen_top_acq.ACQ_RING_LOG2), (gen_top_acq.ACQ_RING + 0x14, 1)]
    gen_top_acq.write_apb(os.path.join(out_dir, "setup.apb"), setup)
    gen_top_acq.write_apb(os.path.join(out_dir, "capture.apb"), [(gen_top_acq.SNAP_CTRL, (1 << 31) | words)])
    for search_id, cfg in enumerate(configs, start=1):
        gen_top_acq.write_apb(os.path.join(out_dir, f"search{search_id}.apb"), cacq.register_writes(cfg))
    write_lines(os.path.join(out_dir, "samples.hex"),
                [f"{int(i) & 15:x} {int(q) & 15:x}" for i, q in zip(fe_i, fe_q)])
    write_lines(os.path.join(out_dir, "e2e_expect.txt"), [f"{key} {int(value)}" for key, value in expect.items()])
    return 0


def build_search_fine(out_dir, name, seed=14):
    """A short search whose candidates run residual jobs while the target search runs."""
    rng = np.random.default_rng(seed)
    prn = int(rng.integers(1, 33))
    signal = siggen.Signal(siggen.ca_code(prn), doppler_hz=float(rng.uniform(-8e3, 8e3)),
                           code_phase_chips=float(rng.uniform(0, siggen.CA_LEN)), cn0_dbhz=45.0,
                           bits=rng.integers(0, 2, size=64), bit_offset_periods=int(rng.integers(0, 20)))
    first = {"log2n": 6, "blocks": 8}
    target = {"log2n": 11, "blocks": 10}
    fine_start = 40_000
    depth = FINE_TIMING["t"] + 2 * FINE_TIMING["nb"] - 1
    count = int(fine_start + (depth + 3) * PERIOD + 130_000)
    fe_i, fe_q, _ = siggen.generate([signal], RATE, count, bits=4, if_hz=gen_top_acq.IF_HZ, seed=seed)
    if_word = round(gen_top_acq.IF_HZ / RATE * 2 ** 32) & 0xFFFFFFFF
    rs_rate = round(OUTPUT_RATE / RATE * 2 ** 32)
    rs_shift = 6 + int(round(np.log2(RATE / OUTPUT_RATE / 4.0) / 2.0))
    samples = fe.front_end(fe_i, fe_q, 2, gen_top_acq.FE_SHIFT, if_word)
    code = siggen.ca_code(prn)
    print(f"gen_e2e: {name}, {count} input samples, PRN {prn} at {signal.doppler_hz:.1f} Hz, fine start {fine_start}")

    # first search, 64 points and no threshold, so more candidates than slots
    words = first["blocks"] * (1 << first["log2n"]) // fe.WORD_SAMPLES
    snap = rsmp.capture(samples, rs_shift, 0, rs_rate, 1, words)
    cfg = search_config(first, 0, 0, fine_start, snap, 1)
    candidates = cacq.coarse_search(snap["samples"], code, siggen.CA_LEN, False, cfg)["candidates"]

    # Place the second go where one sample earlier or later gives the same tag, because the resampler
    # may take the sample strobed just before the write after it
    words2 = target["blocks"] * (1 << target["log2n"]) // fe.WORD_SAMPLES
    go = 20_000
    while rsmp.capture(samples, rs_shift, 0, rs_rate, go - 1, words2)["tag_sample"] != \
            rsmp.capture(samples, rs_shift, 0, rs_rate, go + 1, words2)["tag_sample"]:
        go += 1
    snap2 = rsmp.capture(samples, rs_shift, 0, rs_rate, go, words2)
    cfg2 = search_config(target, 6 * 256, gen_top_acq.DEDUP, count + 1_000_000, snap2, 2)
    second = cacq.coarse_search(snap2["samples"], code, siggen.CA_LEN, False, cfg2)["candidates"]
    print(f"gen_e2e: first search {len(candidates)} candidates, target search {len(second)} candidates, "
          f"capture go at sample {go}, tag {snap2['tag_sample']}")

    # the first eight candidates are processed, the others retire late
    hz_to_nco = round(2.0 ** 72 / RATE) & facq.MASK64
    nom_code_freq = round(siggen.CHIP_RATE / RATE * 2.0 ** 64) & facq.MASK64
    expect = {"candidates": len(candidates), "fine_start": fine_start, "tag_sample": snap["tag_sample"],
              "tag_phase": snap["tag_phase"], "capture_go": go, "tag_sample2": snap2["tag_sample"],
              "candidates2": len(second)}
    for high_dynamic, suffix in ((True, "hd"), (False, "terr")):
        registers = fine_registers(FINE_TIMING, high_dynamic, zero_thresholds=True)
        registers.update(hz_to_nco=hz_to_nco, nom_code_freq=nom_code_freq)
        expect[f"fa_cfg_{suffix}"] = registers["fa_cfg"]
        expect[f"rate_thr_{suffix}"] = 0
        expect[f"res_thr_{suffix}"] = 0
        processed, late = [], []
        for candidate in candidates:
            record, fine, info = lane.process(samples, candidate, lane.Code(code), registers, candidate["sequence"],
                                              high_dynamic)
            processed.append(f"{record:064x}")
            start = facq.dispatch(candidate, hz_to_nco, nom_code_freq)
            late.append(f"{facq.handover_record(facq.STATUS_LATE, candidate, candidate['sequence'], code_frac=start['code_frac'], code_chip=start['code_chip'], doppler=candidate['doppler_hz']):064x}")
        write_lines(os.path.join(out_dir, f"e2e_records_{suffix}.hex"), processed)
        write_lines(os.path.join(out_dir, f"e2e_late_{suffix}.hex"), late)

    setup = [(gen_top_acq.FE_CFG, 2 | gen_top_acq.FE_SHIFT << 4), (gen_top_acq.FE_IF_FREQ, if_word),
             (gen_top_acq.RS_CFG, rs_shift), (gen_top_acq.RS_SB_FREQ, 0), (gen_top_acq.RS_RATE, rs_rate),
             (gen_top_acq.HZ_TO_NCO, hz_to_nco & 0xFFFFFFFF), (gen_top_acq.HZ_TO_NCO + 4, hz_to_nco >> 32),
             (gen_top_acq.NOM_CODE_FREQ, nom_code_freq & 0xFFFFFFFF),
             (gen_top_acq.NOM_CODE_FREQ + 4, nom_code_freq >> 32)]
    setup += gen_top_acq.code_writes(code, False, prn)
    setup += [(gen_top_acq.ACQ_RING + 0x00, gen_top_acq.ACQ_RING_BASE), (gen_top_acq.ACQ_RING + 0x04, 0),
              (gen_top_acq.ACQ_RING + 0x08, 6), (gen_top_acq.ACQ_RING + 0x14, 1)]
    gen_top_acq.write_apb(os.path.join(out_dir, "setup.apb"), setup)
    gen_top_acq.write_apb(os.path.join(out_dir, "capture.apb"), [(gen_top_acq.SNAP_CTRL, (1 << 31) | words)])
    gen_top_acq.write_apb(os.path.join(out_dir, "capture2.apb"), [(gen_top_acq.SNAP_CTRL, (1 << 31) | words2)])
    gen_top_acq.write_apb(os.path.join(out_dir, "search.apb"), cacq.register_writes(cfg))
    gen_top_acq.write_apb(os.path.join(out_dir, "search2.apb"), cacq.register_writes(cfg2))
    write_lines(os.path.join(out_dir, "samples.hex"),
                [f"{int(i) & 15:x} {int(q) & 15:x}" for i, q in zip(fe_i, fe_q)])
    write_lines(os.path.join(out_dir, "e2e_expect.txt"), [f"{key} {int(value)}" for key, value in expect.items()])
    return 0


def build_repeat(out_dir, name):
    """Vectors of the repeat test, and the model's processed records over the testbench's noise stream."""
    import importlib.util
    spec = importlib.util.spec_from_file_location("top_vectors", os.path.join(HERE, "gen_vectors.py"))
    gen_vectors = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(gen_vectors)
    for key, value in gen_vectors.SETTINGS["many"].items():
        setattr(gen_top_acq, key, value)
    gen_top_acq.SEARCH_ID = 1
    sys.argv = ["gen_top_acq.py", out_dir, "--rate", repr(RATE), "--seed", "5", "--prns", "1"]
    if gen_top_acq.main():
        return 1
    gen_vectors.delay_fine_start(out_dir, gen_vectors.LATE_FINE_START_DELAY)
    thresholds = gen_vectors.write_fine_script(out_dir, True)
    gen_vectors.write_expectations(out_dir, RATE, late=True)

    # the file continues with the testbench's shift register, I in bits 3:0 and Q in bits 7:4
    registers = gen_vectors.read_apb(os.path.join(out_dir, "setup.apb"))
    raw = [line.split() for line in open(os.path.join(out_dir, "samples.hex")) if line.strip()]
    fe_i = [int(i, 16) for i, _ in raw]
    fe_q = [int(q, 16) for _, q in raw]
    noise = 0x1D2C3B4A
    for _ in range(300_000):
        feedback = ((noise >> 31) ^ (noise >> 21) ^ (noise >> 1) ^ noise) & 1
        noise = ((noise << 1) | feedback) & 0xFFFFFFFF
        fe_i.append(noise & 15)
        fe_q.append((noise >> 4) & 15)
    fe_cfg = registers[gen_top_acq.FE_CFG]
    samples = fe.front_end(np.array(fe_i), np.array(fe_q), fe_cfg & 3, (fe_cfg >> 4) & 15,
                           registers[gen_top_acq.FE_IF_FREQ])
    chips = []
    for address, data in gen_vectors.read_apb_list(os.path.join(out_dir, "setup.apb")):
        if address == gen_top_acq.CODE_DATA:
            chips += [(data >> k) & 1 for k in range(32)]
    code = lane.Code(chips[:siggen.CA_LEN])
    hz_to_nco = registers[gen_top_acq.HZ_TO_NCO] | registers[gen_top_acq.HZ_TO_NCO + 4] << 32
    nom_code_freq = registers[gen_top_acq.NOM_CODE_FREQ] | registers[gen_top_acq.NOM_CODE_FREQ + 4] << 32
    fine = dict(thresholds, hz_to_nco=hz_to_nco, nom_code_freq=nom_code_freq)
    candidates = [cacq.unpack_candidate(int(line, 16)) for line in open(os.path.join(out_dir, "candidates.hex"))
                  if line.strip()]
    records = []
    for sequence, candidate in enumerate(candidates[:8]):
        record, result, info = lane.process(samples, candidate, code, fine, sequence, True)
        records.append(f"{record:064x}")
        print(f"gen_e2e: repeat candidate {sequence} {'pass' if result['passed'] else 'fail'}, R(0) at "
              f"{info['reference']}, record {record:064x}")
    write_lines(os.path.join(out_dir, "e2e_records_hd.hex"), records)
    return 0


def search_config(search, threshold, dedup, fine_start, snap, search_id):
    n = 1 << search["log2n"]
    bin_hz = OUTPUT_RATE / n
    return dict(slot=SLOT, log2n=search["log2n"], blocks=search["blocks"], sideband=0, sb_rot=0, mask_count=1,
                masks=[(0, n - 1)], dop_start=round(-10e3 / bin_hz * 65536), dop_step=round(500.0 / bin_hz * 65536),
                dop_count=41, dop_start_hz=round(-10e3 * 256), dop_step_hz=round(500.0 * 256), threshold=threshold,
                code_inc=round(siggen.CHIP_RATE / OUTPUT_RATE * 2 ** 32), dedup=dedup, fine_start=fine_start,
                tag_sample=snap["tag_sample"], tag_phase=snap["tag_phase"], search_id=search_id)


def sext32(value):
    value = int(value) & 0xFFFFFFFF
    return value - (1 << 32) if value >> 31 else value


def main(out_dir, name):
    if name in ("e2e_repeat_fast", "e2e_repeat_slow"):
        return build_repeat(out_dir, name)
    if name == "e2e_search_fine":
        return build_search_fine(out_dir, name)
    if name == "e2e_ho_before":
        return build_ho_before(out_dir, name)
    if name not in SCENARIOS:
        print(f"gen_e2e: test {name} needs no vectors")
        return 0
    return build(out_dir, name, SCENARIOS[name])


if __name__ == "__main__":
    sys.exit(main(sys.argv[1], sys.argv[2]))
