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
        memory = 0
        while index < len(records) and len(group) < model_records.GROUP_RECORDS:
            record = records[index]
            extra = 1 if model_records.uninferable(record.kind) else 0
            if group and (instructions >= target
                          or instructions + record.count > model_records.GROUP_INSTRUCTIONS
                          or uninferable + extra > model_records.GROUP_UNINFERABLE
                          or memory + len(record.memory) > model_records.GROUP_MEMORY):
                break
            group.append(record)
            instructions += record.count
            uninferable += extra
            memory += len(record.memory)
            index += 1
        planned.append((cycle, group))
        cycle += 1
        while generator.randrange(100) < bubble_percent:
            cycle += 1
    return planned


# Only the model's fields, the data trace fields and STALL_EN can be set,
# since the bench drives the other registers of the hart with fixed values.
SETTABLE = tb_config.MODEL_FIELDS + tb_config.DATA_FIELDS + ("stall_en",)


def settings_of(args):
    with open(args.cfg) as handle:
        settings = json.load(handle)
    fields = dict(tb_config.DEFAULTS)
    fields.update({key: settings[key] for key in SETTABLE if key in settings})
    for text in args.set:
        key, _, value = text.partition("=")
        hart, _, key = key.rpartition(".")
        if key not in SETTABLE or not value or (hart and not hart.isdigit()):
            sys.exit(f"error: --set {text}: expected one of {', '.join(SETTABLE)}, with H. "
                     "for hart H alone, and a value")
        if not hart or int(hart) == args.hart:
            fields[key] = int(value, 0)
    try:
        tb_config.data_cfg(fields)
    except tb_config.SettingError as error:
        sys.exit(f"error: {error}")
    return fields


def stimulus(args):
    fields = settings_of(args)
    generator = random.Random(args.seed)
    # With data trace off the memory records are left out, so that the
    # grouping, and with it the stream, stays that of the runs without them.
    records = model_records.read_retire(args.retire)
    if not fields["data_mode"]:
        records = [record._replace(memory=()) for record in records]
    limit = args.groups if args.groups > 0 else len(records)
    planned = regroup(records, generator, limit, args.bubble_percent, args.first_cycle)
    if args.groups > 0 and len(planned) < args.groups:
        sys.exit(f"error: {args.retire} holds only {len(planned)} groups, {args.groups} asked")

    # The model reads the hart's settings from a file of its own, which
    # carries the overrides.
    os.makedirs(args.out_dir, exist_ok=True)
    model_fields = tb_config.MODEL_FIELDS
    if fields["data_mode"] or fields["data_table"]:
        model_fields += tb_config.DATA_FIELDS
    with open(os.path.join(args.out_dir, f"hart{args.hart}.json"), "w") as handle:
        json.dump({key: fields[key] for key in model_fields}, handle, indent=2)
        handle.write("\n")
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
        f"+cfg_data{args.hart}={tb_config.data_cfg(fields):x}",
        f"+sync_per={fields['sync_per']}",
        f"+time_base={args.time_base:x}",
        f"+last_cycle{args.hart}={last_cycle}",
    ]
    with open(os.path.join(args.out_dir, f"hart{args.hart}.plusargs"), "w") as handle:
        handle.write("\n".join(plusargs) + "\n")
    instructions = sum(record.count for group in groups for record in group.records)
    memory = sum(len(record.memory) for group in groups for record in group.records)
    print(f"hart {args.hart}: {len(groups)} groups, {sum(len(group.records) for group in groups)} records, "
          f"{memory} memory records, {instructions} instructions, cycles {groups[0].cycle} to "
          f"{last_cycle}")


# DRIVEN GROUPS
# A core that honours stall presents each group later than planned, so the
# bench writes the groups as it drove them. In stall mode no group may be
# dropped before STALL_LIMIT expires, and the bench keeps every stall far
# shorter than that, so every driven group is admitted.
def decisions(args):
    groups = model_records.read_groups(args.driven)
    if not groups:
        sys.exit(f"error: {args.driven} holds no group")
    cycles = [group.cycle for group in groups]
    if any(later <= earlier for earlier, later in zip(cycles, cycles[1:])):
        sys.exit(f"error: {args.driven}: group cycles do not increase")
    deferred = 0
    if args.planned:
        planned = model_records.read_groups(args.planned)
        if [group.records for group in planned] != [group.records for group in groups]:
            sys.exit(f"error: {args.driven} does not hold the groups of {args.planned} in order")
        deferred = sum(1 for group, plan in zip(groups, planned) if group.cycle != plan.cycle)
    last_cycle = cycles[-1]
    entries = [(0, "R")] + [(cycle, "A") for cycle in cycles] + [(last_cycle + 1, "S")]
    with open(args.output, "w") as handle:
        model_records.write_decisions(entries, handle)
    print(f"{len(groups)} groups driven up to cycle {last_cycle}, {deferred} of them later than "
          f"planned")


# AXI SESSION
# The model's streams give the number of bursts that a session writes when
# nothing fails: every hart pads to a frame at the flush, and the funnel
# closes the last segment.
def bursts(args):
    frames = 0
    for path in args.streams:
        size = os.path.getsize(path)
        if size == 0:
            sys.exit(f"error: {path} is empty")
        frames += -(-size // FRAME_BYTES)
    segments = -(-frames // SEGMENT_DATA_FRAMES)
    total = 2 * segments
    if total <= args.back:
        sys.exit(f"error: the session writes {total} bursts, too few to fail burst "
                 f"{args.back} from the end")
    print(total - args.back)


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
    make.add_argument("--set", action="append", default=[], metavar="[H.]FIELD=VALUE",
                      help="override a field of the configuration, for hart H alone with H.")
    make.add_argument("--hart", type=int, default=0)
    make.add_argument("--groups", type=int, required=True, help="0 for every group")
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

    driven = commands.add_parser("decisions", help="decision log of the groups the bench drove")
    driven.add_argument("--driven", required=True, help="groups as the bench drove them")
    driven.add_argument("--planned", help="planned groups, which must be the same in order")
    driven.add_argument("-o", "--output", required=True)

    count = commands.add_parser("bursts", help="number of the burst to fail in an AXI session")
    count.add_argument("--back", type=int, default=3, help="bursts from the end of the session")
    count.add_argument("streams", nargs="+", help="the model's stream of each hart")

    args = parser.parse_args()
    {"stimulus": stimulus, "image": image, "window": window, "decisions": decisions,
     "bursts": bursts}[args.command](args)


if __name__ == "__main__":
    main()
