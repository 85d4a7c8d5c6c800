#!/usr/bin/env python3
"""False-loss rate and true-loss delay of symbol sync at low C/N0, from the sync model"""
import argparse
import math
import multiprocessing
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import signals  # noqa: E402
from sync_model import Config, Model  # noqa: E402


def run_stream(cfg_word, stream, count, change_at=None, locks=None):
    """Loss prompts of one channel up to the first loss at or after change_at, and whether the channel was
    in sync at change_at. A list in locks collects the prompt and the index error of every secondary lock."""
    model = Model(cfg_word, signals.CODES)
    channel = model.channel(1)
    losses = []
    in_sync = False
    locked = False
    for t in range(count):
        if t == change_at:
            in_sync = channel.status() & 3 != 0
        value, bitsync, edge_count = stream.prompt(t)
        if model.prompt(1, stream.slot, stream.sample(t), value, stream.int_len, 1, bitsync, edge_count):
            losses.append(t)
            if change_at is not None and t >= change_at:
                break
        if locks is not None and channel.locked and not locked:
            locks.append((t, (channel.index - stream.index(t)) % stream.length))
        locked = channel.locked
        # Keep the record list short, only the loss events matter here
        model.records.clear()
    if change_at is None:
        return losses
    return losses, in_sync


def false_ca(job):
    cn0, lead, seconds, seed = job
    rng = random.Random(seed)
    stream = signals.CaStream(rng, 1, cn0, edge=rng.randrange(20), handover_at=0)
    losses = run_stream(Config.word_of(lead=lead, sec_enable=0), stream, seconds * 1000)
    return len(losses), sum(1 for t in losses if t < 5000)


def false_secondary(job):
    cn0, loss_count, limit, seconds, seed = job
    rng = random.Random(seed)
    stream = signals.SecondaryStream(rng, 1, cn0, phase=rng.randrange(25))
    cfg = Config.word_of(lead=6, sec_enable=1, limit=limit, loss_count=loss_count)
    locks = []
    losses = run_stream(cfg, stream, seconds * 250, locks=locks)
    return len(losses), sum(1 for t, error in locks if error), locks[0][0] if locks else None


def delay_ca(job):
    kind, cn0, lead, seed = job
    rng = random.Random(seed)
    edge = rng.randrange(20)
    change = 5000
    options = dict(edge=edge, handover_at=0)
    if kind == "moved":
        options.update(move_at=change, moved_edge=(edge + 1 + rng.randrange(19)) % 20)
    else:
        options.update(remove_at=change)
    stream = signals.CaStream(rng, 1, cn0, **options)
    losses, in_sync = run_stream(Config.word_of(lead=lead, sec_enable=0), stream, change + 60000, change)
    if not in_sync:
        return None
    early = sum(1 for t in losses if t < change)
    after = [t - change for t in losses if t >= change]
    transitions = None
    if kind == "moved" and after:
        # Data transitions at the new edge up to the loss
        new_edge = options["moved_edge"]
        transitions = 0
        bit_first = (change - new_edge) // 20 + 1
        for bit in range(bit_first, (change + after[0] - new_edge) // 20 + 1):
            if stream.data(1, bit) != stream.data(1, bit - 1):
                transitions += 1
    return early, (after[0] if after else None), transitions


def delay_secondary(job):
    cn0, loss_count, seed = job
    rng = random.Random(seed)
    change = 2500
    stream = signals.SecondaryStream(rng, 1, cn0, phase=rng.randrange(25), remove_at=change)
    cfg = Config.word_of(lead=6, sec_enable=1, limit=3, loss_count=loss_count)
    losses, in_sync = run_stream(cfg, stream, change + 5000, change)
    if not in_sync:
        return "out"
    after = [t - change for t in losses if t >= change]
    return after[0] if after else None


def lock_probe(job):
    """Noise-free signs of a code at one start phase of the first prompt that sees it and one pattern of data
    bits, one per secondary period: the prompt of the first lock and the number of locks at a wrong index"""
    length, mask, limit, phase, pattern, periods = job
    cfg = Config.word_of(lead=6, sec_enable=1, limit=limit, loss_count=0)
    model = Model(cfg, {1: (length, mask)})
    channel = model.channel(0)
    channel.mask_valid = True
    first = None
    wrong = 0
    locked = False
    for t in range(periods * length - phase):
        position = t + phase
        negative = (mask >> (position % length)) & 1 ^ (pattern >> (position // length)) & 1
        model.prompt(0, 1, t, -1000 if negative else 1000)
        if channel.locked and not locked:
            first = t + 1 if first is None else first
            wrong += channel.index != position % length
        locked = channel.locked
    return first, wrong


def disagree_probability(cn0, limit, length=25):
    # Per-symbol chance that the mismatch count lies strictly between limit and length - limit
    flip = 0.5 * math.erfc(math.sqrt(2.0 * 10.0 ** (cn0 / 10.0) * 4e-3) / math.sqrt(2.0))
    total = 0.0
    for k in range(limit + 1, length - limit):
        total += math.comb(length, k) * flip ** k * (1.0 - flip) ** (length - k)
    return total


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seconds", type=int, default=100, help="signal seconds per trial")
    parser.add_argument("--trials", type=int, default=20, help="trials per configuration")
    parser.add_argument("--sec-seconds", type=int, default=200, help="signal seconds per secondary trial")
    parser.add_argument("--sec-trials", type=int, default=50, help="secondary trials per configuration")
    parser.add_argument("--delays", type=int, default=0, help="true-loss trials per configuration")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--parts", default="ca,sec", help="comma-separated parts: ca, sec, lock")
    parser.add_argument("--delay-parts", default="ca,sec", help="true-loss delays of these parts: ca, sec")
    parser.add_argument("--cn0", default="25,30", help="C/N0 values in dB-Hz")
    args = parser.parse_args()
    pool = multiprocessing.Pool(args.jobs)
    total = args.seconds * args.trials
    parts = args.parts.split(",")
    levels = [int(v) for v in args.cn0.split(",")]

    # Secondary lock on noise-free signs: every start phase and data pattern of eight secondary periods
    if "lock" in parts:
        print("Secondary lock, noise-free signs, every start phase and pattern of 8 data bits")
        for length, mask, limit in ((5, 0x03, 0), (3, 0x1, 0), (4, 0x7, 0), (2, 0x2, 0), (4, 0x5, 0), (5, 0x03, 3)):
            jobs = [(length, mask, limit, phase, pattern, 8) for phase in range(length) for pattern in range(256)]
            results = pool.map(lock_probe, jobs)
            firsts = {}
            for first, wrong in results:
                firsts[first] = firsts.get(first, 0) + 1
            print("lock {} chips mask {:#x} limit {}: {} runs, {} with a wrong lock, first lock on prompt {}".format(
                length, mask, limit, len(jobs), sum(1 for r in results if r[1]),
                ", ".join("{}: {}".format(k, n) for k, n in sorted(firsts.items(),
                                                                   key=lambda item: (item[0] is None, item[0] or 0)))),
                flush=True)

    if "ca" in parts:
        print("Bit sync, C/A 1 ms prompts, random data, edge from a handover, {} x {} s".format(args.trials, args.seconds))
    for cn0 in levels if "ca" in parts else []:
        for lead in (3, 4, 6, 8, 10):
            jobs = [(cn0, lead, args.seconds, 1000 * lead + cn0 * 100000 + k) for k in range(args.trials)]
            results = pool.map(false_ca, jobs)
            count = sum(r[0] for r in results)
            print("ca cn0 {} lead {}: {} losses in {} s, {:.2e} per s, {} of them in the first 5 s".format(
                cn0, lead, count, total, count / total, sum(r[1] for r in results)), flush=True)

    total = args.sec_seconds * args.sec_trials
    if "sec" in parts:
        print("Secondary sync, 4 ms prompts, 25 chips, random data, limit 3, {} x {} s".format(
            args.sec_trials, args.sec_seconds))
    for cn0 in levels if "sec" in parts else []:
        q = disagree_probability(cn0, 3)
        for loss_count in range(1, 8):
            jobs = [(cn0, loss_count, 3, args.sec_seconds, 7000 * loss_count + cn0 * 100000 + k)
                    for k in range(args.sec_trials)]
            results = pool.map(false_secondary, jobs)
            computed = 10.0 * q ** loss_count * (1.0 - q)
            firsts = sorted(r[2] for r in results if r[2] is not None)
            print("sec cn0 {} loss {}: {} losses in {} s, {:.2e} per s, computed {:.1e} per s, {} locks at a wrong "
                  "index, first lock after a median {} and at most {} prompts, {} trials without a lock".format(
                      cn0, loss_count, sum(r[0] for r in results), total, sum(r[0] for r in results) / total,
                      computed, sum(r[1] for r in results), firsts[len(firsts) // 2] + 1 if firsts else None,
                      firsts[-1] + 1 if firsts else None, len(results) - len(firsts)), flush=True)

    delay_parts = args.delay_parts.split(",")
    if args.delays:
        print("True loss, {} trials each, 5 s (C/A) or 10 s (secondary) of signal before the change, channels in "
              "sync at the change".format(
            args.delays))
        for kind, cn0 in (("moved", 30), ("moved", 25), ("moved", 60), ("removed", 30), ("removed", 25)):
            if "ca" not in delay_parts:
                break
            jobs = [(kind, cn0, 6, 9000000 + cn0 * 1000 + k) for k in range(args.delays)]
            results = pool.map(delay_ca, jobs)
            out = sum(1 for r in results if r is None)
            results = [r for r in results if r is not None]
            delays = sorted(r[1] for r in results if r[1] is not None)
            missed = sum(1 for r in results if r[1] is None)
            early = sum(r[0] for r in results)
            line = ("ca {} cn0 {} lead 6: {} out of sync at the change, median {} prompts, 99% {}, largest {}, {} not "
                    "lost in 60 s, {} earlier losses").format(kind, cn0, out, delays[len(delays) // 2],
                                                              delays[int(0.99 * (len(delays) - 1))], delays[-1],
                                                              missed, early)
            transitions = [r[2] for r in results if r[2] is not None]
            if kind == "moved":
                line += ", largest {} transitions at the new edge".format(max(transitions))
            print(line, flush=True)
        for loss_count in range(1, 8) if "sec" in delay_parts else []:
            jobs = [(25, loss_count, 8000000 + 100 * loss_count + k) for k in range(args.delays)]
            results = pool.map(delay_secondary, jobs)
            out = sum(1 for d in results if d == "out")
            delays = sorted(d for d in results if d not in (None, "out"))
            print("sec removed cn0 25 loss {}: {} out of lock at the change, median {} prompts, largest {}, {} of {} "
                  "lost".format(loss_count, out, delays[len(delays) // 2], delays[-1], len(delays),
                                args.delays - out), flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
