#!/usr/bin/env python3
# =============================================================================
# draw.py : draw mutant lines and pick their faults
# =============================================================================

import argparse
import os
import pathlib
import re
import subprocess

ROOT = pathlib.Path(__file__).resolve().parents[2]
BUILD_ROOT = pathlib.Path(os.environ.get("GDC_BUILD", ROOT / "build")).resolve()

# Unit folders of the RTL and the testbench that owns each
RECEIVE_UNITS = {
    "fft": "fft",
    "pfb": "pfb",
    "subband": "subband",
    "spectrum": "spectrum",
    "condition": "condition",
    "scheduler": "scheduler",
    "symbol": "symbol",
    "output": "output",
    "regs": "regs",
}

# Transmit units, where a folder or a single file names its testbench
TRANSMIT_UNITS = {
    "tx/input": "tx_input",
    "tx/modulator": "tx_modulator",
    "tx/place": "tx_place",
    "tx/subband": "tx_place",
    "tx/pfb": "tx_pfb",
    "tx/scheduler": "tx_scheduler",
    "tx/regs": "tx_regs",
    "tx/gdc_tx_top.sv": "tx_top",
}

UNIT_SETS = {"receive": RECEIVE_UNITS, "transmit": TRANSMIT_UNITS}

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r" >= ", " > "),
    (r" > ", " >= "),
    (r" < ", " <= "),
    (r"\+ 1\b", "- 1"),
    (r"- 1\b", "+ 1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?=[A-Za-z_(])", ""),
    (r"~(?=[A-Za-z_(])", ""),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r">>>", ">>"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case)\b|state|valid|ready|count|pending|busy|credit|enable|first|last|"
    r"done|start|issue|release|full|empty|pointer|restart|commit|flight|run\b")


def candidate_lines(path):
    text = path.read_text().splitlines()
    in_comment = False
    for number, line in enumerate(text, 1):
        stripped = line.strip()
        if stripped.startswith("/*"):
            in_comment = True
        if in_comment:
            in_comment = "*/" not in stripped
            continue
        code = line.split("//")[0]
        if not code.strip() or re.search(r"\b(assert|cover|assume|\$error|\$display)\b", code):
            continue
        if re.match(r"\s*(localparam|parameter|import|input|output|logic|typedef|module|endmodule)\b", code):
            continue
        for pattern, _ in OPERATORS:
            if re.search(pattern, code):
                yield number, line
                break


def pick(line):
    code = line.split("//")[0]
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            return line[:match.start()] + replacement + line[match.end():]
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--add", type=int, default=0, help="rows a later draw may add")
    parser.add_argument("--seed", default="geelong-ddc mutants")
    parser.add_argument("--table", default=str(ROOT / "dv" / "mutants" / "mutants.tsv"))
    parser.add_argument("--source", default=str(ROOT),
                        help="tree to draw from, for example a checkout of the last commit")
    parser.add_argument("--units", choices=sorted(UNIT_SETS), default="receive",
                        help="units to draw from")
    parser.add_argument("--test", action="append", default=[], metavar="ID=TEST",
                        help="test of a drawn row, chosen from its unit's list")
    parser.add_argument("--unit", help="draw only from the lines of this testbench's units")
    parser.add_argument("--kind", choices=["control", "datapath"],
                        help="with --add, take every added row from this class")
    args = parser.parse_args()
    source_root = pathlib.Path(args.source)
    chosen = dict(item.split("=", 1) for item in args.test)

    control, datapath = [], []
    for folder, unit in UNIT_SETS[args.units].items():
        if args.unit and unit != args.unit:
            continue
        where = source_root / "rtl" / folder
        paths = [where] if where.suffix == ".sv" else sorted(where.glob("*.sv"))
        for path in paths:
            if "checker" in path.name or "bind" in path.name or "rom" in path.name or "table" in path.name:
                continue
            relative = path.relative_to(source_root)
            for number, line in candidate_lines(path):
                entry = f"{relative}:{number}:{unit}"
                (control if CONTROL_WORDS.search(line) else datapath).append(entry)

    # Draw with shuf from a fixed random source, half in control logic
    def draw(entries, count):
        source = BUILD_ROOT / "mutants" / "random-source"
        source.parent.mkdir(parents=True, exist_ok=True)
        source.write_bytes((args.seed.encode() * 4096)[:1 << 16])
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                                input="\n".join(entries) + "\n", capture_output=True, text=True,
                                check=True)
        return result.stdout.split()

    # A drawn line is taken when a row names the same copy of its text, or
    # when a removed row was drawn at it
    table = pathlib.Path(args.table)
    rows = table.read_text().splitlines()[1:] if table.exists() else []
    taken = {(fields[1], fields[6], fields[2]) for fields in (row.split("\t") for row in rows)}
    removed_list = ROOT / "dv" / "mutants" / "removed.txt"
    removed = []
    if removed_list.exists():
        removed = [line.split()[:3] for line in removed_list.read_text().splitlines()
                   if line.strip() and not line.startswith("#")]
    removed_lines = {(file, number) for _, file, number in removed}
    next_id = max([int(row.split("\t")[0][1:]) for row in rows] +
                  [int(ident[1:]) for ident, _, _ in removed], default=0) + 1
    drawn = [(entry, "control") for entry in draw(control, args.count // 2)]
    drawn += [(entry, "datapath") for entry in draw(datapath, args.count - args.count // 2)]

    # A later draw adds at most --add rows, half from each class
    limit = {"control": args.add // 2, "datapath": args.add - args.add // 2} if args.add else None
    if limit is not None and args.kind:
        limit = {"control": 0, "datapath": 0, args.kind: args.add}
    lines = rows[:]
    for entry, kind in drawn:
        file, number, unit = entry.split(":")
        text = (source_root / file).read_text().splitlines()
        original = text[int(number) - 1]
        copy = str(sum(line.strip() == original.strip() for line in text[:int(number)]))
        if (file, original.strip(), copy) in taken or (file, number) in removed_lines:
            continue
        if limit is not None and limit[kind] == 0:
            continue
        if limit is not None:
            limit[kind] -= 1
        mutated = pick(original)
        test_list = ROOT / "dv" / unit / "tests.txt"
        names = [line.split()[0] for line in test_list.read_text().splitlines()
                 if line.split() and not line.startswith("#")] if test_list.exists() else []
        test_name = chosen.pop(f"M{next_id:02d}", names[0] if names else "none")
        if names and test_name not in names:
            parser.error(f"M{next_id:02d}: {test_name} is not in dv/{unit}/tests.txt")
        lines.append("\t".join([f"M{next_id:02d}", file, copy, kind, unit, test_name,
                                original.strip(), mutated.strip()]))
        next_id += 1

    if chosen:
        parser.error(f"tests given for rows not drawn: {', '.join(sorted(chosen))}")

    header = "id\tfile\tcopy\tkind\tunit\ttest\told\tnew"
    table.write_text(header + "\n" + "\n".join(lines) + "\n")
    print(f"{len(lines)} mutants in {table.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
