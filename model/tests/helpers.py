from sbt import encoder
from sbt.encoder import ALIGNED_REASONS, FRAME_BYTES, PAD, SYNC
from sbt.isa import KIND_NONE, KIND_TRAP
from sbt.records import Group, Record


def block(start, kind=KIND_NONE, target=0, taken=0, count=1, size=4, priv=3, context=0):
    return Record(start, count, size, kind, taken, target, priv, context, 0)


def trap(epc, handler, priv=3, context=0, cause=8):
    return Record(epc, 0, 0, KIND_TRAP, 0, handler, priv, context, cause)


def packets(stream):
    """(type name, bytes) of every packet but PAD."""
    return [(encoder.PACKET_NAMES[packet.type],
             bytes(stream.data[packet.offset:packet.offset + packet.length]))
            for packet in stream.packets if packet.type != PAD]


def names(stream):
    return [name for name, _ in packets(stream)]


def syncs(stream):
    """(offset, reason, cycle) of every SYNC."""
    return [(packet.offset, stream.data[packet.offset] >> 4, packet.cycle)
            for packet in stream.packets if packet.type == SYNC]


def check_stream(stream):
    """Framing rules that hold for every stream."""
    data = stream.data
    for packet in stream.packets:
        if packet.type == SYNC and data[packet.offset] >> 4 in ALIGNED_REASONS:
            assert packet.offset % FRAME_BYTES == 0
            assert packet.offset // FRAME_BYTES in stream.entries
    for frame in stream.entries:
        assert data[frame * FRAME_BYTES] & 0xF == SYNC
        assert data[frame * FRAME_BYTES] >> 4 in ALIGNED_REASONS
    padding = bytearray(len(data))
    for packet in stream.packets:
        if packet.type == PAD:
            padding[packet.offset:packet.offset + packet.length] = b"\1" * packet.length
    for offset in range(0, len(data) - FRAME_BYTES + 1, FRAME_BYTES):
        assert not all(padding[offset:offset + FRAME_BYTES]), f"PAD frame at {offset}"


def driven(groups_of_records, codes):
    """Groups and decisions from a compact script.

    codes holds one string per cycle, for example "A", "D", "OD", "R", "S".
    Every A, D or N takes the next group of records.
    """
    groups = []
    decisions = []
    remaining = iter(groups_of_records)
    for cycle, text in enumerate(codes):
        for code in text:
            decisions.append((cycle, code))
            if code in "ADN":
                groups.append(Group(cycle, 100 + 2 * cycle, list(next(remaining))))
    return groups, decisions
