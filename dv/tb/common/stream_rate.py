#!/usr/bin/env python3
import argparse
import sys


def driven_cycles(path):
    first = None
    last = None
    groups = 0
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if fields and fields[0] == "G":
                cycle = int(fields[1])
                first = cycle if first is None else first
                last = cycle
                groups += 1
    if first is None:
        sys.exit(f"{path}: no groups")
    return last - first + 1, groups


def main():
    parser = argparse.ArgumentParser(
        description="Bytes a core cycle of the model's streams over the cycles the groups were driven.")
    parser.add_argument("--records", nargs="+", required=True, help="drive logs, hart 0 first")
    parser.add_argument("--streams", nargs="+", required=True, help="model streams, hart 0 first")
    parser.add_argument("--core-mhz", type=float, default=600.0)
    parser.add_argument("--min-rate", type=float, default=0.0,
                        help="bytes a cycle below which a hart fails")
    args = parser.parse_args()
    if len(args.records) != len(args.streams):
        sys.exit("one stream is needed for every drive log")

    total = 0.0
    slow = []
    print(f"{'hart':>4} {'groups':>8} {'cycles':>8} {'bytes':>8} {'bytes/cycle':>11} {'GB/s':>6}")
    for hart, (records, stream) in enumerate(zip(args.records, args.streams)):
        cycles, groups = driven_cycles(records)
        with open(stream, "rb") as handle:
            size = len(handle.read())
        rate = size / cycles
        gigabytes = rate * args.core_mhz / 1000.0
        total += gigabytes
        print(f"{hart:>4} {groups:>8} {cycles:>8} {size:>8} {rate:>11.3f} {gigabytes:>6.3f}")
        if rate < args.min_rate:
            slow.append(hart)
    print(f"total {total:.3f} GB/s at {args.core_mhz:.1f} MHz")
    if slow:
        print(f"FAIL: harts {slow} below {args.min_rate} bytes a cycle")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
