import random

import pytest

from sbt import compare, decoder, encoder, sink
from sbt.config import Config
from sbt.encoder import FRAME_BYTES
from test_sink import drive, restart_cut, sink_stream

BURST_BYTES = sink.BURST_BYTES
SEGMENT_BYTES = sink.SEGMENT_BYTES
# Half the smallest SINK_SIZE, with half the outstanding bursts, so that the
# synthetic programs wrap it four times.
WINDOW_BYTES = 2048
OUTSTANDING = 8
SMALL = Config(va=64, bmap=1, jtc=0, ras=0, sync_per=16)
PROGRAMS = ("calls", "dispatch", "syscall", "far")


@pytest.fixture(scope="module")
def harts(synthetic):
    """Four harts at SYNC_PER 16, and hart 2 restarted with its first stream cut."""
    built = []
    for hart, name in enumerate(PROGRAMS):
        program = synthetic[name]
        groups, decisions = drive(program, hart)
        model = encoder.encode_driven(groups, decisions, SMALL)
        cut = restart_cut(model.epochs[0]) if len(model.epochs) > 1 else None
        built.append((program, model, sink_stream(model, cut)))
    assert len(built[2][1].epochs) == 2
    return built


@pytest.fixture(scope="module")
def image(harts):
    made = sink.build_image([stream for _, _, stream in harts], [0, 2, 1, 0])
    assert len(made) > 4 * WINDOW_BYTES
    return made


# ERROR WINDOW
def error_window(image, failing, inflight, written, size=WINDOW_BYTES):
    """The buffer a system-memory sink leaves after burst failing gets an error.

    Every earlier burst was written and answered OKAY. The failing burst wrote
    nothing, and of the inflight bursts issued after it those in written hold
    their data while the rest hold junk.
    """
    buffer = bytearray(random.Random(failing).randbytes(size))
    for number in range(failing + 1 + inflight):
        if number == failing or (number > failing and number not in written):
            continue
        where = number * BURST_BYTES % size
        buffer[where:where + BURST_BYTES] = image[number * BURST_BYTES:
                                                  (number + 1) * BURST_BYTES]
    wptr = failing * BURST_BYTES % size
    iptr = (failing + 1 + inflight) * BURST_BYTES % size
    return bytes(buffer), wptr, iptr


def window_segments(failing, inflight, size=WINDOW_BYTES):
    """Segment numbers of the session that the window holds intact."""
    newest = failing * BURST_BYTES // SEGMENT_BYTES
    oldest = -(-(failing + 1 + inflight) * BURST_BYTES // SEGMENT_BYTES) - size // SEGMENT_BYTES
    return max(oldest, 0), newest


def error_cases(image):
    bursts = len(image) // BURST_BYTES
    generator = random.Random(5)
    for failing in range(WINDOW_BYTES // BURST_BYTES, bursts - OUTSTANDING):
        inflight = generator.choice((0, 1, 2, 3, OUTSTANDING - 1))
        written = {number for number in range(failing + 1, failing + 1 + inflight)
                   if generator.random() < 0.5}
        yield failing, inflight, written


def test_window_holds_segments_from_iptr_to_wptr(harts, image):
    for failing, inflight, written in error_cases(image):
        buffer, wptr, iptr = error_window(image, failing, inflight, written)
        oldest, newest = window_segments(failing, inflight)
        expected = image[oldest * SEGMENT_BYTES:newest * SEGMENT_BYTES]
        assert b"".join(sink.segments_in_order(buffer, wptr, iptr)) == expected, \
            f"burst {failing} failed with {inflight} after it"


def test_window_of_a_whole_buffer_in_flight(image):
    failing = 3 * WINDOW_BYTES // BURST_BYTES + 1
    buffer, wptr, iptr = error_window(image, failing, OUTSTANDING - 1, set())
    assert wptr == iptr
    assert list(sink.segments_in_order(buffer, wptr, iptr)) == []


def test_window_pointers_refused(image):
    buffer, wptr, iptr = error_window(image, 40, 3, set())
    with pytest.raises(sink.SinkError):
        list(sink.segments_in_order(buffer, None, iptr))
    with pytest.raises(sink.SinkError):
        list(sink.segments_in_order(buffer, wptr, iptr + FRAME_BYTES))


def test_compare_wrapped_error_window(harts, image):
    places = []
    checked = 0
    for failing, inflight, written in error_cases(image):
        buffer, wptr, iptr = error_window(image, failing, inflight, written)
        for hart, (program, model, _) in enumerate(harts):
            result = compare.compare_sink(model, buffer, hart, wptr, full=True, iptr=iptr)
            assert result.ok, f"hart {hart}, burst {failing}: {result.problems}"
            data, entries = sink.hart_stream(buffer, hart, wptr, iptr)
            assert result.bytes_checked == len(data)
            checked += len(data)
            if entries:
                places.append(result.places)

            decoded = decoder.decode(program.image, data, entries, wrapped=True, full=True)
            assert decoded.errors == []
            ok, _, message = decoder.check_segments(decoded.segments, program.pcs,
                                                    allow_empty=True)
            assert ok, f"hart {hart}, burst {failing}: {message}"
    assert checked > 0
    assert min(places) >= 1 and places.count(1) > 3 * len(places) // 4


def test_compare_error_window_finds_changes(harts, image):
    failing = WINDOW_BYTES // BURST_BYTES + 3
    buffer, wptr, iptr = error_window(image, failing, 1, set())
    _, model, _ = harts[1]
    data, entries = sink.hart_stream(buffer, 1, wptr, iptr)
    assert entries and entries[0] > 0 and len(data) - entries[-1] > FRAME_BYTES
    for where in (0, entries[0] + 3, len(data) - 1):
        changed = bytearray(data)
        changed[where] ^= 0x40
        result = compare.compare_stream(model.epochs, bytes(changed), entries, wrapped=True,
                                        full=True)
        assert not result.ok, f"byte {where} changed"

    # A frame lost in the middle, and the frames of the junk bursts
    lost = data[:entries[-1]] + data[entries[-1] + FRAME_BYTES:]
    assert not compare.compare_stream(model.epochs, lost, entries[:-1], wrapped=True,
                                      full=True).ok
    naive = compare.compare_sink(model, buffer, 1, wptr - wptr % SEGMENT_BYTES, full=True)
    junk = compare.compare_sink(model, buffer, 1, (iptr + SEGMENT_BYTES - 1) //
                                SEGMENT_BYTES * SEGMENT_BYTES % WINDOW_BYTES, full=True)
    assert not naive.ok or not junk.ok


# RESTART INSIDE A WRAPPED IMAGE
def restarted_windows(image, model, hart):
    """Wrapped images whose oldest entry point of hart lies before its restart."""
    for size in range(SEGMENT_BYTES, len(image), SEGMENT_BYTES):
        wrapped, wptr = sink.wrap_image(image, size)
        data, entries = sink.hart_stream(wrapped, hart, wptr)
        cuts = [offset for offset in entries if data[offset] == compare.RESTART_HEADER]
        if entries and cuts and entries[0] < cuts[0]:
            yield size, wrapped, wptr, data, entries, cuts[0]


def test_compare_restart_inside_wrapped_image(harts, image):
    program, model, _ = harts[2]
    found = list(restarted_windows(image, model, 2))
    assert found
    for size, wrapped, wptr, data, entries, restart in found:
        result = compare.compare_sink(model, wrapped, 2, wptr)
        assert result.ok, f"{size} bytes: {result.problems}"
        assert result.bytes_checked == len(data)
        assert result.places >= 1

        # The frames before the restart must be the ones the model placed
        # there, so a changed byte or a lost frame among them is caught.
        for where in (entries[0], restart - 1):
            changed = bytearray(data)
            changed[where] ^= 0x02
            bad = compare.compare_stream(model.epochs, bytes(changed), entries, wrapped=True)
            assert not bad.ok, f"{size} bytes, byte {where} changed"
        # The restart cut its stream at an unknown frame, so only a frame
        # lost inside the run is wrong.
        if restart - entries[0] > 2 * FRAME_BYTES:
            where = entries[0] + FRAME_BYTES
            lost = data[:where] + data[where + FRAME_BYTES:]
            shifted = [offset - FRAME_BYTES if offset > where else offset for offset in entries]
            assert not compare.compare_stream(model.epochs, lost, shifted, wrapped=True).ok

        decoded = decoder.decode(program.image, data, entries, wrapped=True)
        assert decoded.errors == []
        ok, _, message = decoder.check_segments(decoded.segments, program.pcs)
        assert ok, f"{size} bytes: {message}"


def test_frames_ahead_of_a_restart_entry_are_checked(harts, image):
    _, model, (stream, stream_entries) = harts[2]
    restart = next(frame for frame in sorted(stream_entries)
                   if stream[frame * FRAME_BYTES] == compare.RESTART_HEADER)
    ahead = stream[(restart - 3) * FRAME_BYTES:restart * FRAME_BYTES]
    assert not any(frame in stream_entries for frame in range(restart - 3, restart))
    data = ahead + stream[restart * FRAME_BYTES:]
    entries = [3 * FRAME_BYTES + (frame - restart) * FRAME_BYTES
               for frame in sorted(stream_entries) if frame >= restart]
    result = compare.compare_stream(model.epochs, data, entries, wrapped=True)
    assert result.ok, result.problems
    assert result.bytes_checked == len(data)

    changed = bytearray(data)
    changed[5] ^= 0x80
    bad = compare.compare_stream(model.epochs, bytes(changed), entries, wrapped=True)
    assert not bad.ok and "precede every entry point" in bad.problems[0]
