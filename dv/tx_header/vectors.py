#!/usr/bin/env python3
# =============================================================================
# vectors.py : transmit register map expectations from the specification
# =============================================================================

import argparse
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
SPECIFICATION = ROOT / "doc" / "tx_interface.rst"
RECEIVER = ROOT / "doc" / "interface.rst"
HEADER = ROOT / "include" / "gdc_tx_regs.h"
PREFIX = "GDC_TX"

# Field tables of the transmitter by section and order, and their name prefix
FIELD_TABLES = {
    ("2.1", 0): "RECORD",
    ("3.1", 0): "REQUEST",
    ("7.2", 0): "IRQ",
    ("8.1", 0): "CHAN",
    ("8.2", 0): "STATUS",
}

# Receiver tables that the transmitter cites for its commit and event queue
RECEIVER_TABLES = {
    ("6.1", 0): "COMMIT",
    ("6.1", 1): "COMMIT_STATUS",
    ("6.5", 0): "EVENT_STATUS",
}

# Records are wider than a C integer and are given as 64-bit words
WORD_BITS = 64


# =============================================================================
# Document reading
# =============================================================================

def sections(lines):
    """Section number of every line, from the numbered headings."""
    number = ""
    numbers = []
    for index, line in enumerate(lines):
        underline = lines[index + 1] if index + 1 < len(lines) else ""
        match = re.match(r"(\d+(?:\.\d+)*) \S", line)
        if match and re.fullmatch(r"[=-]+", underline) and len(underline) == len(line):
            number = match[1]
        numbers.append(number)
    return numbers


def tables(lines):
    """Every simple table as its section, header cells and rows of cells."""
    numbers = sections(lines)
    border = re.compile(r"=+(  +=+)*")
    index = 0
    while index < len(lines):
        if not border.fullmatch(lines[index]) or index + 2 >= len(lines) \
                or not border.fullmatch(lines[index + 2]):
            index += 1
            continue
        starts = [match.start() for match in re.finditer(r"=+", lines[index])]

        def cells(line):
            return [line[start:end].strip() for start, end in zip(starts, starts[1:] + [None])]

        header = cells(lines[index + 1])
        rows = []
        index += 3
        while not border.fullmatch(lines[index]):
            row = cells(lines[index])
            if rows and not row[0]:
                rows[-1] = [f"{old} {new}".strip() for old, new in zip(rows[-1], row)]
            else:
                rows.append(row)
            index += 1
        yield numbers[index], header, rows
        index += 1


def bit_range(text):
    high, _, low = text.partition(":")
    return int(high), int(low or high)


def plain(name):
    name = name.replace("-", "").replace(" ", "_").replace(".", "_").upper()
    return re.sub(r"[^A-Z0-9_]", "", name)


def number(text):
    return int(text.replace(",", "").replace("_", ""), 0)


# =============================================================================
# Expected values
# =============================================================================

def field(name, bits, width=32):
    high, low = bit_range(bits)
    mask = ((1 << (high - low + 1)) - 1) << low
    return [(f"{PREFIX}_{name}_SHIFT", low, 32), (f"{PREFIX}_{name}_MASK", mask, width)]


def record_field(name, bits):
    high, low = bit_range(bits)
    word = low // WORD_BITS
    if high // WORD_BITS != word:
        sys.exit(f"record field {name} crosses a {WORD_BITS}-bit word")
    shift = low % WORD_BITS
    mask = ((1 << (high - low + 1)) - 1) << shift
    return [(f"{PREFIX}_{name}_WORD", word, 32), (f"{PREFIX}_{name}_SHIFT", shift, 32),
            (f"{PREFIX}_{name}_MASK", mask, 64)]


def event_fields(event, information):
    """Fields of an event's information, such as 10:0 channel."""
    found = []
    text = re.sub(r"\([^)]*\)", "", information)
    last = event.split("_")[-1]
    for bits, label in re.findall(r"(\d+(?::\d+)?) ([a-z][a-z -]*?)\s*(?:,|$)", text):
        label = re.sub(r" of .*", "", label)
        label = re.sub(r"^first ", "", label)
        name = plain(label)
        if name.startswith(last + "_"):
            name = name[len(last) + 1:]
        found.extend(field(f"EVENT_{event}_{name}", bits))
    return found


def table_fields(text, chosen):
    lines = text.splitlines()
    found = []
    seen = {}
    for section, header, rows in tables(lines):
        column = {title: position for position, title in enumerate(header)}
        bits = column.get("Bits", column.get("Bit"))
        if bits is None or "Field" not in column:
            continue
        key = (section, seen.get(section, 0))
        seen[section] = key[1] + 1
        if key not in chosen:
            continue
        prefix = chosen[key]
        for row in rows:
            name = plain(row[column["Field"]])
            if name == "RESERVED" or name == "OTHERS":
                continue
            if "Word" in column:
                name = f"{prefix}_{plain(row[column['Word']])}_{name}"
            else:
                name = f"{prefix}_{name}"
            if prefix == "IRQ":
                found.append((f"{PREFIX}_{name}", 1 << int(row[bits]), 32))
            elif prefix == "RECORD":
                found.extend(record_field(name, row[bits]))
            else:
                found.extend(field(name, row[bits]))
            if name.endswith("_MOD"):
                for code, label in re.findall(r"(\d+) ([\w/-]+)", row[column["Meaning"]]):
                    found.append((f"{PREFIX}_MOD_{plain(label)}", int(code), 32))
            if name.endswith("_GAIN"):
                unity = re.search(r"(0x[0-9A-Fa-f]+) unity", row[column["Meaning"]])
                found.append((f"{PREFIX}_GAIN_UNITY", int(unity[1], 16), 32))
            if name == "COMMIT_STATUS_REASON":
                none = re.search(r"(\d+) none", row[column["Meaning"]])
                found.append((f"{PREFIX}_REJECT_NONE", int(none[1]), 32))
    return found


def transmitter(text):
    lines = text.splitlines()
    found = table_fields(text, FIELD_TABLES)
    irq_all = 0
    for section, header, rows in tables(lines):
        column = {title: position for position, title in enumerate(header)}
        if "Offset" in column:
            for row in rows:
                name = plain(row[column["Register"]])
                found.append((f"{PREFIX}_{name}", int(row[column["Offset"]], 16), 32))
                if name == "ID":
                    found.append((f"{PREFIX}_ID_VALUE", number(row[column["Reset"]]), 32))
        elif "Kind" in column:
            for row in rows:
                event = plain(row[column["Event"]])
                found.append((f"{PREFIX}_EVENT_{event}", int(row[column["Kind"]]), 32))
                found.extend(event_fields(event, row[column["Information"]]))
        elif "Reason" in column and "Name" in column:
            for row in rows:
                found.append((f"{PREFIX}_DROP_{plain(row[column['Name']])}",
                              int(row[column["Reason"]]), 32))
        elif "Reason" in column and section == "7.1":
            for row in rows:
                meaning = row[column["Meaning"]]
                quoted = re.match(r"``(\w+)``", meaning)
                name = quoted[1] if quoted else meaning.split()[0]
                found.append((f"{PREFIX}_REJECT_{plain(name)}", int(row[column["Reason"]]), 32))
        elif "Bit" in column and section == "7.2":
            for row in rows:
                irq_all |= 1 << int(row[column["Bit"]])
    found.append((f"{PREFIX}_IRQ_ALL", irq_all, 32))

    # Fields and figures given in the text
    prose = " ".join(text.split())
    for name, bits in re.findall(r"``([A-Z][A-Z0-9_.]*)`` \(bits? (\d+(?::\d+)?)\)", prose):
        found.extend(field(plain(name), bits))
    for name, bits in re.findall(r"the (kind|information) in bits (\d+:\d+)", prose):
        found.extend(field(f"EVENT_{'KIND' if name == 'kind' else 'INFO'}", bits))

    figures = {
        "PROFILES":           r"``PROFILE`` is (\d+) or more",
        "PROFILE_BINS":       r"``p \* (\d+) \+ b``",
        "EVENT_QUEUE_DEPTH":  r"event queue holds (\d+) events",
        "REQUEST_FIFO_DEPTH": r"request FIFO of ([\d,]+) entries",
        "OUTPUT_FIFO_DEPTH":  r"output FIFO of ([\d,]+) samples",
        "QUEUE_BLOCKS":       r"window of (\d+) blocks",
        "BLOCK_SYMBOLS":      r"block of (\d+) symbols",
        "SYMBOL_BITS":        r"\d+ symbols of (\d+) bits",
        "OUT_SCALE_UNITY":    r"``OUT_SCALE`` \(bits 15:0\) is the unsigned output scale, "
                              r"(0x[0-9A-Fa-f]+) being unity",
        "PROFILE_UNITY":      r"``PROFILE_DATA`` \(bits [\d:]+\) is the signed coefficient, "
                              r"(0x[0-9A-Fa-f]+) being unity",
        "RATE_STEP_MIN":      r"``RATE_STEP`` is below (0x[0-9A-Fa-f]+)",
        "RATE_STEP_MAX":      r"``RATE_STEP`` is below 0x[0-9A-Fa-f]+ or above (0x[0-9A-Fa-f]+)",
    }
    for name, pattern in figures.items():
        match = re.search(pattern, prose)
        if not match:
            sys.exit(f"{name} was not found in the specification")
        found.append((f"{PREFIX}_{name}", number(match[1]), 32))
    for name, pattern in (("PFB_TAPS", r"tap 0 to ([\d,]+) of the prototype"),
                          ("PULSE_TAPS", r"entry 0 to ([\d,]+) of the pulse table")):
        match = re.search(pattern, prose)
        if not match:
            sys.exit(f"{name} was not found in the specification")
        found.append((f"{PREFIX}_{name}", number(match[1]) + 1, 32))
    return found


def receiver(text):
    found = table_fields(text, RECEIVER_TABLES)
    prose = " ".join(text.split())
    for name, bits in re.findall(r"``(COMMIT\.START)`` \(bits? (\d+(?::\d+)?)\)", prose):
        found.extend(field(plain(name), bits))
    none = re.search(r"returns 0 \(kind (\d+) does not occur", prose)
    if not none:
        sys.exit("the empty event kind was not found in the receiver's specification")
    found.append((f"{PREFIX}_EVENT_NONE", int(none[1]), 32))
    return found


def header_names(path):
    """Value macros of the header, without function-like macros and the guard."""
    names = []
    for match in re.finditer(r"^#define (\w+)(\(?)", path.read_text(), re.MULTILINE):
        if not match[2] and match[1] != "GDC_TX_REGS_H":
            names.append(match[1])
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--specification", default=str(SPECIFICATION))
    parser.add_argument("--receiver", default=str(RECEIVER))
    parser.add_argument("--header", default=str(HEADER))
    args = parser.parse_args()

    found = transmitter(pathlib.Path(args.specification).read_text())
    found += receiver(pathlib.Path(args.receiver).read_text())

    names = [name for name, _, _ in found]
    duplicates = sorted({name for name in names if names.count(name) > 1})
    if duplicates:
        sys.exit(f"values found twice in the specification: {', '.join(duplicates)}")
    for required in ("GDC_TX_PULSE_DATA", "GDC_TX_RECORD_CHANNEL_MASK", "GDC_TX_IRQ_BURST",
                     "GDC_TX_REQUEST_SEQUENCE_MASK", "GDC_TX_COMMIT_STATUS_INDEX_MASK",
                     "GDC_TX_EVENT_STATUS_LOST_MASK", "GDC_TX_CHAN_DATA1_GAIN_MASK",
                     "GDC_TX_STATUS_DATA1_GENERATION_MASK", "GDC_TX_EVENT_UNDERFLOW",
                     "GDC_TX_EVENT_RECORD_DROP_REASON_MASK", "GDC_TX_DROP_DUPLICATE",
                     "GDC_TX_REJECT_RATE_STEP", "GDC_TX_MOD_PI4QPSK", "GDC_TX_CTRL_RUN_MASK",
                     "GDC_TX_EVENT_INFO_MASK", "GDC_TX_COMMIT_START_MASK"):
        if required not in names:
            sys.exit(f"{required} was not found in the specification")

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    with open(out / "expected.inc", "w") as handle:
        for name, value, width in found:
            suffix = "ull" if width == 64 else "u"
            handle.write(f"EXPECT({name}, 0x{value:0{width // 4}X}{suffix});\n")
        for name in header_names(pathlib.Path(args.header)):
            if name not in names:
                handle.write(f"UNCHECKED({name});\n")
    print(f"{len(found)} values from {args.specification} and {args.receiver}")


if __name__ == "__main__":
    main()
