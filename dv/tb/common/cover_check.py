#!/usr/bin/env python3
import argparse
import os
import re
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..",
                                "model"))
from sbt import config, decoder, encoder, sink  # noqa: E402

COMMIT_PC = re.compile(r"core\s+\d+:\s+\d\s+0x([0-9a-fA-F]+)")
LISTED_PC = re.compile(r"^([0-9a-fA-F]{16})$")


def check_listing(listing, window, exact):
    with open(window) as handle:
        expected = [int(match.group(1), 16) for match in map(COMMIT_PC.match, handle) if match]
    decoded = []
    gaps = 0
    with open(listing) as handle:
        for line in handle:
            line = line.strip()
            match = LISTED_PC.match(line)
            if match:
                decoded.append(int(match.group(1), 16))
            elif line.startswith("gap") and decoded:
                gaps += 1
    if not expected or not decoded:
        return f"FAIL: {len(expected)} PCs traced, {len(decoded)} decoded"

    if decoded[-1] != expected[-1]:
        return f"FAIL: last decoded PC {decoded[-1]:016x}, last retired {expected[-1]:016x}"
    if exact and decoded != expected:
        first = next((i for i, pair in enumerate(zip(decoded, expected)) if pair[0] != pair[1]),
                     min(len(decoded), len(expected)))
        return (f"FAIL: {len(decoded)} PCs decoded against {len(expected)} traced, "
                f"first difference at PC number {first}")
    print(f"PASS: {len(decoded)} PCs decoded, {len(expected)} traced, last {expected[-1]:016x}, "
          f"{gaps} gap lines")
    return None


def check_periodic(trace, hart, cfg_path, needed):
    """Count the periodic SYNCs of one hart's stream, each at least SYNC_PER packets
    after the aligned SYNC before it."""
    period = config.load(cfg_path).sync_per
    with open(trace, "rb") as handle:
        data, _ = sink.hart_stream(handle.read(), hart)
    try:
        packets = list(decoder.scan_packets(data))
    except decoder.DecodeError as error:
        return f"FAIL: hart {hart} stream does not parse: {error}"

    spacings = []
    since_aligned = None
    for offset, _, packet_type in packets:
        reason = data[offset] >> 4
        if packet_type == encoder.SYNC and reason in encoder.ALIGNED_REASONS:
            if reason == encoder.PERIODIC:
                spacings.append(since_aligned)
            since_aligned = 0
        elif since_aligned is not None:
            since_aligned += 1

    short = [spacing for spacing in spacings if spacing is None or spacing < period]
    if short:
        return (f"FAIL: hart {hart}, a periodic SYNC {short[0]} packets after the aligned SYNC "
                f"before it, SYNC_PER {period}")
    if len(spacings) < needed:
        return (f"FAIL: hart {hart}, {len(spacings)} periodic SYNCs in {len(packets)} packets, "
                f"fewer than {needed} at SYNC_PER {period}")
    print(f"PASS: hart {hart}, {len(spacings)} periodic SYNCs in {len(packets)} packets at "
          f"SYNC_PER {period}, at {', '.join(map(str, spacings))} packets after the aligned "
          "SYNC before each")
    return None


def main():
    parser = argparse.ArgumentParser(
        description="Hold a decode listing against the commit log window that was traced, or "
                    "count the periodic SYNCs of a hart's stream in a sink image.")
    parser.add_argument("--listing", help="output of the model's decode")
    parser.add_argument("--window", help="commit log of the admitted groups")
    parser.add_argument("--exact", action="store_true",
                        help="every traced PC must be decoded, with no gap")
    parser.add_argument("--trace", help="sink image whose periodic SYNCs are counted")
    parser.add_argument("--hart", type=int, default=0, help="hart of --trace (default 0)")
    parser.add_argument("--cfg", help="hart configuration (JSON), for SYNC_PER")
    parser.add_argument("--periodic", type=int, metavar="COUNT",
                        help="fewest periodic SYNCs in the stream. A jump count that reaches "
                             "its limit also schedules one, so use this only where no block "
                             "run holds that many direct jumps")
    args = parser.parse_args()

    listing = args.listing or args.window
    periodic = args.trace or args.periodic is not None
    if listing and not (args.listing and args.window):
        parser.error("--listing and --window go together")
    if periodic and not (args.trace and args.cfg and args.periodic is not None):
        parser.error("--trace, --cfg and --periodic go together")
    if not listing and not periodic:
        parser.error("give --listing and --window, or --trace, --cfg and --periodic")

    problems = []
    if listing:
        problems.append(check_listing(args.listing, args.window, args.exact))
    if periodic:
        problems.append(check_periodic(args.trace, args.hart, args.cfg, args.periodic))
    problems = [problem for problem in problems if problem]
    if problems:
        sys.exit("\n".join(problems))


if __name__ == "__main__":
    main()
