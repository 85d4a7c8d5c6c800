#!/usr/bin/env python3
"""Vectors of the top-level tracking tests"""

import math
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "loop"))
sys.path.insert(0, os.path.join(HERE, "..", "trk"))

from itz_model import fe, siggen, track  # noqa: E402
import loop_model  # noqa: E402
import trk_model  # noqa: E402

# Register offsets
FE_CFG = 0x020
FE_IF_FREQ = 0x024
NOM_CODE_FREQ = 0x0C4
SYNC_CFG = 0x0F0
COEF_SET = 0x100
CODE_SLOT = 0x200
CODE_DATA = 0x204
CODE_LEN = 0x208
CODE_GEN = 0x20C
CODE_SEC_LEN = 0x210
CODE_SEC0 = 0x214
OWN_CLAIM = 0xF00

MODE_TRACK = 2
MODE_HOLD = 3
SPACING = 0x8040
SPACING_CHIPS = 1.0

# Input quantization: FE_CFG bit mode, requantization shift, noise in input LSB
QUANT = {2: (0, 4, 1.0), 3: (1, 6, 2.0), 4: (2, 7, 3.5)}

# Signals: PRN, Doppler (Hz), rate (Hz/s), C/N0 (dB-Hz)
SIGNALS = [(5, 2500.0, 40.0, 49.0), (12, -1200.0, -25.0, 47.0), (19, 400.0, 60.0, 50.0), (26, -3100.0, -10.0, 48.0),
           (8, 1700.0, 15.0, 48.0), (31, -2200.0, 30.0, 49.0), (2, 3300.0, -35.0, 48.0), (15, -400.0, 20.0, 47.0),
           (23, 1100.0, 25.0, 35.0)]

# Start errors of the host starts
ERRORS = [dict(carrier_cycles=0.02, doppler_hz=0.3, rate_hz_s=1.0, code_chips=0.02),
          dict(carrier_cycles=-0.03, doppler_hz=-0.4, rate_hz_s=-1.5, code_chips=-0.015),
          dict(carrier_cycles=0.01, doppler_hz=0.2, rate_hz_s=2.0, code_chips=0.01),
          dict(carrier_cycles=-0.02, doppler_hz=-0.2, rate_hz_s=-1.0, code_chips=-0.02)]

# Loop bandwidths (Hz) and integration of coefficient set 0
LOOP = dict(pll_bw=30.0, fll_bw=5.0, dll_bw=5.0, t=0.001)

# BOC(1,1) memory code: 4,092 chips (4 ms), 25-chip secondary code, narrow spacing of 0.25 chip
BOC_LEN = 4092
BOC_SEC_LEN = 25
BOC_SPACING = 0x4010
BOC_SPACING_CHIPS = 0.25
# A chip is exactly eight samples at 8.184 Msps, so the narrow DLL sees flat steps of 1/8 chip that only the code
# Doppler moves. The Doppler of 2,900 Hz slides the samples by a step every 66 ms.
BOC_SIGNAL = (2900.0, 15.0, 48.0)
# Largest code error of a coarse cell: half a sample at 4.096 Msps
BOC_ERRORS = dict(carrier_cycles=0.02, doppler_hz=0.3, rate_hz_s=1.0, code_chips=0.125)

# Test settings. The 8.184 Msps cases strobe every 12 cycles instead of every 52, because tracking does not
# depend on the strobe cadence. The CI cases run 7.1 to 26 ms (track_commit_race 34 ms) with a 30 Hz PLL, a
# 5 Hz DLL and C/N0 of 47 to 50 dB-Hz, so lock comes within about 4 ms. An epoch that needs PLL lock comes
# LOCK_MARGIN_UPDATES updates after the latest lock of the loop model over LOCK_SEEDS seeds (lock_rule).
# track_lock_r8_short has an 80 Hz PLL, so that its last epoch comes after 1 / B_p. The 32.736 Msps case
# strobes at the real rate. The cases of make test-long run 35 to 152 ms.
CASES = {
    "track_lock_r8": dict(rate=8.184e6, bits=4, seed=21, signals=[0, 1, 2, 3], channels=[3, 17, 30, 46],
                          run_ms=48.0, epochs_ms=[10.0, 20.0, 30.0, 40.0], nav=True, strobe=12.0),
    "track_lock_r8_short": dict(rate=8.184e6, bits=4, seed=21, signals=[0, 1, 2, 3], channels=[3, 17, 30, 46],
                                run_ms=14.0, epochs_ms=[6.5, 13.0], nav=False, strobe=12.0, pll_bw=80.0),
    "track_lock_r32": dict(rate=32.736e6, bits=2, seed=22, signals=[0, 2, 3], channels=[1, 24, 47],
                           run_ms=7.1, epochs_ms=[5.8, 6.2, 6.6], nav=False, strobe=425.0 / 32.736),
    "track_code_wrap": dict(rate=8.184e6, bits=3, seed=23, signals=[1, 4], channels=[6, 33], run_ms=44.0,
                            nav=False, strobe=12.0, hold=True, first_edge_ms=0.5),
    "track_code_wrap_short": dict(rate=8.184e6, bits=3, seed=23, signals=[1, 4], channels=[6, 33], run_ms=13.0,
                                  nav=False, strobe=12.0, hold=True, no_data=True, code_len=256),
    "track_stop": dict(rate=8.184e6, bits=4, seed=24, signals=[0, 1, 2, 3, 4, 5], channels=[2, 9, 15, 28, 36, 44],
                       run_ms=12.4, epochs_ms=[11.3, 11.9], nav=False, strobe=12.0, aligned=True),
    "track_reassign": dict(rate=8.184e6, bits=4, seed=25, signals=[0, 1, 2, 3, 4, 5, 6, 7],
                           channels=[2, 9, 15, 28, 36, 44], run_ms=12.4, epochs_ms=[11.3, 11.9], nav=False,
                           strobe=12.0, aligned=True),
    "track_commit_len": dict(rate=8.184e6, bits=4, seed=26, signals=[2, 5], channels=[9, 40], run_ms=50.5,
                             epochs_ms=[6.0, 31.5, 47.5], nav=False, strobe=12.0, pll_bw=10.0, no_data=True,
                             commit_len=20),
    "track_commit_len_short": dict(rate=8.184e6, bits=4, seed=26, signals=[2, 5], channels=[9, 40], run_ms=17.5,
                                   epochs_ms=[6.0, 12.0, 16.5], nav=False, strobe=12.0, pll_bw=10.0,
                                   no_data=True, commit_len=4, commit_ms=6.5),
    "track_commit_race": dict(rate=8.184e6, bits=4, seed=27, signals=[3], channels=[12], run_ms=34.0, nav=False,
                              strobe=12.0),
    "track_boc_lock": dict(rate=8.184e6, bits=4, seed=28, signals=[0], channels=[21], run_ms=152.0,
                           epochs_ms=[110.0, 130.0, 145.0], nav=False, strobe=12.0, pll_bw=15.0, boc=True),
    "track_boc_lock_short": dict(rate=8.184e6, bits=4, seed=28, signals=[0], channels=[21], run_ms=26.0,
                                 epochs_ms=[21.0, 24.0, 25.0], nav=False, strobe=12.0, pll_bw=15.0, boc=True,
                                 cn0_window_log2=2),
    "track_code_step": dict(rate=8.184e6, bits=4, seed=29, signals=[4, 6], channels=[11, 38], run_ms=12.5,
                            epochs_ms=[2.6, 5.6, 7.6, 11.6], nav=False, strobe=12.0, code_step=True),
    "track_cn0_35": dict(rate=8.184e6, bits=4, seed=31, signals=[8], channels=[27], run_ms=35.0,
                         epochs_ms=[33.6, 34.4], nav=False, strobe=12.0, lock_threshold=9830, lock_shift=3,
                         flags=True),
    "track_code_step_fwd": dict(rate=8.184e6, bits=4, seed=32, signals=[4, 6], channels=[14, 35], run_ms=12.5,
                                epochs_ms=[2.6, 5.6, 9.4, 11.6], nav=False, strobe=12.0, code_step=True,
                                step_forward=True, int_len=2, no_data=True),
    "track_lock_latch": dict(rate=8.184e6, bits=4, seed=34, signals=[0, 1, 2, 3], channels=[5, 20, 33, 42],
                             run_ms=36.0, nav=False, strobe=12.0, lock_latch=True),
    "track_lock_latch_short": dict(rate=8.184e6, bits=4, seed=34, signals=[0, 1, 2, 3], channels=[5, 20, 33, 42],
                                   run_ms=12.0, nav=False, strobe=12.0, lock_latch=True,
                                   cn0_window_log2=3),
}

START_MS = 0.25
BLOCK = 512
# Stop and restart cases: the aligned dump batch, the restart sample
BATCH_MS = 3.5
RESTART_MS = 5.5
# Commit of the integration length
COMMIT_MS = 6.5
# First bit edge with a transition, after PLL lock is expected
FIRST_EDGE_MS = 5.5
# Code phase step case: the first channel starts 0.3 chip ahead and a host commit steps it back by that much, the
# second starts 0.75 chip ahead on set 1 with bump-jumping after 2 updates, so the loop steps it back by 0.5 chip
STEP_START_CHIPS = (0.3, 0.75)
STEP_COMMIT_MS = 4.5
STEP_BUMP = 2
# Code bound after the host step, which leaves at most the part of the start error the DLL removed before it
STEP_RESIDUAL_CHIPS = 0.05
# Forward step case: the first channel starts 0.06 chip ahead and a host commit steps it forward by one period
# less that much, which takes the chip past the next period end when the code fraction at the boundary is at
# least 0.06 chip
STEP_FORWARD_CHIPS = 0.06
# Lock latch case: epochs this far into the sample block of a status change, which leaves the loop engine time to
# answer the dump before the lane reaches S_e, and the fewest epochs at which the status at S_e differs from the
# status when the record is built
LATCH_BLOCK_OFFSET = 470
LATCH_CHANGE_LIMIT = 260
LATCH_MIN_EPOCHS = 3
# Lock rule of the cases that need PLL lock at every epoch: noise seeds of the behavioral loop model, and the
# updates by which an epoch must follow the latest lock over them
LOCK_SEEDS = 200
LOCK_MARGIN_UPDATES = 2


def ms_sample(ms, rate):
    return int(round(ms * 1e-3 * rate))


def boc_signal(case, rng):
    """Pilot with a BOC(1,1) memory code and a secondary code, no data."""
    doppler, dop_rate, cn0 = BOC_SIGNAL
    code = siggen.memory_code(BOC_LEN, case["seed"])
    secondary = siggen.memory_code(BOC_SEC_LEN, case["seed"] + 1)
    signal = siggen.Signal(code, doppler_hz=doppler, rate_hz_s=dop_rate, code_phase_chips=float(rng.uniform(0, BOC_LEN)),
                           carrier_phase_cycles=float(rng.uniform()), cn0_dbhz=cn0, boc=True, secondary=secondary)
    signal.prn = 0
    return signal


def code_length(case):
    return BOC_LEN if case.get("boc") else case.get("code_len", 1023)


def integration(case):
    return 4e-3 if case.get("boc") else LOOP["t"] * case.get("int_len", 1)


def spacing_chips(case):
    return BOC_SPACING_CHIPS if case.get("boc") else SPACING_CHIPS


def secondary_mask(signal):
    return sum(int(chip) << k for k, chip in enumerate(signal.secondary))


def slot_writes(slot, signal):
    """Code slot load: G2 state of a C/A code, or the chips, length, subcarrier and secondary code."""
    if not signal.boc and not getattr(signal, "memory", False):
        return [(CODE_SLOT, slot), (CODE_GEN, 1 << 31 | siggen.g2_state_word(siggen.g2_initial_state(signal.prn)))]
    writes = [(CODE_SLOT, slot)]
    chips = [int(c) for c in signal.code]
    for word in range(len(chips) // 32 + (1 if len(chips) % 32 else 0)):
        writes.append((CODE_DATA, sum(chips[32 * word + k] << k for k in range(32) if 32 * word + k < len(chips))))
    writes.append((CODE_LEN, len(chips) | int(signal.boc) << 16))
    if signal.secondary is None:
        return writes
    mask = secondary_mask(signal)
    writes += [(CODE_SEC_LEN, len(signal.secondary))]
    writes += [(CODE_SEC0 + 4 * k, (mask >> (32 * k)) & track.M32) for k in range(4)]
    return writes


def make_signals(case, rng):
    rate = case["rate"]
    if case.get("boc"):
        return [boc_signal(case, rng)]
    signals = []
    for order, index in enumerate(case["signals"]):
        prn, doppler, dop_rate, cn0 = SIGNALS[index]
        if case.get("hold"):
            dop_rate = 0.0
        # A short memory code ends its 20-period integrations sooner than the C/A code
        code = siggen.memory_code(case["code_len"], case["seed"] + order) if "code_len" in case else siggen.ca_code(prn)
        if case.get("aligned"):
            # Put every code period boundary near one sample, so the dumps of all channels meet in one block
            code_phase = (1023.0 - 0.2 * order) % 1023.0
        else:
            code_phase = float(rng.uniform(0, 1023))
        signal = siggen.Signal(code, doppler_hz=doppler, rate_hz_s=dop_rate, code_phase_chips=code_phase,
                               carrier_phase_cycles=float(rng.uniform()), cn0_dbhz=cn0)
        signal.memory = "code_len" in case
        if not case.get("no_data"):
            # Bit edge at the first code period after FIRST_EDGE_MS, with transitions at the first two edges
            period = int(math.floor(signal.chips_at(case.get("first_edge_ms", FIRST_EDGE_MS) * 1e-3) / 1023.0)) + 1
            signal.bit_offset_periods = (siggen.BIT_PERIODS - period % siggen.BIT_PERIODS) % siggen.BIT_PERIODS
            bits = rng.integers(0, 2, size=16)
            bits[1] = 1 - bits[0]
            bits[2] = 1 - bits[1]
            signal.bits = bits
        signal.prn = prn
        signals.append(signal)
    return signals


def apb_lines(writes):
    return "".join(f"{address:04x} {data & 0xFFFFFFFF:08x}\n" for address, data in writes)


def coefficient_writes(rate, case, coef_set=0, lock_shift=2, bump=0):
    pll_bw = case.get("pll_bw", LOOP["pll_bw"])
    boc = bool(case.get("boc"))
    regs = loop_model.loop_coefficients(rate, integration(case), pll_bw=pll_bw, fll_bw=LOOP["fll_bw"],
                                        dll_bw=LOOP["dll_bw"], spacing=spacing_chips(case), boc=boc,
                                        period_ms=4 if boc else 1)
    # Slip at 1/8 cycle, code lock at 35 dB-Hz, PLL lock at 0.5. C/N0 over 16 dumps unless the case sets its
    # window, lock filter shift 2
    regs[6] = (32 << 24) | (35 << 16) | case.get("lock_threshold", 16384)
    regs[7] = (case.get("lock_shift", lock_shift) << 4) | case.get("cn0_window_log2", 4)
    if boc:
        # Bump-jumping after 4 dumps, the BOC spacing for a handover
        regs[7] |= 4 << 8 | BOC_SPACING << 16
    regs[7] |= bump << 8
    return [(COEF_SET + 0x20 * coef_set + 4 * k, value) for k, value in enumerate(regs)]


def measurement_lines(channels, epochs, case, rate, bound_of, exact):
    """Truth with bounds and the model's record words. Before the loops settle only continuity is bounded."""
    lines = []
    pll_bw = case.get("pll_bw", LOOP["pll_bw"])
    for index, sample in enumerate(epochs):
        lines.append(f"epoch {index} {sample}\n")
        for channel in channels(sample):
            code, carrier, freq = channel.expected(sample)
            elapsed = (sample - channel.start) / rate
            bound = dict(bound_of(channel, sample))
            bound["code_chips"] = track.code_bound(bound["code_chips"], channel.errors.get("code_chips", 0.0),
                                                   LOOP["dll_bw"], elapsed)
            if elapsed < 1.0 / pll_bw:
                bound = {"carrier_cycles": max(0.25, bound["carrier_cycles"]),
                         "code_chips": max(0.25, bound["code_chips"]), "doppler_hz": max(25.0, bound["doppler_hz"])}
            code_tol, carrier_tol, freq_tol = track.tolerance_words(bound, rate)
            model = exact(channel).get(sample)
            model_words = f" {model[0]:x} {model[1]:x} {model[2]:x}" if model else ""
            lines.append(f"meas {index} {channel.number} {code:x} {code_tol:x} {carrier:x} {carrier_tol:x} "
                         f"{freq:x} {freq_tol:x}{model_words}\n")
    return lines


def main(out_dir, name):
    if name not in CASES:
        print(f"gen_track: test {name} needs no vectors")
        return 0
    case = CASES[name]
    rate = case["rate"]
    rng = np.random.default_rng(case["seed"])
    signals = make_signals(case, rng)
    bits_mode, fe_shift, noise_lsb = QUANT[case["bits"]]
    if_hz_word = track.if_word(0.6e6, rate)
    if_hz = if_hz_word * rate / 2.0 ** 32
    run_samples = ms_sample(case["run_ms"], rate)
    start = ms_sample(START_MS, rate)
    print(f"gen_track: {name}, {rate / 1e6:.3f} Msps, {case['bits']}-bit input, {len(signals)} signals, "
          f"{run_samples} samples")

    # Samples in pieces to bound the memory
    packed = []
    with open(os.path.join(out_dir, "samples.txt"), "w") as handle:
        piece = 1 << 18
        for first in range(0, run_samples, piece):
            count = min(piece, run_samples - first)
            fe_i, fe_q, _ = siggen.generate(signals, rate, count, bits=case["bits"], if_hz=if_hz,
                                            seed=case["seed"], noise_lsb=noise_lsb, start=first)
            handle.write("".join(f"{i & 15:x} {q & 15:x}\n" for i, q in zip(fe_i, fe_q)))
            packed.append(front_end_samples(fe_i, fe_q, case, if_hz_word, first))
            if first == 0:
                out = fe.front_end(fe_i[:65536], fe_q[:65536], bits_mode, fe_shift, if_hz_word)
                print(f"gen_track: front-end output rms {out.std():.2f}, peak {np.abs(out).max()}")

    samples = np.concatenate(packed)
    # The terrestrial testbench runs this generator in its own folder
    high_dynamic = os.path.basename(os.path.dirname(os.path.abspath(out_dir))) != "top_terr"

    # Global setup, one code slot per signal
    nominal = track.nominal_code_freq(rate)
    soft_shift = 6 if rate < 16e6 else 8
    setup = [(FE_CFG, bits_mode | fe_shift << 4), (FE_IF_FREQ, if_hz_word),
             (NOM_CODE_FREQ, nominal & track.M32), (NOM_CODE_FREQ + 4, nominal >> 32),
             (SYNC_CFG, 1 | 1 << 6 | soft_shift << 8)]
    setup += coefficient_writes(rate, case)
    setup += coefficient_writes(rate, case, coef_set=1, lock_shift=1, bump=STEP_BUMP if case.get("code_step") else 0)
    for slot, signal in enumerate(signals, start=1):
        setup += slot_writes(slot, signal)
    claim = sum(1 << ch for ch in case["channels"])
    setup += [(OWN_CLAIM, claim & track.M32), (OWN_CLAIM + 4, claim >> 32)]
    with open(os.path.join(out_dir, "setup.apb"), "w") as handle:
        handle.write(apb_lines(setup))

    # Host starts
    hold = case.get("hold", False)
    channels = []
    starts = []
    for order, number in enumerate(case["channels"]):
        errors = {} if hold else BOC_ERRORS if case.get("boc") else ERRORS[order % len(ERRORS)]
        if case.get("code_step"):
            errors = dict(errors, code_chips=STEP_START_CHIPS[order])
            if case.get("step_forward") and order == 0:
                errors = dict(errors, code_chips=STEP_FORWARD_CHIPS)
        signal = signals[order]
        first = start
        if hold and case.get("no_data"):
            # Hold at the true terms from the first code period end after the start
            probe = track.Channel(number, signal, order + 1, rate, 0, {})
            first = probe.boundary_sample(probe.period_at(start) + 1)
        elif hold:
            # Hold at the true terms from a bit edge, so 20 ms integrations keep whole bits
            edge = [s for s, _ in track.Channel(number, signal, order + 1, rate, 0, {}).bit_edges(1, run_samples)]
            first = edge[0]
        channel = track.Channel(number, signal, order + 1, rate, first, errors)
        channels.append(channel)
        if hold:
            code_freq = track.code_freq_word(signal.chip_rate * (1.0 + signal.doppler_hz / siggen.L1_HZ), rate)
            starts += channel.start_registers(MODE_HOLD, 20, SPACING, 1, code_freq=code_freq)
        else:
            coef_set = order if case.get("code_step") else 0
            starts += channel.start_registers(MODE_TRACK, case.get("int_len", 1),
                                              BOC_SPACING if case.get("boc") else SPACING, coef_set)
    with open(os.path.join(out_dir, "start.apb"), "w") as handle:
        handle.write(apb_lines(starts))

    lines = [f"param rate_sps {int(rate)}\n", f"param strobe_milli {int(round(case['strobe'] * 1000))}\n", f"param run_samples {run_samples}\n",
             f"param nav {int(case['nav'])}\n", f"param channels {len(channels)}\n",
             f"param start {start}\n", f"param code_len {code_length(case)}\n"]
    for channel in channels:
        lines.append(f"chan {channel.number} {channel.signal.prn} {channel.slot} {channel.start}\n")
        print(f"gen_track: channel {channel.number} PRN {channel.signal.prn} Doppler {channel.signal.doppler_hz} Hz "
              f"rate {channel.signal.rate_hz_s} Hz/s C/N0 {channel.signal.cn0_dbhz} dB-Hz, start {channel.start}")

    def bound_of(channel, sample=0):
        if case.get("code_step") and sample < step_applied.get(channel.number, 0):
            # Before its step a channel still carries its start code error
            return {"carrier_cycles": 0.5, "code_chips": 0.25 + channel.errors["code_chips"], "doppler_hz": 50.0}
        if case.get("code_step") and channel is channels[0]:
            return dict(track.bounds(channel.signal.cn0_dbhz, LOOP["pll_bw"], LOOP["fll_bw"], LOOP["dll_bw"],
                                     integration(case), spacing_chips(case)), code_chips=STEP_RESIDUAL_CHIPS)
        if "commit_len" in case and channel is channels[0] and sample > commit_sample:
            # The set is made for 1 ms, so after the length-only commit only continuity is bounded: no slipped
            # cycle, the code phase kept, and the frequency within the pull of the proportional term
            return {"carrier_cycles": 0.125, "code_chips": 0.1, "doppler_hz": 10.0}
        return track.bounds(channel.signal.cn0_dbhz, case.get("pll_bw", LOOP["pll_bw"]), LOOP["fll_bw"],
                            LOOP["dll_bw"], integration(case), spacing_chips(case))

    step_applied = {}
    commit_sample = ms_sample(case.get("commit_ms", COMMIT_MS), rate)
    for channel in channels:
        bound = bound_of(channel)
        print(f"gen_track: channel {channel.number} bounds carrier {bound['carrier_cycles']:.4f} cycle, code "
              f"{bound['code_chips']:.4f} chip, Doppler {bound['doppler_hz']:.3f} Hz")

    if hold:
        lines += code_wrap_lines(channels, rate, run_samples)
    elif case.get("aligned"):
        restart, status = restart_lines(name, case, channels, signals, rate, bound_of, out_dir, samples, high_dynamic)
        if status:
            return 1
        lines += restart
    else:
        epochs = [epoch_sample(ms, rate, k) for k, ms in enumerate(case.get("epochs_ms", []))]
        if case.get("lock_latch"):
            epochs = lock_latch_epochs(samples, case, starts, channels, high_dynamic, run_samples)
            if not epochs:
                return 1
        # The commit's boundary is known only in the run, so the committed channel is modelled up to it
        exact = {}
        step_commit = code_step_commit(channels[0], rate, case) if case.get("code_step") else None
        for order, channel in enumerate(channels):
            modelled = [sample for sample in epochs
                        if "commit_len" not in case or channel is not channels[0] or sample < commit_sample]
            coef_set = order if case.get("code_step") else 0
            commit = step_commit if order == 0 else None
            result = replay(samples, case, starts, channel, modelled, high_dynamic, coef_set, commit) if modelled else Latches()
            exact[channel.number] = result
            report_replay(channel, result, epochs, rate)
            if case.get("code_step"):
                step_applied[channel.number] = result.steps[0] if result.steps else run_samples
        if case.get("code_step"):
            if len(exact[channels[0].number].steps) != 1 or not exact[channels[1].number].steps:
                print("gen_track: the model shows no host step on the first channel or no jump on the second")
                return 1
            if case.get("step_forward") and exact[channels[0].number].forward != exact[channels[0].number].steps:
                print("gen_track: the host step of the model does not pass the next period end")
                return 1
            if not step_dumps_whole(channels, exact, rate, case):
                return 1
            lines += code_step_lines(channels[0], step_commit, exact[channels[0].number])
            lines += dump_lines(channels, exact, rate, case)
        if case.get("flags"):
            # The accuracy bounds hold only for a channel that reports PLL lock
            for channel in channels:
                for epoch in epochs:
                    status = held_status(exact[channel.number], epoch)
                    if not status or not status[-1] >> 3 & 1:
                        print(f"gen_track: channel {channel.number} has no PLL lock in the model at epoch {epoch}")
                        return 1
        if case.get("code_step") or case.get("flags") or case.get("lock_latch"):
            lines += flag_lines(channels, epochs, exact)
            if case.get("flags"):
                # Print the rule for a case whose run compares lock with the closed-loop model, without
                # stopping on it
                lock_rule(name, case, channels, epochs, rate, high_dynamic, checked=False)
        elif epochs:
            # The other cases need PLL lock at every epoch, and the committed channel at its commit, up to which
            # it is modelled
            points, until = epochs, None
            if "commit_len" in case:
                points, until = sorted(epochs + [commit_sample]), {channels[0].number: commit_sample}
            if lock_rule(name, case, channels, points, rate, high_dynamic, until):
                return 1
        if case.get("lock_latch"):
            write_held(out_dir, channels, epochs, exact)
        lines += measurement_lines(lambda sample: channels, epochs, case, rate, bound_of,
                                   lambda channel: exact[channel.number])
        if case["nav"]:
            stop = ms_sample(case["run_ms"] - 1.0, rate)
            lines.append(f"param stop_sample {stop}\n")
            for channel in channels:
                for sample, bit in channel.bit_edges(channel.start, stop):
                    lines.append(f"edge {channel.number} {sample} {bit}\n")
        if "commit_len" in case:
            lines.append(f"param commit_sample {commit_sample}\n")
            lines.append(f"param commit_len {case['commit_len']}\n")
            channel = channels[0]
            for period in range(channel.period_at(commit_sample), channel.period_at(run_samples) + 1):
                lines.append(f"boundary {channel.number} {channel.boundary_sample(period)}\n")

    with open(os.path.join(out_dir, "track.txt"), "w") as handle:
        handle.write("".join(lines))
    print(f"gen_track: {len(lines)} lines of expectations")
    return 0


class StartPhase(np.random.Generator):
    """Noise generator whose first uniform draw is a given value."""

    def __init__(self, seed, value):
        super().__init__(np.random.PCG64(seed))
        self.value = value

    def uniform(self, *args, **kwargs):
        value, self.value = self.value, None
        return super().uniform(*args, **kwargs) if value is None else value


def lock_rule(name, case, channels, epochs, rate, high_dynamic, until=None, checked=True):
    """Latest PLL lock of the behavioral loop model of gen_boc over LOCK_SEEDS seeds from each channel's start
    errors. Returns 1 when an epoch (or another sample that needs lock) comes less than LOCK_MARGIN_UPDATES updates
    after it, unless the rule is only printed (checked False)."""
    import gen_boc  # noqa: E402
    boc = bool(case.get("boc"))
    update_ms = integration(case) * 1e3
    coefficients = [value for _, value in coefficient_writes(rate, case)[:8]]
    status = 0
    for channel in channels:
        last = until.get(channel.number, max(epochs)) if until else max(epochs)
        modelled = [epoch for epoch in epochs if epoch <= last]
        if not modelled:
            continue
        updates = int(math.ceil((last - channel.start) / rate * 1e3 / update_ms)) + 1
        errors = channel.errors
        latest = 0
        for seed in range(1, LOCK_SEEDS + 1):
            # The model draws the start carrier phase first, so the generator hands it the start error instead
            # of a random phase
            history = gen_boc.predict_tracking(coefficients, rate, "boc" if boc else "ca", channel.signal.cn0_dbhz,
                                               errors.get("doppler_hz", 0.0), channel.signal.rate_hz_s,
                                               channel.start_rate, errors.get("code_chips", 0.0), updates,
                                               StartPhase(seed, errors.get("carrier_cycles", 0.0) % 1.0),
                                               high_dynamic)
            unlocked = [update for update, entry in enumerate(history) if not entry[1]]
            latest = max(latest, unlocked[-1] + 1 if unlocked else 0)
        # The first update of a run ends at the first period end after the start
        period = channel.period_at(channel.start) + 1 + (latest + LOCK_MARGIN_UPDATES) * case.get("int_len", 1)
        locked_ms = channel.boundary_sample(period) / rate * 1e3
        first_ms = min(modelled) / rate * 1e3
        print(f"gen_track: {name} channel {channel.number} loop model over {LOCK_SEEDS} seeds: PLL lock held from "
              f"update {latest} at the latest, {locked_ms:.2f} ms with the margin, first epoch at {first_ms:.2f} ms")
        if locked_ms > first_ms and not checked:
            print(f"gen_track: the first epoch of {name} comes less than {LOCK_MARGIN_UPDATES} updates after the "
                  f"model's lock on channel {channel.number}, not checked because the run compares lock with the "
                  f"closed-loop model")
        elif locked_ms > first_ms:
            print(f"gen_track: the first epoch of {name} comes less than {LOCK_MARGIN_UPDATES} updates after the "
                  f"model's lock on channel {channel.number}, move it")
            status = 1
    return status


def epoch_sample(ms, rate, index):
    """Epoch sample near a time, at a different place in its sample block each time."""
    sample = ms_sample(ms, rate)
    return sample - sample % BLOCK + (37 + 131 * index) % BLOCK


def code_wrap_lines(channels, rate, run_samples):
    """Epochs one sample before, at and after code period ends inside 20 ms integrations."""
    epochs = []
    for order, channel in enumerate(channels):
        first_period = channel.period_at(channel.start)
        for step, offset in enumerate(range(3 + order, 40, 4)):
            boundary = channel.boundary_sample(first_period + offset)
            if boundary < run_samples - 4096:
                epochs.append(boundary + (-1, 0, 1)[step % 3])
    epochs.sort()
    gap = min(b - a for a, b in zip(epochs, epochs[1:]))
    print(f"gen_track: {len(epochs)} epochs next to code period ends, at least {gap} samples apart")
    lines = [f"epoch {index} {sample}\n" for index, sample in enumerate(epochs)]
    lock_check = max(channel.boundary_sample(channel.period_at(channel.start) + 40) for channel in channels) + 2048
    lines.append(f"param lock_check_sample {lock_check}\n")
    # Exact hold-mode NCO terms of each channel
    for channel in channels:
        signal = channel.signal
        carr = track.freq_word(channel.start_doppler, rate)
        code_freq = track.code_freq_word(signal.chip_rate * (1.0 + signal.doppler_hz / siggen.L1_HZ), rate)
        lines.append(f"hold {channel.number} {channel.start} {channel.start_code:x} {channel.start_phase:x} "
                     f"{carr:x} {code_freq:x}\n")
    return lines


def restart_lines(name, case, channels, signals, rate, bound_of, out_dir, samples, high_dynamic):
    """Restart plan of the stop and reassign cases, the expectations after it and the verdict of the lock rule."""
    restart = ms_sample(RESTART_MS, rate)
    lines = [f"param batch_sample {ms_sample(BATCH_MS, rate)}\n", f"param restart_sample {restart}\n"]
    after = []
    writes = []
    for order, channel in enumerate(channels):
        if name == "track_reassign":
            # Every channel moves to another signal, two of them to signals no channel tracked before
            source = (order + 2) % len(signals)
        else:
            source = order
        signal = signals[source]
        moved = track.Channel(channel.number, signal, source + 1, rate, restart, ERRORS[(order + 1) % len(ERRORS)])
        after.append(moved)
        writes += moved.start_registers(MODE_TRACK, 1, SPACING, 0)
        lines.append(f"restart {moved.number} {signal.prn} {moved.slot} {restart}\n")
    with open(os.path.join(out_dir, "restart.apb"), "w") as handle:
        handle.write(apb_lines(writes))
    epochs = [epoch_sample(ms, rate, k) for k, ms in enumerate(case["epochs_ms"])]
    exact = {channel.number: replay(samples, case, writes, channel, epochs, high_dynamic) for channel in after}
    lines += measurement_lines(lambda sample: after, epochs, case, rate, bound_of,
                               lambda channel: exact[channel.number])
    return lines, lock_rule(name, case, after, epochs, rate, high_dynamic)


def front_end_samples(fe_i, fe_q, case, if_hz_word, first_index):
    """Front-end output packed as the tracking model reads it (I in the upper nibble)."""
    bits_mode, fe_shift, _ = QUANT[case["bits"]]
    out = fe.front_end(fe_i, fe_q, bits_mode, fe_shift, if_hz_word, first_index)
    return ((out[:, 0] & 15) << 4 | (out[:, 1] & 15)).astype(np.int64)


class Latches(dict):
    """Latched record words by epoch sample, with the loop status of each dump and the boundaries of code steps."""

    def __init__(self):
        super().__init__()
        self.status = []
        self.steps = []
        self.forward = []
        self.commit_at = None


def code_step_commit(channel, rate, case):
    """Host commit of the step case: the write sample, half a code period from the boundaries, and the step."""
    period = channel.period_at(ms_sample(STEP_COMMIT_MS, rate))
    written = (channel.boundary_sample(period) + channel.boundary_sample(period + 1)) // 2
    if case.get("step_forward"):
        return written, track.code_units(len(channel.signal.code) - STEP_FORWARD_CHIPS, 1 << 12)
    step = track.code_units(-STEP_START_CHIPS[0], 1 << 12) - (1 << 44)
    return written, step & ((1 << 44) - 1)


def held_status(result, epoch):
    """Status words of the dumps that the loop engine has answered at the tick of an epoch.

    The record takes lock and C/N0 in the cycle of the tick, before the sample block of S_e is complete, so no dump
    of that block or later counts."""
    return [word for sample, word in result.status if sample < epoch - epoch % BLOCK]


def flag_lines(channels, epochs, exact):
    """PLL lock held at each epoch and any slip since the previous one, from the model."""
    lines = []
    for channel in channels:
        previous = -1
        for index, epoch in enumerate(epochs):
            status = held_status(exact[channel.number], epoch)
            slips = [word for sample, word in exact[channel.number].status if previous < sample <= epoch and word >> 5 & 1]
            lines.append(f"flags {index} {channel.number} {status[-1] >> 3 & 1 if status else 0} {int(bool(slips))}\n")
            previous = epoch
    return lines


def shortest_dump(rate, case):
    """Fewest samples of a whole C/A dump: its periods less one chip, which a +1/2 chip step never reaches.

    A step forward past a period end counts that period, so the dump after it holds one period of samples less."""
    periods = case.get("int_len", 1) - (1 if case.get("step_forward") else 0)
    return int((1023 * periods - 1) / siggen.CHIP_RATE * rate)


def step_dumps_whole(channels, exact, rate, case):
    """True when no step of the model leaves a short dump, raises a slip or drops PLL lock."""
    whole = True
    for channel in channels:
        status = exact[channel.number].status
        spans = [(a, b - a) for (a, _), (b, _) in zip(status, status[1:])]
        short = [(sample, span) for sample, span in spans if span < shortest_dump(rate, case)]
        locked = [k for k, (_, word) in enumerate(status) if word >> 3 & 1]
        dropped = [sample for sample, word in status[locked[0]:] if not word >> 3 & 1] if locked else []
        slips = [sample for sample, word in status if word >> 5 & 1]
        after = [span for sample, span in spans if sample in exact[channel.number].steps]
        print(f"gen_track: channel {channel.number} dumps after its steps hold {after} samples")
        if short or dropped or slips:
            print(f"gen_track: channel {channel.number} model has short dumps {short}, lock dropped at {dropped}, "
                  f"slips at {slips}")
            whole = False
    return whole


def dump_lines(channels, exact, rate, case):
    """Every dump sample of the closed-loop model and the shortest whole dump."""
    lines = [f"param min_dump {shortest_dump(rate, case)}\n"]
    for channel in channels:
        lines += [f"dump {channel.number} {sample}\n" for sample, _ in exact[channel.number].status]
    return lines


def code_step_lines(channel, commit, result):
    written, step = commit
    return [f"param commit_sample {written}\n", f"param commit_chip {step >> 32}\n",
            f"param commit_frac {step & track.M32}\n", f"param commit_at {result.commit_at}\n",
            f"param commit_ch {channel.number}\n"]


def report_replay(channel, result, epochs, rate):
    """Print the model's lock and code steps, so a run that cannot pass is seen before the simulation."""
    for epoch in epochs:
        last = [status for sample, status in result.status if sample <= epoch]
        if last:
            print(f"gen_track: channel {channel.number} model status {last[-1]:04x} before epoch sample {epoch}")
    for sample in result.steps:
        print(f"gen_track: channel {channel.number} code phase step applied at sample {sample} "
              f"({sample / rate * 1e3:.3f} ms)")


def replay(samples, case, writes, channel, epochs, high_dynamic=True, coef_set=0, commit=None):
    """Closed loop of one track-mode channel from the tracking and loop models, latched at the epochs.

    commit is a host commit of a code phase step (write sample, 44-bit step). It joins the update of the first
    dump whose boundary comes after the write, which the write sample must leave no doubt about."""
    rate = case["rate"]
    registers = dict(writes)
    base = 0x1000 + 0x40 * channel.number
    freq = registers[base + 0x0C] | registers[base + 0x10] << 32
    coefficients = [value for _, value in coefficient_writes(rate, case, coef_set)[:8]]
    if coef_set == 1:
        coefficients = [value for _, value in coefficient_writes(rate, case, 1, 1, STEP_BUMP)[:8]]
    loop = loop_model.Channel(coefficients, track.nominal_code_freq(rate), high_dynamic)
    # A track-mode start takes the carrier-aided code terms, not CH_CODE_FREQ
    host_code_freq = registers[base + 0x30] | registers[base + 0x34] << 32
    int_len = case.get("int_len", 1)
    code_freq, code_rate, _ = loop.start(freq, registers[base + 0x14], 0, int_len, MODE_TRACK, host_code_freq)
    state = trk_model.State(slot=0, int_len=int_len, spacing=registers[base + 0x08], carr_phase=registers[base + 0x24],
                            carr_freq=freq, carr_rate=registers[base + 0x14], code_chip=registers[base + 0x20] & 0xFFF,
                            code_frac=registers[base + 0x1C], code_freq=code_freq, code_rate=code_rate,
                            mode=MODE_TRACK)
    signal = channel.signal
    if signal.boc:
        slots = {0: trk_model.Slot(signal.code, 1, len(signal.secondary), secondary_mask(signal))}
    else:
        slots = {0: trk_model.Slot(signal.code, 0, 0, 0)}
    # Segments span at least two code periods
    piece = int(2.5e-3 * rate * len(signal.code) / 1023)
    end = min(len(samples) - 1, max(epochs) + piece)
    sample = channel.start
    pending = None
    latches = Latches()
    previous = None
    merged = None
    while sample < end:
        segment = trk_model.Segment(state, slots[0], sample, min(piece, end - sample), samples, high_dynamic)
        boundaries = [int(k) for k in segment.boundaries if k > 0]
        stop = boundaries[0] if boundaries else segment.count
        for epoch in epochs:
            if sample <= epoch < sample + stop and epoch not in latches:
                latched = segment.state_at(epoch - sample)
                latches[epoch] = ((latched.chip << 32) | (latched.cphase >> 32), (latched.carr >> 32) & track.M64,
                                  latched.freq)
        if not boundaries:
            break
        taps = segment.acc(0, stop)
        at_boundary = segment.state_at(stop)
        if pending is not None:
            at_boundary = trk_model.apply_update(at_boundary, pending, slots, high_dynamic)
            if pending["mask"] >> trk_model.FLD_CODE_PHASE & 1:
                latches.steps.append(sample + stop)
                if at_boundary.period == 1:
                    latches.forward.append(sample + stop)
            if merged is not None and latches.commit_at is None:
                latches.commit_at = sample + stop
        pending = loop.dump(sample + stop, tuple(taps[2:8]), tuple(taps[0:2]) + tuple(taps[8:10]))
        latches.status.append((sample + stop, pending["status"]))
        if commit is not None and merged is None and sample + stop > commit[0]:
            # The host field replaces the loop's step in the update of this dump
            if sample + stop - commit[0] < 2 * BLOCK or previous is None or commit[0] - previous < 3 * BLOCK:
                raise ValueError(f"commit write at {commit[0]} too close to the boundaries {previous}, {sample + stop}")
            pending = dict(pending, mask=pending["mask"] | 1 << trk_model.FLD_CODE_PHASE, code_step=commit[1])
            merged = sample + stop
        previous = sample + stop
        sample += stop
        state = at_boundary
    return latches


def lock_latch_epochs(samples, case, starts, channels, high_dynamic, run_samples):
    """Epochs in the sample blocks where the model's lock or C/N0 changes early in the block.

    At such an epoch the status of the tick and the status when the record is built differ. Every epoch is
    LATCH_BLOCK_OFFSET samples into its block, so the dumps of the block before have been answered at the tick."""
    rate = case["rate"]
    margin = ms_sample(3.0, rate)
    changes = []
    for channel in channels:
        result = replay(samples, case, starts, channel, [run_samples - margin], high_dynamic)
        previous = None
        for sample, word in result.status:
            held = word & 0xFF18
            if previous is not None and held != previous and sample % BLOCK < LATCH_CHANGE_LIMIT:
                changes.append((sample, channel.number, previous, held))
            previous = held
    epochs = []
    for sample, number, before, after in sorted(changes):
        epoch = sample - sample % BLOCK + LATCH_BLOCK_OFFSET
        if epoch < run_samples - margin and (not epochs or epoch - epochs[-1] >= 3 * BLOCK):
            epochs.append(epoch)
            print(f"gen_track: epoch {epoch}, channel {number} status {before:04x} held, {after:04x} from the "
                  f"dump at {sample}")
    if len(epochs) < LATCH_MIN_EPOCHS:
        print(f"gen_track: {len(epochs)} epochs with a status change in their block, {LATCH_MIN_EPOCHS} needed")
        return []
    return epochs


def write_held(out_dir, channels, epochs, exact):
    """PLL lock, code lock and C/N0 of the model at the tick of each epoch, with the status at the record build."""
    lines = []
    for index, epoch in enumerate(epochs):
        for channel in channels:
            held = held_status(exact[channel.number], epoch)
            built = [word for sample, word in exact[channel.number].status if sample <= epoch]
            word = held[-1] if held else 0
            late = built[-1] if built else 0
            lines.append(f"held {index} {channel.number} {word >> 3 & 1} {word >> 4 & 1} {word >> 8 & 0xFF} "
                         f"{late >> 3 & 1} {late >> 4 & 1} {late >> 8 & 0xFF}\n")
    with open(os.path.join(out_dir, "held.txt"), "w") as handle:
        handle.write("".join(lines))


if __name__ == "__main__":
    sys.exit(main(sys.argv[1], sys.argv[2]))
