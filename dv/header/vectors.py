#!/usr/bin/env python3
# =============================================================================
# vectors.py : register map expectations from the interface specification
# =============================================================================

import argparse
import pathlib
import re
import sys

SPECIFICATION = pathlib.Path(__file__).resolve().parents[2] / "doc" / "interface.rst"

# Field tables by section and order, and the header prefix of their names
FIELD_TABLES = {
    ("3", 0):   "RECORD",
    ("6.1", 0): "COMMIT",
    ("6.1", 1): "COMMIT_STATUS",
    ("6.2", 0): "IRQ",
    ("6.4", 0): "",
    ("6.5", 0): "EVENT_STATUS",
    ("7.1", 0): "CHAN",
    ("7.2", 0): "STATUS",
}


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
    return re.sub(r"[^A-Z0-9_]", "", name.replace(" ", "_").replace(".", "_").upper())


# =============================================================================
# Expected values
# =============================================================================

def field(name, bits, width):
    high, low = bit_range(bits)
    mask = ((1 << (high - low + 1)) - 1) << low
    return [(f"GDC_{name}_SHIFT", low, width), (f"GDC_{name}_MASK", mask, width)]


def expectations(text):
    lines = text.splitlines()
    found = []
    seen = {}
    for number, header, rows in tables(lines):
        column = {title: position for position, title in enumerate(header)}
        if "Offset" in column:
            for row in rows:
                name = plain(row[column["Register"]])
                found.append((f"GDC_{name}", int(row[column["Offset"]], 16), 32))
                if name == "ID":
                    value = int(row[column["Reset"]].replace("_", ""), 16)
                    found.append(("GDC_ID_VALUE", value, 32))
            continue
        if "Kind" in column:
            for row in rows:
                found.append((f"GDC_EVENT_{plain(row[column['Event']].replace('-', ''))}",
                              int(row[column["Kind"]]), 32))
            continue
        bits = column.get("Bits", column.get("Bit"))
        if bits is None or "Field" not in column:
            continue
        key = (number, seen.get(number, 0))
        seen[number] = key[1] + 1
        if key not in FIELD_TABLES:
            continue
        width = 64 if number == "3" else 32
        for row in rows:
            name = plain(row[column["Field"]])
            if name == "RESERVED":
                continue
            prefix = FIELD_TABLES[key]
            if "Register" in column:
                prefix = plain(row[column["Register"]])
            elif "Word" in column:
                prefix = f"{prefix}_{plain(row[column['Word']])}"
            if prefix == "IRQ":
                found.append((f"GDC_IRQ_{name}", 1 << int(row[bits]), 32))
            else:
                found.extend(field(f"{prefix}_{name}", row[bits], width))
            if name == "MOD":
                for code, label in re.findall(r"(\d+) ([\w/-]+)", row[column["Meaning"]]):
                    found.append((f"GDC_MOD_{plain(label)}", int(code), 32))

    # Fields given in the text, such as ``CHAN_INDEX`` (bits 10:0)
    prose = " ".join(text.split())
    for name, bits in re.findall(r"``([A-Z][A-Z0-9_.]*)`` \(bits? (\d+(?::\d+)?)(?: each)?\)", prose):
        found.extend(field(plain(name), bits, 32))
    for name, bits in re.findall(r"the (kind|information) in bits (\d+:\d+)", prose):
        found.extend(field(f"EVENT_{'KIND' if name == 'kind' else 'INFO'}", bits, 32))
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--specification", default=str(SPECIFICATION))
    args = parser.parse_args()

    found = expectations(pathlib.Path(args.specification).read_text())
    names = [name for name, _, _ in found]
    for required in ("GDC_PFB_COEF_DATA", "GDC_RECORD_CHANNEL_MASK", "GDC_COMMIT_STATUS_INDEX_MASK",
                     "GDC_IRQ_LOCK_CHANGE", "GDC_CARRIER_GAIN_FLL_SHIFT_MASK",
                     "GDC_EVENT_STATUS_LOST_MASK", "GDC_CHAN_DATA2_RATE_STEP_MASK",
                     "GDC_STATUS_DATA1_DROP_COUNT_MASK", "GDC_EVENT_SUBBAND_OVERRUN",
                     "GDC_MOD_PI4QPSK", "GDC_CTRL_RUN_MASK", "GDC_EVENT_INFO_MASK"):
        if required not in names:
            sys.exit(f"{required} was not found in the specification")

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    with open(out / "expected.inc", "w") as handle:
        for name, value, width in found:
            suffix = "ull" if width == 64 else "u"
            handle.write(f"EXPECT({name}, 0x{value:0{width // 4}X}{suffix});\n")
    print(f"{len(found)} values from {args.specification}")


if __name__ == "__main__":
    main()
