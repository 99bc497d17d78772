#!/usr/bin/env python3

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

SLACK_LINE = re.compile(
    r"slack (\w+) (setup|hold) worst (-?\d+(?:\.\d+)?(?:e[+-]?\d+)?) "
    r"total (-?\d+(?:\.\d+)?(?:e[+-]?\d+)?)$")
COUNT_LINE = re.compile(r"(nets unrouted|cells|macros) (\d+)$")
AREA_LINE = re.compile(r"core area (\d+(?:\.\d+)?)$")
DRC_LINE = re.compile(r"\s*violation type: \S")
DELAY_LINE = re.compile(
    r"set_(input|output)_delay \S+ (.*)\[get_ports (?:\{([^}]+)\}|(\S+))\]$")
PORT_LINE = re.compile(r"\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+?)\s*[,;]$")


class CheckError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise CheckError(f"missing report {path}")
    return path.read_text().splitlines()


def read_figures(path):
    slack = {}
    counts = {}
    area = None
    for line in read(path):
        line = line.strip()
        if not line:
            continue
        if match := SLACK_LINE.match(line):
            corner, check, worst, total = match.groups()
            slack[corner, check] = (float(worst), float(total))
        elif match := COUNT_LINE.match(line):
            counts[match[1]] = int(match[2])
        elif match := AREA_LINE.match(line):
            area = float(match[1])
        else:
            raise CheckError(f"{path}: cannot parse: {line}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slack:
                raise CheckError(f"{path}: no {check} slack at {corner}")
    for name in ("nets unrouted", "cells", "macros"):
        if name not in counts:
            raise CheckError(f"{path}: no line for {name}")
    if area is None:
        raise CheckError(f"{path}: no core area")
    return slack, counts, area


def count_drc(path):
    return sum(1 for line in read(path) if DRC_LINE.match(line))


def netlist_ports(path):
    """Port bits of the top module, which the netlist writes first."""
    ports = {}
    in_header = False
    with path.open() as netlist:
        for line in netlist:
            if line.startswith("module "):
                in_header = True
            elif not in_header:
                continue
            if match := PORT_LINE.match(line):
                direction, msb, lsb, name = match.groups()
                if msb is None:
                    ports[name] = direction
                else:
                    low, high = sorted((int(msb), int(lsb)))
                    for bit in range(low, high + 1):
                        ports[f"{name}[{bit}]"] = direction
            elif ports and not line.strip().startswith(("input", "output", "inout")):
                break
    if not ports:
        raise CheckError(f"{path}: no ports found")
    return ports


def port_delays(path):
    delays = {}
    for line in read(path):
        if not line.startswith(("set_input_delay", "set_output_delay")):
            continue
        match = DELAY_LINE.match(line)
        if not match:
            raise CheckError(f"{path}: cannot parse: {line}")
        kind, options, braced, plain = match.groups()
        bounds = [bound for bound in ("min", "max") if f"-{bound}" in options.split()]
        for name in (braced or plain).split():
            for bound in bounds or ("min", "max"):
                delays.setdefault(name, set()).add((kind, bound))
    return delays


def unbounded_ports(ports, delays, clocks):
    missing = []
    for name, direction in sorted(ports.items()):
        if name in clocks:
            continue
        kind = "input" if direction == "input" else "output"
        have = delays.get(name, set())
        if {(kind, "min"), (kind, "max")} - have:
            missing.append(name)
    return missing


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: check_layout.py REPORTS_DIR RESULTS_DIR")
    reports, results = Path(sys.argv[1]), Path(sys.argv[2])
    try:
        slack, counts, area = read_figures(reports / "6_figures.rpt")
        drc = count_drc(reports / "5_route_drc.rpt")
        sdc = results / "6_final.sdc"
        clocks = set()
        for line in read(sdc):
            if line.startswith("create_clock"):
                clocks.update(re.findall(r"get_ports \{?(\w+)\}?", line))
        if not clocks:
            raise CheckError(f"{sdc}: no clock on a port")
        missing = unbounded_ports(netlist_ports(results / "6_final.v"), port_delays(sdc), clocks)
    except CheckError as error:
        print(f"layout check: {error}")
        return 1

    print(f"{'corner':8}{'setup WNS':>14}{'setup TNS':>14}{'hold WNS':>14}{'hold TNS':>14}  (ps)")
    for corner in CORNERS:
        figures = [slack[corner, check][part] for check in CHECKS for part in (0, 1)]
        print(f"{corner:8}" + "".join(f"{value:14.2f}" for value in figures))
    print(f"router DRC violations  {drc}")
    print(f"unrouted nets          {counts['nets unrouted']}")
    print(f"cells                  {counts['cells']}")
    print(f"macros                 {counts['macros']}")
    print(f"core area              {area:.1f} um^2")

    failures = []
    for (corner, check), (worst, total) in sorted(slack.items()):
        if worst < 0 or total < 0:
            failures.append(f"negative {check} slack at {corner}")
    if drc:
        failures.append(f"{drc} router DRC violations")
    if counts["nets unrouted"]:
        failures.append(f"{counts['nets unrouted']} unrouted nets")
    if missing:
        failures.append(f"{len(missing)} ports without both a minimum and a maximum delay, "
                        f"such as {missing[0]}")
    for failure in failures:
        print(f"layout check: {failure}")
    print("layout check: " + ("failed" if failures else "passed"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
