#!/usr/bin/env python3
"""Boundary times for the ports between the parts of a unit, from syn/part_paths.tcl.

Each crossing is placed on its worst path so that the parts before and after it share
the path's spare time in proportion to their expected delays after layout. Ports named
like a port of the unit keep the unit budgets of syn/constraints.sdc.
"""
import re
import sys

PERIOD = 3000.0
GROWTH = 1.6  # placed and routed delay over synthesized delay, seen on sav_btb
CROSSING = 150.0  # port buffers and wire on each side of a crossing
LAUNCH = 500.0  # earliest crossing of a path launched by a flop, with clock insertion
LINE = re.compile(r"\s*(-?[\d.]+)\s+(-?[\d.]+)\s+[\^v]\s+(\S+)")


def crossings(text):
    for block in re.split(r"^PORT ", text, flags=re.M)[1:]:
        lines = block.splitlines()
        part, port = lines[0].strip().split("/", 1)
        if "No paths found" in block:
            continue
        path, slack, start_delay, end_delay = [], None, 0.0, 0.0
        for line in lines:
            match = LINE.match(line)
            if match:
                path.append((float(match.group(2)), match.group(3)))
            match = re.match(r"\s*(-?[\d.]+)\s+slack", line)
            if match:
                slack = float(match.group(1))
            match = re.match(r"\s*(-?[\d.]+)\s+(-?[\d.]+)\s+[\^v]\s+input external delay", line)
            if match:
                start_delay = float(match.group(1))
            match = re.match(r"\s*(-?[\d.]+)\s+(-?[\d.]+)\s+output external delay", line)
            if match:
                end_delay = -float(match.group(1))
        if slack is None or not path:
            sys.exit(f"FAIL part_budgets: no slack in the report of {part}/{port}")
        entering = port.endswith("_i")
        arrival = None
        for before, after in zip(path, path[1:]):
            inside_before = before[1].startswith(part + "/")
            inside_after = after[1].startswith(part + "/")
            if entering and inside_after and not inside_before:
                arrival = before[0]
                break
            if not entering and inside_before and not inside_after:
                arrival = before[0]
                break
        if arrival is None:
            arrival = path[0][0] if entering else path[-1][0]
        yield part, re.sub(r"_[io]$", "", port), arrival, slack, start_delay, end_delay


def main():
    text = open(sys.argv[1]).read()
    unit_ports = {re.sub(r"_[io]$", "", name) for name in re.findall(r"^UNIT_PORT (\S+)", text, re.M)}
    if not unit_ports:
        sys.exit("FAIL part_budgets: no unit ports in the report")
    times = {}
    for part, signal, arrival, slack, start, end in crossings(text):
        if signal in unit_ports:
            continue
        before = max(arrival - start, 0.0)
        after = max(PERIOD - slack - start - end - before, 0.0)
        front = GROWTH * before + CROSSING
        if start == 0.0:
            front = max(front, LAUNCH)
        back = GROWTH * after + CROSSING
        spare = PERIOD - start - end - front - back
        time = start + front + spare * front / (front + back)
        if abs(time - PERIOD / 2) > 50:
            times[signal] = min(times.get(signal, time), time)
    for signal in sorted(times):
        time = round(times[signal] / 10) * 10
        if time != PERIOD / 2:
            print(f"  {signal} {time:.0f}")


if __name__ == "__main__":
    main()
