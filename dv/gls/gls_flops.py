#!/usr/bin/env python3
import argparse
import gzip
import re
import sys

CELL = re.compile(r"^\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)\s*\{", re.MULTILINE)
PIN = re.compile(r"^\s*pin\s*\(\s*\"?(\w+)\"?\s*\)\s*\{", re.MULTILINE)
DIRECTION = re.compile(r"direction\s*:\s*\"?(\w+)\"?\s*;")
STORAGE = re.compile(r"^\s*(ff|latch)\s*\(", re.MULTILINE)
ASYNC = re.compile(r"^\s*(clear|preset)\s*:", re.MULTILINE)
# A synthesized netlist opens the pin list on a line of its own, and a
# routed one puts the first pin on the instance's line.
INSTANCE = re.compile(r"^\s*([\w$]+)\s+(\\\S+|[\w$]+)\s*\((\s*$|\s*\.)")


def open_text(path):
    return gzip.open(path, "rt") if path.endswith(".gz") else open(path)


# LIBERTY
def reset_cells(paths):
    """Cells whose storage has a clear or preset, each with its output pins."""
    cells = {}
    for path in paths:
        with open_text(path) as handle:
            text = handle.read()
        starts = [(match.start(), match.group(1)) for match in CELL.finditer(text)]
        for number, (start, name) in enumerate(starts):
            end = starts[number + 1][0] if number + 1 < len(starts) else len(text)
            body = text[start:end]
            storage = STORAGE.search(body)
            if not storage or not ASYNC.search(body, storage.end()):
                continue
            outputs = []
            for pin in PIN.finditer(body):
                direction = DIRECTION.search(body, pin.end())
                if direction and direction.group(1) == "output":
                    outputs.append(pin.group(1))
            if not outputs:
                sys.exit(f"error: {path}: reset cell {name} has no output pin")
            cells[name] = outputs
    if not cells:
        sys.exit("error: no cell with an asynchronous clear or preset in " + " ".join(paths))
    return cells


# NETLIST
def reset_instances(path, cells):
    found = []
    module = None
    with open_text(path) as handle:
        for line in handle:
            if line.startswith("module "):
                if module is not None:
                    sys.exit(f"error: {path} holds more than one module, flatten it first")
                module = line.split()[1].split("(")[0]
                continue
            match = INSTANCE.match(line)
            if match and match.group(1) in cells:
                found.append((match.group(1), match.group(2)))
    return found


def main():
    parser = argparse.ArgumentParser(
        description="Write the reset check of the gate-level bench: every flop of the "
        "netlist whose cell has an asynchronous clear or preset.")
    parser.add_argument("--liberty", nargs="+", required=True)
    parser.add_argument("--netlist", nargs="+", required=True)
    parser.add_argument("--scope", nargs="+", default=["dut"],
                        help="instance path of each netlist")
    parser.add_argument("--name", nargs="+", help="unit name of each netlist, for the counts")
    parser.add_argument("--counts", help="file for the count of each unit, one a line")
    parser.add_argument("--split", nargs="+", default=[], metavar="INSTANCE=NAME",
                        help="in a flattened netlist, count the flops under INSTANCE as unit NAME")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()
    if len(args.scope) != len(args.netlist):
        sys.exit("error: give one --scope for each --netlist")
    names = args.name or args.scope
    if len(names) != len(args.netlist):
        sys.exit("error: give one --name for each --netlist")
    split = dict(entry.partition("=")[::2] for entry in args.split)
    if not all(split.values()):
        sys.exit("error: give each --split as INSTANCE=NAME")

    cells = reset_cells(args.liberty)
    instances = []
    counts = {unit: 0 for unit in split.values()}
    for path, scope, name in zip(args.netlist, args.scope, names):
        found = reset_instances(path, cells)
        if not found:
            sys.exit(f"error: no flop with a reset pin in {path}")
        instances += [(cell, instance, scope) for cell, instance in found]
        for _, instance in found:
            unit = split.get(instance.lstrip("\\").split(".")[0], name)
            counts[unit] = counts.get(unit, 0) + 1

    # An escaped name ends at white space, so the pin follows after a blank.
    lines = ["task check_reset_flops;", "  begin", f"    reset_flops = {len(instances)};",
             "    unknown_flops = 0;"]
    for cell, instance, scope in instances:
        name = instance[1:] if instance.startswith("\\") else instance
        for pin in cells[cell]:
            lines += [
                f"    if ({scope}.{instance} .{pin} !== 1'b0 "
                f"&& {scope}.{instance} .{pin} !== 1'b1) begin",
                "      unknown_flops = unknown_flops + 1;",
                f"      if (unknown_flops <= 10) $display(\"flop unknown: %0s\", "
                f"\"{scope}.{name}.{pin}\");",
                "    end",
            ]
    lines += ["  end", "endtask"]
    with open(args.output, "w") as handle:
        handle.write("// Generated by dv/gls/gls_flops.py from the netlist and Liberty files.\n")
        handle.write("\n".join(lines) + "\n")
    if args.counts:
        with open(args.counts, "w") as handle:
            handle.writelines(f"{name} {count}\n" for name, count in counts.items())
    print(f"{len(instances)} flops with a reset pin ("
          + ", ".join(f"{name} {count}" for name, count in counts.items()) + "), cells "
          + ", ".join(sorted({cell for cell, _, _ in instances})))


if __name__ == "__main__":
    main()
