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


def main():
    out_dir = sys.argv[1] if len(sys.argv) > 1 else "."
    case = sys.argv[2] if len(sys.argv) > 2 else ""
    long_run = case == "lowcn0_long"
    rng = random.Random(20261221)
    model = Model(0, signals.CODES)
    prompts = 0
    losses = 0
    records_before = 0
    with open(os.path.join(out_dir, "sync_vectors.txt"), "w") as vectors:
        for number, phase in enumerate(phases(long_run)):
            model.set_config(phase["cfg"])
            vectors.write("c {:08x} {}\n".format(phase["cfg"], number))

            # Build the streams, each on its own channel and sample origin
            streams = []
            for index, (kind, options, count) in enumerate(phase["streams"]):
                channel = CHANNEL_FIRST + index
                first_sample = rng.randrange(0, 1 << 30)
                if kind == "script":
                    stream = signals.ScriptStream(rng, channel, first_sample=first_sample, **options)
                    count = len(stream)
                elif kind == "ca":
                    stream = signals.CaStream(rng, channel, first_sample=first_sample, **options)
                else:
                    stream = signals.SecondaryStream(rng, channel, first_sample=first_sample, **options)
                streams.append((stream, count))

            # Merge the prompts in time order, the first prompt of every channel first
            events = []
            for index, (stream, count) in enumerate(streams):
                period = 4 if isinstance(stream, signals.SecondaryStream) else 1
                events.extend((t * period, index, t) for t in range(count))
            events.sort()
            phase_losses = {}
            for position, (time_ms, index, t) in enumerate(events):
                stream = streams[index][0]
                channel = stream.channel
                if position == len(streams):
                    # Let every mask fetch finish before the second prompts
                    vectors.write("w 400\n")
                if phase["change_at"].get(index) == t:
                    vectors.write("t {} {}\n".format(channel, phase["bounds"][index]))
                value, bitsync, edge_count = stream.prompt(t)
                sample = stream.sample(t)
                lost = model.prompt(channel, stream.slot, sample, value, stream.int_len, 1, bitsync, edge_count)
                status = model.channel(channel).status()
                vectors.write("p {} {} {} {} {} {} {} {} {}\n".format(
                    channel, stream.slot, sample, value, stream.int_len, int(bitsync), edge_count, status,
                    int(lost)))
                prompts += 1
                if lost:
                    losses += 1
                    phase_losses.setdefault(index, []).append(t)

            # Check the model's own true-loss delays against the bounds
            for index, change in phase["change_at"].items():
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
            seconds = max(count * (4 if isinstance(stream, signals.SecondaryStream) else 1)
                          for stream, count in streams) / 1000
            print("gen_vectors: phase {} cfg {:08x}: {} streams, {:.0f} s, {} losses on {}, {} records".format(
                phase["name"], phase["cfg"], len(streams), seconds, sum(len(v) for v in phase_losses.values()),
                {streams[k][0].channel: len(v) for k, v in phase_losses.items()}, len(model.records) - records_before))
            records_before = len(model.records)
        vectors.write("e\n")

    with open(os.path.join(out_dir, "sync_records.txt"), "w") as handle:
        for channel, count, fine, number, start, symbols in model.records:
            padded = symbols + [0] * (8 - count)
            handle.write("{} {} {} {} {} {}\n".format(channel, count, fine, number, start,
                                                      " ".join(str(v) for v in padded)))
    print("gen_vectors: {} prompts, {} losses, {} records".format(prompts, losses, len(model.records)))
    for name, count in sorted(model.coverage.items()):
        print("gen_vectors: model case {}: {}".format(name, count))
    return 0


if __name__ == "__main__":
    sys.exit(main())
