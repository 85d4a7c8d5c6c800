#!/usr/bin/env python3
"""Vectors of the top-level BOC memory-code and sample-rate tests"""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "loop"))
sys.path.insert(0, HERE)

import gen_e2e  # noqa: E402
import gen_top_acq  # noqa: E402
import loop_model  # noqa: E402
from itz_model import cacq, facq, fe, lane, rsmp, siggen, stats, track  # noqa: E402

BOC_LONG = 4092
SECONDARY_LEN = 25
PFA = 1e-3
STROBE_CYCLES = 12

# Fine acquisition of each code. The memory code collects T = 100 ms of quarter-period dumps, because at T = 64 ms
# the 125 Hz/s rate bins are not resolved in the model (85 Hz/s off for boc_mem_r8).
FINES = {
    "boc": {"t": 100, "nb": 20, "nb0": 8, "log2_nf": 7},
    "ca": {"t": 20, "nb": 20, "nb0": 1, "log2_nf": 6},
}

# Loops after the handover: bandwidths in Hz, the early-late spacing in chips, the largest code error of a
# handover (half a searched sample), the lock filter shift and the log2 of the C/N0 window of each code.
# A 4 ms BOC dump gets the shortest lock filter (shift 1) and a 4-dump C/N0 window, so lock and C/N0 come
# within about 40 ms of the switch. A 1 ms C/A dump keeps shift 3, because shift 1 drops the lock on noise.
# Of the sets tried in the loop model (PLL/FLL 35/5, 25/10, 20/10 and 15/10 Hz for BOC, 30/20, 35/25 and
# 40/30 Hz for C/A), these hold lock earliest in both builds with errors inside the bounds at the epochs.
LOOPS = {
    "boc": dict(pll_bw=25.0, fll_bw=10.0, dll_bw=2.0, spacing=0.25, start_error=0.125, lock_shift=1, cn0_window=2),
    "ca": dict(pll_bw=35.0, fll_bw=25.0, dll_bw=4.0, spacing=1.0, start_error=0.25, lock_shift=3, cn0_window=5),
}

# Cases: input rate, code, search settings, C/N0, seed, epochs after the last collected dump (ms). The
# epochs follow the latest PLL lock that the loop model predicts for the case's handover, with at least
# LOCK_MARGIN_MS to spare, and the time at which the loop has settled on the handover errors
# (track.settling_s). A case may give the terrestrial build later epochs (terr_epochs_ms).
CASES = {
    "boc_mem_r8": dict(rate=8.184e6, code="boc", seed=41, cn0=48.0, epochs_ms=(112.0, 116.0),
                       terr_epochs_ms=(224.0, 228.0)),
    "boc_mem_r32": dict(rate=32.736e6, code="boc", seed=42, cn0=48.0, epochs_ms=(112.0, 116.0),
                        terr_epochs_ms=(240.0, 244.0)),
    "boc_ca_r8": dict(rate=8.184e6, code="ca", seed=43, cn0=45.0, epochs_ms=(82.0, 86.0)),
    "boc_ca_r32": dict(rate=32.736e6, code="ca", seed=44, cn0=45.0, epochs_ms=(88.0, 92.0)),
}

# Memory code at a fixed rate of +-450 Hz/s. The short cases collect T = 20 ms and stop a few ms after the switch
# to track mode. The positive case searches three quarter-bin hypotheses around the truth (about 204,000 cycles)
# and starts the fine stage 25,000 samples after the snapshot. The negative case keeps the seven hypotheses and the
# fine start of the long cases, because its noise candidate gives the only fail record of a 4,092-chip code that CI
# compares at the top level. The long ones collect T = 100 ms, which resolves the 125 Hz/s rate bins, and run to
# lock and two epochs (make test-long). The terrestrial build takes the rate as zero, and its record is good only while the
# Doppler moves well below the 4 ms symbol over T, so it collects T = 20 ms and gets later epochs. The negative
# cases start 2.3 ms later, which puts R(0) in another quarter of the code period.
FINE_SHORT = {"t": 20, "nb": 20, "nb0": 8, "log2_nf": 6}
FINE_LONG = {"t": 100, "nb": 20, "nb0": 8, "log2_nf": 7}
CASES.update({
    "boc_rate_pos": dict(rate=8.184e6, code="boc", seed=45, cn0=48.0, rate_hz_s=450.0, fine=FINE_SHORT,
                         epochs_ms=(12.0,), handover_only=True, hypotheses=3, margin=25_000),
    "boc_rate_neg": dict(rate=8.184e6, code="boc", seed=46, cn0=48.0, rate_hz_s=-450.0, fine=FINE_SHORT,
                         epochs_ms=(12.0,), handover_only=True, fine_shift_ms=2.3),
    "boc_rate_pos_long": dict(rate=8.184e6, code="boc", seed=45, cn0=48.0, rate_hz_s=450.0, fine=FINE_LONG,
                              epochs_ms=(116.0, 120.0), terr_fine=FINE_SHORT, terr_epochs_ms=(232.0, 236.0)),
    "boc_rate_neg_long": dict(rate=8.184e6, code="boc", seed=46, cn0=48.0, rate_hz_s=-450.0, fine=FINE_LONG,
                              epochs_ms=(112.0, 116.0), terr_fine=FINE_SHORT, terr_epochs_ms=(240.0, 244.0),
                              fine_shift_ms=2.3),
    # CI twin of the 32.736 Msps cases: C/A through a one-block search, the shortest record (T = 20 ms, one block)
    # and the handover, up to track mode. The one-block search takes about 38,000 cycles (3,200 samples), so the
    # fine stage starts 12,000 samples after the snapshot.
    "boc_ca_r32_short": dict(rate=32.736e6, code="ca", seed=44, cn0=45.0, epochs_ms=(6.0,), handover_only=True,
                             fine={"t": 20, "nb": 1, "nb0": 1, "log2_nf": 6}, margin=12_000, blocks=1),
    # The same chain at 8.184 Msps on the signal of boc_ca_r8, whose early fine tap wins (design-review row C21),
    # at a quarter of the cycles per dump
    "boc_ca_r8_short": dict(rate=8.184e6, code="ca", seed=43, cn0=45.0, epochs_ms=(6.0,), handover_only=True,
                            fine={"t": 20, "nb": 1, "nb0": 1, "log2_nf": 6}, margin=12_000, blocks=1),
})
LOCK_MARGIN_MS = 8.0

# Secondary-code sync after the handover (sec_boc cases, run from gen_sec.py): code periods after the end of the
# collection over which the data stays constant at least (the switch and two passes of the search), and
# SYNC_CFG with soft shift 6 (7 for 25 chips, so that a symbol does not saturate), secondary sync on, mismatch
# limit 0 and loss count 2, so that a lock taken during the pull-in is dropped after two disagreeing symbols
SEC_SEARCH_PERIODS = {3: 8, 5: 12, 25: 60}
SEC_SYNC_WORDS = {3: 0x0804_060A, 5: 0x0804_060A, 25: 0x0804_070A}

# The terrestrial build takes the rate as zero at the handover, so its loop settles on the whole rate of the
# signal and that build gets later epochs. Both builds check lock and the bounds.

# Loop model runs per build: noise seeds, and the fine dumps after the last collected one that the handover
# can take (it waits for the next fine dump and switches at the code-period boundary after it)
PREDICT_SEEDS = 12
SWITCH_DUMPS = (2, 3)

# Search: output rate, log2 N, blocks, hypotheses and their spacing in bins around the truth. The memory code
# needs a coarse Doppler within 62.5 Hz of the signal (itz_facq known limit), so its grid is a quarter bin.
SEARCH = {
    "boc": dict(output=4.096e6, log2n=14, blocks=1, hypotheses=7, step=0.25),
    "ca": dict(output=2.048e6, log2n=11, blocks=4, hypotheses=9, step=0.5),
}

# Search time margin in input samples at 8.184 Msps, scaled with the rate
SEARCH_MARGIN = 60_000

# Checks of a case that print KNOWN with their reason. The generator adds the ones that follow from
# the model, the others name a failure shown in the runs and its reason.
KNOWN = {}
ALIAS_REASON = ("a sign on every 4 ms dump leaves the residual stage a 125 Hz ambiguity, and the model shows the "
                "alias for this stimulus (itz_facq Bit signs, polarity 0 alone at NB' = 1)")


def write_lines(path, lines):
    with open(path, "w") as handle:
        for line in lines:
            handle.write(line + "\n")


def fine_registers(high_dynamic, period, fine):
    """FA_CFG and the thresholds for the cells of a code of `period` ms: chi-square at Pfa 1e-3, or for a
    4,092-chip code the noise-only values of the model where noise passes the chi-square ones."""
    fa_cfg = facq.fa_cfg_word(fine["t"], fine["nb"], fine["nb0"], fine["log2_nf"])
    t, nb, nb0, log2_nf = facq.record_config(fa_cfg, period)
    bins = nb0 + 1 if high_dynamic else 1
    if period > 1 and t in stats.MEMORY_NOISE_THRESHOLDS:
        rate_thr, res_thr = stats.MEMORY_NOISE_THRESHOLDS[t]
        return {"fa_cfg": fa_cfg, "rate_thr": rate_thr, "res_thr": res_thr, "source": "noise-only model runs"}
    rate_thr = stats.register_threshold(stats.fine_threshold(PFA, 3 * bins * facq.edge_hypotheses(period, nb)))
    res_thr = stats.register_threshold(stats.fine_threshold(PFA, facq.residual_cells(period, log2_nf)))
    return {"fa_cfg": fa_cfg, "rate_thr": rate_thr, "res_thr": res_thr, "source": f"chi-square, Pfa {PFA}"}


def loop_set(rate, kind):
    """Coefficient set 0 of a code, with the lock filter shift and C/N0 window of LOOPS."""
    loops = LOOPS[kind]
    period_ms = BOC_LONG // siggen.CA_LEN if kind == "boc" else 1
    words = loop_model.loop_coefficients(rate, period_ms * 1e-3, pll_bw=loops["pll_bw"], fll_bw=loops["fll_bw"],
                                         dll_bw=loops["dll_bw"], spacing=loops["spacing"], boc=kind == "boc",
                                         period_ms=period_ms)
    words[7] = (words[7] & ~0xFF) | loops["lock_shift"] << 4 | loops["cn0_window"]
    return words


def correlation(kind, distance):
    if kind == "boc":
        return np.where(distance <= 0.5, 1.0 - 3.0 * distance, np.where(distance < 1.0, distance - 1.0, 0.0))
    return np.where(distance < 1.0, 1.0 - distance, 0.0)


def predict_tracking(coefficients, rate, kind, cn0, freq_error, true_rate, nco_rate, code_error, dumps, seed,
                     high_dynamic):
    """Loop model from a handover with a behavioral correlator; per dump the Doppler error (Hz), PLL lock,
    code error (chip) and C/N0 field (dB-Hz)."""
    rng = np.random.default_rng(seed)
    two64 = 2.0 ** 64
    boc = kind == "boc"
    length = float(BOC_LONG if boc else siggen.CA_LEN)
    half = LOOPS[kind]["spacing"] / 2.0
    steps = 32
    amplitude = 40000.0
    channel = loop_model.Channel(coefficients, round(siggen.CHIP_RATE / rate * two64), high_dynamic)

    # Carrier at 1,500 Hz, so that the NCO words stay positive
    start_freq = round((1500.0 + freq_error) / rate * two64)
    start_rate = round(nco_rate / rate ** 2 * two64)
    code_freq, code_rate, _ = channel.start(start_freq, start_rate, 0, 1, 2)
    sig_freq, sig_rate, sig_phase, sig_code = 1500.0 / rate, true_rate / rate ** 2, float(rng.uniform()), code_error
    nco_freq, nco_rate_word, nco_phase = start_freq / two64, start_rate / two64, 0.0
    nco_code, nco_code_freq, nco_code_rate = 0.0, code_freq / two64, loop_model.wrap(code_rate, 32) / two64
    aiding = siggen.CHIP_RATE / siggen.L1_HZ
    cn0_ratio = 10.0 ** ((cn0 - track.IMPLEMENTATION_LOSS_DB) / 10.0)
    sigma = amplitude / np.sqrt(2.0 * cn0_ratio * length / siggen.CHIP_RATE)
    held = None
    sample = 2_000_000
    symbol = 1.0
    history = []
    for dump in range(dumps):
        # Integrate one code period, a symbol per period (BOC with its secondary code) or per 20 (C/A)
        span = int((length - nco_code) / nco_code_freq) + 1
        t = (np.arange(steps) + 0.5) * span / steps
        if boc or dump % siggen.BIT_PERIODS == 0:
            symbol = float(rng.choice([-1.0, 1.0]))
        phase = (sig_phase + sig_freq * t + 0.5 * sig_rate * t * t) - (nco_phase + nco_freq * t
                                                                          + 0.5 * nco_rate_word * t * t)
        offset = (sig_code + (siggen.CHIP_RATE / rate + sig_freq * aiding) * t) - (nco_code + nco_code_freq * t
                                                                                   + 0.5 * nco_code_rate * t * t)
        rotation = np.exp(2j * np.pi * phase) * symbol / steps

        def tap(shift):
            value = amplitude * np.sum(correlation(kind, np.abs(offset + shift)) * rotation)
            return [int(value.real + sigma * rng.normal()), int(value.imag + sigma * rng.normal())]

        taps = tap(half) + tap(0.0) + tap(-half)
        outer = tuple(tap(0.5) + tap(-0.5)) if boc else (0, 0, 0, 0)

        # Advance signal and NCO to the boundary, then apply the update of the previous dump
        sig_phase += sig_freq * span + 0.5 * sig_rate * span ** 2
        sig_code += (siggen.CHIP_RATE / rate + sig_freq * aiding) * span + 0.5 * sig_rate * aiding * span ** 2 - length
        sig_freq += sig_rate * span
        nco_phase += nco_freq * span + 0.5 * nco_rate_word * span ** 2
        nco_freq += nco_rate_word * span
        nco_code += nco_code_freq * span + 0.5 * nco_code_rate * span ** 2 - length
        nco_code_freq += nco_code_rate * span
        sample += span
        if held is not None:
            nco_freq = loop_model.wrap(held["carr_freq"], 64) / two64
            nco_rate_word = loop_model.wrap(held["carr_rate"], 32) / two64
            nco_code_freq = loop_model.wrap(held["code_freq"], 64) / two64
            nco_code_rate = loop_model.wrap(held["code_rate"], 32) / two64
            nco_code += loop_model.wrap(held["code_step"], 44) / 2.0 ** 32
        held = channel.dump(sample, taps, outer)
        history.append(((nco_freq - sig_freq) * rate, (held["status"] >> 3) & 1, sig_code - nco_code,
                        (held["status"] >> 8) & 0xFF))
    return history


def predict_case(coefficients, rate, kind, cn0, handover, signal, high_dynamic, epoch_dumps):
    """Latest dump from which the loop model holds lock, and the largest Doppler and code errors at the
    epochs, over the noise seeds, both code error signs and the switch periods."""
    latest = 0
    doppler = 0.0
    code = 0.0
    for switch in handover["switch"]:
        t_switch = switch / rate
        freq_error = handover["doppler"] + handover["rate"] * (t_switch - handover["centre"]) - signal.doppler_at(
            t_switch)
        for seed in range(1, PREDICT_SEEDS + 1):
            sign = 1.0 if seed % 2 else -1.0
            history = predict_tracking(coefficients, rate, kind, cn0, freq_error, signal.rate_hz_s, handover["rate"],
                                       sign * handover["code_error"], max(epoch_dumps[switch]) + 1, seed,
                                       high_dynamic)
            unlocked = [dump for dump, entry in enumerate(history) if not entry[1]]
            latest = max(latest, handover["lag"][switch] + (unlocked[-1] + 1 if unlocked else 0))
            for dump in epoch_dumps[switch]:
                doppler = max(doppler, abs(history[dump][0]))
                code = max(code, abs(history[dump][2]))
    return latest, doppler, code


def settled_ms(handover, signal, rate, loops, period):
    """Time after the collection from which the Doppler bound applies: the latest switch plus the settling time
    of the loop on the handover's frequency and rate errors and a quarter cycle of carrier phase."""
    latest = 0.0
    for switch in handover["switch"]:
        t_switch = switch / rate
        freq_error = handover["doppler"] + handover["rate"] * (t_switch - handover["centre"]) - signal.doppler_at(
            t_switch)
        settling = track.settling_s(signal.cn0_dbhz, loops["pll_bw"], loops["fll_bw"], period * 1e-3, freq_error,
                                    handover["rate"] - signal.rate_hz_s)
        latest = max(latest, (switch - handover["collect_end"]) / rate + settling)
    return latest * 1e3


def make_signal(case, rng):
    """Searched signal with Doppler, rate, carrier-aided code Doppler, data and, for BOC, a secondary code."""
    if case["code"] == "boc":
        code = siggen.memory_code(BOC_LONG, case["seed"])
        sec_len = case.get("sec_sync", SECONDARY_LEN)
        secondary = siggen.memory_code(sec_len, case["seed"] + 1)
        # A code that repeats within its length cannot be locked on one phase, so draw again
        offset = 2
        while "sec_sync" in case and any(np.array_equal(np.roll(secondary, shift), secondary)
                                         for shift in range(1, sec_len)):
            secondary = siggen.memory_code(sec_len, case["seed"] + offset)
            offset += 1
        # One data symbol per code period, or per secondary period for the sync cases
        signal = siggen.Signal(code, boc=True, secondary=secondary, bit_periods=sec_len if "sec_sync" in case else 1,
                               bits=rng.integers(0, 2, size=64), bit_offset_periods=0)
    else:
        prn = int(rng.integers(1, 33))
        signal = siggen.Signal(siggen.ca_code(prn), bits=rng.integers(0, 2, size=64),
                               bit_offset_periods=int(rng.integers(0, 20)))
        signal.prn = prn
    signal.doppler_hz = float(rng.uniform(-4e3, 4e3))
    signal.rate_hz_s = float(rng.choice([-1, 1]) * rng.uniform(100.0, 300.0))
    signal.rate_hz_s = case.get("rate_hz_s", signal.rate_hz_s)
    signal.code_phase_chips = float(rng.uniform(0, len(signal.code)))
    signal.carrier_phase_cycles = float(rng.uniform())
    signal.cn0_dbhz = case["cn0"]
    return signal


def build(out_dir, name, case, target):
    rate = case["rate"]
    kind = case["code"]
    search = dict(SEARCH[kind], blocks=case.get("blocks", SEARCH[kind]["blocks"]),
                  hypotheses=case.get("hypotheses", SEARCH[kind]["hypotheses"]))
    loops = LOOPS[kind]
    fine_settings = case.get(f"{target}_fine", case.get("fine", FINES[kind]))
    rng = np.random.default_rng(case["seed"])
    signal = make_signal(case, rng)
    code = signal.code
    length = len(code)
    period = length // siggen.CA_LEN
    period_samples = period * rate / 1e3

    # Fine dumps are 1 ms long for both codes, a quarter period of the memory code
    dump_chips = siggen.CA_LEN
    dump_samples = rate / 1e3
    dumps_per_period = length // dump_chips
    n = 1 << search["log2n"]
    output = search["output"]

    # sample span: snapshot, search, fine collection, tracking
    snapshot_inputs = int(search["blocks"] * n * rate / output)
    fine_start = snapshot_inputs + case.get("margin", int(SEARCH_MARGIN * rate / 8.184e6))
    fine_start += int(case.get("fine_shift_ms", 0.0) * 1e-3 * rate)
    t_record, nb_record, _, _ = facq.record_config(facq.fa_cfg_word(fine_settings["t"], fine_settings["nb"],
                                                                    fine_settings["nb0"], fine_settings["log2_nf"]),
                                                   period)
    depth = t_record + 2 * nb_record - 1
    collect_end_estimate = fine_start + (depth + 1) * dump_samples
    build_ticks = {suffix: [int(collect_end_estimate + (ms * 1e-3 + 0.37e-3) * rate)
                            for ms in case.get(f"{suffix}_epochs_ms", case["epochs_ms"])] for suffix in ("hd", "terr")}
    ticks = build_ticks[target]
    count = int(ticks[-1] + 2e-3 * rate)

    # front-end and resampler settings
    if_word = round(gen_top_acq.IF_HZ / rate * 2 ** 32) & 0xFFFFFFFF
    rs_rate = round(output / rate * 2 ** 32)
    rs_shift = 6 + int(round(np.log2(rate / output / 4.0) / 2.0))
    words = search["blocks"] * n // fe.WORD_SAMPLES

    # Put a memory-code epoch 20.3 chips into the snapshot. A symbol change inside the 4 ms block splits the
    # coarse peak by about a bin, beyond the +-125 Hz that the residual stage covers at P = 4.
    if kind == "boc":
        blank = np.zeros(snapshot_inputs + 4096, dtype=np.int64)
        tag = rsmp.capture(fe.front_end(blank, blank, 2, gen_top_acq.FE_SHIFT, if_word), rs_shift, 0, rs_rate, 1,
                           words)["tag_sample"]
        signal.code_phase_chips = 0.0
        chips = float(signal.chips_at(np.array([tag / rate]))[0])
        signal.code_phase_chips = (length - 20.3 - chips) % length
        if "sec_sync" in case:
            sec_phase, release = sec_sync_signal(case, signal, rng, rate, collect_end_estimate, period_samples)
            ticks = [release]
            build_ticks = {"hd": ticks, "terr": ticks}
            count = int(release + 2e-3 * rate)

    # C/A data with changing product signs in the fine window, as in the end-to-end case
    if kind == "ca":
        chips = float(signal.chips_at(np.array([fine_start / rate]))[0])
        first_bit = int((chips / siggen.CA_LEN + signal.bit_offset_periods) // siggen.BIT_PERIODS)
        for offset, bit in enumerate((0, 0, 1, 1, 0)):
            signal.bits[(first_bit + offset) % len(signal.bits)] = bit

    print(f"gen_boc: {name}, {rate / 1e6:.3f} Msps, {kind} code of {length} chips, {count} input samples, "
          f"Doppler {signal.doppler_hz:.1f} Hz, rate {signal.rate_hz_s:.1f} Hz/s, {signal.cn0_dbhz} dB-Hz, "
          f"fine start {fine_start}")
    pieces_i, pieces_q = [], []
    piece = 1 << 18
    for first in range(0, count, piece):
        fe_i, fe_q, _ = siggen.generate([signal], rate, min(piece, count - first), bits=4, if_hz=gen_top_acq.IF_HZ,
                                        seed=case["seed"], start=first)
        pieces_i.append(fe_i)
        pieces_q.append(fe_q)
    fe_i = np.concatenate(pieces_i)
    fe_q = np.concatenate(pieces_q)

    # front end and snapshot
    samples = fe.front_end(fe_i, fe_q, 2, gen_top_acq.FE_SHIFT, if_word)
    snap = rsmp.capture(samples, rs_shift, 0, rs_rate, 1, words)

    # coarse search on a grid around the true Doppler
    bin_hz = output / n
    grid = grid_around(signal.doppler_hz, bin_hz * search["step"], search["hypotheses"], bin_hz)
    cfg = dict(slot=gen_top_acq.SLOT, log2n=search["log2n"], blocks=search["blocks"], sideband=0, sb_rot=0,
               mask_count=1, masks=[(0, n - 1)], threshold=6 * 256, code_inc=round(siggen.CHIP_RATE / output * 2 ** 32),
               dedup=gen_top_acq.DEDUP, fine_start=fine_start, tag_sample=snap["tag_sample"],
               tag_phase=snap["tag_phase"], search_id=1, **grid)
    result = cacq.coarse_search(snap["samples"], code, length, kind == "boc", cfg)
    candidates = result["candidates"]
    if not candidates or len(candidates) > 8:
        print(f"gen_boc: {len(candidates)} candidates, the case needs 1 to 8")
        return 1
    chips_at_tag = float(signal.chips_at(np.array([snap["tag_sample"] / rate]))[0])
    true_offset = ((-chips_at_tag) % length) * output / siggen.CHIP_RATE

    # slot code as the channel sees it
    if kind == "boc":
        mask = sum(int(bit) << k for k, bit in enumerate(signal.secondary))
        slot_code = lane.Code(code, True, len(signal.secondary), mask)
    else:
        slot_code = lane.Code(code)

    # fine acquisition of every candidate in both builds
    hz_to_nco = round(2.0 ** 72 / rate) & facq.MASK64
    nom_code_freq = round(siggen.CHIP_RATE / rate * 2.0 ** 64) & facq.MASK64
    expect = {"candidates": len(candidates), "fine_start": fine_start, "tag_sample": snap["tag_sample"],
              "tag_phase": snap["tag_phase"], "code_len": length, "period_ms": period, "rate_sps": int(rate),
              "record_wait": int((count - snapshot_inputs) * STROBE_CYCLES), "watchdog": int(count * STROBE_CYCLES * 1.3
                                                                                            + 3_000_000)}
    known = dict(KNOWN.get(name, {}))
    handovers = {}
    status = 0
    for high_dynamic, suffix in ((True, "hd"), (False, "terr")):
        registers = fine_registers(high_dynamic, period, fine_settings)
        registers.update(hz_to_nco=hz_to_nco, nom_code_freq=nom_code_freq)
        expect[f"fa_cfg_{suffix}"] = registers["fa_cfg"]
        expect[f"rate_thr_{suffix}"] = registers["rate_thr"]
        expect[f"res_thr_{suffix}"] = registers["res_thr"]
        print(f"gen_boc: {suffix} thresholds rate {registers['rate_thr'] / 256.0:.3f}, residual "
              f"{registers['res_thr'] / 256.0:.3f} ({registers['source']})")
        records, unsupported = [], []
        signal_sequence = -1
        for candidate in candidates:
            record, fine, info = lane.process(samples, candidate, slot_code, registers, candidate["sequence"],
                                              high_dynamic)
            records.append(record)
            unsupported.append(facq.coarse_only_record(candidate, candidate["sequence"], hz_to_nco, nom_code_freq,
                                                       status=facq.STATUS_UNSUPPORTED))
            offset_error = (candidate["code_offset"] - true_offset + n / 2) % n - n / 2
            is_signal = abs(offset_error) <= 2.0 and abs(gen_e2e.sext32(candidate["doppler_hz"]) / 256.0
                                                         - signal.doppler_hz) < bin_hz
            print(f"gen_boc: {suffix} candidate {candidate['sequence']} h={candidate['hypothesis']} "
                  f"n1={candidate['code_offset']} ({'signal' if is_signal else 'other'}) "
                  f"{'pass' if fine['passed'] else 'fail'}, tap {fine['tap']} edge {fine['b0']} "
                  f"rate {fine['rate'] / 65536.0:+.1f} Hz/s Doppler {fine['doppler_centre'] / 256.0:.2f} Hz "
                  f"statistics {fine['rate_statistic']} {fine['residual_statistic']}, R(0) at {info['reference']}")
            if not (is_signal and signal_sequence < 0):
                continue
            signal_sequence = candidate["sequence"]
            reference = info["reference"]
            chips_ref = float(signal.chips_at(np.array([reference / rate]))[0])
            first_dump = int(round(chips_ref / dump_chips))
            truth_edge = (-(first_dump + signal.bit_offset_periods * dumps_per_period)) % nb_record
            centre = reference + (fine["b0"] + fine["window"] / 2.0) * dump_samples
            doppler_centre = signal.doppler_at(centre / rate)
            doppler_error = fine["doppler_centre"] / 256.0 - doppler_centre
            rate_error = fine["rate"] / 65536.0 - signal.rate_hz_s
            half_residual = 1000.0 / (1 << fine_settings["log2_nf"]) / 2.0
            rate_checked = high_dynamic and t_record > 20
            print(f"gen_boc: {suffix} truth edge {truth_edge}, Doppler at the window centre {doppler_centre:.2f} Hz "
                  f"(model error {doppler_error:+.2f}), rate error {rate_error:+.1f} Hz/s")
            if fine["b0"] != truth_edge or abs(doppler_error) > half_residual or not fine["passed"] or (
                    rate_checked and abs(rate_error) > 1000.0 / fine_settings["nb0"] / 2):
                alias = 1000.0 / nb_record / 2.0
                if period > 1 and fine["passed"] and abs(abs(doppler_error) - alias) <= half_residual:
                    known["truth"] = ALIAS_REASON
                    print(f"gen_boc: the model shows the {alias:.0f} Hz alias in the {suffix} build")
                else:
                    print(f"gen_boc: the model misses the truth in the {suffix} build, choose another seed")
                    status = 1
            offset_chips = offset_error * siggen.CHIP_RATE / output
            tap_chips = (fine["tap"] - 1) / 2.0
            handovers[suffix] = {
                "centre": centre / rate, "doppler": fine["doppler_centre"] / 256.0, "rate": fine["rate"] / 65536.0,
                "code_error": min(abs(offset_chips - tap_chips), abs(offset_chips + tap_chips)),
                "switch": switch_samples(info["samples"][-1], depth, fine["b0"], nb_record if period > 1 else 1,
                                         dump_samples),
                "collect_end": info["samples"][-1]}
            expect[f"signal_{suffix}"] = signal_sequence
            expect[f"truth_edge_{suffix}"] = truth_edge
            expect[f"truth_doppler_centre_mhz_{suffix}"] = int(round(doppler_centre * 1000))
            expect[f"reference_{suffix}"] = reference
            expect[f"window_{suffix}"] = fine["window"]
            expect[f"collect_end_{suffix}"] = info["samples"][-1]
            expect[f"rate_checked_{suffix}"] = int(rate_checked)
        if signal_sequence < 0:
            print(f"gen_boc: no candidate of the signal in the {suffix} build")
            status = 1
            expect[f"signal_{suffix}"] = -1
        write_lines(os.path.join(out_dir, f"e2e_records_{suffix}.hex"), [f"{r:064x}" for r in records])
        write_lines(os.path.join(out_dir, f"boc_unsupported_{suffix}.hex"), [f"{r:064x}" for r in unsupported])
    expect["truth_rate_mhz"] = int(round(signal.rate_hz_s * 1000))
    expect["half_residual_mhz"] = int(round(1000.0 / (1 << fine_settings["log2_nf"]) / 2.0 * 1000))
    expect["dump_ms"] = 1
    expect["half_rate_bin_mhz"] = int(round(1000.0 / fine_settings["nb0"] / 2.0 * 1000))
    write_lines(os.path.join(out_dir, "boc_candidates.hex"), [f"{c['packed']:096x}" for c in candidates])

    # measurement epochs: truth and the bounds of the specification
    bound = track.bounds(signal.cn0_dbhz, loops["pll_bw"], loops["fll_bw"], loops["dll_bw"], period * 1e-3,
                         loops["spacing"])
    print(f"gen_boc: bounds carrier {bound['carrier_cycles']:.4f} cycle, code {bound['code_chips']:.4f} chip "
          f"plus the start error, Doppler {bound['doppler_hz']:.3f} Hz")
    expect["ticks"] = len(ticks)
    expect["handover_only"] = int(case.get("handover_only", False))
    carrier0 = signal.carrier_cycles(ticks[0] / rate)
    for index, tick in enumerate(ticks):
        t = tick / rate

        # The track loop starts at the switch after the collection, and the code NCO runs open in fine mode
        elapsed = (tick - expect.get("collect_end_hd", fine_start)) / rate
        code_tol = track.code_bound(bound["code_chips"], loops["start_error"], loops["dll_bw"], elapsed)
        expect[f"tick{index}"] = tick
        expect[f"tick{index}_code"] = track.code_units(float(signal.chips_at(np.array([t]))[0]), length)
        expect[f"tick{index}_code_tol"] = int(code_tol * 2 ** 32)
        expect[f"tick{index}_freq"] = track.signed(track.freq_word(signal.doppler_at(t), rate), 64)
        expect[f"tick{index}_freq_tol"] = int(bound["doppler_hz"] / rate * 2 ** 64)
        expect[f"tick{index}_carrier"] = int(round((signal.carrier_cycles(t) - carrier0) * 2 ** 32))
        expect[f"tick{index}_carrier_tol"] = int(2 * bound["carrier_cycles"] * 2 ** 32)
        print(f"gen_boc: epoch {index} at sample {tick}, {(tick - expect.get('collect_end_hd', 0)) / rate * 1e3:.1f} "
              f"ms after the collection, code bound {code_tol:.4f} chip")

    # loop coefficient set 0, which every fine start selects and the handover keeps
    coefficients = loop_set(rate, kind)
    print(f"gen_boc: loop set 0 PLL {loops['pll_bw']:g} Hz, FLL {loops['fll_bw']:g} Hz, DLL {loops['dll_bw']:g} Hz, "
          f"lock filter shift {loops['lock_shift']}, C/N0 window {1 << loops['cn0_window']} dumps, registers "
          + " ".join(f"{word & 0xFFFFFFFF:08x}" for word in coefficients))

    # lock and errors at the epochs that the loop model predicts from each build's handover
    for suffix, handover in handovers.items():
        handover["lag"] = {switch: (switch - handover["collect_end"]) / period_samples for switch in handover["switch"]}
        epoch_dumps = {switch: [tracking_dumps(tick, handover["collect_end"], handover["lag"][switch], period_samples)
                                for tick in build_ticks[suffix]] for switch in handover["switch"]}
        latest, doppler_worst, code_worst = predict_case(coefficients, rate, kind, signal.cn0_dbhz, handover, signal,
                                             suffix == "hd", epoch_dumps)
        lock_ms = latest * period
        if "sec_sync" in case:
            constant_ms = sec_constant_ms(case, len(signal.secondary), period_samples, rate)
            print(f"gen_boc: {suffix} symbols checked from {constant_ms:.0f} ms after the collection, predicted "
                  f"PLL lock {lock_ms:.0f} ms")
            if lock_ms + LOCK_MARGIN_MS > constant_ms:
                print(f"gen_boc: the checked symbols come less than {LOCK_MARGIN_MS:g} ms after the predicted lock "
                      f"in the {suffix} build, choose another seed or a later sec_check_ms")
                status = 1
        first_epoch_ms = (build_ticks[suffix][0] - handover["collect_end"]) / rate * 1e3
        code_tol = track.code_bound(bound["code_chips"], loops["start_error"], loops["dll_bw"],
                                    (build_ticks[suffix][-1] - expect.get("collect_end_hd", fine_start)) / rate)
        lags = ", ".join(f"{lag:g}" for lag in handover["lag"].values())
        print(f"gen_boc: {suffix} loop model from the handover (code error {handover['code_error']:.3f} chip, "
              f"{PREDICT_SEEDS} seeds, switch {lags} periods after the collection): PLL lock held from "
              f"{lock_ms:.0f} ms after the collection at the latest, at the epochs Doppler error up to {doppler_worst:.2f} "
              f"Hz (bound {bound['doppler_hz']:.2f}), code error up to {code_worst:.4f} chip (bound {code_tol:.4f})")
        expect[f"lock_predicted_ms_{suffix}"] = int(round(lock_ms))

        # A terrestrial handover of a fast rate leaves the start rate outside what the bounds assume
        if (suffix == target == "terr" and abs(signal.rate_hz_s) > 2.0 and doppler_worst > bound["doppler_hz"]
                and not case.get("handover_only")):
            known["meas_doppler"] = (
                f"the terrestrial build takes the {signal.rate_hz_s:+.0f} Hz/s rate as zero at the handover, outside "
                f"the 2 Hz/s start error that the measurement bounds assume, and its loop lags the rate by up to "
                f"{doppler_worst:.2f} Hz in the loop model at these epochs against the {bound['doppler_hz']:.2f} Hz "
                f"bound")
            print(f"gen_boc: {known['meas_doppler']}, so the Doppler check prints KNOWN")
        if case.get("handover_only"):
            print(f"gen_boc: {suffix} handover case, the run ends {first_epoch_ms:.1f} ms after the collection and "
                  f"checks the switch to track mode only")
        elif suffix == target and lock_ms + LOCK_MARGIN_MS > first_epoch_ms:
            print(f"gen_boc: the first epoch ({first_epoch_ms:.1f} ms) comes less than {LOCK_MARGIN_MS:g} ms after "
                  f"the predicted lock in the {suffix} build, move the epochs")
            status = 1
        if not case.get("handover_only"):
            settled = settled_ms(handover, signal, rate, loops, period)
            print(f"gen_boc: {suffix} loop settled on the handover errors {settled:.1f} ms after the collection, "
                  f"first epoch at {first_epoch_ms:.1f} ms")
            if suffix == target and settled > first_epoch_ms:
                print(f"gen_boc: the first epoch comes before the loop has settled in the {suffix} build, move the "
                      f"epochs")
                status = 1

    # register scripts
    setup = [(gen_top_acq.FE_CFG, 2 | gen_top_acq.FE_SHIFT << 4), (gen_top_acq.FE_IF_FREQ, if_word),
             (gen_top_acq.RS_CFG, rs_shift), (gen_top_acq.RS_SB_FREQ, 0), (gen_top_acq.RS_RATE, rs_rate),
             (gen_top_acq.HZ_TO_NCO, hz_to_nco & 0xFFFFFFFF), (gen_top_acq.HZ_TO_NCO + 4, hz_to_nco >> 32),
             (gen_top_acq.NOM_CODE_FREQ, nom_code_freq & 0xFFFFFFFF),
             (gen_top_acq.NOM_CODE_FREQ + 4, nom_code_freq >> 32)]
    setup += [(0x100 + 4 * k, value & 0xFFFFFFFF) for k, value in enumerate(coefficients)]
    if kind == "boc":
        setup += gen_top_acq.code_writes(code, False, 0)
        setup.append((gen_top_acq.CODE_LEN, length | 1 << 16))
        setup += gen_top_acq.secondary_writes(signal.secondary)
    else:
        setup += gen_top_acq.code_writes(code, False, signal.prn)
    setup += [(gen_top_acq.ACQ_RING + 0x00, gen_top_acq.ACQ_RING_BASE), (gen_top_acq.ACQ_RING + 0x04, 0),
              (gen_top_acq.ACQ_RING + 0x08, gen_top_acq.ACQ_RING_LOG2), (gen_top_acq.ACQ_RING + 0x14, 1)]
    gen_top_acq.write_apb(os.path.join(out_dir, "setup.apb"), setup)
    gen_top_acq.write_apb(os.path.join(out_dir, "capture.apb"), [(gen_top_acq.SNAP_CTRL, (1 << 31) | (words & 0x3FFF))])
    gen_top_acq.write_apb(os.path.join(out_dir, "search.apb"), cacq.register_writes(cfg))
    write_lines(os.path.join(out_dir, "samples.hex"), [f"{int(i) & 15:x} {int(q) & 15:x}" for i, q in zip(fe_i, fe_q)])
    write_lines(os.path.join(out_dir, "e2e_expect.txt"), [f"{key} {int(value)}" for key, value in expect.items()])
    write_lines(os.path.join(out_dir, "boc_known.txt"), [f"{check} {reason}" for check, reason in known.items()])
    if "sec_sync" in case:
        sec_sync_files(out_dir, case, signal, rate, ticks[-1], sec_phase)
    print(f"gen_boc: true code offset {true_offset:.2f} samples, {len(candidates)} candidates, "
          f"{target} epochs at {ticks}, about {count * STROBE_CYCLES / 1e6:.1f} M cycles, expectations in {out_dir}")
    return status


def sec_constant_ms(case, sec_len, period_samples, rate):
    """Time after the collection up to which the data stays constant: the sync search, and the PLL lock that
    the symbols checked after it need."""
    return max(SEC_SEARCH_PERIODS[sec_len] * period_samples / rate * 1e3, case["sec_check_ms"])


def sec_sync_signal(case, signal, rng, rate, collect_end, period_samples):
    """Secondary code at a random phase and data that stays constant until sec_constant_ms after the end of the
    collection, then random with a transition at each of the first two symbol edges. Returns the phase and the
    release sample, in the middle of the secondary period after sec_symbols more symbols."""
    sec_len = len(signal.secondary)
    sec_phase = int(rng.integers(0, sec_len))
    signal.code_phase_chips += sec_phase * len(signal.code)
    constant_s = sec_constant_ms(case, sec_len, period_samples, rate) * 1e-3
    last = int(np.floor(signal.chips_at(np.array([collect_end / rate + constant_s]))[0] / len(signal.code)))
    symbol = last // sec_len + 1
    bits = rng.integers(0, 2, size=symbol + 64)
    bits[:symbol] = bits[0]
    bits[symbol] = 1 - bits[0]
    bits[symbol + 1] = bits[0]
    signal.bits = bits
    release_period = (symbol + case["sec_symbols"]) * sec_len + sec_len // 2
    release = int(np.ceil(signal.time_of_chip(release_period * len(signal.code)) * rate))
    print(f"gen_boc: secondary code {''.join(str(int(c)) for c in signal.secondary)} at phase {sec_phase}, data "
          f"constant up to period {symbol * sec_len}, release in period {release_period}, "
          f"{(release - collect_end) / rate * 1e3:.1f} ms after the collection")
    return sec_phase, release


def sec_sync_files(out_dir, case, signal, rate, end, sec_phase):
    """Start sample and data bit of every secondary period of the run, and the sync settings."""
    sec_len = len(signal.secondary)
    length = len(signal.code)
    lines = []
    period = 0
    while True:
        sample = int(np.ceil(signal.time_of_chip(period * length) * rate))
        if sample > end:
            break
        lines.append(f"{sample} {signal.bit_at_period(period)}")
        period += sec_len
    write_lines(os.path.join(out_dir, "sec_truth.txt"), lines)
    samples = sec_len * length / siggen.CHIP_RATE * rate
    amplitude = 3.5 * np.sqrt(2.0 * 10.0 ** (signal.cn0_dbhz / 10.0) / rate)
    sync_word = SEC_SYNC_WORDS[sec_len]
    nominal = int(amplitude * 2.0 * 31.0 / 2 ** gen_top_acq.FE_SHIFT * 15.0 * samples) >> (sync_word >> 8 & 0xF)
    write_lines(os.path.join(out_dir, "sec_expect.txt"),
                [f"sync_word {sync_word}", f"sec_len {sec_len}", f"sec_phase {sec_phase}",
                 f"symbol_nominal {nominal}", f"symbols {case['sec_symbols']}", f"release {end}"])
    print(f"gen_boc: {len(lines)} secondary periods to sample {end}, nominal soft symbol {nominal}")


def tracking_dumps(tick, collect_end, lag, period_samples):
    """Index of the last whole track-mode dump before a tick, for a switch `lag` code periods after the
    collection."""
    if lag == int(lag):
        return int((tick - collect_end) // period_samples) - int(lag) - 1
    return int((tick - collect_end - lag * period_samples) // period_samples) - 1


def switch_samples(collect_end, depth, edge, symbol, dump_samples):
    """Samples of the code-period boundaries where the track mode can begin. Dump n starts a code period when
    n = edge (mod symbol), and the handover takes one of the dumps after R(depth-1) and the boundary after it."""
    boundaries = set()
    for wait in SWITCH_DUMPS:
        first = depth + wait
        boundary = first + (edge - first) % symbol
        boundaries.add(collect_end + (boundary - depth) * dump_samples)
    return sorted(boundaries)


def grid_around(doppler_hz, step_hz, count, bin_hz):
    """Doppler hypotheses on a half-bin grid around a frequency, in bin units and in 2^-8 Hz."""
    start_hz = round((doppler_hz - step_hz * (count // 2)) / step_hz) * step_hz
    return dict(dop_start=round(start_hz / bin_hz * 65536), dop_step=round(step_hz / bin_hz * 65536),
                dop_count=count, dop_start_hz=round(start_hz * 256), dop_step_hz=round(step_hz * 256))


def main(out_dir, name, target="hd"):
    if name not in CASES:
        print(f"gen_boc: unknown test {name}")
        return 1
    return build(out_dir, name, CASES[name], target)


if __name__ == "__main__":
    sys.exit(main(sys.argv[1], sys.argv[2], "terr" if "--terrestrial" in sys.argv[3:] else "hd"))
