#!/usr/bin/env python3
"""C register header against the interface specification."""

import argparse
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
SPEC = os.path.join(ROOT, "doc", "interface.rst")
HEADER = os.path.join(ROOT, "sw", "itz_gnss_regs.h")

# Header names of the register fields, by register and the start of the field's description.
# A name starting with ITZ_ is used as it is, any other name is appended to ITZ_<register>_,
# "" names the register itself and None marks a field checked on its own below.
FIELD_NAMES = {
    "BUILD": [("HIGH_DYNAMIC", "HIGH_DYNAMIC"), ("channels", "CH"), ("lanes", "LANES")],
    "CTRL": [("front end enable", "FE_EN"), ("fine acquisition enable", "FINE_EN"),
             ("measurement epochs enable", "MEAS_EN")],
    "IRQ_RAW": [("sticky event bits", None)],
    "FE_CFG": [("input bits", "BITS"), ("requantization shift", "SHIFT")],
    "SAMPLE_HI": [("captured sample count", "")],
    "RS_CFG": [("resampler requantization shift", "SHIFT")],
    "SNAP_CTRL": [("length", "LEN"), ("go", "GO")],
    "SNAP_STATUS": [("capture busy", "BUSY"), ("snapshot valid", "VALID")],
    "SRCH_CFG": [("code slot", "SLOT"), ("log2 N", "LOG2N"), ("noncoherent blocks", "BLOCKS"),
                 ("sideband mode", "SIDEBAND"), ("mask count", "MASKS"), ("dedup window", "DEDUP")],
    "SRCH_DOP_COUNT": [("number of hypotheses", "")],
    "SRCH_THRESHOLD": [("threshold", "")],
    "SRCH_SB_ROT": [("sideband offset", "")],
    "SRCH_MASK": [("first bin", "FIRST"), ("last bin", "LAST")],
    "SRCH_CTRL": [("go", "GO"), ("abort", "ABORT")],
    "SRCH_STATUS": [("busy", "BUSY"), ("done", "DONE"), ("aborted", "ABORTED"), ("refused", "REFUSED"),
                    ("candidates", "CANDS"), ("search id", "ID")],
    "FA_CFG": [("T in ms", "T"), ("N_B (", "NB"), ("N_B0", "NB0"), ("log2 N_f", "NF_LOG2")],
    "FA_RATE_THR": [("rate threshold", "")],
    "FA_RES_THR": [("residual threshold", "")],
    "MEAS_STATUS": [("epoch open", "OPEN"), ("tick dropped", "TICK_DROP"), ("time mark lost", "MARK_LOST")],
    "OVERRUN_COUNT": [("channel overruns", "ITZ_ERROR_COUNT")],
    "FE_ERROR_COUNT": [("front-end strobe errors", "ITZ_ERROR_COUNT")],
    "RING_SIZE": [("log2 of the number", "LOG2")],
    "RING_WR": [("write index", "ITZ_RING_INDEX")],
    "RING_RD": [("read index", "ITZ_RING_INDEX")],
    "RING_CTRL": [("enable", "ENABLE"), ("restart", "RESTART")],
    "RING_STATUS": [("halted", "HALTED"), ("full", "FULL"), ("records dropped", "DROP")],
    "CODE_SLOT": [("slot", "")],
    "CODE_LEN": [("code length", "CHIPS"), ("sine-BOC", "BOC")],
    "CODE_GEN": [("G2 initial state", "G2"), ("go", "GO")],
    "CODE_SEC_LEN": [("secondary code length", "")],
    "CODE_STATUS": [("generator busy", "GEN_BUSY")],
    "AGC_CFG": [("W, log2", "WINDOW")],
    "AGC_STATUS": [("windows completed", "COUNT")],
    "AGC_I_HIST": [("I samples", "ITZ_AGC_HIST")],
    "AGC_Q_HIST": [("Q samples", "ITZ_AGC_HIST")],
    "CH_CTRL": [("command", "CMD")],
    "CH_MODE": [("mode", "MODE"), ("slot", "SLOT"), ("integration length", "INT_LEN"),
                ("loop coefficient set", "LOOP_SET")],
    "CH_SPACING": [("early-late", "EL"), ("very-early-very-late", "VEVL")],
    "CH_CODE_CHIP": [("code chip", "CHIP"), ("secondary code index", "SEC")],
    "CH_STATUS": [("owner", "OWNER"), ("commit pending", "PENDING"), ("last commit cancelled", "CANCELLED"),
                  ("overrun", "OVERRUN"), ("active", "ACTIVE"), ("mode", "MODE"), ("PLL lock", "PLL_LOCK"),
                  ("code lock", "CODE_LOCK"), ("cycle slip", "SLIP"), ("bit synchronization", "BIT_SYNC"),
                  ("secondary-code synchronization", "SEC_SYNC"), ("symbol synchronization lost", "SYNC_LOST"),
                  ("C/N0", "CN0"), ("navigation symbols dropped", "NAV_DROP")],
}

# Header names of the enumerated values: register, field, name prefix and the names of the meanings
ENUMS = [
    ("FE_CFG", "input bits", "ITZ_FE_CFG_BITS", {"2": "2", "3": "3", "4": "4", "behaves as 4": None}),
    ("CH_CTRL", "command", "ITZ_CH_CTRL", {"start": "START", "commit": "COMMIT", "stop": "STOP"}),
    ("CH_MODE", "mode", "ITZ_CH_MODE", {"idle": "IDLE", "fine": "FINE", "track": "TRACK", "hold": "HOLD"}),
]

# Commit field mask bits: header name and the register (and field) that carries the bit
MASK_BITS = {
    "MODE": [("CH_MODE", "mode")],
    "SLOT": [("CH_MODE", "slot")],
    "INT_LEN": [("CH_MODE", "integration length")],
    "SPACING": [("CH_SPACING", None)],
    "CARR_FREQ": [("CH_CARR_FREQ_LO", None), ("CH_CARR_FREQ_HI", None)],
    "CARR_RATE": [("CH_CARR_RATE", None)],
    "CARR_JERK": [("CH_CARR_JERK", None)],
    "CODE_PHASE": [("CH_CODE_FRAC", None), ("CH_CODE_CHIP", "code chip")],
    "CARR_PHASE": [("CH_CARR_PHASE", None)],
    "LOOP_SET": [("CH_MODE", "loop coefficient set")],
    "SEC_INDEX": [("CH_CODE_CHIP", "secondary code index")],
    "CODE_FREQ": [("CH_CODE_FREQ_LO", None), ("CH_CODE_FREQ_HI", None)],
}

# Interrupt sources by the start of their description
IRQ_NAMES = [
    ("Epoch records written", ["EPOCH"]),
    ("Time mark record", ["TIME_MARK"]),
    ("Epoch tick dropped", ["TICK_DROP"]),
    ("Snapshot capture done", ["SNAP_DONE"]),
    ("Snapshot capture refused", ["SNAP_REFUSE"]),
    ("Search done", ["SEARCH_DONE"]),
    ("Acquisition record accepted", ["HANDOVER"]),
    ("Channel overrun", ["OVERRUN"]),
    ("Commit applied", ["COMMIT"]),
    ("Error response, ring halted (measurement, navigation, acquisition)", ["DMA_MEAS", "DMA_NAV", "DMA_ACQ"]),
    ("Measurement record dropped", ["MEAS_DROP"]),
    ("Navigation symbol dropped", ["NAV_DROP"]),
    ("Front-end error", ["FE_ERROR"]),
    ("Fine-acquisition error", ["FINE_ERROR"]),
    ("AGC window completed", ["AGC_WINDOW"]),
    ("Symbol synchronization lost", ["SYNC_LOST"]),
]

# Records: type name, field prefix and the header names of the fields by word
RECORDS = {
    "Epoch": ("EPOCH", "EPOCH", [
        (0, "a tick was dropped", "TICK_DROPPED"), (0, "epoch number", "NUMBER"),
        (1, "S_e", "SAMPLE"), (2, "channels whose latch", "LATCHED"), (3, "channels active", "ACTIVE")]),
    "Channel measurement": ("CHAN_MEAS", "MEAS", [
        (0, "channel", "CH"), (0, "valid", "VALID"), (0, "PLL lock", "PLL_LOCK"), (0, "code lock", "CODE_LOCK"),
        (0, "cycle slip", "SLIP"), (0, "mode", "MODE"), (0, "C/N0", "CN0"), (0, "epoch number", "EPOCH"),
        (1, "code phase fraction", "CODE_FRAC"), (1, "code chip", "CODE_CHIP"),
        (1, "secondary code index", "SEC"), (2, "carrier phase fraction", "CARR_FRAC"),
        (2, "carrier cycle count", "CARR_CYCLES"), (3, "carrier frequency", "CARR_FREQ")]),
    "Time mark": ("TIME_MARK", "MARK", [
        (0, "a time mark was lost", "LOST"), (0, "time mark number", "NUMBER"),
        (1, "index of the last sample", "SAMPLE"), (2, "core cycles", "CYCLES")]),
    "Navigation": ("NAV", "NAV", [
        (0, "channel", "CH"), (0, "symbol count", "COUNT"), (0, "bit edge", "FINE_EDGE"),
        (0, "symbol number", "SYMBOL"), (1, "sample index", "SAMPLE"), (2, "soft symbols 0 to 3", "SYMBOLS"),
        (3, "soft symbols 4 to 7", "SYMBOLS")]),
    "Handover": ("HANDOVER", "HO", [
        (0, "status", "STATUS"), (0, "bit edge", "B0"), (0, "channel", "CH"), (0, "code slot", "SLOT"),
        (0, "search id", "SEARCH"), (0, "hypothesis index", "HYP"), (0, "candidate sequence", "SEQ"),
        (1, "reference sample", "REF_SAMPLE"), (1, "rate statistic", "RATE_STAT"),
        (2, "code phase fraction", "CODE_FRAC"), (2, "code chip", "CODE_CHIP"),
        (2, "residual statistic", "RES_STAT"), (3, "Doppler at", "DOPPLER"), (3, "Doppler rate", "RATE")]),
}
HANDOVER_STATUS = {"pass": "PASS", "fail": "FAIL", "late": "LATE", "aborted": "ABORTED", "coarse only": "COARSE",
                   "not handed over": "UNSUPPORTED"}
RING_NAMES = {"measurement": "MEAS", "navigation": "NAV", "acquisition": "ACQ"}

# Tables of the specification that hold no register or record
OTHER_TABLES = [("Parameter", "Default", "Meaning"), ("Port", "Dir", "Width", "Description"),
                ("Field", "Standard deviation", "Bound"), ("Ring", "When full"),
                ("Set", "G (Hz per cycle)", "s_f at 46 and 48 dB-Hz", "Bound at 46 and 48 dB-Hz"),
                ("Port", "During reset and in the first cycle after it", "First transfer after reset")]

# Header macros that are no part of the register map
HELPERS = {"ITZ_REG"}

# Failures listed in doc/known_issues.rst, by key
KNOWN = {}

WORDS = {"one": 1, "two": 2, "three": 3, "four": 4, "five": 5, "six": 6, "seven": 7, "eight": 8, "sixteen": 16}


class Failures:
    """Failure and known-issue lines of the run."""

    def __init__(self):
        self.count = 0
        self.known = 0

    def fail(self, text, key=None):
        if key in KNOWN:
            self.known_issue(f"{text} ({KNOWN[key]})")
            return
        print(f"FAIL header: {text}")
        self.count += 1

    def known_issue(self, text):
        print(f"KNOWN header: {text}")
        self.known += 1


def clean(text):
    """Cell text without literal markup and with single spaces."""
    return re.sub(r"\s+", " ", text.replace("``", "")).strip()


def split_top(text, separator):
    """Split at a separator that is outside parentheses."""
    parts, depth, start, index = [], 0, 0, 0
    while index < len(text):
        char = text[index]
        depth += (char == "(") - (char == ")")
        if depth == 0 and text.startswith(separator, index):
            parts.append(text[start:index])
            start = index + len(separator)
            index = start
            continue
        index += 1
    parts.append(text[start:])
    return parts


def read_tables(lines, failures):
    """List-tables and simple tables with their section titles and line numbers."""
    tables = []
    section = ""
    number = 0
    while number < len(lines):
        line = lines[number]
        following = lines[number + 1] if number + 1 < len(lines) else ""
        if line.strip() and re.fullmatch(r"([=\-^~])\1+", following.strip()) and len(following.strip()) >= \
                len(line.strip()) and not re.fullmatch(r"=+( +=+)+", following.strip()):
            section = line.strip()
        if line.startswith(".. list-table::"):
            number = read_list_table(lines, number, section, tables, failures)
            continue
        if re.fullmatch(r"=+( +=+)+ *", line):
            number = read_simple_table(lines, number, section, tables, failures)
            continue
        if re.match(r"\s+(\* )?- ", line):
            failures.fail(f"interface.rst:{number + 1}: table line outside a table {line.strip()!r}")
        number += 1
    return tables


def read_list_table(lines, number, section, tables, failures):
    """One list-table from its directive line, returning the line after it."""
    start = number + 1
    rows = []
    number += 1
    while number < len(lines):
        line = lines[number]
        if line.strip() and not line.startswith("   "):
            break
        if not line.strip() or (re.match(r"   :[\w-]+:", line) and not rows):
            number += 1
            continue
        row = re.fullmatch(r"   \* - ?(.*)", line)
        item = re.fullmatch(r"     - ?(.*)", line)
        more = re.fullmatch(r"       (\S.*)", line)
        if row:
            rows.append([row.group(1)])
        elif item and rows:
            rows[-1].append(item.group(1))
        elif more and rows:
            rows[-1][-1] += " " + more.group(1)
        else:
            failures.fail(f"interface.rst:{number + 1}: cannot parse list-table line {line.strip()!r}")
        number += 1
    if not rows:
        failures.fail(f"interface.rst:{start}: list-table without rows")
    else:
        tables.append({"line": start, "section": section, "header": tuple(clean(c) for c in rows[0]),
                       "rows": [[clean(c) for c in row] for row in rows[1:]]})
    return number


def read_simple_table(lines, number, section, tables, failures):
    """One simple table from its first border, returning the line after it."""
    start = number + 1
    starts = [match.start() for match in re.finditer(r"=+", lines[number])]
    ends = [match.end() for match in re.finditer(r"=+", lines[number])]
    borders = 1
    header = None
    rows = []
    number += 1
    while number < len(lines) and borders < 3:
        line = lines[number]
        if re.fullmatch(r"=+( +=+)+ *", line):
            borders += 1
            number += 1
            continue
        cells = []
        for column, begin in enumerate(starts):
            last = column == len(starts) - 1
            cells.append(line[begin:].strip() if last else line[begin:ends[column]].strip())
            if not last and line[ends[column]:starts[column + 1]].strip():
                failures.fail(f"interface.rst:{number + 1}: text across a column gap in {line.strip()!r}")
        if borders == 1:
            header = tuple(cells)
        elif not line.strip():
            failures.fail(f"interface.rst:{number + 1}: blank line inside a simple table")
        elif not any(cells[:-1]) and rows:
            rows[-1][-1] += " " + cells[-1]
        elif all(cells):
            rows.append(cells)
        else:
            failures.fail(f"interface.rst:{number + 1}: cannot parse simple table line {line.strip()!r}")
        number += 1
    if borders < 3 or header is None:
        failures.fail(f"interface.rst:{start}: simple table without its three borders")
    else:
        tables.append({"line": start, "section": section, "header": header, "rows": rows})
    return number


def bit_text(low, width):
    """Bit range as the specification writes it."""
    return f"[{low}]" if width == 1 else f"[{low + width - 1}:{low}]"


def parse_bits(text):
    """Low bit and width of [n] or [h:l]."""
    match = re.fullmatch(r"\[(\d+)(?::(\d+))?\]", text)
    if not match:
        return None
    high = int(match.group(1))
    low = int(match.group(2)) if match.group(2) else high
    return (low, high - low + 1) if high >= low else None


def parse_fields(text):
    """Fields of a register cell: [(low, width, description)], or None for a whole register."""
    if not text.startswith("["):
        return None
    sentence = split_top(text + " ", ". ")[0].rstrip(". ")
    fields = []
    for item in re.split(r", (?=\[\d)", sentence):
        match = re.match(r"(\[[\d:]+\]) (.+)", item)
        bits = parse_bits(match.group(1)) if match else None
        if not bits:
            return []
        parts = split_top(match.group(2), ", ")
        if ":" not in parts[0] and any(re.match(r"\d", part) for part in parts[1:]):
            return []
        fields.append((bits[0], bits[1], match.group(2)))
    return fields


def parse_enum(text):
    """Values and meanings of an enumeration written as 'name: 1 a, 2 b' or 'name (0: a, 1: b; 3 c)'."""
    group = re.search(r"\(([^()]*)\)", text)
    body = group.group(1) if group and re.match(r"\d", group.group(1)) else text.split(":", 1)[-1]
    values = []
    for part in re.split(r"[,;] ", body.strip()):
        match = re.fullmatch(r"(\d+):? (.+)", part.strip())
        if not match:
            return None
        values.append((int(match.group(1)), match.group(2)))
    return values


def field_entries(base, low, width, top):
    """Required and optional header values of a field in a word of top bits."""
    required, optional = {}, {}
    if width == 1:
        required[base] = 1 << low
        return required, optional
    if width == top:
        return required, optional
    mask = ((1 << width) - 1) << low
    (required if low else optional)[base + "_SHIFT"] = low
    (optional if low + width == top else required)[base + "_MASK"] = mask
    return required, optional


class Spec:
    """Expected header values taken from the specification."""

    def __init__(self, failures):
        self.failures = failures
        self.required = {}
        self.optional = {}
        self.calls = {}
        self.mask_bits = {}
        self.constants = {}
        self.addresses = {}
        self.enums = set()

    def place(self, address, name, origin):
        """Record the address of one register, failing when two registers share it."""
        if address in self.addresses:
            self.failures.fail(f"{origin}: {name} at {address:#x} overlaps {self.addresses[address]}")
        self.addresses[address] = name

    def expect(self, name, value, origin, optional=False):
        """Record one expected value, failing on two different values for one name."""
        table = self.optional if optional else self.required
        for other in (self.required, self.optional):
            if name in other and other[name][0] != value:
                self.failures.fail(f"{origin} gives {name} = {value:#x}, {other[name][1]} gives {other[name][0]:#x}")
                return
        if optional and name in self.required:
            return
        if not optional:
            self.optional.pop(name, None)
        table[name] = (value, origin)

    def expect_call(self, name, arguments, value, origin):
        """Record the expected value of a function-like macro for one set of arguments."""
        self.calls.setdefault(name, {})[arguments] = (value, origin)

    def add_field(self, base, low, width, top, origin):
        """Record the header values of one field."""
        required, optional = field_entries(base, low, width, top)
        for name, value in required.items():
            self.expect(name, value, origin)
        for name, value in optional.items():
            self.expect(name, value, origin, optional=True)


def expand_names(offset_text, name_text, origin, failures):
    """Register names and offsets of one row: single, LO/HI pair or numbered family."""
    offsets = [int(x, 16) for x in re.findall(r"0x[0-9A-Fa-f]+", offset_text)]
    relative = offset_text.startswith("+")
    pair = re.fullmatch(r"(\w+)_LO/HI", name_text)
    family = re.fullmatch(r"([A-Z_]+?)(\d+) to ([A-Z_]+?)(\d+)", name_text)
    if re.fullmatch(r"\+?0x[0-9A-Fa-f]+", offset_text) and re.fullmatch(r"[A-Z][A-Z0-9_]*", name_text):
        return relative, [(name_text, None, offsets[0])]
    if pair and re.fullmatch(r"\+?0x[0-9A-Fa-f]+, \+?0x[0-9A-Fa-f]+", offset_text):
        return relative, [(pair.group(1) + "_LO", None, offsets[0]), (pair.group(1) + "_HI", None, offsets[1])]
    if family and family.group(1) == family.group(3) and re.fullmatch(r"0x[0-9A-Fa-f]+ to 0x[0-9A-Fa-f]+",
                                                                        offset_text):
        first, last = int(family.group(2)), int(family.group(4))
        if first != 0 or offsets[1] - offsets[0] != 4 * (last - first):
            failures.fail(f"{origin}: {name_text} does not fit {offset_text}")
            return relative, []
        return relative, [(family.group(1), index, offsets[0] + 4 * index) for index in range(last + 1)]
    failures.fail(f"{origin}: cannot parse offset {offset_text!r} with name {name_text!r}")
    return relative, []


def read_prose(text, pattern, what, failures):
    """One sentence of the specification's prose that the checker relies on."""
    match = re.search(pattern, re.sub(r"\s+", " ", text))
    if not match:
        failures.fail(f"interface.rst: cannot find {what}")
    return match


def number_word(word):
    """Value of a small number written as a digit or a word."""
    return int(word) if word.isdigit() else WORDS[word.lower()]


def register_tables(spec, tables, text):
    """Register offsets and fields of the register tables."""
    failures = spec.failures
    ring = read_prose(text, r"Three rings at ``0x([0-9A-F]+) \+ 0x([0-9A-F]+)\*r`` \(r = ([^)]*)\)",
                      "the ring base and stride", failures)
    channel = read_prose(text, r"Channel ``c`` \(0 to (\d+)\) has (\w+) registers at ``0x([0-9A-F]+) \+ "
                               r"0x([0-9A-F]+)\*c``", "the channel base and stride", failures)
    ring_count = 0
    if ring:
        ring_base, ring_stride = int(ring.group(1), 16), int(ring.group(2), 16)
        for part in ring.group(3).split(", "):
            match = re.fullmatch(r"(\d+) (\w+)", part)
            if not match or match.group(2) not in RING_NAMES:
                failures.fail(f"interface.rst: cannot parse ring {part!r}")
                continue
            spec.expect("ITZ_RING_" + RING_NAMES[match.group(2)], int(match.group(1)), "ring numbers")
            ring_count += 1
    if channel:
        channel_count = int(channel.group(1)) + 1
        channel_base, channel_stride = int(channel.group(3), 16), int(channel.group(4), 16)
        if 4 * number_word(channel.group(2)) != channel_stride:
            failures.fail(f"interface.rst: {channel.group(2)} channel registers do not fill a stride of "
                          f"{channel_stride:#x}")
        spec.expect("ITZ_NUM_CH", channel_count, "interface.rst channel registers (0 to %d)" % (channel_count - 1))
    owner = read_prose(text, r"owner state: free \((\d)\), fine \((\d), claimed by fine acquisition\) or host "
                             r"\((\d)\)", "the owner encoding", failures)
    if owner:
        for index, name in enumerate(("FREE", "FINE", "HOST")):
            spec.expect("ITZ_OWN_" + name, int(owner.group(index + 1)), "owner states")
    shadows = read_prose(text, r"Registers \+0x([0-9A-F]+) to \+0x([0-9A-F]+) are shadows", "the shadow range",
                         failures)
    used_names = set()
    for table in tables:
        if table["header"][:3] != ("Offset", "Name", "Access") or len(table["header"]) != 4:
            continue
        section = table["section"]
        for row in table["rows"]:
            origin = f"interface.rst:{table['line']} ({section})"
            if len(row) != 4:
                failures.fail(f"{origin}: row {row[:2]} has {len(row)} cells")
                continue
            relative, names = expand_names(row[0], row[1], origin, failures)
            if relative != (section in ("Record rings", "Channel registers")):
                failures.fail(f"{origin}: offset {row[0]} is not of the form used in this section")
                continue
            for name, index, offset in names:
                origin = f"interface.rst {row[1]}"
                if section == "Channel registers" and shadows and \
                        int(shadows.group(1), 16) <= offset <= int(shadows.group(2), 16) and row[2] != "RW":
                    failures.fail(f"interface.rst: {name} at +{offset:#04x} is {row[2]} inside the shadow range "
                                  f"+0x{shadows.group(1)} to +0x{shadows.group(2)}", f"shadow {name}")
                if section == "Record rings" and ring:
                    for number in range(ring_count):
                        address = ring_base + ring_stride * number + offset
                        spec.expect_call("ITZ_" + name, (number,), address, origin)
                        spec.place(address, f"{name}({number})", origin)
                elif section == "Channel registers" and channel:
                    spec.expect("ITZ_" + name, offset, origin)
                    for number in range(channel_count):
                        address = channel_base + channel_stride * number + offset
                        spec.expect_call("ITZ_CH", (number, offset), address, origin)
                        spec.place(address, f"{name} of channel {number}", origin)
                elif index is not None:
                    spec.expect_call("ITZ_" + name, (index,), offset, origin)
                    spec.place(offset, f"{name}{index}", origin)
                else:
                    spec.expect("ITZ_" + name, offset, origin)
                    spec.place(offset, name, origin)
            register_fields(spec, section, names, row, used_names)
    for register, entries in FIELD_NAMES.items():
        for keyword, _ in entries:
            if (register, keyword) not in used_names:
                failures.fail(f"name table: no field of {register} starts with {keyword!r}")
    for register, keyword, prefix, _ in ENUMS:
        if prefix not in spec.enums:
            failures.fail(f"name table: no enumeration in {register} {keyword!r}")


def register_fields(spec, section, names, row, used_names):
    """Fields, enumerations and commit mask bits of one register row."""
    failures = spec.failures
    register = names[0][0] if names else row[1]
    origin = f"interface.rst {row[1]}"
    cell = row[3]
    value = re.fullmatch(r"(0x[0-9A-F]+)\.", cell)
    if value:
        spec.expect(f"ITZ_{register}_VALUE", int(value.group(1), 16), origin)
        return
    fields = parse_fields(cell)
    if fields == []:
        failures.fail(f"{origin}: cannot parse the fields {cell!r}")
        return
    if section == "Channel registers":
        pieces = [(None, cell)] if fields is None else [(desc, desc) for _, _, desc in fields]
        for description, piece in pieces:
            for bit in re.findall(r"\((\d+)\)", piece):
                for name, _, _ in names:
                    spec.mask_bits.setdefault((name, description), []).append((int(bit), origin))
    taken = 0
    for low, width, description in fields or []:
        bits = ((1 << width) - 1) << low
        if bits & taken or low + width > 32:
            failures.fail(f"{origin} {bit_text(low, width)} overlaps another field or leaves the register")
        taken |= bits
        entries = [(keyword, header) for keyword, header in FIELD_NAMES.get(register, [])
                   if description.startswith(keyword)]
        if len(entries) != 1:
            failures.fail(f"{origin} {bit_text(low, width)} {description!r}: "
                          f"{'no' if not entries else 'more than one'} header name in the name table")
            continue
        keyword, header = entries[0]
        used_names.add((register, keyword))
        if register == "BUILD":
            count = re.search(r"\((\d+)\)", description)
            if count:
                spec.constants[keyword] = (int(count.group(1)), origin)
        if register == "CODE_SLOT":
            spec.constants["slots"] = (1 << width, origin + " (width of the slot field)")
        if header is None:
            spec.constants[register] = (low, width, origin)
            continue
        base = header if header.startswith("ITZ_") else f"ITZ_{register}_{header}" if header else f"ITZ_{register}"
        spec.add_field(base, low, width, 32, f"{origin} {bit_text(low, width)} {description}")
        for enum_register, keyword_enum, prefix, meanings in ENUMS:
            if enum_register == register and keyword_enum == keyword:
                spec.enums.add(prefix)
                enum_values(spec, description, prefix, meanings, width, origin)


def enum_values(spec, description, prefix, meanings, width, origin):
    """Expected values of one enumerated field."""
    values = parse_enum(description)
    if not values:
        spec.failures.fail(f"{origin}: cannot parse the values of {description!r}")
        return
    for value, meaning in values:
        if meaning not in meanings:
            spec.failures.fail(f"{origin}: value {value} ({meaning!r}) has no header name in the name table")
        elif value >= 1 << width:
            spec.failures.fail(f"{origin}: value {value} ({meaning}) does not fit {width} bits")
        elif meanings[meaning]:
            spec.expect(f"{prefix}_{meanings[meaning]}", value, f"{origin} {meaning}")


def commit_mask_bits(spec):
    """Commit field mask bits of the channel registers."""
    found = {}
    used = set()
    for name, places in MASK_BITS.items():
        for register, keyword in places:
            keys = [key for key in spec.mask_bits
                    if key[0] == register and (keyword is None or (key[1] or "").startswith(keyword))]
            if len(keys) != 1:
                spec.failures.fail(f"commit mask table: {register} {keyword or ''} matches {len(keys)} fields")
                continue
            used.add(keys[0])
            for bit, origin in spec.mask_bits[keys[0]]:
                spec.expect("ITZ_FLD_" + name, 1 << bit, f"{origin} mask bit {bit}")
                found.setdefault(bit, set()).add(name)
    for key in spec.mask_bits:
        if key not in used:
            spec.failures.fail(f"interface.rst {key[0]}: mask bit of {key[1] or 'the register'!r} has no header name")
    for bit, names in found.items():
        if len(names) > 1:
            spec.failures.fail(f"interface.rst: commit mask bit {bit} is given to {sorted(names)}")


def interrupt_sources(spec, tables):
    """Interrupt source bits."""
    failures = spec.failures
    sources = [table for table in tables if table["header"] == ("Bit", "Source")]
    if len(sources) != 1:
        failures.fail(f"interface.rst: {len(sources)} interrupt source tables")
        return
    bits = []
    for row in sources[0]["rows"]:
        numbers = row[0].split(", ")
        if len(row) != 2 or not all(number.isdigit() for number in numbers):
            failures.fail(f"interface.rst:{sources[0]['line']}: cannot parse interrupt row {row}")
            continue
        names = [names for keyword, names in IRQ_NAMES if row[1].startswith(keyword)]
        if len(names) != 1 or len(names[0]) != len(numbers):
            failures.fail(f"interface.rst:{sources[0]['line']}: no header name for interrupt {row}")
            continue
        for number, name in zip(numbers, names[0]):
            spec.expect("ITZ_IRQ_" + name, 1 << int(number), f"interface.rst interrupt source {number}")
            bits.append(int(number))
    if sorted(bits) != list(range(len(bits))) or len(set(bits)) != len(bits):
        failures.fail(f"interface.rst: interrupt source bits {sorted(bits)} are not 0 to {len(bits) - 1}")
    raw = spec.constants.get("IRQ_RAW")
    if not raw or raw[0] != 0 or raw[1] != len(bits):
        failures.fail(f"interface.rst: IRQ_RAW field {raw} does not hold the {len(bits)} interrupt sources")


def record_tables(spec, tables, text):
    """Record type codes and record fields."""
    failures = spec.failures
    size = read_prose(text, r"Every record is (\d+) bytes", "the record size", failures)
    if size:
        spec.expect("ITZ_REC_BYTES", int(size.group(1)), "interface.rst Records")
    type_field = read_prose(text, r"Bits (\[[\d:]+\]) of word 0 hold the record type", "the record type field",
                            failures)
    if type_field:
        low, width = parse_bits(type_field.group(1))
        spec.add_field("ITZ_REC_TYPE", low, width, 64, "interface.rst Records, record type")
    seen = set()
    for table in tables:
        if table["header"] != ("Word", "Bits", "Field"):
            continue
        origin = f"interface.rst:{table['line']}"
        match = re.fullmatch(r"(.+) record \(type (0x[0-9A-F]+)\)", table["section"])
        if not match or match.group(1) not in RECORDS:
            failures.fail(f"{origin}: record table under {table['section']!r} has no header name")
            continue
        type_name, prefix, names = RECORDS[match.group(1)]
        seen.add(match.group(1))
        spec.expect("ITZ_REC_" + type_name, int(match.group(2), 16), f"{origin} {table['section']}")
        used = set()
        for word, bits_text, description in table["rows"]:
            bits = parse_bits(bits_text)
            if not word.isdigit() or not bits:
                failures.fail(f"{origin}: cannot parse record row {word} {bits_text} {description!r}")
                continue
            entries = [entry for entry in names if entry[0] == int(word) and description.startswith(entry[1])]
            if len(entries) != 1:
                failures.fail(f"{origin}: word {word} {bits_text} {description!r} has no header name in the name table")
                continue
            used.add(entries[0])
            low, width = bits
            field = f"{origin} {match.group(1)} word {word} {bits_text}"
            spec.add_field(f"ITZ_{prefix}_W{word}_{entries[0][2]}", low, width, 64, field)
            if prefix == "HO" and entries[0][2] == "STATUS":
                enum_values(spec, description, "ITZ_HO", HANDOVER_STATUS, width, field)
        for entry in names:
            if entry not in used:
                failures.fail(f"name table: no field {entry[1]!r} in word {entry[0]} of the {match.group(1)} record")
    for name in RECORDS:
        if name not in seen:
            failures.fail(f"interface.rst: no table of the {name} record")


def loop_coefficients(spec, text):
    """Loop coefficient set offsets and selection fields."""
    failures = spec.failures
    layout = read_prose(text, r"(\w+) sets of (\w+) registers at ``0x([0-9a-fA-F]+) \+ 0x([0-9a-fA-F]+)\*set \+ "
                              r"(\d+)\*k``", "the loop coefficient layout", failures)
    select = read_prose(text, r"set named by (\[[\d:]+\]) of register (\d+) \(C/A slot\) or register (\d+) "
                              r"\(BOC\(1,1\) slot\)", "the loop set selection", failures)
    period = read_prose(text, r"Bits (\[[\d:]+\]) of register (\d+) give the log2 of the code period",
                        "the code period field", failures)
    if layout:
        sets, registers = number_word(layout.group(1)), number_word(layout.group(2))
        base, stride, step = int(layout.group(3), 16), int(layout.group(4), 16), int(layout.group(5))
        for number in range(sets):
            for index in range(registers):
                address = base + stride * number + step * index
                spec.expect_call("ITZ_LOOP_COEF", (number, index), address, "interface.rst Loop coefficient sets")
                spec.place(address, f"loop coefficient {index} of set {number}", "interface.rst Loop coefficient sets")
    if select:
        low, width = parse_bits(select.group(1))
        spec.add_field("ITZ_LOOP_COEF_SEL", low, width, 32, "interface.rst loop set selection")
        spec.expect("ITZ_LOOP_COEF_CA_SET_K", int(select.group(2)), "interface.rst loop set selection, C/A")
        spec.expect("ITZ_LOOP_COEF_BOC_SET_K", int(select.group(3)), "interface.rst loop set selection, BOC")
    if period:
        low, width = parse_bits(period.group(1))
        spec.add_field("ITZ_LOOP_COEF_PERIOD", low, width, 32, "interface.rst code period field")
        spec.expect("ITZ_LOOP_COEF_PERIOD_K", int(period.group(2)), "interface.rst code period field")


def block_sizes(spec):
    """Channel, lane and slot counts."""
    constants = spec.constants
    for key, name in (("channels", "ITZ_NUM_CH"), ("lanes", "ITZ_NUM_LANES"), ("slots", "ITZ_NUM_SLOTS")):
        if key in constants:
            spec.expect(name, constants[key][0], constants[key][1])
        else:
            spec.failures.fail(f"interface.rst: no {key} count found for {name}")


def bit_references(spec, text):
    """Bit references in the prose, such as ``CH_STATUS[4]``, against the register fields."""
    text = re.sub(r"\s+", " ", text)
    references = re.findall(r"``([A-Z_]+)\[(\d+)\]``", text) + re.findall(r"``([A-Z_]+)`` bit (\d+)", text)
    for register, bit in references:
        sources = {"ITZ_IRQ_" + name for _, names in IRQ_NAMES for name in names}
        masks = [value for name, (value, _) in list(spec.required.items()) + list(spec.optional.items())
                 if (name in sources if register in ("IRQ_RAW", "IRQ_STATUS", "IRQ_ENABLE")
                     else name.startswith(f"ITZ_{register}_") and not name.endswith("_SHIFT"))]
        if not any(value >> int(bit) & 1 for value in masks):
            spec.failures.fail(f"interface.rst: {register}[{bit}] is named in the text but is no field bit")
    print(f"== header: {len(references)} bit references in the text")


def header_macros(path, failures):
    """Macros of the header: name, parameters and body."""
    macros = {}
    for number, line in enumerate(open(path), 1):
        match = re.match(r"\s*#\s*define\s+(\w+)(\(([^)]*)\))?\s*(.*?)\s*$", line)
        if not match:
            continue
        if match.group(1) in macros:
            failures.fail(f"itz_gnss_regs.h:{number}: {match.group(1)} defined twice")
        if line.rstrip().endswith("\\"):
            failures.fail(f"itz_gnss_regs.h:{number}: {match.group(1)} continues on the next line")
        parameters = [p.strip() for p in match.group(3).split(",")] if match.group(2) else None
        macros[match.group(1)] = (parameters, match.group(4).split("/*")[0].strip(), number)
    return macros


def enclosed(body):
    """True when one pair of parentheses encloses the whole text."""
    if not body.startswith("("):
        return False
    depth = 0
    for index, char in enumerate(body):
        depth += (char == "(") - (char == ")")
        if depth == 0:
            return index == len(body) - 1
    return False


def check_form(path, macros, failures):
    """Include guard, parenthesized bodies and unsigned literals."""
    lines = [line.strip() for line in open(path)]
    directives = [line for line in lines if line.startswith("#")]
    guard = re.fullmatch(r"#ifndef (\w+)", directives[0]) if directives else None
    if not guard or len(directives) < 3 or directives[1] != f"#define {guard.group(1)}" or \
            directives[-1] != "#endif":
        failures.fail("itz_gnss_regs.h: no include guard around the whole file")
    else:
        body = [line for line in lines[:lines.index(directives[0])] if line and not line.startswith("/*")]
        body += [line for line in lines[len(lines) - lines[::-1].index("#endif"):] if line]
        if body:
            failures.fail(f"itz_gnss_regs.h: text outside the include guard: {body}")
    guard = guard.group(1) if guard else None
    for name, (parameters, body, number) in macros.items():
        if name == guard:
            continue
        if not re.fullmatch(r"(0x[0-9A-Fa-f]+|\d+)[uUlL]*|[A-Za-z_]\w*", body) and not enclosed(body):
            failures.fail(f"itz_gnss_regs.h:{number}: {name} expands to {body!r}, not in parentheses")
        for parameter in parameters or []:
            bare = re.findall(rf"(?<![\w(]){parameter}\b|\b{parameter}(?![\w)])", body)
            if bare:
                failures.fail(f"itz_gnss_regs.h:{number}: parameter {parameter} of {name} is not in parentheses")
        for literal in re.findall(r"\b(0x[0-9A-Fa-f]+|\d+)([uUlL]*)\b", body):
            digits, suffix = literal
            if int(digits, 0) >= 1 << 31 and "u" not in suffix.lower():
                failures.fail(f"itz_gnss_regs.h:{number}: {name} uses the signed literal {digits}")
    return guard


def run(command, failures, what):
    """Run one compiler or program, failing with its output when it does not succeed."""
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        failures.fail(f"{what}: {' '.join(command)} returned {result.returncode}")
        for line in (result.stdout + result.stderr).splitlines()[:40]:
            print("  " + line)
        return None
    return result.stdout


def dump_program(header, macros, spec, guard):
    """C source that prints the value, signedness and size of every macro."""
    lines = [f'#include "{header}"', f'#include "{header}"', "#include <stdio.h>"]
    if guard:
        lines += [f"#ifndef {guard}", "#error include guard not defined", "#endif"]
    lines += ["#define SHOW(text, value) printf(\"%s %llu %d %d\\n\", text, (unsigned long long)(value), "
              "(value) * 0 - 1 > (value) * 0, (int)sizeof(value))",
              "int main(void)", "{", "  static uint32_t words[4];",
              "  ITZ_REG(words, 8) = 0x5A5Au;",
              "  printf(\"ITZ_REG %d\\n\", words[2] == 0x5A5Au && ITZ_REG(words, 8) == 0x5A5Au);"]
    for name, (parameters, _, _) in sorted(macros.items()):
        if name in HELPERS or name == guard:
            continue
        if parameters is None:
            lines.append(f'  SHOW("{name}", {name});')
            continue
        for arguments in sorted(spec.calls.get(name, {})):
            if len(arguments) == len(parameters):
                call = f"{name}({','.join(str(a) for a in arguments)})"
                lines.append(f'  SHOW("{call}", {call});')
    lines += ["  return 0;", "}"]
    return "\n".join(lines) + "\n"


def compare(spec, macros, values, failures):
    """Header values against the expected values."""
    for name, (value, origin) in sorted(spec.required.items()):
        if name not in macros:
            failures.fail(f"{name} missing from the header ({origin} gives {value:#x})")
    for name, calls in sorted(spec.calls.items()):
        if name not in macros:
            failures.fail(f"{name}() missing from the header ({next(iter(calls.values()))[1]})")
        elif macros[name][0] is None or len(macros[name][0]) != len(next(iter(calls))):
            failures.fail(f"{name} has parameters {macros[name][0]}, the specification indexes it by "
                          f"{len(next(iter(calls)))}")
        else:
            for arguments, (value, origin) in sorted(calls.items()):
                call = f"{name}({','.join(str(a) for a in arguments)})"
                if call in values and values[call][0] != value:
                    failures.fail(f"{call} is {values[call][0]:#x}, {origin} gives {value:#x}")
    for name in sorted(macros):
        if name in HELPERS or name in spec.calls or name not in values and macros[name][0] is None:
            continue
        if macros[name][0] is not None:
            failures.fail(f"{name}() is in the header, not in the specification")
            continue
        value, unsigned, size = values.get(name, (None, 0, 0))
        if value is None:
            continue
        expected = spec.required.get(name) or spec.optional.get(name)
        if value >= 1 << 31 and not unsigned:
            failures.fail(f"{name} = {value:#x} is not unsigned")
        if value >= 1 << 32 and size < 8:
            failures.fail(f"{name} = {value:#x} has a type of {size} bytes")
        if value >= 1 << 32 and re.search(r"\b(0x[0-9A-Fa-f]+|\d+)[uU]?[lL](?![lL])", macros[name][1]):
            failures.fail(f"{name} = {value:#x} uses a long literal, which has 32 bits on ILP32 targets")
        if expected is None:
            failures.fail(f"{name} = {value:#x} is in the header, not in the specification", name)
        elif expected[0] != value:
            failures.fail(f"{name} is {value:#x}, {expected[1]} gives {expected[0]:#x}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--spec", default=SPEC)
    parser.add_argument("--header", default=HEADER)
    parser.add_argument("--build", default=os.path.join(os.environ.get("BUILD", os.path.join(ROOT, "build")),
                                                        "header"))
    args = parser.parse_args()
    failures = Failures()

    # Read the specification
    print(f"== header: reading {os.path.relpath(args.spec, ROOT)}")
    text = open(args.spec).read()
    tables = read_tables(text.splitlines(), failures)
    spec = Spec(failures)
    kinds = {}
    for table in tables:
        header = table["header"]
        if header[:3] == ("Offset", "Name", "Access") and header[3] in ("Fields", "Fields (mask bit)"):
            kind = "register"
        elif header == ("Bit", "Source"):
            kind = "interrupt"
        elif header == ("Word", "Bits", "Field"):
            kind = "record"
        elif header in OTHER_TABLES:
            kind = "other"
        else:
            failures.fail(f"interface.rst:{table['line']}: table with unknown columns {header}")
            continue
        kinds[kind] = kinds.get(kind, 0) + 1
    print("== header: tables " + ", ".join(f"{count} {kind}" for kind, count in sorted(kinds.items())))
    register_tables(spec, tables, text)
    commit_mask_bits(spec)
    interrupt_sources(spec, tables)
    record_tables(spec, tables, text)
    loop_coefficients(spec, text)
    block_sizes(spec)
    bit_references(spec, text)
    calls = sum(len(calls) for calls in spec.calls.values())
    print(f"== header: {len(spec.required)} required and {len(spec.optional)} optional values, "
          f"{calls} indexed offsets from the specification")

    # Read the header
    print(f"== header: reading {os.path.relpath(args.header, ROOT)}")
    macros = header_macros(args.header, failures)
    guard = check_form(args.header, macros, failures)

    # Compile and run the value dump in C and C++
    values = None
    os.makedirs(args.build, exist_ok=True)
    source = os.path.join(args.build, "header_values.c")
    with open(source, "w") as handle:
        handle.write(dump_program(os.path.abspath(args.header), macros, spec, guard))
    outputs = []
    for compiler, flags, suffix in (("cc", ["-std=c99", "-Wall", "-Werror", "-pedantic-errors"], "c"),
                                    ("c++", ["-std=c++11", "-Wall", "-Werror", "-pedantic-errors", "-x", "c++"],
                                     "cpp")):
        if not shutil.which(compiler):
            failures.fail(f"{compiler} is not installed")
            continue
        program = os.path.join(args.build, f"header_values_{suffix}")
        print(f"== header: {compiler} {' '.join(flags)}")
        if run([compiler] + flags + [source, "-o", program], failures, f"{compiler} build") is None:
            continue
        output = run([program], failures, f"{compiler} program")
        if output is not None:
            outputs.append((compiler, output))
    if len(outputs) == 2 and outputs[0][1] != outputs[1][1]:
        failures.fail("the C and C++ builds print different values")
    if outputs:
        values = {}
        for line in outputs[0][1].splitlines():
            fields = line.split()
            if fields[0] == "ITZ_REG":
                if fields[1] != "1":
                    failures.fail("ITZ_REG does not address the word at base + offset")
                continue
            values[fields[0]] = (int(fields[1]), fields[2] == "1", int(fields[3]))
        print(f"== header: {len(values)} values printed")
        compare(spec, macros, values, failures)
    else:
        failures.fail("no header values, nothing compared")

    if failures.count:
        print(f"FAIL header: {failures.count} failures, {failures.known} known")
        return 1
    print(f"PASS header ({failures.known} known)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
