"""Tracking truth and measurement accuracy"""

import math

from . import siggen

M32 = (1 << 32) - 1
M64 = (1 << 64) - 1
CODE_UNITS = 1 << 32

# Accuracy bound of doc/interface.rst, section Measurement accuracy
IMPLEMENTATION_LOSS_DB = 2.0
SIGMA_COUNT = 5.0
CARRIER_FLOOR_CYCLES = 1.0 / 128.0
CODE_FLOOR_CHIPS = 1.0 / 128.0
DOPPLER_FLOOR_HZ = 0.05


def cn0_ratio(cn0_dbhz):
    return 10.0 ** ((cn0_dbhz - IMPLEMENTATION_LOSS_DB) / 10.0)


def pll_sigma_cycles(cn0_dbhz, pll_bw, t):
    """Thermal-noise jitter of the PLL phase in cycles."""
    cn0 = cn0_ratio(cn0_dbhz)
    return math.sqrt(pll_bw / cn0 * (1.0 + 1.0 / (2.0 * t * cn0))) / (2.0 * math.pi)


def dll_sigma_chips(cn0_dbhz, dll_bw, t, spacing):
    """Thermal-noise jitter of a noncoherent early-minus-late power DLL in chips."""
    cn0 = cn0_ratio(cn0_dbhz)
    return math.sqrt(dll_bw * spacing / (2.0 * cn0) * (1.0 + 2.0 / ((2.0 - spacing) * t * cn0)))


def doppler_sigma_hz(cn0_dbhz, pll_bw, fll_bw, t):
    """Jitter of the NCO frequency from the proportional PLL path and the FLL path."""
    cn0 = cn0_ratio(cn0_dbhz)
    disc = math.sqrt(1.0 / (2.0 * t * cn0) * (1.0 + 1.0 / (2.0 * t * cn0))) / (2.0 * math.pi)
    w_p = pll_bw / 0.7845
    w_f = fll_bw / 0.53
    phase = math.hypot(disc, pll_sigma_cycles(cn0_dbhz, pll_bw, t))
    return math.hypot(2.4 * w_p * phase, 1.414 * w_f * math.sqrt(2.0) * disc)


def bounds(cn0_dbhz, pll_bw, fll_bw, dll_bw, t, spacing):
    """Largest errors of carrier phase (cycles), code phase (chips) and Doppler (Hz)."""
    return {
        "carrier_cycles": SIGMA_COUNT * pll_sigma_cycles(cn0_dbhz, pll_bw, t) + CARRIER_FLOOR_CYCLES,
        "code_chips": SIGMA_COUNT * dll_sigma_chips(cn0_dbhz, dll_bw, t, spacing) + CODE_FLOOR_CHIPS,
        "doppler_hz": SIGMA_COUNT * doppler_sigma_hz(cn0_dbhz, pll_bw, fll_bw, t) + DOPPLER_FLOOR_HZ,
    }


def code_bound(bound_chips, start_error_chips, dll_bw, elapsed_s):
    """Code bound with the part of the start error that the DLL has not yet removed."""
    return bound_chips + abs(start_error_chips) * math.exp(-4.0 * dll_bw * elapsed_s)


# Register words
def freq_word(hz, rate_sps):
    return int(round(hz / rate_sps * 2.0 ** 64)) & M64


def rate_word(hz_per_s, rate_sps):
    return int(round(hz_per_s / rate_sps ** 2 * 2.0 ** 64)) & M32


def code_freq_word(chips_per_s, rate_sps):
    return int(round(chips_per_s / rate_sps * 2.0 ** 64)) & M64


def nominal_code_freq(rate_sps):
    return code_freq_word(siggen.CHIP_RATE, rate_sps)


def if_word(if_hz, rate_sps):
    return int(round(if_hz / rate_sps * 2.0 ** 32)) & M32


def phase_word(cycles):
    return int(round((cycles % 1.0) * 2.0 ** 32)) & M32


def code_units(chips, length):
    """Code phase as chip * 2^32 + fraction, modulo the code length."""
    return int(round((chips % length) * CODE_UNITS)) % (length * CODE_UNITS)


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class Channel:
    """A host-started channel on one generated signal."""

    def __init__(self, number, signal, slot, rate_sps, start_sample, errors):
        self.number = number
        self.signal = signal
        self.slot = slot
        self.rate = rate_sps
        self.start = start_sample
        self.errors = errors
        t0 = start_sample / rate_sps
        self.start_phase = phase_word(signal.carrier_cycles(t0) + errors.get("carrier_cycles", 0.0))
        self.start_code = code_units(signal.chips_at(t0) + errors.get("code_chips", 0.0), len(signal.code))
        self.start_doppler = signal.doppler_at(t0) + errors.get("doppler_hz", 0.0)
        self.start_rate = signal.rate_hz_s + errors.get("rate_hz_s", 0.0)

    def start_registers(self, mode, periods, spacing, coef_set, code_freq=None):
        """CH_* register writes of a host start, ending with the start command."""
        base = 0x1000 + 0x40 * self.number
        carr = freq_word(self.start_doppler, self.rate)
        if code_freq is None:
            code_freq = code_freq_word(siggen.CHIP_RATE * (1.0 + self.start_doppler / siggen.L1_HZ), self.rate)
        return [
            (base + 0x04, mode | self.slot << 2 | periods << 8 | coef_set << 13),
            (base + 0x08, spacing),
            (base + 0x0C, carr & M32),
            (base + 0x10, carr >> 32),
            (base + 0x14, rate_word(self.start_rate, self.rate)),
            (base + 0x18, 0),
            (base + 0x1C, self.start_code & M32),
            (base + 0x20, self.start_code >> 32),
            (base + 0x24, self.start_phase),
            (base + 0x28, self.start & M32),
            (base + 0x2C, self.start >> 32),
            (base + 0x30, code_freq & M32),
            (base + 0x34, code_freq >> 32),
            (base + 0x00, 1),
        ]

    def expected(self, sample):
        """Record words at S_e: code phase units, accumulated carrier (2^-32 cycle), frequency word."""
        t0 = self.start / self.rate
        t = sample / self.rate
        code = code_units(self.signal.chips_at(t), len(self.signal.code))
        # The loop removes the start phase error, so the count follows the signal from the true start phase
        delta = self.signal.carrier_cycles(t) - self.signal.carrier_cycles(t0) - self.errors.get("carrier_cycles", 0.0)
        carrier = (self.start_phase + int(round(delta * 2.0 ** 32))) & M64
        return code, carrier, freq_word(self.signal.doppler_at(t), self.rate)

    def boundary_sample(self, period):
        """First sample at or after the start of a code period of the signal."""
        return int(math.ceil(self.signal.time_of_chip(period * len(self.signal.code)) * self.rate))

    def period_at(self, sample):
        return int(math.floor(self.signal.chips_at(sample / self.rate) / len(self.signal.code)))

    def bit_edges(self, first_sample, last_sample):
        """(sample, bit) of every data bit that starts between two samples."""
        edges = []
        for period in range(self.period_at(first_sample), self.period_at(last_sample) + 1):
            if (period + self.signal.bit_offset_periods) % getattr(self.signal, "bit_periods", siggen.BIT_PERIODS) == 0:
                sample = self.boundary_sample(period)
                if first_sample <= sample <= last_sample:
                    edges.append((sample, self.signal.bit_at_period(period)))
        return edges


def tolerance_words(bound, rate_sps):
    """Bounds in record units: code 2^-32 chip, carrier 2^-32 cycle, frequency 2^-64 cycle per sample."""
    return (int(bound["code_chips"] * CODE_UNITS), int(bound["carrier_cycles"] * 2.0 ** 32),
            int(bound["doppler_hz"] / rate_sps * 2.0 ** 64))
