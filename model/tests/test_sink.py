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


# STOP ON FULL
def stopped_images(image):
    """The image as a sink that stops when full holds it, at every segment."""
    return [image[:size] for size in range(0, len(image), sink.SEGMENT_BYTES)]


def test_full_sink_at_every_segment(harts, image):
    strict_failures = 0
    for stopped in stopped_images(image):
        for hart, (program, model, _) in enumerate(harts):
            result = compare.compare_sink(model, stopped, hart, full=True)
            assert result.ok, f"hart {hart} at {len(stopped)} bytes: {result.problems}"
            strict_failures += not compare.compare_sink(model, stopped, hart).ok

            data, entries = sink.hart_stream(stopped, hart)
            decoded_result = decoder.decode(program.image, data, entries, full=True)
            assert decoded_result.errors == []
            ok, _, message = decoder.check_segments(decoded_result.segments, program.pcs,
                                                    allow_empty=True)
            assert ok, f"hart {hart} at {len(stopped)} bytes: {message}"
    assert strict_failures >= len(stopped_images(image))


def test_full_empty_hart(harts):
    _, model, _ = harts[0]
    empty = sink.build_image([(b"", set()), harts[1][2]])
    result = compare.compare_sink(model, empty, 0, full=True)
    assert result.ok and result.bytes_checked == 0
    assert result.unwritten == len(model.output())
    strict = compare.compare_sink(model, empty, 0)
    assert not strict.ok and "no frames" in strict.problems[0]


def truncated(harts, hart, frames, change=None):
    streams = [stream for _, _, stream in harts]
    data = bytearray(streams[hart][0][:frames * FRAME_BYTES])
    entries = {frame for frame in streams[hart][1] if frame < frames}
    if change:
        change(data, entries)
    streams[hart] = (bytes(data), entries)
    return sink.build_image(streams)


def test_full_prefix_still_checked(harts):
    _, model, _ = harts[0]
    frames = len(model.output()) // FRAME_BYTES // 2
    where = next(packet.offset for packet in model.stream.packets
                 if FRAME_BYTES < packet.offset < frames * FRAME_BYTES
                 and packet.type == encoder.ADDR)

    result = compare.compare_sink(model, truncated(harts, 0, frames), 0, full=True)
    assert result.ok
    assert result.bytes_checked == frames * FRAME_BYTES
    assert result.unwritten == len(model.output()) - frames * FRAME_BYTES

    def change(data, entries):
        data[where] ^= 0x20
    changed = compare.compare_sink(model, truncated(harts, 0, frames, change), 0, full=True)
    assert not changed.ok and f"byte offset {where}:" in changed.problems[0]

    def remove(data, entries):
        del data[FRAME_BYTES:2 * FRAME_BYTES]
    missing = compare.compare_sink(model, truncated(harts, 0, frames, remove), 0, full=True)
    assert not missing.ok


def test_full_cut_timestamp_checked_by_low_bytes(harts):
    _, model, _ = harts[0]
    stamp = next(stamp for stamp in model.stream.stamps
                 if stamp.offset // FRAME_BYTES != (stamp.offset + 7) // FRAME_BYTES)
    frames = (stamp.offset + 7) // FRAME_BYTES
    assert compare.compare_sink(model, truncated(harts, 0, frames), 0, full=True).ok

    def change(data, entries):
        data[stamp.offset] = (data[stamp.offset] + 100) % 256
    result = compare.compare_sink(model, truncated(harts, 0, frames, change), 0, full=True)
    assert not result.ok and "timestamp" in result.problems[0]


def test_full_restarted_hart_stops_in_first_stream(harts):
    _, model, (data, _) = harts[2]
    assert len(model.epochs) == 2
    frames = len(model.epochs[0].data) // FRAME_BYTES // 2
    result = compare.compare_sink(model, truncated(harts, 2, frames), 2, full=True)
    assert result.ok, result.problems
    strict = compare.compare_sink(model, truncated(harts, 2, frames), 2)
    assert not strict.ok


def test_full_decode_drains_open_map(synthetic):
    program = synthetic["calls"]
    model = encoder.encode_commit_records(program.records, HART_CONFIGS[0])
    kinds = [packet.type for packet in model.stream.packets]
    assert kinds.count(encoder.SYNC) == 1 and kinds[-2:] == [encoder.STOP, encoder.PAD]

    half = model.output()[:len(model.output()) // 2 // FRAME_BYTES * FRAME_BYTES]
    result = decoder.decode(program.image, half, full=True)
    assert result.errors == []
    assert result.gaps == ["end of image"]
    decoded_pcs = [pc for segment in result.segments for pc in segment]
    assert 0 < len(decoded_pcs) < len(program.pcs)
    assert decoded_pcs == program.pcs[:len(decoded_pcs)]

    assert decoder.decode(program.image, half).errors


def test_full_decode_drops_cut_packet(synthetic):
    program = synthetic["syscall"]
    model = encoder.encode_commit_records(program.records, HART_CONFIGS[0])
    cut = restart_cut(model.stream)
    result = decoder.decode(program.image, model.output()[:cut], full=True)
    assert result.errors == []
    assert result.gaps[-1] == "end of image"
    ok, checked, message = decoder.check_segments(result.segments, program.pcs)
    assert ok and checked > 0, message

    strict = decoder.decode(program.image, model.output()[:cut])
    assert "stream ends inside a TRAP" in strict.errors[0]


@pytest.mark.parametrize("name", HART_PROGRAMS)
@pytest.mark.parametrize("config", HART_CONFIGS[:3], ids=["nominal", "small", "bmap1"])
def test_full_decode_every_frame(synthetic, name, config):
    program = synthetic[name]
    data = encoder.encode_commit_records(program.records, config).output()
    counts = []
    for frames in range(len(data) // FRAME_BYTES + 1):
        result = decoder.decode(program.image, data[:frames * FRAME_BYTES], full=True)
        assert result.errors == [], f"{frames} frames: {result.errors}"
        ok, checked, message = decoder.check_segments(result.segments, program.pcs,
                                                      allow_empty=True)
        assert ok, f"{frames} frames: {message}"
        counts.append(checked)
    assert counts == sorted(counts)
    assert counts[-1] == len(program.pcs)


# WRAPPED WITHOUT AN ENTRY POINT
@pytest.fixture(scope="module")
def early_end(synthetic):
    """A long hart 0 with periodic syncs and a hart 1 whose program ends early."""
    config = Config(va=48, bmap=1, jtc=0, ras=0, sync_per=16)
    long_model = encoder.encode_commit_records(synthetic["calls"].records, config)
    short_model = encoder.encode_commit_records(synthetic["far"].records, HART_CONFIGS[0])
    assert len(short_model.stream.entries) == 1
    full_image = sink.build_image([sink_stream(long_model), sink_stream(short_model)], [3, 0])

    cases = {}
    for size in range(sink.SEGMENT_BYTES, len(full_image), sink.SEGMENT_BYTES):
        wrapped, wptr = sink.wrap_image(full_image, size)
        data, entries = sink.hart_stream(wrapped, 1, wptr)
        if not entries:
            cases.setdefault("tail" if data else "none", (wrapped, wptr, data))
    assert set(cases) == {"tail", "none"}
    return long_model, short_model, cases


@pytest.mark.parametrize("case", ["tail", "none"])
def test_wrapped_hart_without_entry_point(synthetic, early_end, case):
    long_model, short_model, cases = early_end
    wrapped, wptr, data = cases[case]

    result = compare.compare_sink(short_model, wrapped, 1, wptr)
    assert result.ok, result.problems
    assert result.undecodable and result.bytes_checked == len(data)
    assert compare.compare_sink(long_model, wrapped, 0, wptr).ok

    program = synthetic["far"]
    result = decoder.decode(program.image, data, [], wrapped=True)
    assert result.errors == [] and not any(result.segments)
    stream, entries = sink.hart_stream(wrapped, 0, wptr)
    ok, _, message = decoder.check_segments(
        decoder.decode(synthetic["calls"].image, stream, entries, wrapped=True).segments,
        synthetic["calls"].pcs)
    assert ok, message


def test_wrapped_tail_without_entry_point_still_checked(early_end):
    _, short_model, cases = early_end
    _, _, data = cases["tail"]
    changed = bytearray(data)
    changed[0] ^= 0x01
    result = compare.compare_stream(short_model.epochs, bytes(changed), [], wrapped=True)
    assert not result.ok and "byte offset" in result.problems[0]


@pytest.fixture(scope="module")
def wrapped_calls(synthetic):
    config = Config(va=48, bmap=1, jtc=0, ras=0, sync_per=16)
    model = encoder.encode_commit_records(synthetic["calls"].records, config)
    other = encoder.encode_commit_records(synthetic["dispatch"].records, config)
    wrapped, wptr = sink.wrap_image(sink.build_image([sink_stream(model), sink_stream(other)]),
                                    4 * sink.SEGMENT_BYTES)
    data, entries = sink.hart_stream(wrapped, 0, wptr)
    assert entries[0] >= FRAME_BYTES
    return model, data, entries


def test_wrapped_checks_from_entry_point(wrapped_calls):
    model, data, entries = wrapped_calls
    result = compare.compare_stream(model.epochs, data, entries, wrapped=True)
    assert result.ok and not result.undecodable
    assert result.bytes_checked == len(data)

    for where in (entries[0] + 1, len(data) - FRAME_BYTES, entries[0] - 1):
        changed = bytearray(data)
        changed[where] ^= 0x04
        result = compare.compare_stream(model.epochs, bytes(changed), entries, wrapped=True)
        assert not result.ok, f"byte {where} changed"

    unflagged = compare.compare_stream(model.epochs, data, entries[1:], wrapped=True)
    assert not unflagged.ok and "entry flag 0, expected 1" in unflagged.problems[0]


def test_wrapped_at_every_size(harts, image):
    undecodable = 0
    for size in range(sink.SEGMENT_BYTES, len(image), sink.SEGMENT_BYTES):
        wrapped, wptr = sink.wrap_image(image, size)
        for hart, (program, model, _) in enumerate(harts):
            result = compare.compare_sink(model, wrapped, hart, wptr)
            assert result.ok, f"hart {hart} in {size} bytes: {result.problems}"
            data, entries = sink.hart_stream(wrapped, hart, wptr)
            decoded_result = decoder.decode(program.image, data, entries, wrapped=True)
            assert decoded_result.errors == []
            if not entries:
                assert result.undecodable and not any(decoded_result.segments)
                undecodable += 1
                continue
            ok, _, message = decoder.check_segments(decoded_result.segments, program.pcs)
            assert ok, f"hart {hart} in {size} bytes: {message}"
    assert undecodable


def test_wrapped_data_the_model_cannot_hold(early_end, wrapped_calls):
    _, short_model, cases = early_end
    _, _, tail = cases["tail"]
    longer = tail * (len(short_model.output()) // len(tail) + 1)
    result = compare.compare_stream(short_model.epochs, longer, [], wrapped=True)
    assert not result.ok and "holds only" in result.problems[0]

    model, data, entries = wrapped_calls
    extra = bytes(data[:FRAME_BYTES]) * (entries[0] // FRAME_BYTES + len(model.output()))
    result = compare.compare_stream(model.epochs, extra + data,
                                    [offset + len(extra) for offset in entries], wrapped=True)
    assert not result.ok and "ahead of the first entry point" in result.problems[0]


# TIMEBASE EDGES
STOP_EDGE = 60  # clk_core restarts at this edge, 5000 counts on
STOP_COUNTS = 5000


def edge_count(edge):
    return 1000 + edge + (STOP_COUNTS if edge >= STOP_EDGE else 0)


def stopped_model(synthetic):
    """A trap-heavy hart whose groups straddle a stop of clk_core, one group an edge."""
    program = synthetic["syscall"]
    grouped = canonical_groups(program.records)
    groups = [Group(cycle, edge_count(cycle), records) for cycle, records in enumerate(grouped)]
    decisions = [(cycle, "A") for cycle in range(len(grouped))] + [(len(grouped), "S")]
    model = encoder.encode_driven(groups, decisions, HART_CONFIGS[2])
    edges = [(edge, edge_count(edge)) for edge in range(-8, len(grouped) + 8)]
    return model, edges


def stamped_image(model, value_of):
    data = bytearray(model.stream.data)
    for stamp in model.stream.stamps:
        data[stamp.offset:stamp.offset + 8] = value_of(stamp.cycle).to_bytes(8, "little")
    return sink.build_image([(bytes(data), model.stream.entries)])


def test_compare_edge_windows_across_a_stop(synthetic):
    model, edges = stopped_model(synthetic)
    near = [stamp for stamp in model.stream.stamps if STOP_EDGE <= stamp.cycle < STOP_EDGE + 8]
    assert near, "no timestamp in the first groups after the stop"
    stale = stamped_image(model, lambda cycle: edge_count(cycle - 7))
    assert not compare.compare_sink(model, stale, 0).ok

    problems, across = compare.edge_windows(model.epochs, edges)
    assert problems == [] and across >= len(near)
    assert compare.compare_sink(model, stale, 0).ok
    for shift in (-9, 4):
        moved = stamped_image(model, lambda cycle: edge_count(cycle + shift))
        result = compare.compare_sink(model, moved, 0)
        assert not result.ok and "timestamp" in result.problems[0]


def test_compare_edge_log_must_reach_back(synthetic):
    model, edges = stopped_model(synthetic)
    problems, _ = compare.edge_windows(model.epochs, edges[28:])
    assert problems and "begins at edge 20" in problems[0]
