#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table.

Lines are drawn with shuf from a fixed random source, per unit, alternating control and
datapath lines, and each fault is the first operator of the fixed list that applies.
Later draws only add rows: rows already in the table keep their ids and text.
"""
import argparse
import re
import subprocess
import sys
from pathlib import Path

UNITS = {
    "ftq": ("rtl/ftq", "test-ftq"),
    "fetch": ("rtl/fetch", "test-fetch"),
    "icache": ("rtl/icache", "test-icache test-icache-smoke"),
    "predec": ("rtl/predec", "test-predec"),
    "btb": ("rtl/btb", "test-btb"),
    "bpu": ("rtl/bpu", "test-bpu test-bpu-walk"),
    "pfe": ("rtl/pfe", "test-pfe"),
    "csr": ("rtl/csr", "test-csr"),
    "tage": ("rtl/tage", "test-tage-directed test-tage-random"),
}

# Fixed operator list, tried in this order on each drawn line.
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<])<(?![<=])", "<="),
    ("ge-to-gt", r">=", ">"),
    ("plus-to-minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus-to-plus", r"(?<=\s)-(?=\s)", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[A-Za-z_(])", ""),
    ("drop-invert", r"~(?=[A-Za-z_(])", ""),
    ("if-negate", r"if \((.*)\) begin", None),
]

CONTROL = re.compile(r"\b(if|case|valid|ready|state|enable|full|empty|ptr|count|hit|"
                     r"stall|flush|kill|grant|busy|pending)\b|&&|\|\||==|!=")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|parameter|localparam|"
                  r"typedef|logic|function|endfunction|assert|assume|cover|if \(!rst_ni\))")


def mutate(text):
    for name, pattern, replacement in OPERATORS:
        if replacement is None:
            match = re.search(pattern, text)
            if match:
                return name, text[:match.start()] + f"if (!({match.group(1)})) begin" + \
                    text[match.end():]
            continue
        if re.search(pattern, text):
            return name, re.sub(pattern, replacement, text, count=1)
    return None


def candidates(folder):
    rows = []
    for path in sorted(Path(folder).glob("*.sv")):
        if path.name.endswith(("_checker.sv", "_bind.sv")):
            continue
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if SKIP.match(text) or not text.strip() or mutate(text) is None:
                continue
            kind = "control" if CONTROL.search(text) else "data"
            rows.append((str(path), number, kind, text))
    return rows


def shuf(items, seed, count):
    lines = "".join(f"{index}\n" for index in range(len(items)))
    command = f"shuf -n {count} --random-source=<(yes savona-ifu-mutants-{seed})"
    out = subprocess.run(["bash", "-c", command], input=lines, capture_output=True,
                         text=True, check=True)
    return [items[int(index)] for index in out.stdout.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--per-unit", nargs="+", required=True,
                        help="unit=count or unit=count:control pairs, e.g. ftq=4 icache=5:2")
    args = parser.parse_args()

    table = Path(args.table)
    existing = table.read_text().splitlines() if table.exists() else []
    header = "id\tunit\tfile\tline\tkind\toperator\told\tnew\ttest"
    rows = [line for line in existing if line and not line.startswith(("#", "id\t"))]
    taken = {(row.split("\t")[2], row.split("\t")[3]) for row in rows}
    # New ids follow the highest in the table, so a row that left never has its id reused.
    next_id = max((int(row.split("\t")[0][1:]) for row in rows), default=0) + 1

    for pair in args.per_unit:
        unit, count = pair.split("=")
        count, _, control_count = count.partition(":")
        folder, test = UNITS[unit]
        pool = [row for row in candidates(folder) if (row[0], str(row[1])) not in taken]
        control = [row for row in pool if row[2] == "control"]
        data = [row for row in pool if row[2] == "data"]
        want_control = int(control_count) if control_count else (int(count) + 1) // 2
        drawn = shuf(control, unit + "-control", want_control) + \
            shuf(data, unit + "-data", int(count) - want_control)
        for path, number, kind, text in drawn:
            operator, new = mutate(text)
            rows.append("\t".join([f"M{next_id:02d}", unit, path, str(number), kind, operator,
                                   text.strip(), new.strip(), test]))
            next_id += 1

    comment = "# Deliberate test bugs: each row is a one-line fault applied to a copy of the RTL."
    table.write_text("\n".join([comment, header] + rows) + "\n")
    print(f"{len(rows)} rows in {table}")


if __name__ == "__main__":
    sys.exit(main())
