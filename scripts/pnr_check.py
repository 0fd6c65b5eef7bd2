#!/usr/bin/env python3
"""Fail a layout run unless it is routed, free of routing DRC errors, meets timing at both corners,
its clock insertion delay is within 50 ps of its line in the constraints, and the constraints it
ran with give every port a driver or load and both delays, outputs a hold of 50 ps and the clock
a setup uncertainty."""
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
LATENCY_LINE = re.compile(r"clock_latency WC earliest (-?[\d.]+) latest (-?[\d.]+)$")
LATENCY_TOLERANCE = 50.0
OUTPUT_HOLD = 50.0
PORT_DECLARATION = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+?)\s*;", re.MULTILINE)
SDC_PORTS = re.compile(r"\[get_ports (?:\{([^}]+)\}|(\S+))\]\s*$")
CORNER_LINE = re.compile(
    r"corner (\w+) setup_ws (-?[\d.]+) setup_tns (-?[\d.]+) hold_ws (-?[\d.]+) hold_tns (-?[\d.]+)$")


def fail(message):
    print(f"FAIL pnr-check: {message}")
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"missing {path}")
    return path.read_text()


def check_latency(latency, expected_latency):
    measured_latency = sum(latency) / 2
    print(f"clock insertion delay at WC: {latency[0]:.1f} to {latency[1]:.1f} ps, mean "
          f"{measured_latency:.1f} ps, constraints line {expected_latency:.0f} ps")
    if abs(measured_latency - expected_latency) > LATENCY_TOLERANCE:
        fail(f"insertion delay {measured_latency:.1f} ps is more than {LATENCY_TOLERANCE:.0f} ps from "
             f"the constraints line {expected_latency:.0f} ps: run again with the measured figure")


def port_bits(netlist, unit):
    """Input and output port bits of the top module of the final netlist."""
    module = re.search(rf"^module {re.escape(unit)}\b.*?^endmodule", netlist, re.MULTILINE | re.DOTALL)
    if not module:
        fail(f"6_final.v has no module {unit}")
    bits = {"input": set(), "output": set()}
    for direction, high, low, name in PORT_DECLARATION.findall(module[0]):
        name = name.lstrip("\\")
        if high:
            first, last = sorted((int(high), int(low)))
            bits[direction].update(f"{name}[{index}]" for index in range(first, last + 1))
        else:
            bits[direction].add(name)
    if not bits["input"] or not bits["output"]:
        fail(f"6_final.v: no ports read for {unit}")
    return bits


def check_port_model(sdc_text, bits):
    """The constraints of the run, as written by the flow after global routing."""
    uncertainty = {kind: float(value) for kind, value in
                   re.findall(r"^set_clock_uncertainty -(setup|hold) (-?[\d.]+) core_clock$", sdc_text,
                              re.MULTILINE)}
    if uncertainty.get("setup", 0) <= 0:
        fail("6_final.sdc: the core clock has no setup uncertainty")
    driven, loaded, delays = set(), set(), {}
    for line in sdc_text.splitlines():
        ports = SDC_PORTS.search(line)
        if not ports:
            continue
        names = (ports[1] or ports[2]).split()
        if line.startswith("set_driving_cell "):
            driven.update(names)
        elif line.startswith("set_load "):
            if float(line.split()[2]) > 0:
                loaded.update(names)
        elif line.startswith(("set_input_delay ", "set_output_delay ")):
            kind = "min" if " -min " in line else "max" if " -max " in line else None
            if kind is None:
                fail(f"6_final.sdc: delay without -min or -max: {line[:100]}")
            for name in names:
                delays.setdefault(name, {})[kind] = float(line.split()[1])
    inputs = bits["input"] - {"clk_i"}
    problems = []
    for name in sorted(inputs - driven):
        problems.append(f"input {name} has no driving cell")
    for name in sorted(bits["output"] - loaded):
        problems.append(f"output {name} has no load")
    for name in sorted(inputs | bits["output"]):
        if set(delays.get(name, {})) != {"min", "max"}:
            problems.append(f"port {name} lacks a minimum or maximum delay")
    for name in sorted(bits["output"]):
        if "min" in delays.get(name, {}) and delays[name]["min"] > -OUTPUT_HOLD:
            problems.append(f"output {name} has a minimum delay of {delays[name]['min']:.0f} ps, "
                            f"so its hold of {OUTPUT_HOLD:.0f} ps is not checked")
    if problems:
        fail(f"6_final.sdc: {len(problems)} port constraint faults, first: {problems[0]}")
    print(f"port constraints: {len(inputs)} inputs driven, {len(bits['output'])} outputs loaded, "
          f"each with both delays, outputs held {OUTPUT_HOLD:.0f} ps, setup uncertainty "
          f"{uncertainty['setup']:.0f} ps")


def main():
    if len(sys.argv) != 6:
        fail("usage: pnr_check.py REPORTS_DIR LOGS_DIR RESULTS_DIR UNIT SDC")
    reports, logs, results = Path(sys.argv[1]), Path(sys.argv[2]), Path(sys.argv[3])
    unit, sdc = sys.argv[4], Path(sys.argv[5])
    lines = re.findall(rf"^part_latency {re.escape(unit)} (\d+) ", read(sdc), re.MULTILINE)
    if len(lines) != 1:
        fail(f"{sdc} has {len(lines)} clock latency lines for {unit}")
    expected_latency = float(lines[0])

    # DETAILED ROUTING
    route_log = read(logs / "5_2_route.log")
    counts = re.findall(r"Number of violations = (\d+)", route_log)
    if not counts:
        fail("5_2_route.log has no violation count")
    route_metrics = json.loads(read(logs / "5_2_route.json"))
    drc_errors = route_metrics.get("detailedroute__route__drc_errors")
    if drc_errors is None:
        fail("5_2_route.json has no detailedroute__route__drc_errors")
    if int(counts[-1]) != 0 or drc_errors != 0:
        fail(f"detailed router left {counts[-1]} violations ({drc_errors} in its metrics)")

    # ROUTED NETS AND TIMING PER CORNER
    corners = {}
    routed = None
    latency = None
    for line in read(reports / "6_corners.rpt").splitlines():
        match = CORNER_LINE.match(line)
        latency_match = LATENCY_LINE.match(line)
        if match:
            corners[match[1]] = [float(value) for value in match.groups()[1:]]
        elif latency_match:
            latency = [float(value) for value in latency_match.groups()]
        elif line == "clock_latency WC none":
            latency = "none"
        elif re.fullmatch(r"routed [01]", line):
            routed = line.endswith("1")
        else:
            fail(f"6_corners.rpt: cannot parse '{line}'")
    if routed is not True:
        fail("design is not completely routed" if routed is False else "6_corners.rpt has no routed line")

    if latency is None:
        fail("6_corners.rpt has no clock_latency line")
    if latency == "none":
        if expected_latency != 0:
            fail(f"{unit} has no clock sinks but a constraints line of {expected_latency:.0f} ps")
        print("no clock sinks, so no clock insertion delay")
    else:
        check_latency(latency, expected_latency)

    # PORT CONSTRAINTS OF THE RUN
    check_port_model(read(results / "6_final.sdc"), port_bits(read(results / "6_final.v"), unit))

    failed = False
    for corner in CORNERS:
        if corner not in corners:
            fail(f"6_corners.rpt has no corner {corner}")
        setup_ws, setup_tns, hold_ws, hold_tns = corners[corner]
        verdict = "ok" if min(setup_ws, hold_ws) >= 0 else "FAIL"
        failed |= verdict == "FAIL"
        print(f"{corner}: setup WNS {setup_ws:.1f} ps TNS {setup_tns:.1f} ps, "
              f"hold WNS {hold_ws:.1f} ps TNS {hold_tns:.1f} ps  {verdict}")
    if failed:
        fail("negative slack")
    print(f"pnr-check: routed, {drc_errors} DRC violations, timing met at {' and '.join(CORNERS)}")


if __name__ == "__main__":
    main()
