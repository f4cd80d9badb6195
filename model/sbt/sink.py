from .encoder import FRAME_BYTES

SEGMENT_BYTES = 512
BURST_BYTES = 256
DATA_FRAMES = 31
ENTRY_FLAG = 0x8
HART_MASK = 0x7
SEQUENCE_MODULUS = 16
FILLER = bytes(FRAME_BYTES)


class SinkError(Exception):
    pass


def index_frame(codes, sequence):
    value = sequence << 124
    for number, code in enumerate(codes):
        value |= code << 4 * number
    return value.to_bytes(FRAME_BYTES, "little")


def build_image(streams, weights=None):
    """Funnel per-hart streams into whole segments.

    streams holds (data, entry frame numbers) for harts 0 upward. Each round
    takes up to weight plus one ready frames from every hart in turn, and the
    last segment is closed with filler frames.
    """
    weights = weights or [0] * len(streams)
    queues = []
    for hart, (data, entries) in enumerate(streams):
        if len(data) % FRAME_BYTES:
            raise SinkError(f"hart {hart} stream is not a whole number of frames")
        frames = [(data[offset:offset + FRAME_BYTES],
                   hart | (ENTRY_FLAG if offset // FRAME_BYTES in entries else 0))
                  for offset in range(0, len(data), FRAME_BYTES)]
        queues.append(frames)

    slots = []
    cursors = [0] * len(queues)
    while any(cursor < len(queue) for cursor, queue in zip(cursors, queues)):
        for hart, queue in enumerate(queues):
            take = min(weights[hart] + 1, len(queue) - cursors[hart])
            slots.extend(queue[cursors[hart]:cursors[hart] + take])
            cursors[hart] += take

    while len(slots) % DATA_FRAMES:
        slots.append((FILLER, ENTRY_FLAG))

    image = bytearray()
    for number in range(0, len(slots), DATA_FRAMES):
        segment = slots[number:number + DATA_FRAMES]
        for frame, _ in segment:
            image += frame
        image += index_frame([code for _, code in segment],
                             (number // DATA_FRAMES) % SEQUENCE_MODULUS)
    return bytes(image)


def wrap_image(image, size):
    """Write an image's segments into a circular buffer of size bytes."""
    if size % SEGMENT_BYTES or len(image) % SEGMENT_BYTES:
        raise SinkError("buffer and image must be whole segments")
    buffer = bytearray(size)
    for offset in range(0, len(image), SEGMENT_BYTES):
        where = offset % size
        buffer[where:where + SEGMENT_BYTES] = image[offset:offset + SEGMENT_BYTES]
    return bytes(buffer), len(image) % size


def segments_in_order(image, wptr=None, iptr=None):
    """Whole segments, oldest first.

    A wrapped image starts at wptr. With iptr as well, the image is a whole
    system-memory window that stopped on an error response. Its bursts from
    wptr up to iptr may not have been written, so it is read from the first
    segment at or after iptr up to the last whole segment before wptr.
    """
    if len(image) % SEGMENT_BYTES:
        raise SinkError(f"image of {len(image)} bytes is not whole segments")
    count = len(image) // SEGMENT_BYTES
    first = 0
    if iptr is not None:
        if wptr is None:
            raise SinkError("iptr needs wptr")
        for name, value in (("wptr", wptr), ("iptr", iptr)):
            if value % BURST_BYTES or not 0 <= value <= len(image):
                raise SinkError(f"{name} {value} is not a burst offset in the image")
        # Equal pointers leave nothing to read, because then every burst of
        # the window was in flight at the error.
        ahead = (wptr - iptr) % max(len(image), 1)
        skipped = -iptr % SEGMENT_BYTES
        first = (iptr + skipped) // SEGMENT_BYTES % max(count, 1)
        count = max(ahead - skipped - wptr % SEGMENT_BYTES, 0) // SEGMENT_BYTES
    elif wptr is not None:
        if wptr % SEGMENT_BYTES or not 0 <= wptr < max(len(image), 1):
            raise SinkError(f"wptr {wptr} is not a segment offset in the image")
        first = wptr // SEGMENT_BYTES
    total = len(image) // SEGMENT_BYTES
    for number in range(count):
        where = ((first + number) % total) * SEGMENT_BYTES
        yield image[where:where + SEGMENT_BYTES]


def hart_frames(image, hart, wptr=None, iptr=None):
    """Yield (frame, entry flag) of one hart in sink order, fillers skipped."""
    for segment in segments_in_order(image, wptr, iptr):
        index = int.from_bytes(segment[DATA_FRAMES * FRAME_BYTES:], "little")
        for number in range(DATA_FRAMES):
            code = (index >> 4 * number) & 0xF
            frame = segment[number * FRAME_BYTES:(number + 1) * FRAME_BYTES]
            if code & ENTRY_FLAG and frame[0] == 0:
                continue
            if code & HART_MASK == hart:
                yield frame, bool(code & ENTRY_FLAG)


def hart_stream(image, hart, wptr=None, iptr=None):
    """One hart's bytes and the byte offsets of its entry-point frames."""
    data = bytearray()
    entries = []
    for frame, entry in hart_frames(image, hart, wptr, iptr):
        if entry:
            entries.append(len(data))
        data += frame
    return bytes(data), entries
