#!/usr/bin/env python3
"""Write the low C/N0 prompt sequences of the sync testbench and the model's expected outputs"""
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import signals  # noqa: E402
from sync_model import Config, Model  # noqa: E402

# Longest true-loss delay allowed, in prompts of the channel after the change: the largest of 500 model
# trials of a channel in sync at the change (python3 dv/tb/sync/false_loss.py --parts none --delays 500),
# rounded up to 500 prompts for C/A and to a secondary period for the secondary code
MOVED_EDGE_BOUND_30 = 3500
REMOVED_BOUND_30 = 11000
REMOVED_SECONDARY_BOUND = {1: 50, 2: 75, 3: 100, 4: 125, 5: 150, 6: 175, 7: 300}

CHANNEL_FIRST = 20


def phases(long_run):
    """Configuration, seconds of signal and streams of every phase"""
    scale = 10 if long_run else 1
    seconds = 20 * scale
    ca_prompts = seconds * 1000
    sec_prompts = seconds * 250
    half_ca = ca_prompts // 2
    half_sec = sec_prompts // 2
    result = []

    # Lead 6, loss count 2: steady channels, a moved edge and removed signals
    result.append(dict(
        name="lead6_loss2",
        cfg=Config.word_of(lead=6, shift=3, sec_enable=1, limit=3, loss_count=2),
        streams=[
            ("ca", dict(cn0=25, edge=7), ca_prompts),
            ("ca", dict(cn0=25, edge=13, handover_at=30), ca_prompts),
            ("ca", dict(cn0=30, edge=2), ca_prompts),
            ("ca", dict(cn0=30, edge=18, handover_at=11), ca_prompts),
            ("sec", dict(cn0=25, phase=9), sec_prompts),
            ("sec", dict(cn0=30, phase=17), sec_prompts),
            ("ca", dict(cn0=30, edge=7, move_at=half_ca, moved_edge=16), ca_prompts),
            ("ca", dict(cn0=30, edge=4, handover_at=20, remove_at=half_ca), ca_prompts),
            ("sec", dict(cn0=25, phase=3, remove_at=half_sec), sec_prompts),
            ("ca", dict(cn0=30, edge=7, handover_at=9, move_at=half_ca, moved_edge=6), ca_prompts),
            ("script", dict(cycles=signals.halving_script(5, 12, 6)), None),
        ],
        bounds={6: MOVED_EDGE_BOUND_30, 7: REMOVED_BOUND_30, 8: REMOVED_SECONDARY_BOUND[2], 9: MOVED_EDGE_BOUND_30},
        change_at={6: half_ca, 7: half_ca, 8: half_sec, 9: half_ca},
    ))

    # Lead 4, loss count 1, one bit of shift so that strong symbols saturate
    result.append(dict(
        name="lead4_loss1",
        cfg=Config.word_of(lead=4, shift=1, sec_enable=1, limit=3, loss_count=1),
        streams=[
            ("ca", dict(cn0=25, edge=11), ca_prompts),
            ("ca", dict(cn0=30, edge=0, handover_at=5), ca_prompts),
            ("sec", dict(cn0=25, phase=0), sec_prompts),
            ("sec", dict(cn0=30, phase=24), sec_prompts),
            ("sec", dict(cn0=30, phase=5, slip_at=half_sec, slip=7), sec_prompts),
            ("sec", dict(cn0=30, phase=12, remove_at=half_sec), sec_prompts),
        ],
        bounds={4: REMOVED_SECONDARY_BOUND[1], 5: REMOVED_SECONDARY_BOUND[1]},
        change_at={4: half_sec, 5: half_sec},
    ))

    # Lead 3 and loss count 7, so that bit sync is lost and declared again often
    result.append(dict(
        name="lead3_loss7",
        cfg=Config.word_of(lead=3, shift=3, sec_enable=1, limit=3, loss_count=7),
        streams=[
            ("ca", dict(cn0=25, edge=1), ca_prompts),
            ("ca", dict(cn0=25, edge=9, handover_at=3), ca_prompts),
            ("ca", dict(cn0=30, edge=15), ca_prompts),
            ("sec", dict(cn0=25, phase=14), sec_prompts),
            ("sec", dict(cn0=25, phase=6, remove_at=half_sec), sec_prompts),
        ],
        bounds={4: REMOVED_SECONDARY_BOUND[7]},
        change_at={4: half_sec},
    ))

    # Lead 10, loss count 3
    result.append(dict(
        name="lead10_loss3",
        cfg=Config.word_of(lead=10, shift=3, sec_enable=1, limit=3, loss_count=3),
        streams=[
            ("ca", dict(cn0=25, edge=19), ca_prompts),
            ("ca", dict(cn0=25, edge=5, handover_at=4), ca_prompts),
            ("sec", dict(cn0=25, phase=21), sec_prompts),
            ("sec", dict(cn0=25, phase=2, data=False), sec_prompts),
        ],
        bounds={},
        change_at={},
    ))
    return result


# Channels of the secondary_data sequences, 16 at a time, and the cycles that their 16 mask fetches can take
SECONDARY_CHANNEL_FIRST = 32
SECONDARY_BATCH = 16
SECONDARY_FETCH_WAIT = 1200


def secondary_phases(rng):
    """Secondary sync with data changes in the search: every start phase of the five-chip code 0x03 with every
    pattern of its first eight data bits, every start phase of the 25-chip code with a data change in its first
    three periods, code slips that lose the lock, and codes that must never lock"""
    result = []
    batch = SECONDARY_BATCH
    common = dict(channel_first=SECONDARY_CHANNEL_FIRST, fetch_wait=SECONDARY_FETCH_WAIT)

    # Five chips, mask 0x03, limit 0: every start phase of the first prompt that sees the code and every data
    # pattern of the first eight secondary periods from it, noise-free signs
    length = signals.CODES[signals.SLOT_5][0]
    trials = []
    for phase in range(length):
        for pattern in range(256):
            bits = {k: -1 if (pattern >> k) & 1 else 1 for k in range(8)}
            # Prompt 0 fetches the mask, so prompt 1 is the first to see the code, at index phase
            options = dict(cn0=45, phase=phase - 1, slot=signals.SLOT_5, first_bits=bits)
            trials.append(("sec", options, 1 + 8 * length - phase, dict(first_lock=2 * length - 1)))
    # Slips after lock: the loss after two disagreeing symbols, then a new lock S prompts later
    for slip in (1, 2, 3, 4, 1, 2, 3, 4):
        options = dict(cn0=45, phase=rng.randrange(length), slot=signals.SLOT_5, slip_at=100, slip=slip)
        trials.append(("sec", options, 300, dict(first_lock=2 * length - 1, relock=length)))
    result.append(dict(
        name="mask_0x03",
        cfg=Config.word_of(lead=6, shift=4, sec_enable=1, limit=0, loss_count=2),
        batches=[trials[k:k + batch] for k in range(0, len(trials), batch)],
        **common,
    ))

    # 25 chips, limit 3, 27 dB-Hz: every start phase with each data pattern of the first three periods that
    # changes, and slips after lock
    length = signals.CODES[signals.SLOT_25][0]
    trials = []
    for phase in range(length):
        for pattern in (1, 2, 3, 4, 5, 6):
            bits = {k: -1 if (pattern >> k) & 1 else 1 for k in range(3)}
            options = dict(cn0=27, phase=phase - 1, first_bits=bits)
            trials.append(("sec", options, 1 + 5 * length - phase, {}))
    for slip in (7, 13, 18, 24):
        options = dict(cn0=30, phase=rng.randrange(length), slip_at=150, slip=slip)
        trials.append(("sec", options, 400, dict(relock=None)))
    result.append(dict(
        name="mask_25_limit_3",
        cfg=Config.word_of(lead=6, shift=3, sec_enable=1, limit=3, loss_count=2),
        batches=[trials[k:k + batch] for k in range(0, len(trials), batch)],
        **common,
    ))

    # Codes that never lock without a data change: two chips, where a shift by one is the inverse, and 25 chips at
    # a limit of 13. Two chips with data lock where a data change breaks the tie.
    trials = [("sec", dict(cn0=45, phase=k, slot=signals.SLOT_2, data=False), 120, dict(never=True))
              for k in range(2)]
    trials += [("sec", dict(cn0=45, phase=k % 2, slot=signals.SLOT_2), 120, {}) for k in range(4)]
    result.append(dict(
        name="two_chips",
        cfg=Config.word_of(lead=6, shift=4, sec_enable=1, limit=0, loss_count=2),
        batches=[trials],
        **common,
    ))
    trials = [("sec", dict(cn0=45, phase=k * 9), 200, dict(never=True)) for k in range(3)]
    result.append(dict(
        name="mask_25_limit_13",
        cfg=Config.word_of(lead=6, shift=3, sec_enable=1, limit=13, loss_count=2),
        batches=[trials],
        **common,
    ))
    return result


class LockCheck:
    """Locks of one secondary stream against its signal: the index of every locked prompt, the first lock
    counted from the first prompt that sees the code, and each new lock counted from the loss before it"""

    def __init__(self, stream, expect):
        self.stream = stream
        self.expect = expect
        self.first_seen = None
        self.locked = False
        self.lock_at = None
        self.first_lock = None
        self.loss_at = None
        self.relocks = []
        self.wrong = 0
        self.errors = []

    def after(self, t, channel, lost):
        stream = self.stream
        if self.first_seen is None and channel.sec_active:
            self.first_seen = t
        if lost:
            self.loss_at = t
        if channel.locked and not self.locked:
            if self.first_lock is None:
                self.first_lock = t - self.first_seen + 1
            elif self.loss_at is not None:
                self.relocks.append(t - self.loss_at)
            self.lock_at = t
        self.locked = channel.locked

        # A lock taken before a slip follows the code as it was until the loss
        index = stream.index(t)
        if channel.locked and stream.slip_at is not None and self.lock_at < stream.slip_at <= t:
            index = (t + stream.phase) % stream.length
        removed = stream.remove_at is not None and t >= stream.remove_at
        if channel.locked and not removed and channel.index != index:
            self.wrong += 1
            if self.wrong == 1:
                self.errors.append("locked at index {} on prompt {}, the signal's is {}".format(
                    channel.index, t, index))

    def finish(self):
        expect = self.expect
        if expect.get("never"):
            if self.first_lock is not None:
                self.errors.append("locked on prompt {} of a code that must not lock".format(self.first_lock))
            return self.errors
        if "first_lock" in expect and self.first_lock != expect["first_lock"]:
            self.errors.append("first lock on prompt {}, expected {}".format(self.first_lock, expect["first_lock"]))
        if "relock" in expect:
            if self.loss_at is None or not self.relocks:
                self.errors.append("no loss and new lock after the slip")
            elif expect["relock"] is not None and self.relocks[0] != expect["relock"]:
                self.errors.append("new lock {} prompts after the loss, expected {}".format(
                    self.relocks[0], expect["relock"]))
        return self.errors


def write_sequences(out_dir, prefix, phase_list, rng):
    """Write the prompts of every phase with the model's status and loss after each, then its records"""
    model = Model(0, signals.CODES)
    prompts = 0
    losses = 0
    records_before = 0
    lock_checks = []
    with open(os.path.join(out_dir, prefix + "_vectors.txt"), "w") as vectors:
        for number, phase in enumerate(phase_list):
            model.set_config(phase["cfg"])
            vectors.write("c {:08x} {}\n".format(phase["cfg"], number))
            phase_losses = {}
            channel_losses = {}
            streams_total = 0
            seconds = 0.0
            for batch in phase.get("batches", [phase.get("streams")]):

                # Build the streams, each on its own channel and sample origin
                streams = []
                checks = {}
                for index, entry in enumerate(batch):
                    kind, options, count = entry[:3]
                    channel = phase.get("channel_first", CHANNEL_FIRST) + index
                    first_sample = rng.randrange(0, 1 << 30)
                    if kind == "script":
                        stream = signals.ScriptStream(rng, channel, first_sample=first_sample, **options)
                        count = len(stream)
                    elif kind == "ca":
                        stream = signals.CaStream(rng, channel, first_sample=first_sample, **options)
                    else:
                        stream = signals.SecondaryStream(rng, channel, first_sample=first_sample, **options)
                        checks[index] = LockCheck(stream, entry[3] if len(entry) > 3 else {})
                    streams.append((stream, count))
                streams_total += len(streams)

                # Merge the prompts in time order, the first prompt of every channel first
                events = []
                for index, (stream, count) in enumerate(streams):
                    period = 4 if isinstance(stream, signals.SecondaryStream) else 1
                    events.extend((t * period, index, t) for t in range(count))
                events.sort()
                for position, (time_ms, index, t) in enumerate(events):
                    stream = streams[index][0]
                    channel = stream.channel
                    if position == len(streams):
                        # Let every mask fetch finish before the second prompts
                        vectors.write("w {}\n".format(phase.get("fetch_wait", 400)))
                    if phase.get("change_at", {}).get(index) == t:
                        vectors.write("t {} {}\n".format(channel, phase["bounds"][index]))
                    value, bitsync, edge_count = stream.prompt(t)
                    sample = stream.sample(t)
                    lost = model.prompt(channel, stream.slot, sample, value, stream.int_len, 1, bitsync, edge_count)
                    status = model.channel(channel).status()
                    vectors.write("p {} {} {} {} {} {} {} {} {}\n".format(
                        channel, stream.slot, sample, value, stream.int_len, int(bitsync), edge_count, status,
                        int(lost)))
                    if index in checks:
                        checks[index].after(t, model.channel(channel), lost)
                    prompts += 1
                    if lost:
                        losses += 1
                        phase_losses.setdefault(index, []).append(t)
                        channel_losses[channel] = channel_losses.get(channel, 0) + 1

                # Check the model's own true-loss delays against the bounds
                for index, change in phase.get("change_at", {}).items():
                    after = [t - change for t in phase_losses.get(index, []) if t >= change]
                    if not after or after[0] >= phase["bounds"][index]:
                        print("gen_vectors: FAIL model true loss on stream {} of {} not within {} prompts".format(
                            index, phase["name"], phase["bounds"][index]))
                        return 1
                    print("gen_vectors: {} stream {}: true loss after {} prompts".format(
                        phase["name"], index, after[0]))

                for stream, count in streams:
                    vectors.write("s {}\n".format(stream.channel))
                    model.stop(stream.channel)
                seconds = max([seconds] + [count * (4 if isinstance(stream, signals.SecondaryStream) else 1) / 1000
                                           for stream, count in streams])
                lock_checks.extend((phase["name"], check) for check in checks.values())

            print("gen_vectors: phase {} cfg {:08x}: {} streams, {:.1f} s, {} losses on {}, {} records".format(
                phase["name"], phase["cfg"], streams_total, seconds, sum(channel_losses.values()), channel_losses,
                len(model.records) - records_before))
            records_before = len(model.records)
        vectors.write("e\n")

    with open(os.path.join(out_dir, prefix + "_records.txt"), "w") as handle:
        for channel, count, fine, number, start, symbols in model.records:
            padded = symbols + [0] * (8 - count)
            handle.write("{} {} {} {} {} {}\n".format(channel, count, fine, number, start,
                                                      " ".join(str(v) for v in padded)))
    print("gen_vectors: {}: {} prompts, {} losses, {} records".format(prefix, prompts, losses, len(model.records)))
    for name, count in sorted(model.coverage.items()):
        print("gen_vectors: {} model case {}: {}".format(prefix, name, count))

    # Secondary locks of the model against the signal
    failed = 0
    by_phase = {}
    for name, check in lock_checks:
        errors = check.finish()
        summary = by_phase.setdefault(name, dict(streams=0, wrong=0, first={}, relock={}))
        summary["streams"] += 1
        summary["wrong"] += check.wrong > 0
        summary["first"][check.first_lock] = summary["first"].get(check.first_lock, 0) + 1
        for delay in check.relocks:
            summary["relock"][delay] = summary["relock"].get(delay, 0) + 1
        if errors and (check.expect or check.wrong):
            failed += 1
            if failed <= 20:
                print("gen_vectors: FAIL {} channel {}: {}".format(name, check.stream.channel, "; ".join(errors)))
    for name, summary in by_phase.items():
        first = ", ".join("{} on prompt {}".format(n, k) for k, n in sorted(summary["first"].items(),
                                                                            key=lambda item: (item[0] is None,
                                                                                              item[0] or 0)))
        relock = ", ".join("{} after {}".format(n, k) for k, n in sorted(summary["relock"].items()))
        print("gen_vectors: {} {}: {} secondary streams, {} with a wrong lock, first locks: {}, new locks after a "
              "loss: {}".format(prefix, name, summary["streams"], summary["wrong"], first, relock or "none"))
    if failed:
        print("gen_vectors: FAIL {} secondary streams of the model against their signals".format(failed))
        return 1
    return 0


def main():
    out_dir = sys.argv[1] if len(sys.argv) > 1 else "."
    case = sys.argv[2] if len(sys.argv) > 2 else ""
    status = 0
    if case in ("", "lowcn0", "lowcn0_long"):
        status |= write_sequences(out_dir, "sync", phases(case == "lowcn0_long"), random.Random(20261221))
    if case in ("", "secondary_data"):
        status |= write_sequences(out_dir, "sec_data", secondary_phases(random.Random(20261222)),
                                  random.Random(20261223))
    return status


if __name__ == "__main__":
    sys.exit(main())
