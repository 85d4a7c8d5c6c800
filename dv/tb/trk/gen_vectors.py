#!/usr/bin/env python3
"""Write samples, codes, commands and expected results for the itz_trk testbench."""
import copy
import os
import re
import sys

import numpy as np

sys.dont_write_bytecode = True
import trk_model as tm  # noqa: E402

SEED = 20261
NUM_SLOTS = 8
CHIP_RATE = 1.023e6


def make_slots(rng):
    slots = {}
    for slot in range(NUM_SLOTS):
        boc = slot in (4, 5)
        length = 4092 if boc else 1023
        chips = rng.integers(0, 2, length)
        sec_len = {4: 25, 5: 100, 6: 20}.get(slot, 0)
        sec_mask = int(rng.integers(0, 1 << 62)) | (int(rng.integers(0, 1 << 38)) << 62) if sec_len else 0
        sec_mask &= (1 << sec_len) - 1 if sec_len else 0
        slots[slot] = tm.Slot(chips, int(boc), sec_len, sec_mask)
    # Give the last C/A slot a 25-chip secondary code from its own generator
    side = np.random.default_rng(SEED + 7)
    slots[7].sec_len = 25
    slots[7].sec_mask = int(side.integers(0, 1 << 25))
    return slots


def nco_terms(fs, doppler, rate=0.0, jerk=0.0, chip=0, frac=0.0):
    """Register values for a channel with the given Doppler, rate and jerk (Hz, Hz/s, Hz/s^2)."""
    freq = int(round(doppler / fs * 2**64)) & tm.M64
    carr_rate = int(round(rate / fs**2 * 2**64)) & tm.M32
    carr_jerk = int(round(jerk / fs**3 * 2**96)) & tm.M32
    code_freq = int(round((CHIP_RATE + doppler / 1540.0) / fs * 2**64)) & tm.M64
    code_rate = int(round(rate / 1540.0 / fs**2 * 2**64)) & tm.M32
    code_jerk = int(round(jerk / 1540.0 / fs**3 * 2**96)) & tm.M32
    return dict(carr_freq=freq, carr_rate=carr_rate, carr_jerk=carr_jerk, code_freq=code_freq,
                code_rate=code_rate, code_jerk=code_jerk, code_chip=chip,
                code_frac=int(frac * 2**32) & tm.M32)


def make_samples(rng, count, fs, signals, slots):
    """Quantized sum of the given signals and noise."""
    n = np.arange(count, dtype=np.float64)
    total = (rng.normal(0, 1.5, count) + 1j * rng.normal(0, 1.5, count))
    for sig in signals:
        slot = slots[sig["slot"]]
        t = (n - sig["start"]) / fs
        chip_pos = sig["chip"] + (CHIP_RATE + sig["doppler"] / 1540.0) * t
        chip_pos += 0.5 * sig["rate"] / 1540.0 * t**2
        index = np.floor(chip_pos).astype(np.int64)
        code = 1 - 2 * slot.chips[np.mod(index, slot.length)]
        if "sec" in sig:
            sec = (sig["sec"] + index // slot.length) % slot.sec_len
            code = code * (1 - 2 * ((slot.sec_mask >> sec) & 1))
        if slot.boc:
            code = code * np.where((chip_pos - index) < 0.5, 1, -1)
        phase = sig["doppler"] * t + 0.5 * sig["rate"] * t**2
        total += sig["amp"] * code * np.exp(2j * np.pi * phase)
    si = np.clip(np.round(total.real), -7, 7).astype(np.int64)
    sq = np.clip(np.round(total.imag), -7, 7).astype(np.int64)
    return ((si & 15) << 4 | (sq & 15)).astype(np.uint8)


class Scenario:
    def __init__(self, name, strobe, count):
        self.name, self.strobe, self.count = name, strobe, count
        self.cmds = []
        self.updates = []
        self.channels = []
        self.stops = []
        self.epoch = None
        self.hold = (0, 0)
        self.delay = 400
        self.required_margin = 6000
        self.high_dynamic = True

    def start(self, at, ch, start, slot, int_len, spacing, terms, mode=2, sec=0, carr_phase=0,
              updates=None, after=None, holds=None):
        st = tm.State(slot=slot, int_len=int_len, spacing=spacing, mode=mode, sec=sec,
                      carr_phase=carr_phase, **terms)
        inc = sum(1 for c in self.channels if c["ch"] == ch)
        self.channels.append(dict(ch=ch, inc=inc, st=st, start=start, updates=updates or {},
                                  until=after, holds=holds or {}))
        self.cmds.append((at, "S", ch, st, start, carr_phase, terms))

    def stop(self, at, ch):
        self.cmds.append((at, "T", ch))


def fmt_start(cmd):
    at, _, ch, st, start, carr_phase, terms = cmd
    return "%d S %d %d %d %d %d %x %x %x %x %d %x %x %x %x %d %d" % (
        at, ch, st.mode, st.slot, st.int_len, st.spacing, terms["carr_freq"], terms["carr_rate"],
        terms["carr_jerk"], carr_phase & tm.M32, terms["code_chip"], terms["code_frac"],
        terms["code_freq"], terms["code_rate"], terms["code_jerk"], st.sec, start)


def channel_count():
    """Channels of the build, from ITZ_NUM_CH in RTL_DEFINES (48 unless given)."""
    match = re.search(r"(?:^|\s)ITZ_NUM_CH=(\d+)", os.environ.get("RTL_DEFINES", ""))
    return int(match.group(1)) if match else 48


def fit_channels(sc, count):
    """Map the channels of a scenario onto 0 to count - 1 in the order of their first start."""
    order = []
    for cmd in sorted(sc.cmds, key=lambda c: c[0]):
        if cmd[1] == "S" and cmd[2] not in order:
            order.append(cmd[2])
    mapping = {ch: index for index, ch in enumerate(order[:count])}
    sc.cmds = [(cmd[0], cmd[1], mapping[cmd[2]]) + tuple(cmd[3:])
               for cmd in sc.cmds if cmd[2] in mapping]
    sc.channels = [dict(chan, ch=mapping[chan["ch"]]) for chan in sc.channels if chan["ch"] in mapping]
    sc.stops = [(mapping[ch], reason) for ch, reason in sc.stops if ch in mapping]
    if len(order) > count:
        print("%s: channels %s left out at %d channels" % (sc.name, sorted(order[count:]), count))


def write_scenario(out, sc, samples, slots):
    if channel_count() < 48:
        fit_channels(sc, channel_count())
    path = os.path.join(out, sc.name)
    os.makedirs(path, exist_ok=True)
    with open(os.path.join(path, "cfg.txt"), "w") as f:
        f.write("%d %d %d %d %d\n" % (sc.strobe, sc.count, sc.hold[0], sc.hold[1], sc.delay))
    with open(os.path.join(path, "cmds.txt"), "w") as f:
        for cmd in sorted(sc.cmds, key=lambda c: c[0]):
            if cmd[1] == "S":
                f.write(fmt_start(cmd) + "\n")
            elif cmd[1] == "T":
                f.write("%d T %d\n" % (cmd[0], cmd[2]))
        if sc.epoch is not None:
            f.write("%d E %d\n" % (sc.epoch[0], sc.epoch[1] - sc.epoch[0]))
        f.write("-1 X 0\n")
    dump_lines, upd_lines, latch_lines = [], [], []
    mask = 0
    total = 0
    for chan in sc.channels:
        end = max(chan["start"], chan["until"]) if chan["until"] is not None else sc.count
        epoch = sc.epoch[1] if sc.epoch is not None else None
        dumps, latch = tm.run_channel(chan["st"], chan["start"], end, samples, slots,
                                      chan["updates"], epoch, sc.high_dynamic)
        for d in dumps:
            required = int(d["sample"] < sc.count - sc.required_margin and chan["until"] is None
                           and sc.name != "overrun")
            total += required
            dump_lines.append("%d %d %d %d %d %x %d %d %d %s" % (
                chan["ch"], chan["inc"], d["index"], required, d["sample"], d["frac"], d["mode"], d["boc"],
                d["epoch"], " ".join(str(a) for a in d["acc"])))
        for index, upd in chan["updates"].items():
            upd_lines.append("%d %d %d %d %x %d %d %d %d %x %x %x %x %d %x %x %x %x %d" % (
                chan["ch"], chan["inc"], index, upd.get("until", 0), upd["mask"], upd["mode"],
                upd["slot"], upd["int_len"], upd["spacing"], upd["carr_freq"], upd["carr_rate"],
                upd["carr_jerk"], upd["carr_phase"], upd["code_chip"], upd["code_frac"],
                upd["code_freq"], upd["code_rate"], upd["code_jerk"], upd["sec"]))
        for index, until in chan["holds"].items():
            upd_lines.append("%d %d %d %d 0 0 0 0 0 0 0 0 0 0 0 0 0 0 0" % (
                chan["ch"], chan["inc"], index, until))
        if epoch is not None and chan.get("in_mask"):
            mask |= 1 << chan["ch"]
            if chan.get("latch_ok", True):
                latch_lines.append("%d 1 %d %d %d %d %d %x" % (
                    chan["ch"], latch["frac"], latch["chip"], latch["sec"], latch["phase"],
                    latch["cycles"], latch["freq"]))
            else:
                latch_lines.append("%d 0 0 0 0 0 0 0" % chan["ch"])
    with open(os.path.join(path, "exp_dumps.txt"), "w") as f:
        f.write("\n".join(dump_lines + ["-1"]) + "\n")
    with open(os.path.join(path, "updates.txt"), "w") as f:
        f.write("\n".join(upd_lines + ["-1"]) + "\n")
    with open(os.path.join(path, "exp_latch.txt"), "w") as f:
        f.write("%x\n" % mask)
        f.write("\n".join(latch_lines + ["-1"]) + "\n")
    with open(os.path.join(path, "exp_stops.txt"), "w") as f:
        f.write("\n".join(["%d %d" % s for s in sc.stops] + ["-1 0"]) + "\n")
    print("%s: %d channel starts, %d expected dumps (%d required), epoch mask %x" % (
        sc.name, len(sc.channels), len(dump_lines), total, mask))


def update(mask_bits, base=None, **kw):
    upd = dict(mode=2, slot=0, int_len=1, spacing=0, carr_freq=0, carr_rate=0, carr_jerk=0,
               carr_phase=0, code_chip=0, code_frac=0, code_freq=0, code_rate=0, code_jerk=0,
               sec=0)
    if base:
        upd.update(base)
    upd.update(kw)
    upd["mask"] = sum(1 << b for b in mask_bits)
    return upd


def scenario_corr(slots):
    fs = 8.184e6
    sc = Scenario("corr", 12, 115000)
    t0 = nco_terms(fs, 1234.5, chip=700, frac=0.3)
    u0 = update([tm.FLD_CARR_FREQ, tm.FLD_CODE_FREQ, tm.FLD_CODE_PHASE, tm.FLD_CARR_PHASE,
                 tm.FLD_SPACING],
                base=nco_terms(fs, 1240.0), code_chip=3, code_frac=0x9000_0000,
                carr_phase=0xC000_0000, spacing=(96 << 8) | 32)
    sc.start(100, 0, 1000, 0, 1, (128 << 8) | 64, t0, updates={2: u0})
    t1 = nco_terms(fs, -2500.0, rate=300.0, jerk=20.0, chip=4000, frac=0.7)
    # A negative code phase step wraps below chip zero or stays inside the code
    u1 = update([tm.FLD_CODE_PHASE], code_chip=0xFFE, code_frac=0x4000_0000)
    sc.start(100, 1, 3000, 4, 1, (48 << 8) | 16, t1, sec=3, updates={1: u1})
    # A faster code clock keeps the 20-period integration short
    t2 = nco_terms(5.115e6, 500.0, rate=-100.0, chip=10, frac=0.1)
    sc.start(200, 2, 700, 1, 20, (128 << 8) | 64, t2)
    t5 = nco_terms(fs, -300.0, chip=1020, frac=0.9)
    u5 = update([tm.FLD_INT_LEN, tm.FLD_SEC_INDEX, tm.FLD_CARR_RATE], int_len=3, sec=0,
                carr_rate=nco_terms(fs, 0, rate=50.0)["carr_rate"])
    sc.start(50, 5, 0, 6, 1, (100 << 8) | 50, t5, sec=7, updates={0: u5})
    t3 = nco_terms(fs, 800.0, chip=5)
    sc.start(55000, 3, 60000, 2, 2, (64 << 8) | 32, t3)
    # Bump-jump steps of -0.5 and +0.5 chip, the last one with a written secondary index
    t4 = nco_terms(fs, 1900.0, chip=1015, frac=0.6)
    back = dict(code_chip=0xFFF, code_frac=0x8000_0000)
    u4 = {0: update([tm.FLD_CODE_PHASE], **back),
          2: update([tm.FLD_CODE_PHASE], code_chip=0, code_frac=0x8000_0000),
          4: update([tm.FLD_CODE_PHASE, tm.FLD_SEC_INDEX], sec=11, **back)}
    sc.start(150, 4, 2000, 7, 1, (128 << 8) | 64, t4, sec=20, updates=u4)
    # A step forward of nearly a whole period, past the end of the period that follows the boundary, in a
    # two-period integration with a secondary code
    t6 = nco_terms(fs, -700.0, chip=500, frac=0.2)
    u6 = {0: update([tm.FLD_CODE_PHASE], code_chip=1022, code_frac=0xFD70_A3D7)}
    sc.start(160, 6, 2500, 7, 2, (128 << 8) | 64, t6, sec=9, updates=u6)
    sc.epoch = (40000, 40002)
    for chan in sc.channels:
        chan["in_mask"] = chan["ch"] != 3
    return sc


def check_step_spans(sc, samples, slots):
    """Stop unless the integration after every code phase step holds int_len periods less the step."""
    for chan in sc.channels:
        dumps, _ = tm.run_channel(chan["st"], chan["start"], sc.count, samples, slots, chan["updates"],
                                  high_dynamic=sc.high_dynamic)
        for index, upd in sorted(chan["updates"].items()):
            if not upd["mask"] >> tm.FLD_CODE_PHASE & 1 or index + 2 >= len(dumps):
                continue
            if upd["mask"] >> tm.FLD_SLOT & 1 or upd["mask"] >> tm.FLD_CODE_FREQ & 1:
                continue
            step = (tm.sext(upd["code_chip"], 12) << 32 | upd["code_frac"]) / 2.0 ** 32
            length = slots[chan["st"].slot].length
            int_len = upd["int_len"] if upd["mask"] >> tm.FLD_INT_LEN & 1 else chan["st"].int_len
            span = dumps[index + 2]["sample"] - dumps[index + 1]["sample"]
            per_sample = chan["st"].cfreq / 2.0 ** 64
            want = (int_len * length - step) / per_sample
            print("%s: ch %d step %+.3f chip at sample %d, next dump %d samples (%.1f expected)" % (
                sc.name, chan["ch"], step, dumps[index + 1]["sample"], span, want))
            if abs(span - want) > 2.0:
                raise SystemExit("%s: ch %d dump after the step holds %d samples, %.1f expected" % (
                    sc.name, chan["ch"], span, want))


def scenario_secedge(slots, samples):
    fs = 8.184e6
    sc = Scenario("secedge", 12, 45000)
    widest = (255 << 8) | 192
    # C/A code with a 25-chip secondary code, one period edge per dump
    sc.start(20, 40, 200, 7, 1, widest, nco_terms(fs, 700.0, chip=1000, frac=0.5), sec=5)
    # BOC code of 4,092 chips with a 25-chip secondary code, two period edges
    sc.start(30, 41, 300, 4, 1, widest, nco_terms(fs, -1100.0, chip=4080, frac=0.25), sec=5)
    # Period edge inside a two-period integration
    sc.start(40, 42, 500, 7, 2, (255 << 8) | 255, nco_terms(fs, 700.0, chip=1000, frac=0.5),
             sec=5)
    # Check that the dumps do not depend on the channel's secondary index
    for chan in sc.channels:
        moved = copy.deepcopy(chan["st"])
        moved.sec = (moved.sec + 7) % slots[moved.slot].sec_len
        own, _ = tm.run_channel(chan["st"], chan["start"], sc.count, samples, slots, {})
        other, _ = tm.run_channel(moved, chan["start"], sc.count, samples, slots, {})
        differ = sum(1 for a, b in zip(own, other) if a["acc"] != b["acc"])
        print("secedge: ch %d, %d dumps, %d differ with the secondary index moved by 7" % (
            chan["ch"], len(own), differ))
        if differ:
            raise SystemExit("secedge: ch %d dumps depend on the channel's secondary index" % chan["ch"])
    return sc


def scenario_quarter(slots, samples):
    fs = 8.184e6
    sc = Scenario("quarter", 12, 90000)
    fine_spacing = (128 << 8) | 64
    # Fine 4,092-chip channels inside a quarter, on a quarter boundary and just before an epoch
    sc.start(20, 43, 300, 4, 1, fine_spacing, nco_terms(fs, -1100.0, chip=3000, frac=0.4), mode=1)
    sc.start(25, 44, 3000, 4, 1, fine_spacing, nco_terms(fs, -2500.0, rate=300.0, chip=1023),
             mode=1, sec=24)
    sc.start(30, 45, 500, 5, 1, fine_spacing, nco_terms(fs, 600.0, chip=4091, frac=0.9), mode=1,
             sec=99)
    # A C/A channel in fine mode keeps whole-period dumps
    sc.start(35, 46, 700, 7, 1, fine_spacing, nco_terms(fs, 700.0, chip=1000, frac=0.5), mode=1,
             sec=5)
    # Switch to track at the boundary that starts a code period, with a step back of half a chip
    track = update([tm.FLD_MODE, tm.FLD_CODE_PHASE, tm.FLD_SPACING], mode=2, code_chip=0xFFF,
                   code_frac=0x8000_0000, spacing=(32 << 8) | 8)
    sc.start(40, 47, 1000, 4, 1, fine_spacing, nco_terms(fs, -1100.0, chip=2500), mode=1,
             sec=5, updates={4: track})
    # Switch to track at a boundary inside the period, which ends quarter mode all the same
    inside = update([tm.FLD_MODE, tm.FLD_CODE_PHASE], mode=2, code_chip=0, code_frac=0x8000_0000)
    sc.start(45, 38, 1200, 4, 1, fine_spacing, nco_terms(fs, -1100.0, chip=2500), mode=1,
             sec=5, updates={3: inside})
    # Check the dump spans and the epoch flags against the quarter rule
    for chan in sc.channels:
        dumps, _ = tm.run_channel(chan["st"], chan["start"], sc.count, samples, slots,
                                  chan["updates"])
        length = slots[chan["st"].slot].length
        per_chip = 2.0 ** 64 / chan["st"].cfreq
        spans = [b["sample"] - a["sample"] for a, b in zip(dumps, dumps[1:])]
        fine = [s for s, d in zip(spans, dumps[1:]) if d["mode"] == 1]
        want = (1023 if length == 4092 else length) * per_chip
        flags = "".join(str(d["epoch"]) for d in dumps)
        print("quarter: ch %d, %d dumps, fine spans %s samples (%.0f expected), epoch flags %s" % (
            chan["ch"], len(dumps), sorted(set(fine)), want, flags))
        if not fine or any(abs(s - want) > 2.0 for s in fine):
            raise SystemExit("quarter: ch %d fine dumps do not span %.0f samples" % (chan["ch"], want))
        if length == 4092 and flags.count("1") in (0, len(flags)):
            raise SystemExit("quarter: ch %d epoch flags do not follow the quarters" % chan["ch"])
    return sc


def scenario_control(slots):
    fs = 8.184e6
    sc = Scenario("control", 12, 46000)
    sc.start(50, 9, 100, 0, 1, (128 << 8) | 64, nco_terms(fs, 1000.0, chip=300),
             after=5200)
    sc.start(50, 10, 150, 1, 1, (128 << 8) | 64, nco_terms(fs, -700.0, chip=900))
    sc.epoch = (5000, 5002)
    sc.stop(5010, 9)
    sc.channels[0]["in_mask"] = True
    sc.channels[0]["latch_ok"] = False
    sc.channels[1]["in_mask"] = True
    sc.stops.append((9, 0))
    # Stop and reassign with a dump held in the FIFO
    sc.start(6000, 7, 6100, 0, 1, (128 << 8) | 64, nco_terms(fs, 1234.5, chip=1000),
             after=7000)
    sc.hold = (6000, 14000)
    sc.stop(7000, 7)
    sc.stops.append((7, 0))
    sc.start(9000, 7, 9500, 2, 1, (64 << 8) | 32, nco_terms(fs, -2000.0, chip=960, frac=0.5))
    # Stop and reassign with an update outstanding
    sc.start(22000, 8, 22100, 3, 1, (128 << 8) | 64, nco_terms(fs, 300.0, chip=990),
             after=25000, holds={0: 30000})
    sc.stop(25000, 8)
    sc.stops.append((8, 0))
    sc.start(27000, 8, 27500, 3, 1, (48 << 8) | 16, nco_terms(fs, 150.0, chip=960))
    return sc


def scenario_misc(slots, samples):
    fs = 8.184e6
    sc = Scenario("misc", 12, 40000)
    # Mode and slot change with a code phase step
    u20 = update([tm.FLD_MODE, tm.FLD_SLOT, tm.FLD_CODE_PHASE], mode=3, slot=2, code_chip=100,
                 code_frac=0x4000_0000)
    sc.start(0, 20, 100, 0, 1, (128 << 8) | 64, nco_terms(fs, 900.0, chip=600), updates={0: u20})
    # Start of a running channel stops it first
    sc.start(200, 21, 300, 1, 1, (128 << 8) | 64, nco_terms(fs, -900.0, chip=500), after=3000)
    sc.start(3000, 21, 4000, 3, 2, (96 << 8) | 48, nco_terms(fs, 2100.0, chip=40, frac=0.25))
    sc.stops.append((21, 0))
    # Start sample already overwritten
    sc.start(10000, 22, 2000, 2, 1, (128 << 8) | 64, nco_terms(fs, 0.0, chip=5), after=10000)
    sc.stops.append((22, 1))
    # Epoch on the sample where an update applies
    u23 = update([tm.FLD_CARR_PHASE, tm.FLD_CARR_FREQ], carr_phase=0x2000_0000,
                 carr_freq=nco_terms(fs, -1500.0)["carr_freq"])
    t23 = nco_terms(fs, -1480.0, chip=1000)
    sc.start(100, 23, 500, 6, 1, (128 << 8) | 64, t23, sec=2, updates={1: u23})
    probe = tm.State(slot=6, int_len=1, spacing=(128 << 8) | 64, sec=2, **t23)
    dumps, _ = tm.run_channel(probe, 500, 30000, samples, slots, {1: u23})
    epoch = dumps[2]["sample"]
    sc.epoch = (epoch - 2, epoch)
    # Answer late, after the block holding the boundary is complete, so the interlock must hold it
    u23["until"] = epoch + 600
    for chan in sc.channels:
        chan["in_mask"] = (chan["ch"], chan["inc"]) in ((20, 0), (21, 1), (23, 0))
    return sc


def scenario_terrestrial(slots):
    fs = 8.184e6
    sc = Scenario("terrestrial", 12, 30000)
    sc.high_dynamic = False
    # Jerk terms in starts and updates must have no effect in this build
    u30 = update([tm.FLD_CARR_JERK, tm.FLD_CARR_RATE, tm.FLD_CODE_FREQ],
                 base=nco_terms(fs, 1240.0, rate=200.0, jerk=400.0))
    sc.start(0, 30, 100, 0, 1, (128 << 8) | 64,
             nco_terms(fs, 1234.5, rate=300.0, jerk=500.0, chip=700, frac=0.3), updates={0: u30})
    sc.start(0, 31, 900, 4, 1, (48 << 8) | 16,
             nco_terms(fs, -2500.0, rate=-300.0, jerk=-50.0, chip=4080, frac=0.7), sec=3)
    sc.start(0, 32, 1500, 6, 1, (128 << 8) | 64, nco_terms(fs, -300.0, chip=1000), sec=7)
    return sc


def scenario_overrun(slots):
    fs = 8.184e6
    sc = Scenario("overrun", 12, 30000)
    rng = np.random.default_rng(SEED + 3)
    for ch in range(12):
        terms = nco_terms(fs, float(rng.uniform(-4000, 4000)), chip=int(rng.integers(0, 1023)))
        sc.start(20 + ch, ch, 100 + 37 * ch, ch % 4, 1, (128 << 8) | 64, terms)
        sc.stops.append((ch, 1))
    sc.hold = (2000, 24000)
    return sc


def scenario_fullload(slots):
    fs = 32.736e6
    sc = Scenario("fullload", 13, 100000)
    rng = np.random.default_rng(SEED + 4)
    for ch in range(48):
        slot = int(rng.integers(0, NUM_SLOTS))
        length = slots[slot].length
        terms = nco_terms(fs, float(rng.uniform(-5000, 5000)), rate=float(rng.uniform(-500, 500)),
                          chip=int(rng.integers(0, length)), frac=float(rng.uniform(0, 1)))
        sc.start(3 * ch, ch, 400 + 97 * ch, slot, 1, (128 << 8) | 64, terms)
    sc.delay = 3000
    sc.required_margin = 40000
    return sc


def main(out):
    rng = np.random.default_rng(SEED)
    slots = make_slots(rng)
    os.makedirs(out, exist_ok=True)
    with open(os.path.join(out, "slots.txt"), "w") as f:
        for slot in range(NUM_SLOTS):
            s = slots[slot]
            f.write("%d %d %d %x\n" % (s.length, s.boc, s.sec_len, s.sec_mask))
    with open(os.path.join(out, "chips.txt"), "w") as f:
        for slot in range(NUM_SLOTS):
            bits = list(slots[slot].chips) + [0] * (4096 - slots[slot].length)
            f.write("\n".join(str(int(b)) for b in bits) + "\n")
    fs = 8.184e6
    signals = [
        dict(slot=0, start=1000, chip=700.3, doppler=1234.5, rate=0.0, amp=1.2),
        dict(slot=4, start=3000, chip=4000.7, doppler=-2500.0, rate=300.0, amp=1.2),
        dict(slot=1, start=700, chip=10.1, doppler=500.0, rate=-100.0, amp=1.0),
        dict(slot=6, start=0, chip=1020.9, doppler=-300.0, rate=0.0, amp=1.0),
        dict(slot=7, start=200, chip=1000.5, doppler=700.0, rate=0.0, amp=1.0, sec=5),
        dict(slot=4, start=300, chip=4080.25, doppler=-1100.0, rate=0.0, amp=1.0, sec=5),
    ]
    samples = make_samples(rng, 180000, fs, signals, slots)
    with open(os.path.join(out, "samples.txt"), "w") as f:
        f.write("\n".join("%02x" % s for s in samples) + "\n")
    corr = scenario_corr(slots)
    check_step_spans(corr, samples, slots)
    write_scenario(out, corr, samples, slots)
    for build in (scenario_control, scenario_overrun, scenario_fullload):
        write_scenario(out, build(slots), samples, slots)
    write_scenario(out, scenario_misc(slots, samples), samples, slots)
    write_scenario(out, scenario_secedge(slots, samples), samples, slots)
    write_scenario(out, scenario_quarter(slots, samples), samples, slots)
    write_scenario(out, scenario_terrestrial(slots), samples, slots)
    print("vectors written to %s" % out)


if __name__ == "__main__":
    main(sys.argv[1] if len(sys.argv) > 1 else ".")
