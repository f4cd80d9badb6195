#!/usr/bin/env python3
import argparse
import os
import struct
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from sbt import isa  # noqa: E402
from sbt.records import FormatError, parse_record  # noqa: E402

MASK64 = (1 << 64) - 1
MERGE_GAP = 4096  # code runs closer than this share one ELF segment
UNTAKEN_OFFSET = 8

# INSTRUCTION WORDS
# x1 and x5 are the link registers, so the JALR registers pick the kind.
SEQ_WORD = 0x00138393  # addi x7, x7, 1
MRET_WORD = 0x30200073
JALR_REGISTERS = {isa.KIND_IJUMP: (0, 6), isa.KIND_ICALL: (1, 6), isa.KIND_RETURN: (0, 1),
                  isa.KIND_SWAP: (1, 5)}


def jal_word(rd, offset):
    return (((offset >> 20) & 1) << 31 | ((offset >> 1) & 0x3FF) << 21 | ((offset >> 11) & 1) << 20
            | ((offset >> 12) & 0xFF) << 12 | rd << 7 | 0x6F)


def bne_word(offset):
    return (((offset >> 12) & 1) << 31 | ((offset >> 5) & 0x3F) << 25 | 6 << 20 | 5 << 15 | 1 << 12
            | ((offset >> 1) & 0xF) << 8 | ((offset >> 11) & 1) << 7 | 0x63)


def jalr_word(rd, rs1):
    return rs1 << 15 | rd << 7 | 0x67


def signed_offset(target, pc, bits, where):
    offset = isa.sign_extend((target - pc) & MASK64, 64)
    if not -(1 << (bits - 1)) <= offset < (1 << (bits - 1)) or offset & 1:
        raise FormatError(f"{where}: target 0x{target:x} out of reach of 0x{pc:x}")
    return offset


def last_word(record, pc, taken_target, where):
    kind = record.kind
    if kind == isa.KIND_NONE:
        return SEQ_WORD
    if kind == isa.KIND_BRANCH:
        if taken_target is None:
            return bne_word(UNTAKEN_OFFSET)
        return bne_word(signed_offset(taken_target, pc, 13, where))
    if kind in (isa.KIND_JUMP, isa.KIND_CALL):
        return jal_word(1 if kind == isa.KIND_CALL else 0,
                        signed_offset(record.target, pc, 21, where))
    if kind in JALR_REGISTERS:
        return jalr_word(*JALR_REGISTERS[kind])
    if kind == isa.KIND_XRET:
        return MRET_WORD
    raise FormatError(f"{where}: record kind {kind}")


# DRIVE LOG
def read_records(path):
    found = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if fields and fields[0] == "R":
                found.append((parse_record(fields, f"{path}:{number}"), f"{path}:{number}"))
    return found


def build(found):
    """Instruction words by address, and the commit lines in program order."""
    # Taken targets are gathered first, so that a branch retired untaken before
    # it is taken still gets the offset of its target.
    taken_targets = {}
    for record, where in found:
        if record.kind == isa.KIND_BRANCH and record.taken:
            pc = (record.start + record.size - 4) & MASK64
            if taken_targets.setdefault(pc, record.target) != record.target:
                raise FormatError(f"{where}: branch at 0x{pc:x} taken to two targets")

    words = {}
    lines = []
    for record, where in found:
        if record.kind == isa.KIND_TRAP:
            continue
        if record.size != 4 * record.count or not 1 <= record.count <= 8:
            raise FormatError(f"{where}: block of {record.count} instructions in "
                              f"{record.size} bytes")
        for index in range(record.count):
            pc = (record.start + 4 * index) & MASK64
            if index == record.count - 1:
                word = last_word(record, pc, taken_targets.get(pc), where)
            else:
                word = SEQ_WORD
            if words.setdefault(pc, word) != word:
                raise FormatError(f"{where}: 0x{pc:x} already holds 0x{words[pc]:08x}, "
                                  f"not 0x{word:08x}")
            lines.append(f"core   0: {record.priv} 0x{pc:016x} (0x{word:08x})\n")
        info = isa.decode(words[(record.start + record.size - 4) & MASK64])
        if record.kind != isa.KIND_NONE and info.kind != record.kind:
            raise FormatError(f"{where}: last word decodes as kind {info.kind}")
    return words, lines


# ELF IMAGE
def regions(words):
    runs = []
    for pc in sorted(words):
        if runs and pc - runs[-1][1] <= MERGE_GAP:
            runs[-1][1] = pc + 4
        else:
            runs.append([pc, pc + 4])
    for low, high in runs:
        body = bytearray(high - low)
        for pc in range(low, high, 4):
            if pc in words:
                body[pc - low:pc - low + 4] = words[pc].to_bytes(4, "little")
        yield low, bytes(body)


def write_elf(path, segments, entry):
    header_size = 64
    program_size = 56
    position = header_size + program_size * len(segments)
    position += -position % 16
    programs = b""
    bodies = b""
    for address, body in segments:
        programs += struct.pack("<IIQQQQQQ", 1, 5, position + len(bodies), address, address,
                                len(body), len(body), 16)
        bodies += body + bytes(-len(body) % 16)
    data = bytearray(b"\x7fELF" + bytes([2, 1, 1, 0]) + bytes(8))
    data += struct.pack("<HHIQQQIHHHHHH", 2, 0xF3, 1, entry, header_size, 0, 0, header_size,
                        program_size, len(segments), 64, 0, 0)
    data += programs
    data += bytes(position - len(data))
    data += bodies
    with open(path, "wb") as handle:
        handle.write(bytes(data))


def main():
    parser = argparse.ArgumentParser(
        description="Build the program image and commit log of a synthetic drive log. Every "
                    "instruction is 4 bytes, the last one of a block is chosen by its kind, and "
                    "an address that two blocks give different words is an error.")
    parser.add_argument("--records", required=True, help="drive log of the hart")
    parser.add_argument("--elf", required=True, help="program image to write")
    parser.add_argument("--commits", required=True, help="commit log to write")
    args = parser.parse_args()

    try:
        found = read_records(args.records)
        if not found:
            raise FormatError(f"{args.records}: no records")
        words, lines = build(found)
    except (OSError, FormatError) as error:
        print(f"FAIL: {error}")
        return 1

    segments = list(regions(words))
    write_elf(args.elf, segments, found[0][0].start)
    with open(args.commits, "w") as handle:
        handle.writelines(lines)
    print(f"PASS: {len(found)} records, {len(lines)} instructions, {len(words)} addresses in "
          f"{len(segments)} segments")
    return 0


if __name__ == "__main__":
    sys.exit(main())
