#!/usr/bin/env python3
import argparse
import re
import sys

COMMIT_PC = re.compile(r"core\s+\d+:\s+\d\s+0x([0-9a-fA-F]+)")
LISTED_PC = re.compile(r"^([0-9a-fA-F]{16})$")


def main():
    parser = argparse.ArgumentParser(
        description="Hold a decode listing against the commit log window that was traced.")
    parser.add_argument("--listing", required=True, help="output of the model's decode")
    parser.add_argument("--window", required=True, help="commit log of the admitted groups")
    parser.add_argument("--exact", action="store_true",
                        help="every traced PC must be decoded, with no gap")
    args = parser.parse_args()

    with open(args.window) as handle:
        expected = [int(match.group(1), 16) for match in map(COMMIT_PC.match, handle) if match]
    decoded = []
    gaps = 0
    with open(args.listing) as handle:
        for line in handle:
            line = line.strip()
            match = LISTED_PC.match(line)
            if match:
                decoded.append(int(match.group(1), 16))
            elif line.startswith("gap") and decoded:
                gaps += 1
    if not expected or not decoded:
        sys.exit(f"FAIL: {len(expected)} PCs traced, {len(decoded)} decoded")

    if decoded[-1] != expected[-1]:
        sys.exit(f"FAIL: last decoded PC {decoded[-1]:016x}, last retired {expected[-1]:016x}")
    if args.exact:
        if decoded != expected:
            first = next((i for i, pair in enumerate(zip(decoded, expected))
                          if pair[0] != pair[1]), min(len(decoded), len(expected)))
            sys.exit(f"FAIL: {len(decoded)} PCs decoded against {len(expected)} traced, "
                     f"first difference at PC number {first}")
    print(f"PASS: {len(decoded)} PCs decoded, {len(expected)} traced, last {expected[-1]:016x}, "
          f"{gaps} gap lines")


if __name__ == "__main__":
    main()
