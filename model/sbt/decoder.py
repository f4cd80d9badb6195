from typing import NamedTuple

from . import config as config_module
from . import isa
from .encoder import (ADDR, ALIGNED_REASONS, CONTEXT, DADDR, DATA_MAP_BITS, DMAP, DPMAP, ENABLE,
                      FRAME_BYTES, JCOUNT, JTC, MAP, OVF, OVERFLOW, PACKET_NAMES, PERIODIC, PMAP,
                      RESTART, START, STOP, SYNC, TRAP, canonical, data_index, data_stride, expand)
from .isa import MASK64, sign_extend

JUMP_LIMIT = 0x10000  # direct jumps between two decisions before the walk counts as lost
WALK_LIMIT = 1 << 24
UNMEASURED_GAPS = ("stop", "end of image")  # no position is owed after them
REASON_NAMES = {ENABLE: "enable", START: "start", PERIODIC: "periodic", OVERFLOW: "overflow",
                RESTART: "restart", CONTEXT: "context"}


class DecodeError(Exception):
    pass


class Regain(NamedTuple):
    """How many packets after a gap the decoder had the exact PC again.

    position is the number of packets decoded before the gap, and distance
    counts the packets from the first one after the gap up to and including
    the SYNC or TRAP that gave the PC, or the STOP that ended the trace. A gap
    still open at the end of the stream has an empty closed_by, and its
    distance is the number of packets that followed it.
    """
    reason: str
    position: int
    distance: int
    closed_by: str


def config_bytes(code):
    """Bytes that a config field adds beyond the fixed fields: address and data config."""
    return config_module.from_code(code).address_bytes + config_module.has_data_code(code)


def contents_config(data, pos):
    """Config of the sync contents at pos, with its data config byte when there is one."""
    code = data[pos] | data[pos + 1] << 8
    data_code = data[pos + 2] if config_module.has_data_code(code) else None
    return config_module.from_code(code, data_code), 2 + (data_code is not None)


def packet_length(data, pos, bmap):
    """Length of the packet at pos, or None when it runs past the data."""
    header = data[pos]
    packet_type = header & 0xF
    end = len(data)
    if packet_type == MAP:
        if bmap is None:
            raise DecodeError(f"MAP at offset {pos} before any SYNC")
        return 1 + (bmap + 3) // 8
    if packet_type == PMAP:
        if pos + 1 >= end:
            return None
        count = data[pos + 1] & 31
        if count == 0:
            raise DecodeError(f"PMAP of 0 bits at offset {pos}")
        return 2 + count // 8
    if packet_type in (ADDR, OVF, STOP):
        return 2 + (header >> 5)
    if packet_type == JTC:
        return 1
    if packet_type == SYNC:
        if pos + 2 >= end:
            return None
        return 16 + config_bytes(data[pos + 1] | data[pos + 2] << 8)
    if packet_type == TRAP:
        length = 1 + (header >> 5)
        where = pos + 2 + length
        if where + 1 >= end:
            return None
        return 17 + length + config_bytes(data[where] | data[where + 1] << 8)
    if packet_type == JCOUNT:
        return 1 if header >> 4 else 3
    if packet_type == DMAP:
        return 1 + (DATA_MAP_BITS - 4) // 8
    if packet_type == DPMAP:
        if pos + 1 >= end:
            return None
        count = data[pos + 1] & 31
        if count == 0 or count >= DATA_MAP_BITS:
            raise DecodeError(f"DPMAP of {count} bits at offset {pos}")
        return 2 + count // 8
    if packet_type == DADDR:
        if header & 0x10:
            raise DecodeError(f"DADDR with bit 4 set at offset {pos}")
        return 2 + (header >> 5)
    raise DecodeError(f"reserved header 0x{header:02x} at offset {pos}")


def scan_packets(data, bmap=None):
    """Yield (offset, length, type) for a stream that starts at a packet boundary."""
    pos = 0
    while pos < len(data):
        header = data[pos]
        if header == 0:
            pos += 1
            continue
        length = packet_length(data, pos, bmap)
        if length is None or pos + length > len(data):
            raise DecodeError(f"stream ends inside a packet at offset {pos}")
        packet_type = header & 0xF
        if packet_type == SYNC:
            bmap = config_module.from_code(data[pos + 1] | data[pos + 2] << 8).bmap
        elif packet_type == TRAP:
            where = pos + 3 + (header >> 5)
            bmap = config_module.from_code(data[where] | data[where + 1] << 8).bmap
        yield pos, length, packet_type
        pos += length


def entry_frames(data):
    """Frames that begin with an aligned SYNC."""
    frames = set()
    for offset, _, packet_type in scan_packets(data):
        if packet_type == SYNC and offset % FRAME_BYTES == 0 \
                and data[offset] >> 4 in ALIGNED_REASONS:
            frames.add(offset // FRAME_BYTES)
    return frames


class Decoder:
    def __init__(self, image):
        self.image = image
        self.segments = [[]]
        self.gaps = []
        self.errors = []
        self.config = None
        self.pc = None
        self.priv = 0
        self.context = 0
        self.reference = 0
        self.ras = []
        self.cache = []
        self.cache_next = 0
        self.bits = []
        self.targets = []
        self.jcount = 0
        self.data_config = config_module.Config()
        self._clear_data()
        self.addresses = [[]]  # (index in the segment, address, VA) of every decoded item
        self.kept = 0
        self.packets = 0
        self.open_gaps = []
        self.regains = []

    # STATE
    def _gap(self, reason, after=False):
        self.gaps.append(reason)
        if reason not in UNMEASURED_GAPS:
            self.open_gaps.append((reason, self.packets + (1 if after else 0)))
        if self.segments[-1]:
            self.segments.append([])
            self.addresses.append([])
        self.pc = None
        self.bits = []
        self.targets = []
        self.jcount = 0
        self._clear_data()

    def _regain(self, closed_by):
        for reason, position in self.open_gaps:
            self.regains.append(Regain(reason, position, self.packets - position + 1, closed_by))
        self.open_gaps = []

    def _error(self, message):
        self.errors.append(message)
        self._gap("decode error")

    def _clear_data(self):
        self.data_bits = []
        self.data_addresses = []
        self.data_bit_index = 0
        self.data_address_index = 0
        self.data_entries = [None] * self.data_config.data_table
        self.data_previous = 0

    def _load_contents(self, data, pos):
        self.config, fields = contents_config(data, pos)
        self.data_config = self.config
        pos += fields - 2
        size = self.config.address_bytes
        address = int.from_bytes(data[pos + 3:pos + 3 + size], "little")
        address = canonical(sign_extend(address, 8 * size), self.config.va)
        self.priv = data[pos + 2] & 3
        self.context = int.from_bytes(data[pos + 3 + size:pos + 7 + size], "little")
        self._clear_data()
        self.reference = address
        self.ras = []
        self.cache = [None] * self.config.jtc
        self.cache_next = 0
        self.bits = []
        self.targets = []
        self.jcount = 0
        return address

    def _push(self, address):
        depth = self.config.ras
        if depth:
            if len(self.ras) == depth:
                del self.ras[0]
            self.ras.append(address)

    def _take(self, index, cacheable, pc):
        if index >= len(self.targets):
            raise DecodeError(f"no target left for the transfer at 0x{pc:x}")
        entry = self.targets[index]
        if entry[0] == ADDR:
            value = expand(entry[1], entry[2], entry[3], self.reference, self.config.va)
            if cacheable and self.cache:
                self.cache[self.cache_next] = value
                self.cache_next = (self.cache_next + 1) % len(self.cache)
        else:
            if not cacheable:
                raise DecodeError(f"cache index for the return at 0x{pc:x}")
            if entry[1] >= len(self.cache) or self.cache[entry[1]] is None:
                raise DecodeError(f"empty cache entry {entry[1]} at 0x{pc:x}")
            value = self.cache[entry[1]]
        self.reference = value
        return value

    # DATA ITEMS
    def _item(self, pc, out):
        """Address of the traced memory instruction at pc, from the data sub-stream."""
        va = self.config.va
        entries = self.data_entries
        entry = None
        hit = False
        if entries:
            if self.data_bit_index >= len(self.data_bits):
                raise DecodeError(f"no data map bit left for the access at 0x{pc:x}")
            hit = self.data_bits[self.data_bit_index]
            self.data_bit_index += 1
            index = data_index(pc, len(entries))
            entry = entries[index]
        if hit:
            if entry is None:
                raise DecodeError(f"data map hit on an empty table entry at 0x{pc:x}")
            address = canonical((entry[0] + entry[1]) & ((1 << va) - 1), va)
        else:
            if self.data_address_index >= len(self.data_addresses):
                raise DecodeError(f"no DADDR left for the access at 0x{pc:x}")
            length, payload = self.data_addresses[self.data_address_index]
            self.data_address_index += 1
            reference = entry[0] if entry else self.data_previous
            address = expand(0, length, payload, reference, va)
        if entries:
            entries[index] = (address, data_stride(address, entry[0], va) if entry else 0)
        self.data_previous = address
        self.addresses[-1].append((len(out) - 1, address, va))

    def _memory(self, info, pc, out):
        if info.memory != isa.NOT_MEMORY and self.data_config.traces(info.memory):
            self._item(pc, out)

    # WALK
    def _follow(self, out):
        """Walk until every bit and target is used, and return the pc reached."""
        image = self.image
        bits = self.bits
        pc = self.pc
        bit_index = 0
        target_index = 0
        jumps = 0
        bit_total = len(bits)
        target_total = len(self.targets)

        while bit_index < bit_total or target_index < target_total:
            info = image.instruction(pc)
            if info is None:
                raise DecodeError(f"no code at 0x{pc:x}")
            out.append(pc)
            cls = info.cls
            fall = (pc + info.length) & MASK64
            if cls == isa.BRANCH:
                if bit_index >= bit_total:
                    raise DecodeError(f"no map bit left for the branch at 0x{pc:x}")
                taken = bits[bit_index]
                bit_index += 1
                pc = (pc + info.offset) & MASK64 if taken else fall
                jumps = 0
                self.kept = len(out)
            elif cls == isa.JAL:
                if info.kind == isa.KIND_CALL:
                    self._push(fall)
                pc = (pc + info.offset) & MASK64
                jumps += 1
                if jumps > JUMP_LIMIT:
                    raise DecodeError(f"endless direct jumps at 0x{pc:x}")
            elif cls == isa.JALR or cls == isa.XRET:
                kind = info.kind
                if kind in (isa.KIND_RETURN, isa.KIND_SWAP) and self.ras:
                    popped = self.ras.pop()
                    if bit_index >= bit_total:
                        raise DecodeError(f"no map bit left for the return at 0x{pc:x}")
                    hit = bits[bit_index]
                    bit_index += 1
                    if hit:
                        target = popped
                        self.reference = popped
                    else:
                        target = self._take(target_index, False, pc)
                        target_index += 1
                else:
                    cacheable = kind in (isa.KIND_IJUMP, isa.KIND_ICALL)
                    target = self._take(target_index, cacheable, pc)
                    target_index += 1
                if kind in (isa.KIND_ICALL, isa.KIND_SWAP):
                    self._push(fall)
                pc = canonical(target, self.config.va)
                jumps = 0
                self.kept = len(out)
            else:
                self._memory(info, pc, out)
                pc = fall
        return pc

    def _walk(self, resolve_point):
        """Use every bit and target, then follow the counted jumps to the point."""
        pc = self._follow(self.segments[-1])

        image = self.image
        out = self.segments[-1]
        point = resolve_point()
        jumps = 0
        steps = 0
        while pc != point or jumps != self.jcount:
            info = image.instruction(pc)
            if info is None:
                raise DecodeError(f"no code at 0x{pc:x} on the way to 0x{point:x}")
            cls = info.cls
            if cls == isa.JAL:
                if jumps == self.jcount:
                    raise DecodeError(f"direct jump at 0x{pc:x} beyond the count of "
                                      f"{self.jcount} on the way to 0x{point:x}")
                jumps += 1
                out.append(pc)
                if info.kind == isa.KIND_CALL:
                    self._push((pc + info.length) & MASK64)
                pc = (pc + info.offset) & MASK64
            elif cls in (isa.BRANCH, isa.JALR, isa.XRET):
                raise DecodeError(f"transfer at 0x{pc:x} on the way to 0x{point:x}")
            else:
                out.append(pc)
                self._memory(info, pc, out)
                pc = (pc + info.length) & MASK64
            steps += 1
            if steps > WALK_LIMIT:
                raise DecodeError(f"point 0x{point:x} not reached")

        if self.data_bit_index != len(self.data_bits) \
                or self.data_address_index != len(self.data_addresses):
            raise DecodeError(f"{len(self.data_bits) - self.data_bit_index} data map bits and "
                              f"{len(self.data_addresses) - self.data_address_index} DADDRs "
                              f"left at 0x{point:x}")
        self.pc = pc
        self.bits = []
        self.targets = []
        self.jcount = 0
        self._clear_data()

    def _drain(self):
        """Walk as far as the bits and targets held at the end of a cut image reach.

        The walk keeps the PCs up to the last decision it took. Any error after
        that is ignored, because the cut can hide a trap or a barrier ahead of it.
        """
        out = self.segments[-1]
        self.kept = len(out)
        try:
            self._follow(out)
        except DecodeError:
            pass
        del out[self.kept:]
        self.addresses[-1] = [item for item in self.addresses[-1] if item[0] < self.kept]

    def _barrier(self, resolve_point):
        if self.pc is None:
            self.bits = []
            self.targets = []
            self.jcount = 0
            self._clear_data()
            return True
        try:
            self._walk(resolve_point)
        except DecodeError as error:
            self._error(str(error))
            return False
        return True

    # PACKETS
    def _packet(self, data, pos, length):
        header = data[pos]
        packet_type = header & 0xF

        if packet_type in (MAP, PMAP, ADDR, JTC, JCOUNT, DMAP, DPMAP, DADDR) and self.pc is None:
            return
        if packet_type == MAP:
            value = header >> 4 | int.from_bytes(data[pos + 1:pos + length], "little") << 4
            self.bits.extend((value >> index) & 1 for index in range(self.config.bmap))
        elif packet_type == PMAP:
            count = data[pos + 1] & 31
            value = (header >> 4 | (data[pos + 1] >> 5) << 4
                     | int.from_bytes(data[pos + 2:pos + length], "little") << 7)
            self.bits.extend((value >> index) & 1 for index in range(count))
        elif packet_type == ADDR:
            size = length - 1
            self.targets.append((ADDR, (header >> 4) & 1, size,
                                 int.from_bytes(data[pos + 1:pos + length], "little")))
        elif packet_type == JTC:
            self.targets.append((JTC, header >> 4))
        elif packet_type == JCOUNT:
            count = header >> 4 if header >> 4 else data[pos + 1] | data[pos + 2] << 8
            self.jcount += count
        elif packet_type == DMAP:
            value = header >> 4 | int.from_bytes(data[pos + 1:pos + length], "little") << 4
            self.data_bits.extend((value >> index) & 1 for index in range(DATA_MAP_BITS))
        elif packet_type == DPMAP:
            count = data[pos + 1] & 31
            value = (header >> 4 | (data[pos + 1] >> 5) << 4
                     | int.from_bytes(data[pos + 2:pos + length], "little") << 7)
            self.data_bits.extend((value >> index) & 1 for index in range(count))
        elif packet_type == DADDR:
            self.data_addresses.append((length - 1,
                                        int.from_bytes(data[pos + 1:pos + length], "little")))
        elif packet_type == SYNC:
            sync_config, fields = contents_config(data, pos + 1)
            size = sync_config.address_bytes
            where = pos + 2 + fields
            address = int.from_bytes(data[where:where + size], "little")
            address = canonical(sign_extend(address, 8 * size), sync_config.va)
            if header >> 4 == RESTART:
                self._gap("restart")
            else:
                self._barrier(lambda: address)
            self.pc = self._load_contents(data, pos + 1)
            self._regain(f"SYNC {REASON_NAMES.get(header >> 4, header >> 4)}")
        elif packet_type == TRAP:
            size = 1 + (header >> 5)
            form = (header >> 4) & 1
            payload = int.from_bytes(data[pos + 2:pos + 2 + size], "little")
            self._barrier(lambda: expand(form, size, payload, self.reference, self.config.va))
            self.pc = self._load_contents(data, pos + 2 + size)
            self._regain("TRAP")
        elif packet_type in (STOP, OVF):
            size = length - 1
            form = (header >> 4) & 1
            payload = int.from_bytes(data[pos + 1:pos + length], "little")
            if self.pc is not None:
                self._barrier(lambda: expand(form, size, payload, self.reference,
                                             self.config.va))
            if packet_type == STOP:
                self._regain("STOP")
            self._gap("overflow" if packet_type == OVF else "stop", after=True)

    def run(self, data, entries=None, wrapped=False, full=False):
        """Decode one hart's stream. entries are byte offsets of entry-point frames.

        With full the stream ends where the sink stopped, so a packet cut at the
        end is dropped and the end is a gap.
        """
        entries = sorted(entries or ())
        pos = 0
        if wrapped:
            self._gap("wrapped image start")
            pos = entries[0] if entries else len(data)
        following = 0
        end = len(data)
        cut = False

        while pos < end:
            while following < len(entries) and entries[following] <= pos:
                following += 1
            limit = entries[following] if following < len(entries) else end
            header = data[pos]
            if header == 0:
                pos += 1
                continue
            try:
                length = packet_length(data, pos, self.config.bmap if self.config else None)
            except DecodeError as error:
                self._error(str(error))
                pos = limit
                continue
            if length is None or pos + length > limit:
                if limit < end:
                    self._gap("packet cut at an entry point")
                    pos = limit
                    continue
                if full:
                    cut = True
                    break
                self._error(f"stream ends inside a {PACKET_NAMES[header & 0xF]} at offset {pos}")
                break
            self._packet(data, pos, length)
            self.packets += 1
            pos += length

        if full:
            if self.pc is not None:
                self._drain()
            if cut or self.pc is not None:
                self._gap("end of image")
        elif self.pc is not None and (self.bits or self.targets):
            self.errors.append("stream ends with bits or targets after the last barrier")
        for reason, position in self.open_gaps:
            self.regains.append(Regain(reason, position, self.packets - position, ""))
        self.open_gaps = []
        return self


def decode(image, data, entries=None, wrapped=False, full=False):
    return Decoder(image).run(data, entries, wrapped, full)


# COMMIT LOG CHECK
def check_segments(segments, log_pcs, allow_empty=False, addresses=None, log_addresses=None):
    """Every segment must be a contiguous run of the log, in log order.

    With addresses (the decoder's, one list per segment) every decoded data
    address must also equal the log's address of that instruction, both taken
    as low VA bits sign-extended. A loop repeats its PCs with new addresses, so
    a segment that starts after a gap is placed at the first run of the log
    where its PCs and its addresses both match.
    """
    position = 0
    checked = 0
    for number, segment in enumerate(segments):
        if not segment:
            continue
        items = addresses[number] if addresses is not None else ()
        start = _find_run(log_pcs, segment, position, items, log_addresses)
        if start is None:
            if _find_run(log_pcs, segment, position) is None:
                return False, checked, _mismatch(number, segment, log_pcs, position)
            index, message = _address_mismatch(number, segment, items, log_addresses, log_pcs,
                                               position)
            return False, checked + index, message
        position = start + len(segment)
        checked += len(segment)
    if checked == 0 and not allow_empty:
        return False, 0, "no PCs decoded"
    return True, checked, ""


def _logged(log_addresses, line, va):
    address = log_addresses[line] if log_addresses is not None else None
    return None if address is None else canonical(address, va)


def _find_run(log_pcs, segment, position, items=(), log_addresses=None):
    first = segment[0]
    length = len(segment)
    while True:
        try:
            start = log_pcs.index(first, position)
        except ValueError:
            return None
        if log_pcs[start:start + length] == segment and all(
                _logged(log_addresses, start + index, va) == address
                for index, address, va in items):
            return start
        position = start + 1


def _address_mismatch(number, segment, items, log_addresses, log_pcs, position):
    """First differing address in the run of the segment's PCs that matches most items."""
    best = None
    start = _find_run(log_pcs, segment, position)
    while start is not None:
        same = 0
        while _logged(log_addresses, start + items[same][0], items[same][2]) == items[same][1]:
            same += 1
        if best is None or same > best[1]:
            best = start, same
        start = _find_run(log_pcs, segment, start + 1)
    start, same = best
    index, address, va = items[same]
    logged = _logged(log_addresses, start + index, va)
    expected = "no address" if logged is None else f"0x{logged:x}"
    return index, (f"segment {number}: decoded data address 0x{address:x} for the instruction "
                   f"at 0x{segment[index]:x} (log line {start + index + 1}), where the log has "
                   f"{expected}, in the run of the same PCs that matches most addresses")


def _mismatch(number, segment, log_pcs, position):
    best_start = None
    best_length = -1
    start = position
    while True:
        try:
            start = log_pcs.index(segment[0], start)
        except ValueError:
            break
        same = 0
        limit = min(len(segment), len(log_pcs) - start)
        while same < limit and log_pcs[start + same] == segment[same]:
            same += 1
        if same > best_length:
            best_start, best_length = start, same
        start += 1
    if best_start is None:
        return (f"segment {number} starts at 0x{segment[0]:x}, which the log does not "
                f"hold after line {position + 1}")
    log_pc = log_pcs[best_start + best_length] if best_start + best_length < len(log_pcs) \
        else None
    expected = f"0x{log_pc:x}" if log_pc is not None else "the end of the log"
    return (f"segment {number} ({len(segment)} PCs) matches log line {best_start + 1} for "
            f"{best_length} PCs, then decoded 0x{segment[best_length]:x} where the log "
            f"has {expected}")
