"""Bit-accurate tracking lane model of the itz_trk unit document."""
import math

import numpy as np

M32 = (1 << 32) - 1
M64 = (1 << 64) - 1
M96 = (1 << 96) - 1
QUARTER_LENGTH = 4092
QUARTER_CHIPS = 1023

FLD_MODE, FLD_SLOT, FLD_INT_LEN, FLD_SPACING = 0, 1, 2, 3
FLD_CARR_FREQ, FLD_CARR_RATE, FLD_CARR_JERK = 4, 5, 6
FLD_CODE_PHASE, FLD_CARR_PHASE, FLD_SEC_INDEX, FLD_CODE_FREQ = 7, 8, 10, 11


def table():
    cos_t, sin_t = [], []
    for p in range(64):
        angle = 2.0 * math.pi * (p + 0.5) / 64
        cos_t.append(int(math.copysign(math.floor(abs(15 * math.cos(angle)) + 0.5), math.cos(angle))))
        sin_t.append(int(math.copysign(math.floor(abs(15 * math.sin(angle)) + 0.5), math.sin(angle))))
    return np.array(cos_t, dtype=np.int64), np.array(sin_t, dtype=np.int64)


COS_T, SIN_T = table()


def quarter_mode(st, slot):
    """Fine mode of a 4,092-chip slot counts quarter periods."""
    return st.mode == 1 and slot.length == QUARTER_LENGTH


def epoch_next(st, slot):
    """The next count end after a boundary with this state is a code epoch."""
    return int(not quarter_mode(st, slot) or st.chip == 3 * QUARTER_CHIPS)


def sext(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class Slot:
    def __init__(self, chips, boc, sec_len, sec_mask):
        self.chips = np.array(chips, dtype=np.int64)
        self.length = len(chips)
        self.boc = boc
        self.sec_len = sec_len
        self.sec_mask = sec_mask


class State:
    """Channel state at the start of one sample."""

    def __init__(self, **kw):
        self.mode = kw.get("mode", 2)
        self.slot = kw["slot"]
        self.int_len = kw["int_len"]
        self.spacing = kw["spacing"]
        self.carr = (kw.get("carr_phase", 0) & M32) << 32  # 96 bit cycles.phase
        self.freq = kw["carr_freq"] & M64
        self.rate = (kw.get("carr_rate", 0) & M32) << 32
        self.jerk = sext(kw.get("carr_jerk", 0), 32)
        self.chip = kw["code_chip"]
        self.cphase = (kw.get("code_frac", 0) & M32) << 32
        self.cfreq = kw["code_freq"] & M64
        self.crate = (kw.get("code_rate", 0) & M32) << 32
        self.cjerk = sext(kw.get("code_jerk", 0), 32)
        self.sec = kw.get("sec", 0)
        self.period = 0

    def copy(self):
        other = State.__new__(State)
        other.__dict__.update(self.__dict__)
        return other


def _excl_cumsum(values, dtype):
    out = np.zeros(len(values) + 1, dtype=dtype)
    np.cumsum(values, out=out[1:])
    return out


def _rate_terms(rate0, jerk, count):
    k = np.arange(count, dtype=np.uint64)
    acc = np.uint64(rate0 & M64) + k * np.uint64(jerk & M64)
    return acc, acc.view(np.int64) >> np.int64(32)


class Segment:
    """Samples [n0, n0 + count) from one state without updates."""

    def __init__(self, st, slot, n0, count, samples, high_dynamic=True):
        self.st, self.slot, self.n0, self.count = st, slot, n0, count
        m = count + 1
        jerk = st.jerk if high_dynamic else 0
        cjerk = st.cjerk if high_dynamic else 0
        self.rate_acc, rate = _rate_terms(st.rate, jerk, m)
        freq = np.uint64(st.freq) + _excl_cumsum(rate[:-1].astype(np.uint64), np.uint64)
        self.freq = freq
        fs = freq.view(np.int64)
        self.carr_hi = _excl_cumsum((fs >> np.int64(32))[:-1], np.int64)
        self.carr_lo = _excl_cumsum((fs & np.int64(M32))[:-1], np.int64)
        low = np.uint64(st.carr & M64) + _excl_cumsum(freq[:-1], np.uint64)
        self.carr_index = (low >> np.uint64(58)).astype(np.int64)

        self.crate_acc, crate = _rate_terms(st.crate, cjerk, m)
        cfreq = np.uint64(st.cfreq) + _excl_cumsum(crate[:-1].astype(np.uint64), np.uint64)
        self.cfreq = cfreq
        gh = _excl_cumsum((cfreq >> np.uint64(32)).astype(np.int64)[:-1], np.int64)
        gl = _excl_cumsum((cfreq & np.uint64(M32)).astype(np.int64)[:-1], np.int64)
        a = np.int64(st.cphase & M32) + gl
        b = np.int64(st.cphase >> 32) + gh + (a >> np.int64(32))
        self.code_lo = a & np.int64(M32)
        self.code_hi = b & np.int64(M32)
        chips = st.chip + (b >> np.int64(32))
        self.chips = chips
        length = slot.length
        self.periods = chips // length
        if slot.sec_len:
            self.sec = (st.sec + self.periods) % slot.sec_len
        else:
            self.sec = np.full(m, st.sec, dtype=np.int64)

        # Count ends: period ends, and in quarter mode every 1,023 chips
        unit = QUARTER_CHIPS if quarter_mode(st, slot) else length
        self.counts = chips // unit - st.chip // unit

        # Boundaries: first sample of a new integration
        # A period counter of -1, left by a step back across the period end, reaches 0 without a boundary
        wrap = np.zeros(m, dtype=bool)
        wrap[1:] = self.counts[1:] > self.counts[:-1]
        counted = st.period + self.counts
        full = ((counted % st.int_len) == 0) & (counted > 0)
        self.boundaries = np.nonzero(wrap & full)[0]

        # Correlator terms
        smp = samples[n0:n0 + count]
        si = (smp >> 4).astype(np.int64)
        sq = (smp & 15).astype(np.int64)
        si = np.where(si >= 8, si - 16, si)
        sq = np.where(sq >= 8, sq - 16, sq)
        c = COS_T[self.carr_index[:-1]]
        s = SIN_T[self.carr_index[:-1]]
        yi = si * c + sq * s
        yq = sq * c - si * s
        base = chips[:-1] * 128 + (self.code_hi[:-1] >> np.int64(25))
        s1 = st.spacing & 0xFF
        s2 = (st.spacing >> 8) & 0xFF
        self.cum = []
        for offset in (-s2, -s1, 0, s1, s2):
            x = base + offset
            chip = x >> np.int64(7)
            code = slot.chips[np.mod(chip, length)]
            sub = (x >> np.int64(6)) & 1
            neg = code ^ (slot.boc & sub)
            sign = 1 - 2 * neg
            self.cum.append((_excl_cumsum(sign * yi, np.int64), _excl_cumsum(sign * yq, np.int64)))

    def acc(self, k0, k1):
        out = []
        for ci, cq in self.cum:
            out += [int(ci[k1] - ci[k0]), int(cq[k1] - cq[k0])]
        return out

    def state_at(self, k):
        st = self.st.copy()
        carr = st.carr + (int(self.carr_hi[k]) << 32) + int(self.carr_lo[k])
        st.carr = carr & M96
        st.freq = int(self.freq[k])
        st.rate = int(self.rate_acc[k])
        st.cfreq = int(self.cfreq[k])
        st.crate = int(self.crate_acc[k])
        st.cphase = (int(self.code_hi[k]) << 32) | int(self.code_lo[k])
        st.chip = int(self.chips[k] % self.slot.length)
        st.sec = int(self.sec[k])
        counted = st.period + int(self.counts[k])
        st.period = counted % st.int_len if counted >= 0 else -1
        return st


def apply_update(st, upd, slots, high_dynamic=True):
    st = st.copy()
    mask = upd["mask"]
    if mask >> FLD_CARR_PHASE & 1:
        st.carr = (st.carr + (sext(upd["carr_phase"], 32) << 32)) & M96
    if mask >> FLD_CARR_FREQ & 1:
        st.freq = upd["carr_freq"] & M64
    if mask >> FLD_CARR_RATE & 1:
        st.rate = (upd["carr_rate"] & M32) << 32
    if mask >> FLD_CARR_JERK & 1 and high_dynamic:
        st.jerk = sext(upd["carr_jerk"], 32)
    if mask >> FLD_CODE_FREQ & 1:
        st.cfreq = upd["code_freq"] & M64
        st.crate = (upd["code_rate"] & M32) << 32
        st.cjerk = sext(upd["code_jerk"], 32) if high_dynamic else 0
    back = False
    forward = False
    if mask >> FLD_CODE_PHASE & 1:
        if "code_step" in upd:
            # Split the loop engine's 44-bit step into the chip and fraction of the lane command
            upd = dict(upd, code_chip=(upd["code_step"] >> 32) & 0xFFF, code_frac=upd["code_step"] & M32)
        total = (st.cphase >> 32) + upd["code_frac"]
        carry = total >> 32
        st.cphase = ((total & M32) << 32) | (st.cphase & M32)
        step = upd["code_chip"] - 4096 if upd["code_chip"] & 0x800 else upd["code_chip"]
        chip = st.chip + step + carry
        length = slots[st.slot].length
        back = chip < 0
        forward = chip >= length
        if back:
            chip += length
        elif forward:
            chip -= length
        st.chip = chip

    # A step back across the period end returns to the previous period, which has already been counted
    if back and slots[st.slot].sec_len:
        st.sec = (st.sec - 1) % slots[st.slot].sec_len
    # A step forward past the period end skips a crossing, which counts as one period of the new integration
    if forward and slots[st.slot].sec_len:
        st.sec = (st.sec + 1) % slots[st.slot].sec_len
    if mask >> FLD_SEC_INDEX & 1:
        st.sec = upd["sec"]
    if mask >> FLD_INT_LEN & 1:
        st.int_len = upd["int_len"]
    if mask >> FLD_SPACING & 1:
        st.spacing = upd["spacing"]
    if mask >> FLD_MODE & 1:
        st.mode = upd["mode"]
    if mask >> FLD_SLOT & 1:
        st.slot = upd["slot"]
    st.period = -1 if back else 1 if forward else 0
    return st


def run_channel(st, start, end, samples, slots, updates, epoch=None, high_dynamic=True):
    """Dumps of one channel incarnation from start up to sample end.

    updates maps a dump index to the update that answers it. Returns the dump
    list and the latched state at the epoch sample (or None)."""
    dumps = []
    latch = None
    n = start
    acc = [0] * 10
    pending = None
    index = 0
    while n < end:
        seg = Segment(st, slots[st.slot], n, end - n, samples, high_dynamic)
        k0 = 0
        cut = None
        for k in seg.boundaries:
            k = int(k)
            part = seg.acc(k0, k)
            total = [a + b for a, b in zip(acc, part)]
            acc = [0] * 10
            k0 = k
            bst = seg.state_at(k)
            if pending is not None:
                bst = apply_update(bst, pending, slots, high_dynamic)
                pending = None
                cut = (k, bst)
            dumps.append(dict(index=index, sample=n + k, acc=total, frac=bst.cphase,
                              mode=seg.st.mode, boc=slots[seg.st.slot].boc,
                              epoch=epoch_next(bst, slots[seg.st.slot])))
            if index in updates:
                pending = updates[index]
            index += 1
            if cut is not None:
                break
        limit = cut[0] if cut is not None else seg.count
        if epoch is not None and latch is None and n <= epoch < n + limit:
            lst = seg.state_at(epoch - n)
            latch = dict(frac=lst.cphase >> 32, chip=lst.chip, sec=lst.sec,
                         phase=(lst.carr >> 32) & M32, cycles=lst.carr >> 64, freq=lst.freq)
        if cut is None:
            break
        acc = [0] * 10
        n = n + cut[0]
        st = cut[1]
    return dumps, latch
