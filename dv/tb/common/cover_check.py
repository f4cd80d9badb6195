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
SHOWN_PACKETS = 8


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


def check_data_only(trace, hart, needed):
    """Hold one hart's stream to an opening SYNC, data packets and one JCOUNT, and a STOP."""
    with open(trace, "rb") as handle:
        data, _ = sink.hart_stream(handle.read(), hart)
    try:
        types = [packet_type for _, _, packet_type in decoder.scan_packets(data)]
    except decoder.DecodeError as error:
        return f"FAIL: hart {hart} stream does not parse: {error}"
    if len(types) < 2 or types[0] != encoder.SYNC or types[-1] != encoder.STOP:
        first = encoder.PACKET_NAMES[types[0]] if types else "none"
        last = encoder.PACKET_NAMES[types[-1]] if types else "none"
        return (f"FAIL: hart {hart}, {len(types)} packets from {first} to {last}, expected a "
                "SYNC first and a STOP last")

    inside = types[1:-1]
    others = [encoder.PACKET_NAMES[packet_type] for packet_type in inside
              if packet_type not in encoder.DATA_TYPES]
    if others != ["JCOUNT"]:
        shown = " ".join(others[:SHOWN_PACKETS]) or "none"
        if len(others) > SHOWN_PACKETS:
            shown += f" and {len(others) - SHOWN_PACKETS} more"
        return (f"FAIL: hart {hart}, {len(others)} packets besides the data packets between the "
                f"SYNC and the STOP ({shown}), expected one JCOUNT")
    count = len(inside) - 1
    if count < needed:
        return f"FAIL: hart {hart}, {count} data packets, fewer than {needed}"
    print(f"PASS: hart {hart}, SYNC, {count} data packets and a JCOUNT, then STOP")
    return None


def main():
    parser = argparse.ArgumentParser(
        description="Hold a decode listing against the commit log window that was traced, "
                    "count the periodic SYNCs of a hart's stream in a sink image, or check that "
                    "the stream holds only data packets between its SYNC and its STOP.")
    parser.add_argument("--listing", help="output of the model's decode")
    parser.add_argument("--window", help="commit log of the admitted groups")
    parser.add_argument("--exact", action="store_true",
                        help="every traced PC must be decoded, with no gap")
    parser.add_argument("--trace", help="sink image for --periodic or --data-only")
    parser.add_argument("--hart", type=int, default=0, help="hart of --trace (default 0)")
    parser.add_argument("--cfg", help="hart configuration (JSON), for SYNC_PER")
    parser.add_argument("--periodic", type=int, metavar="COUNT",
                        help="fewest periodic SYNCs in the stream. A jump count that reaches "
                             "its limit also schedules one, so use this only where no block "
                             "run holds that many direct jumps")
    parser.add_argument("--data-only", type=int, metavar="COUNT",
                        help="fewest data packets in a stream that must be one SYNC, then data "
                             "packets and one JCOUNT, then a STOP")
    args = parser.parse_args()

    listing = args.listing or args.window
    periodic = args.cfg or args.periodic is not None
    data_only = args.data_only is not None
    if listing and not (args.listing and args.window):
        parser.error("--listing and --window go together")
    if periodic and not (args.trace and args.cfg and args.periodic is not None):
        parser.error("--trace, --cfg and --periodic go together")
    if data_only and not args.trace:
        parser.error("--data-only needs --trace")
    if args.trace and not (periodic or data_only):
        parser.error("--trace needs --periodic or --data-only")
    if not listing and not periodic and not data_only:
        parser.error("give --listing and --window, --trace, --cfg and --periodic, or --trace "
                     "and --data-only")

    problems = []
    if listing:
        problems.append(check_listing(args.listing, args.window, args.exact))
    if periodic:
        problems.append(check_periodic(args.trace, args.hart, args.cfg, args.periodic))
    if data_only:
        problems.append(check_data_only(args.trace, args.hart, args.data_only))
    problems = [problem for problem in problems if problem]
    if problems:
        sys.exit("\n".join(problems))


if __name__ == "__main__":
    main()
