import itertools
from typing import NamedTuple

from . import isa
from .config import Config
from .config import DATA_BOTH
from .encoder import DADDR, DATA_MAP_BITS, FRAME_BYTES, JTC, PAD, Encoder, compress
from .records import GROUP_MEMORY, GROUP_RECORDS, GROUP_UNINFERABLE, Memory, Record

# Every address is placed far from the reference, so that each compressed
# address takes 8 bytes and no target can hit the cache or the return stack.
FAR_TARGET = 1 << 62
FAR_START = 1 << 61
FAR_BRANCH = 1 << 60
TRACED = 3
FILTERED = 0
TRACED_MASK = 1 << TRACED
SEARCH_VA = 64
SEARCH_JTC = 16
SEARCH_RAS = 32
LONG_JCOUNT = 16
SEARCH_TABLE = 16
# A data map of 7, 15 or 23 bits is the fullest of its DPMAP length, and
# 23 to 27 bits are every fill that four items can take to a DMAP.
DATA_FILLS = (0, 7, 15, 23, 24, 25, 26, 27)
ITEM_SPACING = 1 << 61  # item g at (2g + 1) << 61 misses at 8 bytes against 0 and every other

KINDS = (isa.KIND_NONE, isa.KIND_BRANCH, isa.KIND_JUMP, isa.KIND_CALL, isa.KIND_IJUMP,
         isa.KIND_ICALL, isa.KIND_RETURN, isa.KIND_SWAP, isa.KIND_XRET, isa.KIND_TRAP)


class Largest(NamedTuple):
    bmap: int
    packets: int
    packets_group: tuple
    bytes: int
    bytes_group: tuple
    padded: int  # bytes plus 15 PAD bytes for every aligned SYNC
    padded_group: tuple


def _items(used, count):
    return tuple(Memory(4 * index, 0, (2 * (used + index) + 1) * ITEM_SPACING & isa.MASK64)
                 for index in range(count))


def _lanes(encoder, lane, used=GROUP_MEMORY):
    """Records for one lane: every kind, with and without a new context, and a filtered one.

    With data trace on, each traced block also comes with every number of
    loads that the group still has room for.
    """
    for name, record in _kinds(encoder, lane):
        yield name, record
        if record.kind == isa.KIND_TRAP or record.priv == FILTERED:
            continue
        for count in range(1, GROUP_MEMORY - used + 1):
            yield f"{name}+{count} loads", record._replace(count=count, size=4 * count,
                                                           memory=_items(used, count))


def _kinds(encoder, lane):
    reference = encoder.reference
    salt = (lane + 1) << 4
    start = (reference + FAR_START + salt) & isa.MASK64
    target = (reference + FAR_TARGET + salt) & isa.MASK64
    branch = (reference + FAR_BRANCH + salt) & isa.MASK64
    for kind in KINDS:
        if kind == isa.KIND_TRAP:
            yield "trap", Record(start, 0, 0, kind, 0, target, TRACED, encoder.context, 8)
            continue
        name = isa.KIND_NAMES[kind]
        taken = 1 if kind == isa.KIND_BRANCH else 0
        to = branch if kind in (isa.KIND_BRANCH, isa.KIND_JUMP, isa.KIND_CALL) else target
        if kind == isa.KIND_NONE:
            to = 0
        yield name, Record(start, 1, 4, kind, taken, to, TRACED, encoder.context, 0)
        yield name + "+context", Record(start, 1, 4, kind, taken, to, TRACED,
                                        encoder.context + 1, 0)
    yield "filtered", Record(start, 1, 4, isa.KIND_NONE, 0, 0, FILTERED, encoder.context, 0)


def _initial_states(bmap, data=False):
    config = Config(va=SEARCH_VA, bmap=bmap, jtc=SEARCH_JTC, ras=SEARCH_RAS,
                    sync_per=1 << 16, priv=TRACED_MASK)
    if data:
        config = config._replace(data_mode=DATA_BOTH, data_table=SEARCH_TABLE)
    closed = Encoder(config)
    closed.enabled = True
    yield "closed", closed
    # An open jump count of 16 or more only adds a long JCOUNT at the first
    # barrier, so it stands for every smaller count.
    fills = DATA_FILLS if data else (0,)
    for fill, stack, data_fill in itertools.product(range(bmap), (0, SEARCH_RAS), fills):
        encoder = Encoder(config)
        encoder.enabled = True
        encoder.open = True
        encoder.reference = 0x0123456789ABCDE0
        encoder.map_count = fill
        encoder.map_bits = (1 << fill) - 1
        encoder.jcount = LONG_JCOUNT
        encoder.ras = [0x7700 + 4 * index for index in range(stack)]
        encoder.cache = [0x5500 + 4 * index for index in range(SEARCH_JTC)]
        encoder.last_next = 0x4000
        encoder.data_count = data_fill
        encoder.data_bits = (1 << data_fill) - 1
        label = f"open, {fill} map bits, jump count {LONG_JCOUNT}, {stack} return entries"
        yield label + (f", {data_fill} data map bits" if data else ""), encoder


def _key(encoder, uninferable, used=0):
    stop_length = compress(encoder.last_next, encoder.reference, encoder.va)[1]
    return (encoder.open, encoder.map_count, min(encoder.jcount, LONG_JCOUNT), bool(encoder.ras),
            uninferable, stop_length, encoder.due and encoder.periodic_due is not None, used,
            encoder.data_count)


def _measure(stream):
    packets = 0
    size = 0
    for packet in stream.packets:
        if packet.type != PAD:
            packets += 1
            size += packet.length
    return packets, size, size + (FRAME_BYTES - 1) * len(stream.entries)


def largest_group(bmap, data=False):
    """Most packets and most bytes of one group of up to four records.

    The search runs lane by lane over every record kind and barrier, and it
    merges states that no later lane can tell apart. With data, loads and
    stores of both kinds are traced with a table of 16 entries, and every
    load misses at 8 bytes.
    """
    metrics = 3
    frontier = {}
    for label, encoder in _initial_states(bmap, data):
        encoder.begin_group(0, 0)
        key = _key(encoder, 0)
        if key not in frontier:
            frontier[key] = (encoder, [0] * metrics, [(label,)] * metrics)

    best = [0] * metrics
    paths = [()] * metrics
    for lane in range(GROUP_RECORDS):
        following = {}
        for key, (encoder, totals, routes) in frontier.items():
            used = key[4]
            items = key[7]
            for name, record in _lanes(encoder, lane, items if data else GROUP_MEMORY):
                extra = 1 if record.kind >= isa.KIND_IJUMP else 0
                if used + extra > GROUP_UNINFERABLE:
                    continue
                child = encoder.clone()
                child.record(record)
                measured = _measure(child.stream)
                if any(packet.type == JTC for packet in child.stream.packets):
                    raise AssertionError("a search target hit the jump-target cache")
                if any(packet.type == DADDR and packet.length != 9
                       for packet in child.stream.packets):
                    raise AssertionError("a search load was sent in fewer than 8 bytes")
                child_key = _key(child, used + extra, items + len(record.memory))
                found = following.get(child_key)
                if found is None:
                    found = (child, [-1] * metrics, [()] * metrics)
                    following[child_key] = found
                for metric in range(metrics):
                    value = totals[metric] + measured[metric]
                    if value > found[1][metric]:
                        found[1][metric] = value
                        found[2][metric] = routes[metric] + (name,)
        frontier = following
        for _, totals, routes in frontier.values():
            for metric in range(metrics):
                if totals[metric] > best[metric]:
                    best[metric] = totals[metric]
                    paths[metric] = routes[metric]
    return Largest(bmap, best[0], paths[0], best[1], paths[1], best[2], paths[2])


def largest_marker(data=False):
    """Most packets and bytes of an overflow or stop marker group."""
    packets = 0
    size = 0
    for _, encoder in _initial_states(32, data):
        for marker in ("overflow_marker", "stop_marker"):
            child = encoder.clone()
            getattr(child, marker)(0)
            measured = _measure(child.stream)
            packets = max(packets, measured[0])
            size = max(size, measured[1])
    return packets, size


def largest_record(bmap):
    """Most packets and bytes of one record, and most bytes of one trap record."""
    packets = 0
    size = 0
    trap_size = 0
    for _, encoder in _initial_states(bmap):
        encoder.begin_group(0, 0)
        for name, record in _lanes(encoder, 0):
            child = encoder.clone()
            child.record(record)
            measured = _measure(child.stream)
            packets = max(packets, measured[0])
            size = max(size, measured[1])
            if name == "trap":
                trap_size = max(trap_size, measured[1])
    return packets, size, trap_size
