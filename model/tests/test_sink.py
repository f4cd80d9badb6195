import pytest

from helpers import check_stream
from sbt import compare, decoder, encoder, sink
from sbt.config import Config
from sbt.encoder import FRAME_BYTES
from sbt.records import Group, canonical_groups

HART_CONFIGS = (
    Config(va=48, bmap=32, jtc=16, ras=32, sync_per=4096),
    Config(va=64, bmap=7, jtc=4, ras=1, sync_per=16),
    Config(va=39, bmap=1, jtc=0, ras=0, sync_per=64),
    Config(va=57, bmap=32, jtc=8, ras=32, sync_per=4096),
)
HART_PROGRAMS = ("calls", "dispatch", "syscall", "far")


def script(count, hart):
    """Decision codes per presented group, and the cycles left out."""
    codes = ["A"] * count
    missing = set()
    if hart == 1:
        for number in range(30, 35):
            codes[number] = "D"
        codes[35] = "OD"
    elif hart == 2:
        missing = set(range(50, 55))
        codes[55] = "RA"
    elif hart == 3:
        codes[:10] = ["N"] * 10
        codes[40] = "SN"
        for number in range(41, 45):
            codes[number] = "N"
    return codes, missing


def drive(program, hart):
    """The groups and decisions a testbench would log for one hart."""
    grouped = canonical_groups(program.records)
    codes, missing = script(len(grouped), hart)
    groups = []
    decisions = []
    for cycle, (records, text) in enumerate(zip(grouped, codes)):
        if cycle in missing:
            continue
        for code in text:
            decisions.append((cycle, code))
        groups.append(Group(cycle, 1000 + 3 * cycle, records))
    decisions.append((len(grouped), "S"))
    return groups, decisions


def sink_stream(model, cut=None):
    """Bytes of the hart in the sink. A restart loses the data of a stream after cut."""
    data = bytearray()
    entries = set()
    last = len(model.epochs) - 1
    for number, epoch in enumerate(model.epochs):
        length = len(epoch.data)
        if number < last:
            length -= length % FRAME_BYTES
            if cut is not None:
                length = min(length, cut)
        base = len(data) // FRAME_BYTES
        entries |= {base + frame for frame in epoch.entries if frame * FRAME_BYTES < length}
        data += epoch.data[:length]
    return bytes(data), entries


def restart_cut(stream):
    """A frame boundary inside a packet, some way before the end of the stream."""
    for packet in reversed(stream.packets):
        if packet.offset < len(stream.data) // 2 and packet.type == encoder.TRAP:
            inside = packet.offset + packet.length - 1
            if inside // FRAME_BYTES > packet.offset // FRAME_BYTES:
                return inside - inside % FRAME_BYTES
    raise AssertionError("no packet crosses a frame boundary")


@pytest.fixture(scope="module")
def harts(synthetic):
    built = []
    for hart, name in enumerate(HART_PROGRAMS):
        program = synthetic[name]
        groups, decisions = drive(program, hart)
        model = encoder.encode_driven(groups, decisions, HART_CONFIGS[hart])
        for epoch in model.epochs:
            check_stream(epoch)
        cut = restart_cut(model.epochs[0]) if len(model.epochs) > 1 else None
        built.append((program, model, sink_stream(model, cut)))
    return built


@pytest.fixture(scope="module")
def image(harts):
    return sink.build_image([stream for _, _, stream in harts])


def decoded(program, data, entries, wrapped=False):
    result = decoder.decode(program.image, data, [frame * FRAME_BYTES for frame in entries]
                            if isinstance(entries, set) else entries, wrapped)
    ok, checked, message = decoder.check_segments(result.segments, program.pcs)
    return result, ok, checked, message


# DECODE
def test_sink_decode_every_hart(harts, image):
    for hart, (program, _, _) in enumerate(harts):
        data, entries = sink.hart_stream(image, hart)
        result, ok, checked, message = decoded(program, data, entries)
        assert ok, f"hart {hart}: {message}"
        assert result.errors == []
        if hart == 0:
            assert checked == len(program.pcs)
            assert result.gaps == ["stop"]


def test_overflow_gap(harts, image):
    program, model, _ = harts[1]
    assert "OVF" in [encoder.PACKET_NAMES[packet.type] for packet in model.stream.packets]
    data, entries = sink.hart_stream(image, 1)
    result, ok, checked, _ = decoded(program, data, entries)
    assert ok
    assert result.gaps == ["overflow", "stop"]
    assert len([segment for segment in result.segments if segment]) == 2
    assert checked < len(program.pcs)


def test_restart_drops_cut_packet(harts, image):
    program, model, _ = harts[2]
    assert len(model.epochs) == 2
    data, entries = sink.hart_stream(image, 2)
    result, ok, _, message = decoded(program, data, entries)
    assert ok, message
    assert result.gaps == ["packet cut at an entry point", "restart", "stop"]


def test_disable_and_enable_mid_run(harts, image):
    program, model, _ = harts[3]
    reasons = [model.stream.data[packet.offset] >> 4 for packet in model.stream.packets
               if packet.type == encoder.SYNC]
    assert reasons[:2] == [encoder.ENABLE, encoder.ENABLE]
    data, entries = sink.hart_stream(image, 3)
    result, ok, _, message = decoded(program, data, entries)
    assert ok, message
    assert result.gaps == ["stop", "stop"]


def test_segments_fillers_and_sequence(harts, image):
    assert len(image) % sink.SEGMENT_BYTES == 0
    slots = []
    for number, segment in enumerate(sink.segments_in_order(image)):
        index = int.from_bytes(segment[-FRAME_BYTES:], "little")
        assert index >> 124 == number % 16
        for frame in range(sink.DATA_FRAMES):
            body = segment[frame * FRAME_BYTES:(frame + 1) * FRAME_BYTES]
            slots.append(((index >> 4 * frame) & 0xF, body))
    fillers = [slot for slot in slots if slot == (sink.ENTRY_FLAG, sink.FILLER)]
    frames = sum(len(stream[0]) for _, _, stream in harts) // FRAME_BYTES
    assert fillers and slots[-len(fillers):] == fillers
    assert len(slots) == frames + len(fillers)


def test_funnel_weights_keep_hart_order(harts):
    streams = [stream for _, _, stream in harts]
    weighted = sink.build_image(streams, [3, 0, 15, 1])
    for hart, stream in enumerate(streams):
        data, entries = sink.hart_stream(weighted, hart)
        assert data == stream[0]
        assert {offset // FRAME_BYTES for offset in entries} == stream[1]


def test_wrapped_image(synthetic):
    program = synthetic["calls"]
    config = Config(va=48, bmap=1, jtc=0, ras=0, sync_per=16)
    model = encoder.encode_commit_records(program.records, config)
    other = encoder.encode_commit_records(synthetic["dispatch"].records, config)
    full = sink.build_image([sink_stream(model), sink_stream(other)])
    size = 4 * sink.SEGMENT_BYTES
    assert len(full) > 2 * size
    wrapped, wptr = sink.wrap_image(full, size)

    data, entries = sink.hart_stream(wrapped, 0, wptr)
    result, ok, checked, message = decoded(program, data, entries, wrapped=True)
    assert ok, message
    assert result.gaps == ["wrapped image start", "stop"]
    assert checked == len(result.segments[0])
    assert result.segments[0] == program.pcs[-checked:]
    assert compare.compare_sink(model, wrapped, 0, wptr).ok


# COMPARE
def test_compare_every_hart(harts, image):
    for hart, (_, model, _) in enumerate(harts):
        result = compare.compare_sink(model, image, hart)
        assert result.ok, f"hart {hart}: {result.problems}"
        assert result.stamps_checked > 0


def rebuilt(harts, hart, change):
    streams = [stream for _, _, stream in harts]
    data = bytearray(streams[hart][0])
    entries = set(streams[hart][1])
    change(data, entries)
    streams[hart] = (bytes(data), entries)
    return sink.build_image(streams)


def stamp_offsets(model):
    return [stamp.offset for stamp in model.epochs[0].stamps]


def test_compare_finds_changed_byte(harts):
    _, model, _ = harts[0]
    where = model.stream.packets[5].offset

    def change(data, entries):
        data[where] ^= 0x10
    result = compare.compare_sink(model, rebuilt(harts, 0, change), 0)
    assert not result.ok
    assert f"byte offset {where}:" in result.problems[0]


def test_compare_timestamp_window(harts):
    _, model, _ = harts[0]
    offsets = stamp_offsets(model)

    def shift(amount):
        def change(data, entries):
            for offset in offsets:
                value = int.from_bytes(data[offset:offset + 8], "little") + amount
                data[offset:offset + 8] = value.to_bytes(8, "little")
        return change
    assert compare.compare_sink(model, rebuilt(harts, 0, shift(3)), 0).ok
    assert compare.compare_sink(model, rebuilt(harts, 0, shift(-8)), 0).ok
    late = compare.compare_sink(model, rebuilt(harts, 0, shift(9)), 0)
    assert not late.ok and "timestamp" in late.problems[0]


def test_compare_timestamps_never_decrease(synthetic):
    model = encoder.encode_commit_records(synthetic["syscall"].records, HART_CONFIGS[0])
    stamps = model.stream.stamps
    first, second = next((one, two) for one, two in zip(stamps, stamps[1:])
                         if one.timebase >= 8 and two.timebase - one.timebase < 16)
    data = bytearray(model.stream.data)
    data[first.offset:first.offset + 8] = (first.timebase + 8).to_bytes(8, "little")
    data[second.offset:second.offset + 8] = (second.timebase - 8).to_bytes(8, "little")
    image = sink.build_image([(bytes(data), model.stream.entries)])
    result = compare.compare_sink(model, image, 0)
    assert not result.ok and "below the previous" in result.problems[0]


def test_compare_entry_flag(harts):
    _, model, _ = harts[0]

    def change(data, entries):
        entries.add(next(frame for frame in range(1, len(data) // FRAME_BYTES)
                         if frame not in entries and data[frame * FRAME_BYTES]))
    result = compare.compare_sink(model, rebuilt(harts, 0, change), 0)
    assert not result.ok and "entry flag" in result.problems[0]


def test_compare_missing_tail(harts):
    _, model, _ = harts[0]
    streams = [stream for _, _, stream in harts]
    data, entries = streams[0]
    streams[0] = (data[:-FRAME_BYTES], {frame for frame in entries
                                       if frame < len(data) // FRAME_BYTES - 1})
    result = compare.compare_sink(model, sink.build_image(streams), 0)
    assert not result.ok and "end of stream" in result.problems[0]


def test_compare_restart_with_first_stream_lost(harts):
    _, model, _ = harts[2]
    data, entries = sink_stream(model, cut=0)
    assert data[0] == compare.RESTART_HEADER
    result = compare.compare_sink(model, sink.build_image([(b"", set()), (b"", set()),
                                                          (data, entries)]), 2)
    assert result.ok, result.problems
