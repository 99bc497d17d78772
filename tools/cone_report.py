#!/usr/bin/env python3
import re
import sys

RULES = {
    "sbox": ["layer1", "layer2"],
    "round": ["layer1", "layer2_state", "layer2_key"],
    "pipe": ["recombine"],
    "core": [],
}

# Suites that also hold the entry rule, with the key and block bits that
# every run must see.
ENTRY = {"pipe": (128, 128), "core": (128, 128)}

SUITE = re.compile(r"suite (\w+) top (\S+) netlist (\S+)$")
CHECK = re.compile(
    r"check (\w+) (\S+) share (\d+) starts (\d+) seen (\S+) missing (\S+) forbidden (\d+)$"
)
FORBIDDEN = re.compile(r"forbidden (\w+) (\S+) (\S+)$")
NODATA = re.compile(r"nodata (\w+) (\S+)$")
RULE = re.compile(r"rule (\w+) kind (apart|only) registers (\d+) expected (\d+) violations (\d+)$")
MIXED = re.compile(r"mixed entry (\S+) key (\d+) block (\d+)$")
INPUTS = re.compile(
    r"inputs entry endpoints (\d+) key_ends (\d+) block_ends (\d+)"
    r" key_bits (\d+) of (\d+) block_bits (\d+) of (\d+) violations (\d+)$"
)
END = re.compile(r"end (pass|fail)$")


# Exit 0 if every rule of the suite held, 1 if the report is complete and
# shows a violation, and 2 if it cannot be judged (no report, an unparsed line,
# a rule missing or empty, a cone without starts, an entry rule that saw no
# key or no block bit, or a run that ended in an error). make cone-bug passes
# on 1 alone.
def unusable(message):
    print(f"cone: {message}")
    sys.exit(2)


def main():
    if len(sys.argv) != 5:
        unusable("usage: cone_report.py SUITE REPORT LOG EXIT")
    suite, report_path, log_path, exit_code = sys.argv[1:]
    if suite not in RULES:
        unusable(f"unknown suite {suite}")

    try:
        with open(log_path, encoding="utf-8") as log:
            errors = [line.rstrip() for line in log if line.startswith("ERROR")]
    except OSError:
        unusable(f"no log at {log_path}")
    if errors:
        unusable(f"{suite}: the run ended in an error: {errors[0]}")

    try:
        with open(report_path, encoding="utf-8") as report:
            lines = [line.rstrip("\n") for line in report]
    except OSError:
        unusable(f"no report at {report_path}")

    if not lines or not SUITE.match(lines[0]) or SUITE.match(lines[0]).group(1) != suite:
        unusable(f"{suite}: the report does not begin with its suite")

    checks = {}
    rules = {}
    violations = []
    sightings = 0
    mixed = []
    entry = None
    ending = None
    for number, line in enumerate(lines[1:], start=2):
        if ending is not None:
            unusable(f"{suite}: line {number} after the end: {line}")
        if match := CHECK.match(line):
            name, register, _, starts, _, missing, forbidden = match.groups()
            checks[name] = checks.get(name, 0) + 1
            if int(starts) == 0:
                unusable(f"{suite}: empty cone of {register}")
            if missing != "none" or int(forbidden):
                violations.append(f"{name} {register} missing {missing} forbidden {forbidden}")
        elif match := FORBIDDEN.match(line):
            name, register, source = match.groups()
            sightings += 1
            if sightings <= 10:
                print(f"cone: {suite} {name}: {register} sees {source}")
        elif match := NODATA.match(line):
            unusable(f"{suite}: no data pin on {match.group(2)}")
        elif match := RULE.match(line):
            name, _, registers, expected, count = match.groups()
            rules[name] = (int(registers), int(expected), int(count))
        elif match := MIXED.match(line):
            mixed.append(f"{match.group(1)} sees {match.group(2)} key and {match.group(3)} block bits")
        elif match := INPUTS.match(line):
            if entry is not None:
                unusable(f"{suite}: a second entry summary at line {number}")
            entry = tuple(int(value) for value in match.groups())
        elif match := END.match(line):
            ending = match.group(1)
        else:
            unusable(f"{suite}: unparsed line {number}: {line}")

    if ending is None:
        unusable(f"{suite}: the report has no end line")
    for name in RULES[suite]:
        if name not in rules:
            unusable(f"{suite}: rule {name} is missing")
        registers, expected, count = rules[name]
        if registers == 0 or registers != expected or checks.get(name, 0) != registers:
            unusable(f"{suite}: rule {name} found {registers} registers of {expected}")
        print(f"cone: {suite} {name}: {registers} registers, {count} violations")

    entry_failed = False
    if suite in ENTRY:
        if entry is None:
            unusable(f"{suite}: the entry rule is missing")
        endpoints, key_ends, block_ends, key_bits, key_width, block_bits, block_width, count = entry
        if (key_width, block_width) != ENTRY[suite]:
            unusable(f"{suite}: the entry rule expects {key_width} key and {block_width} block bits")
        if not endpoints or not key_ends or not block_ends:
            unusable(f"{suite}: the entry rule found {key_ends} key and {block_ends} block"
                     f" cones of {endpoints} endpoints")
        if key_bits != key_width or block_bits != block_width:
            unusable(f"{suite}: the entry rule saw {key_bits} of {key_width} key and"
                     f" {block_bits} of {block_width} block bits")
        if count != len(mixed):
            unusable(f"{suite}: the entry rule counts {count} violations and lists {len(mixed)}")
        print(f"cone: {suite} entry: {endpoints} endpoints, {key_ends} see key bits"
              f" ({key_bits} of {key_width}), {block_ends} see block bits"
              f" ({block_bits} of {block_width}), {count} see both")
        entry_failed = count > 0
    elif entry is not None or mixed:
        unusable(f"{suite}: the report holds an entry rule that the suite lacks")

    failed = bool(violations) or entry_failed or any(rules[name][2] for name in RULES[suite])
    if failed != (ending == "fail") or failed != (exit_code != "0"):
        unusable(f"{suite}: the report ends {ending} and the run exited {exit_code}")
    if failed:
        for violation in violations[:10]:
            print(f"cone: {suite} violation: {violation}")
        for violation in mixed[:10]:
            print(f"cone: {suite} entry violation: {violation}")
        entry_note = f", {len(mixed)} endpoints with key and block bits" if suite in ENTRY else ""
        print(f"cone: {suite} fails, {len(violations)} registers in violation,"
              f" {sightings} forbidden starts{entry_note}")
        sys.exit(1)
    print(f"cone: {suite} passes")


if __name__ == "__main__":
    main()
