#!/usr/bin/env python3
import re
import sys

MODULE = re.compile(r"\s*module\s+(\\\S+\s|[\w$]+)")
INSTANCE = re.compile(r"(\s*)(\\\S+\s|[\w$]+)(\s+)(\\\S+\s|[\w$]+)\s*\(")
END = re.compile(r"\s*endmodule\b")


# A kept module is written once per set of parameters (name__HASH) and once
# per instance built in place (name$1), so both tails are dropped to find the
# module of the text.
def source_module(name):
    return re.sub(r"(__[0-9a-f]+)?(\$\w+)?$", "", name.strip().lstrip("\\"))


def main():
    if len(sys.argv) < 5:
        print("usage: box_netlist.py NETLIST REFERENCE OUTPUT MODULE..")
        sys.exit(2)
    netlist_path, reference_path, output_path = sys.argv[1:4]
    boxed = set(sys.argv[4:])

    # Boxes of the reference, by instance
    with open(reference_path + ".boxes") as boxes:
        box_types = {match.group(1).strip() for match in map(MODULE.match, boxes) if match}
    box_of_instance = {}
    with open(reference_path) as reference:
        for line in reference:
            match = INSTANCE.match(line)
            if match and match.group(2).strip() in box_types:
                box_of_instance[match.group(4).strip()] = match.group(2).strip()

    # Kept modules of the netlist to box
    with open(netlist_path) as netlist:
        kept = {
            match.group(1).strip()
            for match in map(MODULE.match, netlist)
            if match and source_module(match.group(1)) in boxed
        }

    # Copy without their bodies, instances renamed
    renamed = []
    missing = []
    with open(netlist_path) as netlist, open(output_path, "w") as output:
        skipping = False
        for line in netlist:
            match = MODULE.match(line)
            if match and match.group(1).strip() in kept:
                skipping = True
            if skipping:
                skipping = not END.match(line)
                continue
            match = INSTANCE.match(line)
            if match and match.group(2).strip() in kept:
                instance = match.group(4).strip()
                box = box_of_instance.get(instance)
                if box is None:
                    missing.append(instance)
                else:
                    line = match.group(1) + box + line[match.end(2):]
                    renamed.append((instance, box))
            output.write(line)

    for instance, box in renamed:
        print(f"box {box} {instance}")
    for instance in missing:
        print(f"missing {instance}: the reference has no box of that name")
    unused = set(box_of_instance) - {instance for instance, _ in renamed}
    for instance in sorted(unused):
        print(f"missing {instance}: the netlist keeps no module there")
    print(f"{len(kept)} modules and {len(renamed)} instances boxed")
    sys.exit(1 if missing or unused or not renamed else 0)


if __name__ == "__main__":
    main()
