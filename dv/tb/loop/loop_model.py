"""Fixed-point model of the loop engine arithmetic, written from the unit document."""
import math

K1540 = round(2**40 / 1540)
ATAN = [round(math.atan(2.0 ** -i) / (2 * math.pi) * 2**32) for i in range(24)]

FLD_MODE = 0
MODE_HOLD = 3
FLD_CARR_FREQ = 4
FLD_CARR_RATE = 5
FLD_CARR_JERK = 6
FLD_CODE_PHASE = 7
FLD_CARR_PHASE = 8
FLD_CODE_FREQ = 11


def wrap(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def sat32(value):
    return max(-(2**31), min(2**31 - 1, value))


def mul(a, b, shift=0):
    """Multiplier: 48-bit a times 32-bit b, arithmetic shift, low 64 bits."""
    return wrap((wrap(a, 48) * wrap(b, 32)) >> shift, 64)


def cordic(x, y):
    """Two-quadrant arctangent, 24 steps, angle in 2^-32 cycle."""
    if x < 0:
        x, y = -x, -y
    z = 0
    for i in range(24):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + ATAN[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - ATAN[i]
    return wrap(z, 32)


def ratio(num, den):
    """Signed Q1.15 quotient num/den, zero for a zero denominator."""
    if den == 0:
        return 0
    q = (abs(num) << 15) // den
    return -q if num < 0 else q


def scale(*values):
    """Arithmetic shift that brings the largest magnitude below 2^15."""
    top = max(abs(v) for v in values)
    length = top.bit_length()
    shift = length - 15 if length > 15 else 0
    return [v >> shift for v in values]


def log2q(value):
    """Log2 in 1/16 steps: 16*(bitlen-1) plus the four bits below the leading one."""
    if value <= 0:
        return 0
    length = value.bit_length()
    norm = (value << (64 - length)) & ((1 << 64) - 1)
    return 16 * (length - 1) + ((norm >> 59) & 0xF)


CN0_TARGET_BITS = 22
CN0_POWER_MAX = 2**31 - 1


def cn0_shift(power):
    """Window scale of the C/N0 moments, from the prompt power of the window's first dump."""
    return max(0, power.bit_length() - CN0_TARGET_BITS)


def cn0_power(power, shift):
    """Prompt power on the window scale, saturated to 31 bits."""
    return min(power >> shift, CN0_POWER_MAX)


def cn0_estimate(sum2, sum4, window, int_len, period):
    """Moments C/N0 in dB-Hz from the window sums of q and of ((q - q_prev)^2 >> 8)."""
    m2 = sum2 >> window
    m4 = sum4 >> window
    spread = wrap(mul(m2, m2, 8) - (m4 >> 1), 64)
    signal = math.isqrt(spread) if spread > 0 else 0
    noise = m2 - 16 * signal
    if signal == 0:
        return 0
    log_value = wrap(log2q(signal) + 64 - log2q(noise if noise > 0 else 1) - log2q(int_len) - 16 * period, 12)
    db = (mul(log_value, 771) + 124928) >> 12
    return max(0, min(255, db))


def coef_parts(word):
    return wrap(word & 0xFFFFFF, 24), (word >> 24) & 0x3F


def make_coef(value):
    """Mantissa m and shift s for a gain value m * 2^(8 - s)."""
    shift = 0
    while shift < 63 and abs(value) * 2 ** (shift - 7) < 2**23 - 1:
        shift += 1
    mant = round(value * 2 ** (shift - 8))
    return (shift << 24) | (mant & 0xFFFFFF)


def jerk_shift(fs, pll_bw=15.0, ratio=0.1):
    """Shift g of the jerk integrator, K4 = K3p / 2^g, for K4 about ratio * w_p^4 T."""
    w_p = pll_bw / 0.7845
    return max(17, min(31, round(math.log2(fs / (ratio * w_p)))))


def loop_coefficients(fs, t, pll_bw=15.0, fll_bw=10.0, dll_bw=1.0, spacing=1.0, boc=False,
                      bump=4, ho_spacing=0x4010, period_ms=1):
    """Register values of one coefficient set for sample rate fs and integration t.

    For a BOC(1,1) set, spacing is the early-late spacing in chips of the track
    mode, the DLL gain uses the BOC slope, bump-jumping is on with threshold
    bump and a handover loads the spacing word ho_spacing. period_ms is the
    code period (1 or 4 ms) that the C/N0 estimate divides out.
    """
    w_p = pll_bw / 0.7845
    w_f = fll_bw / 0.53
    w_d = 4.0 * dll_bw
    freq_unit = 2**32 / fs
    rate_unit = 2**64 / fs**2
    if boc:
        gain = (1.0 - 1.5 * spacing) / 6.0
    else:
        gain = (1.0 - spacing / 2.0) / 2.0
    window = (jerk_shift(fs, pll_bw) - 16) << 12 | (3 << 4) | 5
    if boc:
        window |= (bump << 8) | (ho_spacing << 16)
    regs = [
        make_coef(2.4 * w_p * freq_unit),
        make_coef(1.1 * w_p**2 * t * freq_unit),
        make_coef(w_p**3 * t * rate_unit),
        make_coef(1.414 * w_f * freq_unit) | (int(round(math.log2(period_ms))) << 30),
        make_coef(w_f**2 * rate_unit),
        make_coef(w_d * gain * 2**49 / fs),
        (32 << 24) | (28 << 16) | 16384,
        window,
    ]
    return regs


def handover_set(coefs, boc):
    """Set that a handover loads, from [31:30] of register 4 (C/A slot) or 5 (BOC slot) of the current set."""
    return (coefs[5 if boc else 4] >> 30) & 3


def sat64(value):
    return max(-(2**63), min(2**63 - 1, value))


def magnitude(i, q):
    """Tap magnitude for bump-jumping: larger part plus half the smaller one."""
    a, b = abs(i), abs(q)
    return max(a, b) + (min(a, b) >> 1)


class Channel:
    """Loop state of one tracking channel."""

    def __init__(self, coefs, nom, high_dynamic=True):
        self.coefs = coefs
        self.nom = nom
        self.hd = high_dynamic
        self.acc2 = 0
        self.acc3 = 0
        self.prev_i = 0
        self.prev_q = 0
        self.prev_ok = False
        self.prev_phase = 0
        self.prev_sample = 0
        self.have_prev = False
        self.lock_filt = 0
        self.pll_lock = False
        self.code_lock = False
        self.cn0 = 0
        self.cn0_count = 0
        self.cn0_sum2 = 0
        self.cn0_sum4 = 0
        self.cn0_scale = 0
        self.rate = 0
        self.jerk = 0
        self.acc4 = 0
        self.bump_early = 0
        self.bump_late = 0
        self.int_len = 1
        self.mode = 2

    def jerk_g(self):
        """Jerk integrator shift, 0 when the integrator is off."""
        field = (self.coefs[7] >> 12) & 0xF
        return 16 + field if (self.hd and field) else 0

    def code_terms(self, freq, rate, jerk, dll_corr=0):
        code_freq = wrap(self.nom + mul(freq >> 24, K1540, 16), 64)
        code_freq = wrap(code_freq + dll_corr, 64)
        code_rate = wrap(mul(rate, K1540, 40), 32)
        code_jerk = wrap(mul(jerk, K1540, 40), 32) if self.hd else 0
        return code_freq, code_rate, code_jerk

    def start(self, freq, rate, jerk, int_len, mode, code_freq=0):
        """Host start from register words. Returns the code terms of the start command.

        Only a hold-mode start keeps the host's code frequency. Every other
        start takes the carrier-aided one, and the code rate and jerk are
        always aided."""
        freq = wrap(freq, 64)
        rate = wrap(rate, 32)
        self.acc2 = freq
        self.acc3 = wrap(rate << 32, 64)
        self.rate = rate
        self.jerk = wrap(jerk, 32) if self.hd else 0
        g = self.jerk_g()
        self.acc4 = wrap(self.jerk << g, 64) if g else 0
        self.bump_early = 0
        self.bump_late = 0
        self.int_len = int_len
        self.mode = mode
        aided_freq, code_rate, code_jerk = self.code_terms(freq, rate, self.jerk)
        if mode == MODE_HOLD:
            return code_freq & ((1 << 64) - 1), code_rate, code_jerk
        return aided_freq, code_rate, code_jerk

    def dump(self, sample, taps, outer=(0, 0, 0, 0)):
        """One current track-mode dump; returns the update fields and the status word."""
        ei, eq, pi, pq, li, lq = taps
        vei, veq, vli, vlq = outer
        k = [self.coefs[j] for j in range(8)]
        thr = k[6]
        lock_thr = wrap(thr & 0xFFFF, 16)
        cn0_thr = (thr >> 16) & 0xFF
        slip_thr = ((thr >> 24) & 0xFF) << 24
        window = min(k[7] & 0xF, 8)
        lock_shift = (k[7] >> 4) & 0xF

        span = sample - self.prev_sample if self.have_prev else 0
        self.prev_sample = sample
        self.have_prev = True

        # Discriminators
        phase = cordic(pi, pq)
        spi, spq = scale(pi, pq)
        svi, svq = scale(self.prev_i, self.prev_q)
        sei, seq, sli, slq = scale(ei, eq, li, lq)
        dot = spi * svi + spq * svq
        cross = svi * spq - svq * spi
        pe = sei * sei + seq * seq
        pl = sli * sli + slq * slq
        dll = ratio(pl - pe, pe + pl)
        narrow = ratio(spi * spi - spq * spq, spi * spi + spq * spq)
        power = pi * pi + pq * pq
        if self.cn0_count == 0:
            self.cn0_scale = cn0_shift(power)
        scaled = cn0_power(power, self.cn0_scale)
        change = scaled - cn0_power(self.prev_i ** 2 + self.prev_q ** 2, self.cn0_scale) if self.prev_ok else 0
        self.cn0_sum2 += scaled
        self.cn0_sum4 = wrap(self.cn0_sum4 + mul(change, change, 8), 64)
        self.cn0_count += 1
        freq_err = cordic(dot, cross) if self.prev_ok else 0

        # Lock filter, lock and slip
        step = wrap(narrow - self.lock_filt, 17) >> lock_shift
        self.lock_filt = wrap(self.lock_filt + step, 16)
        slip = self.pll_lock and self.prev_ok and (abs(wrap(phase - self.prev_phase, 32)) & 0xFFFFFFFF) > slip_thr
        self.pll_lock = self.lock_filt > lock_thr
        self.prev_phase = phase
        self.prev_i, self.prev_q = pi, pq
        self.prev_ok = True

        terms = []
        for j, err in ((0, phase), (1, phase), (2, phase), (3, freq_err), (4, freq_err), (5, dll)):
            mant, shift = coef_parts(k[j])
            terms.append(mul(err, mant << 8, shift))

        # Bump-jumping counters
        threshold = (k[7] >> 8) & 0xF
        jump = 0
        if threshold:
            mag_p = magnitude(pi, pq)
            if magnitude(vei, veq) > mag_p:
                self.bump_early = min(15, self.bump_early + 1)
            else:
                self.bump_early = max(0, self.bump_early - 1)
            if magnitude(vli, vlq) > mag_p:
                self.bump_late = min(15, self.bump_late + 1)
            else:
                self.bump_late = max(0, self.bump_late - 1)
            if self.bump_early >= threshold and self.bump_early >= self.bump_late:
                jump = -1
            elif self.bump_late >= threshold:
                jump = 1
            if jump:
                self.bump_early = 0
                self.bump_late = 0

        # Integrators
        g = self.jerk_g()
        self.acc3 = wrap(self.acc3 + terms[2], 64)
        self.acc3 = wrap(self.acc3 + terms[4], 64)
        if g:
            self.acc3 = wrap(self.acc3 + mul(self.jerk, span), 64)
            self.acc4 = sat64(self.acc4 + terms[2])
            self.jerk = sat32(self.acc4 >> g)
        else:
            self.jerk = 0
        self.rate = sat32(self.acc3 >> 32)
        self.acc2 = wrap(self.acc2 + terms[1], 64)
        self.acc2 = wrap(self.acc2 + terms[3], 64)
        self.acc2 = wrap(self.acc2 + mul(self.rate, span), 64)
        dll_corr = terms[5]
        freq = wrap(self.acc2 + terms[0], 64)

        # C/N0 window
        if self.cn0_count == (1 << window):
            period = (k[3] >> 30) & 3
            self.cn0 = cn0_estimate(self.cn0_sum2, self.cn0_sum4, window, self.int_len, period)
            self.cn0_count = 0
            self.cn0_sum2 = 0
            self.cn0_sum4 = 0
        self.code_lock = self.cn0 >= cn0_thr

        code_freq, code_rate, code_jerk = self.code_terms(freq, self.rate, self.jerk, dll_corr)
        mask = (1 << FLD_CARR_FREQ) | (1 << FLD_CARR_RATE) | (1 << FLD_CODE_FREQ)
        if self.hd:
            mask |= 1 << FLD_CARR_JERK
        code_step = 0
        if jump:
            mask |= 1 << FLD_CODE_PHASE
            code_step = wrap(jump << 31, 44)
        status = (self.cn0 << 8) | (int(slip) << 5) | (int(self.code_lock) << 4) | (int(self.pll_lock) << 3) | (1 << 2) | self.mode
        return {
            "mask": mask,
            "carr_freq": freq,
            "carr_rate": self.rate,
            "carr_jerk": self.jerk,
            "code_freq": code_freq,
            "code_rate": code_rate,
            "code_jerk": code_jerk,
            "code_step": code_step,
            "status": status,
        }


def switch_boundary(dump_sample, span, frac, frac_prev, code_freq):
    """Boundary after a fine dump: one period on, corrected by the code fractions."""
    rest = 2 * frac - frac_prev
    if rest < 0:
        return dump_sample + span + 1
    if rest >= code_freq:
        return dump_sample + span - 1
    return dump_sample + span


def handover(switch, ref, ho_freq, ho_rate, ho_phase, ho_code, fine_freq):
    """Handover values extrapolated to the boundary where the switch applies."""
    elapsed = switch - ref
    half_square = mul(elapsed, elapsed, 19)
    drift = wrap(mul(wrap(ho_freq - fine_freq, 64) >> 16, elapsed, 16) + mul(ho_rate, wrap(half_square, 32), 14), 64)
    freq = wrap(ho_freq + mul(elapsed, ho_rate), 64)
    phase = (ho_phase + drift) & 0xFFFFFFFF
    code = wrap(wrap(ho_code, 32) * 256 + wrap(mul(drift, K1540, 40), 44), 44)
    return freq, phase, code
