from synthetic import (A0, A1, A2, A7, HIGH_BASE, LOW_BASE, MEPC, MTVEC, RA, S0, S1, S2, SP, T0,
                       T1, T2, T3, T5, ZERO, Assembler, Machine, write_elf)

HANDLERS = 20


def _calls():
    code = Assembler(LOW_BASE)
    code.addi(S0, ZERO, 12)
    code.label("loop")
    code.addi(A0, ZERO, 36)
    code.jal(RA, "recurse")
    code.jal(RA, "coroutine")
    code.label("after_swap")
    code.addi(A1, A1, 1)
    code.jalr(ZERO, T0, 0)
    code.label("resumed")
    code.la(T1, "leaf")
    code.c_jalr(T1)
    code.addi(S0, S0, -1)
    code.bne(S0, ZERO, "loop")
    code.jal(ZERO, "halt")

    code.label("recurse")
    code.addi(SP, SP, -16)
    code.sd(RA, SP, 0)
    code.beq(A0, ZERO, "unwind")
    code.addi(A0, A0, -1)
    code.jal(RA, "recurse")
    code.label("unwind")
    code.ld(RA, SP, 0)
    code.addi(SP, SP, 16)
    code.jalr(ZERO, RA, 0)

    code.label("coroutine")
    code.jalr(T0, RA, 0)
    code.addi(A2, A2, 1)
    code.jal(ZERO, "resumed")

    code.label("leaf")
    code.addi(A0, A0, 3)
    code.c_jr(RA)
    code.label("halt")
    code.jal(ZERO, "halt")
    return [code]


def _dispatch():
    code = Assembler(LOW_BASE)
    code.addi(S0, ZERO, 120)
    code.addi(S1, ZERO, 0)
    code.la(S2, "handlers")
    code.label("loop")
    code.slli(T1, S1, 4)
    code.add(T1, T1, S2)
    code.andi(T3, S0, 1)
    code.beq(T3, ZERO, "by_jump")
    code.jalr(RA, T1, 0)
    code.jal(ZERO, "next")
    code.label("by_jump")
    code.la(RA, "next")
    code.jalr(ZERO, T1, 0)
    code.label("next")
    code.addi(S1, S1, 7)
    code.addi(T2, ZERO, HANDLERS)
    code.blt(S1, T2, "in_range")
    code.addi(S1, S1, -HANDLERS)
    code.label("in_range")
    code.addi(S0, S0, -1)
    code.bne(S0, ZERO, "loop")
    code.label("halt")
    code.jal(ZERO, "halt")

    code.align(16)
    code.label("handlers")
    for number in range(HANDLERS):
        code.addi(A0, A0, number)
        code.c_bnez(A0, f"handler_{number}")
        code.label(f"handler_{number}")
        code.c_jr(RA)
        code.align(16)
    return [code]


def _syscall():
    code = Assembler(LOW_BASE)
    code.la(T0, "handler")
    code.csrrw(ZERO, MTVEC, T0)
    code.la(T0, "user")
    code.csrrw(ZERO, MEPC, T0)
    code.mret()

    code.label("user")
    code.addi(S0, ZERO, 40)
    code.label("user_loop")
    code.andi(T3, S0, 3)
    code.bne(T3, ZERO, "short")
    for number in range(20):
        code.jal(ZERO, f"chain_{number}")
        code.label(f"chain_{number}")
    code.label("short")
    code.addi(A7, ZERO, 1)
    code.ecall()
    code.addi(S0, S0, -1)
    code.bne(S0, ZERO, "user_loop")
    code.addi(A7, ZERO, 0)
    code.ecall()

    code.label("handler")
    code.addi(T5, T5, 1)
    code.beq(A7, ZERO, "halt")
    code.csrrs(T0, MEPC, ZERO)
    code.addi(T0, T0, 4)
    code.csrrw(ZERO, MEPC, T0)
    code.mret()
    code.label("halt")
    code.jal(ZERO, "halt")
    return [code]


def _far():
    code = Assembler(LOW_BASE)
    code.lui(T2, 0xC0000)
    code.addi(S0, ZERO, 120)
    code.label("loop")
    code.jalr(RA, T2, 0)
    code.addi(S0, S0, -1)
    code.bne(S0, ZERO, "loop")
    code.label("halt")
    code.jal(ZERO, "halt")

    high = Assembler(HIGH_BASE)
    high.addi(A0, A0, 1)
    high.andi(T3, S0, 1)
    high.beq(T3, ZERO, "even")
    high.addi(A1, A1, 1)
    high.label("even")
    high.jalr(ZERO, RA, 0)
    return [code, high]


PROGRAMS = {"calls": _calls, "dispatch": _dispatch, "syscall": _syscall, "far": _far}


def build(name, directory):
    """Write <name>.elf and <name>.commits and return their paths."""
    parts = PROGRAMS[name]()
    words = {}
    regions = []
    for part in parts:
        body, part_words = part.code()
        words.update(part_words)
        regions.append((part.base, body))
    machine = Machine(words, parts[0].base, parts[0].labels["halt"])
    lines = machine.run()
    elf_path = directory / f"{name}.elf"
    commits_path = directory / f"{name}.commits"
    write_elf(elf_path, regions, parts[0].base)
    commits_path.write_text("\n".join(lines) + "\n")
    return elf_path, commits_path
