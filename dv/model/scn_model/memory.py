# ============================================================================
# memory.py
# Sparse byte memory and scratchpad images
# ============================================================================

LINE_BYTES = 64


class SparseMemory:
    """Byte-addressed memory kept as 64-byte lines. Unwritten bytes read 0."""

    def __init__(self):
        self.lines = {}

    def _line(self, index, create):
        line = self.lines.get(index)
        if line is None and create:
            line = bytearray(LINE_BYTES)
            self.lines[index] = line
        return line

    def write(self, addr, data):
        offset = 0
        while offset < len(data):
            index, start = divmod(addr + offset, LINE_BYTES)
            count = min(LINE_BYTES - start, len(data) - offset)
            self._line(index, True)[start:start + count] = data[offset:offset + count]
            offset += count

    def read(self, addr, length):
        out = bytearray(length)
        offset = 0
        while offset < length:
            index, start = divmod(addr + offset, LINE_BYTES)
            count = min(LINE_BYTES - start, length - offset)
            line = self._line(index, False)
            if line is not None:
                out[offset:offset + count] = line[start:start + count]
            offset += count
        return bytes(out)

    def copy(self):
        other = SparseMemory()
        other.lines = {index: bytearray(line) for index, line in self.lines.items()}
        return other

    def line_addresses(self):
        return sorted(index * LINE_BYTES for index in self.lines)


class Scratchpad:
    """The 1 MiB scratchpad as a flat byte array."""

    SIZE = 1 << 20
    GRANULE = 32 * 1024

    def __init__(self):
        self.data = bytearray(self.SIZE)

    def write(self, addr, data):
        if addr < 0 or addr + len(data) > self.SIZE:
            raise ValueError(f"scratchpad write {addr:#x}+{len(data)} out of range")
        self.data[addr:addr + len(data)] = data

    def read(self, addr, length):
        if addr < 0 or addr + length > self.SIZE:
            raise ValueError(f"scratchpad read {addr:#x}+{length} out of range")
        return bytes(self.data[addr:addr + length])

    def clear_granules(self, mask):
        for granule in range(32):
            if mask >> granule & 1:
                start = granule * self.GRANULE
                self.data[start:start + self.GRANULE] = bytes(self.GRANULE)
