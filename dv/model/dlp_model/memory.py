BEAT = 64


class SparseMemory:
    """Byte memory in 64-byte beats, zero where never written."""

    def __init__(self):
        self.beats = {}

    def write(self, addr, data):
        data = bytes(data)
        offset = 0
        while offset < len(data):
            base = (addr + offset) & ~(BEAT - 1)
            start = addr + offset - base
            count = min(BEAT - start, len(data) - offset)
            beat = self.beats.setdefault(base, bytearray(BEAT))
            beat[start:start + count] = data[offset:offset + count]
            offset += count

    def read(self, addr, length):
        out = bytearray(length)
        offset = 0
        while offset < length:
            base = (addr + offset) & ~(BEAT - 1)
            start = addr + offset - base
            count = min(BEAT - start, length - offset)
            beat = self.beats.get(base)
            if beat is not None:
                out[offset:offset + count] = beat[start:start + count]
            offset += count
        return bytes(out)

    def copy(self):
        other = SparseMemory()
        other.beats = {addr: bytearray(beat) for addr, beat in self.beats.items()}
        return other


def beat_hex(data):
    """128 hex digits with byte 63 first."""
    return bytes(reversed(bytes(data))).hex().upper()


class ByteRanges:
    def __init__(self):
        self.ranges = []

    def add(self, start, length):
        if length > 0:
            self.ranges.append((start, start + length))

    def overlaps(self, start, end):
        return any(lo < end and start < hi for lo, hi in self.ranges)

    def covers(self, addr):
        return any(lo <= addr < hi for lo, hi in self.ranges)

    def merged(self):
        out = []
        for start, end in sorted(self.ranges):
            if out and start <= out[-1][1]:
                out[-1] = (out[-1][0], max(out[-1][1], end))
            else:
                out.append((start, end))
        return out
