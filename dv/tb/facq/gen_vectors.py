#!/usr/bin/env python3
"""Write R(n) dumps and truth values for the itz_facq testbench."""

import math
import multiprocessing
import os
import re
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from itz_model import facq, stats  # noqa: E402
import schedule  # noqa: E402

SEED = 20260
SUBSET_SEED = 4711
SUBSET_SIZE = 6
ALIAS_SEED = 4
OUTER_SEED = 1023
RATE_BINS_SEED = 105
PICK_SEED = 7
ABORT_DONE_SEED = 11
ABORT_GRANT_SEED = 12
RELEASE_SEED = 13
MEMORY_SEED = 4092
SLOTS_SEED = 425
FRESH_TRIALS = 1000
DEFAULT_TRIALS = 6
SAMPLE_RATE = 32.736e6
LOW_SAMPLE_RATE = 8.184e6
MASK64 = 2**64 - 1
DUMP_SCALE = 4096.0
ACC_MAX = 2**27 - 1
CA_INC_2048 = 1023 << 21
CA_INC_4096 = 1023 << 20
MODEL_ACTIONS = (0, 4, 5, 9, 18, 22)
# Actions: 0 normal, 1 revoke while collecting, 2 coarse only, 3 more than slots, 4 constant data, 5 rate not
# checked, 6 revoke in the rate stage, 7 stop in an FFT job, 8 fail with a slow loop engine, 9 stale stop,
# 10 not handed over, 11 revoke at the grant, 12 stop in the symbol decisions, 13 stop in the rate stage,
# 14 revoke in an FFT job, 15 revoke and 16 stop while the FFT job waits, 17 revoke with the last dump, 18 model
# only, 19 revoke at the pick, 20 stop after the last output beat, 21 stop around the grant of the first FFT job,
# 22 revoke around the handover while the record queue is full, 23 revoke around the grant of the first FFT job
MEMORY_LENGTH = 4092
MEMORY_QUARTER = 1023
MEMORY_NB = 4
# Doppler at R(0) against the coarse Doppler: half the 500 Hz coarse step, as for C/A
MEMORY_RESIDUAL_HZ = 250.0
MEMORY_NB0 = 64
MEMORY_PFA = 1e-3

BOC_INC_LIMIT = 2**30
SECONDARY_CODE = "0011100000001010110110010"
TERRESTRIAL_CASES = ("terrestrial", "boc_terrestrial")
UNIT_DOC = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..", "doc", "units", "itz_facq.rst")

# Tap offsets in chips and the noise correlation between the taps
TAP_OFFSETS = (-0.5, 0.0, 0.5)
TAP_COVARIANCE = np.array([[1.0, 0.5, 0.0], [0.5, 1.0, 0.5], [0.0, 0.5, 1.0]])
BOC_COVARIANCE = np.array([[1.0, -0.5, 0.0], [-0.5, 1.0, -0.5], [0.0, -0.5, 1.0]])


def boc_correlation(offset):
    """BOC(1,1) code and subcarrier correlation at an offset in chips."""
    x = abs(offset)
    if x <= 0.5:
        return 1.0 - 3.0 * x
    if x <= 1.0:
        return x - 1.0
    return 0.0


def handover_supported(length, boc, sideband, increment):
    """Dispatch conditions of the unit document."""
    return (length in (1023, MEMORY_LENGTH) and not (boc and increment > BOC_INC_LIMIT)
            and not (sideband != 0 and not boc))


def expected_tap(code_error, boc):
    """Tap with the largest correlation magnitude for a code error, ties to the lower tap."""
    gains = [abs(boc_correlation(code_error + o)) if boc else max(0.0, 1.0 - abs(code_error + o))
             for o in TAP_OFFSETS]
    return int(np.argmax(gains))


def rate_constants(sample_rate):
    """HZ_TO_NCO, NOM_CODE_FREQ and samples per code period."""
    return (round(2**72 / sample_rate), round(1.023e6 / sample_rate * 2**64),
            round(sample_rate / 1000))


def fine_start_phase(offset, doppler_q8, snap_sample, start_sample, hz_to_nco, nom_code_freq, increment,
                     length):
    """Code phase at the fine start sample, chip and 2^-32 fraction."""
    carrier = (doppler_q8 * hz_to_nco) >> 16
    code_freq = (nom_code_freq + ((carrier * 713968589) >> 40)) % 2**64
    gap = (start_sample - snap_sample) % 2**48
    phase = ((gap * code_freq) >> 32) - offset * increment
    chip = (phase >> 32) % length
    frac = phase % 2**32
    return chip, frac, carrier % 2**64


def dumps(rng, count, nb, edge, rate, residual, data, cn0_dbhz, code_error):
    """R(n) of three taps following the signal model of the unit document."""
    n = np.arange(count)
    t = (n + 0.5) * 1e-3
    bit = (n - edge) // nb + 1
    sign = data[bit]
    freq = residual + rate * t
    amplitude = math.sqrt(10 ** (cn0_dbhz / 10) * 1e-3)
    carrier = amplitude * np.sinc(freq * 1e-3) * sign * np.exp(
        2j * np.pi * (residual * t + 0.5 * rate * t * t))
    chol = np.linalg.cholesky(TAP_COVARIANCE)
    white = (rng.normal(size=(3, count)) + 1j * rng.normal(size=(3, count))) / math.sqrt(2)
    noise = chol @ white
    taps = []
    for k, offset in enumerate(TAP_OFFSETS):
        gain = max(0.0, 1.0 - abs(code_error + offset))
        taps.append(gain * carrier + noise[k])
    return taps


def memory_dumps(rng, count, edge, rate, residual, signs, cn0_dbhz, code_error):
    """R(n) of a 4,092-chip BOC code, one 1 ms dump a quarter period, sign k on the dumps of symbol k."""
    n = np.arange(count)
    t = (n + 0.5) * 1e-3
    freq = residual + rate * t
    sign = signs[(n - edge) // MEMORY_NB + 1]
    amplitude = math.sqrt(10 ** (cn0_dbhz / 10) * 1e-3)
    carrier = amplitude * np.sinc(freq * 1e-3) * sign * np.exp(
        2j * np.pi * (residual * t + 0.5 * rate * t * t))
    chol = np.linalg.cholesky(BOC_COVARIANCE)
    white = (rng.normal(size=(3, count)) + 1j * rng.normal(size=(3, count))) / math.sqrt(2)
    noise = chol @ white
    return [boc_correlation(code_error + offset) * carrier + noise[k]
            for k, offset in enumerate(TAP_OFFSETS)]


def memory_signs(rng, count, random_data):
    """Sign of the symbols 0 .. count-1, symbol k in the k-th code period from the fine start: data, signal
    secondary chip and replica secondary chip, which starts at index 0 in the period of the fine start."""
    chips = np.array([-1 if c == "1" else 1 for c in SECONDARY_CODE])
    phase = int(rng.integers(len(SECONDARY_CODE)))
    k = np.arange(count)
    signs = chips[(k + phase) % len(chips)] * chips[k % len(chips)]
    if random_data:
        signs = signs * rng.choice([-1, 1], size=count)
    return signs


def memory_edge(chip, frac):
    """First dump of R(0) and its symbol edge from the code phase at the fine start. R(0) begins at the first
    quarter-period boundary at or after the start, and the edge b0 counts its dumps to the next period start."""
    position = chip * 2**32 + frac
    quarter = -(-position // (MEMORY_QUARTER * 2**32))
    return (MEMORY_NB - quarter) % MEMORY_NB, (quarter * MEMORY_QUARTER) % MEMORY_LENGTH


def memory_depth(t_ms):
    return t_ms + 2 * MEMORY_NB - 1


def quantize(value):
    return int(max(-ACC_MAX, min(ACC_MAX, round(value * DUMP_SCALE))))


def handover_values(result, hz_to_nco, nom_code_freq):
    """ho_carr_freq, ho_carr_rate and ho_code_step from the formulas of the unit document."""
    freq = ((result["doppler_start"] * hz_to_nco) >> 16) & MASK64
    scaled = ((result["record_rate"] * hz_to_nco) >> 16) * nom_code_freq
    rate = (((scaled >> 64) * 1074791) >> 40) & 0xFFFFFFFF
    step = (2**32 - 2**23, 0, 2**23)[result["tap"]]
    return freq, rate, step


def model_line(job):
    """Expected record fields of one processed candidate from the bit-accurate model."""
    words, config, coarse_q8, high_dynamic, hz_to_nco, nom_code_freq, period, edge = job
    t_ms, nb, nb0, nf_log2, rate_thr, res_thr, _ = config
    result = facq.fine_acquisition(words, facq.fa_cfg_word(t_ms, nb, nb0, nf_log2), rate_thr, res_thr,
                                   coarse_q8, high_dynamic, period, edge=edge)

    freq, rate, step = handover_values(result, hz_to_nco, nom_code_freq)
    # Check the handover formulas against the model's own function
    check = facq.handover_carrier(result, hz_to_nco, nom_code_freq)
    if (check["carr_freq"], check["carr_rate"] & 0xFFFFFFFF) != (freq, rate):
        raise SystemExit("handover carrier differs between the model and the formulas")
    status = facq.STATUS_PASS if result["passed"] else facq.STATUS_FAIL
    return "MODEL 1 %d %d %d %d %d %d %d %d %d %d %d %d\n" % (
        status, result["b0"], result["rate_statistic"], result["code_chip"], result["code_frac"],
        result["residual_statistic"], result["doppler_start"] & 0xFFFFFFFF,
        result["record_rate"] & 0xFFFFFFFF, freq & 0xFFFFFFFF, freq >> 32, rate, step)


def stated_worst(config, candidates):
    """Latency bound of a group from the unit document's worst case per candidate, 0 while it states none.
    The last of a group that completes together waits for every other candidate, so the bound is the group
    size times the worst case of its longest code."""
    with open(UNIT_DOC) as handle:
        text = handle.read()
    # Look in the Processing section only, up to the next section title
    section = re.search(r"^Processing\n-+\n(.*?)^\S[^\n]*\n-+\n", text, re.S | re.M)
    if section is None:
        raise SystemExit("no Processing section in %s" % UNIT_DOC)
    if "cycles per candidate" not in " ".join(section.group(1).lower().split()):
        return 0
    t_ms, nb, nb0, nf_log2 = config[:4]
    worst = max(schedule.candidate(t_ms, 4 if cand.get("boc", 0) else nb, nb0, nf_log2, bool(cand.get("boc", 0)))["total"]
                for cand in candidates)
    return len(candidates) * worst


def write_case(handle, rng, name, config, candidates, sample_rate, modelled, pool, group=0, search=0):
    t_ms, nb, nb0, nf_log2, rate_thr, res_thr, enable = config
    hz_to_nco, nom_code_freq, period = rate_constants(sample_rate)
    limit = stated_worst(config, candidates) if name.startswith("slots") else 0
    handle.write("CASE %s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n" % (
        name, t_ms, nb, nb0, nf_log2, rate_thr, res_thr, enable, len(candidates), hz_to_nco,
        nom_code_freq & 0xFFFFFFFF, nom_code_freq >> 32, period, group, search, limit))
    blocks = []
    jobs = []
    for index, cand in enumerate(candidates):
        # Repeat an earlier candidate with the same dumps, so that its schedule repeats cycle for cycle
        if "same_as" in cand:
            fields = blocks[cand["same_as"]][0].split()
            fields[1] = str(index)
            blocks.append([" ".join(fields) + "\n", ("same", cand["same_as"])] + blocks[cand["same_as"]][2:])
            continue
        length = cand.get("len", 1023)
        memory = (length == MEMORY_LENGTH)
        count = memory_depth(t_ms) if memory else t_ms + 2 * nb - 1
        rate = cand.get("rate", rng.uniform(-500.0, 500.0))
        residual = cand.get("residual", rng.uniform(-MEMORY_RESIDUAL_HZ, MEMORY_RESIDUAL_HZ) if memory
                            else rng.uniform(-250.0, 250.0))
        edge = 0 if memory else cand.get("edge", int(rng.integers(nb)))
        cn0 = cand.get("cn0", 30.0)
        data = rng.choice([-1, 1], size=count // nb + 3)
        if cand.get("constant_data", False):
            data[:] = 1
        code_error = cand.get("code_error", 0.0)
        coarse_q8 = int(cand.get("coarse", 256 * 500 * int(rng.integers(-10, 11))))
        increment = cand.get("inc", CA_INC_2048)
        boc = cand.get("boc", 0)
        sideband = cand.get("sideband", 0)
        sb_rot = cand.get("sb_rot", 0)
        offset = int(rng.integers(0, 2048 if increment == CA_INC_2048 else 4096))
        snap = int(rng.integers(1000, 100000))
        start = snap + int(rng.integers(10000, 200000))
        start_model = facq.dispatch({"doppler_hz": coarse_q8 & 0xFFFFFFFF, "fine_start": start,
                                     "tag_sample": snap, "code_offset": offset, "code_inc": increment,
                                     "code_len": length, "boc": boc, "sideband": sideband, "slot": 0,
                                     "search_id": 0, "hypothesis": 0}, hz_to_nco, nom_code_freq)
        chip, frac, carrier = start_model["code_chip"], start_model["code_frac"], start_model["carr"]
        supported = handover_supported(length, boc, sideband, increment)
        if supported != (cand.get("action", 0) != 10):
            raise SystemExit("%s cand %d: the document and the case disagree on the handover" % (name, index))
        if start_model["supported"] != supported:
            raise SystemExit("%s cand %d: the model and the case disagree on the handover" % (name, index))

        # Check the model's dispatch against the formulas of the unit document
        document = fine_start_phase(offset, coarse_q8, snap, start, hz_to_nco, nom_code_freq, increment, length)
        if (chip, frac, carrier) != document:
            raise SystemExit("%s cand %d: model dispatch %s differs from the document %s" % (
                name, index, (chip, frac, carrier), document))
        tap = expected_tap(code_error, boc) if memory or cand.get("check_phase", False) else -1

        # The symbol edge of a 4,092-chip code follows from the code phase at the fine start
        r0_chip = 0
        if memory:
            edge, r0_chip = memory_edge(chip, frac)
        symbol = MEMORY_NB if memory else nb
        text = ["CAND %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n" % (
            index, cand.get("action", 0), offset, coarse_q8 & 0xFFFFFFFF, snap, start - snap,
            chip, frac, carrier & 0xFFFFFFFF, carrier >> 32, edge,
            round(rate * 65536), round(residual * 65536), increment, length, boc, sideband, sb_rot, tap,
            count, symbol, r0_chip, round(code_error * 65536))]
        blocks.append(text)
        if cand.get("action", 0) in (2, 10, 11):
            continue
        if memory:
            signs = memory_signs(rng, count // MEMORY_NB + 2, cand.get("random_data", False))
            # A start on a period epoch puts R(0) in the first period, so sign 1 is that of period 0
            if chip == 0 and frac == 0:
                signs = np.concatenate([[1], signs])
            taps = memory_dumps(rng, count, edge, rate, residual, signs, cn0, code_error)
        else:
            taps = dumps(rng, count, nb, edge, rate, residual, data, cn0, code_error)
        words = np.zeros((3, count, 2), dtype=np.int64)
        for k, tap in enumerate(taps):
            for n in range(count):
                words[k, n, 0] = quantize(tap[n].real)
                words[k, n, 1] = quantize(tap[n].imag)
        if index in modelled and cand.get("action", 0) in MODEL_ACTIONS:
            jobs.append((len(blocks) - 1, (words, config, coarse_q8, name not in TERRESTRIAL_CASES, hz_to_nco,
                                           nom_code_freq, 4 if memory else 1, edge if memory else None)))
        text.append(None)
        for n in range(count):
            values = []
            for k in range(3):
                values.append(int(words[k, n, 0]) & 0xFFFFFFF)
                values.append(int(words[k, n, 1]) & 0xFFFFFFF)
            text.append(" ".join("%07x" % v for v in values) + "\n")

    # Run the model on the selected candidates
    for slot, line in zip([slot for slot, _ in jobs], pool.map(model_line, [job for _, job in jobs])):
        blocks[slot][1] = line
    for text in blocks:
        if len(text) > 1 and isinstance(text[1], tuple):
            text[1] = blocks[text[1][1]][1]
    for text in blocks:
        if len(text) == 1:
            text.append(None)
        handle.write(text[0])
        handle.write(text[1] or "MODEL 0\n")
        handle.writelines(text[2:])


def write_memory_rate(out_dir, config, pool):
    """Success count of the bit-accurate model over fresh boc_4092 trials, for the testbench's binomial floor."""
    import boc_expectation
    print("modelling %d fresh boc_4092 trials" % FRESH_TRIALS, flush=True)
    correct = boc_expectation.fresh_model_rate(FRESH_TRIALS, config, pool)
    print("bit-accurate model: %d of %d fresh boc_4092 trials correct" % (correct, FRESH_TRIALS), flush=True)
    with open(out_dir + "/boc_4092_rate.txt", "w") as handle:
        handle.write("%d %d\n" % (correct, FRESH_TRIALS))


def memory_config(t_ms, log2_nf):
    """FA_CFG fields and thresholds of a 4,092-chip case: T, NB, NB0, log2 Nf, rate and residual thresholds and
    the enable. The thresholds are the chi-square values at Pfa 1e-3 unless noise passes them."""
    if t_ms in stats.MEMORY_NOISE_THRESHOLDS:
        rate_thr, res_thr = stats.MEMORY_NOISE_THRESHOLDS[t_ms]
        return (t_ms, 20, MEMORY_NB0, log2_nf, rate_thr, res_thr, 1)
    rate_cells = 3 * (MEMORY_NB0 + 1) * facq.edge_hypotheses(4, MEMORY_NB)
    rate_thr = int(math.ceil(math.log(rate_cells / MEMORY_PFA) * 256))
    res_thr = int(math.ceil(math.log(facq.residual_cells(4, log2_nf) / MEMORY_PFA) * 256))
    return (t_ms, 20, MEMORY_NB0, log2_nf, rate_thr, res_thr, 1)


def main():
    out_dir = sys.argv[1] if len(sys.argv) > 1 else "."
    only = sys.argv[2] if len(sys.argv) > 2 else None
    rng = np.random.default_rng(SEED)
    subset = sorted(int(k) for k in np.random.default_rng(SUBSET_SEED).choice(
        np.arange(DEFAULT_TRIALS, 200), SUBSET_SIZE, replace=False))
    print("model trials of target_200: 0 to %d and %s" % (DEFAULT_TRIALS - 1, subset), flush=True)
    path = out_dir + "/facq_cases.txt"
    base = (500, 20, 64, 10, 16 * 256, 24 * 256, 1)
    cases = []
    cases.append(("target_200", base, [{} for _ in range(200)]))
    cases.append(("between_sparse_bins", base, [{"residual": 250.0}, {"residual": -250.0}]))
    cases.append(("edge_first_last", base, [{"edge": 0}, {"edge": 19}]))
    cases.append(("no_transition", base, [{"constant_data": True, "action": 4}]))
    cases.append(("rate_limits", base, [{"rate": 500.0}, {"rate": -500.0}]))
    cases.append(("nb_1", (500, 1, 64, 10, 16 * 256, 24 * 256, 1),
                  [{"constant_data": True, "cn0": 40.0}]))
    cases.append(("nb_20", base, [{"cn0": 35.0}]))
    cases.append(("t_20", (20, 20, 64, 6, 4 * 256, 8 * 256, 1),
                  [{"cn0": 45.0, "action": 5}]))
    cases.append(("t_100", (100, 20, 64, 8, 8 * 256, 12 * 256, 1), [{"cn0": 36.0, "action": 5}]))
    cases.append(("code_error", base, [{"code_error": 0.2, "cn0": 33.0}]))
    cases.append(("terrestrial", base, [{"rate": 0.0} for _ in range(3)]))
    cases.append(("revoke_collect", base, [{"action": 1}]))
    cases.append(("more_than_slots", base, [{"action": 3} for _ in range(11)]))
    cases.append(("coarse_only", (500, 20, 64, 10, 16 * 256, 24 * 256, 0),
                  [{"action": 2}, {"action": 2}]))
    cases.append(("abort_processing", base, [{"action": 6}, {"action": 7}, {}]))
    cases.append(("rate_8184", base, [{"cn0": 35.0}, {"cn0": 35.0, "coarse": -256 * 4500}]))
    cases.append(("ca_4096", base, [{"inc": CA_INC_4096, "cn0": 35.0},
                                    {"inc": CA_INC_4096, "cn0": 35.0, "coarse": -256 * 3500}]))
    cases.append(("boc_4096", base, [{"inc": CA_INC_4096, "boc": 1, "cn0": 35.0},
                                     {"inc": CA_INC_4096, "boc": 1, "sideband": 3, "sb_rot": 1023,
                                      "cn0": 35.0}]))
    cases.append(("not_handed_over", base, [
        {"inc": CA_INC_2048, "boc": 1, "action": 10},
        {"inc": CA_INC_4096, "boc": 1, "len": 2046, "action": 10},
        {"inc": CA_INC_4096, "sideband": 1, "sb_rot": 1023, "action": 10}]))
    cases.append(("stale_stop", base, [{"action": 9, "cn0": 35.0}, {"cn0": 35.0}]))
    cases.append(("fail_loop_busy", (500, 20, 64, 10, 0xFFFF, 0xFFFF, 1),
                  [{"action": 8, "cn0": 0.0}, {"action": 8, "cn0": 0.0}]))
    cases.append(("revoke_at_grant", base, [{"action": 11}, {"cn0": 35.0}]))
    with open(path, "w") as handle, multiprocessing.Pool(2) as pool:
        for name, config, candidates in cases:
            if only is not None and name != only:
                continue
            print("writing case %s (%d candidates)" % (name, len(candidates)), flush=True)
            modelled = set(range(DEFAULT_TRIALS)) | set(subset) if name == "target_200" \
                else set(range(len(candidates)))
            sample_rate = LOW_SAMPLE_RATE if name == "rate_8184" else SAMPLE_RATE
            write_case(handle, rng, name, config, candidates, sample_rate, modelled, pool)

        # Draw the NB = 1 alias case from its own seed so that it does not move with the cases above
        alias = [{"constant_data": True, "cn0": 42.0} for _ in range(2)]
        print("writing case nb_1_alias (%d candidates)" % len(alias), flush=True)
        write_case(handle, np.random.default_rng(ALIAS_SEED), "nb_1_alias", (500, 1, 64, 10, 16 * 256, 24 * 256, 1),
                   alias, SAMPLE_RATE, set(range(len(alias))), pool)

        # An outer C/A tap wins at a code error near half a chip, either side
        outer = [{"code_error": -0.45, "cn0": 36.0, "check_phase": True},
                 {"code_error": 0.45, "cn0": 36.0, "check_phase": True}]
        if only is None or only == "ca_outer_tap":
            print("writing case ca_outer_tap (%d candidates)" % len(outer), flush=True)
            write_case(handle, np.random.default_rng(OUTER_SEED), "ca_outer_tap", base, outer, SAMPLE_RATE,
                       set(range(len(outer))), pool)

        # Draw each 4,092-chip case from a seed of its own, so that a single case reruns alike
        boc = {"len": MEMORY_LENGTH, "inc": CA_INC_4096, "boc": 1}
        memory_base = memory_config(500, 10)
        memory_cases = [
            ("boc_4092", memory_base, [dict(boc) for _ in range(100)]),
            ("boc_4092_data", memory_base, [dict(boc, random_data=True, rate=450.0, residual=30.0),
                                              dict(boc, random_data=True, rate=-450.0, residual=-30.0),
                                              dict(boc, random_data=True, code_error=-0.5, cn0=33.0)]),
            ("boc_4092_36", memory_base, [dict(boc, random_data=True, cn0=36.0) for _ in range(4)]),
            ("boc_4092_abort", memory_base, [dict(boc, action=12, cn0=36.0), dict(boc, cn0=36.0)]),
            ("boc_target_200", memory_base, [dict(boc, random_data=True) for _ in range(200)]),
            ("boc_rate_limits", memory_base, [dict(boc, random_data=True, rate=500.0),
                                                dict(boc, random_data=True, rate=-500.0)]),
            ("boc_t_20", memory_config(20, 6), [dict(boc, random_data=True, cn0=45.0, action=5)]),
            ("boc_t_100", memory_config(100, 7), [dict(boc, random_data=True, cn0=36.0, action=5)]),
            ("boc_terrestrial", memory_base, [dict(boc, random_data=True, rate=0.0) for _ in range(3)]),
            ("boc_alias", memory_base, [dict(boc, random_data=True, cn0=36.0, residual=90.0),
                                        dict(boc, random_data=True, cn0=36.0, residual=-160.0)]),
            # Doppler at R(0) 62.5 Hz from the coarse value, halfway between two alias steps of the coarse Doppler
            ("boc_alias_edge", memory_config(100, 7),
             [dict(boc, random_data=True, cn0=40.0, residual=62.5 if k % 2 == 0 else -62.5, action=5)
              for k in range(16)]),
        ]
        for index, (name, config, candidates) in enumerate(memory_cases):
            if only is not None and name != only:
                continue
            print("writing case %s (%d candidates)" % (name, len(candidates)), flush=True)
            write_case(handle, np.random.default_rng(MEMORY_SEED + index), name, config, candidates,
                       SAMPLE_RATE, set(range(len(candidates))), pool)
            if name == "boc_4092":
                write_memory_rate(out_dir, config, pool)

        # One trial whose rate-stage bin lies 4.2 bins from the truth, which the nine bins of a long code reach and
        # five would not (the model with k* +- 2 is 77 Hz/s off)
        if only is None or only == "boc_rate_bins":
            print("writing case boc_rate_bins (1 candidate)", flush=True)
            write_case(handle, np.random.default_rng(RATE_BINS_SEED), "boc_rate_bins", memory_config(500, 10),
                       [dict(boc, random_data=True)], SAMPLE_RATE, {0}, pool)

        # Eight slots whose last dumps arrive together, some with the FFT's search port busy, and aborts while
        # other slots wait. A group and its twin with search jobs draw the same candidates, so that they differ
        # in the search alone.
        short = (20, 20, 64, 6, 4 * 256, 8 * 256, 1)
        ca = {"cn0": 35.0}
        long_code = dict(boc, random_data=True, cn0=36.0)
        slot_cases = [
            ("slots8_t20", short, [{"cn0": 45.0, "action": 18} for _ in range(8)], 0, 1),
            ("slots8_t20_search", short, [{"cn0": 45.0, "action": 18} for _ in range(8)], 1, 1),
            ("slots8_t500", base, [dict(ca) for _ in range(8)], 0, 2),
            ("slots8_t500_search", base, [dict(ca) for _ in range(8)], 1, 2),
            ("slots8_boc", memory_base, [dict(long_code) for _ in range(8)], 0, 3),
            ("slots8_boc_search", memory_base, [dict(long_code) for _ in range(8)], 1, 3),
            ("slots_mixed_code", memory_base, [{"cn0": 40.0}, dict(long_code), {"cn0": 40.0}], 0, 4),
            ("revoke_rate_pass", base, [dict(ca, action=6), dict(ca), dict(ca)], 0, 5),
            ("stop_rate_pass", base, [dict(ca, action=13), dict(ca), dict(ca)], 0, 6),
            ("revoke_residual_pass", base, [dict(ca, action=14), dict(ca), dict(ca)], 0, 7),
            ("stop_residual_pass", base, [dict(ca, action=7), dict(ca), dict(ca)], 0, 8),
            ("revoke_fft_wait", base, [dict(ca, action=15), dict(ca), dict(ca)], 1, 9),
            ("stop_fft_wait", base, [dict(ca, action=16), dict(ca), dict(ca)], 1, 10),
            ("slots8_revoke", short, [{"cn0": 45.0, "action": 17 if k == 3 else 18} for k in range(8)], 0, 11),
        ]
        for name, config, candidates, search, seed in slot_cases:
            if only is not None and name != only:
                continue
            print("writing case %s (%d candidates)" % (name, len(candidates)), flush=True)
            write_case(handle, np.random.default_rng(SLOTS_SEED + seed), name, config, candidates, SAMPLE_RATE,
                       set(range(len(candidates))), pool, group=1, search=search)

        # A release in the cycle in which the idle engine would take the full slot
        if only is None or only == "revoke_at_pick":
            print("writing case revoke_at_pick (2 candidates)", flush=True)
            write_case(handle, np.random.default_rng(PICK_SEED), "revoke_at_pick", (20, 20, 64, 6, 4 * 256, 8 * 256, 1),
                       [{"action": 19}, {"constant_data": True, "cn0": 45.0, "action": 4}], SAMPLE_RATE, {1}, pool)
        # Stops swept across the end of the first residual job, one cycle apart
        if only is None or only == "abort_at_done":
            print("writing case abort_at_done (8 candidates)", flush=True)
            write_case(handle, np.random.default_rng(ABORT_DONE_SEED), "abort_at_done", (20, 20, 64, 6, 4 * 256, 8 * 256, 1),
                       [{"action": 20, "cn0": 50.0} for _ in range(8)], SAMPLE_RATE, set(), pool)
        # Stops and then host releases swept across the grant of the first residual job, which waits behind
        # search jobs, then a normal candidate
        if only is None or only == "abort_at_grant":
            print("writing case abort_at_grant (17 candidates)", flush=True)
            write_case(handle, np.random.default_rng(ABORT_GRANT_SEED), "abort_at_grant", short,
                       [{"action": 21 if k < 8 else 23, "cn0": 50.0} for k in range(16)]
                       + [{"cn0": 45.0, "action": 18}], SAMPLE_RATE, {16}, pool, search=1)
        # Host releases swept across the handover of one passing candidate, repeated eight times, each time
        # behind eight not-handed-over records that fill the record queue
        if only is None or only == "release_at_handover":
            print("writing case release_at_handover (72 candidates)", flush=True)
            filler = {"inc": CA_INC_4096, "boc": 1, "len": 2046, "action": 10}
            release = []
            for trial in range(8):
                release.append({"cn0": 45.0, "action": 22} if trial == 0 else {"same_as": 0})
                release.extend(dict(filler) for _ in range(8))
            write_case(handle, np.random.default_rng(RELEASE_SEED), "release_at_handover", short, release,
                       SAMPLE_RATE, {0}, pool)
        handle.write("END\n")
    print("wrote %s" % path)


if __name__ == "__main__":
    main()
