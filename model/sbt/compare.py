import bisect

from .decoder import DecodeError, packet_length
from .encoder import DATA_TYPES, FRAME_BYTES, PACKET_NAMES, RESTART, SYNC
from .sink import hart_stream

TIMESTAMP_BYTES = 8
TIMESTAMP_WINDOW = 8
STAMP_EDGES_BEFORE = 8  # clk_core edges before the group was presented
DECIDE_EDGES = 3  # from presentation to the ingress decision
RESTART_HEADER = SYNC | RESTART << 4
BLOCK_BYTES = 256
TRIGGER_LATENCY = 4  # core cycles from a group at the retire ports to its pulse
TRIGGER_REPORTS = 5
LONGEST_PACKET = 9  # of the packets that an interval can hold


def _mask(stream):
    mask = bytearray(len(stream.data))
    for stamp in stream.stamps:
        mask[stamp.offset:stamp.offset + TIMESTAMP_BYTES] = b"\1" * TIMESTAMP_BYTES
    return mask


def _first_difference(expected, mask, offset, observed):
    """First observed index that differs outside the timestamps, or None."""
    limit = min(len(observed), len(expected) - offset)
    for low in range(0, limit, BLOCK_BYTES):
        high = min(low + BLOCK_BYTES, limit)
        if expected[offset + low:offset + high] == observed[low:high]:
            continue
        for index in range(low, high):
            where = offset + index
            if expected[where] != observed[index] and not mask[where]:
                return index
    return None


# DATA TRACE INTERVALS
def _difference(epoch, mask, offset, observed):
    """First observed index that differs, as (index, description) or None.

    With data trace on, the data packets of an interval may lie anywhere among
    its other packets. An interval then matches when its instruction packets
    and its data packets each match in order, and every barrier and PAD run
    must still be at the same offset. The description is None for a plain
    byte difference.
    """
    index = _first_difference(epoch.data, mask, offset, observed)
    if index is None or not epoch.data_trace:
        return None if index is None else (index, None)

    intervals = epoch.intervals()
    lows = [interval[0] for interval in intervals]
    end = offset + len(observed)
    number = max(0, bisect.bisect_right(lows, offset) - 1)
    position = offset
    while position < end:
        if number < len(intervals) and intervals[number][1] <= position:
            number += 1
            continue
        low, high, packets = intervals[number] if number < len(intervals) \
            else (end, end, [])
        if position < low:
            fixed = min(low, end)
            index = _first_difference(epoch.data, mask, position,
                                      observed[position - offset:fixed - offset])
            if index is not None:
                return position - offset + index, None
            position = fixed
            continue
        cut = min(high, end)
        found = _interval_difference(epoch, number, position,
                                     observed[position - offset:cut - offset])
        if found is not None:
            return found[0] + position - offset, found[1]
        position = cut
        number += 1
    return None


def _interval_difference(epoch, number, start, observed):
    """Match the observed bytes of interval number from offset start onward."""
    low, high, packets = epoch.intervals()[number]
    expected = epoch.data
    streams = ([packet for packet in packets if packet.type not in DATA_TYPES],
               [packet for packet in packets if packet.type in DATA_TYPES])
    where = f"in interval {number} (bytes {low} to {high})"
    if start > low:
        return _suffix_difference(epoch, streams, observed, where)

    taken = [0, 0]
    position = 0
    while position < len(observed):
        header = observed[position]
        side = int(header & 0xF in DATA_TYPES)
        kind = ("instruction", "data")[side]
        if taken[side] == len(streams[side]):
            return position, (f"{where}: observed header 0x{header:02x} where the interval "
                              f"holds no further {kind} packet")
        packet = streams[side][taken[side]]
        body = expected[packet.offset:packet.offset + packet.length]
        size = min(len(body), len(observed) - position)
        for index in range(size):
            if observed[position + index] != body[index]:
                seen = bytes(observed[position:position + size]).hex()
                return position + index, (
                    f"{where}: expected the {kind} packet {PACKET_NAMES[packet.type]} "
                    f"{bytes(body).hex()} (model offset {packet.offset}), observed {seen}")
        taken[side] += 1
        position += len(body)
    return None


def _suffix_difference(epoch, streams, observed, where):
    """An interval cut by the start of the image must end as some order of its packets."""
    bmap = epoch.config.bmap
    expected = epoch.data
    for skip in range(min(LONGEST_PACKET, len(observed)) + 1):
        found = ([], [])
        position = skip
        try:
            while position < len(observed):
                length = packet_length(observed, position, bmap)
                if length is None or position + length > len(observed):
                    break
                found[int(observed[position] & 0xF in DATA_TYPES)].append(
                    bytes(observed[position:position + length]))
                position += length
        except DecodeError:
            continue
        if position != len(observed):
            continue
        if all(len(found[side]) <= len(streams[side]) and found[side] == [
                bytes(expected[packet.offset:packet.offset + packet.length])
                for packet in streams[side][len(streams[side]) - len(found[side]):]]
               for side in (0, 1)):
            return None
    return 0, f"{where}: the bytes ahead of the first barrier fit no order of its packets"


def _context(stream, offset):
    packet = stream.packet_at(offset)
    if packet is None:
        return "no packet"
    return (f"{PACKET_NAMES[packet.type]} of {packet.length} bytes at offset {packet.offset}, "
            f"cycle {packet.cycle}")


def _split_restarts(data, entries):
    """Cut the observed stream at entry frames that begin with a restart SYNC."""
    cuts = [offset for offset in entries if data[offset] == RESTART_HEADER and offset > 0]
    bounds = [0] + cuts + [len(data)]
    chunks = []
    for low, high in zip(bounds, bounds[1:]):
        inside = {(offset - low) // FRAME_BYTES for offset in entries if low <= offset < high}
        chunks.append((data[low:high], inside))
    return chunks


class Comparison:
    def __init__(self):
        self.problems = []
        self.bytes_checked = 0
        self.stamps_checked = 0
        self.last_stamp = None
        self.undecodable = False
        self.unwritten = 0
        self.places = 0  # model places that fit the oldest frames of a wrapped image
        self.by_end = False  # placed by the end of the model's stream instead

    @property
    def ok(self):
        return not self.problems

    def problem(self, text):
        self.problems.append(text)


def compare_stream(epochs, data, entries, wrapped=False, full=False):
    """Compare one hart's observed stream with the model's epochs.

    A wrapped image that also stopped, which a system-memory sink leaves
    after an error response, is cut at both ends.
    """
    result = Comparison()
    candidates = [(number, epoch) for number, epoch in enumerate(epochs) if epoch.data]
    if wrapped and not entries:
        _check_undecodable(result, candidates, data, full)
        return result

    skipped = entries[0] if wrapped else 0
    chunks = [chunk for chunk in _split_restarts(data[skipped:],
                                                 [offset - skipped for offset in entries])
              if chunk[0]]
    last_number = candidates[-1][0] if candidates else None
    position = 0

    if not chunks:
        if candidates and not full:
            result.problem("no frames of this hart in the sink, the model expects "
                           f"{len(candidates[-1][1].data)} bytes")
        result.unwritten = sum(len(epoch.data) for _, epoch in candidates)
        return result

    # A stream that a restart cut may have lost all its frames, so a chunk can
    # skip streams. A wrapped image is checked from the first entry point.
    # Frames ahead of a restart at the first entry point are the end of a
    # stream that the restart cut, so they fit anywhere before it.
    if wrapped and skipped and chunks[0][0][0] == RESTART_HEADER:
        following = _find(candidates, 0, *chunks[0])
        _place_loose(result, candidates[:following[0] if following else len(candidates)],
                     data[:skipped])
        if not result.ok:
            return result

    for chunk_number, (observed, observed_entries) in enumerate(chunks):
        if wrapped and chunk_number == 0 and observed[0] != RESTART_HEADER:
            match, observed, observed_entries = _locate_entry(result, candidates, chunks,
                                                              data[:skipped], full)
            if match is None:
                return result
        else:
            match = _find(candidates, position, observed, observed_entries)
            if match is None:
                match = _find(candidates, position, observed[:FRAME_BYTES])
            if match is None:
                _report_mismatch(result, candidates[position:], observed)
                return result

        index, number, epoch, mask, offset = match
        position = index + 1
        _check_chunk(result, number, epoch, mask, offset, observed, observed_entries,
                     final=number == last_number and not full)
        if not result.ok:
            return result
        if full and chunk_number == len(chunks) - 1:
            result.unwritten = len(epoch.data) - offset - len(observed)
            result.unwritten += sum(len(later.data) for _, later in candidates[position:])

    if position != len(candidates) and not full:
        result.problem(f"the stream after restart {candidates[-1][0]} is missing from the sink")
    return result


def _check_undecodable(result, candidates, data, full=False):
    """A wrapped hart without an entry point must hold the end of the model's stream.

    When the sink also stopped, its frames end anywhere in a stream, and they
    are placed where bytes and timestamps fit.
    """
    result.undecodable = True
    if not data:
        return
    if not candidates:
        result.problem(f"{len(data)} observed bytes that the model does not expect")
        return
    if full:
        _place_loose(result, candidates, data)
        return
    number, epoch = candidates[-1]
    offset = len(epoch.data) - len(data)
    if offset < 0:
        result.problem(f"{len(data)} observed bytes without an entry point, but the model's "
                       f"stream {number} holds only {len(epoch.data)}")
        return
    _check_chunk(result, number, epoch, _mask(epoch), offset, data, set(), final=True)


def _place_loose(result, candidates, data):
    """Check frames without an entry point that end anywhere in a stream."""
    places = [(index, frame * FRAME_BYTES) for index in reversed(range(len(candidates)))
              for frame in reversed(range(len(candidates[index][1].data) // FRAME_BYTES))]
    fits = _fits(candidates, places, data, set())
    if not fits:
        result.problem(f"no place in the model's streams holds the {len(data)} observed "
                       "bytes that precede every entry point")
        return
    result.places = len(fits)
    _, number, epoch, mask, offset = fits[0]
    _check_chunk(result, number, epoch, mask, offset, data, set(), final=False)


def _locate_entry(result, candidates, chunks, ahead, full):
    """Place the oldest frames of a wrapped image in the model's streams.

    Without a later restart and with a sink that did not stop, the frames end
    where the model's last stream ends, so their place is exact. Otherwise
    the first entry frame is one of the model's aligned SYNCs in a stream
    before the one the next chunk begins, and the frames ahead of it are the
    end of what came before that SYNC. Every place where bytes, timestamps
    and entry flags all fit is found. Two fitting places hold the same bytes,
    so the latest is taken and the count is reported.
    """
    observed, observed_entries = chunks[0]
    if len(chunks) == 1 and not full:
        index = len(candidates) - 1
        number, epoch = candidates[index]
        offset = len(epoch.data) - len(observed)
        if offset < 0:
            result.problem(f"{len(observed)} observed bytes from the first entry point, but the "
                           f"model's stream {number} holds only {len(epoch.data)}")
            return None, observed, observed_entries
        result.places = 1
        result.by_end = True
        return _extend_back(result, (index, number, epoch, _mask(epoch), offset), ahead,
                            observed, observed_entries)

    bound = len(candidates)
    if len(chunks) > 1:
        following = _find(candidates, 0, *chunks[1])
        bound = following[0] if following else len(candidates)
    shift = len(ahead) // FRAME_BYTES
    extended = ahead + observed
    extended_entries = {frame + shift for frame in observed_entries}
    syncs = [(index, frame * FRAME_BYTES) for index in reversed(range(bound))
             for frame in sorted(candidates[index][1].entries, reverse=True)]
    places = [(index, offset - len(ahead)) for index, offset in syncs if offset >= len(ahead)]
    fits = _fits(candidates, places, extended, extended_entries)
    if fits:
        result.places = len(fits)
        return fits[0], extended, extended_entries

    # Report against the latest SYNC whose own frame fits.
    near = _fits(candidates, syncs, observed[:FRAME_BYTES], None, bytes_only=True)
    if near and near[0][4] < len(ahead):
        number = near[0][1]
        result.problem(f"{len(ahead)} bytes ahead of the first entry point, but the model's "
                       f"stream {number} holds only {near[0][4]} bytes before the matching "
                       "SYNC")
    elif near:
        index, number, epoch, mask, offset = near[0]
        where = offset - len(ahead)
        _check_chunk(result, number, epoch, mask, where, extended, extended_entries,
                     final=False)
        if result.ok:
            result.problem(f"the frames from the first entry point fit the model's stream "
                           f"{number} at byte offset {where} but not after it")
    else:
        result.problem(f"no aligned SYNC of the model begins the {len(observed)} bytes from the "
                       "first entry point")
    return None, observed, observed_entries


def _extend_back(result, match, ahead, observed, observed_entries):
    """Put the frames ahead of the first entry point back in front of it."""
    index, number, epoch, mask, offset = match
    if offset < len(ahead):
        result.problem(f"{len(ahead)} bytes ahead of the first entry point, but the model's "
                       f"stream {number} holds only {offset} bytes before the matching SYNC")
        return None, observed, observed_entries
    shift = len(ahead) // FRAME_BYTES
    return ((index, number, epoch, mask, offset - len(ahead)), ahead + observed,
            {frame + shift for frame in observed_entries})


def _fits(candidates, places, observed, observed_entries, bytes_only=False):
    """Every place, in the order given, where the observed frames fit the model.

    A fit needs the bytes outside the timestamps, the whole length, the
    timestamp windows and the entry flags. With bytes_only the bytes of the
    first frame are enough, which is used to report a mismatch.
    """
    found = []
    masks = {}
    for index, offset in places:
        number, epoch = candidates[index]
        if offset < 0 or offset + len(observed) > len(epoch.data):
            if not bytes_only or offset < 0 or offset + FRAME_BYTES > len(epoch.data):
                continue
        if index not in masks:
            masks[index] = _mask(epoch)
        mask = masks[index]
        probe = observed[:len(epoch.data) - offset]
        if _difference(epoch, mask, offset, probe) is not None:
            continue
        if not bytes_only and not (_stamps_fit(epoch, offset, observed)
                                   and _flags_fit(epoch, offset, observed, observed_entries)):
            continue
        found.append((index, number, epoch, mask, offset))
    return found


def _find(candidates, position, observed, observed_entries=None):
    """First stream from position that begins with the observed bytes."""
    places = [(index, 0) for index in range(position, len(candidates))]
    return _first_fit(candidates, places, observed, observed_entries)


def _first_fit(candidates, places, observed, observed_entries=None):
    """The first place where everything fits, else the first where the bytes fit.

    Timestamps and entry flags tell apart two places with the same bytes, such
    as the syncs of one loop, so that a chunk is not matched to the wrong pass.
    """
    fallback = None
    for index, offset in places:
        number, epoch = candidates[index]
        if offset + min(len(observed), FRAME_BYTES) > len(epoch.data):
            continue
        mask = _mask(epoch)
        if _difference(epoch, mask, offset, observed) is not None:
            continue
        match = index, number, epoch, mask, offset
        if offset + len(observed) <= len(epoch.data) and _stamps_fit(epoch, offset, observed) \
                and _flags_fit(epoch, offset, observed, observed_entries):
            return match
        if fallback is None:
            fallback = match
    return fallback


def _window(stamp):
    if stamp.low is None:
        return stamp.timebase - TIMESTAMP_WINDOW, stamp.timebase + TIMESTAMP_WINDOW
    return stamp.low, stamp.high


def _describe_window(stamp):
    low, high = _window(stamp)
    if stamp.low is None:
        return f"0x{stamp.timebase:x} +/- {TIMESTAMP_WINDOW}"
    first = stamp.cycle - STAMP_EDGES_BEFORE
    return (f"0x{low:x} to 0x{high:x}, the counts at edges {first} to "
            f"{stamp.cycle + DECIDE_EDGES}")


def _stamp_fits(stamp, observed, low):
    """Whether the timestamp at low lies in the window, judged by its low bytes when cut."""
    size = min(TIMESTAMP_BYTES, len(observed) - low)
    value = int.from_bytes(observed[low:low + size], "little")
    bottom, top = _window(stamp)
    if size == TIMESTAMP_BYTES:
        return bottom <= value <= top
    return (value - bottom) % (1 << 8 * size) <= top - bottom


# TIMEBASE EDGES
def edge_windows(epochs, edges):
    """Hold every timestamp to the counts that time_gray held at the logged edges.

    The window runs from STAMP_EDGES_BEFORE edges before the group was
    presented to the edge at which it was decided. Returns the problems and
    the number of windows that reach across a stop of clk_core, which shows
    as a jump of more than one count between neighbouring lines.
    """
    numbers = [edge for edge, _ in edges]
    jumps = [later[0] for earlier, later in zip(edges, edges[1:]) if later[1] - earlier[1] > 1]
    problems = []
    across = 0

    def count_at(edge):
        index = bisect.bisect_right(numbers, edge) - 1
        return None if index < 0 else edges[index][1]

    for epoch in epochs:
        windowed = []
        for stamp in epoch.stamps:
            first = stamp.cycle - STAMP_EDGES_BEFORE
            last = stamp.cycle + DECIDE_EDGES
            low = count_at(first)
            if low is None:
                if not problems:
                    problems.append(f"the timebase log begins at edge {numbers[0]}, after edge "
                                    f"{first} of the group at cycle {stamp.cycle}")
                windowed.append(stamp)
                continue
            if bisect.bisect_right(jumps, last) > bisect.bisect_right(jumps, first):
                across += 1
            windowed.append(stamp._replace(low=low, high=count_at(last)))
        epoch.stamps = windowed
    return problems, across


def _stamps_fit(epoch, offset, observed):
    end = offset + len(observed)
    return all(_stamp_fits(stamp, observed, stamp.offset - offset) for stamp in epoch.stamps
               if offset <= stamp.offset < end)


def _flags_fit(epoch, offset, observed, observed_entries):
    if observed_entries is None:
        return True
    first = offset // FRAME_BYTES
    wanted = {frame - first for frame in epoch.entries
              if first <= frame < first + len(observed) // FRAME_BYTES}
    return wanted == set(observed_entries)


def _report_mismatch(result, candidates, observed):
    if not candidates:
        result.problem(f"{len(observed)} observed bytes that the model does not expect")
        return
    number, epoch = candidates[0]
    found = _difference(epoch, _mask(epoch), 0, observed)
    if found is None:
        found = min(len(observed), len(epoch.data)), None
    _byte_problem(result, number, epoch, found[0], observed, found[0], found[1])


def _byte_problem(result, number, epoch, where, observed, index, text=None):
    if text is not None:
        result.problem(f"stream {number} byte offset {where}, {text}")
        return
    expected = f"0x{epoch.data[where]:02x}" if where < len(epoch.data) else "end of stream"
    seen = f"0x{observed[index]:02x}" if index < len(observed) else "end of stream"
    context = _context(epoch, where) if where < len(epoch.data) else "after the last packet"
    result.problem(f"stream {number} byte offset {where}: expected {expected}, observed {seen}, "
                   f"in {context}")


def _check_chunk(result, number, epoch, mask, offset, observed, observed_entries, final):
    expected = epoch.data
    found = _difference(epoch, mask, offset, observed)
    if found is not None:
        _byte_problem(result, number, epoch, offset + found[0], observed, found[0], found[1])
        return
    end = offset + len(observed)
    if end > len(expected):
        _byte_problem(result, number, epoch, len(expected), observed, len(expected) - offset)
        return
    if final and end != len(expected):
        _byte_problem(result, number, epoch, end, observed, len(observed))
        return
    result.bytes_checked += len(observed)

    # ENTRY FLAGS
    for frame in range(len(observed) // FRAME_BYTES):
        flagged = frame in observed_entries
        wanted = (offset // FRAME_BYTES + frame) in epoch.entries
        if flagged != wanted:
            where = offset + frame * FRAME_BYTES
            result.problem(f"stream {number} frame at byte offset {where}: entry flag "
                           f"{int(flagged)}, expected {int(wanted)}, in {_context(epoch, where)}")
            return

    # TIMESTAMPS
    for stamp in epoch.stamps:
        if not offset <= stamp.offset < end:
            continue
        low = stamp.offset - offset
        value = int.from_bytes(observed[low:low + TIMESTAMP_BYTES], "little")
        result.stamps_checked += 1
        if not _stamp_fits(stamp, observed, low):
            result.problem(f"stream {number} byte offset {stamp.offset}: timestamp 0x{value:x} "
                           f"is outside {_describe_window(stamp)} of the group at cycle "
                           f"{stamp.cycle}")
            return
        if stamp.offset + TIMESTAMP_BYTES > end:
            continue
        if result.last_stamp is not None and value < result.last_stamp:
            result.problem(f"stream {number} byte offset {stamp.offset}: timestamp 0x{value:x} "
                           f"is below the previous 0x{result.last_stamp:x}")
            return
        result.last_stamp = value


def compare_sink(encoder, image, hart, wptr=None, full=False, iptr=None):
    data, entries = hart_stream(image, hart, wptr, iptr)
    return compare_stream(encoder.epochs, data, entries, wrapped=wptr is not None, full=full)


# TRIGGERS
def compare_triggers(groups, observed, latency=TRIGGER_LATENCY):
    """Problems of the observed pulse cycles against the model's trigger groups.

    groups are the presentation cycles of the groups that matched a trigger
    comparator, and observed the cycles in which the trigger was seen high.
    """
    expected = {cycle + latency: cycle for cycle in groups}
    seen = set(observed)
    problems = []
    missing = sorted(set(expected) - seen)
    extra = sorted(seen - set(expected))
    for cycle in missing[:TRIGGER_REPORTS]:
        problems.append(f"no trigger pulse in cycle {cycle} for the group of cycle "
                        f"{expected[cycle]}")
    for cycle in extra[:TRIGGER_REPORTS]:
        problems.append(f"unexpected trigger pulse in cycle {cycle}, with no trigger match "
                        f"in a group of cycle {cycle - latency}")
    hidden = len(missing) + len(extra) - len(problems)
    if hidden > 0:
        problems.append(f"{hidden} more trigger differences")
    if len(observed) != len(seen):
        problems.append("a trigger cycle is listed twice")
    return problems
