#!/usr/bin/env python3

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
COUNTS = ("nets unrouted", "cells", "hold buffers", "macros")
NUMBER = r"(-?\d+(?:\.\d+)?(?:e[+-]?\d+)?)"

SLACK_LINE = re.compile(rf"slack (\w+) (setup|hold) worst {NUMBER} total {NUMBER}$")
COUNT_LINE = re.compile(r"(nets unrouted|cells|hold buffers|macros) (\d+)$")
AREA_LINE = re.compile(r"core area (\d+(?:\.\d+)?)$")
WALL_LINE = re.compile(r"wall (\d+)$")
HOLD_KIND_LINE = re.compile(rf"hold (\S+) to (\S+) count (\d+) worst {NUMBER}$")
HOLD_TOTAL_LINE = re.compile(rf"hold before repair at (\w+) count (\d+) worst {NUMBER}$")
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
    for name in COUNTS:
        if name not in counts:
            raise CheckError(f"{path}: no line for {name}")
    if area is None:
        raise CheckError(f"{path}: no core area")
    return slack, counts, area


def read_wall(path):
    seconds = None
    for line in read(path):
        if match := WALL_LINE.match(line.strip()):
            seconds = int(match[1])
        elif line.strip():
            raise CheckError(f"{path}: cannot parse: {line}")
    if seconds is None:
        raise CheckError(f"{path}: no wall time")
    return seconds


def read_hold_kinds(path):
    kinds = []
    total = None
    for line in read(path):
        line = line.strip()
        if not line:
            continue
        if match := HOLD_KIND_LINE.match(line):
            kinds.append((match[1], match[2], int(match[3]), float(match[4])))
        elif match := HOLD_TOTAL_LINE.match(line):
            total = (match[1], int(match[2]), float(match[3]))
        else:
            raise CheckError(f"{path}: cannot parse: {line}")
    if total is None:
        raise CheckError(f"{path}: no total line")
    if sum(kind[2] for kind in kinds) != total[1]:
        raise CheckError(f"{path}: the kinds do not add up to the total")
    return total, kinds


def count_drc(path):
    return sum(1 for line in read(path) if DRC_LINE.match(line))


def netlist_ports(path):
    """Port bits of the top module, which the netlist writes first."""
    ports = {}
    in_header = False
    if not path.is_file():
        raise CheckError(f"missing netlist {path}")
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


def check_run(reports, results):
    slack, counts, area = read_figures(reports / "6_figures.rpt")
    run = {
        "slack": slack,
        "counts": counts,
        "area": area,
        "drc": count_drc(reports / "5_route_drc.rpt"),
        "wall": read_wall(reports / "6_wall.rpt"),
        "hold": read_hold_kinds(reports / "4_hold_kinds.rpt"),
    }
    sdc = results / "6_final.sdc"
    clocks = set()
    for line in read(sdc):
        if line.startswith("create_clock"):
            clocks.update(re.findall(r"get_ports \{?(\w+)\}?", line))
    if not clocks:
        raise CheckError(f"{sdc}: no clock on a port")
    run["unbounded"] = unbounded_ports(netlist_ports(results / "6_final.v"),
                                       port_delays(sdc), clocks)

    failures = []
    for (corner, check), (worst, total) in sorted(slack.items()):
        if worst < 0 or total < 0:
            failures.append(f"negative {check} slack at {corner}")
    if run["drc"]:
        failures.append(f"{run['drc']} router DRC violations")
    if counts["nets unrouted"]:
        failures.append(f"{counts['nets unrouted']} unrouted nets")
    if run["unbounded"]:
        failures.append(f"{len(run['unbounded'])} ports without both a minimum and a maximum "
                        f"delay, such as {run['unbounded'][0]}")
    run["failures"] = failures
    return run


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--run", nargs=3, action="append", required=True,
                        metavar=("NAME", "REPORTS", "RESULTS"))
    args = parser.parse_args()

    runs = {}
    for name, reports, results in args.run:
        try:
            runs[name] = check_run(Path(reports), Path(results))
        except CheckError as error:
            runs[name] = {"error": str(error)}

    # FIGURES PER RUN
    columns = ["setup WC", "TNS", "hold WC", "TNS", "setup BC", "TNS", "hold BC", "TNS"]
    print(f"{'run':11}" + "".join(f"{column:>10}" for column in columns)
          + f"{'DRC':>6}{'unrouted':>9}{'cells':>9}{'hold buf':>9}{'macros':>7}"
          + f"{'core um^2':>11}{'wall s':>8}")
    for name, run in runs.items():
        if "error" in run:
            print(f"{name:11}  no figures")
            continue
        slack, counts = run["slack"], run["counts"]
        figures = [slack[corner, check][part]
                   for corner in CORNERS for check in CHECKS for part in (0, 1)]
        print(f"{name:11}" + "".join(f"{value:10.2f}" for value in figures)
              + f"{run['drc']:6d}{counts['nets unrouted']:9d}{counts['cells']:9d}"
              + f"{counts['hold buffers']:9d}{counts['macros']:7d}{run['area']:11.1f}"
              + f"{run['wall']:8d}")

    # HOLD BEFORE REPAIR
    print()
    print(f"{'run':11}{'hold misses before repair':28}{'count':>8}{'worst ps':>10}")
    for name, run in runs.items():
        if "error" in run:
            continue
        (corner, count, worst), kinds = run["hold"]
        print(f"{name:11}{'all, at ' + corner:28}{count:8d}{worst:10.2f}")
        for start, end, kind_count, kind_worst in kinds:
            print(f"{'':11}{start + ' to ' + end:28}{kind_count:8d}{kind_worst:10.2f}")

    status = 0
    for name, run in runs.items():
        for failure in [run["error"]] if "error" in run else run["failures"]:
            print(f"layout check: {name}: {failure}")
            status = 1
    print("layout check: " + ("failed" if status else "passed")
          + f" ({len(runs)} runs)")
    return status


if __name__ == "__main__":
    sys.exit(main())
