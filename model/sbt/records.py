import re
from typing import NamedTuple

from . import isa
from .isa import KIND_BRANCH, KIND_NONE, KIND_TRAP, MASK64

GROUP_RECORDS = 4
GROUP_INSTRUCTIONS = 8
GROUP_UNINFERABLE = 2
CAUSE_BREAKPOINT = 3
CAUSE_ECALL_BASE = 8

COMMIT_LINE = re.compile(r"core\s+\d+:\s+(\d)\s+0x([0-9a-fA-F]+)\s+\(0x([0-9a-fA-F]+)\)")


class FormatError(Exception):
    pass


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


def read_retire(path):
    records = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if fields:
                records.append(parse_record(fields, f"{path}:{number}"))
    return records


def write_retire(records, handle):
    for record in records:
        handle.write(format_record(record) + "\n")


def read_groups(path):
    groups = []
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
            elif not groups:
                raise FormatError(f"{where}: record before the first G line")
            else:
                groups[-1].records.append(parse_record(fields, where))
    for group in groups:
        if not 1 <= len(group.records) <= GROUP_RECORDS:
            raise FormatError(f"{path}: group at cycle {group.cycle} holds "
                              f"{len(group.records)} records")
    return groups


def write_groups(groups, handle):
    for group in groups:
        handle.write(f"G {group.cycle} {group.timebase:x}\n")
        write_retire(group.records, handle)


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


def retire_records(entries, image=None):
    """Cut a commit log into retire records.

    A trap is seen as a printed pc other than the expected next pc. Without an
    image it is taken to be an ecall, and a trap right after a branch is taken
    to follow the not-taken path.
    """
    records = []
    count = 0
    size = 0
    start = 0
    priv = 0
    total = len(entries)

    for index, (line_priv, pc, word) in enumerate(entries):
        info = isa.decode(word)
        if count == 0:
            start = pc
            priv = line_priv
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
                or following is None:
            records.append(Record(start, count, size, kind, taken, target, priv, 0, 0))
            count = 0
            size = 0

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
    """Greedy grouping: 4 records, 8 instructions, 2 uninferable records."""
    groups = []
    current = []
    instructions = 0
    uninferable_count = 0
    for record in records:
        extra = 1 if uninferable(record.kind) else 0
        if current and (len(current) == GROUP_RECORDS
                        or instructions + record.count > GROUP_INSTRUCTIONS
                        or uninferable_count + extra > GROUP_UNINFERABLE):
            groups.append(current)
            current = []
            instructions = 0
            uninferable_count = 0
        current.append(record)
        instructions += record.count
        uninferable_count += extra
    if current:
        groups.append(current)
    return groups
