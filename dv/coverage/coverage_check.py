#!/usr/bin/env python3
import argparse
import collections
import glob
import os
import re
import sys

RECORD = re.compile(r"^C '(.*)' (\d+)$")
DATA_HEADER = "# SystemC::Coverage-3"
EXCLUSION_HEADER = ["file", "lines", "reason"]
COVER_INSTANCE = re.compile(r"\bu_sav_\w+_cover\.(.*)$")
COVER_MODULE = re.compile(r"^module\s+(\w+)", re.MULTILINE)
COVER_LABEL = re.compile(r"(\w+)\s*:\s*cover\s+property\b")
TAGE_DIR = "rtl/tage/"


def source_lines(text):
    for part in text.split(","):
        first, _, last = part.partition("-")
        yield from range(int(first), int(last or first) + 1)


def rtl_file(name):
    return name.startswith("rtl/") and not name.endswith(("_checker.sv", "_bind.sv"))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--floor", type=float, default=90.0)
    parser.add_argument("--uncovered", type=int, default=15, help="files listed with their gaps")
    parser.add_argument("--data-dir", required=True, help="the data files that were merged")
    parser.add_argument("--tests", default="", help="tests that must each have written a file")
    parser.add_argument("--cover-sources", nargs="+", required=True)
    args = parser.parse_args()
    failures = []

    # DATA FILES
    # verilator_coverage skips lines it cannot read, so each file is read here as well.
    files = sorted(glob.glob(os.path.join(args.data_dir, "*.dat")))
    if not files:
        failures.append(f"no coverage data files in {args.data_dir}")
    for path in files:
        records = 0
        unparsed = []
        with open(path, errors="replace") as data:
            for number, text in enumerate(data, 1):
                text = text.rstrip("\n")
                if number == 1 and text == DATA_HEADER:
                    continue
                if RECORD.match(text):
                    records += 1
                else:
                    unparsed.append(f"line {number}: {text[:100]}")
        if unparsed:
            failures.append(f"{len(unparsed)} unparsed lines in {path}, first {unparsed[0]}")
        if records == 0:
            failures.append(f"no coverage records in {path}")
    # Each file is named by its test, a dot and a process stamp.
    writers = {os.path.basename(path).partition(".")[0] for path in files}
    for test in args.tests.split():
        if test not in writers:
            failures.append(f"no coverage data file from {test}")

    # DECLARED COVER POINTS
    declared = []
    for path in args.cover_sources:
        with open(path) as source:
            text = source.read()
        module = COVER_MODULE.search(text)
        for label in COVER_LABEL.findall(text):
            declared.append(f"{module.group(1)}.{label}")
    if not declared:
        failures.append("no cover points declared in the cover sources")

    # EXCLUSIONS
    exclusions = []
    with open(args.exclusions) as table:
        for number, row in enumerate(table, 1):
            if number == 1:
                if row.rstrip("\n").split("\t") != EXCLUSION_HEADER:
                    failures.append("exclusion line 1 must be the header file, lines, reason")
                continue
            if not row.strip():
                continue
            fields = row.rstrip("\n").split("\t")
            if len(fields) != 3 or not fields[2].strip():
                failures.append(f"exclusion line {number} needs file, lines and a reason")
                continue
            first, _, last = fields[1].partition("-")
            if not (first.isdigit() and (last or first).isdigit()):
                failures.append(f"exclusion line {number} has no line or range: {fields[1]}")
                continue
            exclusions.append([fields[0], int(first), int(last or first), fields[2], 0])

    def excluded(name, line):
        for exclusion in exclusions:
            if exclusion[0] == name and exclusion[1] <= line <= exclusion[2]:
                exclusion[4] += 1
                return True
        return False

    # RECORDS
    blocks = collections.Counter()            # (file, line, column, source lines) -> count
    branches = collections.Counter()          # (file, line, column, arm) -> count
    covers = collections.Counter()            # name -> count
    with open(args.data, errors="replace") as data:
        for text in data:
            if text.startswith("#") or not text.strip():
                continue
            match = RECORD.match(text.rstrip("\n"))
            if not match:
                failures.append(f"unparsed line: {text.strip()[:100]}")
                continue
            keys = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
            count = int(match.group(2))
            name, kind = keys.get("f", ""), keys.get("t", "")
            if kind in ("user", "covergroup"):
                found = COVER_INSTANCE.search(keys.get("h", ""))
                label = found.group(1) if found else keys.get("h", "")
                # Builds of other sizes name the module with a parameter suffix.
                module = keys["page"].split("/", 1)[1].split("__", 1)[0]
                covers[f"{module}.{label}"] += count
            elif kind == "line" and rtl_file(name):
                blocks[(name, keys["l"], keys.get("n", ""), keys.get("S", keys["l"]))] += count
            elif kind == "branch" and rtl_file(name):
                branches[(name, int(keys["l"]), keys.get("n", ""), keys.get("o", ""))] += count
            elif kind not in ("line", "branch", "toggle", "expr"):
                failures.append(f"unknown coverage type '{kind}' in {name}")

    # Blocks are summed over instances and builds first, so a source line is covered when
    # every block that holds it ran somewhere.
    lines = collections.defaultdict(lambda: True)
    for (name, _, _, spans), count in blocks.items():
        for line in source_lines(spans):
            lines[(name, line)] = lines[(name, line)] and count > 0
    line_state = {key: hit for key, hit in lines.items() if not excluded(*key)}
    branch_state = {key: count > 0 for key, count in branches.items() if not excluded(*key[:2])}

    # FIGURES
    def percent(state):
        return 100.0 * sum(state.values()) / len(state) if state else 0.0

    line_percent, branch_percent = percent(line_state), percent(branch_state)
    print(f"lines    {sum(line_state.values())}/{len(line_state)} {line_percent:.1f}%")
    print(f"branches {sum(branch_state.values())}/{len(branch_state)} {branch_percent:.1f}%")
    # sav_tage is a block of its own, so its files and the rest each meet the floor too.
    for group, member in (("sav_tage", lambda name: name.startswith(TAGE_DIR)),
                          ("Savona-IFU", lambda name: not name.startswith(TAGE_DIR))):
        for kind, state in (("lines", line_state), ("branches", branch_state)):
            part = {key: hit for key, hit in state.items() if member(key[0])}
            print(f"{group} {kind} {sum(part.values())}/{len(part)} {percent(part):.1f}%")
            if not part:
                failures.append(f"no {kind} of {group} in the data")
            elif percent(part) < args.floor:
                failures.append(f"{group} {kind} {percent(part):.1f}% below {args.floor}%")
    gaps = collections.defaultdict(list)
    for (name, line), hit in line_state.items():
        if not hit:
            gaps[name].append(line)
    for key, hit in branch_state.items():
        if not hit:
            gaps[key[0]].append(key[1])
    print("largest uncovered areas (file, points missed, lines):")
    for name, missed in sorted(gaps.items(), key=lambda item: -len(item[1]))[:args.uncovered]:
        spans = sorted(set(missed))
        print(f"  {name} {len(missed)} {','.join(str(line) for line in spans[:40])}")
    for name, first, last, reason, used in exclusions:
        print(f"excluded {name}:{first}-{last} ({used} points): {reason}")
        if used == 0:
            failures.append(f"exclusion {name}:{first}-{last} matches no coverage point")

    print(f"cover points ({len(covers)}):")
    for name, count in sorted(covers.items()):
        print(f"  {'HIT ' if count else 'MISS'} {count:>10} {name}")

    # VERDICT
    if not blocks or not branches:
        failures.append("no line or branch coverage of rtl/ files in the data")
    if not covers:
        failures.append("no cover points in the data")
    if line_percent < args.floor:
        failures.append(f"lines {line_percent:.1f}% below {args.floor}%")
    if branch_percent < args.floor:
        failures.append(f"branches {branch_percent:.1f}% below {args.floor}%")
    for name in declared:
        if name not in covers:
            failures.append(f"cover point {name} is not in the data")
    missed = [name for name, count in covers.items() if count == 0]
    if missed:
        failures.append(f"{len(missed)} cover points not hit")
    for failure in failures:
        print(f"FAIL coverage_check: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
