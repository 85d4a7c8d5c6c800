"""Symbol sync decisions of the itz_sync unit document"""
from collections import Counter

BINS = 20
GROUP = 8


def sat16(value):
    return max(-32768, min(32767, value))


class Config:
    def __init__(self, word):
        self.word = word
        self.lead = word & 0x3F
        self.locked_only = (word >> 6) & 1
        self.shift = (word >> 8) & 0xF
        self.sec_enable = (word >> 18) & 1
        self.limit = (word >> 19) & 0x7F
        self.loss_count = (word >> 26) & 0x7

    @staticmethod
    def word_of(lead=6, locked_only=0, shift=2, sec_enable=0, limit=3, loss_count=2):
        return (lead | locked_only << 6 | shift << 8 | sec_enable << 18 | limit << 19 | loss_count << 26)


class Channel:
    def __init__(self, number):
        self.number = number
        self.clear()

    def clear(self):
        # Bit sync
        self.pos = 0
        self.prev_sign = None
        self.hist = [0] * BINS
        self.synced = False
        self.edge = 0
        self.fine = False
        self.had_handover = False
        # Secondary sync, entry valid after the first prompt of the slot
        self.mask_valid = False
        self.sec_active = False
        self.history = 0
        self.seen = 0
        self.index = 0
        self.locked = False
        self.disagree = 0
        self.tests = 0
        self.hits = 0
        self.inverted = False
        # Running symbol
        self.summing = False
        self.total = 0
        self.start = 0
        self.symbol_number = 0
        self.lost = False
        self.group = []
        self.group_start = 0
        self.group_number = 0
        self.group_fine = False

    def status(self):
        bit_sync = self.synced and not self.sec_active
        return int(bit_sync) | int(self.locked) << 1 | int(self.lost) << 2


class Model:
    """Prompts in, records, loss events and status per prompt out"""

    def __init__(self, cfg_word, codes):
        self.cfg = Config(cfg_word)
        self.codes = codes
        self.channels = {}
        self.records = []
        self.coverage = Counter()

    def set_config(self, cfg_word):
        old = self.cfg
        self.cfg = Config(cfg_word)
        # Clearing the enable drops every mask entry
        if old.sec_enable and not self.cfg.sec_enable:
            for channel in self.channels.values():
                channel.mask_valid = False

    def channel(self, number):
        if number not in self.channels:
            self.channels[number] = Channel(number)
        return self.channels[number]

    # Symbols, groups and records
    def emit(self, ch, value):
        if not ch.group:
            if ch.had_handover and not ch.fine:
                self.coverage["record on an edge from signs after a handover edge"] += 1
            ch.group_start = ch.start
            ch.group_number = ch.symbol_number
            ch.group_fine = ch.fine
        symbol = sat16(value >> self.cfg.shift)
        if symbol != value >> self.cfg.shift:
            self.coverage["saturated symbol"] += 1
        ch.group.append(symbol)
        ch.symbol_number += 1
        if len(ch.group) == GROUP:
            self.close(ch)

    def close(self, ch):
        if ch.group:
            self.records.append((ch.number, len(ch.group), int(ch.group_fine), ch.group_number, ch.group_start,
                                 list(ch.group)))
            ch.group = []

    def stop(self, number):
        ch = self.channel(number)
        self.close(ch)
        ch.clear()

    def prompt(self, number, slot, sample, value, int_len=1, locked=1, bitsync=False, edge_count=0):
        """Run one prompt's job, return True on a loss event"""
        ch = self.channel(number)
        cfg = self.cfg
        length, mask = self.codes.get(slot, (0, 0))
        if cfg.sec_enable and ch.mask_valid and length > 0:
            return self.secondary(ch, length, mask, sample, value)
        ch.sec_active = False
        lost = self.bit_sync(ch, sample, value, int_len, locked, bitsync, edge_count)
        # The fetch for the slot is served before the channel's next prompt
        if cfg.sec_enable:
            ch.mask_valid = True
        return lost

    def bit_sync(self, ch, sample, value, int_len, locked, bitsync, edge_count):
        cfg = self.cfg
        sign = value < 0
        boundary = ch.pos
        ch.pos = (ch.pos + int_len) % BINS

        # Count a sign change at the boundary between the two prompts
        if ch.prev_sign is not None and sign != ch.prev_sign and (locked or not cfg.locked_only):
            hist = ch.hist
            hist[boundary] = min(63, hist[boundary] + 1)
            if ch.synced and hist[boundary] == 63:
                if max(hist) - hist[ch.edge] >= cfg.lead > 0:
                    self.coverage["halving before the check hides a bit sync loss"] += 1
                for k in range(BINS):
                    hist[k] >>= 1
                self.coverage["histogram halved"] += 1
        ch.prev_sign = sign

        # Sum the bit, deliver it at the edge
        delivered = False
        if ch.synced:
            if ch.summing:
                ch.total += value
                if ch.pos == ch.edge:
                    delivered = True
                    self.emit(ch, ch.total)
                    ch.total = 0
                    ch.start = sample
            elif ch.pos == ch.edge:
                ch.summing = True
                ch.total = 0
                ch.start = sample

        # Handover edge, declaration or loss
        if bitsync:
            if edge_count == 0:
                self.coverage["handover edge at the end of its own prompt"] += 1
            self.declare(ch, (ch.pos + edge_count) % BINS, sample, True)
            return False
        if cfg.lead == 0:
            return False
        hist = ch.hist
        if not ch.synced:
            leader = max(hist)
            position = hist.index(leader)
            runner = max(hist[k] for k in range(BINS) if k != position)
            if leader - runner >= cfg.lead:
                if ch.lost:
                    self.coverage["bit sync declared again after a loss"] += 1
                if ch.pos == position:
                    self.coverage["bit sync declared on a prompt that ends at the edge"] += 1
                self.declare(ch, position, sample, False)
            return False
        if max(hist) - hist[ch.edge] >= cfg.lead:
            self.coverage["bit sync loss"] += 1
            if delivered:
                self.coverage["bit sync loss on a prompt that ends a bit"] += 1
            if ch.fine:
                self.coverage["bit sync loss of a handover edge"] += 1
            ch.synced = False
            ch.summing = False
            ch.total = 0
            ch.lost = True
            self.close(ch)
            return True
        return False

    def declare(self, ch, edge, sample, fine):
        ch.synced = True
        ch.edge = edge
        ch.fine = fine
        ch.had_handover |= fine
        ch.summing = ch.pos == edge
        ch.total = 0
        ch.start = sample

    def secondary(self, ch, length, mask, sample, value):
        cfg = self.cfg
        mask &= (1 << length) - 1
        if not ch.sec_active:
            ch.sec_active = True
            ch.synced = False
            ch.summing = False
            ch.history = 0
            ch.seen = 0
            ch.index = 0
            ch.locked = False
            ch.disagree = 0
            ch.tests = 0
            ch.hits = 0
            ch.fine = False

        # Shift the sign in as the newest bit and compare the history with the mask
        sign = 1 if value < 0 else 0
        ch.history = (ch.history >> 1) | (sign << (length - 1))
        ch.seen = min(ch.seen + 1, length)
        mismatches = bin(ch.history ^ mask).count("1")
        agree = mismatches <= cfg.limit or mismatches >= length - cfg.limit

        # Locked: wipe the chip, deliver at index S - 1 and check the symbol
        if ch.locked:
            ch.index = (ch.index + 1) % length
            chip = -1 if (mask >> ch.index) & 1 else 1
            if ch.summing:
                ch.total += chip * value
            if ch.index != length - 1:
                return False
            if ch.summing:
                self.emit(ch, ch.total)
            ch.summing = True
            ch.total = 0
            ch.start = sample
            if not agree:
                ch.disagree += 1
                self.coverage["secondary symbol disagrees"] += 1
            else:
                if ch.disagree:
                    self.coverage["secondary disagreement run broken"] += 1
                ch.disagree = 0
            if cfg.loss_count and ch.disagree >= cfg.loss_count:
                ch.locked = False
                ch.summing = False
                ch.disagree = 0
                ch.tests = 0
                ch.hits = 0
                ch.lost = True
                self.coverage["secondary loss"] += 1
                self.close(ch)
                return True
            return False

        # Search: test "this prompt is index S - 1" once the history is full
        if ch.seen < length:
            return False
        if agree:
            ch.index = length - 1
            ch.hits = min(ch.hits + 1, 2)
            ch.inverted = mismatches >= length - cfg.limit
        else:
            ch.index = (ch.index + 1) % length
        ch.tests += 1
        if ch.tests < length:
            return False

        # End of the round: lock on exactly one hit, else start a new round
        if ch.hits == 1:
            self.coverage["secondary lock, inverted" if ch.inverted else "secondary lock"] += 1
            self.coverage["secondary lock at index S - 1" if ch.index == length - 1 else
                          "secondary lock before index S - 1"] += 1
            if ch.lost:
                self.coverage["secondary lock after a loss"] += 1
            ch.locked = True
            ch.disagree = 0
            ch.summing = ch.index == length - 1
            ch.total = 0
            ch.start = sample
        else:
            self.coverage["secondary round without a hit" if ch.hits == 0 else
                          "secondary round with two or more hits"] += 1
        ch.tests = 0
        ch.hits = 0
        return False
