import struct

from . import isa

PT_LOAD = 1


class ElfError(Exception):
    pass


class Image:
    """Loadable segments of a little-endian ELF64 file, by virtual address."""

    def __init__(self, path):
        with open(path, "rb") as handle:
            data = handle.read()
        if data[:4] != b"\x7fELF" or data[4] != 2 or data[5] != 1:
            raise ElfError(f"{path}: not a little-endian ELF64 file")
        header_offset, = struct.unpack_from("<Q", data, 0x20)
        header_size, header_count = struct.unpack_from("<HH", data, 0x36)

        self.segments = []
        for index in range(header_count):
            fields = struct.unpack_from("<IIQQQQQQ", data, header_offset + index * header_size)
            kind, _, offset, vaddr, _, filesz, _, _ = fields
            if kind == PT_LOAD and filesz:
                self.segments.append((vaddr, vaddr + filesz, data[offset:offset + filesz]))
        self._decoded = {}

    def read(self, address, size):
        for low, high, body in self.segments:
            if low <= address and address + size <= high:
                start = address - low
                return int.from_bytes(body[start:start + size], "little")
        return None

    def fetch(self, pc):
        low_half = self.read(pc, 2)
        if low_half is None:
            return None
        if isa.instruction_length(low_half) == 2:
            return low_half
        return self.read(pc, 4)

    def instruction(self, pc):
        found = self._decoded.get(pc)
        if found is None:
            word = self.fetch(pc)
            if word is None:
                return None
            found = isa.decode(word)
            self._decoded[pc] = found
        return found
