"""GPS L1 signal generator"""

import numpy as np

L1_HZ = 1575.42e6
CHIP_RATE = 1.023e6
CA_LEN = 1023
BIT_PERIODS = 20

# G2 delay in chips and G2 phase-selector taps per PRN 1 to 32
G2_DELAY = [5, 6, 7, 8, 17, 18, 139, 140, 141, 251, 252, 254, 255, 256, 257, 258,
            469, 470, 471, 472, 473, 474, 509, 512, 513, 514, 515, 516, 859, 860, 861, 862]
G2_TAPS = [(2, 6), (3, 7), (4, 8), (5, 9), (1, 9), (2, 10), (1, 8), (2, 9), (3, 10), (2, 3), (3, 4),
           (5, 6), (6, 7), (7, 8), (8, 9), (9, 10), (1, 4), (2, 5), (3, 6), (4, 7), (5, 8), (6, 9),
           (1, 3), (4, 6), (5, 7), (6, 8), (7, 9), (8, 10), (1, 6), (2, 7), (3, 8), (4, 9)]


def _lfsr(state, feedback, length=CA_LEN):
    """Run a 10-stage shift register. state[k] is stage k+1. Returns every state."""
    stages = list(state)
    history = []
    for _ in range(length):
        history.append(list(stages))
        bit = 0
        for tap in feedback:
            bit ^= stages[tap - 1]
        stages = [bit] + stages[:-1]
    return np.array(history, dtype=np.int64)


def g1_sequence():
    return _lfsr([1] * 10, (3, 10))[:, 9]


def g2_states(initial=None):
    return _lfsr(initial or [1] * 10, (2, 3, 6, 8, 9, 10))


def ca_code(prn):
    """C/A code of a PRN as 0/1 chips (1 means chip value -1)."""
    g2 = g2_states()
    a, b = G2_TAPS[prn - 1]
    return g1_sequence() ^ g2[:, a - 1] ^ g2[:, b - 1]


def ca_code_by_delay(prn):
    """C/A code from the G2 delay, an independent check of ca_code."""
    g2 = g2_states()[:, 9]
    return g1_sequence() ^ np.roll(g2, G2_DELAY[prn - 1])


def g2_state_word(stages):
    """CODE_GEN[9:0] value of a G2 state, stage k+1 in bit k."""
    return sum(int(bit) << k for k, bit in enumerate(stages))


def g2_initial_state(prn):
    """G2 state (stage list) whose plain stage-10 output gives the PRN's code."""
    states = g2_states()
    return list(states[(CA_LEN - G2_DELAY[prn - 1]) % CA_LEN])


def ca_code_from_g2(word):
    """C/A code from a G2 initial state given as CODE_GEN[9:0] (stage k+1 in bit k)."""
    stages = [(word >> k) & 1 for k in range(10)]
    return g1_sequence() ^ g2_states(stages)[:, 9]


def memory_code(length, seed):
    return np.random.default_rng(seed).integers(0, 2, size=length)


def quantize(values, bits, lsb):
    """Mid-rise quantizer to b-bit two's complement codes (level (2x+1) lsb/2)."""
    top = (1 << (bits - 1)) - 1
    return np.clip(np.floor(values / lsb), -top - 1, top).astype(np.int64)


class Signal:
    """One satellite signal: code, carrier, data and secondary code."""

    def __init__(self, code, doppler_hz=0.0, rate_hz_s=0.0, code_phase_chips=0.0, carrier_phase_cycles=0.0,
                 cn0_dbhz=45.0, boc=False, bits=None, bit_offset_periods=0, secondary=None,
                 chip_rate=CHIP_RATE, bit_periods=BIT_PERIODS):
        self.code = np.asarray(code, dtype=np.int64)
        self.doppler_hz = doppler_hz
        self.rate_hz_s = rate_hz_s
        self.code_phase_chips = code_phase_chips
        self.carrier_phase_cycles = carrier_phase_cycles
        self.cn0_dbhz = cn0_dbhz
        self.boc = boc
        self.bits = None if bits is None else np.asarray(bits, dtype=np.int64)
        self.bit_offset_periods = bit_offset_periods
        self.secondary = None if secondary is None else np.asarray(secondary, dtype=np.int64)
        self.chip_rate = chip_rate
        self.bit_periods = bit_periods

    def chips_at(self, t):
        """Code phase in chips at times t (carrier aided)."""
        carrier_cycles = self.doppler_hz * t + 0.5 * self.rate_hz_s * t * t
        return self.code_phase_chips + self.chip_rate * (t + carrier_cycles / L1_HZ)

    def carrier_cycles(self, t):
        """Carrier phase in cycles at times t, without data or code."""
        return self.carrier_phase_cycles + self.doppler_hz * t + 0.5 * self.rate_hz_s * t * t

    def doppler_at(self, t):
        return self.doppler_hz + self.rate_hz_s * t

    def time_of_chip(self, chips):
        """Time at which the code phase reaches a chip count (inverse of chips_at)."""
        t = (chips - self.code_phase_chips) / self.chip_rate
        for _ in range(4):
            rate = self.chip_rate * (1.0 + self.doppler_at(t) / L1_HZ)
            t -= (self.chips_at(t) - chips) / rate
        return t

    def bit_at_period(self, period):
        """Data bit (0 or 1) of a code period, 0 when the signal has no data."""
        if self.bits is None:
            return 0
        return int(self.bits[((period + self.bit_offset_periods) // self.bit_periods) % len(self.bits)])

    def baseband(self, t):
        """Unit-power complex baseband at times t, without the IF."""
        chips = self.chips_at(t)
        whole = np.floor(chips).astype(np.int64)
        length = len(self.code)
        value = 1.0 - 2.0 * self.code[whole % length]
        if self.boc:
            value = np.where(chips - whole >= 0.5, -value, value)
        period = np.floor_divide(whole, length)
        if self.secondary is not None and len(self.secondary) > 1:
            value = value * (1.0 - 2.0 * self.secondary[period % len(self.secondary)])
        if self.bits is not None:
            index = np.floor_divide(period + self.bit_offset_periods, self.bit_periods)
            value = value * (1.0 - 2.0 * self.bits[index % len(self.bits)])
        return value * np.exp(2j * np.pi * self.carrier_cycles(t))

    def truth(self, rate_sps):
        return {
            "doppler_hz": self.doppler_hz,
            "rate_hz_s": self.rate_hz_s,
            "code_phase_chips": self.code_phase_chips,
            "code_rate_chips_s": self.chip_rate * (1.0 + self.doppler_hz / L1_HZ),
            "carrier_phase_cycles": self.carrier_phase_cycles,
            "cn0_dbhz": self.cn0_dbhz,
            "boc": self.boc,
            "code_length": len(self.code),
            "bit_offset_periods": self.bit_offset_periods,
            "bit_periods": self.bit_periods,
            "rate_sps": rate_sps,
        }


def generate(signals, rate_sps, count, bits=4, if_hz=0.0, seed=1, noise_lsb=None, start=0, noise=True):
    """Quantized fe_i, fe_q codes for samples start..start+count-1, and a truth record.

    Noise is complex white with sigma = noise_lsb LSB per rail. Each signal's
    amplitude follows its C/N0 against that noise density.
    """
    if not 8.184e6 <= rate_sps <= 32.736e6:
        raise ValueError(f"sample rate {rate_sps} outside 8.184 to 32.736 Msps")
    if noise_lsb is None:
        noise_lsb = {2: 1.0, 3: 2.0, 4: 3.5}[bits]
    t = (start + np.arange(count)) / rate_sps
    total = np.zeros(count, dtype=np.complex128)
    for signal in signals:
        amplitude = noise_lsb * np.sqrt(2.0 * 10.0 ** (signal.cn0_dbhz / 10.0) / rate_sps)
        total += amplitude * signal.baseband(t)
    total *= np.exp(2j * np.pi * if_hz * t)
    if noise:
        rng = np.random.default_rng([seed, start])
        total += noise_lsb * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    fe_i = quantize(total.real, bits, 1.0)
    fe_q = quantize(total.imag, bits, 1.0)
    truth = {
        "rate_sps": rate_sps,
        "bits": bits,
        "if_hz": if_hz,
        "noise_lsb": noise_lsb,
        "seed": seed,
        "signals": [signal.truth(rate_sps) for signal in signals],
    }
    return fe_i, fe_q, truth


def self_test(verbose=True):
    """C/A codes against the G2 delay form and the first ten chips of PRN 1 to 4."""
    for prn in range(1, 33):
        if not np.array_equal(ca_code(prn), ca_code_by_delay(prn)):
            raise AssertionError(f"PRN {prn}: phase-selector and delay forms differ")
        if not np.array_equal(ca_code(prn), ca_code_from_g2(g2_state_word(g2_initial_state(prn)))):
            raise AssertionError(f"PRN {prn}: G2 initial state form differs")
    first_chips_octal = {1: 0o1440, 2: 0o1620, 3: 0o1710, 4: 0o1744}
    for prn, octal in first_chips_octal.items():
        word = int("".join(str(int(c)) for c in ca_code(prn)[:10]), 2)
        if word != octal:
            raise AssertionError(f"PRN {prn}: first chips {word:o}, expected {octal:o}")
    if verbose:
        print("siggen self-test: 32 C/A codes agree in three forms, first chips of PRN 1 to 4 match")


if __name__ == "__main__":
    self_test()
