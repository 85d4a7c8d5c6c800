"""Tracking truth and measurement accuracy"""

import math

import numpy as np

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

# Loop response: dumps summed for the Doppler jitter, and the settling rule after a start or a handover
RESPONSE_DUMPS = 4096
SETTLING_PHASE_CYCLES = 0.25
SETTLING_FRACTION = 0.5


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


def loop_gains(pll_bw, fll_bw, t):
    """Design gains of a loop set in Hz, Hz/s per cycle of discriminator output (itz_loop unit document)."""
    w_p = pll_bw / 0.7845
    w_f = fll_bw / 0.53
    return dict(k1p=2.4 * w_p, k2p=1.1 * w_p ** 2 * t, k3p=w_p ** 3 * t, k2f=1.414 * w_f, k3f=w_f ** 2, jerk=0.0)


def loop_response(gains, t, dumps=RESPONSE_DUMPS, kick=0.0, phase=0.0, freq=0.0, rate=0.0, delay=2, fll=True,
                  field="nco"):
    """Doppler field error (Hz) per dump of the linearized loop, for a phase discriminator error `kick`
    (cycles) in dump 1 and start errors of the signal against the NCO (cycles, Hz, Hz/s).

    Each dump measures the mean phase error over its integration, the FLL error is the change of that
    measurement from the dump before (none in dump 0), and the update formed from dump k drives the NCO from
    dump k + delay on. The field is the NCO frequency at the start of each dump, or with field="integrator"
    the frequency integrator of the last update."""
    k1p, k2p, k3p = gains["k1p"], gains["k2p"], gains["k3p"]
    k2f, k3f = (gains["k2f"], gains["k3f"]) if fll else (0.0, 0.0)
    nco_freq = nco_rate = nco_jerk = 0.0
    acc2 = acc3 = acc4 = jerk = 0.0
    previous = None
    pending = []
    out = np.zeros(dumps)
    for dump in range(dumps):
        # Apply the update that has waited out the delay
        if len(pending) >= delay:
            nco_freq, nco_rate, nco_jerk = pending.pop(0)
        start = dump * t
        reading = nco_freq if field == "nco" else acc2
        out[dump] = reading - (freq + rate * start)

        # Mean phase error of the dump, then the phase at its end
        error = phase + (freq + rate * start) * t / 2.0 + rate * t * t / 6.0 \
            - (nco_freq * t / 2.0 + nco_rate * t * t / 6.0 + nco_jerk * t ** 3 / 24.0)
        if dump == 1:
            error += kick
        phase += (freq + rate * start) * t + rate * t * t / 2.0 \
            - (nco_freq * t + nco_rate * t * t / 2.0 + nco_jerk * t ** 3 / 6.0)
        dtheta = error - previous if previous is not None else 0.0
        previous = error

        # Track update
        acc3 += k3p * error + k3f * dtheta
        if gains["jerk"]:
            acc3 += jerk * t
            acc4 += k3p * error
            jerk = acc4 * gains["jerk"]
        acc2 += k2p * error + k2f * dtheta + acc3 * t
        pending.append((acc2 + k1p * error, acc3, jerk))
    return out


def doppler_noise_gain(gains, t, **options):
    """Root sum of squares of the response to one cycle of discriminator noise, in Hz per cycle."""
    with np.errstate(over="ignore", invalid="ignore"):
        response = loop_response(gains, t, kick=1.0, **options)
        settled = np.all(np.isfinite(response)) and np.max(np.abs(response[-64:])) < 1e-6 * np.max(np.abs(response))
    if not settled:
        raise ValueError(f"the loop with gains {gains} and T = {t} s does not settle")
    return math.sqrt(float(np.sum(response ** 2)))


def discriminator_sigma_cycles(cn0_dbhz, t):
    """Noise of the phase discriminator on one integration, in cycles."""
    cn0 = cn0_ratio(cn0_dbhz)
    return math.sqrt(1.0 / (2.0 * t * cn0) * (1.0 + 1.0 / (2.0 * t * cn0))) / (2.0 * math.pi)


def doppler_sigma_hz(cn0_dbhz, pll_bw, fll_bw, t):
    """Jitter of the Doppler field (the NCO frequency) from the closed-loop transfer of the loop set."""
    return doppler_noise_gain(loop_gains(pll_bw, fll_bw, t), t) * discriminator_sigma_cycles(cn0_dbhz, t)


def settling_s(cn0_dbhz, pll_bw, fll_bw, t, freq_hz, rate_hz_s, phase_cycles=SETTLING_PHASE_CYCLES):
    """Time after a start from which the loop's response to its start errors, added with the worst signs,
    stays below half the Doppler jitter."""
    gains = loop_gains(pll_bw, fll_bw, t)
    envelope = sum(np.abs(loop_response(gains, t, **{name: value}))
                   for name, value in (("phase", phase_cycles), ("freq", freq_hz), ("rate", rate_hz_s)))
    limit = SETTLING_FRACTION * doppler_sigma_hz(cn0_dbhz, pll_bw, fll_bw, t)
    above = np.nonzero(envelope > limit)[0]
    return (above[-1] + 1) * t if len(above) else 0.0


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
