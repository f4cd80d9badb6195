from typing import NamedTuple, Optional

from . import decisions as enable_decisions
from . import isa
from .config import (ACTION_START, ACTION_STOP, ACTION_TRIGGER, RANGE_EXCLUDE, RANGE_INCLUDE,
                     RANGE_SINGLE, Config)
from .isa import MASK64, sign_extend
from .records import (GROUP_INSTRUCTIONS, GROUP_MEMORY, GROUP_RECORDS, GROUP_UNINFERABLE,
                      canonical_groups, uninferable)

# PACKET TYPES
PAD = 0x0
MAP = 0x1
PMAP = 0x2
ADDR = 0x3
JTC = 0x4
SYNC = 0x5
TRAP = 0x6
OVF = 0x7
STOP = 0x8
JCOUNT = 0x9
DMAP = 0xA
DPMAP = 0xB
DADDR = 0xC
PACKET_NAMES = ("PAD", "MAP", "PMAP", "ADDR", "JTC", "SYNC", "TRAP", "OVF", "STOP", "JCOUNT",
                "DMAP", "DPMAP", "DADDR")
DATA_TYPES = (DMAP, DPMAP, DADDR)
BARRIER_TYPES = (SYNC, TRAP, STOP, OVF)

# SYNC REASONS
ENABLE = 1
START = 2
PERIODIC = 3
OVERFLOW = 4
RESTART = 5
CONTEXT = 6
ALIGNED_REASONS = (ENABLE, START, PERIODIC, OVERFLOW, RESTART)

FRAME_BYTES = 16
PERIODIC_LAG = 3
JCOUNT_SYNC_LIMIT = 0xFF00
SHORT_JCOUNT_MAX = 15

# DATA TRACE
DATA_MAP_BITS = 28
DATA_INDEX_SHIFT = 1  # entry (P >> DATA_INDEX_SHIFT) mod T
STRIDE_MIN = -(1 << 15)
STRIDE_MAX = (1 << 15) - 1


class ModelError(Exception):
    pass


class Packet(NamedTuple):
    offset: int
    length: int
    type: int
    cycle: int


class Stamp(NamedTuple):
    offset: int  # of the 8 timestamp bytes
    cycle: int
    timebase: int
    low: Optional[int] = None  # window from the logged edges, else timebase +/- 8
    high: Optional[int] = None


class Stream:
    """One hart's byte stream from enable or from a core-domain restart."""

    def __init__(self, config=None):
        self.data = bytearray()
        self.packets = []
        self.stamps = []
        self.entries = set()  # frame numbers that begin with an aligned SYNC
        self.config = config
        self.data_trace = config is not None and config.data_mode != 0
        self._intervals = None

    def intervals(self):
        """(low, high, packets) of every run of packets between barriers and PAD runs."""
        if self._intervals is None or self._intervals[0] != len(self.packets):
            found = []
            run = []
            for packet in self.packets:
                if packet.type in BARRIER_TYPES or packet.type == PAD:
                    if run:
                        found.append((run[0].offset, packet.offset, run))
                    run = []
                else:
                    run.append(packet)
            if run:
                found.append((run[0].offset, len(self.data), run))
            self._intervals = (len(self.packets), found)
        return self._intervals[1]

    def packet_at(self, offset):
        low = 0
        high = len(self.packets)
        while high - low > 1:
            middle = (low + high) // 2
            if self.packets[middle].offset <= offset:
                low = middle
            else:
                high = middle
        return self.packets[low] if self.packets else None


# ADDRESS COMPRESSION
def canonical(address, va):
    return sign_extend(address, va) & MASK64


def trimmed_length(value):
    """Fewest whole bytes whose sign extension restores a signed value."""
    if value < 0:
        value = ~value
    return max(1, (value.bit_length() + 8) // 8)


def compress(target, reference, va):
    mask = (1 << va) - 1
    delta = sign_extend((target - reference) & mask, va)
    xor = sign_extend((target ^ reference) & mask, va)
    delta_length = trimmed_length(delta)
    xor_length = trimmed_length(xor)
    if xor_length < delta_length:
        return 1, xor_length, xor & ((1 << 8 * xor_length) - 1)
    return 0, delta_length, delta & ((1 << 8 * delta_length) - 1)


def expand(form, length, payload, reference, va):
    value = sign_extend(payload, 8 * length)
    mask = (1 << va) - 1
    result = (reference ^ value) if form else (reference + value)
    return canonical(result & mask, va)


# PACKET BODIES
def map_packet(bits, bmap):
    extra = (bmap + 3) // 8
    return bytes([MAP | (bits & 0xF) << 4]) + (bits >> 4).to_bytes(extra, "little")


def pmap_packet(bits, count):
    return (bytes([PMAP | (bits & 0xF) << 4, count | ((bits >> 4) & 7) << 5])
            + (bits >> 7).to_bytes(count // 8, "little"))


def jcount_packet(count):
    if count <= SHORT_JCOUNT_MAX:
        return bytes([JCOUNT | count << 4])
    return bytes([JCOUNT]) + count.to_bytes(2, "little")


def dmap_packet(bits):
    return bytes([DMAP | (bits & 0xF) << 4]) + (bits >> 4).to_bytes(3, "little")


def dpmap_packet(bits, count):
    return (bytes([DPMAP | (bits & 0xF) << 4, count | ((bits >> 4) & 7) << 5])
            + (bits >> 7).to_bytes(count // 8, "little"))


def data_address_packet(address, reference, va):
    delta = sign_extend((address - reference) & ((1 << va) - 1), va)
    length = trimmed_length(delta)
    return bytes([DADDR | (length - 1) << 5]) + (delta & ((1 << 8 * length) - 1)).to_bytes(
        length, "little")


def data_index(place, size):
    return (place >> DATA_INDEX_SHIFT) % size


def data_stride(address, last, va):
    """Stride kept for an entry whose last address was last, 0 when out of range."""
    difference = sign_extend((address - last) & ((1 << va) - 1), va)
    return difference if STRIDE_MIN <= difference <= STRIDE_MAX else 0


def address_packet(packet_type, target, reference, va):
    form, length, payload = compress(target, reference, va)
    return bytes([packet_type | form << 4 | (length - 1) << 5]) + payload.to_bytes(length, "little")


class Encoder:
    def __init__(self, config: Config):
        self.config = config
        self.va = config.va
        self.address_bytes = config.address_bytes
        self.config_code = config.code.to_bytes(2, "little")
        if config.data_code is not None:
            self.config_code += bytes([config.data_code])
        self.epochs = [Stream(config)]
        self.stream = self.epochs[0]
        self.enabled = False
        self.pending_restart = False
        self.cycle = 0
        self.timebase = 0
        self.triggers = []  # cycle of every group with a trigger match
        self._setup_comparators()
        self._clear()

    def _clear(self):
        self.open = False
        self.map_bits = 0
        self.map_count = 0
        self.jcount = 0
        self.ras = []
        self.cache = [None] * self.config.jtc
        self.cache_next = 0
        self.reference = 0
        self._clear_data()
        self.counter = 0
        self.admitted = 0
        self.periodic_due = None
        self.due = False
        self.pending_overflow = False
        self.pending_enable = False
        self.context = 0
        self.last_next = 0
        self.session = False
        self.trace_on = True
        self.inside = [False] * len(self.ranges)
        self.group_trigger = False

    # COMPARATORS
    def _setup_comparators(self):
        config = self.config
        va = self.va
        addresses = [canonical(address, va) for address in config.cmp_addr]
        self.ranges = []  # (low, high, mode, action) of each pair
        self.single = []  # (address, action) of each address comparator not in a range
        for pair, mode in enumerate(config.range_mode):
            low = 2 * pair
            if mode == RANGE_SINGLE:
                self.single += [(addresses[index], config.cmp_action[index])
                                for index in (low, low + 1) if config.cmp_action[index]]
            else:
                self.ranges.append((addresses[low], addresses[low + 1], mode,
                                    config.cmp_action[low]))
        self.contexts = [(value, mask, action) for value, mask, action
                         in zip(config.ctx_value, config.ctx_mask, config.ctx_action) if action]
        actions = ([action for _, action in self.single] + [entry[3] for entry in self.ranges]
                   + [action for _, _, action in self.contexts])
        self.start_armed = ACTION_START in actions

    def _session(self):
        """Start/stop state and range history as the hart's enable rises."""
        if not self.session:
            self.session = True
            self.trace_on = not self.start_armed
            self.inside = [False] * len(self.ranges)

    def _judge(self, record):
        """Actions that matched a block, as a set of action codes."""
        hits = set()
        if record.kind == isa.KIND_TRAP:
            return hits
        start = canonical(record.start, self.va)
        for address, action in self.single:
            if (address - start) & MASK64 < record.size:
                hits.add(action)
        for value, mask, action in self.contexts:
            if not (record.context ^ value) & mask:
                hits.add(action)
        for index, (low, high, _, action) in enumerate(self.ranges):
            inside = low <= start < high
            if inside and not self.inside[index]:
                hits.add(action)
            self.inside[index] = inside
        return hits

    def _passes(self, record):
        """Privilege and range filters. A trap record is judged as its handler's first block."""
        if not (self.config.priv >> record.priv) & 1:
            return False
        address = record.target if record.kind == isa.KIND_TRAP else record.start
        address = canonical(address, self.va)
        included = None
        for low, high, mode, _ in self.ranges:
            inside = low <= address < high
            if mode == RANGE_EXCLUDE and inside:
                return False
            if mode == RANGE_INCLUDE:
                included = included or inside
        return included is not False

    # EMISSION
    def _put(self, packet_type, body):
        stream = self.stream
        stream.packets.append(Packet(len(stream.data), len(body), packet_type, self.cycle))
        stream.data += body
        self.counter += 1

    def _put_data(self, packet_type, body):
        stream = self.stream
        stream.packets.append(Packet(len(stream.data), len(body), packet_type, self.cycle))
        stream.data += body

    def _pad(self):
        stream = self.stream
        gap = -len(stream.data) % FRAME_BYTES
        if gap:
            stream.packets.append(Packet(len(stream.data), gap, PAD, self.cycle))
            stream.data += bytes(gap)

    def _contents(self, address, priv, context):
        mask = (1 << 8 * self.address_bytes) - 1
        return (self.config_code + bytes([priv & 3])
                + (address & mask).to_bytes(self.address_bytes, "little")
                + (context & 0xFFFFFFFF).to_bytes(4, "little")
                + (self.timebase & MASK64).to_bytes(8, "little"))

    def _prefix(self):
        """Packets ahead of a barrier. The barrier then clears the stride table."""
        if self.data_count:
            self._put_data(DPMAP, dpmap_packet(self.data_bits, self.data_count))
        self._clear_data()
        if self.map_count:
            self._put(PMAP, pmap_packet(self.map_bits, self.map_count))
            self.map_bits = 0
            self.map_count = 0
        if self.jcount:
            self._put(JCOUNT, jcount_packet(self.jcount))
            self.jcount = 0

    def _clear_data(self):
        self.data_bits = 0
        self.data_count = 0
        self.data_entries = [None] * self.config.data_table  # (last, stride) or None
        self.data_previous = 0

    def _clear_predictors(self):
        self.ras.clear()
        if self.cache:
            self.cache = [None] * len(self.cache)
            self.cache_next = 0

    # BARRIERS
    def _sync(self, start, priv, context, reason):
        self._prefix()
        aligned = reason != CONTEXT
        if aligned:
            self._pad()
            self.stream.entries.add(len(self.stream.data) // FRAME_BYTES)
        offset = len(self.stream.data)
        self._put(SYNC, bytes([SYNC | reason << 4]) + self._contents(start, priv, context))
        self.stream.stamps.append(Stamp(offset + 6 + len(self.config_code) + self.address_bytes,
                                        self.cycle, self.timebase))
        if aligned:
            self.counter = 0
            self.periodic_due = None
        self.reference = start
        self._clear_predictors()
        self.open = True
        self.context = context
        self.pending_restart = False
        self.pending_overflow = False
        self.pending_enable = False

    def _trap(self, epc, handler, priv, context, cause):
        self._prefix()
        form, length, payload = compress(epc, self.reference, self.va)
        offset = len(self.stream.data)
        self._put(TRAP, bytes([TRAP | form << 4 | (length - 1) << 5, cause & 0x7F])
                  + payload.to_bytes(length, "little") + self._contents(handler, priv, context))
        self.stream.stamps.append(
            Stamp(offset + 7 + len(self.config_code) + length + self.address_bytes, self.cycle,
                  self.timebase))
        self.reference = handler
        self._clear_predictors()
        self.context = context

    def _close(self, packet_type):
        self._prefix()
        self._put(packet_type, address_packet(packet_type, self.last_next, self.reference, self.va))
        self.open = False

    # TARGETS
    def _bit(self, value):
        self.map_bits |= value << self.map_count
        self.map_count += 1
        self.jcount = 0
        if self.map_count == self.config.bmap:
            self._put(MAP, map_packet(self.map_bits, self.config.bmap))
            self.map_bits = 0
            self.map_count = 0

    def _target(self, target, cacheable):
        cache = self.cache
        if cacheable and cache:
            if target in cache:
                self._put(JTC, bytes([JTC | cache.index(target) << 4]))
            else:
                self._put(ADDR, address_packet(ADDR, target, self.reference, self.va))
                cache[self.cache_next] = target
                self.cache_next = (self.cache_next + 1) % len(cache)
        else:
            self._put(ADDR, address_packet(ADDR, target, self.reference, self.va))
        self.reference = target
        self.jcount = 0

    def _return(self, target):
        if self.ras:
            popped = self.ras.pop()
            if popped == target:
                self._bit(1)
                self.reference = target
                return
            self._bit(0)
        self._target(target, False)

    # DATA ITEMS
    def _items(self, record):
        if not self.config.data_mode:
            return
        for item in record.memory:
            if self.config.traces(item.store):
                self.counter += 1
                self._item((record.start + item.offset) & MASK64, canonical(item.address, self.va))

    def _item(self, place, address):
        va = self.va
        entries = self.data_entries
        if not entries:
            self._put_data(DADDR, data_address_packet(address, self.data_previous, va))
            self.data_previous = address
            return
        index = data_index(place, len(entries))
        entry = entries[index]
        hit = entry is not None and (entry[0] + entry[1] - address) & ((1 << va) - 1) == 0
        self.data_bits |= hit << self.data_count
        self.data_count += 1
        if self.data_count == DATA_MAP_BITS:
            self._put_data(DMAP, dmap_packet(self.data_bits))
            self.data_bits = 0
            self.data_count = 0
        if not hit:
            reference = entry[0] if entry else self.data_previous
            self._put_data(DADDR, data_address_packet(address, reference, va))
        entries[index] = (address, data_stride(address, entry[0], va) if entry else 0)
        self.data_previous = address

    def _push(self, address):
        if self.config.ras:
            if len(self.ras) == self.config.ras:
                del self.ras[0]
            self.ras.append(address)

    # GROUPS AND MARKERS
    def group(self, records, cycle=0, timebase=0):
        """An admitted group."""
        self.begin_group(cycle, timebase)
        for record in records:
            self.record(record)
        self.end_group()

    def begin_group(self, cycle, timebase):
        self.cycle = cycle
        self.timebase = timebase
        self._session()
        self.group_trigger = False
        if not self.enabled:
            self.enabled = True
            self.pending_enable = True
        self.admitted += 1
        self.due = self.periodic_due is not None and self.admitted >= self.periodic_due

    def end_group(self):
        if self.group_trigger:
            self.triggers.append(self.cycle)
        if self.periodic_due is None and (self.counter >= self.config.sync_per
                                          or self.jcount >= JCOUNT_SYNC_LIMIT):
            self.periodic_due = self.admitted + PERIODIC_LAG

    def record(self, record):
        hits = self._judge(record)
        if ACTION_START in hits:
            self.trace_on = True
        if ACTION_TRIGGER in hits:
            self.group_trigger = True
        self._encode(record)
        if ACTION_STOP in hits:
            self.trace_on = False

    def _encode(self, record):
        kind = record.kind
        va = self.va
        start = canonical(record.start, va)
        target = canonical(record.target, va)

        if not (self.trace_on and self._passes(record)):
            if self.open:
                self._close(STOP)
            return

        if kind == isa.KIND_TRAP:
            if self.open:
                self._trap(start, target, record.priv, record.context, record.cause)
                self.last_next = target
            return

        # SYNC POINT
        reason = 0
        if not self.open:
            if self.pending_restart:
                reason = RESTART
            elif self.pending_overflow:
                reason = OVERFLOW
            elif self.pending_enable:
                reason = ENABLE
            else:
                reason = START
        elif self.due and self.periodic_due is not None:
            reason = PERIODIC
        elif record.context != self.context:
            reason = CONTEXT
        if reason:
            self._sync(start, record.priv, record.context, reason)

        # BLOCK END
        fall = canonical(start + record.size, va)
        following = target
        if kind == isa.KIND_NONE:
            following = fall
        elif kind == isa.KIND_BRANCH:
            self._bit(record.taken)
            if not record.taken:
                following = fall
        elif kind == isa.KIND_JUMP:
            self.jcount += 1
        elif kind == isa.KIND_CALL:
            self.jcount += 1
            self._push(fall)
        elif kind == isa.KIND_IJUMP:
            self._target(target, True)
        elif kind == isa.KIND_ICALL:
            self._target(target, True)
            self._push(fall)
        elif kind == isa.KIND_RETURN:
            self._return(target)
        elif kind == isa.KIND_SWAP:
            self._return(target)
            self._push(fall)
        elif kind == isa.KIND_XRET:
            self._target(target, False)
        else:
            raise ModelError(f"record kind {kind} at cycle {self.cycle}")
        self.last_next = following
        self.context = record.context
        self._items(record)

    def clone(self):
        """Copy of the state with a fresh, empty stream."""
        other = Encoder.__new__(Encoder)
        other.__dict__.update(self.__dict__)
        other.ras = list(self.ras)
        other.cache = list(self.cache)
        other.inside = list(self.inside)
        other.triggers = list(self.triggers)
        other.data_entries = list(self.data_entries)
        other.stream = Stream(self.config)
        other.epochs = [other.stream]
        return other

    def disabled_group(self, cycle=0):
        # A disable's stop marker can wait for a credit or for the overflow
        # marker of a drop. Groups in between are not traced and the trace
        # stays open until the marker closes it.
        if self.open:
            return
        self.enabled = False
        self.session = False

    def dropped_group(self, records, cycle=0):
        """A group dropped for overflow. Only the comparators see it.

        Returns False when the group has no demand, which the ingress must
        admit instead. A trap record that passes counts as demand, and so
        does any record while the trace is open, because it would carry a
        STOP or be traced.
        """
        self.cycle = cycle
        self._session()
        hits = set()
        demand = self.open
        for record in records:
            found = self._judge(record)
            if ACTION_START in found:
                self.trace_on = True
            if self.trace_on and self._passes(record):
                demand = True
            if ACTION_STOP in found:
                self.trace_on = False
            hits |= found
        if ACTION_TRIGGER in hits:
            self.triggers.append(cycle)
        return demand

    def overflow_marker(self, cycle=0):
        self.cycle = cycle
        # An open trace with the start/stop state off owes a STOP that no
        # record carried, because its records were dropped. It follows the
        # OVF with the same address, and the next SYNC has reason start.
        if self.open:
            self._close(OVF)
            if self.session and not self.trace_on:
                self._close(STOP)
                return
        self.pending_overflow = True

    def stop_marker(self, cycle=0):
        self.cycle = cycle
        if self.open:
            self._close(STOP)
        self._pad()
        self.enabled = False
        self.session = False
        self.pending_overflow = False

    def restart(self, cycle=0):
        self.cycle = cycle
        self.stream = Stream(self.config)
        self.epochs.append(self.stream)
        self._clear()
        self.enabled = False
        self.pending_restart = True

    def output(self):
        """Epochs joined, each cut by a restart kept to its whole frames."""
        data = bytearray()
        for stream in self.epochs[:-1]:
            data += stream.data[:len(stream.data) - len(stream.data) % FRAME_BYTES]
        return bytes(data + self.epochs[-1].data)


# RUNNERS
def encode_commit_records(records, config):
    """Canonical grouping, one group a cycle, then a stop marker with flush."""
    encoder = Encoder(config)
    groups = canonical_groups(records)
    for index, group in enumerate(groups):
        encoder.group(group, index, index)
    encoder.stop_marker(len(groups))
    return encoder


DECISION_ORDER = {"R": 0, "O": 1, "S": 1, "A": 2, "D": 2, "N": 2}


def check_group(records, cycle):
    """Refuse a group that breaks the core's guarantees at the retire interface."""
    if not 1 <= len(records) <= GROUP_RECORDS:
        raise ModelError(f"cycle {cycle}: {len(records)} records in a group")
    if sum(record.count for record in records) > GROUP_INSTRUCTIONS:
        raise ModelError(f"cycle {cycle}: more than {GROUP_INSTRUCTIONS} instructions")
    if sum(1 for record in records if uninferable(record.kind)) > GROUP_UNINFERABLE:
        raise ModelError(f"cycle {cycle}: more than {GROUP_UNINFERABLE} uninferable records")
    if sum(len(record.memory) for record in records) > GROUP_MEMORY:
        raise ModelError(f"cycle {cycle}: more than {GROUP_MEMORY} memory records")
    for record in records:
        if record.kind == isa.KIND_TRAP:
            if record.count or record.size:
                raise ModelError(f"cycle {cycle}: trap record with instructions")
        elif not 1 <= record.count <= GROUP_INSTRUCTIONS:
            raise ModelError(f"cycle {cycle}: block of {record.count} instructions")


def encode_driven(groups, decisions, config, pending_restart=False):
    """Encode the groups the testbench drove, following the ingress decisions.

    The traced or not-traced decision of each group is judged against the
    enable changes of the log, and the verdict is kept on the encoder. A
    session that follows a fabric reset starts with pending_restart set when
    no SYNC has carried the last core-domain restart yet.
    """
    encoder = Encoder(config)
    encoder.pending_restart = pending_restart
    encoder.enable_verdict = enable_decisions.judge(decisions)
    encoder.drop_problems = []
    decisions, _ = enable_decisions.split(decisions)
    index = 0
    previous_cycle = None
    previous_rank = -1
    marker_cycle = None
    overflow_cycle = None

    for cycle, code in decisions:
        rank = DECISION_ORDER[code]
        if previous_cycle is not None and (cycle < previous_cycle or (
                cycle == previous_cycle and (rank < previous_rank
                                             or rank == previous_rank != 1))):
            raise ModelError(f"decision {code} at cycle {cycle} is out of order")
        if cycle != previous_cycle:
            marker_cycle = None
        previous_cycle = cycle
        previous_rank = rank

        if code == "R":
            encoder.restart(cycle)
        elif code == "O":
            encoder.overflow_marker(cycle)
            marker_cycle = cycle
            overflow_cycle = cycle
        elif code == "S":
            encoder.stop_marker(cycle)
            marker_cycle = cycle
        else:
            if index >= len(groups):
                raise ModelError(f"decision {code} at cycle {cycle} has no group")
            group = groups[index]
            index += 1
            if group.cycle != cycle:
                raise ModelError(f"decision {code} at cycle {cycle} pairs with the group "
                                 f"at cycle {group.cycle}")
            check_group(group.records, cycle)
            if code == "A":
                if marker_cycle == cycle:
                    raise ModelError(f"cycle {cycle}: marker in the cycle of an admitted group")
                encoder.group(group.records, cycle, group.timebase)
            elif code == "D":
                # The group decided in the overflow marker's cycle is dropped
                # whatever its demand.
                if not encoder.dropped_group(group.records, cycle) and overflow_cycle != cycle:
                    encoder.drop_problems.append(
                        f"group of cycle {cycle} dropped, but it traces nothing and has no barrier")
            elif code == "N":
                encoder.disabled_group(cycle)

    if index != len(groups):
        raise ModelError(f"{len(groups) - index} groups have no decision")
    return encoder
