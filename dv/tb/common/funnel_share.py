#!/usr/bin/env python3
import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..",
                                "model"))
from sbt.encoder import FRAME_BYTES  # noqa: E402
from sbt.sink import DATA_FRAMES, ENTRY_FLAG, HART_MASK, SEGMENT_BYTES  # noqa: E402

HARTS = 8
WEIGHT_BITS = 4


def data_frames(image):
    """Hart of every data frame in sink order, filler frames left out."""
    if len(image) % SEGMENT_BYTES:
        sys.exit(f"image of {len(image)} bytes is not a whole number of segments")
    harts = []
    for base in range(0, len(image), SEGMENT_BYTES):
        index = int.from_bytes(image[base + DATA_FRAMES * FRAME_BYTES:base + SEGMENT_BYTES],
                               "little")
        for slot in range(DATA_FRAMES):
            code = index >> 4 * slot & 0xF
            first = image[base + slot * FRAME_BYTES]
            if code & ENTRY_FLAG and first == 0:
                continue
            harts.append(code & HART_MASK)
    return harts


def main():
    parser = argparse.ArgumentParser(
        description="Share of each hart's frames over the middle half of a sink image, "
                    "against FUNNEL_WEIGHT.")
    parser.add_argument("--trace", required=True, help="sink image, not wrapped")
    parser.add_argument("--harts", type=lambda text: int(text, 0), required=True,
                        help="mask of the enabled harts, all of them kept busy")
    parser.add_argument("--weights", type=lambda text: int(text, 0), required=True,
                        help="FUNNEL_WEIGHT")
    parser.add_argument("--tolerance", type=float, default=2.0,
                        help="largest difference from the expected share, in percentage points")
    parser.add_argument("--min-frames", type=int, default=2000,
                        help="fewest data frames in the middle half")
    args = parser.parse_args()

    with open(args.trace, "rb") as handle:
        harts = data_frames(handle.read())
    middle = harts[len(harts) // 4:3 * len(harts) // 4]
    enabled = [hart for hart in range(HARTS) if args.harts >> hart & 1]
    frames_per_round = {hart: (args.weights >> WEIGHT_BITS * hart & 0xF) + 1 for hart in enabled}
    round_frames = sum(frames_per_round.values())

    failed = []
    print(f"{len(harts)} data frames, {len(middle)} in the middle half")
    print(f"{'hart':>4} {'frames':>7} {'share':>7} {'expected':>8}")
    for hart in range(HARTS):
        count = middle.count(hart)
        share = 100.0 * count / len(middle) if middle else 0.0
        expected = 100.0 * frames_per_round.get(hart, 0) / round_frames
        print(f"{hart:>4} {count:>7} {share:>6.2f}% {expected:>7.2f}%")
        if abs(share - expected) > args.tolerance:
            failed.append(hart)
    if len(middle) < args.min_frames:
        print(f"FAIL: {len(middle)} frames in the middle half, fewer than {args.min_frames}")
        return 1
    if failed:
        print(f"FAIL: harts {failed} differ from their share by more than "
              f"{args.tolerance} percentage points")
        return 1
    print(f"PASS: every share within {args.tolerance} percentage points")
    return 0


if __name__ == "__main__":
    sys.exit(main())
