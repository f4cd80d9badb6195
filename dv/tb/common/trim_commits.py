#!/usr/bin/env python3
import argparse
import sys


def read_groups(path):
    groups = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "G":
                groups.append([int(fields[1]), 0])
            elif fields[0] == "R" and groups:
                groups[-1][1] += int(fields[2])
    return groups


def read_decisions(path):
    decided = {}
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 2 and fields[1] in "ADN":
                decided[int(fields[0])] = fields[1]
    return decided


def main():
    parser = argparse.ArgumentParser(
        description="Cut a commit log to the instructions of the admitted groups.")
    parser.add_argument("--records", required=True, help="drive log of the hart")
    parser.add_argument("--decisions", required=True, help="ingress decision log of the hart")
    parser.add_argument("--commits", required=True, help="full commit log of the program")
    parser.add_argument("--skip", type=int, default=0,
                        help="instructions driven before the drive log began")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    groups = read_groups(args.records)
    decided = read_decisions(args.decisions)
    if not groups or not decided:
        sys.exit("no groups or no decisions")

    # A group is decided a fixed number of cycles after it is presented.
    latency = min(decided) - groups[0][0]
    first = None
    last = None
    position = args.skip
    missing = 0
    for cycle, count in groups:
        code = decided.get(cycle + latency)
        if code is None:
            missing += 1
        elif code == "A" and count > 0:
            if first is None:
                first = position
            last = position + count
        position += count
    if first is None:
        sys.exit("no admitted group holds an instruction")

    with open(args.commits) as handle:
        lines = [line for line in handle if line.strip()]
    if last > len(lines):
        sys.exit(f"drive log covers {last} instructions, commit log holds {len(lines)}")
    with open(args.output, "w") as handle:
        handle.writelines(lines[first:last])
    print(f"instructions {first} to {last} of {len(lines)}, decision latency {latency} cycles, "
          f"{missing} groups without a decision")


if __name__ == "__main__":
    main()
