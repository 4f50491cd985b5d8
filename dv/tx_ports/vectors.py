#!/usr/bin/env python3
# =============================================================================
# vectors.py : top-level ports from the transmitter specification
# =============================================================================

import argparse
import pathlib
import re
import sys

SPECIFICATION = pathlib.Path(__file__).resolve().parents[2] / "doc" / "tx_interface.rst"


def ports_table(lines):
    """Rows of the first table of section 1 whose header starts with Port."""
    border = re.compile(r"=+(  +=+)*")
    in_section = False
    for index, line in enumerate(lines):
        underline = lines[index + 1] if index + 1 < len(lines) else ""
        if re.fullmatch(r"[=-]+", underline) and len(underline) == len(line):
            in_section = bool(re.match(r"1 \S", line))
        if not in_section or not border.fullmatch(line) or index + 2 >= len(lines):
            continue
        starts = [match.start() for match in re.finditer(r"=+", line)]

        def cells(text):
            return [text[start:end].strip() for start, end in zip(starts, starts[1:] + [None])]

        header = cells(lines[index + 1])
        if header[:3] != ["Port", "Direction", "Width"]:
            continue
        rows = []
        row_index = index + 3
        while not border.fullmatch(lines[row_index]):
            rows.append(cells(lines[row_index]))
            row_index += 1
        return rows
    sys.exit("the ports table of section 1 was not found")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--specification", default=str(SPECIFICATION))
    args = parser.parse_args()

    rows = ports_table(pathlib.Path(args.specification).read_text().splitlines())
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    with open(out / "expected.inc", "w") as handle:
        for row in rows:
            name = row[0].strip("`")
            direction = {"in": "input", "out": "output"}[row[1]]
            handle.write(f'PORT("{name}", "{direction}", {int(row[2])})\n')
    print(f"{len(rows)} ports from {args.specification}")


if __name__ == "__main__":
    main()
