#!/usr/bin/env python3
"""Code memory vectors: load commands and the slot image they must leave."""

import random
import sys
from pathlib import Path

SEED = 20261220
NUM_SLOTS = 64
SLOT_WORDS = 64
CA_LEN = 1023

# Phase-selector taps of the G2 register, from the GPS interface specification
G2_TAPS = {1: (2, 6), 2: (3, 7), 3: (4, 8), 4: (5, 9), 5: (1, 9), 6: (2, 10), 7: (1, 8),
           8: (2, 9), 9: (3, 10), 10: (2, 3), 11: (3, 4), 12: (5, 6), 13: (6, 7),
           14: (7, 8), 15: (8, 9), 16: (9, 10), 17: (1, 4), 18: (2, 5), 19: (3, 6),
           20: (4, 7), 21: (5, 8), 22: (6, 9), 23: (1, 3), 24: (4, 6), 25: (5, 7),
           26: (6, 8), 27: (7, 9), 28: (8, 10), 29: (1, 6), 30: (2, 7), 31: (3, 8),
           32: (4, 9)}

# First ten chips in octal, as published with the taps above
FIRST_CHIPS_OCTAL = {1: 0o1440, 2: 0o1620, 3: 0o1710, 4: 0o1744, 5: 0o1133, 6: 0o1455,
                     7: 0o1131, 8: 0o1454, 9: 0o1626, 10: 0o1504, 11: 0o1642,
                     12: 0o1750, 13: 0o1764, 14: 0o1772, 15: 0o1775, 16: 0o1776,
                     17: 0o1156, 18: 0o1467, 19: 0o1633, 20: 0o1715, 21: 0o1746,
                     22: 0o1763, 23: 0o1063, 24: 0o1706, 25: 0o1743, 26: 0o1761,
                     27: 0o1770, 28: 0o1774, 29: 0o1127, 30: 0o1453, 31: 0o1625,
                     32: 0o1712}

KIND_DATA, KIND_LEN, KIND_GEN, KIND_SEC_LEN, KIND_SEC_MASK = 0, 1, 2, 3, 4
NO_SLOT = 64


def ca_code(prn):
    """Classic phase-selector generator: G1 xor (G2 stage a xor G2 stage b)."""
    g1 = [1] * 10
    g2 = [1] * 10
    tap_a, tap_b = G2_TAPS[prn]
    chips = []
    for _ in range(CA_LEN):
        chips.append(g1[9] ^ g2[tap_a - 1] ^ g2[tap_b - 1])
        f1 = g1[2] ^ g1[9]
        f2 = g2[1] ^ g2[2] ^ g2[5] ^ g2[7] ^ g2[8] ^ g2[9]
        g1 = [f1] + g1[:9]
        g2 = [f2] + g2[:9]
    return chips


def g2_state(chips):
    """G2 state (bit 0 = stage 1) whose stage-10 output, with G1 all ones, gives the first chips."""
    state = 0
    for k in range(10):
        state |= (chips[k] ^ 1) << (9 - k)
    return state


def octal_of(chips):
    value = 0
    for chip in chips[:10]:
        value = (value << 1) | chip
    return value


class Image:
    def __init__(self):
        self.length = [0] * NUM_SLOTS
        self.boc = [0] * NUM_SLOTS
        self.sec_len = [0] * NUM_SLOTS
        self.sec_mask = [0] * NUM_SLOTS
        self.chips = [[0] * 4096 for _ in range(NUM_SLOTS)]
        self.written = [[False] * 4096 for _ in range(NUM_SLOTS)]


def main():
    out = Path(sys.argv[1])
    out.mkdir(parents=True, exist_ok=True)
    rng = random.Random(SEED)

    print("checking the phase-selector model against the published first chips")
    for prn in G2_TAPS:
        if octal_of(ca_code(prn)) != FIRST_CHIPS_OCTAL[prn]:
            raise SystemExit(f"model error: PRN {prn} first chips {octal_of(ca_code(prn)):o}")
    print(f"G2 state for PRN 1: 0x{g2_state(ca_code(1)):03x}")

    image = Image()
    commands = []

    def command(kind, slot, index, data, err=0, trk=NO_SLOT, search=0, search_slot=0):
        commands.append((kind, slot, index, data, err, trk, search, search_slot))
        if err:
            return
        if kind == KIND_DATA:
            for k in range(32):
                chip = 32 * index + k
                image.chips[slot][chip] = (data >> k) & 1
                image.written[slot][chip] = True
        elif kind == KIND_LEN:
            image.length[slot] = data & 0x1FFF
            image.boc[slot] = (data >> 16) & 1
        elif kind == KIND_GEN:
            image.length[slot] = CA_LEN
        elif kind == KIND_SEC_LEN:
            image.sec_len[slot] = data & 0x7F
        elif kind == KIND_SEC_MASK:
            shift = 32 * (index & 3)
            width = 4 if (index & 3) == 3 else 32
            keep = ~(((1 << width) - 1) << shift) & ((1 << 100) - 1)
            image.sec_mask[slot] = (image.sec_mask[slot] & keep) | ((data & ((1 << width) - 1)) << shift)

    def generate(slot, prn):
        chips = ca_code(prn)
        command(KIND_GEN, slot, 0, g2_state(chips) | (1 << 31))
        for chip in range(1024):
            image.chips[slot][chip] = chips[chip % CA_LEN]
            image.written[slot][chip] = True

    def load_random(slot, length, boc):
        command(KIND_LEN, slot, 0, length | (boc << 16))
        for pointer in range((length + 31) // 32):
            command(KIND_DATA, slot, pointer, rng.getrandbits(32))

    # Generated slots
    generate(0, 1)
    generate(1, 24)
    generate(8, 7)

    # Memory codes of several lengths
    load_random(2, 4092, 1)
    load_random(3, 1023, 0)
    load_random(4, 128, 0)
    load_random(5, 1000, 0)
    load_random(6, 4092, 0)
    load_random(7, 129, 1)
    load_random(9, 2047, 0)

    # Overwrite part of a generated code, in both halves of a RAM word
    command(KIND_DATA, 8, 5, rng.getrandbits(32))
    command(KIND_DATA, 8, 10, rng.getrandbits(32))

    # Secondary codes
    for slot, length in ((0, 20), (2, 25), (6, 100), (9, 4)):
        command(KIND_SEC_LEN, slot, 0, length)
        for piece in range(4):
            command(KIND_SEC_MASK, slot, piece, rng.getrandbits(32))

    # Secondary rows never or partly written read as zero beyond the written pieces
    command(KIND_SEC_LEN, 3, 0, 25)
    command(KIND_SEC_MASK, 3, 0, rng.getrandbits(32))
    command(KIND_SEC_LEN, 4, 0, 13)

    # Refused writes leave the slot unchanged
    command(KIND_DATA, 0, 3, 0xFFFFFFFF, err=1, trk=0)
    command(KIND_LEN, 1, 0, 2000, err=1, search=1, search_slot=1)
    command(KIND_GEN, 2, 0, (1 << 31) | 0x155, err=1, trk=2)
    command(KIND_SEC_MASK, 6, 1, 0, err=1, trk=6)
    command(KIND_SEC_LEN, 6, 0, 3, err=1, search=1, search_slot=6)
    command(KIND_LEN, 5, 0, 100, err=1)
    command(KIND_LEN, 5, 0, 4093, err=1)
    command(KIND_LEN, 5, 0, 0, err=1)
    command(5, 5, 0, 0, err=1)

    # A search on another slot does not refuse the write
    command(KIND_DATA, 3, 7, rng.getrandbits(32), search=1, search_slot=4, trk=9)

    # Back-to-back generate and data write, the write waits for the generator
    generate(10, 3)
    command(KIND_DATA, 11, 0, rng.getrandbits(32))
    load_random(11, 256, 0)

    phase_a = len(commands)

    # Writes to slot 63 while the clients read other slots
    load_random(63, 300, 1)
    command(KIND_SEC_LEN, 63, 0, 7)
    command(KIND_SEC_MASK, 63, 0, rng.getrandbits(32))
    command(KIND_DATA, 63, 3, 0xA5A5A5A5, err=1, trk=63)

    # Every chip below the length must be defined
    for slot in range(NUM_SLOTS):
        for chip in range(image.length[slot]):
            if not image.written[slot][chip]:
                raise SystemExit(f"slot {slot} chip {chip} never written")

    with open(out / "code_cmd.hex", "w") as f:
        for row in commands:
            f.write(" ".join(f"{v:x}" for v in row) + "\n")
    with open(out / "code_info.hex", "w") as f:
        for slot in range(NUM_SLOTS):
            mask = image.sec_mask[slot]
            fields = [image.length[slot], image.boc[slot], image.sec_len[slot],
                      mask & 0xFFFFFFFF, (mask >> 32) & 0xFFFFFFFF, (mask >> 64) & 0xFFFFFFFF,
                      (mask >> 96) & 0xF]
            f.write(" ".join(f"{v:x}" for v in fields) + "\n")
    with open(out / "code_words.hex", "w") as f:
        for slot in range(NUM_SLOTS):
            for word in range(SLOT_WORDS):
                value = 0
                for bit in range(64):
                    value |= image.chips[slot][64 * word + bit] << bit
                f.write(f"{value:016x}\n")
    with open(out / "code_meta.hex", "w") as f:
        f.write(f"{len(commands):x} {phase_a:x}\n")
    print(f"wrote {len(commands)} commands, {phase_a} before the read phase")


if __name__ == "__main__":
    main()
