import struct

MASK64 = (1 << 64) - 1
HIGH_BASE = 0xFFFFFFFFC0000000
LOW_BASE = 0x80000000
STACK_TOP = 0x80100000

MEPC = 0x341
MTVEC = 0x305

ZERO, RA, SP, T0, T1, T2, S0, S1, A0, A1, A2, A7, S2, T3, T5 = \
    0, 1, 2, 5, 6, 7, 8, 9, 10, 11, 12, 17, 18, 28, 30


def _signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


# INSTRUCTION ENCODERS
def _i_type(opcode, funct3, rd, rs1, imm):
    return (imm & 0xFFF) << 20 | rs1 << 15 | funct3 << 12 | rd << 7 | opcode


def _r_type(funct7, funct3, rd, rs1, rs2):
    return funct7 << 25 | rs2 << 20 | rs1 << 15 | funct3 << 12 | rd << 7 | 0x33


def _b_type(funct3, rs1, rs2, offset):
    return ((offset >> 12) & 1) << 31 | ((offset >> 5) & 0x3F) << 25 | rs2 << 20 | rs1 << 15 \
        | funct3 << 12 | ((offset >> 1) & 0xF) << 8 | ((offset >> 11) & 1) << 7 | 0x63


def _j_type(rd, offset):
    return ((offset >> 20) & 1) << 31 | ((offset >> 1) & 0x3FF) << 21 \
        | ((offset >> 11) & 1) << 20 | ((offset >> 12) & 0xFF) << 12 | rd << 7 | 0x6F


def _c_j(offset):
    return (0b101 << 13 | ((offset >> 11) & 1) << 12 | ((offset >> 4) & 1) << 11
            | ((offset >> 8) & 3) << 9 | ((offset >> 10) & 1) << 8 | ((offset >> 6) & 1) << 7
            | ((offset >> 7) & 1) << 6 | ((offset >> 1) & 7) << 3 | ((offset >> 5) & 1) << 2
            | 0b01)


def _c_beqz(rs1, offset, funct3=0b110):
    return (funct3 << 13 | ((offset >> 8) & 1) << 12 | ((offset >> 3) & 3) << 10
            | (rs1 - 8) << 7 | ((offset >> 6) & 3) << 5 | ((offset >> 1) & 3) << 3
            | ((offset >> 5) & 1) << 2 | 0b01)


class Assembler:
    """Two-pass assembler for the few instructions the synthetic programs use."""

    def __init__(self, base):
        self.base = base
        self.items = []
        self.labels = {}
        self.size = 0

    def label(self, name):
        self.labels[name] = self.base + self.size

    def _add(self, length, build):
        self.items.append((self.base + self.size, length, build))
        self.size += length

    def _target(self, target, pc):
        address = self.labels[target] if isinstance(target, str) else target
        return (address - pc) & MASK64

    def addi(self, rd, rs1, imm):
        self._add(4, lambda pc: _i_type(0x13, 0, rd, rs1, imm))

    def andi(self, rd, rs1, imm):
        self._add(4, lambda pc: _i_type(0x13, 7, rd, rs1, imm))

    def slli(self, rd, rs1, shift):
        self._add(4, lambda pc: _i_type(0x13, 1, rd, rs1, shift))

    def add(self, rd, rs1, rs2):
        self._add(4, lambda pc: _r_type(0, 0, rd, rs1, rs2))

    def lui(self, rd, imm20):
        self._add(4, lambda pc: (imm20 & 0xFFFFF) << 12 | rd << 7 | 0x37)

    def la(self, rd, target):
        """auipc and addi of a label within 2 KB."""
        self._add(4, lambda pc: rd << 7 | 0x17)
        self._add(4, lambda pc: _i_type(0x13, 0, rd, rd, self._target(target, pc - 4)))

    def sd(self, rs2, rs1, imm):
        self._add(4, lambda pc: ((imm >> 5) & 0x7F) << 25 | rs2 << 20 | rs1 << 15 | 3 << 12
                  | (imm & 0x1F) << 7 | 0x23)

    def ld(self, rd, rs1, imm):
        self._add(4, lambda pc: _i_type(0x03, 3, rd, rs1, imm))

    def branch(self, funct3, rs1, rs2, target):
        self._add(4, lambda pc: _b_type(funct3, rs1, rs2, self._target(target, pc)))

    def beq(self, rs1, rs2, target):
        self.branch(0, rs1, rs2, target)

    def bne(self, rs1, rs2, target):
        self.branch(1, rs1, rs2, target)

    def blt(self, rs1, rs2, target):
        self.branch(4, rs1, rs2, target)

    def jal(self, rd, target):
        self._add(4, lambda pc: _j_type(rd, self._target(target, pc)))

    def jalr(self, rd, rs1, imm=0):
        self._add(4, lambda pc: _i_type(0x67, 0, rd, rs1, imm))

    def csrrw(self, rd, csr, rs1):
        self._add(4, lambda pc: csr << 20 | rs1 << 15 | 1 << 12 | rd << 7 | 0x73)

    def csrrs(self, rd, csr, rs1):
        self._add(4, lambda pc: csr << 20 | rs1 << 15 | 2 << 12 | rd << 7 | 0x73)

    def ecall(self):
        self._add(4, lambda pc: 0x00000073)

    def mret(self):
        self._add(4, lambda pc: 0x30200073)

    def c_j(self, target):
        self._add(2, lambda pc: _c_j(self._target(target, pc)))

    def c_beqz(self, rs1, target):
        self._add(2, lambda pc: _c_beqz(rs1, self._target(target, pc)))

    def c_bnez(self, rs1, target):
        self._add(2, lambda pc: _c_beqz(rs1, self._target(target, pc), 0b111))

    def c_jr(self, rs1):
        self._add(2, lambda pc: 0b1000 << 12 | rs1 << 7 | 0b10)

    def c_jalr(self, rs1):
        self._add(2, lambda pc: 0b1001 << 12 | rs1 << 7 | 0b10)

    def c_addi(self, rd, imm):
        self._add(2, lambda pc: ((imm >> 5) & 1) << 12 | rd << 7 | (imm & 0x1F) << 2 | 0b01)

    def align(self, boundary):
        while (self.base + self.size) % boundary:
            self.c_addi(0, 0)

    def code(self):
        words = {}
        body = bytearray()
        for pc, length, build in self.items:
            word = build(pc) & ((1 << 8 * length) - 1)
            words[pc] = word
            body += word.to_bytes(length, "little")
        return bytes(body), words


# EXECUTOR
class Machine:
    """Runs the synthetic programs and prints a Spike-style commit log."""

    def __init__(self, words, entry, halt):
        self.words = words
        self.pc = entry
        self.halt = halt
        self.regs = [0] * 32
        self.regs[SP] = STACK_TOP
        self.memory = {}
        self.csrs = {MEPC: 0, MTVEC: 0}
        self.priv = 3
        self.previous_priv = 0
        self.lines = []

    def _set(self, rd, value):
        if rd:
            self.regs[rd] = value & MASK64

    def run(self, limit=200000):
        while self.pc != self.halt:
            if len(self.lines) > limit:
                raise RuntimeError("synthetic program does not halt")
            self._step()
        return self.lines

    def _step(self):
        pc = self.pc
        word = self.words[pc]
        regs = self.regs
        following = (pc + (2 if word & 3 != 3 else 4)) & MASK64

        if word == 0x00000073:
            self.csrs[MEPC] = pc
            self.previous_priv = self.priv
            self.priv = 3
            self.pc = self.csrs[MTVEC]
            return
        self.lines.append(f"core   0: {self.priv} 0x{pc:016x} (0x{word:08x})")
        if word == 0x30200073:
            self.pc = self.csrs[MEPC]
            self.priv = self.previous_priv
            return

        if word & 3 != 3:
            self.pc = self._compressed(pc, word, following)
            return

        opcode = word & 0x7F
        rd = (word >> 7) & 31
        funct3 = (word >> 12) & 7
        rs1 = (word >> 15) & 31
        rs2 = (word >> 20) & 31
        imm_i = _signed(word >> 20, 12)
        target = following
        if opcode == 0x13:
            shift = (word >> 20) & 63
            results = {0: regs[rs1] + imm_i, 7: regs[rs1] & (imm_i & MASK64),
                       1: regs[rs1] << shift}
            self._set(rd, results[funct3])
        elif opcode == 0x33:
            self._set(rd, regs[rs1] + regs[rs2])
        elif opcode == 0x37:
            self._set(rd, _signed(word & 0xFFFFF000, 32))
        elif opcode == 0x17:
            self._set(rd, pc + _signed(word & 0xFFFFF000, 32))
        elif opcode == 0x23:
            offset = _signed((word >> 25) << 5 | (word >> 7) & 0x1F, 12)
            self.memory[(regs[rs1] + offset) & MASK64] = regs[rs2]
        elif opcode == 0x03:
            self._set(rd, self.memory.get((regs[rs1] + imm_i) & MASK64, 0))
        elif opcode == 0x63:
            offset = _signed((word >> 31) << 12 | ((word >> 7) & 1) << 11
                             | ((word >> 25) & 0x3F) << 5 | ((word >> 8) & 0xF) << 1, 13)
            left = _signed(regs[rs1], 64)
            right = _signed(regs[rs2], 64)
            taken = {0: left == right, 1: left != right, 4: left < right}[funct3]
            if taken:
                target = (pc + offset) & MASK64
        elif opcode == 0x6F:
            offset = _signed((word >> 31) << 20 | ((word >> 12) & 0xFF) << 12
                             | ((word >> 20) & 1) << 11 | ((word >> 21) & 0x3FF) << 1, 21)
            self._set(rd, following)
            target = (pc + offset) & MASK64
        elif opcode == 0x67:
            target = (regs[rs1] + imm_i) & ~1 & MASK64
            self._set(rd, following)
        elif opcode == 0x73:
            csr = word >> 20
            old = self.csrs[csr]
            self.csrs[csr] = regs[rs1] if funct3 == 1 else old | regs[rs1]
            self._set(rd, old)
        else:
            raise RuntimeError(f"unknown word 0x{word:08x} at 0x{pc:x}")
        self.pc = target

    def _compressed(self, pc, half, following):
        funct3 = half >> 13
        quadrant = half & 3
        if quadrant == 1 and funct3 == 0:
            rd = (half >> 7) & 31
            self._set(rd, self.regs[rd] + _signed(((half >> 12) & 1) << 5 | (half >> 2) & 31, 6))
            return following
        if quadrant == 1 and funct3 == 5:
            offset = (((half >> 12) & 1) << 11 | ((half >> 11) & 1) << 4 | ((half >> 9) & 3) << 8
                      | ((half >> 8) & 1) << 10 | ((half >> 7) & 1) << 6
                      | ((half >> 6) & 1) << 7 | ((half >> 3) & 7) << 1 | ((half >> 2) & 1) << 5)
            return (pc + _signed(offset, 12)) & MASK64
        if quadrant == 1 and funct3 in (6, 7):
            offset = (((half >> 12) & 1) << 8 | ((half >> 10) & 3) << 3 | ((half >> 5) & 3) << 6
                      | ((half >> 3) & 3) << 1 | ((half >> 2) & 1) << 5)
            value = self.regs[((half >> 7) & 7) + 8]
            if (value == 0) == (funct3 == 6):
                return (pc + _signed(offset, 9)) & MASK64
            return following
        if quadrant == 2 and funct3 == 4:
            rs1 = (half >> 7) & 31
            target = self.regs[rs1] & ~1
            if (half >> 12) & 1:
                self._set(RA, following)
            return target
        raise RuntimeError(f"unknown half word 0x{half:04x} at 0x{pc:x}")


def write_elf(path, regions, entry):
    """ELF64 with one loadable segment per (address, bytes) region."""
    header_size = 64
    program_size = 56
    position = header_size + program_size * len(regions)
    position += -position % 16
    programs = b""
    bodies = b""
    for address, body in regions:
        programs += struct.pack("<IIQQQQQQ", 1, 5, position + len(bodies), address, address,
                                len(body), len(body), 16)
        bodies += body + bytes(-len(body) % 16)

    data = bytearray(b"\x7fELF" + bytes([2, 1, 1, 0]) + bytes(8))
    data += struct.pack("<HHIQQQIHHHHHH", 2, 0xF3, 1, entry, header_size, 0, 0, header_size,
                        program_size, len(regions), 64, 0, 0)
    data += programs
    data += bytes(position - len(data))
    data += bodies
    with open(path, "wb") as handle:
        handle.write(bytes(data))
