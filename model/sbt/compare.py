from .encoder import FRAME_BYTES, PACKET_NAMES, RESTART, SYNC
from .sink import hart_stream

TIMESTAMP_BYTES = 8
TIMESTAMP_WINDOW = 8
RESTART_HEADER = SYNC | RESTART << 4
BLOCK_BYTES = 256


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

    @property
    def ok(self):
        return not self.problems

    def problem(self, text):
        self.problems.append(text)


def compare_stream(epochs, data, entries, wrapped=False):
    """Compare one hart's observed stream with the model's epochs."""
    result = Comparison()
    chunks = [chunk for chunk in _split_restarts(data, entries) if chunk[0]]
    candidates = [(number, epoch) for number, epoch in enumerate(epochs) if epoch.data]
    last_number = candidates[-1][0] if candidates else None
    position = 0

    if not chunks:
        if candidates:
            result.problem("no frames of this hart in the sink, the model expects "
                           f"{len(candidates[-1][1].data)} bytes")
        return result

    # A stream that a restart cut may have lost all its frames, so a chunk can
    # skip streams. A wrapped image can start anywhere in its first stream.
    for chunk_number, (observed, observed_entries) in enumerate(chunks):
        search = wrapped and chunk_number == 0
        match = _find(candidates, position, observed, search)
        if match is None and not search:
            match = _find(candidates, position, observed[:FRAME_BYTES], False)
        if match is None:
            _report_mismatch(result, candidates[position:], observed, search)
            return result

        index, number, epoch, mask, offset = match
        position = index + 1
        _check_chunk(result, number, epoch, mask, offset, observed, observed_entries,
                     final=number == last_number)
        if not result.ok:
            return result

    if position != len(candidates):
        result.problem(f"the stream after restart {candidates[-1][0]} is missing from the sink")
    return result


def _find(candidates, position, observed, search):
    """First stream, and offset in it, that holds the observed bytes."""
    for index in range(position, len(candidates)):
        number, epoch = candidates[index]
        mask = _mask(epoch)
        if search:
            offsets = range(0, len(epoch.data) - len(observed) + 1, FRAME_BYTES)
        else:
            offsets = (0,)
        for offset in offsets:
            if _first_difference(epoch.data, mask, offset, observed) is None:
                return index, number, epoch, mask, offset
    return None


def _report_mismatch(result, candidates, observed, search):
    if not candidates:
        result.problem(f"{len(observed)} observed bytes that the model does not expect")
        return
    number, epoch = candidates[0]
    mask = _mask(epoch)
    offset = max(len(epoch.data) - len(observed), 0) if search else 0
    index = _first_difference(epoch.data, mask, offset, observed)
    if index is None:
        index = min(len(observed), len(epoch.data) - offset)
    _byte_problem(result, number, epoch, offset + index, observed, index)


def _byte_problem(result, number, epoch, where, observed, index):
    expected = f"0x{epoch.data[where]:02x}" if where < len(epoch.data) else "end of stream"
    seen = f"0x{observed[index]:02x}" if index < len(observed) else "end of stream"
    context = _context(epoch, where) if where < len(epoch.data) else "after the last packet"
    result.problem(f"stream {number} byte offset {where}: expected {expected}, observed {seen}, "
                   f"in {context}")


def _check_chunk(result, number, epoch, mask, offset, observed, observed_entries, final):
    expected = epoch.data
    index = _first_difference(expected, mask, offset, observed)
    if index is not None:
        _byte_problem(result, number, epoch, offset + index, observed, index)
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
        if not offset <= stamp.offset <= end - TIMESTAMP_BYTES:
            continue
        low = stamp.offset - offset
        value = int.from_bytes(observed[low:low + TIMESTAMP_BYTES], "little")
        result.stamps_checked += 1
        if abs(value - stamp.timebase) > TIMESTAMP_WINDOW:
            result.problem(f"stream {number} byte offset {stamp.offset}: timestamp 0x{value:x} "
                           f"is outside 0x{stamp.timebase:x} +/- {TIMESTAMP_WINDOW} of the "
                           f"group at cycle {stamp.cycle}")
            return
        if result.last_stamp is not None and value < result.last_stamp:
            result.problem(f"stream {number} byte offset {stamp.offset}: timestamp 0x{value:x} "
                           f"is below the previous 0x{result.last_stamp:x}")
            return
        result.last_stamp = value


def compare_sink(encoder, image, hart, wptr=None):
    data, entries = hart_stream(image, hart, wptr)
    return compare_stream(encoder.epochs, data, entries, wrapped=wptr is not None)
