#!/usr/bin/env python3
import argparse
import json
import os
import random
import sys

ROOT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..")
sys.path.insert(0, os.path.join(ROOT, "model"))
sys.path.insert(0, os.path.join(ROOT, "dv", "tb", "common"))
from sbt import records as model_records  # noqa: E402
import tb_config  # noqa: E402

FRAME_BYTES = 16
SEGMENT_DATA_FRAMES = 31
MASK64 = (1 << 64) - 1


# STIMULUS
# The bench presents group k at core cycle CYCLE and holds the timebase at
# TIME_BASE plus half the cycle, so the drive log is written here and the
# bench only checks that it drove what the log says.
def regroup(records, generator, groups, bubble_percent, first_cycle):
    """Regroup retire records as a core would, with idle cycles between groups."""
    planned = []
    cycle = first_cycle
    index = 0
    while index < len(records) and len(planned) < groups:
        target = generator.randint(1, model_records.GROUP_INSTRUCTIONS)
        group = []
        instructions = 0
        uninferable = 0
        while index < len(records) and len(group) < model_records.GROUP_RECORDS:
            record = records[index]
            extra = 1 if model_records.uninferable(record.kind) else 0
            if group and (instructions >= target
                          or instructions + record.count > model_records.GROUP_INSTRUCTIONS
                          or uninferable + extra > model_records.GROUP_UNINFERABLE):
                break
            group.append(record)
            instructions += record.count
            uninferable += extra
            index += 1
        planned.append((cycle, group))
        cycle += 1
        while generator.randrange(100) < bubble_percent:
            cycle += 1
    return planned


def stimulus(args):
    with open(args.cfg) as handle:
        settings = json.load(handle)
    fields = dict(tb_config.DEFAULTS)
    fields.update({key: settings[key] for key in tb_config.MODEL_FIELDS if key in settings})

    generator = random.Random(args.seed)
    records = model_records.read_retire(args.retire)
    planned = regroup(records, generator, args.groups, args.bubble_percent, args.first_cycle)
    if len(planned) < args.groups:
        sys.exit(f"error: {args.retire} holds only {len(planned)} groups, {args.groups} asked")

    os.makedirs(args.out_dir, exist_ok=True)
    groups = [model_records.Group(cycle, (args.time_base + cycle // 2) & MASK64, group)
              for cycle, group in planned]
    with open(os.path.join(args.out_dir, f"hart{args.hart}.rec"), "w") as handle:
        model_records.write_groups(groups, handle)

    # Every group is admitted because the FIFO never fills and the groups
    # start long after the enable. The first session after power-on opens
    # with a restart, and the disable or flush after the last group gives
    # the stop marker.
    last_cycle = groups[-1].cycle
    decisions = [(0, "R")] + [(group.cycle, "A") for group in groups] + [(last_cycle + 1, "S")]
    with open(os.path.join(args.out_dir, f"hart{args.hart}.dec"), "w") as handle:
        model_records.write_decisions(decisions, handle)

    plusargs = [
        f"+cfg_hart{args.hart}={tb_config.hart_cfg(fields):x}",
        f"+sync_per={fields['sync_per']}",
        f"+time_base={args.time_base:x}",
        f"+last_cycle{args.hart}={last_cycle}",
    ]
    with open(os.path.join(args.out_dir, f"hart{args.hart}.plusargs"), "w") as handle:
        handle.write("\n".join(plusargs) + "\n")
    instructions = sum(record.count for group in groups for record in group.records)
    print(f"hart {args.hart}: {len(groups)} groups, {sum(len(group.records) for group in groups)} records, "
          f"{instructions} instructions, cycles {groups[0].cycle} to {last_cycle}")


# SINK IMAGE
# The FIFO write stream of hart 0 goes into 512-byte segments as the funnel
# would write them, so that the model's compare reads it as a sink image.
def read_words(path):
    words = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            if len(fields) != 2 or fields[0] not in ("0", "1"):
                sys.exit(f"error: {path}:{number}: expected <entry> <word>")
            try:
                words.append((fields[0] == "1", int(fields[1], 16)))
            except ValueError:
                sys.exit(f"error: {path}:{number}: {fields[1]} is not a hex word")
    return words


def image(args):
    words = read_words(args.words)
    if not words:
        sys.exit(f"error: {args.words} holds no word")
    if len(words) % 2:
        sys.exit(f"error: {len(words)} words end inside a frame")
    data = bytearray()
    for entry, word in words:
        data += word.to_bytes(8, "little")
    # Bit 7 moves even a timestamp's low byte out of its window of 8 counts.
    if args.change_byte:
        data[len(data) // 2] ^= 0x80

    frames = [(bytes(data[offset:offset + FRAME_BYTES]), words[offset // 8][0])
              for offset in range(0, len(data), FRAME_BYTES)]
    while len(frames) % SEGMENT_DATA_FRAMES:
        frames.append((bytes(FRAME_BYTES), True))

    # Index frame: a 4-bit code per data frame (entry flag over hart 0) and
    # the segment sequence number in the top nibble.
    output = bytearray()
    for segment in range(len(frames) // SEGMENT_DATA_FRAMES):
        index = 0
        for slot in range(SEGMENT_DATA_FRAMES):
            frame, entry = frames[segment * SEGMENT_DATA_FRAMES + slot]
            output += frame
            index |= (8 if entry else 0) << (4 * slot)
        index |= (segment & 0xF) << 124
        output += index.to_bytes(FRAME_BYTES, "little")
    with open(args.output, "wb") as handle:
        handle.write(output)
    print(f"{len(words)} words, {len(data)} bytes, {len(output) // 512} segments")


def window(args):
    data = bytearray()
    with open(args.words) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip():
                continue
            try:
                data += int(line, 16).to_bytes(4, "little")
            except (ValueError, OverflowError):
                sys.exit(f"error: {args.words}:{number}: expected one 32-bit hex word")
    if not data or len(data) % 512:
        sys.exit(f"error: {len(data)} bytes read back, not a whole number of segments")
    if args.change_byte:
        data[len(data) // 2] ^= 0x80
    with open(args.output, "wb") as handle:
        handle.write(data)
    print(f"{len(data)} bytes, {len(data) // 512} segments")


def main():
    parser = argparse.ArgumentParser(description="Replay stimulus and sink image of the "
                                     "gate-level encoder run.")
    commands = parser.add_subparsers(dest="command", required=True)

    make = commands.add_parser("stimulus", help="drive log, decision log and plusargs")
    make.add_argument("--retire", required=True)
    make.add_argument("--cfg", required=True)
    make.add_argument("--hart", type=int, default=0)
    make.add_argument("--groups", type=int, required=True)
    make.add_argument("--seed", type=int, default=1)
    make.add_argument("--bubble-percent", type=int, default=15)
    make.add_argument("--first-cycle", type=int, default=64)
    make.add_argument("--time-base", type=lambda text: int(text, 0), default=0x12_ffff_f000)
    make.add_argument("--out-dir", required=True)

    sink = commands.add_parser("image", help="sink image from the FIFO write stream")
    sink.add_argument("--words", required=True)
    sink.add_argument("--change-byte", action="store_true", help="flip bit 7 of the middle byte")
    sink.add_argument("-o", "--output", required=True)

    readback = commands.add_parser("window", help="sink image from the buffer read back over APB")
    readback.add_argument("--words", required=True)
    readback.add_argument("--change-byte", action="store_true", help="flip bit 7 of the middle byte")
    readback.add_argument("-o", "--output", required=True)

    args = parser.parse_args()
    {"stimulus": stimulus, "image": image, "window": window}[args.command](args)


if __name__ == "__main__":
    main()
