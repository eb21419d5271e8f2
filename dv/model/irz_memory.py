import numpy as np

BEAT = 64


class Memory:
    def __init__(self):
        self.beats = {}

    def copy(self):
        other = Memory()
        other.beats = {addr: bytearray(data) for addr, data in self.beats.items()}
        return other

    def write(self, addr, data):
        data = bytes(data)
        offset = 0
        while offset < len(data):
            beat = (addr + offset) & ~(BEAT - 1)
            start = (addr + offset) - beat
            take = min(BEAT - start, len(data) - offset)
            line = self.beats.get(beat)
            if line is None:
                line = bytearray(BEAT)
                self.beats[beat] = line
            line[start:start + take] = data[offset:offset + take]
            offset += take

    def read(self, addr, length):
        out = bytearray(length)
        offset = 0
        while offset < length:
            beat = (addr + offset) & ~(BEAT - 1)
            start = (addr + offset) - beat
            take = min(BEAT - start, length - offset)
            line = self.beats.get(beat)
            if line is not None:
                out[offset:offset + take] = line[start:start + take]
            offset += take
        return bytes(out)

    def read_array(self, addr, count, dtype):
        dtype = np.dtype(dtype).newbyteorder("<")
        return np.frombuffer(self.read(addr, count * dtype.itemsize), dtype=dtype).copy()



def beats_of(addr, length):
    if length <= 0:
        return range(0)
    first = addr & ~(BEAT - 1)
    last = (addr + length - 1) & ~(BEAT - 1)
    return range(first, last + BEAT, BEAT)
