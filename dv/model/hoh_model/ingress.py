import numpy as np


class CaptureStream:
    """one stream after ingress: every tick period has exactly one index"""

    def __init__(self, re, im, overflow, present, start_index=0):
        self.start_index = int(start_index)
        self.present = np.asarray(present, dtype=bool)
        self.samples = np.where(self.present, np.asarray(re) + 1j * np.asarray(im), 0).astype(complex)
        self.invalid = ~self.present | np.asarray(overflow, dtype=bool)

    @property
    def end_index(self):
        return self.start_index + self.samples.size

    def read(self, first_index, count):
        offset = first_index - self.start_index
        if offset < 0 or offset + count > self.samples.size:
            raise IndexError(f"window {first_index}+{count} outside the record")
        return self.samples[offset:offset + count], bool(self.invalid[offset:offset + count].any())

    def words(self):
        """(index, re, im, invalid) per published capture word"""
        index = self.start_index + np.arange(self.samples.size)
        return index, self.samples.real.astype(int), self.samples.imag.astype(int), self.invalid


def from_generated(stream, start_index):
    return CaptureStream(stream["re"], stream["im"], stream["overflow"], stream["present"], start_index)


INDEX_MODULUS = 1 << 48
PERIODS = {0: (176,), 1: (88,), 2: (44,), 3: (22,), 4: (15, 15, 14), 5: (11,)}
HALF_PERIOD = {0: 88, 1: 44, 2: 22, 3: 11, 4: 7, 5: 5}


def tick_cycle(bw, first_beat_cycle, offset):
    """cycle of the tick that opens the period of index preload + offset"""
    pattern = PERIODS[bw]
    whole, rest = divmod(offset, len(pattern))
    return first_beat_cycle - HALF_PERIOD[bw] + whole * sum(pattern) + sum(pattern[:rest])


def pps_capture(bw, first_beat_cycle, edge_cycle, preload=0):
    """index and cycle phase of the tick period holding edge_cycle, the first-flop sampling edge"""
    pattern = PERIODS[bw]
    span = edge_cycle - tick_cycle(bw, first_beat_cycle, 0)
    whole, rest = divmod(span, sum(pattern))
    offset = whole * len(pattern)
    for period in pattern:
        if rest < period:
            break
        rest -= period
        offset += 1
    return (preload + offset) % INDEX_MODULUS, rest


def signed_difference(later, earlier):
    difference = (later - earlier) % INDEX_MODULUS
    return difference - INDEX_MODULUS if difference >= INDEX_MODULUS // 2 else difference


def index_before(first, second):
    """first is at or before second, comparing by the sign of the 48-bit difference"""
    difference = (second - first) % INDEX_MODULUS
    return difference < INDEX_MODULUS // 2
