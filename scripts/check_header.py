#!/usr/bin/env python3
# Register header against the interface specification

import argparse
import itertools
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

# Header names of the fields of each register and record word, as "description start=NAME" pairs.
# NAME is appended to ITZ_<key>_, a name starting with ITZ_ is used as it is, an empty name
# stands for ITZ_<key> and "-" marks the interrupt bits, which have a table of their own.
FIELDS = {
    "BUILD": "HIGH_DYNAMIC=HIGH_DYNAMIC; channels=CH; lanes=LANES",
    "CTRL": "front end enable=FE_EN; fine acquisition enable=FINE_EN; measurement epochs enable=MEAS_EN",
    "VERSION": "minor version=MINOR; major version=MAJOR", "IRQ_RAW": "sticky event bits=-",
    "FE_CFG": "input bits=BITS; requantization shift=SHIFT", "SAMPLE_HI": "captured sample count=",
    "RS_CFG": "resampler requantization shift=SHIFT", "SNAP_CTRL": "length=LEN; go=GO",
    "SNAP_STATUS": "capture busy=BUSY; snapshot valid=VALID",
    "SRCH_CFG": "code slot=SLOT; log2 N=LOG2N; noncoherent blocks=BLOCKS; sideband mode=SIDEBAND; "
                "mask count=MASKS; dedup window=DEDUP",
    "SRCH_DOP_COUNT": "number of hypotheses=", "SRCH_THRESHOLD": "threshold=", "SRCH_SB_ROT": "sideband offset=",
    "SRCH_MASK": "first bin=FIRST; last bin=LAST", "SRCH_CTRL": "go=GO; abort=ABORT",
    "SRCH_STATUS": "busy=BUSY; done=DONE; aborted=ABORTED; refused=REFUSED; candidates=CANDS; search id=ID",
    "FA_CFG": "T in ms=T; N_B (=NB; N_B0=NB0; log2 N_f=NF_LOG2",
    "FA_RATE_THR": "rate threshold=", "FA_RES_THR": "residual threshold=",
    "MEAS_STATUS": "epoch open=OPEN; tick dropped=TICK_DROP; time mark lost=MARK_LOST",
    "OVERRUN_COUNT": "channel overruns=ITZ_ERROR_COUNT", "FE_ERROR_COUNT": "front-end strobe errors=ITZ_ERROR_COUNT",
    "SYNC_CFG": "bit-sync lead=LEAD; count sign changes=LOCKED_ONLY; soft symbol shift=SHIFT; "
                "secondary-code sync enable=SEC_EN; secondary-code mismatch=LIMIT; secondary-code loss=LOSS",
    "RING_SIZE": "log2 of the number=LOG2", "RING_WR": "write index=ITZ_RING_INDEX",
    "RING_RD": "read index=ITZ_RING_INDEX", "RING_CTRL": "enable=ENABLE; restart=RESTART",
    "RING_STATUS": "halted=HALTED; full=FULL; records dropped=DROP",
    "CODE_SLOT": "slot=", "CODE_LEN": "code length=CHIPS; sine-BOC=BOC", "CODE_GEN": "G2 initial state=G2; go=GO",
    "CODE_SEC_LEN": "secondary code length=", "CODE_STATUS": "generator busy=GEN_BUSY",
    "AGC_CFG": "W, log2=WINDOW", "AGC_STATUS": "windows completed=COUNT",
    "AGC_I_HIST": "I samples=ITZ_AGC_HIST", "AGC_Q_HIST": "Q samples=ITZ_AGC_HIST",
    "CH_CTRL": "command=CMD",
    "CH_MODE": "mode=MODE; slot=SLOT; integration length=INT_LEN; loop coefficient set=LOOP_SET",
    "CH_SPACING": "early-late=EL; very-early-very-late=VEVL",
    "CH_CODE_CHIP": "code chip=CHIP; secondary code index=SEC",
    "CH_STATUS": "owner=OWNER; commit pending=PENDING; last commit cancelled=CANCELLED; overrun=OVERRUN; "
                 "active=ACTIVE; mode=MODE; PLL lock=PLL_LOCK; code lock=CODE_LOCK; cycle slip=SLIP; "
                 "bit synchronization=BIT_SYNC; secondary-code synchronization=SEC_SYNC; "
                 "symbol synchronization lost=SYNC_LOST; C/N0=CN0; navigation symbols dropped=NAV_DROP",
    "EPOCH_W0": "a tick=TICK_DROPPED; epoch number=NUMBER", "EPOCH_W1": "S_e=SAMPLE",
    "EPOCH_W2": "channels whose latch=LATCHED", "EPOCH_W3": "channels active=ACTIVE",
    "MEAS_W0": "channel=CH; valid=VALID; PLL lock=PLL_LOCK; code lock=CODE_LOCK; cycle slip=SLIP; mode=MODE; "
               "C/N0=CN0; epoch number=EPOCH",
    "MEAS_W1": "code phase fraction=CODE_FRAC; code chip=CODE_CHIP; secondary code=SEC",
    "MEAS_W2": "carrier phase fraction=CARR_FRAC; carrier cycle count=CARR_CYCLES",
    "MEAS_W3": "carrier frequency=CARR_FREQ",
    "MARK_W0": "a time mark=LOST; time mark number=NUMBER", "MARK_W1": "index of the last sample=SAMPLE",
    "MARK_W2": "core cycles=CYCLES",
    "NAV_W0": "channel=CH; symbol count=COUNT; bit edge=FINE_EDGE; symbol number=SYMBOL",
    "NAV_W1": "sample index=SAMPLE", "NAV_W2": "soft symbols 0 to 3=SYMBOLS", "NAV_W3": "soft symbols 4 to 7=SYMBOLS",
    "HO_W0": "status=STATUS; bit edge=B0; channel=CH; code slot=SLOT; search id=SEARCH; hypothesis index=HYP; "
             "candidate sequence=SEQ",
    "HO_W1": "reference sample=REF_SAMPLE; rate statistic=RATE_STAT",
    "HO_W2": "code phase fraction=CODE_FRAC; code chip=CODE_CHIP; residual statistic=RES_STAT",
    "HO_W3": "Doppler at=DOPPLER; Doppler rate=RATE",
}

# Numbers written in a field description, such as "channels (48)", and their header names
NUMBERS = {"ITZ_BUILD_CH": "ITZ_NUM_CH", "ITZ_BUILD_LANES": "ITZ_NUM_LANES", "ITZ_CODE_SLOT": "ITZ_NUM_SLOTS",
           "ITZ_VERSION_MINOR": "ITZ_VERSION_MINOR_VALUE", "ITZ_VERSION_MAJOR": "ITZ_VERSION_MAJOR_VALUE"}

# Enumerated fields: prefix of the value names and the names that are not the meaning in capitals
ENUMS = {
    "ITZ_FE_CFG_BITS": ("ITZ_FE_CFG_BITS", {"behaves as 4": None}),
    "ITZ_SRCH_CFG_SIDEBAND": ("ITZ_SRCH_CFG_SIDEBAND", {}),
    "ITZ_CH_CTRL_CMD": ("ITZ_CH_CTRL", {}),
    "ITZ_CH_MODE_MODE": ("ITZ_CH_MODE", {}),
    "ITZ_HO_W0_STATUS": ("ITZ_HO", {"coarse only": "COARSE", "not handed over": "UNSUPPORTED"}),
}

# Commit field mask bits and the channel registers (register.field) whose rows carry them
MASK_BITS = {
    "MODE": ["CH_MODE.MODE"], "SLOT": ["CH_MODE.SLOT"], "INT_LEN": ["CH_MODE.INT_LEN"], "SPACING": ["CH_SPACING"],
    "CARR_FREQ": ["CH_CARR_FREQ"], "CARR_RATE": ["CH_CARR_RATE"], "CARR_JERK": ["CH_CARR_JERK"],
    "CODE_PHASE": ["CH_CODE_FRAC", "CH_CODE_CHIP.CHIP"], "CARR_PHASE": ["CH_CARR_PHASE"],
    "LOOP_SET": ["CH_MODE.LOOP_SET"], "SEC_INDEX": ["CH_CODE_CHIP.SEC"], "CODE_FREQ": ["CH_CODE_FREQ"],
}

# Interrupt sources by the start of their description
IRQS = [("Epoch records", ["EPOCH"]), ("Time mark", ["TIME_MARK"]), ("Epoch tick dropped", ["TICK_DROP"]),
        ("Snapshot capture done", ["SNAP_DONE"]), ("Snapshot capture refused", ["SNAP_REFUSE"]),
        ("Search done", ["SEARCH_DONE"]), ("Acquisition record", ["HANDOVER"]), ("Channel overrun", ["OVERRUN"]),
        ("Commit applied", ["COMMIT"]), ("Error response", ["DMA_MEAS", "DMA_NAV", "DMA_ACQ"]),
        ("Measurement record dropped", ["MEAS_DROP"]), ("Navigation symbol dropped", ["NAV_DROP"]),
        ("Front-end error", ["FE_ERROR"]), ("Fine-acquisition error", ["FINE_ERROR"]),
        ("AGC window", ["AGC_WINDOW"]), ("Symbol synchronization lost", ["SYNC_LOST"])]

# Records: header name of the type and prefix of the field names
RECORDS = {"Epoch": ("EPOCH", "EPOCH"), "Channel measurement": ("CHAN_MEAS", "MEAS"),
           "Time mark": ("TIME_MARK", "MARK"), "Navigation": ("NAV", "NAV"), "Handover": ("HANDOVER", "HO")}

REGISTER_SECTIONS = ["Global registers", "Record rings", "Code loading", "AGC statistics", "Channel ownership",
                     "Channel registers"]
ACCESS = {"RO", "RW", "W", "W1C", "RW/W"}
RINGS = {"measurement": "MEAS", "navigation": "NAV", "acquisition": "ACQ"}
WORDS = {"four": 4, "eight": 8}


class Check:
    def __init__(self):
        self.failures = 0
        self.values = {}
        self.optional = {}
        self.calls = {}
        self.marks = {}
        self.irq_field = None

    def fail(self, text):
        print(f"FAIL header: {text}")
        self.failures += 1

    def expect(self, name, value, origin, optional=False):
        for table in (self.values, self.optional):
            if name in table and table[name][0] != value:
                self.fail(f"{origin} gives {name} = {value:#x}, {table[name][1]} gives {table[name][0]:#x}")
                return
        if not optional:
            self.optional.pop(name, None)
            self.values[name] = (value, origin)
        elif name not in self.values:
            self.optional[name] = (value, origin)

    def expect_call(self, name, arguments, address, origin):
        self.calls.setdefault(name, {})[arguments] = (address, origin)

    def field(self, base, low, width, top, origin):
        """A single bit as its value, a wider field as _SHIFT and _MASK, left out at bit 0 and at the top"""
        if width == 1:
            self.expect(base, 1 << low, origin)
        elif width < top:
            self.expect(base + "_SHIFT", low, origin, optional=low == 0)
            self.expect(base + "_MASK", ((1 << width) - 1) << low, origin, optional=low + width == top)


def clean(text):
    return re.sub(r"\s+", " ", text.replace("``", "")).strip()


def read_tables(check, lines):
    """List-tables and simple tables with their section titles"""
    tables, section, number = [], "", 0
    while number < len(lines):
        line, below = lines[number], (lines[number + 1].strip() if number + 1 < len(lines) else "")
        if line.strip() and re.fullmatch(r"([=\-^~])\1+", below) and len(below) >= len(line.strip()):
            section = line.strip()
        start, rows = number + 1, []
        if line.startswith(".. list-table::"):
            number += 1
            while number < len(lines) and (not lines[number].strip() or lines[number].startswith("   ")):
                text = lines[number]
                if text.startswith("   * - "):
                    rows.append([text[7:]])
                elif text.startswith("     - ") and rows:
                    rows[-1].append(text[7:])
                elif re.match(r"       \S", text) and rows:
                    rows[-1][-1] += " " + text
                elif text.strip() and not (text.startswith("   :") and not rows):
                    check.fail(f"interface.rst:{number + 1}: cannot parse {text.strip()!r}")
                number += 1
        elif re.fullmatch(r"=+( +=+)+", line):
            spans = [match.span() for match in re.finditer(r"=+", line)]
            borders, number = 1, number + 1
            while number < len(lines) and borders < 3:
                text = lines[number]
                cells = [text[begin:end].strip() for begin, end in spans[:-1]] + [text[spans[-1][0]:].strip()]
                gaps = "".join(text[end:begin] for (_, end), (begin, _) in zip(spans, spans[1:])).strip()
                if text == line:
                    borders += 1
                elif borders == 2 and rows and not any(cells[:-1]) and cells[-1] and not gaps:
                    rows[-1][-1] += " " + cells[-1]
                elif all(cells) and not gaps:
                    rows.append(cells)
                else:
                    check.fail(f"interface.rst:{number + 1}: cannot parse {text.strip()!r}")
                number += 1
        else:
            number += 1
            continue
        if len(rows) < 2:
            check.fail(f"interface.rst:{start}: table without rows")
        else:
            rows = [[clean(cell) for cell in row] for row in rows]
            tables.append((section, rows[0], rows[1:]))
    return tables


def bits(text):
    """Low bit and width of [n] or [h:l]"""
    match = re.fullmatch(r"\[(\d+)(?::(\d+))?\]", text)
    low = int(match.group(2) or match.group(1)) if match else 0
    return (low, int(match.group(1)) - low + 1) if match and low <= int(match.group(1)) else None


def fields_of(cell):
    """Fields (low, width, description) of a cell's first sentence, [] for a whole register, None if unparsed"""
    if not cell.startswith("["):
        return []
    depth, end = 0, len(cell)
    for index, char in enumerate(cell):
        depth += (char == "(") - (char == ")")
        if depth == 0 and cell.startswith(". ", index):
            end = index
            break
    fields = []
    for item in re.split(r", (?=\[\d)", cell[:end].rstrip(".")):
        match = re.fullmatch(r"(\[[\d:]+\]) (.+)", item)
        if not match or not bits(match.group(1)):
            return None
        fields.append(bits(match.group(1)) + (match.group(2),))
    return fields


def named_fields(check, key, fields, top, origin):
    """Field macros, numbers, enumerations and commit mask bits of one register or record word"""
    if fields and key not in FIELDS:
        check.fail(f"{origin}: no header names for the fields of {key}")
        return
    names = [pair.split("=") for pair in FIELDS.get(key, "").split("; ") if pair]
    used, taken = set(), 0
    for low, width, description in fields:
        entries = [(start, name) for start, name in names if description.startswith(start)]
        if len(entries) != 1:
            check.fail(f"{origin} {description!r}: {len(entries)} header names in the name table")
            continue
        if low + width > top or taken >> low & ((1 << width) - 1):
            check.fail(f"{origin} {description!r}: overlaps another field or leaves the word")
            continue
        taken |= ((1 << width) - 1) << low
        used.add(entries[0][0])
        name = entries[0][1]
        if name == "-":
            check.irq_field = (low, width)
            continue
        base = name if name.startswith("ITZ_") else f"ITZ_{key}_{name}" if name else f"ITZ_{key}"
        check.field(base, low, width, top, f"{origin} {description}")
        number = re.search(r"\((\d+)", description)
        if base in NUMBERS and (not number or int(number.group(1)) > 1 << width):
            check.fail(f"{origin}: no number that fits in {description!r}")
        elif base in NUMBERS:
            check.expect(NUMBERS[base], int(number.group(1)), f"{origin} {description}")
        if base in ENUMS:
            enum_values(check, description, base, width, origin)
        if key.startswith("CH_"):
            for bit in re.findall(r"\((\d+)\)", description):
                check.marks.setdefault(f"{key}.{name}", []).append(int(bit))
    for start, name in names:
        if start not in used:
            check.fail(f"{origin}: no field {start!r} for {name or key!r}")


def enum_values(check, description, base, width, origin):
    prefix, names = ENUMS[base]
    group = re.search(r"\((\d+:? [^()]*)\)", description)
    for part in re.split(r"[,;] ", (group.group(1) if group else description.split(":", 1)[-1]).strip()):
        match = re.fullmatch(r"(\d+):? (.+)", part)
        if not match or int(match.group(1)) >= 1 << width:
            check.fail(f"{origin}: cannot parse the value {part!r}")
            continue
        name = names.get(match.group(2), match.group(2).upper())
        if name:
            check.expect(f"{prefix}_{name}", int(match.group(1)), f"{origin} {match.group(2)}")


def prose(check, text, pattern, what):
    match = re.search(pattern, text)
    if not match:
        check.fail(f"interface.rst: cannot find {what}")
    return match


def registers(check, tables, text):
    """Offsets, access and fields of the register tables, with the layout given in the text"""
    ring = prose(check, text, r"Three rings at 0x([0-9A-F]+) \+ 0x([0-9A-F]+)\*r \(r = ([^)]*)\)", "the ring layout")
    channel = prose(check, text, r"Channel c \(0 to (\d+)\) has \w+ registers at 0x([0-9A-F]+) \+ 0x([0-9A-F]+)\*c",
                    "the channel layout")
    shadows = prose(check, text, r"Registers \+0x([0-9A-F]+) to \+0x([0-9A-F]+) are shadows", "the shadow range")
    owner = prose(check, text, r"free \((\d)\), fine \((\d), claimed by fine acquisition\) or host \((\d)\)",
                  "the owner states")
    rings = re.findall(r"(\d+) (\w+)", ring.group(3)) if ring else []
    for number, name in rings:
        check.expect("ITZ_RING_" + RINGS.get(name, name), int(number), "interface.rst ring numbers")
    if channel:
        check.expect("ITZ_NUM_CH", int(channel.group(1)) + 1, "interface.rst channel layout")
    for index, name in enumerate(["FREE", "FINE", "HOST"] if owner else []):
        check.expect("ITZ_OWN_" + name, int(owner.group(index + 1)), "interface.rst owner states")
    sections = [table[0] for table in tables if table[1][:3] == ["Offset", "Name", "Access"]]
    for section in REGISTER_SECTIONS:
        if section not in sections:
            check.fail(f"interface.rst: no register table under {section!r}")
    for section, header, rows in tables:
        if header[:3] != ["Offset", "Name", "Access"]:
            continue
        form = r"\+0x[0-9A-F]+" if section in ("Record rings", "Channel registers") else r"0x[0-9A-F]+"
        for row in rows:
            origin = f"interface.rst {section}, {' '.join(row[:2])}"
            if len(row) != 4:
                check.fail(f"{origin}: {len(row)} cells")
                continue
            offsets = [int(value, 16) for value in re.findall(r"0x([0-9A-F]+)", row[0])]
            single = re.fullmatch(rf"({form}) ([A-Z][A-Z0-9_]*)", " ".join(row[:2]))
            pair = re.fullmatch(rf"({form}), ({form}) ([A-Z][A-Z0-9_]*)_LO/HI", " ".join(row[:2]))
            family = re.fullmatch(r"(0x[0-9A-F]+) to (0x[0-9A-F]+) ([A-Z_]+)0 to \3(\d+)", " ".join(row[:2]))
            if family and offsets[1] - offsets[0] != 4 * int(family.group(4)):
                family = None
            if not (single or pair or family) or row[2] not in ACCESS:
                check.fail(f"{origin}: cannot parse the row {row[:3]}")
                continue
            if family:
                key, names = family.group(3), []
                for index in range(int(family.group(4)) + 1):
                    check.expect_call("ITZ_" + key, (index,), offsets[0] + 4 * index, f"{origin}, index {index}")
            else:
                key = (single or pair).groups()[-1]
                names = [(key, offsets[0])] if single else [(key + "_LO", offsets[0]), (key + "_HI", offsets[1])]
            for name, offset in names:
                if section == "Record rings" and ring:
                    for number, _ in rings:
                        address = int(ring.group(1), 16) + int(ring.group(2), 16) * int(number) + offset
                        check.expect_call("ITZ_" + name, (int(number),), address, f"{origin} of ring {number}")
                elif section == "Channel registers" and channel:
                    check.expect("ITZ_" + name, offset, origin)
                    if shadows and int(shadows.group(1), 16) <= offset <= int(shadows.group(2), 16) and row[2] != "RW":
                        check.fail(f"{origin}: {row[2]} inside the shadow range")
                    for number in range(int(channel.group(1)) + 1):
                        address = int(channel.group(2), 16) + int(channel.group(3), 16) * number + offset
                        check.expect_call("ITZ_CH", (number, offset), address, f"{origin} of channel {number}")
                else:
                    check.expect("ITZ_" + name, offset, origin)
            value = re.fullmatch(r"(0x[0-9A-F]+)\.", row[3])
            fields = fields_of(row[3])
            if value:
                check.expect(f"ITZ_{key}_VALUE", int(value.group(1), 16), origin)
            elif fields is None:
                check.fail(f"{origin}: cannot parse the fields {row[3]!r}")
            else:
                named_fields(check, key, fields, 32, origin)
                if not fields and section == "Channel registers":
                    for bit in re.findall(r"\((\d+)\)", row[3]):
                        check.marks.setdefault(key, []).append(int(bit))
    commit_mask(check)


def commit_mask(check):
    """Commit field mask bits against the channel registers and fields that carry them"""
    claimed, owners = set(), {}
    for name, places in MASK_BITS.items():
        for place in places:
            keys = [key for key in check.marks if key == place or key.startswith(place + ".")]
            if len(keys) != 1 or len(check.marks[keys[0]]) != 1:
                check.fail(f"interface.rst: {len(keys)} mask bits for {name} at {place}")
                continue
            claimed.add(keys[0])
            owners.setdefault(check.marks[keys[0]][0], set()).add(name)
            check.expect("ITZ_FLD_" + name, 1 << check.marks[keys[0]][0], f"interface.rst {place} mask bit")
    for key in check.marks:
        if key not in claimed:
            check.fail(f"interface.rst: the mask bit of {key} has no header name")
    for bit, names in owners.items():
        if len(names) > 1:
            check.fail(f"interface.rst: mask bit {bit} is given to {sorted(names)}")


def interrupts(check, tables):
    sources = [rows for _, header, rows in tables if header == ["Bit", "Source"]]
    if len(sources) != 1:
        check.fail(f"interface.rst: {len(sources)} interrupt source tables")
        return
    numbers = []
    for row in sources[0]:
        entries = [names for start, names in IRQS if row[-1].startswith(start)]
        if len(row) != 2 or len(entries) != 1 or [str(bit) for bit in range(len(numbers), len(numbers) +
                                                                          len(entries[0]))] != row[0].split(", "):
            check.fail(f"interface.rst: interrupt source {row} has no header name or is out of order")
            continue
        for name in entries[0]:
            check.expect("ITZ_IRQ_" + name, 1 << len(numbers), f"interface.rst interrupt source {len(numbers)}")
            numbers.append(name)
    if check.irq_field != (0, len(numbers)):
        check.fail(f"interface.rst: {len(numbers)} interrupt sources, IRQ_RAW field {check.irq_field}")


def records(check, tables, text):
    size = prose(check, text, r"Every record is (\d+) bytes", "the record size")
    kind = prose(check, text, r"Bits (\[[\d:]+\]) of word 0 hold the record type", "the record type field")
    if size:
        check.expect("ITZ_REC_BYTES", int(size.group(1)), "interface.rst record size")
    if kind and bits(kind.group(1)):
        check.field("ITZ_REC_TYPE", *bits(kind.group(1)), 64, "interface.rst record type")
    seen = set()
    for section, header, rows in tables:
        match = re.fullmatch(r"(.+) record \(type (0x[0-9A-F]+)\)", section)
        if header != ["Word", "Bits", "Field"]:
            continue
        if not match or match.group(1) not in RECORDS or match.group(1) in seen:
            check.fail(f"interface.rst: record table under {section!r} has no header name")
            continue
        seen.add(match.group(1))
        type_name, prefix = RECORDS[match.group(1)]
        check.expect("ITZ_REC_" + type_name, int(match.group(2), 16), f"interface.rst {section}")
        for row in rows:
            if len(row) != 3 or row[0] not in ("0", "1", "2", "3") or not bits(row[1]):
                check.fail(f"interface.rst {section}: cannot parse the row {row}")
        for word in "0123":
            fields = [bits(row[1]) + (row[2],) for row in rows if len(row) == 3 and row[0] == word and bits(row[1])]
            named_fields(check, f"{prefix}_W{word}", fields, 64, f"interface.rst {section} word {word}")
    for name in RECORDS:
        if name not in seen:
            check.fail(f"interface.rst: no table of the {name} record")


def loop_coefficients(check, text):
    layout = prose(check, text, r"(\w+) sets of (\w+) registers at 0x([0-9A-F]+) \+ 0x([0-9A-F]+)\*set \+ (\d+)\*k",
                   "the loop coefficient layout")
    select = prose(check, text, r"set named by (\[[\d:]+\]) of register (\d+) \(C/A slot\) or register (\d+) "
                                r"\(BOC\(1,1\) slot\)", "the loop set selection")
    period = prose(check, text, r"Bits (\[[\d:]+\]) of register (\d+) give the log2 of the code period",
                   "the code period field")
    origin = "interface.rst Loop coefficient sets"
    if layout and layout.group(1).lower() in WORDS and layout.group(2).lower() in WORDS:
        base, stride, step = int(layout.group(3), 16), int(layout.group(4), 16), int(layout.group(5))
        for number in range(WORDS[layout.group(1).lower()]):
            for index in range(WORDS[layout.group(2).lower()]):
                check.expect_call("ITZ_LOOP_COEF", (number, index), base + stride * number + step * index,
                                  f"{origin}, set {number} register {index}")
    elif layout:
        check.fail(f"{origin}: cannot parse {layout.group(0)!r}")
    if select and bits(select.group(1)):
        check.field("ITZ_LOOP_COEF_SEL", *bits(select.group(1)), 32, origin)
        check.expect("ITZ_LOOP_COEF_CA_SET_K", int(select.group(2)), origin)
        check.expect("ITZ_LOOP_COEF_BOC_SET_K", int(select.group(3)), origin)
    if period and bits(period.group(1)):
        check.field("ITZ_LOOP_COEF_PERIOD", *bits(period.group(1)), 32, origin)
        check.expect("ITZ_LOOP_COEF_PERIOD_K", int(period.group(2)), origin)


def read_header(check, path):
    """Macros of the header by name: parameters, body and line number"""
    macros, guard = {}, None
    lines = open(path).read().splitlines()
    for number, line in enumerate(lines, 1):
        match = re.fullmatch(r"#define (\w+)(?:\(([\w, ]*)\))? *(.*?)(?: */\*.*\*/)?", line.strip())
        if guard is None and re.fullmatch(r"#ifndef \w+", line.strip()):
            guard = line.split()[1]
        elif match and match.group(1) == guard and not match.group(3):
            continue
        elif match and match.group(1) in macros:
            check.fail(f"itz_gnss_regs.h:{number}: {match.group(1)} defined twice")
        elif match:
            parameters = [p.strip() for p in match.group(2).split(",")] if match.group(2) is not None else None
            macros[match.group(1)] = (parameters, match.group(3), number)
        elif not re.fullmatch(r"|/\*.*\*/|#include <stdint\.h>|#endif", line.strip()):
            check.fail(f"itz_gnss_regs.h:{number}: cannot parse {line.strip()!r}")
    if guard is None or lines[-1] != "#endif":
        check.fail("itz_gnss_regs.h: no include guard around the file")
    return macros


def evaluate(body, parameters=(), arguments=()):
    """Value of a body of unsigned literals, + * << and |, None for anything else.
    Shift counts may be plain, a value past 32 bits needs ull literals, and an expression and
    each parameter in it must be in parentheses."""
    depths = list(itertools.accumulate((char == "(") - (char == ")") for char in body))
    if re.search(r"[+*<|]", body) and (body[:1] != "(" or 0 in depths[:-1]):
        return None
    if any(re.search(rf"(?<!\(){parameter}\b|\b{parameter}(?!\))", body) for parameter in parameters):
        return None
    if re.search(r"(?<!<< )\b(0x[0-9A-Fa-f]+|\d+)(?![uU\w])", body):
        return None
    expression = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)[uU][lL]{0,2}\b", r"\1", body)
    for parameter, argument in zip(parameters, arguments):
        expression = re.sub(rf"\b{parameter}\b", str(argument), expression)
    if not re.fullmatch(r"[0-9A-Fa-fx ()+*<|]+", expression):
        return None
    try:
        value = eval(expression, {"__builtins__": {}})
    except (SyntaxError, NameError):
        return None
    return value if value < 1 << 32 or re.search(r"[uU][lL][lL]\b", body) else None


def shown(value):
    return "not a plain unsigned value in parentheses" if value is None else hex(value)


def compare(check, macros):
    """Every value of the specification in the header, and every header macro in the specification"""
    for name, (value, origin) in sorted(check.values.items()):
        if name not in macros:
            check.fail(f"{name} missing from the header ({origin} gives {value:#x})")
    for name, calls in sorted(check.calls.items()):
        if name not in macros or len(macros[name][0] or []) != len(next(iter(calls))):
            check.fail(f"{name}() missing from the header or not indexed as the specification indexes it")
        else:
            for arguments, (value, origin) in sorted(calls.items()):
                found = evaluate(macros[name][1], macros[name][0], arguments)
                if found != value:
                    check.fail(f"{name}({', '.join(map(str, arguments))}) is {shown(found)}, {origin} gives {value:#x}")
    for name, (parameters, body, number) in sorted(macros.items()):
        expected = check.values.get(name) or check.optional.get(name)
        if name == "ITZ_REG" or name in check.calls:
            continue
        if expected is None or parameters is not None:
            check.fail(f"itz_gnss_regs.h:{number}: {name} has no counterpart in the specification")
        elif evaluate(body) != expected[0]:
            check.fail(f"itz_gnss_regs.h:{number}: {name} is {shown(evaluate(body))}, {expected[1]} gives "
                       f"{expected[0]:#x}")


def main():
    parser = argparse.ArgumentParser(description="Compare the C register header with the interface specification.")
    parser.add_argument("--spec", default=os.path.join(ROOT, "doc", "interface.rst"))
    parser.add_argument("--header", default=os.path.join(ROOT, "sw", "itz_gnss_regs.h"))
    args = parser.parse_args()
    check = Check()

    # Read the specification
    print(f"== header: reading {args.spec}")
    lines = open(args.spec).read().splitlines()
    text = clean("\n".join(lines))
    tables = read_tables(check, lines)
    registers(check, tables, text)
    interrupts(check, tables)
    records(check, tables, text)
    loop_coefficients(check, text)
    print(f"== header: {len(tables)} tables, {len(check.values)} required and {len(check.optional)} optional "
          f"values, {sum(len(calls) for calls in check.calls.values())} indexed offsets")

    # Compare the header
    print(f"== header: reading {args.header}")
    macros = read_header(check, args.header)
    compare(check, macros)
    print(f"== header: {len(macros)} macros compared")
    if check.failures:
        print(f"FAIL header: {check.failures} failures")
        return 1
    print("PASS header")
    return 0


if __name__ == "__main__":
    sys.exit(main())
