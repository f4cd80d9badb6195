import re
from typing import NamedTuple

from . import isa
from .isa import KIND_BRANCH, KIND_NONE, KIND_TRAP, MASK64

GROUP_RECORDS = 4
GROUP_INSTRUCTIONS = 8
GROUP_UNINFERABLE = 2
GROUP_MEMORY = 4
CAUSE_BREAKPOINT = 3
CAUSE_ECALL_BASE = 8

COMMIT_LINE = re.compile(r"core\s+\d+:\s+(\d)\s+0x([0-9a-fA-F]+)\s+\(0x([0-9a-fA-F]+)\)(.*)")
INTEGER_WRITE = re.compile(r"x(\d+)$")


class FormatError(Exception):
    pass


class Memory(NamedTuple):
    offset: int  # bytes from the block's start
    store: int
    address: int


class Record(NamedTuple):
    start: int
    count: int
    size: int
    kind: int
    taken: int
    target: int
    priv: int
    context: int
    cause: int
    memory: tuple = ()


class Group(NamedTuple):
    cycle: int
    timebase: int
    records: list


def uninferable(kind):
    return kind >= isa.KIND_IJUMP


# RECORD TEXT FORMAT
def format_record(record):
    return (f"R {record.start:016x} {record.count} {record.size} {record.kind} "
            f"{record.taken} {record.target:016x} {record.priv} {record.context:08x} "
            f"{record.cause:02x}")


def parse_record(fields, where):
    if len(fields) != 10 or fields[0] != "R":
        raise FormatError(f"{where}: expected R and 9 fields")
    try:
        record = Record(int(fields[1], 16), int(fields[2]), int(fields[3]), int(fields[4]),
                        int(fields[5]), int(fields[6], 16), int(fields[7]),
                        int(fields[8], 16), int(fields[9], 16))
    except ValueError as error:
        raise FormatError(f"{where}: {error}") from None
    if not (0 <= record.kind <= KIND_TRAP and record.taken in (0, 1)
            and 0 <= record.priv <= 3 and record.start <= MASK64 and record.target <= MASK64):
        raise FormatError(f"{where}: field out of range")
    return record


def format_memory(item, block=None):
    lane = "" if block is None else f"{block} "
    return f"M {lane}{item.offset} {item.store} {item.address:016x}"


def parse_memory(fields, where, grouped):
    if len(fields) != (5 if grouped else 4) or fields[0] != "M":
        raise FormatError(f"{where}: expected M, {'block, ' if grouped else ''}"
                          "offset, store and address")
    try:
        values = [int(text) for text in fields[1:-1]] + [int(fields[-1], 16)]
    except ValueError as error:
        raise FormatError(f"{where}: {error}") from None
    item = Memory(*values[-3:])
    if item.store not in (0, 1) or not 0 <= item.offset < 1 << 5 or item.address > MASK64:
        raise FormatError(f"{where}: field out of range")
    return (values[0] if grouped else None), item


def _attach(record, items, where):
    if record.kind == KIND_TRAP and items:
        raise FormatError(f"{where}: memory record on a trap record")
    if any(item.offset >= record.size for item in items):
        raise FormatError(f"{where}: memory record outside its block")
    return record._replace(memory=tuple(items)) if items else record


def read_retire(path):
    records = []
    items = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            where = f"{path}:{number}"
            if not fields:
                continue
            if fields[0] == "M":
                if not records:
                    raise FormatError(f"{where}: memory record before the first R line")
                items.append(parse_memory(fields, where, False)[1])
                continue
            if items:
                records[-1] = _attach(records[-1], items, where)
                items = []
            records.append(parse_record(fields, where))
    if items:
        records[-1] = _attach(records[-1], items, path)
    return records


def write_retire(records, handle):
    for record in records:
        handle.write(format_record(record) + "\n")
        for item in record.memory:
            handle.write(format_memory(item) + "\n")


def read_groups(path):
    """Groups of a group log. Memory records follow the R lines of their group."""
    groups = []
    lanes = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            where = f"{path}:{number}"
            if not fields:
                continue
            if fields[0] == "G":
                if len(fields) != 3:
                    raise FormatError(f"{where}: expected G <cycle> <timebase>")
                groups.append(Group(int(fields[1]), int(fields[2], 16), []))
                lanes.append([])
            elif not groups:
                raise FormatError(f"{where}: record before the first G line")
            elif fields[0] == "M":
                block, item = parse_memory(fields, where, True)
                previous = lanes[-1][-1][0] if lanes[-1] else 0
                if not previous <= block < len(groups[-1].records):
                    raise FormatError(f"{where}: memory record names block {block}, out of "
                                      "order or beyond the group's records")
                lanes[-1].append((block, item))
            elif lanes[-1]:
                raise FormatError(f"{where}: R line after the group's memory records")
            else:
                groups[-1].records.append(parse_record(fields, where))
    for group, memory in zip(groups, lanes):
        if not 1 <= len(group.records) <= GROUP_RECORDS:
            raise FormatError(f"{path}: group at cycle {group.cycle} holds "
                              f"{len(group.records)} records")
        if len(memory) > GROUP_MEMORY:
            raise FormatError(f"{path}: group at cycle {group.cycle} holds {len(memory)} "
                              "memory records")
        for block, record in enumerate(group.records):
            items = [item for lane, item in memory if lane == block]
            group.records[block] = _attach(record, items, f"{path}: group at cycle {group.cycle}")
    return groups


def write_groups(groups, handle):
    for group in groups:
        handle.write(f"G {group.cycle} {group.timebase:x}\n")
        for record in group.records:
            handle.write(format_record(record) + "\n")
        for block, record in enumerate(group.records):
            for item in record.memory:
                handle.write(format_memory(item, block) + "\n")


DECISION_CODES = "ADNOSREXW"


def read_decisions(path):
    decisions = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            if len(fields) != 2 or fields[1] not in DECISION_CODES:
                raise FormatError(f"{path}:{number}: expected <cycle> <A|D|N|O|S|R|E|X|W>")
            decisions.append((int(fields[0]), fields[1]))
    return decisions


def write_decisions(decisions, handle):
    for cycle, code in decisions:
        handle.write(f"{cycle} {code}\n")


def read_edges(path):
    """Count of time_gray at rising edges of clk_core, as (edge, count) in edge order.

    A line is written at every edge where the count differs from the one
    before, so an edge without a line holds the count of the line before it.
    """
    edges = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            try:
                if len(fields) != 2:
                    raise ValueError("expected <edge> <count>")
                edge, count = int(fields[0]), int(fields[1], 16)
            except ValueError as error:
                raise FormatError(f"{path}:{number}: {error}") from None
            if edges and edge <= edges[-1][0]:
                raise FormatError(f"{path}:{number}: edge {edge} does not follow {edges[-1][0]}")
            edges.append((edge, count))
    if not edges:
        raise FormatError(f"{path}: no edges")
    return edges


def read_triggers(path):
    """Cycles of the groups that pulsed the trigger, one a line in decimal."""
    cycles = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            if len(fields) != 1 or not fields[0].isdigit():
                raise FormatError(f"{path}:{number}: expected one cycle")
            cycles.append(int(fields[0]))
    return cycles


def write_triggers(cycles, handle):
    for cycle in cycles:
        handle.write(f"{cycle}\n")


# COMMIT LOG
def read_commits(path):
    """Return (priv, pc, instruction word) for every retired instruction."""
    entries = []
    with open(path) as handle:
        for line in handle:
            match = COMMIT_LINE.match(line)
            if match:
                entries.append((int(match.group(1)), int(match.group(2), 16),
                                int(match.group(3), 16)))
    return entries


def read_commit_log(path):
    """Entries as read_commits, and the effective address of every memory instruction.

    The address is the first mem field of the line, which for a vector access
    is its first element. A line without one (a vector access with no active
    element) takes the base register's last logged value. Other lines get None,
    and a log without any mem field gives None for the whole list.
    """
    entries = []
    addresses = []
    registers = {}
    logged = False
    missing = None
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            match = COMMIT_LINE.match(line)
            if not match:
                continue
            pc = int(match.group(2), 16)
            word = int(match.group(3), 16)
            fields = match.group(4).split()
            address = None
            if isa.memory_kind(word) != isa.NOT_MEMORY:
                if "mem" in fields[:-1]:
                    address = int(fields[fields.index("mem") + 1], 16)
                    logged = True
                elif word & 3 == 3:
                    address = registers.get((word >> 15) & 31)
                if address is None:
                    missing = missing or f"{path}:{number}: no address for the memory " \
                        f"instruction at 0x{pc:x}"

            # The base register is read before the line's own writes.
            for index, field in enumerate(fields[:-1]):
                written = INTEGER_WRITE.match(field)
                if written:
                    registers[int(written.group(1))] = int(fields[index + 1], 16)
            entries.append((int(match.group(1)), pc, word))
            addresses.append(address)
    if missing and logged:
        raise FormatError(missing)
    return entries, addresses if logged else None


def retire_records(entries, image=None, addresses=None):
    """Cut a commit log into retire records.

    A trap is seen as a printed pc other than the expected next pc. Without an
    image it is taken to be an ecall, and a trap right after a branch is taken
    to follow the not-taken path. With addresses every memory instruction
    gets a memory record, and a block ends at its fourth one, because the core
    presents at most four memory records a cycle.
    """
    records = []
    count = 0
    size = 0
    start = 0
    priv = 0
    memory = []
    total = len(entries)

    for index, (line_priv, pc, word) in enumerate(entries):
        info = isa.decode(word)
        if count == 0:
            start = pc
            priv = line_priv
        if addresses is not None and info.memory != isa.NOT_MEMORY:
            memory.append(Memory(size, info.memory, addresses[index]))
        count += 1
        size += info.length

        following = entries[index + 1] if index + 1 < total else None
        next_pc = following[1] if following else None
        fall = (pc + info.length) & MASK64
        kind = KIND_NONE
        taken = 0
        target = 0
        epc = None

        if info.cls == isa.BRANCH:
            kind = KIND_BRANCH
            branch_target = (pc + info.offset) & MASK64
            if next_pc is None or next_pc == fall:
                pass
            elif next_pc == branch_target:
                taken = 1
                target = branch_target
            else:
                epc = fall
                if image is not None and _trap_word(image, fall) is None \
                        and _trap_word(image, branch_target) is not None:
                    taken = 1
                    target = branch_target
                    epc = branch_target
        elif info.cls == isa.JAL:
            kind = info.kind
            target = (pc + info.offset) & MASK64
            if next_pc is not None and next_pc != target:
                epc = target
        elif info.cls in (isa.JALR, isa.XRET):
            if next_pc is None:
                raise FormatError(f"log ends in an indirect transfer at 0x{pc:x}")
            kind = info.kind
            target = next_pc
        elif next_pc is not None and next_pc != fall:
            epc = fall

        if kind != KIND_NONE or count == GROUP_INSTRUCTIONS or epc is not None \
                or following is None or len(memory) == GROUP_MEMORY:
            records.append(Record(start, count, size, kind, taken, target, priv, 0, 0,
                                  tuple(memory)))
            count = 0
            size = 0
            memory = []

        if epc is not None:
            cause = CAUSE_ECALL_BASE + line_priv
            if image is not None and _trap_word(image, epc) == isa.EBREAK:
                cause = CAUSE_BREAKPOINT
            records.append(Record(epc, 0, 0, KIND_TRAP, 0, next_pc, following[0], 0, cause))
    return records


def _trap_word(image, pc):
    word = image.fetch(pc)
    if word is None:
        return None
    cls = isa.decode(word).cls
    return cls if cls in (isa.ECALL, isa.EBREAK) else None


def canonical_groups(records):
    """Greedy grouping: 4 records, 8 instructions, 2 uninferable and 4 memory records."""
    groups = []
    current = []
    instructions = 0
    uninferable_count = 0
    memory_count = 0
    for record in records:
        extra = 1 if uninferable(record.kind) else 0
        if current and (len(current) == GROUP_RECORDS
                        or instructions + record.count > GROUP_INSTRUCTIONS
                        or uninferable_count + extra > GROUP_UNINFERABLE
                        or memory_count + len(record.memory) > GROUP_MEMORY):
            groups.append(current)
            current = []
            instructions = 0
            uninferable_count = 0
            memory_count = 0
        current.append(record)
        instructions += record.count
        uninferable_count += extra
        memory_count += len(record.memory)
    if current:
        groups.append(current)
    return groups
