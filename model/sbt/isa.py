from typing import NamedTuple

MASK64 = (1 << 64) - 1

# INSTRUCTION CLASSES
SEQ = 0
BRANCH = 1
JAL = 2
JALR = 3
XRET = 4
ECALL = 5
EBREAK = 6

# RECORD KINDS
KIND_NONE = 0
KIND_BRANCH = 1
KIND_JUMP = 2
KIND_CALL = 3
KIND_IJUMP = 4
KIND_ICALL = 5
KIND_RETURN = 6
KIND_SWAP = 7
KIND_XRET = 8
KIND_TRAP = 9

KIND_NAMES = ("none", "branch", "jump", "call", "ijump", "icall", "return", "swap",
              "xret", "trap")

LINK_REGISTERS = (1, 5)

# MEMORY ACCESS KINDS
NOT_MEMORY = -1
LOAD = 0
STORE = 1
OPCODE_LOAD = 0x03
OPCODE_LOAD_FP = 0x07
OPCODE_STORE = 0x23
OPCODE_STORE_FP = 0x27
OPCODE_AMO = 0x2F
FUNCT5_LR = 0x02
COMPRESSED_LOADS = {(0, 1), (0, 2), (0, 3), (2, 1), (2, 2), (2, 3)}  # (quadrant, funct3)
COMPRESSED_STORES = {(0, 5), (0, 6), (0, 7), (2, 5), (2, 6), (2, 7)}


class Instruction(NamedTuple):
    length: int
    cls: int
    kind: int  # record kind when the instruction ends a block
    offset: int  # branch or JAL offset, 0 otherwise
    memory: int = NOT_MEMORY  # LOAD or STORE for a memory instruction


def sign_extend(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def instruction_length(low_half):
    return 4 if low_half & 3 == 3 else 2


def jalr_kind(rd, rs1):
    rd_link = rd in LINK_REGISTERS
    rs1_link = rs1 in LINK_REGISTERS
    if rd_link and rs1_link:
        return KIND_ICALL if rd == rs1 else KIND_SWAP
    if rd_link:
        return KIND_ICALL
    if rs1_link:
        return KIND_RETURN
    return KIND_IJUMP


def memory_kind(word):
    """LOAD, STORE or NOT_MEMORY for a 16-bit or 32-bit instruction word.

    Vector loads and stores share the floating-point opcodes. LR is a load,
    and SC and every AMO count as stores.
    """
    if word & 3 != 3:
        key = (word & 3, (word >> 13) & 7)
        if key in COMPRESSED_LOADS:
            return LOAD
        if key in COMPRESSED_STORES:
            return STORE
        return NOT_MEMORY
    opcode = word & 0x7F
    funct3 = (word >> 12) & 7
    if opcode == OPCODE_LOAD and funct3 != 7:
        return LOAD
    if opcode == OPCODE_STORE and funct3 <= 3:
        return STORE
    if opcode in (OPCODE_LOAD_FP, OPCODE_STORE_FP):
        return LOAD if opcode == OPCODE_LOAD_FP else STORE
    if opcode == OPCODE_AMO and funct3 in (2, 3):
        return LOAD if word >> 27 == FUNCT5_LR else STORE
    return NOT_MEMORY


def _decode32(word):
    opcode = word & 0x7F
    rd = (word >> 7) & 31
    rs1 = (word >> 15) & 31

    if opcode == 0x6F:
        offset = ((word >> 31) << 20 | ((word >> 12) & 0xFF) << 12
                  | ((word >> 20) & 1) << 11 | ((word >> 21) & 0x3FF) << 1)
        kind = KIND_CALL if rd in LINK_REGISTERS else KIND_JUMP
        return Instruction(4, JAL, kind, sign_extend(offset, 21))

    if opcode == 0x67 and (word >> 12) & 7 == 0:
        return Instruction(4, JALR, jalr_kind(rd, rs1), 0)

    if opcode == 0x63:
        offset = ((word >> 31) << 12 | ((word >> 7) & 1) << 11
                  | ((word >> 25) & 0x3F) << 5 | ((word >> 8) & 0xF) << 1)
        return Instruction(4, BRANCH, KIND_BRANCH, sign_extend(offset, 13))

    if word in (0x30200073, 0x10200073):
        return Instruction(4, XRET, KIND_XRET, 0)
    if word == 0x00000073:
        return Instruction(4, ECALL, KIND_NONE, 0)
    if word == 0x00100073:
        return Instruction(4, EBREAK, KIND_NONE, 0)
    return Instruction(4, SEQ, KIND_NONE, 0, memory_kind(word))


def _decode16(half):
    quadrant = half & 3
    funct3 = (half >> 13) & 7

    if quadrant == 1 and funct3 == 5:
        bits = half >> 2
        offset = (((half >> 12) & 1) << 11 | ((half >> 11) & 1) << 4
                  | ((half >> 9) & 3) << 8 | ((half >> 8) & 1) << 10
                  | ((half >> 7) & 1) << 6 | ((half >> 6) & 1) << 7
                  | ((bits >> 1) & 7) << 1 | ((half >> 2) & 1) << 5)
        return Instruction(2, JAL, KIND_JUMP, sign_extend(offset, 12))

    if quadrant == 1 and funct3 in (6, 7):
        offset = (((half >> 12) & 1) << 8 | ((half >> 10) & 3) << 3
                  | ((half >> 5) & 3) << 6 | ((half >> 3) & 3) << 1
                  | ((half >> 2) & 1) << 5)
        return Instruction(2, BRANCH, KIND_BRANCH, sign_extend(offset, 9))

    if quadrant == 2 and funct3 == 4:
        rs1 = (half >> 7) & 31
        rs2 = (half >> 2) & 31
        if rs2 == 0:
            if (half >> 12) & 1 == 0 and rs1 != 0:
                return Instruction(2, JALR, jalr_kind(0, rs1), 0)
            if (half >> 12) & 1 == 1 and rs1 == 0:
                return Instruction(2, EBREAK, KIND_NONE, 0)
            if (half >> 12) & 1 == 1:
                return Instruction(2, JALR, jalr_kind(1, rs1), 0)
    return Instruction(2, SEQ, KIND_NONE, 0, memory_kind(half))


_cache = {}


def decode(word):
    """Decode a 16-bit or 32-bit RV64GC instruction word."""
    found = _cache.get(word)
    if found is None:
        found = _decode32(word) if word & 3 == 3 else _decode16(word & 0xFFFF)
        _cache[word] = found
    return found
