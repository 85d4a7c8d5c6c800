"""Prompt sums of tracked channels at a given C/N0"""
import math

# Secondary codes as the testbench's code service returns them (chip 0 in bit 0): 25 chips in slot 12, five
# chips in slot 5, whose windows across a data change include shifts of the code, and two chips in slot 2
SLOT_25 = 12
MASK_25 = 0x180E3A5
SLOT_5 = 5
MASK_5 = 0x03
SLOT_2 = 2
MASK_2 = 0x2
CODES = {SLOT_25: (25, MASK_25), SLOT_5: (5, MASK_5), SLOT_2: (2, MASK_2)}

SAMPLES_PER_MS = 16368
SIGMA_1MS = 2000.0


def amplitude(cn0_dbhz, period_ms, sigma):
    # In-phase SNR of a locked prompt is 2 C/N0 T
    return sigma * math.sqrt(2.0 * 10.0 ** (cn0_dbhz / 10.0) * period_ms * 1e-3)


class CaStream:
    """C/A channel with 1 ms prompts and 20 ms data bits. The prompt of period t ends at boundary t + 1, and a
    bit starts at every boundary b with (b - edge) % 20 == 0."""

    def __init__(self, rng, channel, cn0, edge, first_sample=0, handover_at=None, remove_at=None, move_at=None,
                 moved_edge=None):
        self.rng = rng
        self.channel = channel
        self.slot = 0
        self.int_len = 1
        self.amp = amplitude(cn0, 1, SIGMA_1MS)
        self.sigma = SIGMA_1MS
        self.edge = edge
        self.first_sample = first_sample
        self.handover_at = handover_at
        self.remove_at = remove_at
        self.move_at = move_at
        self.moved_edge = moved_edge
        self.bits = {}

    def data(self, grid, bit):
        key = (grid, bit)
        if key not in self.bits:
            self.bits[key] = self.rng.choice((-1, 1))
        return self.bits[key]

    def prompt(self, t):
        """Value, bitsync flag and edge count of prompt t"""
        moved = self.move_at is not None and t >= self.move_at
        edge = self.moved_edge if moved else self.edge
        bit = (t - edge) // 20
        amp = 0.0 if self.remove_at is not None and t >= self.remove_at else self.amp
        value = int(round(amp * self.data(int(moved), bit) + self.rng.gauss(0.0, self.sigma)))
        bitsync = self.handover_at == t
        edge_count = (self.edge - (t + 1)) % 20
        return value, bitsync, edge_count

    def sample(self, t):
        return self.first_sample + (t + 1) * SAMPLES_PER_MS


class SecondaryStream:
    """BOC(1,1) memory code with 4 ms prompts, the secondary code of a slot (25 chips unless given) and a data
    symbol per secondary period. The prompt t has secondary index (t + phase) % S and lies in secondary period
    (t + phase) // S, whose data bit first_bits can set."""

    def __init__(self, rng, channel, cn0, phase, first_sample=0, remove_at=None, slip_at=None, slip=0,
                 data=True, slot=SLOT_25, first_bits=None):
        self.rng = rng
        self.channel = channel
        self.slot = slot
        self.int_len = 1
        self.length, self.mask = CODES[slot]
        self.sigma = SIGMA_1MS * 0.75 * 2.0
        self.amp = amplitude(cn0, 4, self.sigma)
        self.phase = phase
        self.first_sample = first_sample
        self.remove_at = remove_at
        self.slip_at = slip_at
        self.slip = slip
        self.use_data = data
        self.bits = dict(first_bits or {})

    def position(self, t):
        position = t + self.phase
        if self.slip_at is not None and t >= self.slip_at:
            position += self.slip
        return position

    def index(self, t):
        return self.position(t) % self.length

    def prompt(self, t):
        position = self.position(t)
        index = position % self.length
        symbol = position // self.length
        if symbol not in self.bits:
            self.bits[symbol] = self.rng.choice((-1, 1)) if self.use_data else 1
        chip = -1 if (self.mask >> index) & 1 else 1
        amp = 0.0 if self.remove_at is not None and t >= self.remove_at else self.amp
        value = int(round(amp * chip * self.bits[symbol] + self.rng.gauss(0.0, self.sigma)))
        return value, False, 0

    def sample(self, t):
        return self.first_sample + (t + 1) * 4 * SAMPLES_PER_MS


class ScriptStream:
    """Strong 1 ms prompts whose sign changes only at the listed positions, one list per 20 prompts, so that the
    histogram counts can be placed exactly"""

    def __init__(self, rng, channel, cycles, first_sample=0):
        self.rng = rng
        self.channel = channel
        self.slot = 0
        self.int_len = 1
        self.first_sample = first_sample
        self.signs = []
        sign = 1
        for positions in cycles:
            for position in range(20):
                if position in positions:
                    sign = -sign
                self.signs.append(sign)

    def __len__(self):
        return len(self.signs)

    def prompt(self, t):
        value = self.signs[t] * 3000 + self.rng.randint(-500, 500)
        return value, False, 0

    def sample(self, t):
        return self.first_sample + (t + 1) * SAMPLES_PER_MS


def halving_script(first, second, lead):
    """Sync on position first, then counts (57, 62) at (first, second) for lead 6, and then more changes at
    second. The change that takes second to 63 leaves it exactly lead above first before the halving."""
    cycles = [[first]] * lead
    cycles += [[second]] * (lead - 1)
    top = 63 - lead
    cycles += [[first, second]] * (top - lead)
    cycles += [[second]] * (62 - (top - 1))
    cycles += [[second]] * 8
    cycles += [[]] * 3
    return cycles
