#!/usr/bin/env python3
import argparse
import os
import re
import struct
import subprocess
import sys

COMMIT_LINE = re.compile(r"^core\s+\d+: [0-3] 0x([0-9a-f]{16}) \(0x([0-9a-f]+)\)")
HALF_WORD = re.compile(r"\(0x([0-9a-f]{4})\)")


def elf_symbols(path):
    with open(path, "rb") as handle:
        image = handle.read()
    if image[:4] != b"\x7fELF" or image[4] != 2 or image[5] != 1:
        sys.exit(f"{path}: not a little-endian ELF64 file")

    entry, = struct.unpack_from("<Q", image, 0x18)
    section_offset, = struct.unpack_from("<Q", image, 0x28)
    section_size, section_count = struct.unpack_from("<HH", image, 0x3a)
    sections = [struct.unpack_from("<IIQQQQIIQQ", image, section_offset + i * section_size)
                for i in range(section_count)]

    symbols = {}
    for section in sections:
        if section[1] != 2:
            continue
        strings = sections[section[6]]
        for offset in range(section[4], section[4] + section[5], 24):
            name_index, _, _, _, value, _ = struct.unpack_from("<IBBHQQ", image, offset)
            start = strings[4] + name_index
            name = image[start:image.index(b"\0", start)].decode()
            symbols[name] = value
    return entry, symbols


def main():
    parser = argparse.ArgumentParser(
        description="Run an ELF on Spike and keep its commit log from entry to halt_loop.")
    parser.add_argument("elf")
    parser.add_argument("-o", "--output", required=True)
    parser.add_argument("--spike", default="spike")
    parser.add_argument("--isa", default="rv64gcv",
                        help="Spike ISA string, the cluster's by default (the programs are "
                             "rv64gc code, which runs the same under it)")
    parser.add_argument("--limit", type=int, default=1000000,
                        help="log lines after which the run counts as hung")
    args = parser.parse_args()

    if not os.path.isfile(args.elf):
        sys.exit(f"{args.elf}: no such file (make progs builds the programs into build/prog/)")
    entry, symbols = elf_symbols(args.elf)
    if "halt_loop" not in symbols:
        sys.exit(f"{args.elf}: no halt_loop symbol")
    halt_pc = symbols["halt_loop"]

    # Spike's own --instructions option stopped runs far short of its count, so
    # the log is read as a stream and a hung run is stopped after --limit lines.
    command = [args.spike, f"--isa={args.isa}", "-p1", "--log-commits", args.elf]
    try:
        spike = subprocess.Popen(command, stdout=subprocess.DEVNULL, stderr=subprocess.PIPE,
                                 text=True)
    except FileNotFoundError:
        sys.exit(f"{args.spike}: not found (make commits installs Spike into build/tools/spike/ "
                 "and logs every program)")

    # KEEP ENTRY TO HALT
    lines = []
    messages = []
    started = False
    halted = False
    seen = 0
    for line in spike.stderr:
        seen += 1
        if seen > args.limit:
            spike.kill()
            spike.wait()
            sys.exit(f"{args.elf}: no exit within {args.limit} log lines")
        match = COMMIT_LINE.match(line)
        if not match:
            messages.append(line)
            continue
        if halted:
            continue
        pc = int(match.group(1), 16)
        if not started:
            if pc != entry:
                continue
            started = True
        if pc == halt_pc:
            halted = True
            continue
        lines.append(HALF_WORD.sub(r"(0x0000\1)", line.rstrip("\n"), count=1))

    # Spike compiles its device tree with dtc at every start.
    status = spike.wait()
    if status != 0:
        hint = ""
        if any("dtc" in message for message in messages):
            hint = "Spike runs dtc, which the Debian package device-tree-compiler installs\n"
        sys.exit(f"{args.elf}: Spike exited with {status}\n{''.join(messages[-20:])}{hint}")
    if not started or not halted:
        sys.exit(f"{args.elf}: no run from entry 0x{entry:x} to halt_loop")

    temporary = args.output + ".tmp"
    with open(temporary, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    os.replace(temporary, args.output)
    print(f"{os.path.basename(args.output)}: {len(lines)} instructions")


if __name__ == "__main__":
    main()
